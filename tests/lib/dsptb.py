"""Top-level testbench routines shared by every block: cover points, stream pause patterns, the
AXI4-Stream and AXI4-Lite port monitor, a hand-driven AXI4-Lite master, the testbench base class
with clock and reset, register access with response checks and stream flow control, the
idle-toggle check, the cover summary of a simulation and the assertion-rewriting scope of its
pytest entry.

A block's testbench library subclasses PortMonitor (its epoch record and observation points)
and DspTb (its parameters, register map and reset timing), and keeps only what is its own: the
scoreboard against its model and its register-level routines.
"""

import contextlib
import json
import logging
import os
from pathlib import Path

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSink,
                           AxiStreamSource)

from dspbench import CLOCK_PERIOD_NS, ToggleCounter, Watchdog, start_clock

RESP_OKAY = 0
RESP_SLVERR = 2
AXIL_WORD_MASK = ~0x3        # the register port decodes word addresses: bits 1:0 are ignored

STREAM_READIES = ("s_axis_tready",)
AXIL_READIES = ("s_axil_awready", "s_axil_wready", "s_axil_arready")
# Outputs that are low while aresetn is low, whatever the block.
RESET_IDLE_OUTPUTS = ("m_axis_tvalid", "s_axil_bvalid", "s_axil_rvalid") + STREAM_READIES + AXIL_READIES
AXIL_MASTER_INPUTS = ("awvalid", "wvalid", "bready", "arvalid", "rready", "awaddr", "awprot", "wdata",
                      "wstrb", "araddr", "arprot")

COVER_COUNTS = {}            # cover point name -> hits, over every test of one simulation
RESULTS_FILE = "top_results.json"   # the cover counts and measurements of one simulation
ASSERTION_REWRITE_ENV = "COCOTB_REWRITE_ASSERTION_FILES"


def cover(name, hits=1):
    """Count a hit of cover point `name` (the block's test reports COVER_COUNTS at the end)."""
    COVER_COUNTS[name] = COVER_COUNTS.get(name, 0) + hits


async def cover_summary(dut, required, measurements, other_cover=False):
    """The closing test of a simulation: log the hits of every required cover point, write them
    with the measurements (and, with `other_cover`, the hits of every other point) to
    RESULTS_FILE in the build folder, and fail if a required point was never hit."""
    start_clock(dut.aclk)
    Watchdog(dut.aclk, 10, "test_cover_summary")
    counts = {name: COVER_COUNTS.get(name, 0) for name in required}
    for name, hits in counts.items():
        dut._log.info(f"cover {name}: {hits}")
    results = {"cover": counts}
    if other_cover:
        results["other_cover"] = {name: hits for name, hits in COVER_COUNTS.items() if name not in counts}
    results["measurements"] = measurements
    Path(RESULTS_FILE).write_text(json.dumps(results, indent=1, default=str))
    await ClockCycles(dut.aclk, 2)
    missed = [name for name, hits in counts.items() if hits == 0]
    assert not missed, f"cover points not hit: {missed}"


async def check_idle_toggles(dut, signals, cycles, label):
    """No signal of `signals` (collect_signals) changes in `cycles` cycles with the block idle;
    logs the count and returns it (0)."""
    counter = ToggleCounter(signals)
    toggles = await counter.count(dut.aclk, cycles)
    worst = sorted(counter.toggles.items(), key=lambda item: -item[1])[:10]
    dut._log.info(f"{label}: {toggles} toggles in {cycles} idle cycles")
    assert toggles == 0, f"{label}: {toggles} toggles in {cycles} idle cycles: {worst}"
    return toggles


@contextlib.contextmanager
def rewrite_assertions_only(files):
    """pytest entry: cocotb rewrites the assertions of `files` (space-separated names) only,
    not of every module the simulation imports, which costs CPU."""
    previous = os.environ.get(ASSERTION_REWRITE_ENV)
    os.environ[ASSERTION_REWRITE_ENV] = files
    try:
        yield
    finally:
        if previous is None:
            del os.environ[ASSERTION_REWRITE_ENV]
        else:
            os.environ[ASSERTION_REWRITE_ENV] = previous


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def _unsigned(value, bits):
    return value & ((1 << bits) - 1)


# ------------------------------------------------------------------------------ pause patterns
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


