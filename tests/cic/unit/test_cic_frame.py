"""Unit test of cic_frame: input buffer, admission, channel and decimation counters, the frame
rules, hold-off, the snapshot strobe and the IDLE / CLEAR / RUN sequence.

A cycle model written from the specification ("Channels and frames", "Enable, disable and
drain", "Pipeline", "Latency", "Units and their interfaces") is compared with every output in
every cycle:

* frm_advance = !(rnd_valid_r2 && !outbuf_ready), in the same cycle;
* s_axis_tready: the two-entry buffer has room and the unit is enabled (RUN and regs_enable);
  frm_enabled likewise; regs_enable rising in IDLE with an empty buffer and a drained pipeline
  gives one CLEAR cycle (frm_clear) and then RUN: ENABLED two edges after regs_enable rose;
  regs_enable_nxt is driven as its contract says (regs_enable takes its value on the next edge);
* s_axis_tready comes from a flop: in a quarter of the cycles every input is flipped and put
  back between the edges, and s_axis_tready must not move;
* admission on an advancing edge when the buffer holds a sample, unless that sample would end a
  decimating frame fewer than NCH advancing edges after the previous one (hold-off); the
  admitted sample leaves on frm_*_s1 with its channel and sign-extended value, and a framing
  error pulses frm_frame_err;
* frm_snap_en in the cycle in which the end of a decimating frame has passed ORDER advancing
  edges since its admission, with advance high;
* the pipeline is drained 2*ORDER + NCH + 4 advancing edges after the last admission; a start
  waits for it. RATE is latched at CLEAR.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
import cicsim  # noqa: E402
from cic_model import decode_input, to_unsigned  # noqa: E402
from cicunit import (  # noqa: E402
    Watchdog, env_params, hold_reset_from_time_zero, set_rng, start_clock, value)

SEED_DIRECTED = 0xC1F10001
SEED_RANDOM = 0xC1F10002
WATCHDOG_CYCLES = 60000
RANDOM_CYCLES = 6000

IDLE, CLEAR, RUN = "IDLE", "CLEAR", "RUN"

PARAMETER_SETS = {
    # Three channels, BIN = 5 in an 8-bit bus (pad bits), RMAX = 5, ORDER = 2: drain 11 cycles.
    "nch3": {"ORDER": 2, "D": 1, "RMAX": 5, "BIN": 5, "BOUT": 8, "NCH": 3},
}


class FrameModel:
    def __init__(self, params):
        self.params = params
        self.reset()

    def reset(self):
        params = self.params
        self.state = IDLE
        self.buffer = []
        self.chan = 0
        self.dec = 0
        self.rate_m1 = params.RMAX - 1
        self.hold = None           # advancing edges since the last decimating-frame end
        self.drain = params.drain_cycles
        self.valid_s1 = 0
        self.chan_s1 = None
        self.data_s1 = None
        self.frame_err = 0
        self.clear = 0
        self.tokens = []
        self.admissions = 0
        self.held_off = 0
        self.snaps = 0
        self.errors = 0

    def outputs(self, drive):
        """Combinational view of the current cycle."""
        params = self.params
        advance = int(not (drive["rnd_valid"] and not drive["outbuf_ready"]))
        enabled = int(self.state == RUN and drive["enable"])
        tready = int(len(self.buffer) < 2 and enabled)
        admit = False
        ends_decimating = False
        if advance and self.buffer:
            _, tlast = self.buffer[0]
            ends_frame = tlast or self.chan == params.NCH - 1
            ends_decimating = ends_frame and self.dec == self.rate_m1
            held = ends_decimating and self.hold is not None and self.hold + 1 < params.NCH
            admit = not held
        snap = int(advance and any(pos == params.ORDER for pos in self.tokens))
        return {"advance": advance, "enabled": enabled, "tready": tready, "admit": admit,
                "ends_decimating": ends_decimating, "snap": snap}

    def step(self, drive, out):
        params = self.params
        push = drive["tvalid"] and out["tready"]
        start = self.state == IDLE and drive["enable"] and not self.buffer and \
            self.drain >= params.drain_cycles
        self.frame_err = 0
        if out["advance"]:
            if out["snap"]:
                self.snaps += 1
            self.tokens = [pos + 1 for pos in self.tokens if pos != params.ORDER]
            if self.hold is not None:
                self.hold += 1
            self.drain += 1
            if out["admit"]:
                word, tlast = self.buffer.pop(0)
                last_channel = self.chan == params.NCH - 1
                self.valid_s1 = 1
                self.chan_s1 = self.chan
                self.data_s1 = to_unsigned(decode_input(params, word), params.BREG)
                if bool(tlast) != last_channel:
                    self.frame_err = 1
                    self.errors += 1
                if tlast or last_channel:
                    self.chan = 0
                    if self.dec == self.rate_m1:
                        self.dec = 0
                        self.tokens.append(0)
                        self.hold = 0
                    else:
                        self.dec += 1
                else:
                    self.chan += 1
                self.drain = 0
                self.admissions += 1
            else:
                self.valid_s1 = 0
                if self.buffer:
                    self.held_off += 1
        if push:
            self.buffer.append((drive["tdata"], drive["tlast"]))
        self.clear = 0
        if self.state == RUN:
            if not drive["enable"]:
                self.state = IDLE
        elif self.state == CLEAR:
            self.state = RUN
        elif start:
            self.state = CLEAR
            self.clear = 1
            self.chan = 0
            self.dec = 0
            self.hold = None
            self.rate_m1 = drive["rate"] - 1


class StreamSource:
    """s_axis beats with random gaps; a beat holds until its handshake."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.queue = []
        self.current = None
        self.valid_prob = 1.0

    def add_frames(self, lengths):
        params = self.params
        for length in lengths:
            for index in range(length):
                word = self.rng.getrandbits(params.s_width)
                self.queue.append((word, int(index == length - 1)))

    def drive(self):
        if self.current is None and self.queue and self.rng.random() < self.valid_prob:
            self.current = self.queue.pop(0)
        if self.current is None:
            return 0, self.rng.getrandbits(self.params.s_width), self.rng.getrandbits(1)
        return 1, self.current[0], self.current[1]

    def handshake(self):
        self.current = None

    def empty(self):
        return self.current is None and not self.queue


class FrameBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.model = FrameModel(params)
        self.source = StreamSource(params, rng)
        self.enable = 0            # regs_enable in this cycle
        self.enable_next = 0       # regs_enable_nxt: regs_enable after the next edge
        self.probe_prob = 0.25
        self.rate = params.RMAX
        self.stall_prob = 0.0
        self.cycle = 0
        self.enable_edge = None
        self.enabled_edges = []

    async def step(self, in_reset=False):
        dut = self.dut
        params = self.params
        tvalid, tdata, tlast = self.source.drive()
        stalled = self.rng.random() < self.stall_prob
        drive = {"tvalid": tvalid, "tdata": tdata, "tlast": tlast, "enable": self.enable,
                 "rate": self.rate, "rnd_valid": int(stalled or self.rng.random() < 0.5),
                 "outbuf_ready": int(not stalled)}
        dut.s_axis_tvalid.value = tvalid
        dut.s_axis_tdata.value = tdata
        dut.s_axis_tlast.value = tlast
        dut.regs_enable.value = self.enable
        dut.regs_enable_nxt.value = self.enable_next
        dut.regs_rate.value = self.rate
        dut.rnd_valid_r2.value = drive["rnd_valid"]
        dut.outbuf_ready.value = drive["outbuf_ready"]
        await ReadOnly()
        where = f"cycle {self.cycle}"
        if self.rng.random() < self.probe_prob:
            await self.probe_tready(drive, where)
        if in_reset:
            assert value(dut.s_axis_tready) == 0, f"{where}: s_axis_tready high in reset"
            assert value(dut.frm_valid_s1) == 0 and value(dut.frm_clear) == 0
        else:
            out = self.model.outputs(drive)
            self.check(where, out)
            if tvalid and out["tready"]:
                self.source.handshake()
            self.model.step(drive, out)
        await RisingEdge(dut.clk)
        self.cycle += 1
        if self.enable_next != self.enable:
            self.enable = self.enable_next
            if self.enable:
                self.enable_edge = self.cycle
        await Timer(1, unit="ns")

    async def probe_tready(self, drive, where):
        """Flip every input between the edges, then put them back: s_axis_tready, a flop, holds."""
        dut = self.dut
        held = value(dut.s_axis_tready)
        flipped = {dut.s_axis_tvalid: 1 - drive["tvalid"], dut.s_axis_tlast: 1 - drive["tlast"],
                   dut.regs_enable: 1 - self.enable, dut.regs_enable_nxt: 1 - self.enable_next,
                   dut.rnd_valid_r2: 1 - drive["rnd_valid"], dut.outbuf_ready: 1 - drive["outbuf_ready"]}
        original = {dut.s_axis_tvalid: drive["tvalid"], dut.s_axis_tlast: drive["tlast"],
                    dut.regs_enable: self.enable, dut.regs_enable_nxt: self.enable_next,
                    dut.rnd_valid_r2: drive["rnd_valid"], dut.outbuf_ready: drive["outbuf_ready"]}
        for values in (flipped, original):
            await Timer(1, unit="ns")
            for handle, level in values.items():
                handle.value = level
            await ReadOnly()
            seen = value(dut.s_axis_tready)
            assert seen == held, (
                f"{where}: s_axis_tready moved from {held} to {seen} between the edges when the "
                "inputs changed (it must come from a flop)")

    def check(self, where, out):
        dut = self.dut
        model = self.model
        for name, expected in (("s_axis_tready", out["tready"]), ("frm_advance", out["advance"]),
                               ("frm_enabled", out["enabled"]), ("frm_snap_en", out["snap"]),
                               ("frm_clear", model.clear), ("frm_valid_s1", model.valid_s1),
                               ("frm_frame_err", model.frame_err)):
            seen = value(getattr(dut, name))
            assert seen == expected, (
                f"{where}: {name} = {seen}, expected {expected} (state {model.state}, buffer "
                f"{len(model.buffer)}, channel {model.chan}, count {model.dec}/{model.rate_m1}, "
                f"hold {model.hold}, drain {model.drain}, tokens {model.tokens})")
        if model.valid_s1:
            assert value(dut.frm_chan_s1) == model.chan_s1, (
                f"{where}: frm_chan_s1 {value(dut.frm_chan_s1)}, expected {model.chan_s1}")
            assert value(dut.frm_data_s1) == model.data_s1, (
                f"{where}: frm_data_s1 0x{value(dut.frm_data_s1):x}, expected 0x{model.data_s1:x}")
        if out["enabled"] and self.enable_edge is not None:
            self.enabled_edges.append(self.cycle - self.enable_edge)
            self.enable_edge = None

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def set_enable(self, enable):
        """regs_enable_nxt = enable for one cycle: regs_enable takes it on the next edge."""
        self.enable_next = enable
        await self.step()

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        raise AssertionError(f"{what} not reached within {limit} cycles")


