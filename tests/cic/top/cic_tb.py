"""Top-level testbench library for cic_top.

Clock and reset, the cocotbext-axi bus models, a port monitor that records every handshake with
its edge number and keeps a register mirror (every write's response is predicted), and the
scoreboard: each enabled run is replayed through the bit-true model, every output frame is
matched word for word (TLAST and sign extension included) with the SHIFT that the
specification allows for it, and the counts prove that nothing was dropped or duplicated.
"""

import logging

import cocotb
import numpy as np
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSink,
                           AxiStreamSource)

from cicsim import env_params, env_set_name
from cic_model import (
    CTRL_ENABLE, REG_CTRL, REG_RATE, REG_SHIFT, REG_STATUS, RESP_OKAY, RESP_SLVERR,
    STATUS_ENABLED, STATUS_FRAME_ERR, STATUS_SAT, CicDecimator, CicRegs, decode_input,
    decode_output, encode_input, input_range, rounded_frame, to_unsigned)
from dspbench import (  # noqa: F401
    CLOCK_PERIOD_NS, ToggleCounter, Watchdog, collect_signals, named_rng, start_clock)

READY_RISE_EDGE = 3          # AXI4-Lite readies rise on the third edge after aresetn rises
COVER_COUNTS = {}            # cover point -> hits, over every test of one simulation


def cover(name, hits=1):
    COVER_COUNTS[name] = COVER_COUNTS.get(name, 0) + hits


# ------------------------------------------------------------------------------ pause patterns
def burst_pause(rng, busy_probability, longest_burst):
    """Random bursts of pause (True) and run (False) cycles."""
    while True:
        paused = rng.random() < busy_probability
        for _ in range(rng.randint(1, longest_burst)):
            yield paused


def stall_pause(rng, shortest_stall, longest_stall, longest_run):
    """Long m_axis stalls that fill the pipeline, with short releases."""
    while True:
        for _ in range(rng.randint(shortest_stall, longest_stall)):
            yield True
        for _ in range(rng.randint(1, longest_run)):
            yield False


# ------------------------------------------------------------------------------ records
class Run:
    """One enabled run: from an executed 0 -> 1 write of CTRL.ENABLE to the next one."""

    def __init__(self, index, enable_edge, rate):
        self.index = index
        self.enable_edge = enable_edge
        self.rate = rate
        self.beats = []          # indices into Epoch.s_beats
        self.ready_edge = None   # first edge after which s_axis_tready was seen high


class Epoch:
    """Everything the ports showed between two resets."""

    def __init__(self, start_edge, params):
        self.start_edge = start_edge
        self.s_beats = []        # dicts: edge, word, tlast, run
        self.m_beats = []        # dicts: edge, present, word, tlast
        self.writes = []         # dicts: addr, data, strb, exec_edge, b_edge, resp
        self.reads = []          # dicts: addr, ar_edge, r_edge, data, resp
        self.runs = []
        self.shift_writes = []   # (exec_edge, value) of every executed OKAY SHIFT write
        self.initial_shift = params.shift_reset
        self.blocked_edges = []  # edges at which s_axis_tvalid was high and tready low
        self.clears = {"sat": [], "frame_err": []}

    def s_edges(self):
        return [beat["edge"] for beat in self.s_beats]


