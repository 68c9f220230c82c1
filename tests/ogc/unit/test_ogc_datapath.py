"""Unit test of ogc_datapath against the pipeline table of the specification, every cycle.

An admission loads _s1 (d = x - OFFSET, or x in BYPASS, with GAIN or UNITY, the channel and the
last flag); with dp_advance every stage moves on (_s2 the full product, _s3 rounded, saturated
and sign-extended to MW); dp_advance = !(dp_valid_s3 && !outbuf_ready); dp_sat_set is one-hot
on the channel in the one cycle whose edge loads a clamped result into _s3 (SAT[c] is set at
that edge), zero while the pipeline holds. Each sample carries its own random OFFSET, GAIN and BYPASS, extremes included; stalls and resets on
fixed named seeds.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from ogcunit import hold_reset_from_time_zero, named_rng, run_unit, unit_params, with_defaults  # noqa: E402
from dspbench import Watchdog, edge_then_settle, start_clock  # noqa: E402
from ogc_model import bypass, correct, to_unsigned  # noqa: E402

SEED_CORNERS = 0xD4700001
SEED_RANDOM = 0xD4700002
WATCHDOG_CYCLES = 40000

PARAMETER_SETS = {
    "nch8_wide": {"NCH": 8, "BIN": 24, "BGAIN": 24, "BOUT": 32},
    "shift_left": {"NCH": 2, "BIN": 8, "BGAIN": 4, "BOUT": 32},
}


class PipeModel:
    """Three stages of (y, sat, chan, last); the arithmetic comes from the bit-true model."""

    def __init__(self, params):
        self.params = params
        self.reset()

    def reset(self):
        self.stages = [None, None, None]

    def advance(self, outbuf_ready):
        return not (self.stages[2] is not None and not outbuf_ready)

    def sat_set(self, outbuf_ready):
        """The SAT event of the result that the coming edge loads into _s3."""
        s2 = self.stages[1]
        if self.advance(outbuf_ready) and s2 is not None and s2[1]:
            return 1 << s2[2]
        return 0

    def edge(self, outbuf_ready, admitted):
        """`admitted`: (x, offset, gain, bypass, chan, last) or None. Returns the result that
        left _s3 into the output buffer, if any."""
        if not self.advance(outbuf_ready):
            assert admitted is None
            return None
        left = self.stages[2]
        self.stages[2] = self.stages[1]
        self.stages[1] = self.stages[0]
        if admitted is not None:
            x, offset, gain, bypassed, chan, last = admitted
            y, sat = bypass(x, self.params) if bypassed else correct(x, offset, gain, self.params)
            self.stages[0] = (y, sat, chan, last)
        else:
            self.stages[0] = None
        return left


class DatapathBench:
    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        self.params = unit_params()
        self.rng = named_rng(seed)
        self.model = PipeModel(self.params)
        self.cycle = 0
        self.sent = []
        self.received = []
        self.covers = {"stall with s3 full": 0, "bypass": 0, "sat": 0, "admit while s3 leaves": 0}
        self.chan = 0
        hold_reset_from_time_zero(dut)
        for name in ("frm_admit", "inbuf_x", "frm_chan", "frm_last", "bank_offset", "bank_gain",
                     "bank_bypass", "outbuf_ready"):
            getattr(dut, name).value = 0
        start_clock(dut.clk, start_high=False)
        Watchdog(dut.clk, WATCHDOG_CYCLES, name)

    async def start(self):
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await Timer(5, unit="ns")
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        await Timer(1, unit="ns")

    def random_operands(self, extremes=0.3):
        p = self.params
        rng = self.rng
        pick = lambda low, high, specials: rng.choice(specials) if rng.random() < extremes else rng.randint(low, high)
        x = pick(p.x_min, p.x_max, [p.x_min, p.x_max, 0, -1, 1])
        offset = pick(p.offset_min, p.offset_max, [p.offset_min, p.offset_max, 0, -1])
        gain = pick(p.gain_min, p.gain_max, [p.gain_min, p.gain_max, p.UNITY, -p.UNITY, 0, 1])
        return x, offset, gain, int(rng.random() < 0.15)

    async def cycle_once(self, want_admit, outbuf_ready, operands=None):
        dut = self.dut
        p = self.params
        model = self.model
        advance = model.advance(outbuf_ready)
        admit = int(want_admit and advance)
        if operands is None:
            operands = self.random_operands()
        x, offset, gain, bypassed = operands
        chan = self.chan
        last = int(chan == p.NCH - 1)
        # Junk on every operand when nothing is admitted: the stage registers must hold.
        dut.frm_admit.value = admit
        dut.inbuf_x.value = to_unsigned(x, p.BIN)
        dut.frm_chan.value = chan
        dut.frm_last.value = last
        dut.bank_offset.value = to_unsigned(offset, p.OW)
        dut.bank_gain.value = to_unsigned(gain, p.BGAIN)
        dut.bank_bypass.value = bypassed
        dut.outbuf_ready.value = outbuf_ready
        await ReadOnly()
        seen_advance = int(dut.dp_advance.value)
        seen_valid = int(dut.dp_valid_s3.value)
        s3 = model.stages[2]
        assert seen_advance == int(advance) and seen_valid == int(s3 is not None), (
            f"{self.name}: cycle {self.cycle}: dp_advance/dp_valid_s3 {seen_advance}/{seen_valid}, expected "
            f"{int(advance)}/{int(s3 is not None)}")
        if s3 is not None:
            word = int(dut.dp_res_s3.value)
            assert word == to_unsigned(s3[0], p.MW) and int(dut.dp_last_s3.value) == s3[3], (
                f"{self.name}: cycle {self.cycle}: dp_res_s3 0x{word:x} last {int(dut.dp_last_s3.value)}, expected "
                f"{s3[0]} (0x{to_unsigned(s3[0], p.MW):x}) last {s3[3]}")
        sat_set = model.sat_set(outbuf_ready)
        assert int(dut.dp_sat_set.value) == sat_set, (
            f"{self.name}: cycle {self.cycle}: dp_sat_set 0x{int(dut.dp_sat_set.value):x}, expected 0x{sat_set:x}")
        if s3 is not None and not outbuf_ready:
            self.covers["stall with s3 full"] += 1
        if admit and s3 is not None and outbuf_ready:
            self.covers["admit while s3 leaves"] += 1
        admitted = None
        if admit:
            admitted = (x, offset, gain, bypassed, chan, last)
            self.sent.append(admitted)
            self.chan = (chan + 1) % p.NCH
            if bypassed:
                self.covers["bypass"] += 1
        left = model.edge(outbuf_ready, admitted)
        if left is not None:
            self.received.append(left)
            if left[1]:
                self.covers["sat"] += 1
        await edge_then_settle(dut.clk)
        self.cycle += 1

    async def reset(self):
        dut = self.dut
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        dut.frm_admit.value = 0
        self.model.reset()
        await Timer(500, unit="ps")
        assert int(dut.dp_valid_s3.value) == 0, "dp_valid_s3 not cleared by the asynchronous reset"
        await RisingEdge(dut.clk)
        await Timer(4, unit="ns")
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")


@cocotb.test()
async def test_datapath_corners(dut):
    """Every extreme combination of x, OFFSET and GAIN at full rate, BYPASS on each x."""
    bench = DatapathBench(dut, SEED_CORNERS, "datapath_corners")
    await bench.start()
    p = bench.params
    xs = [p.x_min, p.x_max, 0, -1, 1, p.x_max - 1]
    offsets = [p.offset_min, p.offset_max, 0, -1, 1]
    gains = [p.gain_min, p.gain_max, p.UNITY, -p.UNITY, 0, 1, -1, p.UNITY // 2 + 1]
    for x in xs:
        for offset in offsets:
            for gain in gains:
                await bench.cycle_once(1, 1, (x, offset, gain, 0))
        await bench.cycle_once(1, 1, (x, p.offset_max, p.gain_min, 1))
    # Round-half-up ties where this set drops bits.
    if p.SH > 0:
        j = min(p.SH - 1, p.BGAIN - 2)
        for odd in (1, -1, 3, -3, 5, -5):
            x = odd << (p.SH - 1 - j)
            if p.x_min <= x <= p.x_max:
                await bench.cycle_once(1, 1, (x, 0, 1 << j, 0))
    for _ in range(6):
        await bench.cycle_once(0, 1)
    assert len(bench.received) == len(bench.sent), "results lost"
    assert bench.covers["sat"] > 0


@cocotb.test()
async def test_datapath_random_stalls(dut):
    """Random admissions and output-buffer stalls: every stage holds while advance is low,
    nothing lost or duplicated, in order; a reset mid-stream."""
    bench = DatapathBench(dut, SEED_RANDOM, "datapath_random_stalls")
    await bench.start()
    rng = bench.rng
    for phase, (admit_rate, ready_rate) in enumerate(((1.0, 1.0), (0.8, 0.5), (0.5, 0.9), (1.0, 0.2))):
        for cycle in range(700):
            await bench.cycle_once(int(rng.random() < admit_rate), int(rng.random() < ready_rate))
            if phase == 2 and cycle == 350:
                await bench.reset()
                bench.sent = bench.sent[:len(bench.received)]
    for _ in range(10):
        await bench.cycle_once(0, 1)
    expected = [(correct(x, o, g, bench.params) if not b else bypass(x, bench.params))[0]
                for x, o, g, b, _, _ in bench.sent]
    assert [r[0] for r in bench.received] == expected, "order, loss or duplication"
    for name, count in bench.covers.items():
        assert count > 0, f"cover point {name} never hit: {bench.covers}"


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_ogc_datapath_sim(set_name):
    run_unit(["ogc_datapath"], "ogc_datapath", "test_ogc_datapath", set_name,
             with_defaults(PARAMETER_SETS[set_name]))
