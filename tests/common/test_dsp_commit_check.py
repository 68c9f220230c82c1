"""Unit test of dsp_commit_check against a cycle reference of its state machine, checked every
cycle.

From the shared cells' specification (the commit check): a commit_start pulse seen in IDLE starts
a walk of the NWORDS shadow words, one a cycle in two stages (select, then accumulate), so the
check takes NWORDS + 2 cycles in CHECK after the edge that samples the pulse. The walk sums
S = (FIXED_EN ? 2^FIXED_LOG2 : 0) + 2^WEIGHT_LOG2 * sum |w_i| in a register that cannot wrap; the
set is rejected (back to IDLE, rejected = 1) iff S >= 2^BOUND_LOG2, otherwise the cell waits in
SWAP_PENDING until swap_ok and leaves on that edge with rejected = 0. swap = SWAP_PENDING &&
swap_ok (combinational); busy = state != IDLE; a commit_start outside IDLE is ignored; rst_n
clears everything asynchronously. The shadow words are held while busy, as the register lock
guarantees: from the pulse cycle until the first cycle after busy falls (a register write strobed
in the first idle cycle lands on the edge that ends it), and change freely otherwise.

Parameter sets: the FIR core's use (NWORDS = 32, WORD_W = 12, bound 2^16) and the half-band
decimator's at its tightest accumulator (NWORDS = K = 6, WORD_W = 18, WEIGHT_LOG2 = 1, FIXED_EN = 1,
FIXED_LOG2 = 16, BOUND_LOG2 = BACC - BIN = 19).
"""

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))
from cellsim import run_cell  # noqa: E402
from dspbench import Watchdog, edge_then_settle, env_params, env_set_name, start_clock  # noqa: E402

WATCHDOG_CYCLES = 100000
CHECK_EXTRA = 2            # select and accumulate stages behind the one-word-a-cycle walk

SEED_DIRECTED = 0xCC11_0001
SEED_RANDOM = 0xCC11_0002
SEED_RESET = 0xCC11_0003

PARAMETER_SETS = {
    "fir_like": {"NWORDS": 32, "WORD_W": 12, "WEIGHT_LOG2": 0, "FIXED_EN": 0, "FIXED_LOG2": 0,
                 "BOUND_LOG2": 16},
    "hbd_like": {"NWORDS": 6, "WORD_W": 18, "WEIGHT_LOG2": 1, "FIXED_EN": 1, "FIXED_LOG2": 16,
                 "BOUND_LOG2": 19},
}

IDLE, CHECK, PENDING = "IDLE", "CHECK", "SWAP_PENDING"