class PortMonitor:
    """Samples every bus in ReadOnly after each edge.

    A valid/ready pair seen after edge e is a handshake on edge e+1, unless a reset came in
    between. A BVALID seen rising after edge e marks edge e as the write's execution edge.
    """

    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        self.params = tb.params
        self.edge = 0
        self.reset_generation = 0
        self.epoch = Epoch(0, self.params)
        self.mirror = CicRegs(self.params)
        self._clear_queues()

    def _clear_queues(self):
        self.aw_queue = []
        self.w_queue = []
        self.executed = []
        self.ar_queue = []
        self.bvalid_seen = False
        self.m_present = None
        self.ready_seen = False

    def new_epoch(self):
        """Called as aresetn falls: everything in flight is discarded."""
        old = self.epoch
        self.reset_generation += 1
        self.epoch = Epoch(self.edge, self.params)
        self.mirror = CicRegs(self.params)
        self._clear_queues()
        return old

    @property
    def run(self):
        return self.epoch.runs[-1] if self.epoch.runs else None

    async def run_forever(self):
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
                self._observe(self.edge)
                pending = self._sample()

    def _sample(self):
        dut = self.dut
        sample = {"generation": self.reset_generation}
        s_valid = int(dut.s_axis_tvalid.value)
        s_ready = int(dut.s_axis_tready.value)
        if s_valid and s_ready:
            sample["s"] = (int(dut.s_axis_tdata.value), int(dut.s_axis_tlast.value))
        elif s_valid:
            sample["s_blocked"] = True
        if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
            sample["m"] = (int(dut.m_axis_tdata.value), int(dut.m_axis_tlast.value))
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
        return sample

    def _observe(self, edge):
        """What became true on edge `edge`: write execution, readiness, the disabled rule."""
        dut = self.dut
        bvalid = int(dut.s_axil_bvalid.value)
        if bvalid and not self.bvalid_seen:
            self._execute(edge, int(dut.s_axil_bresp.value))
        self.bvalid_seen = bool(bvalid)
        s_ready = int(dut.s_axis_tready.value)
        if not self.mirror.enable:
            assert s_ready == 0, f"edge {edge}: s_axis_tready high with CTRL.ENABLE = 0"
        run = self.run
        if s_ready and run is not None and run.ready_edge is None:
            run.ready_edge = edge
        if int(dut.m_axis_tvalid.value):
            if self.m_present is None:
                self.m_present = edge
        else:
            self.m_present = None

    def _execute(self, edge, resp):
        assert self.aw_queue and self.w_queue, f"edge {edge}: BVALID rose without AW and W"
        addr = self.aw_queue.pop(0)
        data, strb = self.w_queue.pop(0)
        mirror = self.mirror
        predicted, _ = mirror.predict_write(addr, data, strb)
        assert resp == predicted, (
            f"edge {edge}: write 0x{addr:03x} = 0x{data:08x} strb 0x{strb:x}: BRESP {resp}, "
            f"expected {predicted} (CTRL.ENABLE {mirror.enable}, RATE {mirror.rate}, "
            f"SHIFT {mirror.shift})")
        write = {"addr": addr, "data": data, "strb": strb, "exec_edge": edge, "b_edge": None,
                 "resp": resp}
        self.executed.append(write)
        self.epoch.writes.append(write)
        if resp != RESP_OKAY:
            return
        offset = addr & 0xFFC
        if offset == REG_STATUS and strb & 1:
            if data & STATUS_SAT:
                self.epoch.clears["sat"].append(edge)
            if data & STATUS_FRAME_ERR:
                self.epoch.clears["frame_err"].append(edge)
        _, event = mirror.write(addr, data, strb)
        if offset == REG_SHIFT:
            self.epoch.shift_writes.append((edge, mirror.shift))
        if event == "enable":
            self.epoch.runs.append(Run(len(self.epoch.runs), edge, mirror.rate))

    def _apply(self, sample, edge):
        epoch = self.epoch
        if "s" in sample:
            word, tlast = sample["s"]
            run = self.run
            assert run is not None, f"edge {edge}: s_axis handshake before any enable"
            run.beats.append(len(epoch.s_beats))
            epoch.s_beats.append({"edge": edge, "word": word, "tlast": tlast, "run": run.index})
        if "s_blocked" in sample:
            epoch.blocked_edges.append(edge)
        if "m" in sample:
            word, tlast = sample["m"]
            present = self.m_present if self.m_present is not None else edge - 1
            epoch.m_beats.append({"edge": edge, "present": present, "word": word, "tlast": tlast})
            self.m_present = None
        if "aw" in sample:
            self.aw_queue.append(sample["aw"] & ~0x3)
        if "w" in sample:
            self.w_queue.append(sample["w"])
        if "b" in sample:
            assert self.executed, f"edge {edge}: B handshake without an executed write"
            write = self.executed.pop(0)
            assert write["resp"] == sample["b"], f"edge {edge}: BRESP changed while held"
            write["b_edge"] = edge
        if "ar" in sample:
            self.ar_queue.append((sample["ar"] & ~0x3, edge))
        if "r" in sample:
            assert self.ar_queue, f"edge {edge}: R handshake without AR"
            addr, ar_edge = self.ar_queue.pop(0)
            data, resp = sample["r"]
            epoch.reads.append({"addr": addr, "ar_edge": ar_edge, "r_edge": edge, "data": data,
                                "resp": resp})


