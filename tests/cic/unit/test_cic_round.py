"""Unit test of cic_round: the frame's SHIFT, round half up, saturation to BOUT, the SAT pulse.

From the specification ("Arithmetic", "Pipeline", "Units and their interfaces"): the round stage
(_r1) loads on advance; a channel-0 word takes regs_shift into rnd_shift_r1 and the frame's other
words keep it; the saturate stage (_r2) loads on advance with (v + 2^(s-1)) >>> s clamped to
BOUT bits (s = 0: v clamped), sign-extended to MW bits, rnd_last_r2 on channel NCH-1, and
rnd_sat high for the one cycle after a clamped word loads. Expected values come from the bit-true
model's round_saturate.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
import cicsim  # noqa: E402
from cic_model import round_saturate, to_signed, to_unsigned  # noqa: E402
from cicunit import (  # noqa: E402
    Watchdog, env_params, hold_reset_from_time_zero, set_rng, settle_after_edge, start_clock, value)

SEED_DIRECTED = 0xC1C20001
SEED_RANDOM = 0xC1C20002
WATCHDOG_CYCLES = 30000
RANDOM_CYCLES = 4000

PARAMETER_SETS = {
    # BREG = 20, BOUT = 12 (MW = 16: sign extension), three channels.
    "nch3": {"ORDER": 3, "D": 1, "RMAX": 16, "BIN": 8, "BOUT": 12, "NCH": 3},
}


class RoundModel:
    def __init__(self, params):
        self.params = params
        self.valid_r1 = 0
        self.word_r1 = None       # (v, channel)
        self.shift_r1 = None
        self.valid_r2 = 0
        self.data_r2 = None
        self.last_r2 = None
        self.sat = 0

    def reset(self):
        self.valid_r1 = 0
        self.valid_r2 = 0
        self.sat = 0
        self.shift_r1 = None

    def step(self, drive):
        params = self.params
        self.sat = 0
        if not drive["advance"]:
            return
        if self.valid_r1 and self.word_r1 is not None and self.shift_r1 is not None:
            v, chan = self.word_r1
            y, saturated = round_saturate(params, v, self.shift_r1)
            self.data_r2 = y
            self.last_r2 = int(chan == params.NCH - 1)
            self.sat = int(saturated)
        elif self.valid_r1:
            self.data_r2 = None
        self.valid_r2 = self.valid_r1
        self.valid_r1 = drive["valid"]
        if drive["valid"]:
            if drive["chan"] == 0:
                self.shift_r1 = drive["shift"]
            self.word_r1 = (drive["v"], drive["chan"])


class RoundBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.model = RoundModel(params)
        self.previous = None
        self.cycle = 0
        self.next_chan = 0
        self.saturations = 0

    async def step(self, drive, in_reset=False):
        dut = self.dut
        params = self.params
        dut.frm_advance.value = drive["advance"]
        dut.regs_shift.value = drive["shift"]
        dut.in_valid_s0.value = drive["valid"]
        dut.in_chan_s0.value = drive["chan"]
        dut.in_data_s0.value = to_unsigned(drive["v"], params.BREG)
        if in_reset:
            self.model.reset()
            self.previous = None
        else:
            self.model.step(drive)
        await settle_after_edge(dut)
        self.cycle += 1
        await ReadOnly()
        self.check(drive, in_reset)
        await Timer(1, unit="ps")

    def check(self, drive, in_reset):
        dut = self.dut
        params = self.params
        model = self.model
        where = f"cycle {self.cycle}"
        seen = {"valid": value(dut.rnd_valid_r2), "last": value(dut.rnd_last_r2),
                "data": value(dut.rnd_data_r2), "sat": value(dut.rnd_sat)}
        assert seen["valid"] == model.valid_r2, f"{where}: rnd_valid_r2 {seen['valid']}, expected {model.valid_r2}"
        assert seen["sat"] == model.sat, f"{where}: rnd_sat {seen['sat']}, expected {model.sat}"
        self.saturations += seen["sat"]
        if model.valid_r2 and model.data_r2 is not None:
            y = to_signed(seen["data"], params.BOUT)
            assert seen["data"] == to_unsigned(y, params.m_width), (
                f"{where}: rnd_data_r2 0x{seen['data']:x} not sign-extended from {params.BOUT} bits")
            assert y == model.data_r2, f"{where}: rnd_data_r2 {y}, expected {model.data_r2}"
            assert seen["last"] == model.last_r2, f"{where}: rnd_last_r2 {seen['last']}, expected {model.last_r2}"
        if model.shift_r1 is not None and not in_reset:
            shift = value(dut.rnd_shift_r1)
            assert shift == model.shift_r1, f"{where}: rnd_shift_r1 {shift}, expected {model.shift_r1}"
        if self.previous is not None and not drive["advance"] and not in_reset:
            for name in ("valid", "last", "data"):
                assert seen[name] == self.previous[name], f"{where}: rnd_{name}_r2 changed with advance low"
        self.previous = seen

    def word(self, shift_hint):
        """A comb output value: random, near a rounding tie, or near the clamp limits."""
        params = self.params
        rng = self.rng
        top = 1 << (params.BREG - 1)
        kind = rng.random()
        if kind < 0.3:
            return rng.randrange(-top, top)
        if kind < 0.5 and shift_hint > 0:
            base = rng.randrange(-(top >> shift_hint), top >> shift_hint) << shift_hint
            return max(-top, min(top - 1, base + (1 << (shift_hint - 1)) + rng.choice([-1, 0, 1])))
        if kind < 0.8:
            limit = ((1 << (params.BOUT - 1)) << shift_hint)
            value = rng.choice([limit, -limit]) + rng.randint(-(2 << shift_hint), 2 << shift_hint)
            return max(-top, min(top - 1, value))
        return rng.choice([-top, top - 1, 0, -1, 1])

    def random_drive(self, advance_prob, valid_prob, shift):
        params = self.params
        valid = int(self.rng.random() < valid_prob)
        advance = int(self.rng.random() < advance_prob)
        chan = self.next_chan
        if valid and advance:
            self.next_chan = (self.next_chan + 1) % params.NCH
        return {"advance": advance, "valid": valid, "chan": chan, "shift": shift,
                "v": self.word(shift)}


async def start(dut):
    params = env_params()
    hold_reset_from_time_zero(dut, [dut.frm_advance, dut.in_valid_s0])
    dut.regs_shift.value = params.shift_reset
    dut.in_chan_s0.value = 0
    dut.in_data_s0.value = 0
    start_clock(dut.clk, start_high=False)
    await settle_after_edge(dut)
    await settle_after_edge(dut)
    dut.rst_n.value = 1
    await settle_after_edge(dut)
    return params


@cocotb.test()
async def test_round_directed(dut):
    """Ties at every SHIFT, the clamp limits, SHIFT 0 and BREG-1, a SHIFT change mid-frame."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_round_directed")
    bench = RoundBench(dut, params, set_rng(SEED_DIRECTED))
    top = 1 << (params.BREG - 1)
    for shift in range(params.BREG):
        half = 1 << (shift - 1) if shift else 0
        limit = (1 << (params.BOUT - 1)) << shift
        words = [half, -half, 3 * half, -3 * half, top - 1, -top,
                 max(-top, min(top - 1, limit - half - 1)), max(-top, min(top - 1, limit - half)),
                 max(-top, -limit - half - 1), max(-top, -limit - half)]
        words = [max(-top, min(top - 1, word)) for word in words]
        while len(words) % params.NCH:
            words.append(0)
        for index, v in enumerate(words):
            await bench.step({"advance": 1, "valid": 1, "chan": index % params.NCH,
                              "shift": shift, "v": v})
    # SHIFT changes inside a frame: the frame keeps the channel-0 value.
    for frame in range(6):
        for chan in range(params.NCH):
            shift = (frame * 5 + chan * 3) % params.BREG
            await bench.step({"advance": 1, "valid": 1, "chan": chan, "shift": shift,
                              "v": bench.word(shift)})
    for _ in range(3):
        await bench.step({"advance": 1, "valid": 0, "chan": 0, "shift": 0, "v": 0})
    assert bench.saturations > 0, "no clamped word in the directed cases"
    watchdog.cancel()


