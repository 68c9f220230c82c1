"""Unit test of hbd_lane: pre-add, product and accumulator registers against a cycle model.

From the specification ("Schedule and addressing", "Pipeline", "Units and interfaces"): on
ctl_fetch_en_s1 the lane loads lane_x_s2 = a + b (the two even samples that share a tap, BIN + 1
bits, no wrap) and lane_c_s2 = the tap; on ctl_mult_en_s2 lane_prod_s3 = lane_x_s2 * lane_c_s2 at
full precision (BIN + 1 + BCOEFF bits); on ctl_acc_en_s3 lane_acc_s4 loads the product in the
first pass (ctl_acc_first_s3) and adds it in later passes. A register whose enable is low holds
(a disabled lane does not toggle). The lane has no reset: the test starts from random register
values and, in place of a reset, restarts the lane in the middle of operation from whatever state
it holds (enables low for a while, then a first-pass load).
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from hbdunit import Watchdog, run_unit, set_rng, signed_range, start_clock, to_signed, to_unsigned, unit_params  # noqa: E402

SEED_DIRECTED = 0x4B1A0001
SEED_RANDOM = 0x4B1A0002
WATCHDOG_CYCLES = 20000
RANDOM_CYCLES = 3000

PARAMETER_SETS = {
    "defaults": {},
}


class LaneModel:
    """Cycle model of one lane; None marks a register whose value is not known yet."""

    def __init__(self, params):
        self.params = params
        self.x = None
        self.c = None
        self.prod = None
        self.acc = None

    def acc_fits(self, value):
        low, high = signed_range(self.params.BACC)
        return value is not None and low <= value <= high

    def next_acc(self, first):
        if first:
            return self.prod
        if self.acc is None or self.prod is None:
            return None
        return self.acc + self.prod

    def clock(self, drive):
        new_x, new_c, new_prod, new_acc = self.x, self.c, self.prod, self.acc
        if drive["fetch"]:
            new_x, new_c = drive["a"] + drive["b"], drive["tap"]
        if drive["mult"]:
            new_prod = None if self.x is None or self.c is None else self.x * self.c
        if drive["acc"]:
            new_acc = self.next_acc(drive["first"])
        self.x, self.c, self.prod, self.acc = new_x, new_c, new_prod, new_acc


class LaneBench:
    REGISTERS = ("lane_x_s2", "lane_c_s2", "lane_prod_s3", "lane_acc_s4")

    def __init__(self, dut, params):
        self.dut = dut
        self.params = params
        self.model = LaneModel(params)
        self.previous_raw = None
        self.cycle = 0
        self.cover = {}
        p = params
        self.widths = {"lane_x_s2": p.XW, "lane_c_s2": p.BCOEFF, "lane_prod_s3": p.PROD_W,
                       "lane_acc_s4": p.BACC}
        self.model_names = {"lane_x_s2": "x", "lane_c_s2": "c", "lane_prod_s3": "prod",
                            "lane_acc_s4": "acc"}

    def hit(self, point):
        self.cover[point] = self.cover.get(point, 0) + 1

    def raw(self):
        return {name: int(getattr(self.dut, name).value) for name in self.REGISTERS}

    async def step(self, drive):
        """Drive one cycle's inputs (between edges), take the edge, check every register."""
        dut = self.dut
        p = self.params
        dut.ctl_fetch_en_s1.value = int(drive["fetch"])
        dut.sbuf_rd_a_s1.value = to_unsigned(drive["a"], p.BIN)
        dut.sbuf_rd_b_s1.value = to_unsigned(drive["b"], p.BIN)
        dut.bank_tap_s1.value = to_unsigned(drive["tap"], p.BCOEFF)
        dut.ctl_mult_en_s2.value = int(drive["mult"])
        dut.ctl_acc_en_s3.value = int(drive["acc"])
        dut.ctl_acc_first_s3.value = int(drive["first"])
        await RisingEdge(dut.clk)
        self.cycle += 1
        self.model.clock(drive)
        await ReadOnly()
        raw = self.raw()
        enables = {"lane_x_s2": drive["fetch"], "lane_c_s2": drive["fetch"],
                   "lane_prod_s3": drive["mult"], "lane_acc_s4": drive["acc"]}
        for name, value in raw.items():
            if self.previous_raw is not None and not enables[name]:
                assert value == self.previous_raw[name], (
                    f"cycle {self.cycle}: {name} changed with its enable low: "
                    f"{self.previous_raw[name]:#x} -> {value:#x}")
            expected = getattr(self.model, self.model_names[name])
            if expected is not None:
                seen = to_signed(value, self.widths[name])
                assert seen == expected, (
                    f"cycle {self.cycle}: {name} expected {expected}, seen {seen} (drive {drive})")
        if drive["acc"] and not drive["first"]:
            self.hit("later_pass_add")
        if drive["acc"] and drive["first"]:
            self.hit("first_pass_load")
        if not (drive["fetch"] or drive["mult"] or drive["acc"]):
            self.hit("held")
        self.previous_raw = raw
        await FallingEdge(dut.clk)


