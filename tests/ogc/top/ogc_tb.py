"""Top-level testbench library for ogc_top.

Clock and reset, the cocotbext-axi bus models, an edge-accurate monitor of every handshake and
of the specification's observation points, scoreboards against the bit-true model (static
configuration, one switch at a frame start, calibration windows), cover points and a watchdog.
"""

import logging
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.axi import (AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSink,
                           AxiStreamSource)

from dspbench import ToggleCounter, Watchdog, collect_signals, env_params  # noqa: F401  (re-exported)
from ogc_model import (  # noqa: F401  (re-exported to the tests)
    COMMIT_START, CTRL_BYPASS, CTRL_CAL_LOG2_LSB, CTRL_CAL_START, MAX_IN_FLIGHT, OKAY,
    REG_CAL_RESULT_BASE, REG_COMMIT, REG_CTRL, REG_GAIN_BASE, REG_OFFSET_BASE, REG_STATUS, SLVERR,
    STATUS_BUSY, STATUS_CAL_DONE, STATUS_FRAME_ERR, STATUS_SAT_LSB, OgcParams, RegModel, align,
    cal_results, frame_channels, process, to_signed, to_unsigned)

CLOCK_PERIOD_NS = 10
READY_RISE_EDGE = 3          # ready outputs rise on the third edge after aresetn rises
STATUS_POLL_LIMIT = 3000
CAL_STATE_RUN = 2

COVER_COUNTS = {}


def params_from_env():
    return OgcParams(**env_params())


def cover(name, hits=1):
    COVER_COUNTS[name] = COVER_COUNTS.get(name, 0) + hits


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


def burst_pause(rng, busy_probability, longest_burst):
    while True:
        paused = rng.random() < busy_probability
        for _ in range(rng.randint(1, longest_burst)):
            yield paused


class Epoch:
    """Everything the ports showed between two resets, with the edge numbers of the events."""

    def __init__(self, start_edge, params):
        self.start_edge = start_edge
        # (first sample index, Config): the active configuration from that sample on.
        self.segments = [(0, reset_config(params))]
        self.s_edges = []
        self.samples = []
        self.tlasts = []
        self.m_edges = []
        self.words = []
        self.m_lasts = []
        self.m_rise_edges = []
        self.writes = []     # dicts: addr, data, strb, exec_edge, b_edge, resp
        self.reads = []      # dicts: addr, ar_edge, r_edge, data, resp
        self.swap_edges = []
        self.run_edges = []  # edges at which the calibration entered RUN

    def accepted_up_to(self, edge):
        return sum(1 for e in self.s_edges if e <= edge)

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


