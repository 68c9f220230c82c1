"""Unit test of the FIR core's commit check (dsp_commit_check at the core's mapping, as in
test_fir_commit_check.py): the first check after a reset sums the taps of that commit alone.

From the specification ("Commit check and swap", "Reset"): a set is accepted if and only if
sum |b_i| < 2^(BACC-BIN) (commit_accepts of the model), and a reset returns the check to IDLE
with nothing of an earlier walk kept. So the first commit after any reset - from power-up, between
commits, in the middle of a walk or with a swap pending - must decide on its own taps exactly:
a sum of bound - 1 is accepted, a sum of bound rejected, even when the taps walked before the
reset were large. Each check is followed to its end: a swap (accepted, cc_rejected 0) or busy
falling with cc_rejected 1 (rejected), within N + 4 cycles of the sampling edge with ctl_swap_ok
high.
"""

import json
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from unitbench import (  # noqa: E402
    hold_reset_from_time_zero, named_rng, pack_taps, start_clock, unit_params, watchdog,
    with_defaults, PARAMS_ENV, SET_ENV, set_seed,
)
# unitbench has put tests/fir/model on the path.
from fir_model import FirParams, commit_accepts, tap_abs_sum  # noqa: E402
# unitbench has put tests/fir/common on the path too.
import firsim  # noqa: E402

SEED_DIRECTED = 0xCCA70001
SEED_RANDOM = 0xCCA70002
WALK_SLACK = 4
WATCHDOG_CYCLES = 40000
RANDOM_ROUNDS = 12

PARAMETER_SETS = {
    "defaults": {},
    "n33_l4": {"N": 33, "L": 4},
    # Four taps, a bound of 2^12 that four taps of 2^11 can cross.
    "n4_bacc20": {"N": 4, "L": 4, "BACC": 20},
}


def taps_with_sum(rng, params, target, big_last=False):
    """N taps with sum |b_i| == target; with big_last, tap N-1 takes as much of it as it can."""
    top = 1 << (params.BCOEFF - 1)
    assert 0 <= target <= params.N * top
    magnitudes = [0] * params.N
    remaining = target
    order = list(range(params.N))
    rng.shuffle(order)
    if big_last:
        order.remove(params.N - 1)
        order.insert(0, params.N - 1)
    # Fill the taps in order, each with a random share that still lets the rest reach target.
    for position, index in enumerate(order):
        rest_capacity = (params.N - position - 1) * top
        low = max(0, remaining - rest_capacity)
        high = min(top, remaining)
        magnitudes[index] = high if (big_last and position == 0) else rng.randint(low, high)
        remaining -= magnitudes[index]
    assert remaining == 0
    taps = []
    for magnitude in magnitudes:
        negative = magnitude == top or rng.random() < 0.5
        taps.append(-magnitude if negative else magnitude)
    assert tap_abs_sum(taps) == target
    return taps


class AfterResetBench:
    """Drives regs_commit_start, the shadow taps and ctl_swap_ok between edges."""

    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.walk_bound = params.N + WALK_SLACK
        self.rejected = 0

    def outputs(self):
        dut = self.dut
        return int(dut.busy.value), int(dut.rejected.value), int(dut.swap.value)

    def drive(self, start, taps, swap_ok):
        self.dut.commit_start.value = int(start)
        if taps is not None:
            self.dut.shadow_words.value = pack_taps(taps, self.params)
        self.dut.swap_ok.value = int(swap_ok)

    async def next_cycle(self):
        await RisingEdge(self.dut.clk)
        await FallingEdge(self.dut.clk)

    async def idle(self, cycles):
        for _ in range(cycles):
            self.drive(False, None, self.rng.random() < 0.5)
            await ReadOnly()
            busy, rejected, swap = self.outputs()
            assert (busy, swap) == (0, 0), f"idle: busy={busy} swap={swap}"
            assert rejected == self.rejected, f"idle: cc_rejected {rejected}, expected {self.rejected}"
            await self.next_cycle()

    async def start(self, taps, swap_ok=True):
        """The start pulse with `taps` on the shadow; returns after the sampling edge."""
        self.drive(True, taps, swap_ok)
        await ReadOnly()
        assert self.outputs()[0] == 0, "start pulse while busy"
        await self.next_cycle()

    async def commit(self, taps, what):
        """Start a check of `taps` with ctl_swap_ok high and follow it to its end."""
        accept = commit_accepts(self.params, taps)
        where = f"{what}: sum {tap_abs_sum(taps)} ({'accept' if accept else 'reject'} expected)"
        await self.start(taps)
        for elapsed in range(1, self.walk_bound + 1):
            self.drive(False, None, True)
            await ReadOnly()
            busy, rejected, swap = self.outputs()
            if swap:
                assert accept, f"{where}: swapped, so accepted, after {elapsed} cycles"
                await self.next_cycle()
                assert self.outputs()[:2] == (0, 0), f"{where}: busy or rejected after the swap"
                self.rejected = 0
                # The register file locks the shadow until busy has fallen: hold it one cycle.
                await self.idle(1)
                return
            if not busy:
                assert not accept, f"{where}: busy fell without a swap after {elapsed} cycles"
                assert rejected == 1, f"{where}: rejected, but cc_rejected is 0"
                self.rejected = 1
                await self.next_cycle()
                return
            assert rejected == self.rejected, f"{where}: cc_rejected changed during the check"
            await self.next_cycle()
        raise AssertionError(f"{where}: no end of the check within N+{WALK_SLACK} cycles")

    async def commit_then_reset(self, taps, reset_after, swap_ok):
        """Start a check and assert reset `reset_after` cycles after the sampling edge."""
        await self.start(taps, swap_ok)
        for _ in range(reset_after):
            self.drive(False, None, swap_ok)
            await self.next_cycle()
        await self.reset()

    async def reset(self):
        """Assert rst_n between edges for one to three edges; all outputs clear at once."""
        dut = self.dut
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        self.drive(False, None, True)
        await ReadOnly()
        assert self.outputs() == (0, 0, 0), f"asynchronous reset: busy, rejected, swap = {self.outputs()}"
        for _ in range(self.rng.randint(1, 3)):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.rejected = 0
        await self.idle(1)


