"""Unit test of ogc_cal against a cycle model of the specification's calibration.

IDLE -> ARMED on an accepted CAL_START (counts cleared, CAL_LOG2 latched); ARMED -> RUN on the
next frame boundary edge; in RUN every admitted sample of a channel whose count is below 2^k is
counted at its admission edge a; when the last count completes at edge a, cal_done_set is high
in the cycle ending at edge a+2, at which every CAL_RESULT loads floor(sum / 2^k) and the state
returns to IDLE. cal_busy is high in ARMED and RUN. Checked every cycle, with random admissions,
framing errors, gaps and resets on fixed named seeds.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from ogcunit import hold_reset_from_time_zero, named_rng, run_unit, unit_params, with_defaults  # noqa: E402
from dspbench import Watchdog, edge_then_settle, start_clock  # noqa: E402
from ogc_model import FrameCounter, cal_mean, to_signed, to_unsigned  # noqa: E402

SEED_BASIC = 0xCA100001
SEED_ARMED = 0xCA100002
SEED_EXTREMES = 0xCA100003
SEED_RANDOM = 0xCA100004
WATCHDOG_CYCLES = 120000

IDLE, ARMED, RUN = 0, 1, 2

# One set: the widest (every channel index and field at its largest); the defaults run in the
# top-level tests.
PARAMETER_SETS = {
    "nch8_bin24": {"NCH": 8, "BIN": 24, "BGAIN": 24, "BOUT": 32},
}


class CalModel:
    def __init__(self, params):
        self.params = params
        self.results = [0] * params.NCH
        self.reset()

    def reset(self):
        self.state = IDLE
        self.results = [0] * self.params.NCH
        self.counts = [0] * self.params.NCH
        self.samples = [[] for _ in range(self.params.NCH)]
        self.log2 = 0
        self.post_in = None
        self.posted = 0

    @property
    def target(self):
        return 1 << self.log2

    def outputs(self):
        return {"cal_busy": int(self.state != IDLE), "cal_done_set": int(self.post_in == 1),
                "cal_result": self.results}

    def edge(self, start, log2, swap_ok, admit, chan, x):
        if self.post_in is not None:
            self.post_in -= 1
            if self.post_in == 0:
                self.results = [cal_mean(samples, self.log2) for samples in self.samples]
                self.state = IDLE
                self.post_in = None
                self.posted += 1
                return
        if self.state == IDLE:
            if start:
                self.state = ARMED
                self.log2 = log2
                self.counts = [0] * self.params.NCH
                self.samples = [[] for _ in range(self.params.NCH)]
        elif self.state == ARMED:
            if swap_ok:
                self.state = RUN
        elif self.state == RUN and self.post_in is None:
            if admit and self.counts[chan] < self.target:
                self.counts[chan] += 1
                self.samples[chan].append(x)
                if all(count == self.target for count in self.counts):
                    self.post_in = 2


class Stream:
    """Admissions with channels from the frame counter and the boundary of the specification."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.counter = FrameCounter(params.NCH)
        self.error_rate = 0.0
        self.admit_rate = 0.7
        self.hold_open = False    # no TLAST: a frame stays open (missing TLAST)
        self.x_source = None

    def beat(self):
        """(admit, chan, tlast, x, swap_ok) of one cycle."""
        p = self.params
        rng = self.rng
        admit = rng.random() < self.admit_rate
        chan = self.counter.chan
        x = self.x_source() if self.x_source else rng.randint(p.x_min, p.x_max)
        if not admit:
            return 0, chan, 0, rng.randint(p.x_min, p.x_max), int(not self.counter.open)
        tlast = chan == p.NCH - 1
        if self.hold_open:
            tlast = False
        elif rng.random() < self.error_rate:
            tlast = not tlast
        self.counter.admit(tlast)
        return 1, chan, int(tlast), x, int(tlast)