@cocotb.test()
async def test_round_random(dut):
    """Random advance and valid patterns, SHIFT moving at random times, reset in the middle."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_round_random")
    bench = RoundBench(dut, params, set_rng(SEED_RANDOM))
    rng = bench.rng
    shift = params.shift_reset
    for cycle in range(RANDOM_CYCLES):
        if rng.random() < 0.05:
            shift = rng.randrange(params.BREG)
        if cycle == RANDOM_CYCLES // 2:
            dut.rst_n.value = 0
            await Timer(1, unit="ns")
            await ReadOnly()
            assert value(dut.rnd_valid_r2) == 0 and value(dut.rnd_sat) == 0, "valid or SAT not reset"
            await Timer(1, unit="ps")
            for _ in range(3):
                await bench.step(bench.random_drive(0.5, 0.5, shift), in_reset=True)
            dut.rst_n.value = 1
            bench.next_chan = 0
            bench.model.shift_r1 = None
        phase = (cycle // 300) % 3
        advance_prob, valid_prob = [(0.9, 0.9), (0.5, 0.6), (1.0, 1.0)][phase]
        await bench.step(bench.random_drive(advance_prob, valid_prob, shift))
    assert bench.saturations > 0
    watchdog.cancel()


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_cic_round_sim(set_name):
    cicsim.run_unit(["cic_round"], "cic_round", "test_cic_round", set_name,
                    cicsim.with_defaults(PARAMETER_SETS[set_name]))
