"""Top-level testbench library for lat_top.

Clock and reset, the cocotbext-axi bus models, an edge-accurate monitor of every handshake and of
the specification's observation points (advance, admissions, the issue registers, the coefficient
wave), a scoreboard against the bit-true model, cover points and a cycle watchdog.
"""

import logging

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSink,
                           AxiStreamSource)

from dspbench import CLOCK_PERIOD_NS, ToggleCounter, Watchdog, collect_signals  # noqa: F401
from dspbench import named_rng
from lat_model import (COMMIT_START, REG_COMMIT, REG_K_BASE, REG_STATUS, RESP_OKAY, STATUS_BUSY,
                       STATUS_SAT, LatFilter, k_image, to_signed, to_unsigned)
from lat_sched import all_phases, idle_latency, stall_phase_name
from latsim import set_name, sim_params

READY_RISE_EDGE = 3          # ready outputs rise on the third edge after aresetn rises
STATUS_POLL_LIMIT = 3000     # STATUS reads before a commit that never finishes fails the test

COVER_COUNTS = {}            # cover point name -> hits, over every test of one simulation


def cover(name, hits=1):
    COVER_COUNTS[name] = COVER_COUNTS.get(name, 0) + hits


def required_cover_points(params):
    """Every wavefront phase (all are reachable, see the test plan), plus the scenario points."""
    names = [stall_phase_name(params, engine, stage) for engine, stage in all_phases(params)]
    if params.last_group < params.S:
        names.append("ragged engine stalled")
    names += ["swap while m_axis stalled", "swap while streaming", "reset while streaming",
              "sat set", "sat cleared"]
    return names


def random_k(params, rng, extremes=0.2):
    """A random set; some coefficients at the extremes -1, 1 - LSB, 0 and +-1 LSB."""
    values = []
    for _ in range(params.M):
        if rng.random() < extremes:
            values.append(rng.choice([params.k_min, params.k_max, 0, 1, -1]))
        else:
            values.append(rng.randint(params.k_min, params.k_max))
    return values


def random_samples(params, rng, count, full_scale=0.1):
    samples = []
    for _ in range(count):
        if rng.random() < full_scale:
            samples.append(rng.choice([params.x_min, params.x_max]))
        else:
            samples.append(rng.randint(params.x_min, params.x_max))
    return samples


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


