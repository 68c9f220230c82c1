"""Unit test of dsp_final_add against a cycle reference of its token pipeline, checked every cycle.

From the shared cells' specification (the final add): NIN addends of BACC bits; T = 0 for NIN = 1,
else ceil(log4 NIN) tree stages, each adding consecutive groups of four as (a + b) + (c + d) (a
short last group adds what it has); then the round stage: (sum + 2^(Qout-1)) >>> Qout in BACC + 1
bits (the plain sum for Qout = 0), saturated to BOUT bits, res_sat set exactly when the result was
clamped, res_data sign-extended to 8*ceil(BOUT/8) bits. Valid bits are reset and load on every
edge with advance high; data loads on advance && valid; so sums valid after edge e give res_valid
after edge e + T + 1 with advance high throughout, and with advance low every stage holds.
res_valid, res_data and res_sat come from flops (no input reaches them without an edge).

Sums are drawn as the blocks produce them: the sum of the addends' magnitudes stays within
2^(BACC-1) - 1, so no partial sum of the tree leaves BACC signed bits. Parameter sets: NIN = 4
(the FIR core's four lanes, BACC = 24, BOUT = 12) and NIN = 17 (sixteen half-band lanes and the
centre term, BACC = 40, BOUT = 20, three tree stages).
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

WATCHDOG_CYCLES = 60000
RANDOM_CYCLES = 5000

SEED_DIRECTED = 0xFA11_0001
SEED_RANDOM = 0xFA11_0002
SEED_RESET = 0xFA11_0003

PARAMETER_SETS = {
    "nin4": {"NIN": 4, "BACC": 24, "BOUT": 12},
    "nin17": {"NIN": 17, "BACC": 40, "BOUT": 20},
}


def clog2(value):
    return (value - 1).bit_length()


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Config:
    def __init__(self, params):
        self.nin = params["NIN"]
        self.bacc = params["BACC"]
        self.bout = params["BOUT"]
        self.qw = clog2(self.bacc)
        self.mw = 8 * -(-self.bout // 8)
        stages, span = 0, 1
        while span < self.nin:
            span *= 4
            stages += 1
        self.t = stages
        self.limit = (1 << (self.bacc - 1)) - 1
        self.out_max = (1 << (self.bout - 1)) - 1
        self.out_min = -(1 << (self.bout - 1))

    def result(self, sums, qout):
        """(y, sat) of one token, with the tree's grouping and width checked."""
        values = list(sums)
        for _ in range(self.t):
            grouped = []
            for start in range(0, len(values), 4):
                group = values[start:start + 4]
                pairs = [sum(group[i:i + 2]) for i in range(0, len(group), 2)]
                for value in pairs + [sum(pairs)]:
                    assert -(1 << (self.bacc - 1)) <= value <= self.limit, "test bug: tree overflow"
                grouped.append(sum(pairs))
            values = grouped
        assert len(values) == 1
        total = values[0]
        shifted = total if qout == 0 else (total + (1 << (qout - 1))) >> qout
        clamped = min(self.out_max, max(self.out_min, shifted))
        return clamped, int(clamped != shifted)

    def pack(self, sums):
        packed = 0
        for index, value in enumerate(sums):
            packed |= (value & ((1 << self.bacc) - 1)) << (index * self.bacc)
        return packed