# ------------------------------------------------------------------------------ scoreboard
class ExpectedFrame:
    """One output frame the model predicts, with the edges that bound its SHIFT."""

    def __init__(self, run, frame, first_edge, last_edge):
        self.run = run
        self.frame = frame
        self.first_edge = first_edge    # s_axis edge of the decimating frame's first sample
        self.last_edge = last_edge      # s_axis edge of its last sample


def run_model(params, epoch, run):
    """(model, frames, per-beat frame error flags) of one enabled run."""
    model = CicDecimator(params, run.rate)
    frames = []
    errors = []
    for beat_index in run.beats:
        beat = epoch.s_beats[beat_index]
        before = model.frame_err_events
        frame = model.push(decode_input(params, beat["word"]), beat["tlast"])
        errors.append(model.frame_err_events != before)
        if frame is not None:
            frames.append(ExpectedFrame(run, frame, epoch.s_beats[run.beats[frame.first_input]]["edge"],
                                        epoch.s_beats[run.beats[frame.last_input]]["edge"]))
    return model, frames, errors


def expected_frames(params, epoch):
    frames = []
    for run in epoch.runs:
        frames += run_model(params, epoch, run)[1]
    return frames


def shift_index_bounds(epoch, frame, m0_edge):
    """(lo, hi) SHIFT timeline indices allowed for a frame (0: the reset value).

    Old value if the frame's channel-0 word left before the write executed; new value if the
    decimating frame's first sample was accepted after it; either in between.
    """
    lo = sum(1 for exec_edge, _ in epoch.shift_writes if exec_edge < frame.first_edge)
    hi = sum(1 for exec_edge, _ in epoch.shift_writes if exec_edge <= m0_edge)
    return lo, hi


def shift_value(epoch, index):
    return epoch.initial_shift if index == 0 else epoch.shift_writes[index - 1][1]


class CheckResult:
    def __init__(self):
        self.frames = []          # (ExpectedFrame, shift, y values, saturated, m beats)
        self.latencies = []       # per frame: [present edge - last input edge for each channel]

    @property
    def saturated_frames(self):
        return [entry for entry in self.frames if entry[3]]