async def start_bench(dut, seed, name):
    """Power-up: random register state, reset from time zero, the watchdog started."""
    hold_reset_from_time_zero(dut)
    params = unit_params()
    rng = named_rng(seed)
    bench = AfterResetBench(dut, params, rng)
    bench.drive(False, [0] * params.N, True)
    start_clock(dut.clk, start_high=False)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, name))
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await bench.idle(1)
    return params, rng, bench


@cocotb.test()
async def test_first_check_after_reset(dut):
    """Bound - 1 accepted and bound rejected as the first check after each kind of reset."""
    params, rng, bench = await start_bench(dut, SEED_DIRECTED, "test_first_check_after_reset")
    bound = params.sum_bound
    top = 1 << (params.BCOEFF - 1)
    max_sum = params.N * top
    assert bound - 1 <= max_sum, "the parameter set cannot reach the bound"
    edge_reject = min(bound, max_sum)

    # From power-up: the walk registers start from random values.
    await bench.commit(taps_with_sum(rng, params, bound - 1), "first check after power-up")

    # Between commits, after a walk that ended on a large last tap.
    for target in (edge_reject, bound - 1):
        await bench.commit(taps_with_sum(rng, params, target, big_last=True), "large last tap")
        await bench.idle(rng.randint(0, 2))
        await bench.reset()
        await bench.commit(taps_with_sum(rng, params, bound - 1), "first check after an idle reset")
        await bench.commit(taps_with_sum(rng, params, edge_reject), "second check after an idle reset")

    # In the middle of a walk, at its last tap, and with the swap pending.
    for reset_after in (params.N // 2, params.N, params.N + 1):
        await bench.commit_then_reset(taps_with_sum(rng, params, max_sum, big_last=True),
                                      reset_after, swap_ok=True)
        await bench.commit(taps_with_sum(rng, params, bound - 1),
                           f"first check after a reset {reset_after} cycles into a walk")
    await bench.commit_then_reset(taps_with_sum(rng, params, bound - 1, big_last=True),
                                  params.N + WALK_SLACK + 2, swap_ok=False)
    await bench.commit(taps_with_sum(rng, params, bound - 1), "first check after a pending swap")
    await bench.reset()
    await bench.commit(taps_with_sum(rng, params, edge_reject), "first check after a reset, at the bound")
    assert bench.rejected == (edge_reject >= bound)


@cocotb.test()
async def test_random_resets(dut):
    """Random commits and resets at random points; each first check lands next to the bound."""
    params, rng, bench = await start_bench(dut, SEED_RANDOM, "test_random_resets")
    bound = params.sum_bound
    max_sum = params.N * (1 << (params.BCOEFF - 1))
    outcomes = {True: 0, False: 0}
    for round_index in range(RANDOM_ROUNDS):
        for _ in range(rng.randint(0, 2)):
            target = rng.choice([rng.randint(0, max_sum), max_sum, bound - 1])
            await bench.commit(taps_with_sum(rng, params, min(target, max_sum), big_last=True),
                               f"round {round_index}")
        taps = taps_with_sum(rng, params, max_sum, big_last=rng.random() < 0.7)
        await bench.commit_then_reset(taps, rng.randint(0, params.N + WALK_SLACK), rng.random() < 0.5)
        target = min(max_sum, max(0, bound + rng.randint(-2, 1)))
        taps = taps_with_sum(rng, params, target)
        outcomes[commit_accepts(params, taps)] += 1
        await bench.commit(taps, f"round {round_index}, first check after the reset")
        await bench.idle(rng.randint(0, 2))
    dut._log.info("first checks after a reset: %d accepted, %d rejected", outcomes[True], outcomes[False])
    assert outcomes[True] > 0


def cell_parameters(params):
    """dsp_commit_check's parameters at the FIR core's mapping, as fir_top sets them."""
    return {"NWORDS": params.N, "WORD_W": params.BCOEFF, "WEIGHT_LOG2": 0, "FIXED_EN": 0,
            "FIXED_LOG2": 0, "BOUND_LOG2": params.BACC - params.BIN}


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_fir_commit_check_after_reset_sim(set_name):
    # The cell at the core's mapping; the cocotb module reads the core's six parameters.
    params = with_defaults(PARAMETER_SETS[set_name])
    firsim.run_cocotb(
        "dsp_commit_check", firsim.unit_sources([]), "test_fir_commit_check_after_reset",
        f"mut_fir_commit_check_after_reset_{set_name}", cell_parameters(FirParams(**params)),
        seed=set_seed(set_name), extra_env={PARAMS_ENV: json.dumps(params), SET_ENV: set_name})
