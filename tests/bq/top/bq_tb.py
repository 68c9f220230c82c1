"""Top-level testbench library for bq_top.

Clock and reset, the cocotbext-axi bus models, an edge-accurate monitor of every handshake and of
the specification's observation points, a scoreboard that replays each reset epoch through the
bit-true model with every swap at its sample index, cover points and a cycle watchdog.
"""

import logging
import math

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSink,
                           AxiStreamSource)

from bq_model import (C_A1, C_A2, COMMIT_START, NCOEF, REG_COEFF_BASE, REG_COMMIT, REG_SECTIONS,
                      REG_SHIFT_BASE, REG_STATUS, RESP_OKAY, SLOT_NAMES, STATUS_BUSY,
                      STATUS_REJECTED, STATUS_SAT, BqCascade, BqParams, BqRegisters,
                      commit_verdict, reset_set, to_signed, to_unsigned)
# ToggleCounter and collect_signals are re-exported to the tests.
from dspbench import CLOCK_PERIOD_NS, ToggleCounter, Watchdog, collect_signals, env_params  # noqa: F401

READY_LOW_EDGES = 2          # the internal reset releases on the second edge after aresetn rises
READY_RISE_LIMIT = 4         # every ready output is high by this edge after aresetn rises
STATUS_POLL_LIMIT = 2000     # STATUS reads before a commit that never finishes fails the test
COEFF_STRIDE = 32

COVER_COUNTS = {}            # cover point name -> hits, over every test of one simulation


def params_from_env():
    return BqParams(**env_params())


def cover(name, hits=1):
    COVER_COUNTS[name] = COVER_COUNTS.get(name, 0) + hits


def coeff_addr(section, coeff):
    return REG_COEFF_BASE + COEFF_STRIDE * section + 4 * coeff


def shift_addr(section):
    return REG_SHIFT_BASE + 4 * section


def required_cover_points(params):
    names = [f"stall at slot {name}" for name in SLOT_NAMES]
    names += ["stall between frames", "swap while m_axis stalled", "reset while streaming",
              "commit while streaming", "swap keeps history",
              "accept at last stable", "reject at first unstable", "section saturation",
              "output saturation", "frame at SECTIONS = 1", f"frame at SECTIONS = {params.NSEC}",
              "zero-input decay"]
    if params.L > 1:
        names += ["stall in a later engine", "unused engine held"]
    if params.NSEC > 1:
        # With one section SECTIONS cannot change: no swap clears history.
        names += ["sections past SECTIONS held", "swap clears history"]
    return names


# ------------------------------------------------------------------ stimulus
def random_row(params, rng, max_radius=0.9, max_gain=1.5):
    """A stable section: random poles inside max_radius, b scaled to an L1 gain up to max_gain."""
    scale = 1 << params.F
    radius = rng.uniform(0.0, max_radius)
    if rng.random() < 0.7:
        theta = rng.uniform(0.0, math.pi)
        a1 = -2.0 * radius * math.cos(theta)
        a2 = radius * radius
    else:
        other = rng.uniform(-max_radius, max_radius)
        a1 = -(radius + other)
        a2 = radius * other
    b_raw = [rng.uniform(-1.0, 1.0) for _ in range(3)]
    norm = sum(abs(value) for value in b_raw) or 1.0
    poles_gain = 1.0 / ((1.0 - max(radius, 0.0)) ** 2)
    gain = rng.uniform(0.3, max_gain) / poles_gain / norm
    low, high = params.coeff_range()
    row = [max(low, min(high, int(round(value * gain * scale)))) for value in b_raw]
    row += [int(round(a1 * scale)), int(round(a2 * scale))]
    assert commit_verdict(params, [row], 1)
    return row


def random_set(params, rng, sections=None, shifts="unity"):
    active = reset_set(params)
    active.sections = sections if sections is not None else rng.randint(1, params.NSEC)
    for section in range(params.NSEC):
        active.coeffs[section] = random_row(params, rng)
        if shifts == "random":
            active.shifts[section] = rng.randint(max(0, params.F - 2), min(params.BACC - 1, params.F + 2))
    return active


def random_samples(params, rng, count):
    low, high = params.in_range()
    return [rng.randint(low, high) for _ in range(count)]


