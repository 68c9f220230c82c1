"""Unit test of fir_lane: operand, product and accumulator registers against a cycle model.

From the specification ("Pipeline", "Units and their interfaces"): the operands lane_x_s2 and
lane_b_s2 load only on ctl_fetch_en_s1, the product lane_prod_s3 only on ctl_mult_en_s2, the
accumulator lane_acc_s4 only on ctl_acc_en_s3 (loads the product when ctl_acc_first_s3, else adds
it). The lane has no reset and no control state, so the test starts from random register values
and, in place of a reset, restarts the lane in the middle of operation from an arbitrary state.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from unitbench import named_rng, run_unit, start_clock, unit_params, watchdog, with_defaults  # noqa: E402
# unitbench has put tests/fir/model on the path.
from fir_model import to_signed, to_unsigned  # noqa: E402

SEED_DIRECTED = 0x1A4E0001
SEED_RANDOM = 0x1A4E0002
WATCHDOG_CYCLES = 20000
RANDOM_CYCLES = 3000

PARAMETER_SETS = {
    "defaults": {},
    "wide": {"BIN": 16, "BCOEFF": 16, "BACC": 40},
}


class LaneModel:
    """Cycle model of one lane; None marks a register whose value is not known yet."""

    def __init__(self, params):
        self.params = params
        self.x = None
        self.b = None
        self.prod = None
        self.acc = None

    def acc_fits(self, value):
        half = 1 << (self.params.BACC - 1)
        return -half <= value < half

    def next_acc(self, first):
        if first:
            return self.prod
        if self.acc is None or self.prod is None:
            return None
        return self.acc + self.prod

    def clock(self, drive):
        new_x, new_b, new_prod, new_acc = self.x, self.b, self.prod, self.acc
        if drive["fetch"]:
            new_x, new_b = drive["x"], drive["b"]
        if drive["mult"]:
            new_prod = None if self.x is None or self.b is None else self.x * self.b
        if drive["acc"]:
            new_acc = self.next_acc(drive["first"])
        self.x, self.b, self.prod, self.acc = new_x, new_b, new_prod, new_acc


class LaneBench:
    def __init__(self, dut, params):
        self.dut = dut
        self.params = params
        self.model = LaneModel(params)
        self.previous_raw = None
        self.cycle = 0

    def registers_raw(self):
        dut = self.dut
        return {
            "x": int(dut.lane_x_s2.value),
            "b": int(dut.lane_b_s2.value),
            "prod": int(dut.lane_prod_s3.value),
            "acc": int(dut.lane_acc_s4.value),
        }

    def widths(self):
        p = self.params
        return {"x": p.BIN, "b": p.BCOEFF, "prod": p.BIN + p.BCOEFF, "acc": p.BACC}

    async def step(self, drive):
        """Drive one cycle's inputs (called between edges), clock the edge, check every register."""
        dut = self.dut
        p = self.params
        dut.ctl_fetch_en_s1.value = int(drive["fetch"])
        dut.sbuf_rd_data_s1.value = to_unsigned(drive["x"], p.BIN)
        dut.bank_tap_s1.value = to_unsigned(drive["b"], p.BCOEFF)
        dut.ctl_mult_en_s2.value = int(drive["mult"])
        dut.ctl_acc_en_s3.value = int(drive["acc"])
        dut.ctl_acc_first_s3.value = int(drive["first"])
        await RisingEdge(dut.clk)
        self.cycle += 1
        self.model.clock(drive)
        await ReadOnly()
        raw = self.registers_raw()
        widths = self.widths()
        enables = {"x": drive["fetch"], "b": drive["fetch"], "prod": drive["mult"], "acc": drive["acc"]}
        for name, value in raw.items():
            if self.previous_raw is not None and not enables[name]:
                assert value == self.previous_raw[name], (
                    f"cycle {self.cycle}: {name} changed with its enable low: "
                    f"{self.previous_raw[name]:#x} -> {value:#x}")
            expected = getattr(self.model, name)
            if expected is not None:
                seen = to_signed(value, widths[name])
                assert seen == expected, (
                    f"cycle {self.cycle}: {name} expected {expected}, seen {seen} (drive {drive})")
        self.previous_raw = raw
        await FallingEdge(dut.clk)


def idle_drive(rng, params):
    """All enables low, random values on the data inputs (they must be ignored)."""
    return {
        "fetch": False,
        "x": rng.randrange(-(1 << (params.BIN - 1)), 1 << (params.BIN - 1)),
        "b": rng.randrange(-(1 << (params.BCOEFF - 1)), 1 << (params.BCOEFF - 1)),
        "mult": False,
        "acc": False,
        "first": rng.random() < 0.5,
    }


