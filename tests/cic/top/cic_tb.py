"""Top-level testbench library for cic_top.

The shared testbench routines (tests/lib/dsptb.py: clock and reset, the cocotbext-axi bus
models, the port monitor, register access and stream flow) with what is the CIC decimator's own:
a register mirror that predicts every write's response, the run records, and the scoreboard:
each enabled run is replayed through the bit-true model, every output frame is matched word for
word (TLAST and sign extension included) with the SHIFT that the specification allows for it,
and the counts prove that nothing was dropped or duplicated.
"""

import numpy as np

import dsptb
from cicsim import env_params, env_set_name
from cic_model import (
    CTRL_ENABLE, REG_CTRL, REG_RATE, REG_SHIFT, REG_STATUS, RESP_OKAY,
    STATUS_ENABLED, STATUS_FRAME_ERR, STATUS_SAT, CicDecimator, CicRegs, decode_input,
    decode_output, encode_input, input_range, rounded_frame)
from dspbench import (  # noqa: F401  (re-exported to the tests)
    CLOCK_PERIOD_NS, ToggleCounter, Watchdog, collect_signals, named_rng, start_clock)
from dsptb import (  # noqa: F401  (re-exported to the tests)
    COVER_COUNTS, DspTb, RawAxiLite, burst_pause, cover, stall_pause)

READY_RISE_EDGE = 3          # AXI4-Lite readies rise on the third edge after aresetn rises


# ------------------------------------------------------------------------------ records
class Run:
    """One enabled run: from an executed 0 -> 1 write of CTRL.ENABLE to the next one."""

    def __init__(self, index, enable_edge, rate):
        self.index = index
        self.enable_edge = enable_edge
        self.rate = rate
        self.beats = []          # indices into Epoch.s_beats
        self.ready_edge = None   # first edge after which s_axis_tready was seen high
        self.enabled_edge = None  # first edge after which ENABLED (frm_enabled) was seen high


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
        self.ready_changes = [(start_edge, 0)]   # (edge, s_axis_tready seen after it) on change

    def s_edges(self):
        return [beat["edge"] for beat in self.s_beats]

    def tready_after(self, edge):
        """s_axis_tready as seen right after edge `edge` of this epoch."""
        value = 0
        for change_edge, change_value in self.ready_changes:
            if change_edge > edge:
                break
            value = change_value
        return value


class PortMonitor(dsptb.PortMonitor):
    """The shared port monitor with a register mirror: a write executes on the edge its BVALID
    rises, and its response must be the one the mirror predicts; an ENABLE write starts a run;
    s_axis_tready must be low from the edge that executes ENABLE = 0, and rises with ENABLED."""

    HAS_TLAST = True

    def __init__(self, tb):
        super().__init__(tb)
        self.mirror = CicRegs(self.params)
        self.m_present = None
        self.enabled_seen = 0
        self.frame = self.dut.u_frame

    def make_epoch(self, start_edge):
        return Epoch(start_edge, self.params)

    def epoch_started(self):
        self.mirror = CicRegs(self.params)
        self.m_present = None
        self.enabled_seen = 0

    @property
    def run(self):
        return self.epoch.runs[-1] if self.epoch.runs else None

    def after_sample(self, sample, edge):
        """What became true on edge `edge`: readiness, the disabled rule, an m_axis word shown.

        A run starts with an empty input buffer, so s_axis_tready (the buffer's room AND
        ENABLED) rises on the edge ENABLED rises.
        """
        dut = self.dut
        epoch = self.epoch
        s_ready = int(dut.s_axis_tready.value)
        if s_ready != epoch.ready_changes[-1][1]:
            epoch.ready_changes.append((edge, s_ready))
        if not self.mirror.enable:
            assert s_ready == 0, f"edge {edge}: s_axis_tready high with CTRL.ENABLE = 0"
        run = self.run
        enabled = int(self.frame.frm_enabled.value)
        if enabled and not self.enabled_seen and run is not None and run.enabled_edge is None:
            run.enabled_edge = edge
        self.enabled_seen = enabled
        if s_ready and run is not None and run.ready_edge is None:
            run.ready_edge = edge
            assert run.enabled_edge == edge, (
                f"edge {edge}: s_axis_tready rose, ENABLED rose at edge {run.enabled_edge} (run "
                f"{run.index}, enabled by the write of edge {run.enable_edge}): tready rises with ENABLED")
        if sample["m_valid"]:
            if self.m_present is None:
                self.m_present = edge
        else:
            self.m_present = None

    def on_write_executed(self, write):
        mirror = self.mirror
        edge = write["exec_edge"]
        addr, data, strb, resp = write["addr"], write["data"], write["strb"], write["resp"]
        predicted, _ = mirror.predict_write(addr, data, strb)
        assert resp == predicted, (
            f"edge {edge}: write 0x{addr:03x} = 0x{data:08x} strb 0x{strb:x}: BRESP {resp}, "
            f"expected {predicted} (CTRL.ENABLE {mirror.enable}, RATE {mirror.rate}, "
            f"SHIFT {mirror.shift})")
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

    def on_write_done(self, write):
        """Recorded when it executed."""

    def on_s_beat(self, data, last, edge):
        epoch = self.epoch
        run = self.run
        assert run is not None, f"edge {edge}: s_axis handshake before any enable"
        run.beats.append(len(epoch.s_beats))
        epoch.s_beats.append({"edge": edge, "word": data, "tlast": last, "run": run.index})

    def on_m_beat(self, data, last, edge):
        present = self.m_present if self.m_present is not None else edge - 1
        self.epoch.m_beats.append({"edge": edge, "present": present, "word": data, "tlast": last})
        self.m_present = None

    def apply_points(self, sample, edge):
        if "s_blocked" in sample:
            self.epoch.blocked_edges.append(edge)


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


# ------------------------------------------------------------------------------ the testbench
class CicTb(DspTb):
    """One cic_top instance: the shared testbench with the decimator's register routines. After
    reset s_axis_tready stays low (disabled) while the AXI4-Lite readies rise."""

    POWER_UP_IMMEDIATE = True
    READY_LOW_EDGES = READY_RISE_EDGE - 1
    READY_HIGH_EDGE = READY_RISE_EDGE
    READY_CHECK_EDGES = READY_RISE_EDGE + 2
    S_READY_AFTER_RESET = False

    def __init__(self, dut, seed, watchdog_cycles, name, axil_master=True):
        params = env_params()
        super().__init__(dut, params, named_rng(seed, env_set_name()), watchdog_cycles, name,
                         params.BIN, params.s_width, axil_master)

    def make_monitor(self):
        return PortMonitor(self)

    def streaming(self):
        return len(self.epoch.s_beats) > 0 and (not self.source.empty() or self.in_flight())

    def in_flight(self):
        """True if the model expects output words that have not left yet."""
        expected = expected_frames(self.params, self.epoch)
        return len(self.epoch.m_beats) < self.params.NCH * len(expected)

    def accepted(self):
        return len(self.epoch.s_beats)

    # -------------------------------------------------------------- registers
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
    def input_word(self, sample):
        pad = self.rng.getrandbits(self.pad_bits) if self.pad_bits else 0
        return encode_input(self.params, sample, pad)

    def word(self, sample):
        return self.input_word(sample)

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
            await self.cycles(1)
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
