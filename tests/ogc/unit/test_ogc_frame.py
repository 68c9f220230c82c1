"""Unit test of ogc_frame against the framing table of the specification, checked every cycle.

frm_admit = inbuf_valid && dp_advance; the channel counter frm_chan moves on every admitted beat
as tabulated (TLAST ends the frame, a missing TLAST holds the counter at NCH-1); frm_last is
frm_chan == NCH-1; frm_err_set marks an admitted beat that breaks the framing; frm_swap_ok is
(admit && TLAST) || (!admit && no frame open); frm_open (an observation point) follows the
specification's definition, NCH = 1 included.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from ogcunit import hold_reset_from_time_zero, named_rng, run_unit, unit_params, with_defaults  # noqa: E402
from dspbench import Watchdog, edge_then_settle, start_clock  # noqa: E402
from ogc_model import FrameCounter  # noqa: E402

SEED_TABLE = 0xF4A00001
SEED_RANDOM = 0xF4A00002
WATCHDOG_CYCLES = 40000

PARAMETER_SETS = {
    "defaults": {},
    "nch1": {"NCH": 1},
}


class FrameBench:
    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        self.params = unit_params()
        self.rng = named_rng(seed)
        self.model = FrameCounter(self.params.NCH)
        self.cycle = 0
        self.covers = {"early tlast": 0, "missing tlast": 0, "held at nch-1": 0, "boundary idle": 0,
                       "boundary tlast": 0, "stalled head": 0, "open idle": 0}
        hold_reset_from_time_zero(dut)
        dut.inbuf_valid.value = 0
        dut.inbuf_last.value = 0
        dut.dp_advance.value = 0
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

    async def cycle_once(self, valid, last, advance):
        dut = self.dut
        p = self.params
        model = self.model
        dut.inbuf_valid.value = valid
        dut.inbuf_last.value = last
        dut.dp_advance.value = advance
        await ReadOnly()
        admit = int(valid and advance)
        chan = model.chan
        last_chan = chan == p.NCH - 1
        err = admit and bool(last) != last_chan
        swap_ok = int((admit and bool(last)) or (not admit and not model.open))
        seen = {name: int(getattr(dut, name).value)
                for name in ("frm_admit", "frm_chan", "frm_last", "frm_swap_ok", "frm_err_set")}
        seen["frm_open"] = int(dut.frm_open.value)
        expected = {"frm_admit": admit, "frm_chan": chan, "frm_last": int(last_chan), "frm_swap_ok": swap_ok,
                    "frm_err_set": int(err), "frm_open": int(model.open)}
        assert seen == expected, (
            f"{self.name}: cycle {self.cycle}: valid {valid} last {last} advance {advance}: seen {seen}, "
            f"expected {expected}")
        if admit:
            if last and not last_chan:
                self.covers["early tlast"] += 1
            if not last and last_chan:
                self.covers["missing tlast"] += 1
                if model.open and chan == p.NCH - 1 and p.NCH > 1:
                    self.covers["held at nch-1"] += 1
            if last:
                self.covers["boundary tlast"] += 1
            model.admit(last)
        else:
            if valid:
                self.covers["stalled head"] += 1
            self.covers["boundary idle" if not model.open else "open idle"] += 1
        await edge_then_settle(dut.clk)
        self.cycle += 1

    async def beats(self, tlasts, advance_rate=1.0):
        for last in tlasts:
            while True:
                advance = int(self.rng.random() < advance_rate)
                await self.cycle_once(1, last, advance)
                if advance:
                    break

    async def reset(self):
        dut = self.dut
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        # The buffer in front is reset with the unit: no head is offered across the release.
        dut.inbuf_valid.value = 0
        self.model.reset()
        await Timer(500, unit="ps")
        assert int(dut.frm_chan.value) == 0, "frm_chan not cleared by the asynchronous reset"
        await RisingEdge(dut.clk)
        await Timer(4, unit="ns")
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")


def good(params, frames):
    return [int(index % params.NCH == params.NCH - 1) for index in range(frames * params.NCH)]


@cocotb.test()
async def test_frame_table(dut):
    """Each row of the table: good frames, early TLAST, missing TLAST (held), restart."""
    bench = FrameBench(dut, SEED_TABLE, "frame_table")
    await bench.start()
    p = bench.params
    for _ in range(3):
        await bench.cycle_once(0, 0, 1)
    await bench.beats(good(p, 3))
    if p.NCH > 1:
        await bench.beats([0, 1] + good(p, 1))                # early TLAST on channel 1
        await bench.beats([1] + good(p, 1))                   # TLAST on channel 0
    await bench.beats([0] * (p.NCH + 4) + [1] + good(p, 1))   # missing TLAST, held, then ended
    # Stalls: the head waits with advance low, nothing moves.
    await bench.beats(good(p, 3), advance_rate=0.5)
    for _ in range(4):
        await bench.cycle_once(1, 0, 0)
    await bench.beats([0] * (p.NCH - 1 if p.NCH > 1 else 1))
    for _ in range(4):
        await bench.cycle_once(0, 0, 1)                       # idle inside an open frame
    await bench.beats([1])
    # Reset inside a frame: the counter restarts at channel 0.
    await bench.beats([0] * max(1, p.NCH - 1))
    await bench.reset()
    await bench.beats(good(p, 2))


@cocotb.test()
async def test_frame_random(dut):
    """Random valid, TLAST and advance on a fixed seed with resets; every cover point hit."""
    bench = FrameBench(dut, SEED_RANDOM, "frame_random")
    await bench.start()
    p = bench.params
    rng = bench.rng
    for cycle in range(4000):
        valid = int(rng.random() < 0.8)
        chan = bench.model.chan
        last = int(chan == p.NCH - 1)
        if rng.random() < 0.1:
            last ^= 1
        await bench.cycle_once(valid, last, int(rng.random() < 0.75))
        if cycle % 1300 == 1299:
            await bench.reset()
    required = [name for name in bench.covers if p.NCH > 1 or name not in ("early tlast", "held at nch-1")]
    missed = [name for name in required if bench.covers[name] == 0]
    assert not missed, f"cover points not hit: {missed} ({bench.covers})"


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_ogc_frame_sim(set_name):
    run_unit(["ogc_frame"], "ogc_frame", "test_ogc_frame", set_name, with_defaults(PARAMETER_SETS[set_name]))