class CalBench:
    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        self.params = unit_params()
        self.rng = named_rng(seed)
        self.model = CalModel(self.params)
        self.stream = Stream(self.params, self.rng)
        self.cycle = 0
        self.start_request = None
        self.covers = {"armed waits": 0, "extra sample ignored": 0, "posted": 0, "run with gaps": 0}
        hold_reset_from_time_zero(dut)
        for name in ("regs_cal_start", "regs_cal_log2", "frm_swap_ok", "frm_admit", "frm_chan", "inbuf_x"):
            getattr(dut, name).value = 0
        start_clock(dut.clk, start_high=False)
        Watchdog(dut.clk, WATCHDOG_CYCLES, name)

    async def start(self):
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(500, unit="ps")
        self.check("asynchronous reset from power-up")
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await Timer(5, unit="ns")
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        await Timer(1, unit="ns")

    def check(self, where):
        dut = self.dut
        p = self.params
        expected = self.model.outputs()
        seen_busy = int(dut.cal_busy.value)
        seen_done = int(dut.cal_done_set.value)
        raw = int(dut.cal_result.value)
        seen_results = [to_signed(raw >> (c * p.BIN), p.BIN) for c in range(p.NCH)]
        assert (seen_busy, seen_done) == (expected["cal_busy"], expected["cal_done_set"]), (
            f"{self.name}: cycle {self.cycle} ({where}): cal_busy/cal_done_set {seen_busy}/{seen_done}, "
            f"expected {expected['cal_busy']}/{expected['cal_done_set']} (model state {self.model.state}, "
            f"counts {self.model.counts}, target {self.model.target})")
        assert seen_results == expected["cal_result"], (
            f"{self.name}: cycle {self.cycle} ({where}): cal_result {seen_results}, expected "
            f"{expected['cal_result']}")

    async def cycle_once(self, start=0, log2=0):
        """One cycle: we are 1 ns after an edge; drive, check in ReadOnly, take the edge."""
        dut = self.dut
        p = self.params
        admit, chan, tlast, x, swap_ok = self.stream.beat()
        dut.regs_cal_start.value = start
        dut.regs_cal_log2.value = log2 if start else self.rng.randrange(32)
        dut.frm_swap_ok.value = swap_ok
        dut.frm_admit.value = admit
        dut.frm_chan.value = chan
        dut.inbuf_x.value = to_unsigned(x, p.BIN)
        await ReadOnly()
        self.check("before the edge")
        model = self.model
        if model.state == ARMED and not swap_ok:
            self.covers["armed waits"] += 1
        if model.state == RUN and admit and model.counts[chan] >= model.target:
            self.covers["extra sample ignored"] += 1
        if model.state == RUN and not admit:
            self.covers["run with gaps"] += 1
        model.edge(start, log2, swap_ok, admit, chan, x)
        await edge_then_settle(dut.clk)
        self.cycle += 1

    async def calibrate(self, log2, limit=None):
        """CAL_START (only while idle, as the register file guarantees), then run to the post."""
        while self.model.state != IDLE:
            await self.cycle_once()
        posted = self.model.posted
        await self.cycle_once(start=1, log2=log2)
        assert int(self.dut.cal_busy.value) == 1, "cal_busy low right after CAL_START"
        if limit is None:
            limit = 40 * (1 << log2) * self.params.NCH + 400
        for _ in range(limit):
            if self.model.posted > posted:
                self.covers["posted"] += 1
                return self.model.results
            await self.cycle_once()
        raise AssertionError(f"{self.name}: calibration k={log2} not posted within {limit} cycles")

    async def reset(self, hold_edges=2):
        dut = self.dut
        await Timer(3, unit="ns")
        dut.rst_n.value = 0
        # The units around are reset too: no strobe, admission or boundary across the release.
        for name in ("regs_cal_start", "frm_swap_ok", "frm_admit"):
            getattr(dut, name).value = 0
        self.model.reset()
        self.stream.counter.reset()
        await Timer(500, unit="ps")
        self.check("500 ps after rst_n fell")
        for _ in range(hold_edges):
            await RisingEdge(dut.clk)
        await Timer(4, unit="ns")
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        self.cycle += hold_edges + 1


@cocotb.test()
async def test_cal_basic(dut):
    """k = 0, 1, 2, 3, 5 with random admissions, gaps and correct framing; a reset mid-run."""
    bench = CalBench(dut, SEED_BASIC, "cal_basic")
    await bench.start()
    for _ in range(5):
        await bench.cycle_once()
    for log2 in (0, 1, 2, 3, 5):
        bench.stream.admit_rate = bench.rng.choice([1.0, 0.7, 0.3])
        results = await bench.calibrate(log2)
        dut._log.info("k=%d: %s", log2, results)
        for _ in range(bench.rng.randint(0, 6)):
            await bench.cycle_once()
    # Reset in the middle of a run: state and results back to reset.
    await bench.cycle_once(start=1, log2=4)
    for _ in range(20):
        await bench.cycle_once()
    assert bench.model.state == RUN
    await bench.reset()
    assert bench.model.results == [0] * bench.params.NCH
    await bench.calibrate(2)


