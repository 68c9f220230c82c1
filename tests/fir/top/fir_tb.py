"""Top-level testbench library for fir_top.

Clock and reset, the cocotbext-axi bus models, an edge-accurate monitor of every handshake and
of the specification's observation points, a scoreboard against the bit-true model, cover
points and a cycle watchdog.
"""

import json
import logging
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSink,
                           AxiStreamSource)

from dspbench import ToggleCounter, collect_signals  # noqa: F401  (re-exported to the tests)
from fir_model import FirFilter, FirParams, tap_abs_sum, to_signed, to_unsigned

CLOCK_PERIOD_NS = 10

REG_STATUS = 0x000
REG_COMMIT = 0x004
REG_QOUT = 0x008
REG_COEFF_BASE = 0x400
STATUS_BUSY = 0x1
STATUS_REJECTED = 0x2
COMMIT_START = 0x1
RESP_OKAY = 0
RESP_SLVERR = 2

READY_RISE_EDGE = 3          # ready outputs rise on the third edge after aresetn rises
STATUS_POLL_LIMIT = 2000     # STATUS reads before a commit that never finishes fails the test

COVER_COUNTS = {}            # cover point name -> hits, over every test of one simulation


def params_from_env():
    """The parameter set of this simulation, passed by the pytest entry as JSON."""
    return FirParams(**json.loads(os.environ["FIR_PARAMS"]))


def cover(name, hits=1):
    COVER_COUNTS[name] = COVER_COUNTS.get(name, 0) + hits


def bound_reachable(params):
    """True if N taps can reach the bound (all taps at -2^(BCOEFF-1) sum to it or more)."""
    return params.N * (1 << (params.BCOEFF - 1)) >= params.sum_bound


def stall_reachable_passes(params):
    """Pass indices at which the engine can freeze under the specification's advance equation.

    advance falls only in the cycle a result enters the round stage with the output buffer
    full (edge a+P+4+T for the output whose pass 0 issued at a+1). The next output issues its
    pass 0 at a+P+1 at the earliest, so it can be frozen at pass 3+T at most.
    """
    return list(range(min(params.P, 4 + params.tree_stages)))


def required_cover_points(params):
    reachable = stall_reachable_passes(params)
    names = [f"stall at pass {index}" for index in reachable]
    if params.R < params.L and params.P - 1 in reachable:
        names.append("ragged pass stalled")
    names += ["swap while m_axis stalled", "reset while streaming"]
    if bound_reachable(params):
        names += ["accept at bound", "reject at bound+1"]
    return names


def taps_with_abs_sum(params, total, rng):
    """A tap set whose sum of |b_i| is exactly `total` (full-scale taps first, random signs)."""
    full_scale = 1 << (params.BCOEFF - 1)
    assert 0 <= total <= params.N * full_scale, f"sum {total} not reachable with N = {params.N}"
    taps = []
    remaining = total
    for _ in range(params.N):
        magnitude = min(remaining, full_scale)
        remaining -= magnitude
        if magnitude == full_scale:
            taps.append(-magnitude)   # +2^(BCOEFF-1) is not representable
        else:
            taps.append(magnitude if rng.random() < 0.5 else -magnitude)
    rng.shuffle(taps)
    assert tap_abs_sum(taps) == total
    return taps