async def start_lane(dut):
    # Immediate writes land before the first evaluation, so no checker sees the random
    # power-up values of the clock and the enables.
    dut.clk.value = Immediate(0)
    for enable in (dut.ctl_fetch_en_s1, dut.ctl_mult_en_s2, dut.ctl_acc_en_s3):
        enable.value = Immediate(0)
    params = unit_params()
    dut.ctl_fetch_en_s1.value = 0
    dut.ctl_mult_en_s2.value = 0
    dut.ctl_acc_en_s3.value = 0
    dut.ctl_acc_first_s3.value = 0
    dut.sbuf_rd_data_s1.value = 0
    dut.bank_tap_s1.value = 0
    start_clock(dut.clk, start_high=False)
    await RisingEdge(dut.clk)
    return params


async def run_product(bench, rng, x, b, first=True):
    """Pipeline one operand pair through fetch, multiply and accumulate."""
    p = bench.params
    drive = idle_drive(rng, p)
    drive.update(fetch=True, x=x, b=b)
    await bench.step(drive)
    drive = idle_drive(rng, p)
    drive.update(mult=True)
    await bench.step(drive)
    drive = idle_drive(rng, p)
    drive.update(acc=True, first=first)
    await bench.step(drive)


@cocotb.test()
async def test_fir_lane_directed(dut):
    """Signed corner products, accumulation up to the BACC limits, hold with enables low."""
    params = await start_lane(dut)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, "test_fir_lane_directed"))
    rng = named_rng(SEED_DIRECTED)
    bench = LaneBench(dut, params)
    x_min, x_max = -(1 << (params.BIN - 1)), (1 << (params.BIN - 1)) - 1
    b_min, b_max = -(1 << (params.BCOEFF - 1)), (1 << (params.BCOEFF - 1)) - 1

    # Random power-up state: the registers must simply hold while no enable is high.
    for _ in range(5):
        await bench.step(idle_drive(rng, params))

    corners = [(x_min, b_min), (x_min, b_max), (x_max, b_min), (x_max, b_max),
               (x_min, 0), (0, b_min), (-1, -1), (-1, 1), (1, -1), (x_min, 1), (1, b_min)]
    for x, b in corners:
        await run_product(bench, rng, x, b, first=True)
        assert bench.model.acc == x * b

    # Accumulate the largest positive product as often as BACC allows, then the most negative.
    for x, b in ((x_min, b_min), (x_min, b_max)):
        product = x * b
        await run_product(bench, rng, x, b, first=True)
        drive = idle_drive(rng, params)
        drive.update(acc=True, first=False)
        while bench.model.acc_fits(bench.model.acc + product):
            await bench.step(drive)
        limit = (1 << (params.BACC - 1)) - 1 if product > 0 else -(1 << (params.BACC - 1))
        dut._log.info("accumulated %d x %d up to %d (limit %d)", x, b, bench.model.acc, limit)
        assert abs(limit - bench.model.acc) < abs(product)

    # Hold: garbage on every data input, all enables low.
    for _ in range(20):
        await bench.step(idle_drive(rng, params))

    # Operands fetched while the product and accumulator hold, then used later.
    drive = idle_drive(rng, params)
    drive.update(fetch=True, x=x_max, b=b_min)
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
    assert bench.model.acc == x_max * b_min


def random_drive(rng, params, model, enable_prob):
    """Random enables; ctl_acc_first_s3 is forced where an add would leave the BACC range."""
    drive = idle_drive(rng, params)
    if rng.random() < 0.2:
        drive["x"] = rng.choice([-(1 << (params.BIN - 1)), (1 << (params.BIN - 1)) - 1])
    if rng.random() < 0.2:
        drive["b"] = rng.choice([-(1 << (params.BCOEFF - 1)), (1 << (params.BCOEFF - 1)) - 1])
    drive["fetch"] = rng.random() < enable_prob
    drive["mult"] = rng.random() < enable_prob
    drive["acc"] = rng.random() < enable_prob
    if drive["acc"] and not drive["first"]:
        total = model.next_acc(False)
        if total is None or not model.acc_fits(total):
            drive["first"] = True
    return drive


@cocotb.test()
async def test_fir_lane_random(dut):
    """Random enable patterns against the cycle model, with a restart in the middle."""
    params = await start_lane(dut)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, "test_fir_lane_random"))
    rng = named_rng(SEED_RANDOM)
    bench = LaneBench(dut, params)
    for cycle in range(RANDOM_CYCLES):
        if cycle == RANDOM_CYCLES // 2:
            # The lane has no reset: a restart is enables low for a while, then a first load.
            for _ in range(10):
                await bench.step(idle_drive(rng, params))
        enable_prob = (0.2, 0.5, 0.9)[(cycle // 200) % 3]
        await bench.step(random_drive(rng, params, bench.model, enable_prob))
    assert bench.model.acc is not None


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_fir_lane_sim(set_name):
    run_unit(["fir_lane"], "fir_lane", "test_fir_lane", "ut2_fir_lane", set_name,
             with_defaults(PARAMETER_SETS[set_name]))