class Config:
    """The cell's parameters and the sums they imply (Python integers, no width limits)."""

    def __init__(self, params):
        self.nwords = params["NWORDS"]
        self.word_w = params["WORD_W"]
        self.weight_log2 = params.get("WEIGHT_LOG2", 0)
        self.fixed = (1 << params.get("FIXED_LOG2", 0)) if params.get("FIXED_EN", 0) else 0
        self.bound = 1 << params["BOUND_LOG2"]
        self.top = 1 << (self.word_w - 1)           # the largest magnitude, reachable only negative
        self.max_abs_sum = self.nwords * self.top
        # The smallest sum |w| that is rejected: fixed + 2^W * sum >= bound.
        room = self.bound - self.fixed
        step = 1 << self.weight_log2
        self.first_rejected_sum = max(0, -(-room // step))

    def s_value(self, words):
        return self.fixed + (1 << self.weight_log2) * sum(abs(w) for w in words)

    def accepts(self, words):
        return self.s_value(words) < self.bound

    def pack(self, words):
        packed = 0
        mask = (1 << self.word_w) - 1
        for index, word in enumerate(words):
            packed |= (word & mask) << (index * self.word_w)
        return packed


class CommitRef:
    """IDLE -> CHECK (NWORDS + 2 cycles) -> IDLE (rejected) or SWAP_PENDING -> IDLE on swap_ok."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.reset()

    def reset(self):
        self.state = IDLE
        self.count = 0
        self.accept = None
        self.rejected = 0

    def outputs(self, swap_ok):
        return {"busy": int(self.state != IDLE), "rejected": self.rejected,
                "swap": int(self.state == PENDING and bool(swap_ok))}

    def clock(self, start, words, swap_ok):
        """One rising edge; returns the event it made ("start", "reject", "pending", "swap",
        "ignored") or None."""
        if self.state == IDLE:
            if start:
                self.state = CHECK
                self.count = 0
                self.accept = self.cfg.accepts(words)
                return "start"
            return None
        if start:
            event = "ignored"
        else:
            event = None
        if self.state == CHECK:
            self.count += 1
            if self.count == self.cfg.nwords + CHECK_EXTRA:
                if self.accept:
                    self.state = PENDING
                    return event or "pending"
                self.state = IDLE
                self.rejected = 1
                return event or "reject"
            return event
        if swap_ok:
            self.state = IDLE
            self.rejected = 0
            return event or "swap"
        return event


def words_with_sum(rng, cfg, target):
    """NWORDS signed words with sum |w| == target (a magnitude of 2^(WORD_W-1) only negative)."""
    n, top = cfg.nwords, cfg.top
    assert 0 <= target <= cfg.max_abs_sum
    magnitudes = [target // n] * n
    for index in rng.sample(range(n), target % n):
        magnitudes[index] += 1
    for _ in range(4 * n):
        src, dst = rng.randrange(n), rng.randrange(n)
        amount = rng.randint(0, min(magnitudes[src], top - magnitudes[dst]))
        magnitudes[src] -= amount
        magnitudes[dst] += amount
    words = [-m if (m == top or rng.random() < 0.5) else m for m in magnitudes]
    assert sum(abs(w) for w in words) == target
    return words


def random_words(rng, cfg):
    """Uniform, scaled, near the bound, extreme or sparse sets."""
    n, top = cfg.nwords, cfg.top
    style = rng.random()
    if style < 0.2:
        return [rng.randrange(-top, top) for _ in range(n)]
    if style < 0.65:
        target = cfg.first_rejected_sum + rng.randint(-3, 2)
        return words_with_sum(rng, cfg, max(0, min(cfg.max_abs_sum, target)))
    if style < 0.8:
        return words_with_sum(rng, cfg, rng.choice([cfg.max_abs_sum, cfg.max_abs_sum - 1, 0, 1]))
    if style < 0.9:
        scale = max(1, min(top, cfg.first_rejected_sum // n))
        return [rng.randrange(-scale, scale) for _ in range(n)]
    words = [0] * n
    for index in rng.sample(range(n), min(n, rng.randint(1, 3))):
        words[index] = rng.randrange(-top, top)
    return words


class Bench:
    def __init__(self, dut, name, seed):
        self.dut = dut
        self.name = f"{env_set_name()}/{name}"
        self.cfg = Config(env_params())
        self.rng = random.Random(seed)
        self.model = CommitRef(self.cfg)
        self.cycle = 0
        self.words = [0] * self.cfg.nwords
        self.stats = {"start": 0, "reject": 0, "pending": 0, "swap": 0, "ignored": 0,
                      "swap_delayed": 0, "reset_in_check": 0, "reset_in_pending": 0}
        self.pending_cycles = 0
        self.locked_prev = False     # busy or commit_start in the previous cycle
        dut.rst_n.value = 0
        dut.commit_start.value = 0
        dut.swap_ok.value = 0
        dut.shadow_words.value = self.cfg.pack(self.words)
        start_clock(dut.clk)
        Watchdog(dut.clk, WATCHDOG_CYCLES, self.name)

    def observe(self):
        dut = self.dut
        return {"busy": int(dut.busy.value), "rejected": int(dut.rejected.value),
                "swap": int(dut.swap.value)}

    async def start(self):
        await Timer(1, unit="ns")
        for _ in range(3):
            await edge_then_settle(self.dut.clk)
            self.cycle += 1
            await ReadOnly()
            assert self.observe() == {"busy": 0, "rejected": 0, "swap": 0}, (
                f"{self.name}: outputs {self.observe()} in reset")
        await edge_then_settle(self.dut.clk)
        self.cycle += 1
        self.dut.rst_n.value = 1

    async def cycle_step(self, start=False, swap_ok=False, words=None):
        """Drive one cycle (just after an edge), check at ReadOnly, take the next edge."""
        dut = self.dut
        if words is not None and list(words) != self.words:
            assert self.model.state == IDLE and not self.locked_prev, (
                "test bug: shadow changed while locked")
            self.words = list(words)
            dut.shadow_words.value = self.cfg.pack(self.words)
        dut.commit_start.value = int(start)
        dut.swap_ok.value = int(swap_ok)
        await ReadOnly()
        seen = self.observe()
        expected = self.model.outputs(swap_ok)
        assert seen == expected, (
            f"{self.name}: cycle {self.cycle}: expected {expected}, seen {seen}; state "
            f"{self.model.state} count {self.model.count}, S {self.cfg.s_value(self.words)} bound "
            f"{self.cfg.bound}, start {int(start)} swap_ok {int(swap_ok)}")
        self.locked_prev = bool(expected["busy"] or start)
        await edge_then_settle(dut.clk)
        self.cycle += 1
        was_pending = self.model.state == PENDING
        event = self.model.clock(start, self.words, swap_ok)
        if was_pending and self.model.state == PENDING:
            self.pending_cycles += 1
        if event:
            self.stats[event] += 1
        if event == "swap" and self.pending_cycles > 0:
            self.stats["swap_delayed"] += 1
        if event in ("swap", "start"):
            self.pending_cycles = 0
        return event

    async def commit(self, words, swap_ok_prob=1.0, ignored_starts=0):
        """Present `words`, pulse commit_start, run until idle; returns (accepted, cycles busy)."""
        rng = self.rng
        assert self.model.state == IDLE
        if self.locked_prev and list(words) != self.words:
            # The first cycle after busy falls keeps the shadow (the register lock).
            await self.cycle_step(swap_ok=rng.random() < 0.5)
        await self.cycle_step(start=True, swap_ok=rng.random() < swap_ok_prob, words=words)
        busy_cycles = 0
        extra_starts = sorted(rng.sample(range(1, self.cfg.nwords + 4), ignored_starts))
        while self.model.state != IDLE:
            busy_cycles += 1
            start = bool(extra_starts) and busy_cycles == extra_starts[0]
            if start:
                extra_starts.pop(0)
            await self.cycle_step(start=start, swap_ok=rng.random() < swap_ok_prob)
            assert busy_cycles < WATCHDOG_CYCLES // 4, f"{self.name}: commit never finished"
        return self.model.rejected == 0, busy_cycles

    async def idle(self, cycles, scramble=True):
        top = self.cfg.top
        for _ in range(cycles):
            words = None
            if scramble and not self.locked_prev and self.rng.random() < 0.7:
                words = [self.rng.randrange(-top, top) for _ in range(self.cfg.nwords)]
            await self.cycle_step(swap_ok=self.rng.random() < 0.5, words=words)

    async def reset(self, cycles):
        """rst_n low between edges: outputs clear at once; held `cycles` edges; released."""
        dut = self.dut
        if self.model.state == CHECK:
            self.stats["reset_in_check"] += 1
        if self.model.state == PENDING:
            self.stats["reset_in_pending"] += 1
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        dut.swap_ok.value = 1
        await ReadOnly()
        assert self.observe() == {"busy": 0, "rejected": 0, "swap": 0}, (
            f"{self.name}: cycle {self.cycle}: asynchronous reset left {self.observe()}")
        self.model.reset()
        self.pending_cycles = 0
        self.locked_prev = False
        for _ in range(cycles):
            await edge_then_settle(dut.clk)
            self.cycle += 1
            await ReadOnly()
            assert self.observe() == {"busy": 0, "rejected": 0, "swap": 0}, (
                f"{self.name}: outputs {self.observe()} during reset")
        await edge_then_settle(dut.clk)
        self.cycle += 1
        dut.rst_n.value = 1


@cocotb.test()
async def test_bound_and_timing(dut):
    """The exact bound (last accepted S and the first rejected), the walk length, register
    width edges, REJECTED kept and cleared, swap held off by swap_ok, ignored starts."""
    bench = Bench(dut, "bound_and_timing", SEED_DIRECTED)
    cfg, rng = bench.cfg, bench.rng
    await bench.start()
    await bench.idle(2)
    # Bound: the largest accepted sum and the smallest rejected one, each with swap_ok high
    # (the shortest walk is then visible) and with swap_ok sparse.
    edge = cfg.first_rejected_sum
    targets = [0, 1, edge - 1, edge, edge + 1]
    for target in targets:
        if not 0 <= target <= cfg.max_abs_sum:
            continue
        words = words_with_sum(rng, cfg, target)
        accepted, busy = await bench.commit(words, 1.0)
        assert accepted == cfg.accepts(words)
        # Rejected: busy for exactly NWORDS + 2 cycles; accepted with swap_ok high: one more.
        expected_busy = cfg.nwords + CHECK_EXTRA + (1 if accepted else 0)
        assert busy == expected_busy, (
            f"{bench.name}: S {cfg.s_value(words)}: busy {busy} cycles, expected {expected_busy}")
        await bench.idle(rng.randint(0, 2))
        await bench.commit(words_with_sum(rng, cfg, target), 0.2)
        await bench.idle(1)
    assert cfg.first_rejected_sum <= cfg.max_abs_sum, "bound unreachable in this parameter set"
    # All words at the most negative value: the largest S; it must not wrap into an acceptance.
    all_min = [-cfg.top] * cfg.nwords
    accepted, _ = await bench.commit(all_min, 1.0)
    assert accepted == cfg.accepts(all_min)
    # S just below and at every power of two up to the largest sum: a register one bit short
    # would wrap at one of them.
    bit = 1
    while bit <= cfg.max_abs_sum:
        for target in (bit - 1, bit):
            await bench.commit(words_with_sum(rng, cfg, target), 1.0)
        bit <<= 1
    # REJECTED kept while a new check runs, cleared only by the swap; a long SWAP_PENDING.
    over = words_with_sum(rng, cfg, min(cfg.max_abs_sum, edge + rng.randint(0, 3)))
    under = words_with_sum(rng, cfg, rng.randint(0, edge - 1))
    await bench.commit(over, 1.0)
    assert bench.model.rejected == 1
    await bench.commit(under, 0.05)
    assert bench.model.rejected == 0
    await bench.commit(over, 1.0)
    await bench.commit(over, 0.5)
    await bench.commit(under, 0.02)
    # Starts while busy are ignored (in CHECK and in SWAP_PENDING).
    for _ in range(4):
        await bench.commit(under, 0.1, ignored_starts=2)
        await bench.commit(over, 1.0, ignored_starts=1)
    # Back to back: a new pulse in the first idle cycle after each check.
    for _ in range(8):
        await bench.commit(random_words(rng, cfg), rng.choice([1.0, 0.5]))
    for name in ("start", "reject", "pending", "swap", "ignored", "swap_delayed"):
        assert bench.stats[name] > 0, f"{bench.name}: cover point {name} never hit: {bench.stats}"
    dut._log.info("%s: %s", bench.name, bench.stats)


@cocotb.test()
async def test_random_sets(dut):
    """Random sets and swap_ok patterns on a named seed against the reference."""
    bench = Bench(dut, "random_sets", SEED_RANDOM)
    cfg, rng = bench.cfg, bench.rng
    await bench.start()
    outcomes = {True: 0, False: 0}
    for _ in range(60):
        words = random_words(rng, cfg)
        accepted, _ = await bench.commit(words, rng.choice([1.0, 0.7, 0.2, 0.05]),
                                         ignored_starts=rng.choice([0, 0, 1]))
        outcomes[accepted] += 1
        await bench.idle(rng.choice([0, 0, 1, 3]))
    assert outcomes[True] > 0 and outcomes[False] > 0, outcomes
    dut._log.info("%s: accepted %d rejected %d; %s", bench.name, outcomes[True], outcomes[False],
                  bench.stats)


@cocotb.test()
async def test_reset_in_operation(dut):
    """Reset in the middle of a walk, at its last cycle, while a swap is pending and after a
    rejection: the cell returns to IDLE with REJECTED = 0 and works on."""
    bench = Bench(dut, "reset_in_operation", SEED_RESET)
    cfg, rng = bench.cfg, bench.rng
    await bench.start()
    edge = cfg.first_rejected_sum
    under = words_with_sum(rng, cfg, max(0, edge - 1))
    over = words_with_sum(rng, cfg, min(cfg.max_abs_sum, edge))
    walk = cfg.nwords + CHECK_EXTRA
    for words, swap_ok_prob, after in ((under, 0.0, walk // 2), (over, 1.0, walk - 1),
                                       (under, 0.0, walk + 3), (over, 1.0, 1)):
        await bench.idle(1, scramble=False)
        await bench.cycle_step(start=True, swap_ok=False, words=words)
        for _ in range(after):
            await bench.cycle_step(swap_ok=rng.random() < swap_ok_prob)
        await bench.reset(rng.randint(1, 3))
        await bench.idle(2)
        accepted, _ = await bench.commit(under, 1.0)
        assert accepted
    # A rejection, then reset: REJECTED clears.
    await bench.commit(over, 1.0)
    assert bench.model.rejected == 1
    await bench.idle(3)
    await bench.reset(2)
    await bench.idle(2)
    await bench.commit(over, 1.0)
    await bench.commit(under, 0.3)
    assert bench.stats["reset_in_check"] >= 2 and bench.stats["reset_in_pending"] >= 1, bench.stats


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_dsp_commit_check_sim(set_name):
    run_cell("dsp_commit_check", "test_dsp_commit_check", set_name, PARAMETER_SETS[set_name])
