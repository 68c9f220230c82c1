"""Unit test of the FIR core's final adder: dsp_final_add at the core's mapping (NIN = L, BACC,
BOUT): adder tree, round and saturate, token flow and stalls. The cell's ports carry the nets of
fir_top named below: advance (ctl_advance), sum_valid, sum_qout (ctl_sum_valid_s4,
ctl_sum_qout_s4), sums (lane_acc_s4), res_valid, res_data (fa_res_valid, fa_res_data).

From the specification ("Arithmetic", "Pipeline", "Latency", "Units and their interfaces"):
lane sums that become valid on edge e (the accumulate edge, a+P+3) give fa_res_valid on edge
e+T+1 (the round edge, a+P+4+T), so the unit holds T+1 register stages, each loading only on an
edge with ctl_advance high. The result is round_saturate(sum of the lane sums, Qout of the same
token), sign-extended to MW bits. Inputs are driven after an edge and sampled by the next one.
"""

import json
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from unitbench import (  # noqa: E402
    hold_reset_from_time_zero, named_rng, start_clock, unit_params, watchdog,
    with_defaults, PARAMS_ENV, SET_ENV, set_seed,
)
# unitbench has put tests/fir/model on the path.
from fir_model import FirParams, round_saturate, to_signed, to_unsigned  # noqa: E402
# unitbench has put tests/fir/common on the path too.
import firsim  # noqa: E402

SEED_DIRECTED = 0xFA0D0001
SEED_RANDOM = 0xFA0D0002
WATCHDOG_CYCLES = 30000
RANDOM_CYCLES = 4000

PARAMETER_SETS = {
    "l1": {"L": 1},
    "l3": {"L": 3},
    "l4": {},
    "l5": {"L": 5},
    "l8": {"L": 8},
    "l16_wide": {"L": 16, "BIN": 16, "BCOEFF": 16, "BACC": 40, "BOUT": 20},
}


class FinalAddModel:
    """T+1 token stages that shift on every edge with advance high."""

    def __init__(self, params):
        self.params = params
        self.depth = params.tree_stages + 1
        self.reset()

    def reset(self):
        self.stages = [None] * self.depth

    def clock(self, drive):
        if not drive["advance"]:
            return
        token = None
        if drive["valid"]:
            total = sum(drive["lanes"])
            token = (round_saturate(self.params, total, drive["qout"]), total, drive["qout"])
        self.stages = [token] + self.stages[:-1]

    def output(self):
        return self.stages[-1]


