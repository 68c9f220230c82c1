"""Unit test of hbd_final_add (with dsp_final_add): centre alignment, tree, round, saturate, SAT.

From the specification ("Function", "Pipeline", "Units and interfaces", "Latency"):
fa_centre_s2 loads sbuf_centre_s1 on ctl_centre_en_s1, fa_centre_s3 loads fa_centre_s2 on
ctl_centre_en_s2, fa_centre_s4 loads fa_centre_s3 on ctl_centre_en_s3 (each BIN bits, each holding
without its enable). The centre term is fa_centre_s4 sign-extended and shifted left by BCOEFF - 2
(the centre tap 1/2), addend L of the adder tree beside the L lane sums. A sum valid after edge e
(ctl_sum_valid_s4) gives fa_res_valid after edge e + T + 1 (advance high), with
fa_res_data = sat_BOUT((acc + 2^(Qout-1)) >>> Qout) (acc itself for Qout = 0), sign-extended to MW
bits, and fa_res_sat set exactly when the value was clamped. Every stage holds while ctl_advance is
low; the result register loads only with a valid tree output.

The inputs are driven as hbd_stream_ctl drives them: pass tokens move through fetch, multiply and
accumulate on advance edges, the centre enables are pass 0's stage enables ANDed with advance, and
ctl_sum_valid_s4 rises after the last pass's accumulate edge with the output's lane sums and Qout.
The lane sums and the centre are drawn so that the sum of all addend magnitudes stays below
2^(BACC-1), as the commit check guarantees in operation. Expected values are computed here.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from hbdunit import (  # noqa: E402
    DRIVE_DELAY_PS, Watchdog, pack, power_up, round_saturate, run_unit, set_rng, signed_range,
    to_signed, to_unsigned, unit_params,
)

SEED_DIRECTED = 0xFA4D0001
SEED_LATENCY = 0xFA4D0002
SEED_RANDOM = 0xFA4D0003
WATCHDOG_CYCLES = 40000

PARAMETER_SETS = {
    # L = K = 6: P = 1, seven addends (a group of four and a short group of three), T = 2, so
    # the tree has a register stage more than at the defaults (four addends, T = 1, covered by
    # the top-level tests); BOUT = 20 gives MW = 24, so the sign extension of the result is
    # visible.
    "nt23_l6_bout20": {"L": 6, "BOUT": 20},
}

# Named random profiles: (seed offset, issue probability, stall probability).
RANDOM_PROFILES = {
    "full_rate_light_stalls": (0, 1.0, 0.1),
    "gappy_heavy_stalls": (1, 0.4, 0.4),
    "mixed": (2, 0.7, 0.2),
}


class Token:
    """One output: its centre sample, lane sums and Qout."""

    def __init__(self, index, centre, lanes, qout):
        self.index = index
        self.centre = centre
        self.lanes = lanes
        self.qout = qout


class PassSlot:
    def __init__(self, token, pass_idx):
        self.token = token
        self.pass_idx = pass_idx


class Sequencer:
    """The control side of hbd_stream_ctl as seen by the final adder: pass tokens through the
    fetch (s1), multiply (s2) and accumulate (s3) stages, the complete output in s4."""

    def __init__(self, params):
        self.params = params
        self.reset()

    def reset(self):
        self.s1 = self.s2 = self.s3 = None
        self.s4 = None
        self.next_pass = 0
        self.since_issue = 99      # advance edges since the last pass 0 (P = 1 spacing)

    def drained(self):
        return self.s1 is None and self.s2 is None and self.s3 is None and self.s4 is None \
            and self.next_pass == 0

    def enables(self, advance):
        def pass0(stage):
            return int(bool(advance and stage is not None and stage.pass_idx == 0))
        return pass0(self.s1), pass0(self.s2), pass0(self.s3)

    def can_issue_new(self):
        # Two advance edges at least between pass 0s: the odd sample is admitted in between.
        return self.next_pass == 0 and self.since_issue >= 2

    def clock(self, advance, new_token):
        """One edge. `new_token` issues pass 0 of a new output (only when can_issue_new())."""
        if not advance:
            return
        p = self.params
        last = self.s3 is not None and self.s3.pass_idx == p.P - 1
        self.s4 = self.s3.token if last else None
        self.s3 = self.s2
        self.s2 = self.s1
        self.since_issue += 1
        if self.next_pass != 0:
            self.s1 = PassSlot(self.s1.token, self.next_pass)
            self.next_pass = (self.next_pass + 1) % p.P
        elif new_token is not None:
            assert self.can_issue_new()
            self.s1 = PassSlot(new_token, 0)
            self.next_pass = 1 % p.P
            self.since_issue = 0
        else:
            self.s1 = None


class FinalAddModel:
    """The unit: three centre registers and T + 1 result stages, all shifting on advance."""

    def __init__(self, params):
        self.params = params
        self.reset()

    def reset(self):
        """Valid bits clear; the centre registers may keep any value (unknown)."""
        self.stages = [None] * (self.params.T + 1)
        self.c2 = self.c3 = self.c4 = None

    def total(self, lanes):
        if self.c4 is None:
            return None
        return sum(lanes) + (self.c4 << self.params.CENTRE_LOG2)

    def clock(self, drive):
        """One edge; returns whether the round stage loaded a valid result."""
        p = self.params
        loaded = False
        if drive["advance"]:
            token = None
            if drive["sum_valid"]:
                total = self.total(drive["lanes"])
                if total is None:
                    token = ("unknown",)
                else:
                    y, sat = round_saturate(total, drive["qout"], p.BOUT)
                    token = (y, sat, total, drive["qout"])
            loaded = self.stages[-2] is not None if p.T > 0 else token is not None
            self.stages = [token] + self.stages[:-1]
        if drive["en_s3"]:
            self.c4 = self.c3
        if drive["en_s2"]:
            self.c3 = self.c2
        if drive["en_s1"]:
            self.c2 = drive["centre"]
        return loaded

    def result(self):
        return self.stages[-1]


class SumGenerator:
    """Outputs as the engine can produce them: sum of addend magnitudes below 2^(BACC-1)."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.limit = (1 << (params.BACC - 1)) - 1
        self.count = 0

    def qout(self):
        p = self.params
        choice = self.rng.random()
        if choice < 0.15:
            return 0
        if choice < 0.25:
            return p.BACC - 1
        if choice < 0.4:
            return p.QOUT_RST
        return self.rng.randrange(p.BACC)

    def centre(self):
        low, high = signed_range(self.params.BIN)
        if self.rng.random() < 0.3:
            return self.rng.choice([low, high, -1, 0, 1])
        return self.rng.randint(low, high)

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

    def split(self, rest, room):
        """L lane sums adding up to `rest` with magnitudes summing to at most `room`."""
        p = self.params
        rng = self.rng
        lanes = [0] * p.L
        big = rng.randrange(p.L)
        spare = room - abs(rest)
        for lane in range(p.L):
            if lane != big and spare > 0 and rng.random() < 0.8:
                lanes[lane] = rng.randint(-(spare // (2 * p.L)), spare // (2 * p.L))
        lanes[big] = rest - (sum(lanes) - lanes[big])
        if sum(abs(v) for v in lanes) > room:
            lanes = [0] * p.L
            lanes[big] = rest
        return lanes

    def token(self, total=None, centre=None, qout=None):
        """A token with the given (or drawn) total, centre sample and Qout."""
        p = self.params
        qout = self.qout() if qout is None else qout
        centre = self.centre() if centre is None else centre
        term = centre << p.CENTRE_LOG2
        room = self.limit - abs(term)
        total = self.total_for(qout) if total is None else total
        rest = total - term
        if abs(rest) > room:
            # The centre alone leaves too little room: keep the total in range instead.
            rest = max(-room, min(room, rest))
        lanes = self.split(rest, room)
        assert sum(abs(v) for v in lanes) + abs(term) <= self.limit
        self.count += 1
        return Token(self.count, centre, lanes, qout)


class FinalAddBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.model = FinalAddModel(params)
        self.seq = Sequencer(params)
        self.gen = SumGenerator(params, rng)
        self.cycle = 0
        self.cover = {}
        self.results = []          # (cycle, token index, y, sat)
        self.previous = None
        self.in_reset = False

    def hit(self, point):
        self.cover[point] = self.cover.get(point, 0) + 1

    def drive(self, advance):
        """Inputs of the coming cycle from the sequencer state and `advance`."""
        dut = self.dut
        p = self.params
        rng = self.rng
        en_s1, en_s2, en_s3 = self.seq.enables(advance)
        if self.seq.s1 is not None and self.seq.s1.pass_idx == 0:
            centre = self.seq.s1.token.centre
        else:
            centre = to_signed(rng.getrandbits(p.BIN), p.BIN)
        s4 = self.seq.s4
        if s4 is not None:
            lanes, qout = s4.lanes, s4.qout
        else:
            lanes = [to_signed(rng.getrandbits(p.BACC), p.BACC) for _ in range(p.L)]
            qout = rng.randrange(1 << p.QW)
        drive = {"advance": int(advance), "en_s1": en_s1, "en_s2": en_s2, "en_s3": en_s3,
                 "centre": centre, "sum_valid": int(s4 is not None), "qout": qout, "lanes": lanes}
        dut.ctl_advance.value = drive["advance"]
        dut.ctl_centre_en_s1.value = en_s1
        dut.ctl_centre_en_s2.value = en_s2
        dut.ctl_centre_en_s3.value = en_s3
        dut.sbuf_centre_s1.value = to_unsigned(centre, p.BIN)
        dut.ctl_sum_valid_s4.value = drive["sum_valid"]
        dut.ctl_sum_qout_s4.value = qout
        dut.lane_acc_s4.value = pack(lanes, p.BACC)
        return drive

    def observe(self):
        dut = self.dut
        return {
            "valid": int(dut.fa_res_valid.value),
            "data": int(dut.fa_res_data.value),
            "sat": int(dut.fa_res_sat.value),
            "c2": int(dut.fa_centre_s2.value),
            "c3": int(dut.fa_centre_s3.value),
            "c4": int(dut.fa_centre_s4.value),
        }

    def check(self, seen, where):
        p = self.params
        model = self.model
        for name in ("c2", "c3", "c4"):
            expected = getattr(model, name)
            if expected is not None:
                assert to_signed(seen[name], p.BIN) == expected, (
                    f"cycle {self.cycle} ({where}): fa_centre_{name[1]}: expected {expected}, "
                    f"seen {to_signed(seen[name], p.BIN)}")
        result = model.result()
        assert seen["valid"] == int(result is not None), (
            f"cycle {self.cycle} ({where}): fa_res_valid {seen['valid']}, expected "
            f"{int(result is not None)} (stages {model.stages})")
        if result is not None and result[0] != "unknown":
            y, sat, total, qout = result
            expected_word = to_unsigned(y, p.MW)
            assert (seen["data"], seen["sat"]) == (expected_word, int(sat)), (
                f"cycle {self.cycle} ({where}): acc {total} Qout {qout}: fa_res_data "
                f"{to_signed(seen['data'], p.MW)} (0x{seen['data']:x}) sat {seen['sat']}, expected "
                f"{y} (0x{expected_word:x}) sat {int(sat)}")
            if sat:
                self.hit("saturated")
            if qout > 0 and (total + (1 << (qout - 1))) % (1 << qout) == 0:
                self.hit("rounding_tie")

    async def cycle_step(self, advance, new_token=None, where=""):
        """Drive one cycle (entered just after an edge), check before the edge, take the edge."""
        drive = self.drive(advance)
        await ReadOnly()
        seen = self.observe()
        if not self.in_reset:
            self.check(seen, where)
            if self.previous is not None and not self.previous[1]:
                prev_seen = self.previous[0]
                assert seen["data"] == prev_seen["data"], (
                    f"cycle {self.cycle} ({where}): fa_res_data changed without a valid tree output "
                    f"loading it: 0x{prev_seen['data']:x} -> 0x{seen['data']:x}")
            if not advance and self.previous is not None:
                self.hit("stall")
                if seen["valid"]:
                    self.hit("result_held_in_stall")
            if drive["sum_valid"] and not advance:
                self.hit("sum_held_in_stall")
            if seen["valid"] and self.model.result()[0] != "unknown":
                self.results.append((self.cycle, seen))
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        if self.in_reset:
            loaded = True
        else:
            loaded = self.model.clock(drive)
            if drive["sum_valid"] and advance:
                self.hit("token_consumed")
            self.seq.clock(advance, new_token)
            # The unit's centre register in stage 4 holds the output's own centre sample
            # whenever that output's sum is valid (a check of this sequencer emulation).
            if self.seq.s4 is not None and self.model.c4 is not None:
                assert self.model.c4 == self.seq.s4.centre, "sequencer emulation out of step"
        self.previous = (seen, loaded)
        await Timer(DRIVE_DELAY_PS, unit="ps")

    async def run_random(self, cycles, issue_prob, stall_prob, tokens=None):
        """Random issue and stalls; `tokens` (a list) is issued first, in order."""
        queue = list(tokens or [])
        cycle = 0
        while cycle < cycles or queue:
            advance = self.rng.random() >= stall_prob
            new_token = None
            if advance and self.seq.can_issue_new() and (queue or self.rng.random() < issue_prob):
                new_token = queue.pop(0) if queue else self.gen.token()
            await self.cycle_step(advance, new_token, "random")
            cycle += 1

    async def drain(self):
        for _ in range(self.params.P + self.params.T + 12):
            await self.cycle_step(True, None, "drain")
            if self.seq.drained() and self.model.result() is None and all(
                    s is None for s in self.model.stages):
                return
        raise AssertionError("final adder did not drain")

    async def reset(self, cycles=2):
        """Asynchronous reset between edges: fa_res_valid low without an edge."""
        dut = self.dut
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        await ReadOnly()
        assert int(dut.fa_res_valid.value) == 0, "fa_res_valid high 1 ns after rst_n fell"
        await RisingEdge(dut.clk)
        await Timer(DRIVE_DELAY_PS, unit="ps")
        self.in_reset = True
        self.seq.reset()
        self.model.reset()
        for _ in range(cycles):
            await self.cycle_step(True, None, "in reset")
        dut.rst_n.value = 1
        self.in_reset = False
        self.previous = None
        self.hit("reset_in_operation")


async def start(dut, seed):
    params = unit_params()
    await power_up(dut, [dut.ctl_advance, dut.ctl_centre_en_s1, dut.ctl_centre_en_s2,
                         dut.ctl_centre_en_s3, dut.ctl_sum_valid_s4])
    bench = FinalAddBench(dut, params, set_rng(seed))
    return params, bench


def corner_tokens(params, gen):
    """Totals at the rounding ties and the saturation edges for the Qout ends, with the
    centre at its extremes, and a total made of the centre term alone."""
    p = params
    low, high = signed_range(p.BIN)
    tokens = []
    for qout in (0, 1, p.QOUT_RST, p.BACC - 1):
        edge = (1 << (p.BOUT - 1)) << qout
        half = (1 << (qout - 1)) if qout > 0 else 0
        for total in (edge - half - 1, edge - half, -edge - half, -edge - half - 1,
                      3 * half, -3 * half, half, -half, half - 1, -half - 1, 0):
            for centre in (low, high, 0):
                tokens.append(gen.token(total=total, centre=centre, qout=qout))
    for centre in (low, high, -1, 1):
        # Lane sums zero: the result is the centre term alone, 2^(BCOEFF-2) * o(m-K).
        token = gen.token(total=centre << p.CENTRE_LOG2, centre=centre, qout=p.QOUT_RST)
        token.lanes = [0] * p.L
        tokens.append(token)
    return tokens


@cocotb.test()
async def test_directed_corners(dut):
    """Rounding ties, saturation edges, Qout 0 and BACC-1, centre extremes, isolated and back to
    back, with stalls."""
    params, bench = await start(dut, SEED_DIRECTED)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_directed_corners")
    await bench.drain()
    tokens = corner_tokens(params, bench.gen)
    # Isolated: one output at a time through an idle pipeline.
    for token in tokens:
        while not bench.seq.can_issue_new():
            await bench.cycle_step(True, None, "isolated")
        await bench.cycle_step(True, token, "isolated")
        await bench.drain()
    # Back to back at full rate, then with stalls.
    await bench.run_random(len(tokens) * bench.params.CYCLES_PER_OUTPUT + 10, 1.0, 0.0,
                           tokens=corner_tokens(params, bench.gen))
    await bench.drain()
    await bench.run_random(len(tokens) * 4 * bench.params.CYCLES_PER_OUTPUT, 1.0, 0.3,
                           tokens=corner_tokens(params, bench.gen))
    await bench.drain()
    for point in ("saturated", "rounding_tie", "stall", "result_held_in_stall", "sum_held_in_stall"):
        assert bench.cover.get(point), f"cover point {point} not hit; {bench.cover}"
    watchdog.cancel()


@cocotb.test()
async def test_latency_and_hold(dut):
    """fa_res_valid exactly T + 1 advancing edges after the sum became valid; stalls of every
    length at every stage hold the result and the valid bits."""
    params, bench = await start(dut, SEED_LATENCY)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_latency_and_hold")
    p = params
    await bench.drain()
    # No stall: count edges from the edge that makes the sum valid to the result.
    for _ in range(6):
        await bench.cycle_step(True, bench.gen.token(), "latency")
        while bench.seq.s4 is None:
            await bench.cycle_step(True, None, "latency")
        valid_edge = bench.cycle
        while True:
            await bench.cycle_step(True, None, "latency")
            # The observation of that step is the state after the edge before it.
            result_edge = bench.cycle - 1
            if bench.previous[0]["valid"]:
                break
            assert result_edge - valid_edge <= p.T + 1, "no result T + 1 edges after the sum"
        assert result_edge - valid_edge == p.T + 1, (
            f"sum valid after edge {valid_edge}, result valid after edge {result_edge}: "
            f"latency {result_edge - valid_edge}, expected T + 1 = {p.T + 1}")
        bench.hit("latency_checked")
        await bench.drain()
    # A stall of 1..4 cycles starting k edges after the sum became valid, k = 0..T+1.
    for offset in range(p.T + 2):
        for length in (1, 2, 4):
            await bench.cycle_step(True, bench.gen.token(), "stall placement")
            while bench.seq.s4 is None:
                await bench.cycle_step(True, None, "stall placement")
            for _ in range(offset):
                await bench.cycle_step(True, None, "stall placement")
            for _ in range(length):
                await bench.cycle_step(False, None, f"stall {length} at +{offset}")
            await bench.drain()
    await bench.reset()
    await bench.drain()
    assert bench.cover.get("latency_checked") == 6
    watchdog.cancel()


@cocotb.test()
async def test_random(dut):
    """Random issue and stalls on named profiles, a reset in operation in each."""
    params, bench = await start(dut, SEED_RANDOM)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_random")
    await bench.drain()
    for name, (offset, issue_prob, stall_prob) in RANDOM_PROFILES.items():
        bench.rng = set_rng(SEED_RANDOM + offset)
        bench.gen.rng = bench.rng
        await bench.run_random(900, issue_prob, stall_prob)
        await bench.reset(bench.rng.randint(1, 3))
        await bench.run_random(900, issue_prob, stall_prob)
        await bench.drain()
        dut._log.info("after %s: %d results checked, cover %s", name, len(bench.results),
                      dict(sorted(bench.cover.items())))
    assert len(bench.results) > 600, f"only {len(bench.results)} results checked"
    for point in ("saturated", "rounding_tie", "stall", "result_held_in_stall", "sum_held_in_stall",
                  "reset_in_operation", "token_consumed"):
        assert bench.cover.get(point), f"cover point {point} not hit; {bench.cover}"
    watchdog.cancel()


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_hbd_final_add_sim(set_name):
    run_unit("hbd_final_add", set_name, PARAMETER_SETS[set_name], common=("dsp_final_add",))