class FinalAddRef:
    """T + 1 stages of (valid, y, sat) that shift on every edge with advance high."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.reset()

    def reset(self):
        self.stages = [None] * (self.cfg.t + 1)
        self.data = None           # res_data / res_sat registers: unknown until loaded

    def clock(self, advance, valid, sums, qout):
        if not advance:
            return None
        token = self.cfg.result(sums, qout) if valid else None
        self.stages = [token] + self.stages[:-1]
        if self.stages[-1] is not None:
            self.data = self.stages[-1]
        return self.stages[-1]

    def outputs(self):
        return self.stages[-1] is not None, self.data


class SumSource:
    """Tokens near rounding ties, saturation edges, the range ends, or anywhere."""

    def __init__(self, cfg, rng):
        self.cfg = cfg
        self.rng = rng

    def qout(self):
        cfg, rng = self.cfg, self.rng
        choice = rng.random()
        if choice < 0.15:
            return 0
        if choice < 0.25:
            return cfg.bacc - 1
        if choice < 0.4:
            return max(0, cfg.bacc - 1 - cfg.bout - rng.randint(0, 4))
        return rng.randrange(cfg.bacc)

    def total(self, qout):
        cfg, rng = self.cfg, self.rng
        kind = rng.random()
        if kind < 0.25 and qout > 0:
            step = 1 << qout
            centre = rng.randint(-(cfg.limit // step), cfg.limit // step) * step
            candidate = centre + (step >> 1) + rng.choice([-1, 0, 0, 1])
        elif kind < 0.45:
            edge = (1 << (cfg.bout - 1)) << qout
            half = (1 << (qout - 1)) if qout > 0 else 0
            candidate = rng.choice([edge - half, edge - half - 1, -edge - half, -edge - half - 1,
                                    edge, -edge]) + rng.choice([0, 0, 1, -1])
        elif kind < 0.55:
            candidate = rng.choice([cfg.limit, -cfg.limit, cfg.limit - 1, -cfg.limit + 1, 0, 1, -1])
        else:
            bits = rng.randint(0, cfg.bacc - 1)
            candidate = rng.randint(-(1 << bits), 1 << bits)
        return max(-cfg.limit, min(cfg.limit, candidate))

    def split(self, total):
        """NIN addends adding to `total`, their magnitudes summing to at most 2^(BACC-1) - 1."""
        cfg, rng = self.cfg, self.rng
        sums = [0] * cfg.nin
        big = rng.randrange(cfg.nin)
        room = cfg.limit - abs(total)
        style = rng.random()
        for index in range(cfg.nin):
            if index == big or room <= 0:
                continue
            if style < 0.7:
                share = room // (2 * cfg.nin)
                sums[index] = rng.randint(-share, share)
            elif style < 0.85:
                # Same-signed addends: every group and pair sum large.
                sign = 1 if total >= 0 else -1
                sums[index] = sign * rng.randint(0, room // (2 * cfg.nin))
        sums[big] = total - (sum(sums) - sums[big])
        if sum(abs(v) for v in sums) > cfg.limit:
            sums = [0] * cfg.nin
            sums[big] = total
        if style >= 0.85 and abs(total) > cfg.nin:
            # Spread evenly: every addend about total / NIN.
            sums = [total // cfg.nin] * cfg.nin
            sums[big] += total - sum(sums)
        assert sum(sums) == total and sum(abs(v) for v in sums) <= cfg.limit + cfg.nin
        return sums

    def token(self):
        qout = self.qout()
        return self.split(self.total(qout)), qout

    def garbage(self):
        return [to_signed(self.rng.getrandbits(self.cfg.bacc), self.cfg.bacc)
                for _ in range(self.cfg.nin)]


class Bench:
    def __init__(self, dut, name, seed):
        self.dut = dut
        self.name = f"{env_set_name()}/{name}"
        self.cfg = Config(env_params())
        self.rng = random.Random(seed)
        self.source = SumSource(self.cfg, self.rng)
        self.model = FinalAddRef(self.cfg)
        self.cycle = 0
        self.results = 0
        self.stats = {"result": 0, "sat_pos": 0, "sat_neg": 0, "tie": 0, "qout0": 0,
                      "stall_with_result": 0, "stall_with_input": 0, "reset_with_tokens": 0}
        dut.rst_n.value = 0
        dut.advance.value = 0
        dut.sum_valid.value = 0
        dut.sum_qout.value = 0
        dut.sums.value = 0
        start_clock(dut.clk)
        Watchdog(dut.clk, WATCHDOG_CYCLES, self.name)

    def observe(self):
        dut = self.dut
        return int(dut.res_valid.value), int(dut.res_data.value), int(dut.res_sat.value)

    async def start(self):
        await Timer(1, unit="ns")
        for _ in range(3):
            await edge_then_settle(self.dut.clk)
            self.cycle += 1
            await ReadOnly()
            assert int(self.dut.res_valid.value) == 0, f"{self.name}: res_valid high in reset"
        await edge_then_settle(self.dut.clk)
        self.cycle += 1
        self.dut.rst_n.value = 1

    def check(self, seen, where):
        cfg = self.cfg
        valid, data = self.model.outputs()
        res_valid, res_data, res_sat = seen
        assert res_valid == int(valid), (
            f"{self.name}: cycle {self.cycle} ({where}): res_valid {res_valid}, expected {int(valid)}")
        if data is None:
            return
        y, sat = data
        expected = y & ((1 << cfg.mw) - 1)
        assert (res_data, res_sat) == (expected, sat), (
            f"{self.name}: cycle {self.cycle} ({where}): {'result' if valid else 'held result'} "
            f"expected data {y} ({expected:#x}) sat {sat}, seen {to_signed(res_data, cfg.mw)} "
            f"({res_data:#x}) sat {res_sat}")

    async def step(self, advance, valid, sums=None, qout=None):
        """Drive one cycle (just after an edge), check at ReadOnly, take the next edge."""
        dut, cfg = self.dut, self.cfg
        if sums is None:
            sums = self.source.garbage() if not valid else None
        if valid and sums is None:
            sums, qout = self.source.token()
        if qout is None:
            qout = self.rng.randrange(cfg.bacc)
        before = self.observe()
        dut.advance.value = int(advance)
        dut.sum_valid.value = int(valid)
        dut.sum_qout.value = qout
        dut.sums.value = cfg.pack(sums)
        await ReadOnly()
        seen = self.observe()
        assert seen == before, (
            f"{self.name}: cycle {self.cycle}: outputs followed the inputs without an edge "
            f"(they must come from flops): {before} -> {seen}")
        self.check(seen, "before edge")
        if not advance and self.model.outputs()[0]:
            self.stats["stall_with_result"] += 1
        if not advance and valid:
            self.stats["stall_with_input"] += 1
        await edge_then_settle(dut.clk)
        self.cycle += 1
        if valid and advance:
            y, sat = cfg.result(sums, qout)
            shifted_total = sum(sums)
            if sat:
                self.stats["sat_pos" if y > 0 else "sat_neg"] += 1
            if qout > 0 and shifted_total % (1 << qout) == 1 << (qout - 1):
                self.stats["tie"] += 1
            if qout == 0:
                self.stats["qout0"] += 1
        out = self.model.clock(advance, valid, sums, qout)
        if out is not None:
            self.results += 1
            self.stats["result"] += 1

    async def drain(self):
        for _ in range(self.cfg.t + 3):
            await self.step(True, False)
        assert not any(self.model.stages), "test bug: reference not drained"

    async def reset(self, cycles):
        dut = self.dut
        if any(self.model.stages):
            self.stats["reset_with_tokens"] += 1
        await Timer(3, unit="ns")
        dut.rst_n.value = 0
        await ReadOnly()
        assert int(dut.res_valid.value) == 0, (
            f"{self.name}: cycle {self.cycle}: res_valid high 2 ns after an asynchronous reset")
        self.model.reset()
        for _ in range(cycles):
            await edge_then_settle(dut.clk)
            self.cycle += 1
            await ReadOnly()
            assert int(dut.res_valid.value) == 0, f"{self.name}: res_valid high during reset"
        await edge_then_settle(dut.clk)
        self.cycle += 1
        dut.rst_n.value = 1


@cocotb.test()
async def test_directed_corners(dut):
    """Latency T + 1, rounding ties, both saturation edges, Qout 0 and BACC - 1, the BACC + 1-bit
    rounding add, a single addend at each position, stalls holding results."""
    bench = Bench(dut, "directed_corners", SEED_DIRECTED)
    cfg = bench.cfg
    await bench.start()
    await bench.step(True, False)
    # Latency: one token, advance high throughout: res_valid exactly T + 1 edges later.
    sums = [1] * cfg.nin
    await bench.step(True, True, sums, 0)
    for wait in range(cfg.t + 1):
        assert bench.model.outputs()[0] == (wait == cfg.t), "test bug: reference latency"
        await bench.step(True, False)
    await bench.drain()

    qa = cfg.bacc - 1 - cfg.bout          # a Qout that makes the output the top BOUT bits
    top = cfg.limit
    cases = [
        (3 << (qa - 1), qa),              # +1.5 LSB: tie up -> 2
        (-(3 << (qa - 1)), qa),           # -1.5 LSB -> -1
        (5 << (qa - 1), qa),              # +2.5 -> 3
        (-(5 << (qa - 1)), qa),           # -2.5 -> -2
        ((1 << (qa - 1)) - 1, qa),        # just under +0.5 -> 0
        (-(1 << (qa - 1)) - 1, qa),       # just under -0.5 -> -1
        ((cfg.out_max << qa) + (1 << (qa - 1)) - 1, qa),    # the largest value without a clamp
        ((cfg.out_max << qa) + (1 << (qa - 1)), qa),        # one more: rounds to 2^(BOUT-1), SAT
        (cfg.out_min << qa, qa),                            # exactly full scale negative
        ((cfg.out_min << qa) - (1 << (qa - 1)) - 1, qa),    # rounds below: SAT
        (cfg.out_max, 0), (cfg.out_max + 1, 0), (cfg.out_min, 0), (cfg.out_min - 1, 0),
        (top, 0), (-top, 0),
        (top, 1),                        # (2^(BACC-1) - 1 + 1) >> 1 needs BACC + 1 bits
        (top, cfg.bacc - 1), (-top, cfg.bacc - 1), (-top, qa),
        (1 << (cfg.bacc - 2), cfg.bacc - 1),                # +0.5 at the top Qout -> 1
        (-(1 << (cfg.bacc - 2)), cfg.bacc - 1),             # -0.5 -> 0
        (0, 0), (1, 0), (-1, 0),
    ]
    for total, qout in cases:
        total = max(-top, min(top, total))
        for position in range(cfg.nin):
            if position not in (0, cfg.nin - 1) and bench.rng.random() < 0.7:
                continue
            sums = [0] * cfg.nin
            sums[position] = total
            await bench.step(True, True, sums, qout)
            if bench.rng.random() < 0.3:
                await bench.step(False, bench.rng.random() < 0.5)
        spread = bench.source.split(total)
        await bench.step(True, True, spread, qout)
    # Back-to-back tokens, then a stall with the pipeline full, then drain.
    for _ in range(3 * (cfg.t + 1)):
        await bench.step(True, True)
    for _ in range(5):
        await bench.step(False, True)
    await bench.drain()
    for name in ("result", "sat_pos", "sat_neg", "tie", "qout0", "stall_with_result"):
        assert bench.stats[name] > 0, f"{bench.name}: cover point {name} never hit: {bench.stats}"


@cocotb.test()
async def test_random_tokens(dut):
    """Random valid and advance patterns on a named seed, a reset in the middle."""
    bench = Bench(dut, "random_tokens", SEED_RANDOM)
    rng = bench.rng
    await bench.start()
    profiles = [(0.9, 0.9), (0.5, 0.9), (0.9, 0.4), (0.3, 0.3)]
    reset_done = False
    for index, (valid_prob, advance_prob) in enumerate(profiles):
        for cycle in range(RANDOM_CYCLES // len(profiles)):
            await bench.step(rng.random() < advance_prob, rng.random() < valid_prob)
            # One reset in the second profile, at the first cycle from 300 on with tokens inside.
            if index == 1 and cycle >= 300 and not reset_done and any(bench.model.stages):
                await bench.reset(rng.randint(1, 3))
                reset_done = True
    await bench.drain()
    for name in ("result", "sat_pos", "sat_neg", "tie", "stall_with_result", "stall_with_input",
                 "reset_with_tokens"):
        assert bench.stats[name] > 0, f"{bench.name}: cover point {name} never hit: {bench.stats}"
    dut._log.info("%s: %s", bench.name, bench.stats)


@cocotb.test()
async def test_reset_in_operation(dut):
    """Reset with tokens in every stage, while stalled and right after a result: all valid bits
    clear at once and the pipeline restarts empty."""
    bench = Bench(dut, "reset_in_operation", SEED_RESET)
    cfg, rng = bench.cfg, bench.rng
    await bench.start()
    for depth in range(cfg.t + 2):
        for _ in range(depth):
            await bench.step(True, True)
        if rng.random() < 0.5:
            await bench.step(False, True)
        await bench.reset(rng.randint(1, 2))
        for _ in range(cfg.t + 2):
            await bench.step(True, rng.random() < 0.6)
    await bench.drain()
    assert bench.stats["reset_with_tokens"] >= cfg.t, bench.stats


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_dsp_final_add_sim(set_name):
    run_cell("dsp_final_add", "test_dsp_final_add", set_name, PARAMETER_SETS[set_name])
