"""Unit test of the FIR core's commit check: dsp_commit_check at the core's mapping (NWORDS = N,
WORD_W = BCOEFF, BOUND_LOG2 = BACC - BIN, no weight, no fixed term): the bound, busy, rejected and
the swap handshake. The cell's ports carry the nets of fir_top named below: commit_start
(regs_commit_start), shadow_words (regs_shadow_taps), swap_ok (ctl_swap_ok), busy, rejected and swap
(cc_busy, cc_rejected, cc_swap).

From the specification ("Commit check and swap", "Register map", "Units and their interfaces"):
a regs_commit_start pulse starts a walk of the shadow taps; the set is accepted if and only if
sum |b_i| < 2^(BACC-BIN) (commit_accepts of the model). cc_busy is high from the edge that samples
the pulse until the check rejects or the accepted set swaps; cc_swap = SWAP_PENDING && ctl_swap_ok,
exactly once per accepted set; cc_rejected is set by a rejection, cleared by a swap and kept while
a new check runs. The shadow taps are held stable while busy, as the register lock guarantees,
and a new pulse comes only while idle. The walk must end within N + 4 cycles of the sampling edge.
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

SEED_DIRECTED = 0xCC0C0001
SEED_RANDOM = 0xCC0C0002
WALK_SLACK = 4
WATCHDOG_CYCLES = 60000

PARAMETER_SETS = {
    "defaults": {},
    "n33_l4": {"N": 33, "L": 4},
    "worst": {"BIN": 16, "BCOEFF": 16, "BACC": 32, "N": 256, "L": 16},
}


def taps_with_sum(rng, params, target):
    """N taps with sum |b_i| == target; a magnitude of 2^(BCOEFF-1) is only reachable negative."""
    top = 1 << (params.BCOEFF - 1)
    assert 0 <= target <= params.N * top
    magnitudes = [target // params.N] * params.N
    for index in rng.sample(range(params.N), target % params.N):
        magnitudes[index] += 1
    for _ in range(4 * params.N):
        src, dst = rng.randrange(params.N), rng.randrange(params.N)
        amount = rng.randint(0, min(magnitudes[src], top - magnitudes[dst]))
        magnitudes[src] -= amount
        magnitudes[dst] += amount
    taps = []
    for magnitude in magnitudes:
        negative = magnitude == top or rng.random() < 0.5
        taps.append(-magnitude if negative else magnitude)
    assert tap_abs_sum(taps) == target
    return taps


def random_tap_set(rng, params):
    """Uniform, scaled, near-bound, extreme or sparse tap sets."""
    top = 1 << (params.BCOEFF - 1)
    bound = params.sum_bound
    max_sum = params.N * top
    style = rng.random()
    if style < 0.25:
        return [rng.randrange(-top, top) for _ in range(params.N)]
    if style < 0.45:
        scale = max(1, min(top, (2 * bound) // params.N))
        return [rng.randrange(-scale, scale) for _ in range(params.N)]
    if style < 0.75:
        target = bound + rng.randint(-3, 3)
        return taps_with_sum(rng, params, max(0, min(max_sum, target)))
    if style < 0.85:
        return taps_with_sum(rng, params, rng.choice([max_sum, max_sum - 1, 0, 1]))
    taps = [0] * params.N
    for index in rng.sample(range(params.N), rng.randint(1, 3)):
        taps[index] = rng.randrange(-top, top)
    return taps


class CommitBench:
    """Drives one cycle at a time and checks cc_busy, cc_rejected and cc_swap every cycle."""

    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.walk_bound = params.N + WALK_SLACK
        self.cycle = 0
        self.rejected = 0
        self.walks = []

    def outputs(self):
        dut = self.dut
        return int(dut.busy.value), int(dut.rejected.value), int(dut.swap.value)

    def drive(self, start, taps, swap_ok):
        self.dut.commit_start.value = int(start)
        if taps is not None:
            self.dut.shadow_words.value = pack_taps(taps, self.params)
        self.dut.swap_ok.value = int(swap_ok)

    async def idle_cycle(self, swap_ok, scramble_taps=True):
        """One idle cycle: busy, swap must stay low. The shadow may change, except in the first
        cycle after busy falls: a register write can land no earlier than the next edge."""
        taps = None
        if scramble_taps:
            top = 1 << (self.params.BCOEFF - 1)
            taps = [self.rng.randrange(-top, top) for _ in range(self.params.N)]
        self.drive(False, taps, swap_ok)
        await ReadOnly()
        busy, rejected, swap = self.outputs()
        assert (busy, swap) == (0, 0), f"cycle {self.cycle}: idle but busy={busy} swap={swap}"
        assert rejected == self.rejected, (
            f"cycle {self.cycle}: idle, cc_rejected expected {self.rejected}, seen {rejected}")
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        await FallingEdge(self.dut.clk)

    async def commit(self, taps, swap_ok_prob, reset_after=None):
        """Pulse regs_commit_start for one cycle with `taps` on the shadow; follow to the end.

        Returns the walk length in cycles (sampling edge to the end of the check) when it is
        visible (a rejection, or an acceptance with ctl_swap_ok high throughout), else None.
        `reset_after` asserts rst_n that many cycles after the sampling edge.
        """
        dut = self.dut
        accept = commit_accepts(self.params, taps)
        self.drive(True, taps, self.rng.random() < swap_ok_prob)
        await ReadOnly()
        busy, rejected, swap = self.outputs()
        assert (busy, swap) == (0, 0), f"cycle {self.cycle}: pulse cycle, busy={busy} swap={swap}"
        await RisingEdge(dut.clk)
        self.cycle += 1
        start_cycle = self.cycle
        await FallingEdge(dut.clk)
        walk = None
        swap_ok_always = True
        while True:
            elapsed = self.cycle - start_cycle
            if reset_after is not None and elapsed == reset_after:
                await self.reset(self.rng.randint(1, 3))
                return None
            swap_ok = self.rng.random() < swap_ok_prob
            swap_ok_always = swap_ok_always and swap_ok
            self.drive(False, None, swap_ok)
            await ReadOnly()
            busy, rejected, swap = self.outputs()
            where = (f"cycle {self.cycle}, {elapsed} after the sampling edge, sum "
                     f"{tap_abs_sum(taps)} ({'accept' if accept else 'reject'})")
            if busy and not accept and elapsed >= self.walk_bound:
                raise AssertionError(f"{where}: check still busy beyond N+{WALK_SLACK} cycles")
            if not busy:
                assert elapsed > 0, f"{where}: cc_busy low on the edge after the pulse"
                assert not accept, f"{where}: cc_busy fell without a swap for an accepted set"
                assert rejected == 1, f"{where}: rejected set, cc_rejected not set"
                assert swap == 0, f"{where}: cc_swap high while idle"
                self.rejected = 1
                walk = elapsed
                await RisingEdge(dut.clk)
                self.cycle += 1
                await FallingEdge(dut.clk)
                await self.idle_cycle(self.rng.random() < 0.5, scramble_taps=False)
                break
            if not accept:
                assert swap == 0, f"{where}: cc_swap for a rejected set"
            elif swap_ok:
                if swap:
                    if swap_ok_always:
                        walk = elapsed
                elif elapsed >= self.walk_bound:
                    raise AssertionError(
                        f"{where}: ctl_swap_ok high but no cc_swap beyond N+{WALK_SLACK} cycles")
            else:
                assert swap == 0, f"{where}: cc_swap high with ctl_swap_ok low"
            assert rejected == self.rejected, (
                f"{where}: cc_rejected must keep {self.rejected} during a check, seen {rejected}")
            await RisingEdge(dut.clk)
            self.cycle += 1
            if swap:
                self.rejected = 0
                await ReadOnly()
                busy, rejected, swap = self.outputs()
                assert (busy, rejected) == (0, 0), (
                    f"cycle {self.cycle}: after the swap edge busy={busy} rejected={rejected}")
                await FallingEdge(dut.clk)
                # Idle again: ctl_swap_ok high must not give a second swap.
                await self.idle_cycle(True, scramble_taps=False)
                break
            await FallingEdge(dut.clk)
        if walk is not None:
            self.walks.append(walk)
        return walk

    async def reset(self, cycles):
        """Assert rst_n between edges: busy, rejected and swap clear at once, without an edge."""
        dut = self.dut
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        dut.swap_ok.value = 1
        await ReadOnly()
        assert self.outputs() == (0, 0, 0), f"asynchronous reset: busy, rejected, swap = {self.outputs()}"
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            assert self.outputs() == (0, 0, 0), f"during reset: busy, rejected, swap = {self.outputs()}"
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        self.rejected = 0
        await FallingEdge(dut.clk)
        for _ in range(2):
            await self.idle_cycle(True)


async def start_commit_check(dut, seed):
    hold_reset_from_time_zero(dut)
    params = unit_params()
    rng = named_rng(seed)
    bench = CommitBench(dut, params, rng)
    bench.drive(False, [0] * params.N, rng.random() < 0.5)
    start_clock(dut.clk, start_high=False)
    await RisingEdge(dut.clk)
    await bench.reset(3)
    return params, rng, bench


@cocotb.test()
async def test_fir_commit_check_directed(dut):
    """The exact bound, rejected kept and cleared, swap_ok held off, walk length, resets."""
    params, rng, bench = await start_commit_check(dut, SEED_DIRECTED)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, "test_fir_commit_check_directed"))
    p = params
    top = 1 << (p.BCOEFF - 1)
    bound = p.sum_bound
    max_sum = p.N * top

    # The exact bound: bound-1 accepted, bound rejected (if reachable), all taps at -2^(BCOEFF-1).
    edge_sums = [0, 1, bound - 1]
    if bound <= max_sum:
        edge_sums += [bound]
    if bound + 1 <= max_sum:
        edge_sums += [bound + 1]
    for target in edge_sums:
        for swap_ok_prob in (1.0, 0.3):
            taps = taps_with_sum(rng, p, target)
            walk = await bench.commit(taps, swap_ok_prob)
            dut._log.info("sum %d: %s, walk %s cycles", target,
                          "accepted" if commit_accepts(p, taps) else "rejected", walk)
            await bench.idle_cycle(rng.random() < 0.5)
    all_min = [-top] * p.N
    assert commit_accepts(p, all_min) == (max_sum < bound)
    walk = await bench.commit(all_min, 1.0)
    dut._log.info("all taps -%d (sum %d): %s, walk %s", top, max_sum,
                  "accepted" if commit_accepts(p, all_min) else "rejected", walk)
    # Sums that would wrap a register narrower than BCOEFF + ceil(log2 N) bits.
    bit = 1
    while bit <= max_sum:
        for target in (bit - 1, bit):
            if target <= max_sum:
                await bench.commit(taps_with_sum(rng, p, target), 1.0)
        bit <<= 1

    # REJECTED kept while a new check runs, cleared only by the swap; swap held off a while.
    over = taps_with_sum(rng, p, min(max_sum, bound + rng.randint(0, 5)))
    under = taps_with_sum(rng, p, rng.randint(0, bound - 1))
    if not commit_accepts(p, over):
        await bench.commit(over, 1.0)
        assert bench.rejected == 1
        await bench.commit(over, 0.5)
        assert bench.rejected == 1
        await bench.commit(under, 0.02)
        assert bench.rejected == 0
    await bench.commit(under, 0.05)

    # Back to back: a new pulse as soon as the shadow may change again after each check.
    for _ in range(6):
        await bench.commit(random_tap_set(rng, p), rng.choice([1.0, 0.5]))

    # Reset in the middle of a walk and while a swap is pending.
    await bench.commit(under, 0.0, reset_after=p.N // 2)
    await bench.commit(over, 1.0, reset_after=1)
    await bench.commit(under, 0.0, reset_after=bench.walk_bound + 3)
    if not commit_accepts(p, over):
        await bench.commit(over, 1.0)
    walk = await bench.commit(under, 1.0)
    assert bench.rejected == 0
    dut._log.info("walk lengths seen: min %d max %d (bound N+%d = %d)", min(bench.walks),
                  max(bench.walks), WALK_SLACK, bench.walk_bound)


@cocotb.test()
async def test_fir_commit_check_random(dut):
    """Random tap sets and ctl_swap_ok patterns against commit_accepts, a reset midway."""
    params, rng, bench = await start_commit_check(dut, SEED_RANDOM)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, "test_fir_commit_check_random"))
    commits = 40 if params.N <= 64 else 16
    outcomes = {True: 0, False: 0}
    for index in range(commits):
        taps = random_tap_set(rng, params)
        outcomes[commit_accepts(params, taps)] += 1
        reset_after = rng.randint(1, params.N) if index == commits // 2 else None
        await bench.commit(taps, rng.choice([1.0, 0.7, 0.2, 0.05]), reset_after)
        for _ in range(rng.choice([0, 0, 1, 3])):
            await bench.idle_cycle(rng.random() < 0.5)
    dut._log.info("accepted %d, rejected %d; walk lengths min %d max %d (bound %d)",
                  outcomes[True], outcomes[False], min(bench.walks), max(bench.walks),
                  bench.walk_bound)
    assert outcomes[True] > 0 and outcomes[False] > 0


def cell_parameters(params):
    """dsp_commit_check's parameters at the FIR core's mapping, as fir_top sets them."""
    return {"NWORDS": params.N, "WORD_W": params.BCOEFF, "WEIGHT_LOG2": 0, "FIXED_EN": 0,
            "FIXED_LOG2": 0, "BOUND_LOG2": params.BACC - params.BIN}


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_fir_commit_check_sim(set_name):
    # The cell at the core's mapping; the cocotb module reads the core's six parameters.
    params = with_defaults(PARAMETER_SETS[set_name])
    firsim.run_cocotb(
        "dsp_commit_check", firsim.unit_sources([]), "test_fir_commit_check",
        f"ut2_fir_commit_check_{set_name}", cell_parameters(FirParams(**params)),
        seed=set_seed(set_name), extra_env={PARAMS_ENV: json.dumps(params), SET_ENV: set_name})