def burst_pause(rng, busy_probability, longest_burst):
    """Pause generator: random bursts of pause (True) and run (False) cycles."""
    while True:
        paused = rng.random() < busy_probability
        for _ in range(rng.randint(1, longest_burst)):
            yield paused


def stall_pause(rng, shortest_stall, longest_stall, longest_run):
    """Pause generator for m_axis: long stalls that fill the pipeline, short releases."""
    while True:
        for _ in range(rng.randint(shortest_stall, longest_stall)):
            yield True
        for _ in range(rng.randint(1, longest_run)):
            yield False


def spaced_pause(rng, spacing, extra):
    """Pause generator for s_axis: one beat, then at least spacing-1 paused cycles."""
    while True:
        yield False
        for _ in range(spacing - 1 + rng.randint(0, extra)):
            yield True


# ------------------------------------------------------------------ scoreboard
class Epoch:
    """Everything the ports showed between two resets, with the edge numbers of the handshakes,
    and the swaps the scoreboard has placed (sample index, set)."""

    def __init__(self, params, start_edge):
        self.params = params
        self.start_edge = start_edge
        self.s_edges = []
        self.samples = []
        self.m_edges = []
        self.words = []
        self.writes = []     # dicts: addr, data, strb, b_edge, resp
        self.reads = []      # dicts: addr, ar_edge, r_edge, data, resp
        self.swap_edges = []
        self.swaps = []      # (index of the first sample with the set, BqSet)
        self.sat_clears = []  # sample count when a SAT clear executed (stream idle)

    def accepted_up_to(self, edge):
        return sum(1 for e in self.s_edges if e <= edge)

    def accepted_before(self, edge):
        return sum(1 for e in self.s_edges if e < edge)

    def last_commit_write(self):
        for write in reversed(self.writes):
            if write["addr"] == REG_COMMIT and write["resp"] == RESP_OKAY and \
                    write["strb"] & 0x1 and write["data"] & COMMIT_START:
                return write
        raise AssertionError("no accepted COMMIT write in this epoch")

    def commit_window(self, commit_write):
        """(c_w, c_r) of the specification's swap-point section for one COMMIT write."""
        c_w = self.accepted_up_to(commit_write["b_edge"])
        for read in self.reads:
            if read["addr"] == REG_STATUS and read["ar_edge"] > commit_write["b_edge"] and \
                    read["resp"] == RESP_OKAY and not read["data"] & STATUS_BUSY:
                return c_w, self.accepted_before(read["ar_edge"])
        raise AssertionError("no STATUS read with BUSY = 0 after the COMMIT write")

    def replay(self, swaps=None, count=None):
        """Model outputs and per-sample saturation records for the epoch's samples."""
        outputs, results, _ = self.replay_state(swaps, count)
        return outputs, results

    def replay_state(self, swaps=None, count=None):
        """replay(), and the model cascade after the last sample (history and active set)."""
        swaps = self.swaps if swaps is None else swaps
        samples = self.samples if count is None else self.samples[:count]
        cascade = BqCascade(self.params)
        pending = sorted(swaps, key=lambda item: item[0])
        outputs, results = [], []
        position = 0
        for index, sample in enumerate(samples):
            while position < len(pending) and pending[position][0] == index:
                cascade.swap(pending[position][1])
                position += 1
            result = cascade.step(sample)
            outputs.append(result.output)
            results.append(result)
        while position < len(pending):
            cascade.swap(pending[position][1])
            position += 1
        return outputs, results, cascade

    def outputs(self):
        return [decode_output(self.params, word, index) for index, word in enumerate(self.words)]

    def expected_sat(self):
        """STATUS.SAT the model predicts now (the stream idle): a saturation since the last clear."""
        _, results = self.replay()
        start = self.sat_clears[-1] if self.sat_clears else 0
        return any(result.saturated for result in results[start:])


def decode_output(params, word, index):
    """The signed BOUT-bit output of one m_axis word; the pad bits must be its sign extension."""
    value = to_signed(word, params.BOUT)
    assert word == to_unsigned(value, params.MW), (
        f"output {index}: m_axis_tdata 0x{word:x} is not {value} sign-extended to {params.MW} bits")
    return value