class Epoch:
    """Everything the ports and observation points showed between two resets, with edges."""

    def __init__(self, start_edge):
        self.start_edge = start_edge
        self.s_edges = []
        self.samples = []
        self.m_edges = []
        self.words = []
        self.writes = []     # dicts: addr, data, strb, bvalid_edge, b_edge, resp
        self.reads = []      # dicts: addr, ar_edge, r_edge, data, resp
        self.pop_edges = []  # admissions (seq_inbuf_pop) by edge
        self.waves = []      # dicts: loads [(edge, stage index, advancing count)], stalled, streaming

    def accepted_up_to(self, edge):
        return sum(1 for e in self.s_edges if e <= edge)

    def accepted_before(self, edge):
        return sum(1 for e in self.s_edges if e < edge)

    def admitted_before(self, edge):
        return sum(1 for e in self.pop_edges if e < edge)

    def commit_writes(self):
        return [write for write in self.writes
                if write["addr"] == REG_COMMIT and write["resp"] == RESP_OKAY and
                write["strb"] & 0x1 and write["data"] & COMMIT_START]

    def last_commit_write(self):
        writes = self.commit_writes()
        assert writes, "no accepted COMMIT write in this epoch"
        return writes[-1]

    def commit_window(self, commit_write):
        """(c_w, c_r) of the specification's switch-point bound for one COMMIT write."""
        c_w = self.accepted_up_to(commit_write["bvalid_edge"])
        for read in self.reads:
            if read["addr"] == REG_STATUS and read["ar_edge"] >= commit_write["bvalid_edge"] and \
                    read["resp"] == RESP_OKAY and not read["data"] & STATUS_BUSY:
                return c_w, self.accepted_before(read["ar_edge"])
        raise AssertionError("no STATUS read with BUSY = 0 after the COMMIT write")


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
        self.epoch = Epoch(0)
        self.aw_queue = []
        self.w_queue = []
        self.ar_queue = []
        self.bvalid_rises = []
        self.bvalid_before = 0
        self.advancing = 0
        self.stall_cycles = {}
        self.unreachable_stalls = []
        self.wave = None
        self.wave_count = 0
        self.seq = self.dut.u_seq
        self.bank = self.dut.u_coeff_bank
        self.stages = {}
        eu = self.params.engines_used
        for engine in range(eu):
            self.stages[engine] = self.params.last_group if engine == eu - 1 else self.params.S
        self.jw = max(1, (self.params.S - 1).bit_length())

    def new_epoch(self):
        """Called as aresetn falls: every sample in flight is discarded."""
        old = self.epoch
        self.reset_generation += 1
        self.epoch = Epoch(self.edge)
        self.aw_queue, self.w_queue, self.ar_queue, self.bvalid_rises = [], [], [], []
        self.bvalid_before = 0
        self.wave = None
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
                bvalid = int(dut.s_axil_bvalid.value)
                if bvalid and not self.bvalid_before:
                    self.bvalid_rises.append(self.edge)
                self.bvalid_before = bvalid
                pending = self._sample()
            else:
                self.bvalid_before = 0

    def _sample(self):
        dut = self.dut
        sample = {"generation": self.reset_generation}
        if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value):
            sample["s_data"] = int(dut.s_axis_tdata.value)
        m_valid = int(dut.m_axis_tvalid.value)
        m_ready = int(dut.m_axis_tready.value)
        if m_valid and m_ready:
            sample["m_data"] = int(dut.m_axis_tdata.value)
        sample["m_stalled"] = bool(m_valid and not m_ready)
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
        # seq_inbuf_pop is the input buffer's out_ready: an admission needs its out_valid too.
        sample["pop"] = int(self.seq.seq_inbuf_pop.value) & int(self.seq.inbuf_valid.value)
        sample["valid_s0"] = int(self.seq.seq_valid_s0.value)
        sample["stage_s0"] = int(self.seq.seq_stage_s0.value)
        sample["busy"] = int(self.bank.bank_busy.value)
        sample["k_load"] = int(self.bank.bank_k_load.value)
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
            assert self.bvalid_rises, f"edge {edge}: B handshake without a BVALID rise"
            addr = self.aw_queue.pop(0)
            data, strb = self.w_queue.pop(0)
            epoch.writes.append({"addr": addr, "data": data, "strb": strb, "b_edge": edge,
                                 "bvalid_edge": self.bvalid_rises.pop(0), "resp": sample["b"]})
        if "ar" in sample:
            self.ar_queue.append((sample["ar"] & ~0x3, edge))
        if "r" in sample:
            assert self.ar_queue, f"edge {edge}: R handshake without AR"
            addr, ar_edge = self.ar_queue.pop(0)
            data, resp = sample["r"]
            epoch.reads.append({"addr": addr, "ar_edge": ar_edge, "r_edge": edge, "data": data,
                                "resp": resp})
        if sample["pop"]:
            epoch.pop_edges.append(edge)
        self._stall(sample, edge)
        self._wave(sample, edge)
        if sample["advance"]:
            self.advancing += 1

    def _stall(self, sample, edge):
        if sample["advance"]:
            return
        for engine in range(params_engines(self.params)):
            if not sample["valid_s0"] >> engine & 1:
                continue
            stage = sample["stage_s0"] >> (engine * self.jw) & ((1 << self.jw) - 1)
            if engine not in self.stages or stage >= self.stages[engine]:
                self.unreachable_stalls.append((edge, engine, stage))
                continue
            self.stall_cycles[(engine, stage)] = self.stall_cycles.get((engine, stage), 0) + 1
            cover(stall_phase_name(self.params, engine, stage))
            if engine == params_engines(self.params) - 1 and self.params.last_group < self.params.S:
                cover("ragged engine stalled")

    def _wave(self, sample, edge):
        """Record the wave: loads (the load enables seen in the cycle ending at `edge`)."""
        if sample["busy"] and self.wave is None:
            self.wave = {"loads": [], "stalled": False, "streaming": False, "start_edge": edge}
            self.epoch.waves.append(self.wave)
            self.wave_count += 1
        wave = self.wave
        if wave is None:
            if sample["k_load"]:
                self.epoch.waves.append({"loads": [(edge, sample["k_load"], self.advancing)],
                                         "stray": True, "stalled": False, "streaming": False})
            return
        if sample["k_load"]:
            wave["loads"].append((edge, sample["k_load"], self.advancing))
        if not sample["advance"] and sample["m_stalled"]:
            wave["stalled"] = True
        if sample["pop"]:
            wave["streaming"] = True
        if not sample["busy"]:
            if wave["stalled"]:
                cover("swap while m_axis stalled")
            if wave["streaming"]:
                cover("swap while streaming")
            self.wave = None