def idle_drive(rng, params):
    """All enables low, random values on the data inputs (they must be ignored)."""
    return {
        "fetch": False,
        "a": rng.randint(*signed_range(params.BIN)),
        "b": rng.randint(*signed_range(params.BIN)),
        "tap": rng.randint(*signed_range(params.BCOEFF)),
        "mult": False,
        "acc": False,
        "first": rng.random() < 0.5,
    }


async def start_lane(dut):
    # Immediate writes land before the first evaluation, so no checker sees random power-up
    # values of the clock and the enables.
    dut.clk.value = Immediate(0)
    for enable in (dut.ctl_fetch_en_s1, dut.ctl_mult_en_s2, dut.ctl_acc_en_s3, dut.ctl_acc_first_s3):
        enable.value = Immediate(0)
    dut.sbuf_rd_a_s1.value = 0
    dut.sbuf_rd_b_s1.value = 0
    dut.bank_tap_s1.value = 0
    start_clock(dut.clk, start_high=False)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    return unit_params()


async def run_pass(bench, rng, a, b, tap, first):
    """One pass through fetch, multiply and accumulate on consecutive edges."""
    p = bench.params
    drive = idle_drive(rng, p)
    drive.update(fetch=True, a=a, b=b, tap=tap)
    await bench.step(drive)
    drive = idle_drive(rng, p)
    drive.update(mult=True)
    await bench.step(drive)
    drive = idle_drive(rng, p)
    drive.update(acc=True, first=first)
    await bench.step(drive)