class SumGenerator:
    """Lane sums as the core can produce them: sum of |lane sum| at most 2^(BACC-1)-1."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.limit = (1 << (params.BACC - 1)) - 1

    def split(self, total):
        """Lane sums adding up to `total` whose magnitudes stay within the bound."""
        p = self.params
        rng = self.rng
        lanes = [0] * p.L
        big = rng.randrange(p.L)
        room = self.limit - abs(total)
        for lane in range(p.L):
            if lane != big and room > 0 and rng.random() < 0.8:
                share = rng.randint(-(room // (2 * p.L)), room // (2 * p.L))
                lanes[lane] = share
        lanes[big] = total - (sum(lanes) - lanes[big])
        if sum(abs(v) for v in lanes) > self.limit:
            lanes = [0] * p.L
            lanes[big] = total
        return lanes

    def qout(self):
        p = self.params
        choice = self.rng.random()
        if choice < 0.15:
            return 0
        if choice < 0.25:
            return p.BACC - 1
        if choice < 0.4:
            return p.qout_reset
        return self.rng.randrange(p.BACC)

    def total_for(self, qout):
        """A total near a rounding tie, a saturation edge, the range ends or anywhere."""
        p = self.params
        rng = self.rng
        kind = rng.random()
        if kind < 0.25 and qout > 0:
            step = 1 << qout
            centre = rng.randint(-(self.limit // step), self.limit // step) * step
            candidate = centre + (step >> 1) + rng.choice([-1, 0, 0, 1])
        elif kind < 0.45:
            edge = (1 << (p.BOUT - 1)) << qout
            half = (1 << (qout - 1)) if qout > 0 else 0
            candidate = rng.choice([edge - half, edge - half - 1, -edge - half, -edge - half - 1,
                                    edge, -edge]) + rng.choice([0, 0, 1, -1])
        elif kind < 0.55:
            candidate = rng.choice([self.limit, -self.limit, self.limit - 1, -self.limit + 1, 0, 1, -1])
        else:
            magnitude_bits = rng.randint(0, p.BACC - 1)
            candidate = rng.randint(-(1 << magnitude_bits), 1 << magnitude_bits)
        return max(-self.limit, min(self.limit, candidate))

    def token(self):
        qout = self.qout()
        return self.split(self.total_for(qout)), qout

    def garbage_lanes(self):
        return [self.rng.randrange(1 << self.params.BACC) for _ in range(self.params.L)]


class FinalAddBench:
    def __init__(self, dut, params):
        self.dut = dut
        self.params = params
        self.model = FinalAddModel(params)
        self.cycle = 0
        self.previous = None
        self.results = 0
        self.checking = True

    def drive(self, drive):
        dut = self.dut
        p = self.params
        packed = 0
        for lane, value in enumerate(drive["lanes"]):
            packed |= to_unsigned(value, p.BACC) << (lane * p.BACC)
        dut.advance.value = int(drive["advance"])
        dut.sum_valid.value = int(drive["valid"])
        dut.sum_qout.value = drive["qout"]
        dut.sums.value = packed

    def observe(self):
        return int(self.dut.res_valid.value), int(self.dut.res_data.value)

    def check(self, advanced):
        p = self.params
        valid, data = self.observe()
        expected = self.model.output()
        if self.previous is not None and not advanced:
            assert (valid, data) == self.previous, (
                f"cycle {self.cycle}: result changed with ctl_advance low: "
                f"{self.previous} -> {(valid, data)}")
        assert valid == (expected is not None), (
            f"cycle {self.cycle}: fa_res_valid expected {int(expected is not None)}, seen {valid}")
        if expected is not None:
            value, total, qout = expected
            assert data == to_unsigned(value, p.m_width), (
                f"cycle {self.cycle}: sum {total} qout {qout}: expected {value} "
                f"({to_unsigned(value, p.m_width):#x}), seen {to_signed(data, p.m_width)} ({data:#x})")
            self.results += 1
        self.previous = (valid, data)

    async def step(self, drive):
        """Drive (between edges), clock one edge, check the registered outputs."""
        self.drive(drive)
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        if int(self.dut.rst_n.value):
            self.model.clock(drive)
        await ReadOnly()
        if self.checking:
            self.check(drive["advance"])
        await FallingEdge(self.dut.clk)

    async def reset(self, cycles):
        """Assert rst_n between edges (asynchronous), check the outputs at once, release."""
        dut = self.dut
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        await ReadOnly()
        assert int(dut.res_valid.value) == 0, "fa_res_valid not cleared asynchronously by rst_n"
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert int(dut.res_valid.value) == 0, "fa_res_valid set during reset"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.model.reset()
        self.previous = None
        await FallingEdge(dut.clk)


def idle(gen):
    return {"advance": True, "valid": False, "lanes": gen.garbage_lanes(), "qout": gen.qout()}


async def start_final_add(dut, seed):
    hold_reset_from_time_zero(dut)
    params = unit_params()
    rng = named_rng(seed)
    gen = SumGenerator(params, rng)
    bench = FinalAddBench(dut, params)
    bench.drive({"advance": rng.random() < 0.5, "valid": rng.random() < 0.5,
                 "lanes": gen.garbage_lanes(), "qout": gen.qout()})
    start_clock(dut.clk, start_high=False)
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await bench.reset(3)
    return params, rng, gen, bench


@cocotb.test()
async def test_fir_final_add_directed(dut):
    """Pipeline depth, ties, both saturation ends, the widest rounding add, stalls, reset."""
    params, rng, gen, bench = await start_final_add(dut, SEED_DIRECTED)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, "test_fir_final_add_directed"))
    p = params
    limit = gen.limit

    # Depth: one token driven after edge e is sampled at e+1 and must show after edge e+T+1.
    for _ in range(4):
        await bench.step(idle(gen))
    bench.checking = False
    await bench.step({"advance": True, "valid": True, "lanes": gen.split(192), "qout": p.qout_reset})
    stages_seen = 1
    while not int(dut.res_valid.value) and stages_seen <= 4:
        await bench.step(idle(gen))
        stages_seen += 1
    dut._log.info("register stages from the lane sums to fa_res_valid: %d (expected T+1 = %d)",
                  stages_seen, p.tree_stages + 1)
    assert stages_seen == p.tree_stages + 1, (
        f"depth: expected fa_res_valid {p.tree_stages + 1} edge(s) after the lane sums are valid, "
        f"seen {stages_seen if stages_seen <= 4 else 'none within 4'}")
    await bench.reset(2)
    bench.checking = True

    # Worked numbers of the specification and the corners of the rounding add.
    cases = [(192, 7), (-192, 7), (262144, 7), (0, 0), (limit, p.BACC - 1), (-limit, p.BACC - 1),
             (limit, 0), (-limit, 0), (limit, 1), (-limit, 1), (-1, 1), (1, 1), (-3, 1), (3, 1)]
    for qout in range(p.BACC):
        half = (1 << (qout - 1)) if qout > 0 else 0
        edge = (1 << (p.BOUT - 1)) << qout
        for total in (edge - half - 1, edge - half, -edge - half, -edge - half - 1, 5 * half, -5 * half):
            if -limit <= total <= limit:
                cases.append((total, qout))
    for total, qout in cases:
        await bench.step({"advance": True, "valid": True, "lanes": gen.split(total), "qout": qout})
    for _ in range(p.tree_stages + 2):
        await bench.step(idle(gen))

    # Back-to-back tokens with a different Qout each, then stalls at every depth.
    for stall_at in range(p.tree_stages + 3):
        tokens = [gen.token() for _ in range(p.tree_stages + 3)]
        for index, (lanes, qout) in enumerate(tokens):
            if index == stall_at:
                for _ in range(3):
                    stalled = {"advance": False, "valid": rng.random() < 0.5,
                               "lanes": gen.garbage_lanes(), "qout": gen.qout()}
                    await bench.step(stalled)
            await bench.step({"advance": True, "valid": True, "lanes": lanes, "qout": qout})
        for _ in range(2):
            await bench.step({"advance": False, "valid": True, "lanes": gen.garbage_lanes(),
                              "qout": gen.qout()})
        for _ in range(p.tree_stages + 2):
            await bench.step(idle(gen))

    # Reset with tokens in flight: they are discarded.
    for _ in range(p.tree_stages + 1):
        lanes, qout = gen.token()
        await bench.step({"advance": True, "valid": True, "lanes": lanes, "qout": qout})
    await bench.reset(2)
    for _ in range(p.tree_stages + 3):
        await bench.step(idle(gen))
    lanes, qout = gen.token()
    await bench.step({"advance": True, "valid": True, "lanes": lanes, "qout": qout})
    for _ in range(p.tree_stages + 2):
        await bench.step(idle(gen))
    assert bench.results >= len(cases)


@cocotb.test()
async def test_fir_final_add_random(dut):
    """Random tokens, bubbles and stalls against the token model, a reset in the middle."""
    params, rng, gen, bench = await start_final_add(dut, SEED_RANDOM)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, "test_fir_final_add_random"))
    for cycle in range(RANDOM_CYCLES):
        if cycle == RANDOM_CYCLES // 2:
            await bench.reset(rng.randint(1, 4))
        phase = (cycle // 250) % 4
        advance_prob = (1.0, 0.8, 0.5, 0.95)[phase]
        valid_prob = (1.0, 0.6, 0.8, 0.3)[phase]
        advance = rng.random() < advance_prob
        if advance and rng.random() < valid_prob:
            lanes, qout = gen.token()
            drive = {"advance": True, "valid": True, "lanes": lanes, "qout": qout}
        else:
            drive = {"advance": advance, "valid": (not advance) and rng.random() < 0.5,
                     "lanes": gen.garbage_lanes(), "qout": gen.qout()}
        await bench.step(drive)
    dut._log.info("%d results checked", bench.results)
    assert bench.results > RANDOM_CYCLES // 4


def cell_parameters(params):
    """dsp_final_add's parameters at the FIR core's mapping, as fir_top sets them."""
    return {"NIN": params.L, "BACC": params.BACC, "BOUT": params.BOUT}


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_fir_final_add_sim(set_name):
    # The cell at the core's mapping; the cocotb module reads the core's six parameters.
    params = with_defaults(PARAMETER_SETS[set_name])
    firsim.run_cocotb(
        "dsp_final_add", firsim.unit_sources([]), "test_fir_final_add",
        f"ut2_fir_final_add_{set_name}", cell_parameters(FirParams(**params)),
        seed=set_seed(set_name), extra_env={PARAMS_ENV: json.dumps(params), SET_ENV: set_name})
