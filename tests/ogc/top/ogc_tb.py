"""Top-level testbench library for ogc_top.

The shared testbench routines (tests/lib/dsptb.py: clock and reset, the cocotbext-axi bus
models, the port monitor, register access and stream flow) with what is the offset/gain
corrector's own: the observation points of its bank, datapath and calibration, scoreboards
against the bit-true model (static configuration, one switch at a frame start, calibration
windows), the register-model checks and the cover points.
"""

import random

import dsptb
from dspbench import (  # noqa: F401  (re-exported to the tests)
    CLOCK_PERIOD_NS, ToggleCounter, Watchdog, collect_signals, env_params)
from dsptb import (COVER_COUNTS, DspTb, StreamEpoch, burst_pause, check_counts,  # noqa: F401  (re-exported)
                   cover, switch_bounds)
from ogc_model import (  # noqa: F401  (re-exported to the tests)
    COMMIT_START, CTRL_BYPASS, CTRL_CAL_LOG2_LSB, CTRL_CAL_START, MAX_IN_FLIGHT, OKAY,
    REG_CAL_RESULT_BASE, REG_COMMIT, REG_CTRL, REG_GAIN_BASE, REG_OFFSET_BASE, REG_STATUS, SLVERR,
    STATUS_BUSY, STATUS_CAL_DONE, STATUS_FRAME_ERR, STATUS_SAT_LSB, OgcParams, RegModel, align,
    cal_results, frame_channels, process, to_signed, to_unsigned)

STATUS_POLL_LIMIT = 3000
CAL_STATE_RUN = 2
# The STATUS and COMMIT registers, as the shared epoch and testbench classes take them.
COMMIT_REGISTERS = (REG_STATUS, STATUS_BUSY, REG_COMMIT, COMMIT_START)


def params_from_env():
    return OgcParams(**env_params())


class Config:
    """One active configuration: per-channel OFFSET and GAIN and BYPASS."""

    def __init__(self, offsets, gains, bypass=0):
        self.offsets = list(offsets)
        self.gains = list(gains)
        self.bypass = int(bypass)

    def __repr__(self):
        return f"Config(offsets={self.offsets}, gains={self.gains}, bypass={self.bypass})"


def reset_config(params):
    return Config([0] * params.NCH, [params.UNITY] * params.NCH, 0)