def check_epoch(params, epoch, complete=True, label="stream"):
    """Match every m_axis word of the epoch with the model; returns a CheckResult."""
    expected = expected_frames(params, epoch)
    beats = epoch.m_beats
    nch = params.NCH
    assert len(beats) <= nch * len(expected), (
        f"{label}: {len(beats)} output words for {len(expected)} output frames of {nch} words "
        "(duplicated or spurious output)")
    if complete:
        assert len(beats) == nch * len(expected), (
            f"{label}: {len(beats)} output words, expected {nch * len(expected)} "
            f"({len(expected)} frames of {nch}): dropped output")
    result = CheckResult()
    min_index = 0
    for number, frame in enumerate(expected):
        words = beats[number * nch:(number + 1) * nch]
        if not words:
            break
        values = []
        for channel, beat in enumerate(words):
            value = decode_output(params, beat["word"])
            assert value is not None, (
                f"{label}: frame {number} channel {channel}: m_axis_tdata 0x{beat['word']:x} is not "
                f"sign-extended from {params.BOUT} bits")
            values.append(value)
            assert beat["tlast"] == (channel == nch - 1), (
                f"{label}: frame {number} channel {channel}: m_axis_tlast {beat['tlast']}")
        lo, hi = shift_index_bounds(epoch, frame, words[0]["edge"])
        lo = max(lo, min_index)
        chosen = None
        candidates = []
        for index in range(lo, hi + 1):
            shift = shift_value(epoch, index)
            rounded, saturated = rounded_frame(params, frame.frame, shift)
            candidates.append((shift, rounded[:len(values)]))
            if rounded[:len(values)] == values:
                chosen = (index, shift, rounded, saturated)
                break
        assert chosen is not None, (
            f"{label}: output frame {number} (run {frame.run.index}, R = {frame.run.rate}, "
            f"inputs at edges {frame.first_edge}..{frame.last_edge}, m_axis edge {words[0]['edge']}): "
            f"seen {values}, model v = {frame.frame.values}, expected one of "
            f"{candidates} (SHIFT index range {lo}..{hi})")
        min_index = chosen[0]
        result.frames.append((frame, chosen[1], chosen[2], chosen[3], words))
        result.latencies.append([beat["present"] - frame.last_edge for beat in words])
    return result


def float_reference_check(params, epoch, result, label="float reference"):
    """Each unsaturated output y = round(v / 2^s) is within 1/2 LSB of the float reference.

    The reference filters the accepted samples with the float64 boxcar^ORDER kernel
    (scipy.signal.lfilter) per channel and samples it at the end of each decimating frame.
    Only well-formed runs (no frame error) are compared.
    """
    from scipy import signal
    from cic_model import boxcar_kernel

    checked = 0
    worst = 0.0
    by_run = {}
    for frame, shift, values, saturated, _ in result.frames:
        by_run.setdefault(frame.run.index, []).append((frame, shift, values, saturated))
    for run in epoch.runs:
        model, _, errors = run_model(params, epoch, run)
        if any(errors) or run.index not in by_run:
            continue
        samples = [decode_input(params, epoch.s_beats[i]["word"]) for i in run.beats]
        kernel = np.asarray([float(v) for v in boxcar_kernel(params.ORDER, run.rate * params.D)])
        for channel in range(params.NCH):
            x = np.asarray(samples[channel::params.NCH], dtype=float)
            reference = signal.lfilter(kernel, 1.0, x)
            for frame, shift, values, saturated in by_run[run.index]:
                if saturated:
                    continue
                index = (frame.frame.last_input - channel) // params.NCH
                error = abs(values[channel] * 2.0 ** shift - reference[index]) / 2.0 ** shift
                worst = max(worst, error)
                assert error <= 0.5 + 1e-9 * (1 + abs(reference[index]) / 2.0 ** shift), (
                    f"{label}: run {run.index} channel {channel} output {frame.frame.index}: "
                    f"y = {values[channel]}, float reference {reference[index] / 2.0 ** shift}")
                checked += 1
    return checked, worst