def params_engines(params):
    return params.engines_used


def check_wave(params, wave, label="wave"):
    """One wave: M single-stage loads in order 1..M, each two advancing cycles after the last."""
    assert not wave.get("stray"), f"{label}: a coefficient loaded outside a wave: {wave['loads']}"
    loads = wave["loads"]
    masks = [mask for _, mask, _ in loads]
    assert masks == [1 << index for index in range(params.M)], (
        f"{label}: load enables {[hex(mask) for mask in masks]}, expected K[1]..K[{params.M}] one at a time")
    steps = [b[2] - a[2] for a, b in zip(loads, loads[1:])]
    assert all(step == 2 for step in steps), f"{label}: advancing cycles between loads {steps}, expected 2"
    return loads[0][0]


def decode_output(params, word, index):
    """The signed BOUT-bit output of one m_axis word; the pad bits must be its sign extension."""
    value = to_signed(word, params.BOUT)
    assert word == to_unsigned(value, params.m_width), (
        f"output {index}: m_axis_tdata 0x{word:x} is not {value} sign-extended to {params.m_width} bits")
    return value


def model_outputs(params, k, samples):
    filt = LatFilter(params, k)
    outputs = filt.filter(samples)
    return outputs, filt.sat


def check_outputs(params, epoch, k, complete=True, label="stream"):
    """Every output of the epoch equals the model with one set; counts match if complete.

    Returns (outputs, the model's SAT flag over the accepted samples).
    """
    outputs = [decode_output(params, word, index) for index, word in enumerate(epoch.words)]
    assert len(outputs) <= len(epoch.samples), (
        f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs (duplicated output)")
    if complete:
        assert len(outputs) == len(epoch.samples), (
            f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs (dropped sample)")
    expected, sat = model_outputs(params, k, epoch.samples)
    for index, value in enumerate(outputs):
        assert value == expected[index], (
            f"{label}: output {index} is {value}, model {expected[index]} "
            f"(input {epoch.samples[index]}, m_axis edge {epoch.m_edges[index]})")
    return outputs, sat


def switched_run(params, k_old, k_new, samples, switch):
    filt = LatFilter(params, k_old)
    outputs = []
    for index, x in enumerate(samples):
        if index == switch:
            filt.set_bank(k_new)
        outputs.append(filt.step(x)[0])
    return outputs, filt.sat


def find_switch(params, outputs, samples, k_old, k_new, candidates):
    """The indices s among `candidates` for which the outputs are k_old before s and k_new
    from s on, and the length of the prefix that matches k_old alone."""
    old = LatFilter(params, k_old)
    snapshots = {}
    prefix = None
    for index, x in enumerate(samples[:len(outputs)]):
        if index in candidates:
            snapshots[index] = (list(old.state), old.sat)
        value = old.step(x)[0]
        if prefix is None and value != outputs[index]:
            prefix = index
    if prefix is None:
        prefix = len(outputs)
    if len(outputs) in candidates:
        snapshots[len(outputs)] = (list(old.state), old.sat)
    found = []
    for switch in sorted(candidates):
        if switch > prefix or switch not in snapshots:
            continue
        new = LatFilter(params, k_new)
        new.state, new.sat = list(snapshots[switch][0]), snapshots[switch][1]
        if new.filter(samples[switch:len(outputs)]) == outputs[switch:]:
            found.append(switch)
    return found, prefix


def check_switch(params, epoch, k_old, k_new, c_w, c_r, complete=True, label="switch",
                 defined=None):
    """Outputs use k_old, then k_new, from one switch index s with c_w - 2 <= s <= c_r.

    Candidates are the window and `defined` (the specification's switch index from the
    observation points, checked by the caller). Returns (s, matching indices, model SAT flag).
    """
    outputs = [decode_output(params, word, index) for index, word in enumerate(epoch.words)]
    assert len(outputs) <= len(epoch.samples), f"{label}: more outputs than inputs"
    if complete:
        assert len(outputs) == len(epoch.samples), (
            f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs (dropped sample)")
    window = set(range(max(0, c_w - 2), c_r + 1))
    candidates = window | ({defined} if defined is not None else set())
    found, prefix = find_switch(params, outputs, epoch.samples, k_old, k_new, candidates)
    inside = [switch for switch in found if switch in window]
    assert inside, (
        f"{label}: no switch index in the window [c_w-2, c_r] = [{c_w - 2}, {c_r}] makes the "
        f"outputs one set then the other (old-set prefix ends at output {prefix}; matches {found})")
    switch = inside[-1]
    _, sat = switched_run(params, k_old, k_new, epoch.samples, switch)
    return switch, found, sat


class LatTb:
    """One lat_top instance with its bus models, monitor and register and stream routines."""

    def __init__(self, dut, seed, watchdog_cycles, name, axil_master=True):
        self.dut = dut
        self.params = sim_params()
        self.rng = named_rng(seed, set_name())
        self.name = name
        params = self.params
        dut.aresetn.value = 1
        dut.s_axis_tvalid.value = 0
        dut.m_axis_tready.value = 0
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
        self.pad_bits = params.s_width - params.BIN
        self.sink_count = 0

    # ------------------------------------------------------------------ clock and reset
    async def _power_up(self):
        """Fall aresetn before the first clock edge, then start the clock."""
        await Timer(1, unit="ns")
        self.dut.aresetn.value = 0
        await Timer(1, unit="ns")
        Clock(self.dut.aclk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)

    @property
    def edge(self):
        return self.monitor.edge

    async def cycles(self, count):
        await ClockCycles(self.dut.aclk, count)

    async def reset(self, hold_cycles=None):
        """Assert aresetn between edges, check that everything goes idle, release, check readies.

        Returns the epoch that the reset ended.
        """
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
        await Timer(1, unit="ns")
        self._check_reset_idle("right after aresetn fell")
        for _ in range(hold_cycles):
            await RisingEdge(dut.aclk)
            await ReadOnly()
            self._check_reset_idle("while aresetn is low")
        await FallingEdge(dut.aclk)
        await Timer(rng.randint(1, CLOCK_PERIOD_NS // 2 - 1), unit="ns")
        dut.aresetn.value = 1
        for edge in range(1, READY_RISE_EDGE + 1):
            await RisingEdge(dut.aclk)
            await ReadOnly()
            readies = self._readies()
            expected = 1 if edge == READY_RISE_EDGE else 0
            assert all(value == expected for value in readies.values()), (
                f"edge {edge} after aresetn rose: readies {readies}, expected all {expected}")
            assert int(dut.m_axis_tvalid.value) == 0, "m_axis_tvalid high right after reset"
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
    async def write(self, addr, value):
        """A full-word write; returns the response code (OKAY 0, SLVERR 2)."""
        result = await self.master.write(addr, to_unsigned(value, 32).to_bytes(4, "little"))
        assert result is not None, f"write 0x{addr:03x} flushed by a reset"
        return int(result.resp)

    async def write_byte(self, addr, byte_lane, value):
        """A write with only byte `byte_lane` strobed."""
        result = await self.master.write(addr + byte_lane, bytes([value & 0xFF]))
        assert result is not None, f"write 0x{addr:03x} flushed by a reset"
        return int(result.resp)

    async def read(self, addr):
        """A full-word read; returns (data, response code)."""
        result = await self.master.read(addr, 4)
        assert result is not None, f"read 0x{addr:03x} flushed by a reset"
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def write_ok(self, addr, value):
        resp = await self.write(addr, value)
        assert resp == RESP_OKAY, f"write 0x{addr:03x} = 0x{to_unsigned(value, 32):x}: resp {resp}, expected OKAY"

    async def read_ok(self, addr):
        data, resp = await self.read(addr)
        assert resp == RESP_OKAY, f"read 0x{addr:03x}: resp {resp}, expected OKAY"
        return data

    async def program(self, k):
        for index, value in enumerate(k):
            await self.write_ok(REG_K_BASE + 4 * index, value)

    async def commit(self):
        await self.write_ok(REG_COMMIT, COMMIT_START)

    async def wait_not_busy(self):
        """Poll STATUS until BUSY = 0; returns the last STATUS value."""
        for _ in range(STATUS_POLL_LIMIT):
            status = await self.read_ok(REG_STATUS)
            if not status & STATUS_BUSY:
                return status
        raise AssertionError(f"STATUS.BUSY still 1 after {STATUS_POLL_LIMIT} reads")

    async def load_set(self, k):
        """Program, commit and wait; one complete wave must have run."""
        await self.program(k)
        waves_before = self.monitor.wave_count
        await self.commit()
        status = await self.wait_not_busy()
        await RisingEdge(self.dut.aclk)
        assert self.monitor.wave_count == waves_before + 1, (
            f"{self.monitor.wave_count - waves_before} waves for one commit")
        check_wave(self.params, self.monitor.epoch.waves[-1], "load_set")
        return status

    async def read_k(self):
        return [await self.read_ok(REG_K_BASE + 4 * index) for index in range(self.params.M)]

    async def check_k(self, k):
        images = await self.read_k()
        for index, (image, value) in enumerate(zip(images, k)):
            assert image == k_image(self.params, value), (
                f"K[{index + 1}] reads 0x{image:08x}, expected {value} sign-extended "
                f"(0x{k_image(self.params, value):08x})")

    async def check_reset_registers(self):
        status = await self.read_ok(REG_STATUS)
        assert status == 0, f"STATUS 0x{status:x} after reset, expected 0"
        await self.check_k([0] * self.params.M)

    async def check_sat(self, expected, label):
        status = await self.read_ok(REG_STATUS)
        assert bool(status & STATUS_SAT) == expected, (
            f"{label}: STATUS 0x{status:x}, SAT expected {int(expected)} from the model")
        return status

    # ------------------------------------------------------------------ streams
    def send(self, samples):
        """Queue samples on s_axis; the pad bits above BIN carry random junk."""
        params = self.params
        for sample in samples:
            junk = self.rng.getrandbits(self.pad_bits) << params.BIN if self.pad_bits else 0
            word = to_unsigned(sample, params.BIN) | junk
            self.source.send_nowait(AxiStreamFrame(tdata=[word]))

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
        """Wait until `count` samples of this epoch were accepted on s_axis."""
        for _ in range(limit_cycles):
            if len(self.monitor.epoch.samples) >= count:
                return
            await RisingEdge(self.dut.aclk)
        raise AssertionError(f"only {len(self.monitor.epoch.samples)} of {count} samples accepted "
                             f"in {limit_cycles} cycles")

    async def drain(self, limit_cycles=None):
        """Wait until the source is empty and every accepted sample has left on m_axis."""
        params = self.params
        latency = idle_latency(params)
        if limit_cycles is None:
            limit_cycles = 2000 + 50 * latency
        idle_edges = 0
        for _ in range(limit_cycles):
            await RisingEdge(self.dut.aclk)
            epoch = self.monitor.epoch
            if self.source.empty() and self.source.idle() and len(epoch.words) == len(epoch.samples):
                idle_edges += 1
                if idle_edges > latency + 2:
                    self._check_sink_count()
                    return
            else:
                idle_edges = 0
        epoch = self.monitor.epoch
        raise AssertionError(f"drain: {len(epoch.words)} outputs for {len(epoch.samples)} inputs "
                             f"after {limit_cycles} cycles")

    def _check_sink_count(self):
        while not self.sink.empty():
            self.sink.recv_nowait()
            self.sink_count += 1
        assert self.sink_count == len(self.monitor.epoch.words), (
            f"sink received {self.sink_count} beats, monitor {len(self.monitor.epoch.words)}")

    async def wait_frozen(self, limit_cycles):
        """Wait until s_axis_tready is low and advance has been low for a few cycles."""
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


class RawAxiLite:
    """AXI4-Lite driven by hand, for channel orders and strobes a bus model does not produce."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng

    async def _handshake(self, channels):
        """Raise VALID on the named channels; each drops after its handshake edge."""
        dut = self.dut
        open_channels = list(channels)
        for name in open_channels:
            getattr(dut, f"s_axil_{name}valid").value = 1
        while open_channels:
            await ReadOnly()
            done = [name for name in open_channels if int(getattr(dut, f"s_axil_{name}ready").value)]
            await RisingEdge(dut.aclk)
            for name in done:
                getattr(dut, f"s_axil_{name}valid").value = 0
                open_channels.remove(name)

    async def _response(self, channel, delay, limit=200):
        """Wait for VALID, hold READY low `delay` cycles (VALID and payload must hold), take it."""
        dut = self.dut
        valid = getattr(dut, f"s_axil_{channel}valid")
        ready = getattr(dut, f"s_axil_{channel}ready")
        payload = [getattr(dut, f"s_axil_{channel}resp")]
        if channel == "r":
            payload.append(dut.s_axil_rdata)
        ready.value = 0
        held = None
        for _ in range(limit):
            await ReadOnly()
            if int(valid.value):
                values = [int(handle.value) for handle in payload]
                if held is None:
                    held = [values, 0]
                assert values == held[0], f"{channel.upper()} payload changed while held: {held[0]} -> {values}"
                if held[1] >= delay:
                    await RisingEdge(dut.aclk)
                    ready.value = 1
                    await ReadOnly()
                    assert int(valid.value), f"{channel.upper()}VALID dropped before {channel.upper()}READY"
                    await RisingEdge(dut.aclk)
                    ready.value = 0
                    return values
                held[1] += 1
            elif held is not None:
                raise AssertionError(f"{channel.upper()}VALID dropped before {channel.upper()}READY")
            await RisingEdge(dut.aclk)
        raise AssertionError(f"no {channel.upper()}VALID within {limit} cycles")

    async def write(self, addr, data, strb=0xF, order="together", gap=0, b_delay=0):
        dut = self.dut
        await RisingEdge(dut.aclk)
        dut.s_axil_awaddr.value = addr
        dut.s_axil_awprot.value = self.rng.getrandbits(3)
        dut.s_axil_wdata.value = to_unsigned(data, 32)
        dut.s_axil_wstrb.value = strb
        if order == "together":
            await self._handshake(["aw", "w"])
        else:
            first, second = ("aw", "w") if order == "aw_first" else ("w", "aw")
            await self._handshake([first])
            for _ in range(gap):
                await RisingEdge(dut.aclk)
            await self._handshake([second])
        resp, = await self._response("b", b_delay)
        return resp

    async def read(self, addr, r_delay=0):
        dut = self.dut
        await RisingEdge(dut.aclk)
        dut.s_axil_araddr.value = addr
        dut.s_axil_arprot.value = self.rng.getrandbits(3)
        await self._handshake(["ar"])
        resp, data = await self._response("r", r_delay)
        return data, resp