async def start(dut):
    params = env_params()
    hold_reset_from_time_zero(dut, [dut.s_axis_tvalid, dut.regs_enable, dut.regs_enable_nxt,
                                    dut.rnd_valid_r2])
    dut.outbuf_ready.value = 1
    dut.regs_rate.value = params.RMAX
    dut.s_axis_tdata.value = 0
    dut.s_axis_tlast.value = 0
    start_clock(dut.clk, start_high=False)
    for _ in range(2):
        await RisingEdge(dut.clk)
    await Timer(1, unit="ns")
    dut.rst_n.value = 1
    return params


@cocotb.test()
async def test_frame_directed(dut):
    """Enable timing, well-formed frames at every R, early and missing TLAST, hold-off, disable
    with samples in the buffer, a start that waits for the drain."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_frame_directed")
    bench = FrameBench(dut, params, set_rng(SEED_DIRECTED))
    model = bench.model
    nch = params.NCH
    await bench.run(3)
    for rate in (2, params.RMAX, 3):
        bench.rate = rate
        await bench.set_enable(1)
        await bench.until(lambda: model.state == RUN, 10, "RUN")
        bench.source.valid_prob = 1.0
        bench.source.add_frames([nch] * (4 * rate))
        await bench.until(bench.source.empty, 400, "stream sent")
        await bench.run(params.drain_cycles + 4)
        await bench.set_enable(0)
        await bench.run(params.drain_cycles + 4)
    assert bench.enabled_edges and all(edges == 2 for edges in bench.enabled_edges), (
        f"ENABLED rose {bench.enabled_edges} edges after regs_enable, expected 2")
    # Frame errors and one-sample frames (hold-off at R = 2).
    bench.rate = 2
    await bench.set_enable(1)
    await bench.until(lambda: model.state == RUN, 10, "RUN")
    bench.source.add_frames([nch, 1, nch, nch + 2, nch, 2, nch] + [1] * 12)
    await bench.until(bench.source.empty, 600, "frames sent")
    await bench.run(params.drain_cycles + 4)
    assert model.errors > 0 and model.held_off > 0, (model.errors, model.held_off)
    # Disable with the buffer full (advance low): the two buffered samples are still admitted.
    bench.stall_prob = 1.0
    bench.source.add_frames([nch] * 4)
    await bench.run(12)
    assert len(model.buffer) == 2
    await bench.set_enable(0)
    bench.stall_prob = 0.0
    await bench.until(lambda: not model.buffer, 20, "buffer empty")
    # Start before the drain: waits in IDLE.
    await bench.set_enable(1)
    waited = 0
    while model.state != RUN:
        await bench.step()
        waited += 1
        assert waited < 4 * params.drain_cycles, "start never taken"
    assert waited > 2, f"start taken after {waited} cycles, before the pipeline drained"
    await bench.run(20)
    watchdog.cancel()


@cocotb.test()
async def test_frame_random(dut):
    """Random frames (errors included), gaps, stalls, enable toggles, R changes while disabled,
    and a reset in the middle, against the cycle model."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_frame_random")
    rng = set_rng(SEED_RANDOM)
    bench = FrameBench(dut, params, rng)
    nch = params.NCH
    for cycle in range(RANDOM_CYCLES):
        if cycle == RANDOM_CYCLES // 2:
            dut.rst_n.value = 0
            bench.source.queue.clear()
            bench.source.current = None
            bench.enable = 0
            bench.enable_next = 0
            for _ in range(3):
                await bench.step(in_reset=True)
            bench.model.reset()
            dut.rst_n.value = 1
        if len(bench.source.queue) < 8:
            bench.source.add_frames([rng.choice([nch] * 8 + [1, nch + 1, max(1, nch - 1)])
                                     for _ in range(4)])
        if cycle % 150 == 0:
            bench.source.valid_prob = rng.choice([1.0, 0.7, 0.3])
            bench.stall_prob = rng.choice([0.0, 0.2, 0.6])
        if rng.random() < 0.004:
            bench.enable_next = 1 - bench.enable_next
        if not bench.enable and not bench.enable_next and rng.random() < 0.05:
            bench.rate = rng.randint(2, params.RMAX)
        elif bench.enable_next == 0 and cycle % 500 == 0:
            bench.enable_next = 1
        await bench.step()
    model = bench.model
    assert model.admissions > 400 and model.snaps > 20 and model.errors > 0, (
        model.admissions, model.snaps, model.errors)
    watchdog.cancel()


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_cic_frame_sim(set_name):
    cicsim.run_unit(["cic_frame"], "cic_frame", "test_cic_frame", set_name,
                    cicsim.with_defaults(PARAMETER_SETS[set_name]), common=["dsp_skid_buf"])