@cocotb.test()
async def test_cal_armed_waits(dut):
    """ARMED waits for a frame boundary: a frame held open by a missing TLAST delays the run;
    the extra channel NCH-1 samples of a missing TLAST are not summed."""
    bench = CalBench(dut, SEED_ARMED, "cal_armed_waits")
    await bench.start()
    stream = bench.stream
    for log2 in (1, 3):
        stream.admit_rate = 1.0
        while not stream.counter.open:
            await bench.cycle_once()
        stream.hold_open = True
        await bench.cycle_once(start=1, log2=log2)
        for _ in range(30):
            await bench.cycle_once()
            assert bench.model.state == ARMED, "left ARMED without a frame boundary"
        stream.hold_open = False
        stream.error_rate = 0.15
        for _ in range(40 * (1 << log2) * bench.params.NCH):
            if bench.model.state == IDLE:
                break
            await bench.cycle_once()
        assert bench.model.state == IDLE and bench.model.posted, "calibration did not post"
        stream.error_rate = 0.0
    # Missing TLAST while running: channel NCH-1 gets extra samples that are not counted.
    stream.admit_rate = 1.0
    while stream.counter.open:
        await bench.cycle_once()
    await bench.cycle_once(start=1, log2=2)
    stream.hold_open = True
    for _ in range(60):
        await bench.cycle_once()
    stream.hold_open = False
    for _ in range(400):
        if bench.model.state == IDLE:
            break
        await bench.cycle_once()
    assert bench.model.state == IDLE
    assert bench.covers["armed waits"] > 0 and bench.covers["extra sample ignored"] > 0, bench.covers


@cocotb.test()
async def test_cal_extremes(dut):
    """All samples at -full scale, at +full scale, and alternating: the exact mean at the
    accumulator's edge (k = 6)."""
    bench = CalBench(dut, SEED_EXTREMES, "cal_extremes")
    await bench.start()
    p = bench.params
    for name, source in (("min", lambda: p.x_min), ("max", lambda: p.x_max),
                         ("alternating", None), ("near -1", lambda: bench.rng.choice([p.x_min, p.x_min + 1]))):
        if source is None:
            values = iter(lambda: [p.x_min, p.x_max][bench.rng.randrange(2)], None)
            bench.stream.x_source = lambda: next(values)
        else:
            bench.stream.x_source = source
        bench.stream.admit_rate = 1.0
        results = await bench.calibrate(6)
        dut._log.info("%s: %s", name, results)
        if name == "min":
            assert results == [p.x_min] * p.NCH
        if name == "max":
            assert results == [p.x_max] * p.NCH
    bench.stream.x_source = None


@cocotb.test()
async def test_cal_random(dut):
    """Random k (0..6), admission rates, framing errors and resets on a fixed seed."""
    bench = CalBench(dut, SEED_RANDOM, "cal_random")
    await bench.start()
    rng = bench.rng
    for round_index in range(14):
        bench.stream.admit_rate = rng.choice([1.0, 0.9, 0.5, 0.2])
        bench.stream.error_rate = rng.choice([0.0, 0.0, 0.05, 0.2])
        log2 = rng.randint(0, 6)
        if round_index % 5 == 4:
            await bench.cycle_once(start=1, log2=log2)
            for _ in range(rng.randint(1, 30)):
                await bench.cycle_once()
            await bench.reset(rng.randint(1, 3))
        else:
            await bench.calibrate(log2)
        for _ in range(rng.randint(0, 10)):
            await bench.cycle_once()
    for name, count in bench.covers.items():
        assert count > 0, f"cover point {name} never hit: {bench.covers}"


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_ogc_cal_sim(set_name):
    run_unit(["ogc_cal"], "ogc_cal", "test_ogc_cal", set_name, with_defaults(PARAMETER_SETS[set_name]))