def check_epoch(epoch, complete=True, label="stream"):
    """Every output of the epoch equals the model replay; counts match if complete."""
    outputs = epoch.outputs()
    assert len(outputs) <= len(epoch.samples), (
        f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs (duplicated output)")
    if complete:
        assert len(outputs) == len(epoch.samples), (
            f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs (dropped sample)")
    expected, results = epoch.replay(count=len(outputs)) if outputs else ([], [])
    for index, value in enumerate(outputs):
        assert value == expected[index], (
            f"{label}: output {index} is {value}, model {expected[index]} "
            f"(input {epoch.samples[index]}, m_axis edge {epoch.m_edges[index]}, "
            f"sections {results[index].section_outputs})")
    for result in results:
        if any(point != "out" for point in result.sat_points):
            cover("section saturation")
        if "out" in result.sat_points:
            cover("output saturation")
    return outputs


def resolve_switch(epoch, new_set, low, high, label="switch"):
    """Place the swap of `new_set` at the one sample index in [low, high] that makes every output
    match the model; the specification's window bounds the search."""
    outputs = epoch.outputs()
    assert len(outputs) == len(epoch.samples), (
        f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs")
    earliest = max(low, max((index for index, _ in epoch.swaps), default=0))
    matches = []
    for index in range(earliest, high + 1):
        expected, _ = epoch.replay(epoch.swaps + [(index, new_set)])
        if expected == outputs:
            matches.append(index)
    if not matches:
        before, _ = epoch.replay()
        first_bad = next((i for i, (a, b) in enumerate(zip(outputs, before)) if a != b), None)
        raise AssertionError(
            f"{label}: no switch index in [{earliest}, {high}] explains the outputs "
            f"(first difference from the old set at output {first_bad})")
    epoch.swaps.append((matches[0], new_set.copy()))
    return matches


class PortMonitor:
    """Samples every bus and the observation points in ReadOnly after each edge.

    A value pair seen after edge e is a handshake on edge e+1, unless a reset was asserted in
    between (the asynchronous reset drops the readies before that edge).
    """

    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        self.params = tb.params
        self.edge = 0
        self.reset_generation = 0
        self.epoch = Epoch(self.params, 0)
        self.aw_queue = []
        self.w_queue = []
        self.ar_queue = []
        self.stall_slots = {name: 0 for name in SLOT_NAMES}
        self.commit_pending_stalled = None
        self.swap_count = 0
        self.admits = 0
        self.seq = self.dut.u_seq
        self.commit_check = self.dut.u_commit_check
        self.bank = self.dut.u_coeff_bank

    def new_epoch(self):
        old = self.epoch
        self.reset_generation += 1
        self.epoch = Epoch(self.params, self.edge)
        self.aw_queue, self.w_queue, self.ar_queue = [], [], []
        self.commit_pending_stalled = None
        return old

    def in_flight(self):
        return len(self.epoch.samples) - len(self.epoch.words)

    async def run(self):
        dut = self.dut
        pending = None
        while True:
            await RisingEdge(dut.aclk)
            self.edge += 1
            if pending is not None and pending["generation"] == self.reset_generation and \
                    int(dut.aresetn.value) == 1:
                self._apply(pending, self.edge)
            pending = None
            await ReadOnly()
            if int(dut.aresetn.value) == 1:
                pending = self._sample()

    def _sample(self):
        dut = self.dut
        sample = {"generation": self.reset_generation}
        if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value):
            sample["s_data"] = int(dut.s_axis_tdata.value)
        m_valid = int(dut.m_axis_tvalid.value)
        m_ready = int(dut.m_axis_tready.value)
        if m_valid and m_ready:
            sample["m_data"] = int(dut.m_axis_tdata.value)
        sample["m_stalled"] = m_valid and not m_ready
        if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
            sample["aw"] = int(dut.s_axil_awaddr.value)
        if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
            sample["w"] = (int(dut.s_axil_wdata.value), int(dut.s_axil_wstrb.value))
        if int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
            sample["b"] = int(dut.s_axil_bresp.value)
        if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
            sample["ar"] = int(dut.s_axil_araddr.value)
        if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
            sample["r"] = (int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value))
        sample["advance"] = int(self.seq.seq_advance.value)
        sample["admit"] = int(self.seq.seq_admit.value)
        sample["valid_s1"] = int(self.seq.seq_valid_s1.value)
        sample["slot_s1"] = int(self.seq.seq_slot_s1.value)
        sample["swap"] = int(self.commit_check.cc_swap.value)
        return sample

    def _apply(self, sample, edge):
        params = self.params
        epoch = self.epoch
        if "s_data" in sample:
            epoch.s_edges.append(edge)
            epoch.samples.append(to_signed(sample["s_data"], params.BIN))
        if "m_data" in sample:
            epoch.m_edges.append(edge)
            epoch.words.append(sample["m_data"])
        if "aw" in sample:
            self.aw_queue.append(sample["aw"] & ~0x3)
        if "w" in sample:
            self.w_queue.append(sample["w"])
        if "b" in sample:
            assert self.aw_queue and self.w_queue, f"edge {edge}: B handshake without AW and W"
            addr = self.aw_queue.pop(0)
            data, strb = self.w_queue.pop(0)
            epoch.writes.append({"addr": addr, "data": data, "strb": strb, "b_edge": edge,
                                 "resp": sample["b"]})
            if addr == REG_COMMIT and sample["b"] == RESP_OKAY and strb & 0x1 and data & COMMIT_START:
                self.commit_pending_stalled = False
        if "ar" in sample:
            self.ar_queue.append((sample["ar"] & ~0x3, edge))
        if "r" in sample:
            assert self.ar_queue, f"edge {edge}: R handshake without AR"
            addr, ar_edge = self.ar_queue.pop(0)
            data, resp = sample["r"]
            epoch.reads.append({"addr": addr, "ar_edge": ar_edge, "r_edge": edge, "data": data,
                                "resp": resp})
        if sample["admit"]:
            self.admits += 1
        if not sample["advance"]:
            assert not sample["admit"], f"edge {edge}: admission with advance low"
            if sample["valid_s1"] & 1:
                name = SLOT_NAMES[sample["slot_s1"] & 0x7]
                self.stall_slots[name] += 1
                cover(f"stall at slot {name}")
            else:
                cover("stall between frames")
            if params.L > 1 and sample["valid_s1"] >> 1:
                cover("stall in a later engine")
            if sample["m_stalled"] and self.commit_pending_stalled is not None:
                self.commit_pending_stalled = True
        if sample["swap"]:
            assert sample["advance"], f"edge {edge}: swap with advance low"
            epoch.swap_edges.append(edge)
            self.swap_count += 1
            if self.commit_pending_stalled:
                cover("swap while m_axis stalled")
            self.commit_pending_stalled = None


class BqTb:
    """One bq_top instance with its bus models, monitor and register and stream routines."""

    def __init__(self, dut, seed, watchdog_cycles, name, axil_master=True):
        from dspbench import env_set_name, named_rng
        self.dut = dut
        self.params = params_from_env()
        self.rng = named_rng(seed, env_set_name())
        self.name = name
        params = self.params
        # aresetn falls before the first clock edge: the falling edge clears every flop with an
        # asynchronous reset, so no checker samples the random power-up state.
        dut.aclk.value = Immediate(0)
        dut.aresetn.value = Immediate(1)
        dut.s_axis_tvalid.value = Immediate(0)
        dut.m_axis_tready.value = Immediate(0)
        cocotb.start_soon(self._power_up())
        self.watchdog = Watchdog(dut.aclk, watchdog_cycles, name)
        for bus in ("s_axil", "s_axis", "m_axis"):
            logging.getLogger(f"cocotb.{dut._name}.{bus}").setLevel(logging.WARNING)
        self.master = None
        if axil_master:
            self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.aclk, dut.aresetn,
                                        reset_active_level=False)
        else:
            for signal in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
                getattr(dut, f"s_axil_{signal}").value = 0
            for signal in ("awaddr", "awprot", "wdata", "wstrb", "araddr", "arprot"):
                getattr(dut, f"s_axil_{signal}").value = 0
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.aclk, dut.aresetn,
                                      reset_active_level=False, byte_lanes=1)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.aclk, dut.aresetn,
                                  reset_active_level=False, byte_lanes=1)
        self.monitor = PortMonitor(self)
        cocotb.start_soon(self.monitor.run())
        self.pad_bits = params.SW - params.BIN
        self.sink_count = 0
        self.regs = BqRegisters(params)
        self.active = reset_set(params)

    # ------------------------------------------------------------------ clock and reset
    async def _power_up(self):
        """aresetn falls before the first clock edge: no checker samples the power-up state."""
        await Timer(1, unit="ns")
        self.dut.aresetn.value = 0
        await Timer(1, unit="ns")
        Clock(self.dut.aclk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)

    @property
    def epoch(self):
        return self.monitor.epoch

    async def cycles(self, count):
        await ClockCycles(self.dut.aclk, count)

    async def reset(self, hold_cycles=None):
        """Assert aresetn between edges, check that everything goes idle, release, check the
        readies; the model returns to its reset state. Returns the epoch the reset ended."""
        dut = self.dut
        rng = self.rng
        if hold_cycles is None:
            hold_cycles = rng.randint(2, 5)
        await RisingEdge(dut.aclk)
        await Timer(rng.randint(1, CLOCK_PERIOD_NS - 1), unit="ns")
        if self.monitor.in_flight() > 0 or not self.source.empty():
            cover("reset while streaming")
        dut.aresetn.value = 0
        self.source.clear()
        old_epoch = self.monitor.new_epoch()
        self.regs = BqRegisters(self.params)
        self.active = reset_set(self.params)
        await Timer(1, unit="ns")
        self._check_reset_idle("right after aresetn fell")
        for _ in range(hold_cycles):
            await RisingEdge(dut.aclk)
            await ReadOnly()
            self._check_reset_idle("while aresetn is low")
        await FallingEdge(dut.aclk)
        await Timer(rng.randint(1, CLOCK_PERIOD_NS // 2 - 1), unit="ns")
        dut.aresetn.value = 1
        for edge in range(1, READY_RISE_LIMIT + 1):
            await RisingEdge(dut.aclk)
            await ReadOnly()
            readies = self._readies()
            if edge <= READY_LOW_EDGES:
                assert not any(readies.values()), (
                    f"edge {edge} after aresetn rose: readies {readies} before the reset released")
            assert int(dut.m_axis_tvalid.value) == 0, "m_axis_tvalid high right after reset"
        assert all(readies.values()), f"readies {readies} {READY_RISE_LIMIT} edges after aresetn rose"
        await RisingEdge(dut.aclk)
        self.sink.clear()
        self.sink_count = 0
        return old_epoch

    def _readies(self):
        dut = self.dut
        return {name: int(getattr(dut, name).value) for name in
                ("s_axis_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready")}

    def _check_reset_idle(self, when):
        dut = self.dut
        for name in ("m_axis_tvalid", "s_axil_bvalid", "s_axil_rvalid", "s_axis_tready",
                     "s_axil_awready", "s_axil_wready", "s_axil_arready"):
            assert int(getattr(dut, name).value) == 0, f"{name} high {when}"

    # ------------------------------------------------------------------ registers
    async def write(self, addr, value, strb=0xF, busy=None):
        """A write with byte strobes `strb`; returns the response. With `busy` given (True or
        False) the response is checked against the register model, which is updated."""
        data = to_unsigned(value, 32)
        if strb == 0xF:
            result = await self.master.write(addr, data.to_bytes(4, "little"))
        else:
            result = await self._strobed_write(addr, data, strb)
        assert result is not None, f"write 0x{addr:03x} flushed by a reset"
        resp = int(result.resp)
        if busy is not None:
            expected, started = self.regs.write(addr, data, strb, busy)
            assert resp == expected, (
                f"write 0x{addr:03x} = 0x{data:08x} strb 0x{strb:x} (busy {busy}): resp {resp}, "
                f"model {expected}")
            return resp, started
        return resp

    async def _strobed_write(self, addr, data, strb):
        """The bus model strobes one contiguous span of bytes: a write of those bytes at their
        byte address. Strobe patterns with holes and WSTRB = 0 go through RawAxiLite."""
        lanes = [lane for lane in range(4) if strb >> lane & 1]
        assert lanes and lanes == list(range(lanes[0], lanes[-1] + 1)), f"strobe 0x{strb:x} is not one span"
        payload = data.to_bytes(4, "little")[lanes[0]:lanes[-1] + 1]
        return await self.master.write(addr + lanes[0], payload)

    async def read(self, addr):
        result = await self.master.read(addr, 4)
        assert result is not None, f"read 0x{addr:03x} flushed by a reset"
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def write_ok(self, addr, value, strb=0xF):
        resp, started = await self.write(addr, value, strb, busy=False)
        assert resp == RESP_OKAY, f"write 0x{addr:03x} = 0x{to_unsigned(value, 32):x}: resp {resp}"
        return started

    async def read_ok(self, addr):
        data, resp = await self.read(addr)
        assert resp == RESP_OKAY, f"read 0x{addr:03x}: resp {resp}, expected OKAY"
        return data

    async def program(self, new_set):
        """Write the shadow: SECTIONS, every SHIFT and every coefficient."""
        params = self.params
        await self.write_ok(REG_SECTIONS, new_set.sections)
        for section in range(params.NSEC):
            await self.write_ok(shift_addr(section), new_set.shifts[section])
            for coeff in range(NCOEF):
                await self.write_ok(coeff_addr(section, coeff), new_set.coeffs[section][coeff])

    async def commit(self):
        started = await self.write_ok(REG_COMMIT, COMMIT_START)
        assert started

    async def wait_not_busy(self):
        for _ in range(STATUS_POLL_LIMIT):
            status = await self.read_ok(REG_STATUS)
            if not status & STATUS_BUSY:
                return status
        raise AssertionError(f"STATUS.BUSY still 1 after {STATUS_POLL_LIMIT} reads")

    def stream_idle(self):
        epoch = self.epoch
        return self.source.empty() and self.source.idle() and len(epoch.words) == len(epoch.samples)

    async def load(self, new_set, expect_accept=True, program=True):
        """Program, commit with the stream idle, wait; the swap lands at the current sample count."""
        if program:
            await self.program(new_set)
        assert self.stream_idle(), "load() needs an idle stream"
        swaps_before = self.monitor.swap_count
        history_kept = new_set.sections == self.active.sections
        await self.commit()
        status = await self.wait_not_busy()
        rejected = bool(status & STATUS_REJECTED)
        assert rejected != expect_accept, (
            f"commit of {new_set}: STATUS 0x{status:x}, expected {'accept' if expect_accept else 'reject'}")
        swaps = self.monitor.swap_count - swaps_before
        assert swaps == (1 if expect_accept else 0), f"{swaps} swaps seen for one commit"
        assert self.regs.verdict() == expect_accept, "the model's verdict disagrees with the test"
        if expect_accept:
            self.regs.swapped()
            self.active = new_set.copy()
            self.epoch.swaps.append((len(self.epoch.samples), new_set.copy()))
            cover("swap keeps history" if history_kept else "swap clears history")
        return status

    async def read_shadow(self):
        """(STATUS, SECTIONS, [SHIFT], [[COEFF image]]) as read over AXI4-Lite."""
        params = self.params
        status = await self.read_ok(REG_STATUS)
        sections = await self.read_ok(REG_SECTIONS)
        shifts = [await self.read_ok(shift_addr(s)) for s in range(params.NSEC)]
        images = [[await self.read_ok(coeff_addr(s, c)) for c in range(NCOEF)] for s in range(params.NSEC)]
        return status, sections, shifts, images

    async def check_shadow(self, status=None):
        """Every shadow register reads as the register model holds it."""
        params = self.params
        read_status, sections, shifts, images = await self.read_shadow()
        if status is not None:
            assert read_status == status, f"STATUS 0x{read_status:x}, expected 0x{status:x}"
        assert sections == self.regs.shadow.sections, f"SECTIONS {sections}, model {self.regs.shadow.sections}"
        assert shifts == self.regs.shadow.shifts, f"SHIFT {shifts}, model {self.regs.shadow.shifts}"
        for section in range(params.NSEC):
            for coeff in range(NCOEF):
                expected = to_unsigned(self.regs.shadow.coeffs[section][coeff], 32)
                assert images[section][coeff] == expected, (
                    f"COEFF[{section}][{coeff}] reads 0x{images[section][coeff]:08x}, expected 0x{expected:08x}")

    async def check_reset_registers(self):
        assert self.regs.shadow == reset_set(self.params)
        await self.check_shadow(status=0)

    async def check_status_idle(self):
        """With the stream idle: STATUS = REJECTED and SAT as the models predict, BUSY 0."""
        status = await self.read_ok(REG_STATUS)
        self.regs.sat = self.epoch.expected_sat()
        expected = self.regs.image(REG_STATUS)
        assert status == expected, f"STATUS 0x{status:x}, model 0x{expected:x}"
        return status

    async def clear_sat(self, strb=0x1):
        await self.write_ok(REG_STATUS, STATUS_SAT, strb)
        if strb & 1:
            self.epoch.sat_clears.append(len(self.epoch.samples))

    # ------------------------------------------------------------------ streams
    def send(self, samples):
        """Queue samples on s_axis; the pad bits above BIN carry random junk."""
        params = self.params
        for sample in samples:
            junk = self.rng.getrandbits(self.pad_bits) << params.BIN if self.pad_bits else 0
            self.source.send_nowait(AxiStreamFrame(tdata=[to_unsigned(sample, params.BIN) | junk]))

    def set_random_flow(self, source_busy=0.3, sink_busy=0.3, longest_burst=6):
        self.source.set_pause_generator(burst_pause(self.rng, source_busy, longest_burst))
        self.sink.set_pause_generator(burst_pause(self.rng, sink_busy, longest_burst))

    def set_full_rate(self):
        self.source.clear_pause_generator()
        self.source.pause = False
        self.sink.clear_pause_generator()
        self.sink.pause = False

    def hold_m_axis(self, held):
        self.sink.clear_pause_generator()
        self.sink.pause = held

    async def wait_accepted(self, count, limit_cycles):
        for _ in range(limit_cycles):
            if len(self.epoch.samples) >= count:
                return
            await RisingEdge(self.dut.aclk)
        raise AssertionError(f"only {len(self.epoch.samples)} of {count} samples accepted "
                             f"in {limit_cycles} cycles")

    async def drain(self, limit_cycles=None):
        """Wait until the source is empty and every accepted sample has left on m_axis."""
        params = self.params
        latency = params.latency(params.NSEC)
        if limit_cycles is None:
            waiting = self.source.count() + self.monitor.in_flight() + 4
            limit_cycles = 3000 + 6 * params.frame(params.NSEC) * waiting
        idle_edges = 0
        for _ in range(limit_cycles):
            await RisingEdge(self.dut.aclk)
            if self.stream_idle():
                idle_edges += 1
                if idle_edges > latency + 2:
                    self._check_sink_count()
                    return
            else:
                idle_edges = 0
        epoch = self.epoch
        raise AssertionError(f"drain: {len(epoch.words)} outputs for {len(epoch.samples)} inputs "
                             f"after {limit_cycles} cycles")

    def _check_sink_count(self):
        while not self.sink.empty():
            self.sink.recv_nowait()
            self.sink_count += 1
        assert self.sink_count == len(self.epoch.words), (
            f"sink received {self.sink_count} beats, monitor {len(self.epoch.words)}")

    async def stream(self, samples, label):
        """Send, drain and check the whole epoch against the model."""
        self.send(samples)
        await self.drain()
        return check_epoch(self.epoch, label=label)

    async def wait_frozen(self, limit_cycles):
        """Wait until s_axis_tready is low and seq_advance has been low for a few cycles."""
        frozen = 0
        for _ in range(limit_cycles):
            await RisingEdge(self.dut.aclk)
            await ReadOnly()
            if not int(self.dut.u_seq.seq_advance.value) and not int(self.dut.s_axis_tready.value):
                frozen += 1
                if frozen >= 4:
                    await RisingEdge(self.dut.aclk)
                    return
            else:
                frozen = 0
        raise AssertionError(f"pipeline did not fill within {limit_cycles} cycles with m_axis held")


def unstable_variant(params, base_row, kind):
    """Rows just inside and just outside the stability triangle (one LSB)."""
    one = 1 << params.F
    row = list(base_row)
    if kind == "a2 last stable":
        row[C_A1], row[C_A2] = 0, one - 1
    elif kind == "a2 first unstable":
        row[C_A1], row[C_A2] = 0, one
    elif kind == "a2 negative last stable":
        row[C_A1], row[C_A2] = 0, -(one - 1)
    elif kind == "a2 negative first unstable":
        row[C_A1], row[C_A2] = 0, -one
    elif kind == "a1 last stable":
        row[C_A2] = one - 1
        row[C_A1] = one + row[C_A2] - 1
    elif kind == "a1 first unstable":
        row[C_A2] = one - 1
        row[C_A1] = one + row[C_A2]
    elif kind == "a1 negative last stable":
        row[C_A2] = 0
        row[C_A1] = -(one - 1)
    elif kind == "a1 negative first unstable":
        row[C_A2] = 0
        row[C_A1] = -one
    else:
        raise ValueError(kind)
    return row