# ------------------------------------------------------------------------------ scoreboard helpers
def decode_output(word, bits, width, index):
    """The signed `bits`-bit value of an m_axis word; its `width`-bits pad must sign-extend it."""
    value = _signed(word, bits)
    assert word == _unsigned(value, width), (
        f"output {index}: m_axis_tdata 0x{word:x} is not {value} sign-extended to {width} bits")
    return value


def check_counts(outputs, inputs, complete=True, label="stream"):
    """No output without its input; with `complete`, one output for every input."""
    assert outputs <= inputs, f"{label}: {outputs} outputs for {inputs} inputs (duplicated output)"
    if complete:
        assert outputs == inputs, f"{label}: {outputs} outputs for {inputs} inputs (dropped sample)"


def switch_bounds(outputs, old, new, label="switch", what="bank"):
    """(p, s): outputs[:p] match `old`, outputs[s:] match `new`; fails unless s <= p, that is
    unless one switch index explains every output."""
    prefix_old = 0
    while prefix_old < len(outputs) and outputs[prefix_old] == old[prefix_old]:
        prefix_old += 1
    suffix_new = len(outputs)
    while suffix_new > 0 and outputs[suffix_new - 1] == new[suffix_new - 1]:
        suffix_new -= 1
    assert suffix_new <= prefix_old, (
        f"{label}: output {prefix_old} matches neither {what} in order "
        f"(seen {outputs[prefix_old]}, old {old[prefix_old]}, new {new[prefix_old]}); "
        f"old-{what} prefix {prefix_old}, new-{what} suffix from {suffix_new}")
    return prefix_old, suffix_new


# ------------------------------------------------------------------------------ records
class StreamEpoch:
    """Everything the ports showed between two resets, with the edge numbers of the handshakes.

    The class attributes name the block's COMMIT and STATUS registers for the commit window, and
    the write edge the window starts from ("b_edge": the B handshake, or "exec_edge": the edge
    the response was presented, with `WINDOW_FROM_INCLUSIVE` for a STATUS read on that edge).
    """

    REG_COMMIT = 0x004
    COMMIT_START = 0x1
    REG_STATUS = 0x000
    STATUS_BUSY = 0x1
    WINDOW_FROM = "b_edge"
    WINDOW_FROM_INCLUSIVE = False

    def __init__(self, start_edge):
        self.start_edge = start_edge
        self.s_edges = []
        self.samples = []
        self.tlasts = []
        self.m_edges = []
        self.words = []
        self.m_lasts = []
        self.writes = []     # dicts: addr, data, strb, exec_edge, b_edge, resp
        self.reads = []      # dicts: addr, ar_edge, r_edge, data, resp
        self.swap_edges = []

    def accepted_up_to(self, edge):
        return sum(1 for e in self.s_edges if e <= edge)

    def accepted_before(self, edge):
        return sum(1 for e in self.s_edges if e < edge)

    def is_commit_write(self, write):
        """An accepted COMMIT write with byte 0 strobed and START set."""
        return write["addr"] == self.REG_COMMIT and write["resp"] == RESP_OKAY and \
            write["strb"] & 0x1 and bool(write["data"] & self.COMMIT_START)

    def commit_writes(self):
        return [write for write in self.writes if self.is_commit_write(write)]

    def last_commit_write(self):
        writes = self.commit_writes()
        assert writes, "no accepted COMMIT write in this epoch"
        return writes[-1]

    def commit_window(self, commit_write):
        """(c_w, c_r) of the specification's swap-point bound for one COMMIT write."""
        start = commit_write[self.WINDOW_FROM]
        c_w = self.accepted_up_to(start)
        for read in self.reads:
            after = read["ar_edge"] >= start if self.WINDOW_FROM_INCLUSIVE else read["ar_edge"] > start
            if read["addr"] == self.REG_STATUS and after and read["resp"] == RESP_OKAY and \
                    not read["data"] & self.STATUS_BUSY:
                return c_w, self.accepted_before(read["ar_edge"])
        raise AssertionError("no STATUS read with BUSY = 0 after the COMMIT write")