class PortMonitor:
    """Samples every bus and the observation points in ReadOnly after each edge; a value pair
    seen after edge e is a handshake on edge e+1 unless a reset came in between."""

    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        self.params = tb.params
        self.edge = 0
        self.reset_generation = 0
        self.epoch = Epoch(0, self.params)
        self.aw_queue, self.w_queue, self.ar_queue, self.exec_queue = [], [], [], []
        self.swap_count = 0
        self.in_flight_max = 0
        self.commit_open = None     # None: no commit pending; else: True once m_axis stalled meanwhile
        self.prev_bvalid = 0
        self.prev_mvalid = 0
        self.prev_cal_state = 0
        self.frame = self.dut.u_frame
        self.bank = self.dut.u_coeff_bank
        self.datapath = self.dut.u_datapath
        self.cal = self.dut.u_cal

    def new_epoch(self):
        old = self.epoch
        self.reset_generation += 1
        self.epoch = Epoch(self.edge, self.params)
        self.aw_queue, self.w_queue, self.ar_queue, self.exec_queue = [], [], [], []
        self.commit_open = None
        self.prev_bvalid = 0
        self.prev_mvalid = 0
        self.prev_cal_state = 0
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
                self._after_edge(pending, self.edge)

    def _sample(self):
        dut = self.dut
        sample = {"generation": self.reset_generation}
        if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value):
            sample["s"] = (int(dut.s_axis_tdata.value), int(dut.s_axis_tlast.value))
        m_valid = int(dut.m_axis_tvalid.value)
        m_ready = int(dut.m_axis_tready.value)
        sample["m_valid"] = m_valid
        if m_valid and m_ready:
            sample["m"] = (int(dut.m_axis_tdata.value), int(dut.m_axis_tlast.value))
        sample["m_stalled"] = m_valid and not m_ready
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
        sample["swap"] = int(self.bank.bank_swap.value)
        sample["busy"] = int(self.bank.bank_busy.value)
        sample["advance"] = int(self.datapath.dp_advance.value)
        sample["cal_state"] = int(self.cal.cal_state.value)
        return sample

    def _after_edge(self, sample, edge):
        """State seen right after edge `edge`: rises of BVALID, m_axis_tvalid, cal RUN."""
        epoch = self.epoch
        if sample["bvalid"] and not self.prev_bvalid:
            self.exec_queue.append(edge)
        self.prev_bvalid = sample["bvalid"]
        if sample["m_valid"] and not self.prev_mvalid:
            epoch.m_rise_edges.append((edge, len(epoch.words)))
        self.prev_mvalid = sample["m_valid"]
        if sample["cal_state"] == CAL_STATE_RUN and self.prev_cal_state != CAL_STATE_RUN:
            epoch.run_edges.append(edge)
        self.prev_cal_state = sample["cal_state"]
        self.in_flight_max = max(self.in_flight_max, self.in_flight())

    def _apply(self, sample, edge):
        params = self.params
        epoch = self.epoch
        if "s" in sample:
            data, last = sample["s"]
            epoch.s_edges.append(edge)
            epoch.samples.append(to_signed(data, params.BIN))
            epoch.tlasts.append(last)
        if "m" in sample:
            data, last = sample["m"]
            epoch.m_edges.append(edge)
            epoch.words.append(data)
            epoch.m_lasts.append(last)
        if "aw" in sample:
            self.aw_queue.append(sample["aw"] & 0xFFC)
        if "w" in sample:
            self.w_queue.append(sample["w"])
        if "b" in sample:
            assert self.aw_queue and self.w_queue, f"edge {edge}: B handshake without AW and W"
            assert self.exec_queue, f"edge {edge}: B handshake without a BVALID rise"
            addr = self.aw_queue.pop(0)
            data, strb = self.w_queue.pop(0)
            write = {"addr": addr, "data": data, "strb": strb, "exec_edge": self.exec_queue.pop(0),
                     "b_edge": edge, "resp": sample["b"]}
            epoch.writes.append(write)
            if addr == REG_COMMIT and sample["b"] == OKAY and strb & 1 and data & COMMIT_START:
                self.commit_open = False
        if "ar" in sample:
            self.ar_queue.append((sample["ar"] & 0xFFC, edge))
        if "r" in sample:
            assert self.ar_queue, f"edge {edge}: R handshake without AR"
            addr, ar_edge = self.ar_queue.pop(0)
            data, resp = sample["r"]
            epoch.reads.append({"addr": addr, "ar_edge": ar_edge, "r_edge": edge, "data": data, "resp": resp})
        if sample["m_stalled"] and self.commit_open is not None and sample["busy"]:
            self.commit_open = True
            cover("commit pending while m_axis stalled")
        if sample["swap"]:
            epoch.swap_edges.append(edge)
            self.swap_count += 1
            if sample["m_stalled"]:
                cover("swap while m_axis stalled")
            if self.commit_open:
                cover("swap after a stall with the commit pending")
            self.commit_open = None