# ------------------------------------------------------------------------------ hand-driven AXI4-Lite
class RawAxiLite:
    """AXI4-Lite driven by hand: channel orders, strobes and response delays of our choosing."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng

    async def _handshake(self, channels):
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
        """Wait for VALID, hold READY low `delay` cycles (payload must hold), then take it."""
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
                assert values == held[0], f"{channel.upper()} payload changed while held"
                if held[1] >= delay:
                    await RisingEdge(dut.aclk)
                    ready.value = 1
                    await ReadOnly()
                    assert int(valid.value), f"{channel.upper()}VALID dropped before READY"
                    await RisingEdge(dut.aclk)
                    ready.value = 0
                    return values
                held[1] += 1
            elif held is not None:
                raise AssertionError(f"{channel.upper()}VALID dropped before READY")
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


# ------------------------------------------------------------------------------ the testbench
class CicTb:
    """One cic_top instance with its bus models, monitor and register and stream routines."""

    def __init__(self, dut, seed, watchdog_cycles, name, axil_master=True):
        self.dut = dut
        self.params = env_params()
        self.rng = named_rng(seed, env_set_name())
        self.name = name
        # Clock low and aresetn high before the first evaluation (no edge at time zero), then
        # aresetn falls before the first clock edge: the falling edge clears every flop with an
        # asynchronous reset, so no checker samples the power-up state at a clock edge.
        dut.aclk.value = Immediate(0)
        dut.aresetn.value = Immediate(1)
        dut.s_axis_tvalid.value = Immediate(0)
        dut.m_axis_tready.value = Immediate(0)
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
            for signal in ("awvalid", "wvalid", "bready", "arvalid", "rready", "awaddr", "awprot",
                           "wdata", "wstrb", "araddr", "arprot"):
                getattr(dut, f"s_axil_{signal}").value = 0
            self.raw = RawAxiLite(dut, self.rng)
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.aclk, dut.aresetn,
                                      reset_active_level=False, byte_lanes=1)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.aclk, dut.aresetn,
                                  reset_active_level=False, byte_lanes=1)
        self.monitor = PortMonitor(self)
        cocotb.start_soon(self.monitor.run_forever())
        self.pad_bits = self.params.s_width - self.params.BIN

    async def _power_up(self):
        await Timer(1, unit="ns")
        self.dut.aresetn.value = 0
        await Timer(1, unit="ns")
        start_clock(self.dut.aclk, start_high=False)

    @property
    def epoch(self):
        return self.monitor.epoch

    @property
    def edge(self):
        return self.monitor.edge

    async def cycles(self, count):
        await ClockCycles(self.dut.aclk, count)

    # -------------------------------------------------------------- reset
    async def reset(self, hold_cycles=None):
        """aresetn low between edges; outputs idle at once; AXI4-Lite readies on the third edge
        after release, s_axis_tready stays low (disabled). Returns the epoch the reset ended."""
        dut = self.dut
        rng = self.rng
        if hold_cycles is None:
            hold_cycles = rng.randint(2, 5)
        await RisingEdge(dut.aclk)
        await Timer(rng.randint(1, CLOCK_PERIOD_NS - 1), unit="ns")
        if len(self.epoch.s_beats) > 0 and (not self.source.empty() or self.in_flight()):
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
        for edge in range(1, READY_RISE_EDGE + 3):
            await RisingEdge(dut.aclk)
            await ReadOnly()
            expected = 1 if edge >= READY_RISE_EDGE else 0
            for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready"):
                value = int(getattr(dut, name).value)
                assert value == expected, f"{name} = {value} at edge {edge} after aresetn rose"
            assert int(dut.s_axis_tready.value) == 0, "s_axis_tready high after reset (disabled)"
            assert int(dut.m_axis_tvalid.value) == 0, "m_axis_tvalid high after reset"
        await RisingEdge(dut.aclk)
        self.sink.clear()
        return old_epoch

    def _check_reset_idle(self, when):
        for name in ("m_axis_tvalid", "s_axil_bvalid", "s_axil_rvalid", "s_axis_tready",
                     "s_axil_awready", "s_axil_wready", "s_axil_arready"):
            assert int(getattr(self.dut, name).value) == 0, f"{name} high {when}"

    def in_flight(self):
        """True if the model expects output words that have not left yet."""
        expected = expected_frames(self.params, self.epoch)
        return len(self.epoch.m_beats) < self.params.NCH * len(expected)

    # -------------------------------------------------------------- registers
    async def write(self, addr, value, strb=0xF):
        """A write with contiguous strobes (cocotbext-axi); returns the response code."""
        value = to_unsigned(value, 32)
        if self.master is None:
            return await self.raw.write(addr, value, strb=strb)
        lanes = [lane for lane in range(4) if strb >> lane & 1]
        assert lanes and lanes == list(range(lanes[0], lanes[-1] + 1)), f"strobes 0x{strb:x}"
        data = value.to_bytes(4, "little")[lanes[0]:lanes[-1] + 1]
        result = await self.master.write(addr + lanes[0], data)
        assert result is not None, f"write 0x{addr:03x} flushed by a reset"
        return int(result.resp)

    async def read(self, addr):
        if self.master is None:
            return await self.raw.read(addr)
        result = await self.master.read(addr, 4)
        assert result is not None, f"read 0x{addr:03x} flushed by a reset"
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def write_ok(self, addr, value, strb=0xF):
        resp = await self.write(addr, value, strb)
        assert resp == RESP_OKAY, f"write 0x{addr:03x} = 0x{to_unsigned(value, 32):x}: resp {resp}"

    async def write_err(self, addr, value, strb=0xF):
        resp = await self.write(addr, value, strb)
        assert resp == RESP_SLVERR, f"write 0x{addr:03x} = 0x{to_unsigned(value, 32):x}: resp {resp}, expected SLVERR"

    async def read_ok(self, addr):
        data, resp = await self.read(addr)
        assert resp == RESP_OKAY, f"read 0x{addr:03x}: resp {resp}"
        return data

    async def check_registers(self, status=None):
        """CTRL, RATE and SHIFT as the mirror holds them; STATUS if given."""
        mirror = self.monitor.mirror
        for addr, expected in ((REG_CTRL, mirror.enable), (REG_RATE, mirror.rate),
                               (REG_SHIFT, mirror.shift)):
            value = await self.read_ok(addr)
            assert value == expected, f"register 0x{addr:03x} reads {value}, expected {expected}"
        if status is not None:
            value = await self.read_ok(REG_STATUS)
            assert value == status, f"STATUS reads 0x{value:x}, expected 0x{status:x}"

    async def check_reset_registers(self):
        params = self.params
        for addr, expected in ((REG_STATUS, 0), (REG_CTRL, 0), (REG_RATE, params.rate_reset),
                               (REG_SHIFT, params.shift_reset)):
            value = await self.read_ok(addr)
            assert value == expected, f"register 0x{addr:03x} = {value} after reset, expected {expected}"

    async def set_rate(self, rate):
        await self.write_ok(REG_RATE, rate)

    async def set_shift(self, shift):
        await self.write_ok(REG_SHIFT, shift)

    async def enable(self, wait=True):
        """CTRL.ENABLE = 1; with `wait`, until STATUS.ENABLED (bounded)."""
        await self.write_ok(REG_CTRL, CTRL_ENABLE)
        if wait:
            await self.wait_enabled()

    async def wait_enabled(self, limit=200):
        for _ in range(limit):
            if (await self.read_ok(REG_STATUS)) & STATUS_ENABLED:
                return
        raise AssertionError(f"STATUS.ENABLED still 0 after {limit} reads")

    async def disable(self):
        await self.write_ok(REG_CTRL, 0)

    async def start(self, rate=None, shift=None):
        """Disable if needed, set RATE and SHIFT, enable."""
        if self.monitor.mirror.enable:
            await self.disable()
        if rate is not None:
            await self.set_rate(rate)
        if shift is not None:
            await self.set_shift(shift)
        await self.enable()

    def expected_sticky(self):
        """(SAT, FRAME_ERR) the model expects now, from every event after the last clear."""
        params = self.params
        epoch = self.epoch
        sat_clear = max(epoch.clears["sat"], default=-1)
        err_clear = max(epoch.clears["frame_err"], default=-1)
        frame_err = False
        sat = False
        for run in epoch.runs:
            _, frames, errors = run_model(params, epoch, run)
            for beat_index, error in zip(run.beats, errors):
                if error and epoch.s_beats[beat_index]["edge"] > err_clear:
                    frame_err = True
        result = check_epoch(params, epoch, complete=False, label="sticky bits")
        for frame, _, _, saturated, words in result.frames:
            if saturated and words[0]["edge"] > sat_clear:
                sat = True
        return sat, frame_err

    async def check_status(self, enabled=None):
        """STATUS SAT and FRAME_ERR as the model expects (call with the pipeline drained)."""
        sat, frame_err = self.expected_sticky()
        status = await self.read_ok(REG_STATUS)
        assert bool(status & STATUS_SAT) == sat, f"STATUS 0x{status:x}: SAT expected {int(sat)}"
        assert bool(status & STATUS_FRAME_ERR) == frame_err, (
            f"STATUS 0x{status:x}: FRAME_ERR expected {int(frame_err)}")
        if enabled is not None:
            assert bool(status & STATUS_ENABLED) == enabled, (
                f"STATUS 0x{status:x}: ENABLED expected {int(enabled)}")
        assert status & ~0x7 == 0, f"STATUS 0x{status:x}: unused bits set"
        return status

    async def clear_sticky(self):
        await self.write_ok(REG_STATUS, STATUS_SAT | STATUS_FRAME_ERR)

    # -------------------------------------------------------------- streams
    def word(self, sample):
        pad = self.rng.getrandbits(self.pad_bits) if self.pad_bits else 0
        return encode_input(self.params, sample, pad)

    def send_frames(self, frames):
        """Queue input frames (lists of samples); TLAST on the last sample of each."""
        for frame in frames:
            self.source.send_nowait(AxiStreamFrame(tdata=[self.word(sample) for sample in frame]))

    def send_channels(self, channels):
        """Queue well-formed frames from per-channel sample lists of equal length."""
        self.send_frames([list(frame) for frame in zip(*channels)])

    def random_samples(self, count):
        low, high = input_range(self.params)
        if self.params.BIN == 1:
            return [self.rng.choice((-1, 1)) for _ in range(count)]
        return [self.rng.randint(low, high) for _ in range(count)]

    def send_random(self, frames):
        self.send_channels([self.random_samples(frames) for _ in range(self.params.NCH)])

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
            if len(self.epoch.s_beats) >= count:
                return
            await RisingEdge(self.dut.aclk)
        raise AssertionError(f"only {len(self.epoch.s_beats)} of {count} samples accepted in "
                             f"{limit_cycles} cycles")

    async def wait_source_empty(self, limit_cycles):
        for _ in range(limit_cycles):
            if self.source.empty() and self.source.idle():
                return
            await RisingEdge(self.dut.aclk)
        raise AssertionError(f"source not empty after {limit_cycles} cycles "
                             f"({len(self.epoch.s_beats)} samples accepted)")

    async def drain(self, limit_cycles=None, source=True):
        """Wait until the source is empty (if `source`) and every expected word has left, then a
        quiet margin in which no further word may appear."""
        params = self.params
        if limit_cycles is None:
            limit_cycles = 4000 + 4 * params.RMAX * params.NCH
        if source:
            await self.wait_source_empty(limit_cycles)
        # The monitor records a handshake on the edge after it sampled it.
        await self.cycles(2)
        expected = params.NCH * len(expected_frames(params, self.epoch))
        for _ in range(limit_cycles):
            if len(self.epoch.m_beats) >= expected:
                break
            await RisingEdge(self.dut.aclk)
        else:
            raise AssertionError(f"drain: {len(self.epoch.m_beats)} of {expected} output words "
                                 f"after {limit_cycles} cycles")
        await self.cycles(params.drain_cycles + params.NCH + 8)
        expected = params.NCH * len(expected_frames(params, self.epoch))
        assert len(self.epoch.m_beats) == expected, (
            f"drain: {len(self.epoch.m_beats)} output words, expected {expected}")
        while not self.sink.empty():
            self.sink.recv_nowait()

    async def stream_and_check(self, frames, label):
        """Stream random well-formed frames with the current flow; scoreboard the epoch."""
        self.send_random(frames)
        await self.drain()
        return check_epoch(self.params, self.epoch, label=label)