class PortMonitor:
    """Samples every bus in ReadOnly after each edge and records the handshakes in an epoch.

    A value pair seen after edge e is a handshake on edge e+1, unless a reset was asserted in
    between (the asynchronous reset drops the readies before that edge). A write executes on the
    edge its response is presented (BVALID rises, or stays high after a B handshake); its record
    carries that edge (exec_edge) and the B handshake edge (b_edge). Subclasses give the epoch
    (make_epoch) and the observation points (sample_points, after_sample, apply_points).
    """

    HAS_TLAST = False
    TRACK_COMMIT_STALL = False   # True: each COMMIT.START write opens the commit-stall watch

    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        self.params = tb.params
        self.edge = 0
        self.reset_generation = 0
        self.commit_pending_stalled = None   # None: no commit open; else: an m_axis stall seen meanwhile
        self.epoch = self.make_epoch(0)
        self._clear_bus_state()

    def make_epoch(self, start_edge):
        return StreamEpoch(start_edge)

    def _clear_bus_state(self):
        self.aw_queue, self.w_queue, self.ar_queue, self.exec_queue = [], [], [], []
        self.bvalid_seen = False
        self.b_taken = False

    def new_epoch(self):
        """Called as aresetn falls: everything in flight is discarded. Returns the old epoch."""
        old = self.epoch
        self.reset_generation += 1
        self.epoch = self.make_epoch(self.edge)
        self._clear_bus_state()
        self.commit_pending_stalled = None
        self.epoch_started()
        return old

    def epoch_started(self):
        """Hook: block state to clear with a new epoch."""

    def in_flight(self):
        return len(self.epoch.samples) - len(self.epoch.words)

    # The "swap while m_axis stalled" cover point: a commit open across an m_axis stall that
    # froze the engine, then its swap. With TRACK_COMMIT_STALL, on_write_done opens the watch;
    # the block's apply_points calls the other two.
    def track_commit_write(self, write):
        """A COMMIT.START write opens the watch."""
        if self.epoch.is_commit_write(write):
            self.commit_pending_stalled = False

    def track_commit_stall(self, sample):
        """From apply_points, on a cycle with the engine's advance low: an m_axis stall counts."""
        if sample["m_stalled"] and self.commit_pending_stalled is not None:
            self.commit_pending_stalled = True

    def track_commit_swap(self):
        """From apply_points, on the swap: the cover point if a stall came first; the watch closes."""
        if self.commit_pending_stalled:
            cover("swap while m_axis stalled")
        self.commit_pending_stalled = None

    async def watch(self):
        dut = self.dut
        pending = None
        while True:
            await RisingEdge(dut.aclk)
            self.edge += 1
            if pending is not None and pending["generation"] == self.reset_generation and \
                    int(dut.aresetn.value) == 1:
                self.apply(pending, self.edge)
            pending = None
            await ReadOnly()
            if int(dut.aresetn.value) == 1:
                pending = self.sample()
                self._observe_response(self.edge)
                self.after_sample(pending, self.edge)
            else:
                self.bvalid_seen = False
                self.b_taken = False

    def sample(self):
        dut = self.dut
        sample = {"generation": self.reset_generation}
        s_valid = int(dut.s_axis_tvalid.value)
        if s_valid and int(dut.s_axis_tready.value):
            sample["s"] = (int(dut.s_axis_tdata.value), int(dut.s_axis_tlast.value) if self.HAS_TLAST else 0)
        elif s_valid:
            sample["s_blocked"] = True
        m_valid = int(dut.m_axis_tvalid.value)
        m_ready = int(dut.m_axis_tready.value)
        sample["m_valid"] = m_valid
        sample["m_stalled"] = bool(m_valid and not m_ready)
        if m_valid and m_ready:
            sample["m"] = (int(dut.m_axis_tdata.value), int(dut.m_axis_tlast.value) if self.HAS_TLAST else 0)
        if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value):
            sample["aw"] = int(dut.s_axil_awaddr.value)
        if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value):
            sample["w"] = (int(dut.s_axil_wdata.value), int(dut.s_axil_wstrb.value))
        sample["bvalid"] = int(dut.s_axil_bvalid.value)
        if sample["bvalid"] and int(dut.s_axil_bready.value):
            sample["b"] = int(dut.s_axil_bresp.value)
        if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
            sample["ar"] = int(dut.s_axil_araddr.value)
        if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
            sample["r"] = (int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value))
        self.sample_points(sample)
        return sample

    def sample_points(self, sample):
        """Hook: add the block's observation points to `sample` (same ReadOnly)."""

    def after_sample(self, sample, edge):
        """Hook: what became true on edge `edge` (called in ReadOnly, after sample())."""

    def _observe_response(self, edge):
        bvalid = bool(int(self.dut.s_axil_bvalid.value))
        if bvalid and (not self.bvalid_seen or self.b_taken):
            assert self.aw_queue and self.w_queue, f"edge {edge}: write response without AW and W"
            addr = self.aw_queue.pop(0)
            data, strb = self.w_queue.pop(0)
            write = {"addr": addr, "data": data, "strb": strb, "exec_edge": edge, "b_edge": None,
                     "resp": int(self.dut.s_axil_bresp.value)}
            self.exec_queue.append(write)
            self.on_write_executed(write)
        self.bvalid_seen = bvalid
        self.b_taken = False

    def on_write_executed(self, write):
        """Hook: a write executed (its response presented; b_edge not known yet)."""

    def on_write_done(self, write):
        """Hook: the write's B handshake; by default the write joins the epoch's record (and,
        with TRACK_COMMIT_STALL, a COMMIT.START write opens the commit-stall watch)."""
        self.epoch.writes.append(write)
        if self.TRACK_COMMIT_STALL:
            self.track_commit_write(write)

    def on_s_beat(self, data, last, edge):
        self.epoch.s_edges.append(edge)
        self.epoch.samples.append(_signed(data, self.tb.in_bits))
        self.epoch.tlasts.append(last)

    def on_m_beat(self, data, last, edge):
        self.epoch.m_edges.append(edge)
        self.epoch.words.append(data)
        self.epoch.m_lasts.append(last)

    def apply(self, sample, edge):
        epoch = self.epoch
        if "s" in sample:
            self.on_s_beat(*sample["s"], edge)
        if "m" in sample:
            self.on_m_beat(*sample["m"], edge)
        if "aw" in sample:
            self.aw_queue.append(sample["aw"] & AXIL_WORD_MASK)
        if "w" in sample:
            self.w_queue.append(sample["w"])
        if "b" in sample:
            assert self.exec_queue, f"edge {edge}: B handshake without a presented write response"
            write = self.exec_queue.pop(0)
            assert write["resp"] == sample["b"], (
                f"edge {edge}: BRESP {sample['b']} at the handshake, {write['resp']} when presented")
            write["b_edge"] = edge
            self.b_taken = True
            self.on_write_done(write)
        if "ar" in sample:
            self.ar_queue.append((sample["ar"] & AXIL_WORD_MASK, edge))
        if "r" in sample:
            assert self.ar_queue, f"edge {edge}: R handshake without AR"
            addr, ar_edge = self.ar_queue.pop(0)
            data, resp = sample["r"]
            epoch.reads.append({"addr": addr, "ar_edge": ar_edge, "r_edge": edge, "data": data,
                                "resp": resp})
        self.apply_points(sample, edge)

    def apply_points(self, sample, edge):
        """Hook: the block's observation points of a sample, on the edge they took effect."""