def random_taps(params, rng, fraction=0.9):
    """Random taps whose |b| sum stays below `fraction` of the bound."""
    full_scale = 1 << (params.BCOEFF - 1)
    limit = min(full_scale - 1, int(fraction * (params.sum_bound - 1)) // params.N)
    limit = max(limit, 1)
    return [rng.randint(-limit, limit) for _ in range(params.N)]


def random_samples(params, rng, count):
    low = -(1 << (params.BIN - 1))
    high = (1 << (params.BIN - 1)) - 1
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


class Epoch:
    """Everything the ports showed between two resets, with the edge numbers of the handshakes."""

    def __init__(self, start_edge):
        self.start_edge = start_edge
        self.s_edges = []
        self.samples = []
        self.m_edges = []
        self.words = []
        self.writes = []     # dicts: addr, data, strb, b_edge, resp
        self.reads = []      # dicts: addr, ar_edge, r_edge, data, resp
        self.swap_edges = []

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


class PortMonitor:
    """Samples every bus and the observation points in ReadOnly after each edge.

    A value pair seen after edge e is a handshake on edge e+1, unless a reset was asserted
    in between (the asynchronous reset drops the readies before that edge).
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
        self.stall_cycles = [0] * self.params.P
        self.commit_pending_stalled = None   # None: no commit open; else: a stall seen meanwhile
        self.advance_low_cycles = 0
        self.swap_count = 0
        self.stream_ctl = self.dut.u_stream_ctl
        self.commit_check = self.dut.u_commit_check

    def new_epoch(self):
        """Called as aresetn falls: every sample in flight is discarded."""
        old = self.epoch
        self.reset_generation += 1
        self.epoch = Epoch(self.edge)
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
        sample["advance"] = int(self.stream_ctl.ctl_advance.value)
        sample["valid_s1"] = int(self.stream_ctl.ctl_valid_s1.value)
        sample["pass_s1"] = int(self.stream_ctl.ctl_pass_idx_s1.value)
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
            write = {"addr": addr, "data": data, "strb": strb, "b_edge": edge, "resp": sample["b"]}
            epoch.writes.append(write)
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
        if not sample["advance"]:
            self.advance_low_cycles += 1
            if sample["valid_s1"]:
                pass_index = sample["pass_s1"]
                assert pass_index < params.P, f"edge {edge}: issued pass index {pass_index} >= P"
                self.stall_cycles[pass_index] += 1
                cover(f"stall at pass {pass_index}")
                if pass_index == params.P - 1 and params.R < params.L:
                    cover("ragged pass stalled")
            if sample["m_stalled"] and self.commit_pending_stalled is not None:
                self.commit_pending_stalled = True
        if sample["swap"]:
            epoch.swap_edges.append(edge)
            self.swap_count += 1
            if self.commit_pending_stalled:
                cover("swap while m_axis stalled")
            self.commit_pending_stalled = None


def decode_output(params, word, index):
    """The signed BOUT-bit output of one m_axis word; the pad bits must be its sign extension."""
    value = to_signed(word, params.BOUT)
    assert word == to_unsigned(value, params.m_width), (
        f"output {index}: m_axis_tdata 0x{word:x} is not {value} sign-extended to {params.m_width} bits")
    return value


def expected_outputs(params, samples, taps, qout):
    return FirFilter(params, taps, qout).filter(samples)


def check_outputs(params, epoch, taps, qout, complete=True, label="stream"):
    """Every output of the epoch equals the model with one bank; counts match if complete."""
    outputs = [decode_output(params, word, index) for index, word in enumerate(epoch.words)]
    assert len(outputs) <= len(epoch.samples), (
        f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs (duplicated output)")
    if complete:
        assert len(outputs) == len(epoch.samples), (
            f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs (dropped sample)")
    expected = expected_outputs(params, epoch.samples, taps, qout)
    for index, value in enumerate(outputs):
        assert value == expected[index], (
            f"{label}: output {index} is {value}, model {expected[index]} "
            f"(input {epoch.samples[index]}, m_axis edge {epoch.m_edges[index]})")
    return outputs


def check_switch(params, epoch, bank_old, bank_new, c_w, c_r, complete=True, label="switch"):
    """Outputs use the old bank, then the new one, from one switch index s in [c_w-2, c_r]."""
    outputs = [decode_output(params, word, index) for index, word in enumerate(epoch.words)]
    assert len(outputs) <= len(epoch.samples), f"{label}: more outputs than inputs"
    if complete:
        assert len(outputs) == len(epoch.samples), (
            f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs (dropped sample)")
    old = expected_outputs(params, epoch.samples, *bank_old)
    new = expected_outputs(params, epoch.samples, *bank_new)
    prefix_old = 0
    while prefix_old < len(outputs) and outputs[prefix_old] == old[prefix_old]:
        prefix_old += 1
    suffix_new = len(outputs)
    while suffix_new > 0 and outputs[suffix_new - 1] == new[suffix_new - 1]:
        suffix_new -= 1
    assert suffix_new <= prefix_old, (
        f"{label}: output {prefix_old} matches neither bank in order "
        f"(seen {outputs[prefix_old]}, old {old[prefix_old]}, new {new[prefix_old]}); "
        f"old-bank prefix {prefix_old}, new-bank suffix from {suffix_new}")
    low = max(suffix_new, c_w - 2)
    high = min(prefix_old, c_r)
    assert low <= high, (
        f"{label}: switch index in [{suffix_new}, {prefix_old}] outside the window "
        f"[c_w-2, c_r] = [{c_w - 2}, {c_r}]")
    return low, high


class Watchdog:
    def __init__(self, clock, cycles, name):
        self.task = cocotb.start_soon(self._run(clock, cycles, name))

    @staticmethod
    async def _run(clock, cycles, name):
        await ClockCycles(clock, cycles)
        raise AssertionError(f"watchdog: {name} exceeded {cycles} cycles")


class FirTb:
    """One fir_top instance with its bus models, monitor and register and stream routines."""

    def __init__(self, dut, seed, watchdog_cycles, name, axil_master=True):
        self.dut = dut
        self.params = params_from_env()
        self.rng = random.Random(seed)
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
        """Fall aresetn before the first clock edge, then start the clock.

        The falling edge clears every flop with an asynchronous reset, so no checker ever
        samples the random power-up state at a clock edge.
        """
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
        self.source.clear()   # the upstream source is reset with the core: its queue is dropped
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

    async def program(self, taps, qout):
        """Write the shadow bank: every tap, then QOUT."""
        for index, tap in enumerate(taps):
            await self.write_ok(REG_COEFF_BASE + 4 * index, tap)
        await self.write_ok(REG_QOUT, qout)

    async def commit(self):
        await self.write_ok(REG_COMMIT, COMMIT_START)

    async def wait_not_busy(self):
        """Poll STATUS until BUSY = 0; returns the last STATUS value."""
        for _ in range(STATUS_POLL_LIMIT):
            status = await self.read_ok(REG_STATUS)
            if not status & STATUS_BUSY:
                return status
        raise AssertionError(f"STATUS.BUSY still 1 after {STATUS_POLL_LIMIT} reads")

    async def load_bank(self, taps, qout, expect_accept=True):
        """Program, commit and wait; check REJECTED against the expectation."""
        await self.program(taps, qout)
        swaps_before = self.monitor.swap_count
        await self.commit()
        status = await self.wait_not_busy()
        rejected = bool(status & STATUS_REJECTED)
        assert rejected != expect_accept, (
            f"commit of a set with sum|b| = {tap_abs_sum(taps)} (bound {self.params.sum_bound}): "
            f"STATUS 0x{status:x}, expected {'accept' if expect_accept else 'reject'}")
        swaps = self.monitor.swap_count - swaps_before
        assert swaps == (1 if expect_accept else 0), f"{swaps} swaps seen for one commit"
        return status

    async def read_registers(self):
        """(STATUS, QOUT, [COEFF images]) as read over AXI4-Lite."""
        status = await self.read_ok(REG_STATUS)
        qout = await self.read_ok(REG_QOUT)
        images = [await self.read_ok(REG_COEFF_BASE + 4 * index) for index in range(self.params.N)]
        return status, qout, images

    async def check_registers(self, taps, qout, status=None):
        """Shadow taps read sign-extended to 32 bits, QOUT and optionally STATUS as expected."""
        read_status, read_qout, images = await self.read_registers()
        if status is not None:
            assert read_status == status, f"STATUS 0x{read_status:x}, expected 0x{status:x}"
        assert read_qout == qout, f"QOUT {read_qout}, expected {qout}"
        for index, (image, tap) in enumerate(zip(images, taps)):
            assert image == to_unsigned(tap, 32), (
                f"COEFF[{index}] reads 0x{image:08x}, expected {tap} sign-extended (0x{to_unsigned(tap, 32):08x})")

    async def check_reset_registers(self):
        await self.check_registers([0] * self.params.N, self.params.qout_reset, status=0)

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
        if limit_cycles is None:
            limit_cycles = 1000 + 50 * params.latency
        idle_edges = 0
        for _ in range(limit_cycles):
            await RisingEdge(self.dut.aclk)
            epoch = self.monitor.epoch
            if self.source.empty() and self.source.idle() and len(epoch.words) == len(epoch.samples):
                idle_edges += 1
                if idle_edges > params.latency + 2:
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

    async def wait_engine_frozen(self, limit_cycles):
        """Wait until s_axis_tready is low and ctl_advance has been low for a few cycles."""
        frozen = 0
        for _ in range(limit_cycles):
            await RisingEdge(self.dut.aclk)
            await ReadOnly()
            if not int(self.dut.u_stream_ctl.ctl_advance.value) and not int(self.dut.s_axis_tready.value):
                frozen += 1
                if frozen >= 4:
                    await RisingEdge(self.dut.aclk)
                    return
            else:
                frozen = 0
        raise AssertionError(f"pipeline did not fill within {limit_cycles} cycles with m_axis held")