def random_config(params, rng, spread=0.6):
    """Offsets within a fraction of full scale and gains around unity, some saturation."""
    offsets = [rng.randint(int(params.offset_min * spread), int(params.offset_max * spread) // 2)
               for _ in range(params.NCH)]
    gains = [rng.randint(int(params.UNITY * 0.5), int(params.UNITY * 1.6)) * rng.choice([1, 1, 1, -1])
             for _ in range(params.NCH)]
    gains = [min(max(g, params.gain_min), params.gain_max) for g in gains]
    return Config(offsets, gains, 0)


def random_samples(params, rng, count):
    return [rng.randint(params.x_min, params.x_max) for _ in range(count)]


def framed_tlasts(params, count):
    """Correct framing: TLAST on every channel NCH-1 sample."""
    return [int(index % params.NCH == params.NCH - 1) for index in range(count)]


class Epoch(StreamEpoch):
    """Everything the ports showed between two resets, with the edge numbers of the events, and
    the configuration segments the tests expect."""

    REG_STATUS, STATUS_BUSY, REG_COMMIT, COMMIT_START = COMMIT_REGISTERS

    def __init__(self, start_edge, params):
        super().__init__(start_edge)
        # (first sample index, Config): the active configuration from that sample on.
        self.segments = [(0, reset_config(params))]
        self.m_rise_edges = []
        self.run_edges = []  # edges at which the calibration entered RUN

    def last_write(self, addr, predicate=lambda write: True):
        for write in reversed(self.writes):
            if write["addr"] == addr and write["resp"] == OKAY and predicate(write):
                return write
        raise AssertionError(f"no accepted write to 0x{addr:03x} in this epoch")

    def read_after(self, edge, addr, predicate):
        for read in self.reads:
            if read["addr"] == addr and read["ar_edge"] > edge and read["resp"] == OKAY and predicate(read):
                return read
        raise AssertionError(f"no matching read of 0x{addr:03x} after edge {edge}")


class PortMonitor(dsptb.PortMonitor):
    """The shared port monitor, with the bank's swap and busy, the datapath advance and the
    calibration state."""

    HAS_TLAST = True

    def __init__(self, tb):
        super().__init__(tb)
        self.swap_count = 0
        self.in_flight_max = 0
        self.commit_open = None     # None: no commit pending; else: True once m_axis stalled meanwhile
        self.prev_mvalid = 0
        self.prev_cal_state = 0
        self.frame = self.dut.u_frame
        self.bank = self.dut.u_coeff_bank
        self.datapath = self.dut.u_datapath
        self.cal = self.dut.u_cal

    def make_epoch(self, start_edge):
        return Epoch(start_edge, self.params)

    def epoch_started(self):
        self.commit_open = None
        self.prev_mvalid = 0
        self.prev_cal_state = 0

    def sample_points(self, sample):
        sample["swap"] = int(self.bank.bank_swap.value)
        sample["busy"] = int(self.bank.bank_busy.value)
        sample["advance"] = int(self.datapath.dp_advance.value)
        sample["cal_state"] = int(self.cal.cal_state.value)

    def after_sample(self, sample, edge):
        """State seen right after edge `edge`: rises of m_axis_tvalid and of the calibration RUN."""
        epoch = self.epoch
        if sample["m_valid"] and not self.prev_mvalid:
            epoch.m_rise_edges.append((edge, len(epoch.words)))
        self.prev_mvalid = sample["m_valid"]
        if sample["cal_state"] == CAL_STATE_RUN and self.prev_cal_state != CAL_STATE_RUN:
            epoch.run_edges.append(edge)
        self.prev_cal_state = sample["cal_state"]
        self.in_flight_max = max(self.in_flight_max, self.in_flight())

    def on_write_done(self, write):
        super().on_write_done(write)
        if self.epoch.is_commit_write(write):
            self.commit_open = False

    def apply_points(self, sample, edge):
        if sample["m_stalled"] and self.commit_open is not None and sample["busy"]:
            self.commit_open = True
            cover("commit pending while m_axis stalled")
        if sample["swap"]:
            self.epoch.swap_edges.append(edge)
            self.swap_count += 1
            if sample["m_stalled"]:
                cover("swap while m_axis stalled")
            if self.commit_open:
                cover("swap after a stall with the commit pending")
            self.commit_open = None


def decode_output(params, word, index):
    return dsptb.decode_output(word, params.BOUT, params.MW, index)


def configs_per_sample(segments, count):
    """The Config of every sample index from a segment list (or one Config for all)."""
    if isinstance(segments, Config):
        return [segments] * count
    configs = []
    for index in range(count):
        current = segments[0][1]
        for start, config in segments:
            if start <= index:
                current = config
        configs.append(current)
    return configs


def expected_stream(params, samples, tlasts, segments):
    configs = configs_per_sample(segments, len(samples))
    sets = [(config.offsets, config.gains) for config in configs]
    return process(samples, tlasts, sets, params, [config.bypass for config in configs])


def check_lasts(params, epoch, label):
    _, out_lasts, _, _ = process(epoch.samples, epoch.tlasts, [([0] * params.NCH, [params.UNITY] * params.NCH)]
                                 * len(epoch.samples), params)
    for index, last in enumerate(epoch.m_lasts):
        assert last == out_lasts[index], (
            f"{label}: output {index} m_axis_tlast {last}, expected {out_lasts[index]} (channel of the "
            "sample is NCH-1 exactly when TLAST is expected)")


def check_outputs(params, epoch, config=None, complete=True, label="stream", sat_from=0):
    """Every output of the epoch equals the model with the epoch's configuration segments (or
    one Config); returns (outputs, channels saturated from sample `sat_from` on)."""
    if config is None:
        config = epoch.segments
    outputs = [decode_output(params, word, index) for index, word in enumerate(epoch.words)]
    check_counts(len(outputs), len(epoch.samples), complete, label)
    expected, _, _, _ = expected_stream(params, epoch.samples, epoch.tlasts, config)
    for index, value in enumerate(outputs):
        assert value == expected[index], (
            f"{label}: output {index} is {value}, model {expected[index]} (input {epoch.samples[index]}, "
            f"m_axis edge {epoch.m_edges[index]}, {config})")
    check_lasts(params, epoch, label)
    ys, _, _, _ = expected_stream(params, epoch.samples[:len(outputs)], epoch.tlasts[:len(outputs)], config)
    channels, _, _ = frame_channels(epoch.tlasts, params.NCH)
    configs = configs_per_sample(config, len(outputs))
    sats = set()
    for index in range(sat_from, len(outputs)):
        cfg = configs[index]
        y_free = unclamped(params, epoch.samples[index], channels[index], cfg)
        if y_free != ys[index]:
            sats.add(channels[index])
    return outputs, sats


def unclamped(params, x, chan, config):
    """The rounded value before saturation (equal to the output exactly when no clamp)."""
    if config.bypass:
        return align(x * params.UNITY, params)
    return align((x - config.offsets[chan]) * config.gains[chan], params)


def check_switch(params, epoch, new, low, high, complete=True, label="switch"):
    """Outputs follow the epoch's segments, then `new`, from one switch index s that is a frame
    start with low <= s <= high. Returns the candidate switch indices."""
    old = epoch.segments
    outputs = [decode_output(params, word, index) for index, word in enumerate(epoch.words)]
    if complete:
        assert len(outputs) == len(epoch.samples), (
            f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs")
    exp_old, _, _, _ = expected_stream(params, epoch.samples, epoch.tlasts, old)
    exp_new, _, _, _ = expected_stream(params, epoch.samples, epoch.tlasts, new)
    prefix_old, suffix_new = switch_bounds(outputs, exp_old, exp_new, label, "set")
    _, _, starts = frame_channels(epoch.tlasts, params.NCH)
    candidates = [s for s in starts if suffix_new <= s <= prefix_old and low <= s <= high]
    assert candidates, (
        f"{label}: switch index in [{suffix_new}, {prefix_old}] has no frame start inside the window "
        f"[{low}, {high}] (frame starts {[s for s in starts if low - 8 <= s <= high + 8]}): a frame "
        "was split between two coefficient sets or the swap came outside its window")
    check_lasts(params, epoch, label)
    return candidates


class OgcTb(DspTb):
    """One ogc_top instance: the shared testbench with the corrector's register routines and a
    register model of the shadow bank as the tests wrote it."""

    REG_STATUS, STATUS_BUSY, REG_COMMIT, COMMIT_START = COMMIT_REGISTERS
    STATUS_POLL_LIMIT = STATUS_POLL_LIMIT
    DRAIN_MARGIN = 3

    def __init__(self, dut, seed, watchdog_cycles, name, axil_master=True):
        params = params_from_env()
        super().__init__(dut, params, random.Random(seed), watchdog_cycles, name, params.BIN,
                         params.SW, axil_master)
        self.regs = RegModel(params)

    def make_monitor(self):
        return PortMonitor(self)

    def advance_handle(self):
        return self.dut.u_datapath.dp_advance

    def drain_limit(self):
        return 2000 + 20 * len(self.epoch.samples)

    def reset_covers(self):
        super().reset_covers()
        if int(self.dut.u_cal.cal_state.value) != 0:
            cover("reset while calibrating")

    def on_reset(self):
        """Configuration and register expectations go back to reset."""
        self.regs = RegModel(self.params)

    @property
    def config(self):
        """The active configuration the tests expect for the next samples."""
        return self.epoch.segments[-1][1]

    def set_config(self, config, start=None):
        """The active configuration changes from sample `start` on (default: the next one)."""
        epoch = self.epoch
        if start is None:
            start = len(epoch.samples)
        epoch.segments.append((start, Config(config.offsets, config.gains, config.bypass)))

    # -------------------------------------------------------------- registers
    async def write_expect(self, addr, value, strb=0xF, busy=False, cal_busy=False, what=""):
        """Write and check the response against the register model (which it updates)."""
        expected, commit, cal = self.regs.write(addr, to_unsigned(value, 32), strb, busy, cal_busy)
        resp = await self.write_resp(addr, value, expected, strb, what)
        return resp, commit, cal

    async def program(self, config):
        """Write every shadow OFFSET and GAIN of `config`."""
        for chan in range(self.params.NCH):
            await self.write_ok(REG_OFFSET_BASE + 4 * chan, config.offsets[chan])
            await self.write_ok(REG_GAIN_BASE + 4 * chan, config.gains[chan])
            self.regs.offsets[chan] = config.offsets[chan]
            self.regs.gains[chan] = config.gains[chan]

    async def load(self, config):
        """Program, commit and wait for the swap (stream idle at a boundary); set BYPASS."""
        await self.program(config)
        swaps = self.monitor.swap_count
        await self.commit()
        await self.wait_not_busy()
        assert self.monitor.swap_count == swaps + 1, (
            f"{self.monitor.swap_count - swaps} swaps seen for one commit")
        await self.set_bypass(config.bypass)
        self.set_config(config)

    async def set_bypass(self, value):
        ctrl = await self.read_ok(REG_CTRL)
        await self.write_ok(REG_CTRL, (ctrl & ~(CTRL_BYPASS | CTRL_CAL_START)) | (CTRL_BYPASS if value else 0), 0x1)
        self.regs.bypass = int(bool(value))
        # Taken at the next frame boundary edge: a few idle edges at a boundary are enough.
        await self.cycles(3)

    async def check_shadow(self, label):
        for chan in range(self.params.NCH):
            for base, values in ((REG_OFFSET_BASE, self.regs.offsets), (REG_GAIN_BASE, self.regs.gains)):
                data = await self.read_ok(base + 4 * chan)
                assert data == to_unsigned(values[chan], 32), (
                    f"{label}: 0x{base + 4 * chan:03x} reads 0x{data:08x}, expected {values[chan]} "
                    f"sign-extended (0x{to_unsigned(values[chan], 32):08x})")

    async def status(self):
        return await self.read_ok(REG_STATUS)

    async def clear_status(self):
        await self.write_ok(REG_STATUS, 0xFFFFFFFF)
        self.regs.cal_done = 0
        self.regs.frame_err = 0
        self.regs.sat = 0

    async def check_status(self, label, mask=None):
        """STATUS read equals the register model (BUSY expected 0)."""
        expected = self.regs.status_image(False)
        status = await self.status()
        if mask is not None:
            expected &= mask
            status &= mask
        assert status == expected, f"{label}: STATUS 0x{status:08x}, expected 0x{expected:08x}"
        return status

    # -------------------------------------------------------------- streams
    def send(self, samples, tlasts=None):
        """Queue beats on s_axis (pad bits carry junk); TLAST as given, or correct framing. The
        sequence must end with a TLAST beat (a bus-model frame ends with one)."""
        if tlasts is None:
            tlasts = framed_tlasts(self.params, len(samples))
        assert len(tlasts) == len(samples) and (not samples or tlasts[-1]), "stream must end with TLAST"
        frames, frame = [], []
        for sample, last in zip(samples, tlasts):
            frame.append(sample)
            if last:
                frames.append(frame)
                frame = []
        self.send_frames(frames)