# ------------------------------------------------------------------------------ hand-driven AXI4-Lite
class RawAxiLite:
    """AXI4-Lite driven by hand: channel orders, strobes (holes, WSTRB = 0) and response delays
    that a bus model does not produce; VALID and payload must hold until READY."""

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
        name = channel.upper()
        for _ in range(limit):
            await ReadOnly()
            if int(valid.value):
                values = [int(handle.value) for handle in payload]
                if held is None:
                    held = [values, 0]
                assert values == held[0], f"{name} payload changed while held: {held[0]} -> {values}"
                if held[1] >= delay:
                    await RisingEdge(dut.aclk)
                    ready.value = 1
                    await ReadOnly()
                    assert int(valid.value), f"{name}VALID dropped before {name}READY"
                    await RisingEdge(dut.aclk)
                    ready.value = 0
                    return values
                held[1] += 1
            elif held is not None:
                raise AssertionError(f"{name}VALID dropped before {name}READY")
            await RisingEdge(dut.aclk)
        raise AssertionError(f"no {name}VALID within {limit} cycles")

    async def write(self, addr, data, strb=0xF, order="together", gap=0, b_delay=0):
        """One write: AW and W together, or "aw_first"/"w_first" `gap` cycles apart; returns BRESP."""
        dut = self.dut
        await RisingEdge(dut.aclk)
        dut.s_axil_awaddr.value = addr
        dut.s_axil_awprot.value = self.rng.getrandbits(3)
        dut.s_axil_wdata.value = _unsigned(data, 32)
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
        """One read, RREADY held low `r_delay` cycles; returns (data, RRESP)."""
        dut = self.dut
        await RisingEdge(dut.aclk)
        dut.s_axil_araddr.value = addr
        dut.s_axil_arprot.value = self.rng.getrandbits(3)
        await self._handshake(["ar"])
        resp, data = await self._response("r", r_delay)
        return data, resp

    async def hold_write_response(self, addr, data, cycles=4):
        """A full-word write whose B response is left waiting: BREADY low, AW and W together,
        BVALID checked high `cycles` edges after the handshake; returns one edge later."""
        dut = self.dut
        dut.s_axil_bready.value = 0
        await RisingEdge(dut.aclk)
        dut.s_axil_awaddr.value = addr
        dut.s_axil_wdata.value = _unsigned(data, 32)
        dut.s_axil_wstrb.value = 0xF
        await self._handshake(["aw", "w"])
        for _ in range(cycles):
            await RisingEdge(dut.aclk)
        await ReadOnly()
        assert int(dut.s_axil_bvalid.value) == 1, "no B response for a write"
        await RisingEdge(dut.aclk)