def decode_output(params, word, index):
    value = to_signed(word, params.BOUT)
    assert word == to_unsigned(value, params.MW), (
        f"output {index}: m_axis_tdata 0x{word:x} is not {value} sign-extended to {params.MW} bits")
    return value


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
    assert len(outputs) <= len(epoch.samples), (
        f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs (duplicated output)")
    if complete:
        assert len(outputs) == len(epoch.samples), (
            f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs (dropped sample)")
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
    prefix_old = 0
    while prefix_old < len(outputs) and outputs[prefix_old] == exp_old[prefix_old]:
        prefix_old += 1
    suffix_new = len(outputs)
    while suffix_new > 0 and outputs[suffix_new - 1] == exp_new[suffix_new - 1]:
        suffix_new -= 1
    assert suffix_new <= prefix_old, (
        f"{label}: output {prefix_old} matches neither set in order (seen {outputs[prefix_old]}, "
        f"old {exp_old[prefix_old]}, new {exp_new[prefix_old]}); old prefix {prefix_old}, new suffix "
        f"from {suffix_new}")
    _, _, starts = frame_channels(epoch.tlasts, params.NCH)
    candidates = [s for s in starts if suffix_new <= s <= prefix_old and low <= s <= high]
    assert candidates, (
        f"{label}: switch index in [{suffix_new}, {prefix_old}] has no frame start inside the window "
        f"[{low}, {high}] (frame starts {[s for s in starts if low - 8 <= s <= high + 8]}): a frame "
        "was split between two coefficient sets or the swap came outside its window")
    check_lasts(params, epoch, label)
    return candidates


class OgcTb:
    """One ogc_top instance with its bus models, monitor and register and stream routines."""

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
            for signal in ("awvalid", "wvalid", "bready", "arvalid", "rready", "awaddr", "awprot",
                           "wdata", "wstrb", "araddr", "arprot"):
                getattr(dut, f"s_axil_{signal}").value = 0
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.aclk, dut.aresetn,
                                      reset_active_level=False, byte_lanes=1)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.aclk, dut.aresetn,
                                  reset_active_level=False, byte_lanes=1)
        self.monitor = PortMonitor(self)
        cocotb.start_soon(self.monitor.run())
        self.pad_bits = params.SW - params.BIN
        self.sink_count = 0
        self.regs = RegModel(params)           # the shadow bank as the tests wrote it

    # ------------------------------------------------------------------ clock and reset
    async def _power_up(self):
        await Timer(1, unit="ns")
        self.dut.aresetn.value = 0
        await Timer(1, unit="ns")
        Clock(self.dut.aclk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)

    @property
    def edge(self):
        return self.monitor.edge

    @property
    def config(self):
        """The active configuration the tests expect for the next samples."""
        return self.monitor.epoch.segments[-1][1]

    def set_config(self, config, start=None):
        """The active configuration changes from sample `start` on (default: the next one)."""
        epoch = self.monitor.epoch
        if start is None:
            start = len(epoch.samples)
        epoch.segments.append((start, Config(config.offsets, config.gains, config.bypass)))

    async def cycles(self, count):
        await ClockCycles(self.dut.aclk, count)

    async def reset(self, hold_cycles=None):
        """Assert aresetn between edges, check idle, release, check the readies; returns the
        epoch the reset ended. Configuration and register expectations go back to reset."""
        dut = self.dut
        rng = self.rng
        if hold_cycles is None:
            hold_cycles = rng.randint(2, 5)
        await RisingEdge(dut.aclk)
        await Timer(rng.randint(1, CLOCK_PERIOD_NS - 1), unit="ns")
        if self.monitor.in_flight() > 0 or not self.source.empty():
            cover("reset while streaming")
        if int(self.dut.u_cal.cal_state.value) != 0:
            cover("reset while calibrating")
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
        self.regs = RegModel(self.params)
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
    async def write(self, addr, value, strb=0xF):
        """A write with the given strobes (contiguous bytes); returns the response code."""
        value = to_unsigned(value, 32)
        first = (strb & -strb).bit_length() - 1 if strb else 0
        length = bin(strb).count("1")
        assert strb == 0 or strb == ((1 << length) - 1) << first, "non-contiguous strobes"
        if strb == 0:
            raise AssertionError("WSTRB = 0 needs the raw bus")
        payload = (value >> (8 * first)).to_bytes(4, "little")[:length]
        result = await self.master.write(addr + first, payload)
        assert result is not None, f"write 0x{addr:03x} flushed by a reset"
        return int(result.resp)

    async def read(self, addr):
        result = await self.master.read(addr, 4)
        assert result is not None, f"read 0x{addr:03x} flushed by a reset"
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def write_ok(self, addr, value, strb=0xF):
        resp = await self.write(addr, value, strb)
        assert resp == OKAY, f"write 0x{addr:03x} = 0x{to_unsigned(value, 32):x}: resp {resp}, expected OKAY"

    async def write_expect(self, addr, value, strb=0xF, busy=False, cal_busy=False, what=""):
        """Write and check the response against the register model (which it updates)."""
        expected, commit, cal = self.regs.write(addr, to_unsigned(value, 32), strb, busy, cal_busy)
        resp = await self.write(addr, value, strb)
        assert resp == expected, (
            f"{what}: write 0x{addr:03x} = 0x{to_unsigned(value, 32):08x} strb 0x{strb:x}: resp {resp}, "
            f"expected {expected}")
        return resp, commit, cal

    async def read_ok(self, addr):
        data, resp = await self.read(addr)
        assert resp == OKAY, f"read 0x{addr:03x}: resp {resp}, expected OKAY"
        return data

    async def program(self, config):
        """Write every shadow OFFSET and GAIN of `config`."""
        for chan in range(self.params.NCH):
            await self.write_ok(REG_OFFSET_BASE + 4 * chan, config.offsets[chan])
            await self.write_ok(REG_GAIN_BASE + 4 * chan, config.gains[chan])
            self.regs.offsets[chan] = config.offsets[chan]
            self.regs.gains[chan] = config.gains[chan]

    async def commit(self):
        await self.write_ok(REG_COMMIT, COMMIT_START)

    async def wait_not_busy(self):
        for _ in range(STATUS_POLL_LIMIT):
            status = await self.read_ok(REG_STATUS)
            if not status & STATUS_BUSY:
                return status
        raise AssertionError(f"STATUS.BUSY still 1 after {STATUS_POLL_LIMIT} reads")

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

    # ------------------------------------------------------------------ streams
    def send(self, samples, tlasts=None):
        """Queue beats on s_axis (pad bits carry junk); TLAST as given, or correct framing. The
        sequence must end with a TLAST beat (a bus-model frame ends with one)."""
        params = self.params
        if tlasts is None:
            tlasts = framed_tlasts(params, len(samples))
        assert len(tlasts) == len(samples) and (not samples or tlasts[-1]), "stream must end with TLAST"
        frame = []
        for sample, last in zip(samples, tlasts):
            junk = self.rng.getrandbits(self.pad_bits) << params.BIN if self.pad_bits else 0
            frame.append(to_unsigned(sample, params.BIN) | junk)
            if last:
                self.source.send_nowait(AxiStreamFrame(tdata=frame))
                frame = []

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
            if len(self.monitor.epoch.samples) >= count:
                return
            await RisingEdge(self.dut.aclk)
        raise AssertionError(f"only {len(self.monitor.epoch.samples)} of {count} samples accepted "
                             f"in {limit_cycles} cycles")

    async def drain(self, limit_cycles=None):
        params = self.params
        if limit_cycles is None:
            limit_cycles = 2000 + 20 * len(self.monitor.epoch.samples)
        idle_edges = 0
        for _ in range(limit_cycles):
            await RisingEdge(self.dut.aclk)
            epoch = self.monitor.epoch
            if self.source.empty() and self.source.idle() and len(epoch.words) == len(epoch.samples):
                idle_edges += 1
                if idle_edges > params.latency + 3:
                    self._check_sink_count()
                    return
            else:
                idle_edges = 0
        epoch = self.monitor.epoch
        raise AssertionError(f"drain: {len(epoch.words)} outputs for {len(epoch.samples)} inputs "
                             f"after {limit_cycles} cycles")

    def _check_sink_count(self):
        while not self.sink.empty():
            frame = self.sink.recv_nowait()
            self.sink_count += len(frame.tdata)
        assert self.sink_count == len(self.monitor.epoch.words), (
            f"sink received {self.sink_count} beats, monitor {len(self.monitor.epoch.words)}")

    async def wait_frozen(self, limit_cycles):
        """Wait until s_axis_tready is low and dp_advance has been low for a few cycles."""
        frozen = 0
        for _ in range(limit_cycles):
            await RisingEdge(self.dut.aclk)
            await ReadOnly()
            if not int(self.dut.u_datapath.dp_advance.value) and not int(self.dut.s_axis_tready.value):
                frozen += 1
                if frozen >= 4:
                    await RisingEdge(self.dut.aclk)
                    return
            else:
                frozen = 0
        raise AssertionError(f"pipeline did not fill within {limit_cycles} cycles with m_axis held")

    async def check_status(self, label, mask=None):
        """STATUS read equals the register model (BUSY expected 0)."""
        expected = self.regs.status_image(False)
        status = await self.status()
        if mask is not None:
            expected &= mask
            status &= mask
        assert status == expected, f"{label}: STATUS 0x{status:08x}, expected 0x{expected:08x}"
        return status