@cocotb.test()
async def test_hbd_lane_directed(dut):
    """Signed pre-add and product corners, passes of one output, the BACC limits, holds."""
    params = await start_lane(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_hbd_lane_directed")
    rng = set_rng(SEED_DIRECTED)
    bench = LaneBench(dut, params)
    x_min, x_max = signed_range(params.BIN)
    c_min, c_max = signed_range(params.BCOEFF)

    # Random power-up state: the registers simply hold while no enable is high.
    for _ in range(5):
        await bench.step(idle_drive(rng, params))

    # Pre-add corners: both samples at full scale (the BIN + 1-bit sum reaches -2^BIN and
    # 2^BIN - 2), opposite signs, and the extreme taps.
    corners = [(x_min, x_min, c_min), (x_min, x_min, c_max), (x_max, x_max, c_min),
               (x_max, x_max, c_max), (x_min, x_max, c_min), (x_max, x_min, 1), (x_min, 0, c_min),
               (0, 0, c_min), (-1, -1, -1), (-1, 1, c_max), (1, -1, c_min), (x_min, x_min, 1),
               (x_max, 0, 0)]
    for a, b, tap in corners:
        await run_pass(bench, rng, a, b, tap, first=True)
        assert bench.model.acc == (a + b) * tap
    assert bench.model.x is not None

    # One output over several passes: a first-pass load, then later-pass adds.
    for passes in (2, 3, 5):
        total = 0
        for index in range(passes):
            a, b = rng.randint(x_min, x_max), rng.randint(x_min, x_max)
            tap = rng.randint(c_min, c_max)
            total += (a + b) * tap
            await run_pass(bench, rng, a, b, tap, first=index == 0)
        assert bench.model.acc == total

    # Accumulate the largest positive product as often as BACC allows, then the most negative.
    for a, b, tap in ((x_min, x_min, c_min), (x_min, x_min, c_max)):
        product = (a + b) * tap
        await run_pass(bench, rng, a, b, tap, first=True)
        drive = idle_drive(rng, params)
        drive.update(acc=True, first=False)
        while bench.model.acc_fits(bench.model.acc + product):
            await bench.step(drive)
        low, high = signed_range(params.BACC)
        limit = high if product > 0 else low
        dut._log.info("accumulated %d x %d up to %d (limit %d)", a + b, tap, bench.model.acc, limit)
        assert abs(limit - bench.model.acc) < abs(product)

    # Hold: garbage on every data input, all enables low.
    for _ in range(20):
        await bench.step(idle_drive(rng, params))

    # A pass held between its stages (a stall): operands fetched, product later, accumulate later.
    drive = idle_drive(rng, params)
    drive.update(fetch=True, a=x_max, b=x_min, tap=c_min)
    await bench.step(drive)
    for _ in range(4):
        await bench.step(idle_drive(rng, params))
    drive = idle_drive(rng, params)
    drive.update(mult=True)
    await bench.step(drive)
    for _ in range(3):
        await bench.step(idle_drive(rng, params))
    drive = idle_drive(rng, params)
    drive.update(acc=True, first=True)
    await bench.step(drive)
    assert bench.model.acc == (x_max + x_min) * c_min

    # Pipelined passes: the fetch of the next pass with the multiply and accumulate of the
    # previous ones, as in the engine at full load.
    operands = [(rng.randint(x_min, x_max), rng.randint(x_min, x_max), rng.randint(c_min, c_max))
                for _ in range(6)]
    total = 0
    for cycle in range(len(operands) + 2):
        drive = idle_drive(rng, params)
        if cycle < len(operands):
            a, b, tap = operands[cycle]
            drive.update(fetch=True, a=a, b=b, tap=tap)
        drive["mult"] = 1 <= cycle <= len(operands)
        if 2 <= cycle:
            drive.update(acc=True, first=cycle == 2)
            a, b, tap = operands[cycle - 2]
            total += (a + b) * tap
        await bench.step(drive)
    assert bench.model.acc == total, f"pipelined passes: accumulator {bench.model.acc}, expected {total}"
    for point in ("first_pass_load", "later_pass_add", "held"):
        assert bench.cover.get(point), f"cover point {point} not hit"
    watchdog.cancel()


def random_drive(rng, params, model, enable_prob):
    """Random enables; ctl_acc_first_s3 is forced where an add would leave the BACC range (the
    commit check keeps every accumulation in range in operation)."""
    drive = idle_drive(rng, params)
    x_min, x_max = signed_range(params.BIN)
    c_min, c_max = signed_range(params.BCOEFF)
    if rng.random() < 0.2:
        drive["a"] = rng.choice([x_min, x_max])
    if rng.random() < 0.2:
        drive["b"] = rng.choice([x_min, x_max])
    if rng.random() < 0.2:
        drive["tap"] = rng.choice([c_min, c_max])
    drive["fetch"] = rng.random() < enable_prob
    drive["mult"] = rng.random() < enable_prob
    drive["acc"] = rng.random() < enable_prob
    if drive["acc"] and not drive["first"] and not model.acc_fits(model.next_acc(False)):
        drive["first"] = True
    return drive


@cocotb.test()
async def test_hbd_lane_random(dut):
    """Random enable patterns against the cycle model, with a restart in the middle."""
    params = await start_lane(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_hbd_lane_random")
    rng = set_rng(SEED_RANDOM)
    bench = LaneBench(dut, params)
    for cycle in range(RANDOM_CYCLES):
        if cycle == RANDOM_CYCLES // 2:
            # No reset: a restart is enables low for a while, then a first-pass load.
            for _ in range(10):
                await bench.step(idle_drive(rng, params))
        enable_prob = (0.2, 0.5, 0.9)[(cycle // 200) % 3]
        await bench.step(random_drive(rng, params, bench.model, enable_prob))
    assert bench.model.acc is not None
    for point in ("first_pass_load", "later_pass_add", "held"):
        assert bench.cover.get(point, 0) > 10, f"cover point {point}: {bench.cover.get(point, 0)}"
    watchdog.cancel()


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_hbd_lane_sim(set_name):
    run_unit("hbd_lane", set_name, PARAMETER_SETS[set_name])