# ------------------------------------------------------------------------------ the testbench
class DspTb:
    """One block top with its bus models and monitor: clock and reset, register access with
    response checks, stream flow control and drain.

    The class attributes are where blocks differ: the reset release timing of the readies, the
    STATUS/COMMIT registers, the STATUS poll limit, the drain margin and the cycles of a frozen
    engine. Hooks: make_monitor, reset_covers, on_reset, drain_latency, drain_limit,
    advance_handle, input_word.
    """

    POWER_UP_IMMEDIATE = False   # drive aclk/aresetn/valid/ready before the first evaluation
    READY_LOW_EDGES = 2          # readies low on edges 1..this after aresetn rises
    READY_HIGH_EDGE = 3          # and high from this edge on
    READY_CHECK_EDGES = 3        # edges checked after aresetn rises
    S_READY_AFTER_RESET = True   # False: s_axis_tready stays low after reset (block disabled)
    REG_STATUS = 0x000
    STATUS_BUSY = 0x1
    REG_COMMIT = 0x004
    COMMIT_START = 0x1
    STATUS_POLL_LIMIT = 2000     # STATUS reads before a commit that never finishes fails the test
    DRAIN_MARGIN = 2             # idle edges past the latency before a drain is complete
    FROZEN_CYCLES = 4            # cycles of advance low that count as a frozen engine

    def __init__(self, dut, params, rng, watchdog_cycles, name, in_bits, in_width, axil_master=True):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.name = name
        if self.POWER_UP_IMMEDIATE:
            # Clock low and aresetn high before the first evaluation: no edge at time zero.
            dut.aclk.value = Immediate(0)
            dut.aresetn.value = Immediate(1)
            dut.s_axis_tvalid.value = Immediate(0)
            dut.m_axis_tready.value = Immediate(0)
        else:
            dut.aresetn.value = 1
            dut.s_axis_tvalid.value = 0
            dut.m_axis_tready.value = 0
        cocotb.start_soon(self._power_up())
        self.watchdog = Watchdog(dut.aclk, watchdog_cycles, name)
        for bus in ("s_axil", "s_axis", "m_axis"):
            logging.getLogger(f"cocotb.{dut._name}.{bus}").setLevel(logging.WARNING)
        self.master = None
        self.raw = None
        if axil_master:
            self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.aclk, dut.aresetn,
                                        reset_active_level=False)
        else:
            for signal in AXIL_MASTER_INPUTS:
                getattr(dut, f"s_axil_{signal}").value = 0
            self.raw = RawAxiLite(dut, rng)
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.aclk, dut.aresetn,
                                      reset_active_level=False, byte_lanes=1)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.aclk, dut.aresetn,
                                  reset_active_level=False, byte_lanes=1)
        self.in_bits = in_bits
        self.pad_bits = in_width - in_bits
        self.sink_count = 0
        self.monitor = self.make_monitor()
        cocotb.start_soon(self.monitor.watch())

    def make_monitor(self):
        """Hook: the block's PortMonitor."""
        return PortMonitor(self)

    # -------------------------------------------------------------- clock and reset
    async def _power_up(self):
        """aresetn falls before the first clock edge, then the clock starts: the falling edge
        clears every flop with an asynchronous reset, so no checker samples the power-up state."""
        await Timer(1, unit="ns")
        self.dut.aresetn.value = 0
        await Timer(1, unit="ns")
        start_clock(self.dut.aclk, start_high=False)

    @property
    def edge(self):
        return self.monitor.edge

    @property
    def epoch(self):
        return self.monitor.epoch

    async def cycles(self, count):
        await ClockCycles(self.dut.aclk, count)

    def streaming(self):
        """True while samples are queued or in flight."""
        return self.monitor.in_flight() > 0 or not self.source.empty()

    def reset_covers(self):
        """Hook: cover points of the state a reset interrupts (called just before aresetn falls)."""
        if self.streaming():
            cover("reset while streaming")

    def on_reset(self):
        """Hook: the block's expectations return to reset (called as aresetn falls)."""

    async def reset(self, hold_cycles=None):
        """Assert aresetn between edges, check that every output goes idle at once, release it,
        check the readies' release timing. Returns the epoch that the reset ended."""
        dut = self.dut
        rng = self.rng
        if hold_cycles is None:
            hold_cycles = rng.randint(2, 5)
        await RisingEdge(dut.aclk)
        await Timer(rng.randint(1, CLOCK_PERIOD_NS - 1), unit="ns")
        self.reset_covers()
        dut.aresetn.value = 0
        self.source.clear()   # the upstream source is reset with the block: its queue is dropped
        old_epoch = self.monitor.new_epoch()
        self.on_reset()
        await Timer(1, unit="ns")
        self.check_reset_idle("right after aresetn fell")
        for _ in range(hold_cycles):
            await RisingEdge(dut.aclk)
            await ReadOnly()
            self.check_reset_idle("while aresetn is low")
        await FallingEdge(dut.aclk)
        await Timer(rng.randint(1, CLOCK_PERIOD_NS // 2 - 1), unit="ns")
        dut.aresetn.value = 1
        await self.check_release()
        await RisingEdge(dut.aclk)
        self.sink.clear()
        self.sink_count = 0
        return old_epoch

    def readies(self):
        names = (STREAM_READIES if self.S_READY_AFTER_RESET else ()) + AXIL_READIES
        return {name: int(getattr(self.dut, name).value) for name in names}

    def check_reset_idle(self, when):
        for name in RESET_IDLE_OUTPUTS:
            assert int(getattr(self.dut, name).value) == 0, f"{name} high {when}"

    async def check_release(self):
        """Readies low through READY_LOW_EDGES, high from READY_HIGH_EDGE, m_axis_tvalid low."""
        dut = self.dut
        for edge in range(1, self.READY_CHECK_EDGES + 1):
            await RisingEdge(dut.aclk)
            await ReadOnly()
            readies = self.readies()
            if edge <= self.READY_LOW_EDGES:
                assert not any(readies.values()), (
                    f"edge {edge} after aresetn rose: readies {readies} before the reset released")
            elif edge >= self.READY_HIGH_EDGE:
                assert all(readies.values()), (
                    f"edge {edge} after aresetn rose: readies {readies}, expected all high from "
                    f"edge {self.READY_HIGH_EDGE}")
            if not self.S_READY_AFTER_RESET:
                assert int(dut.s_axis_tready.value) == 0, "s_axis_tready high after reset (disabled)"
            assert int(dut.m_axis_tvalid.value) == 0, "m_axis_tvalid high right after reset"

    # -------------------------------------------------------------- registers
    async def write(self, addr, value, strb=0xF):
        """A write with contiguous strobes `strb` (the raw bus without a bus model); returns BRESP."""
        value = _unsigned(value, 32)
        if self.master is None:
            return await self.raw.write(addr, value, strb=strb)
        lanes = [lane for lane in range(4) if strb >> lane & 1]
        assert lanes and lanes == list(range(lanes[0], lanes[-1] + 1)), (
            f"strobes 0x{strb:x} are not one span of bytes: use the raw bus")
        result = await self.master.write(addr + lanes[0], value.to_bytes(4, "little")[lanes[0]:lanes[-1] + 1])
        assert result is not None, f"write 0x{addr:03x} flushed by a reset"
        return int(result.resp)

    async def write_byte(self, addr, byte_lane, value):
        """A write with only byte `byte_lane` strobed; returns BRESP."""
        return await self.write(addr, (value & 0xFF) << (8 * byte_lane), 1 << byte_lane)

    async def read(self, addr):
        """A full-word read; returns (data, RRESP)."""
        if self.master is None:
            return await self.raw.read(addr)
        result = await self.master.read(addr, 4)
        assert result is not None, f"read 0x{addr:03x} flushed by a reset"
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def write_resp(self, addr, value, expected, strb=0xF, what="write"):
        """A write whose BRESP must be `expected`; returns it."""
        resp = await DspTb.write(self, addr, value, strb)
        assert resp == expected, (
            f"{what}: write 0x{addr:03x} = 0x{_unsigned(value, 32):08x} strb 0x{strb:x}: resp {resp}, "
            f"expected {expected}")
        return resp

    async def write_ok(self, addr, value, strb=0xF):
        """A write that must answer OKAY."""
        await self.write_resp(addr, value, RESP_OKAY, strb, "expected OKAY")

    async def write_err(self, addr, value, strb=0xF):
        """A write that must answer SLVERR."""
        await self.write_resp(addr, value, RESP_SLVERR, strb, "expected SLVERR")

    async def read_ok(self, addr):
        """A read that must answer OKAY; returns the data."""
        data, resp = await self.read(addr)
        assert resp == RESP_OKAY, f"read 0x{addr:03x}: resp {resp}, expected OKAY"
        return data

    async def commit(self):
        await self.write_ok(self.REG_COMMIT, self.COMMIT_START)

    async def wait_not_busy(self):
        """Poll STATUS until BUSY = 0; returns the last STATUS value."""
        for _ in range(self.STATUS_POLL_LIMIT):
            status = await self.read_ok(self.REG_STATUS)
            if not status & self.STATUS_BUSY:
                return status
        raise AssertionError(f"STATUS.BUSY still 1 after {self.STATUS_POLL_LIMIT} reads")

    # -------------------------------------------------------------- streams
    def input_word(self, sample):
        """The s_axis word of a sample: BIN bits, the pad bits above them random junk."""
        junk = self.rng.getrandbits(self.pad_bits) << self.in_bits if self.pad_bits else 0
        return _unsigned(sample, self.in_bits) | junk

    def send(self, samples):
        """Queue samples on s_axis, one beat a frame."""
        for sample in samples:
            self.source.send_nowait(AxiStreamFrame(tdata=[self.input_word(sample)]))

    def send_frames(self, frames):
        """Queue frames (lists of samples) on s_axis; TLAST on the last sample of each."""
        for frame in frames:
            self.source.send_nowait(AxiStreamFrame(tdata=[self.input_word(sample) for sample in frame]))

    def set_random_flow(self, source_busy=0.3, sink_busy=0.3, longest_burst=6):
        """Random bursts of pause on s_axis and m_axis."""
        self.source.set_pause_generator(burst_pause(self.rng, source_busy, longest_burst))
        self.sink.set_pause_generator(burst_pause(self.rng, sink_busy, longest_burst))

    def set_full_rate(self):
        """No pause on either stream."""
        self.source.clear_pause_generator()
        self.source.pause = False
        self.sink.clear_pause_generator()
        self.sink.pause = False

    def hold_m_axis(self, held):
        """m_axis_tready held low (True) or high (False)."""
        self.sink.clear_pause_generator()
        self.sink.pause = held

    def accepted(self):
        """Samples of this epoch accepted on s_axis."""
        return len(self.epoch.samples)

    async def wait_accepted(self, count, limit_cycles):
        """Wait until `count` samples of this epoch were accepted on s_axis."""
        for _ in range(limit_cycles):
            if self.accepted() >= count:
                return
            await RisingEdge(self.dut.aclk)
        raise AssertionError(f"only {self.accepted()} of {count} samples accepted in {limit_cycles} cycles")

    async def wait_source_empty(self, limit_cycles):
        """Wait until the s_axis source has sent everything queued."""
        for _ in range(limit_cycles):
            if self.source.empty() and self.source.idle():
                return
            await RisingEdge(self.dut.aclk)
        raise AssertionError(f"source not empty after {limit_cycles} cycles "
                             f"({self.accepted()} samples accepted)")

    def stream_idle(self):
        """Nothing queued on s_axis and every output of the accepted samples has left on m_axis
        (the monitor's in_flight: one output a sample unless the block's monitor says otherwise)."""
        return self.source.empty() and self.source.idle() and self.monitor.in_flight() == 0

    def drain_latency(self):
        """Hook: the idle latency in cycles (a drain waits this plus DRAIN_MARGIN quiet edges)."""
        return self.params.latency

    def drain_limit(self):
        """Hook: the default cycle limit of a drain."""
        return 1000 + 50 * self.drain_latency()

    async def drain(self, limit_cycles=None):
        """Wait until the stream is idle for the latency and a margin; checks the sink's count."""
        latency = self.drain_latency()
        if limit_cycles is None:
            limit_cycles = self.drain_limit()
        idle_edges = 0
        for _ in range(limit_cycles):
            await RisingEdge(self.dut.aclk)
            if self.stream_idle():
                idle_edges += 1
                if idle_edges > latency + self.DRAIN_MARGIN:
                    self.check_sink_count()
                    return
            else:
                idle_edges = 0
        epoch = self.epoch
        raise AssertionError(f"drain: {len(epoch.words)} outputs for {len(epoch.samples)} inputs "
                             f"after {limit_cycles} cycles")

    def check_sink_count(self):
        """The bus model's sink received every beat the monitor saw."""
        while not self.sink.empty():
            self.sink_count += len(self.sink.recv_nowait().tdata)
        assert self.sink_count == len(self.epoch.words), (
            f"sink received {self.sink_count} beats, monitor {len(self.epoch.words)}")

    def advance_handle(self):
        """Hook: the block's pipeline advance signal."""
        raise NotImplementedError

    async def _advance_low_for(self, limit_cycles, cycles, s_ready_low):
        """True once the advance (and, with `s_ready_low`, s_axis_tready) has been low `cycles`
        cycles in a row, one edge after; False if that did not happen within `limit_cycles`."""
        advance = self.advance_handle()
        low = 0
        for _ in range(limit_cycles):
            await RisingEdge(self.dut.aclk)
            await ReadOnly()
            if not int(advance.value) and not (s_ready_low and int(self.dut.s_axis_tready.value)):
                low += 1
                if low >= cycles:
                    await RisingEdge(self.dut.aclk)
                    return True
            else:
                low = 0
        return False

    async def wait_frozen(self, limit_cycles):
        """Wait until s_axis_tready is low and the advance has been low for FROZEN_CYCLES cycles."""
        if not await self._advance_low_for(limit_cycles, self.FROZEN_CYCLES, True):
            raise AssertionError(f"pipeline did not fill within {limit_cycles} cycles with m_axis held")

    async def wait_advance_low(self, limit_cycles, cycles=None):
        """Wait until the advance has been low for `cycles` (default FROZEN_CYCLES) cycles in a row."""
        if cycles is None:
            cycles = self.FROZEN_CYCLES
        if not await self._advance_low_for(limit_cycles, cycles, False):
            raise AssertionError(f"advance did not stay low within {limit_cycles} cycles")

    async def check_no_output(self, cycles):
        """After a reset: m_axis_tvalid stays low for `cycles` edges (nothing that was in flight
        comes out), and so does s_axis_tready where the block stays disabled after a reset;
        returns one edge later."""
        dut = self.dut
        for _ in range(cycles):
            await RisingEdge(dut.aclk)
            await ReadOnly()
            assert int(dut.m_axis_tvalid.value) == 0, "m_axis_tvalid rose after reset with no input"
            if not self.S_READY_AFTER_RESET:
                assert int(dut.s_axis_tready.value) == 0, "s_axis_tready high after reset"
        await RisingEdge(dut.aclk)
