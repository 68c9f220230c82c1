"""Unit test of lat_engine: operand select, the state read-then-write, the two rounded products
and the saturating adds, cycle by cycle against the bit-true stage arithmetic.

From the specification ("Arithmetic", "Operand readiness", "lat_engine"): on an issue of local
stage j the engine takes f and g from up_f/up_g (j = 0) or its own result registers (j > 0), reads
g(n-1) from state word j and writes g into it, and registers both products; on an add it forms
f + rnd(k g(n-1)) and rnd(k f) + g(n-1), saturates both to W bits and pulses eng_sat_s2 on a
saturation. The issue pattern comes from the control model of the whole schedule with random
traffic, the data from random values with full-scale corners; an asynchronous reset lands in the
middle (state back to zero).
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from latsim import env_params, run_unit, with_defaults  # noqa: E402
from lat_model import LatParams, round_product, saturate, to_signed, to_unsigned  # noqa: E402
from lat_sched import OutModel, SeqModel, SkidModel  # noqa: E402
from latunit import Watchdog, pulse_reset, rng_for, settle, start_unit  # noqa: E402

SEED_SCHEDULE = 0x1A7E2001
SEED_DATA = 0x1A7E2002
WATCHDOG_CYCLES = 20000
RANDOM_CYCLES = 2500

# One set (the suite's CPU budget): the ragged last engine of M = 5, E = 2 (two stages of
# three), no guard bits and narrow words, so both sums saturate often; engine 0 and its
# sign-extended input run in every top-level set.
PARAMETER_SETS = {
    "m5_e2_last": {"M": 5, "E": 2, "BIN": 12, "BK": 10, "GUARD": 0, "ENG_IDX": 1},
}


def unit_lat_params():
    values = dict(env_params())
    engine = values.pop("ENG_IDX")
    return LatParams(**values), engine


def engine_schedule(params, engine, rng, cycles):
    """Per cycle (mul_en, stage, add_en) of `engine` from the control model with random traffic."""
    seq = SeqModel(params)
    out = OutModel()
    inbuf = SkidModel()
    inbuf.out_of_reset = True
    outbuf = SkidModel()
    outbuf.out_of_reset = True
    schedule = []
    for cycle in range(cycles):
        phase = (cycle // 250) % 3
        s_valid = rng.random() < (0.4, 1.0, 0.7)[phase]
        m_ready = rng.random() < (1.0, 0.6, 0.3)[phase]
        expected = seq.outputs(inbuf.out_valid, out.push_valid, outbuf.in_ready)
        schedule.append((expected["mul_en"][engine], expected["stage_s0"][engine],
                         expected["add_en"][engine]))
        push = out.push_valid and outbuf.in_ready
        seq.clock(inbuf.out_valid, 0, inbuf.head, out.push_valid, outbuf.in_ready)
        out.clock(expected["advance"], expected["out_en"], expected["out_waited"], None)
        inbuf.clock(s_valid, cycle, expected["pop"])
        outbuf.clock(push, None, m_ready)
    return schedule


class EngineModel:
    """The engine's registers; None marks a datapath register whose value is not known yet."""

    def __init__(self, params, stages):
        self.params = params
        self.state = [0] * stages
        self.f_s1 = self.d_s1 = self.pkd_s1 = self.pkf_s1 = None
        self.f_s2 = self.g_s2 = None
        self.sat_s2 = 0

    def reset(self):
        """State words reset to zero; datapath registers unknown until their next load."""
        self.state = [0] * len(self.state)
        self.f_s1 = self.d_s1 = self.pkd_s1 = self.pkf_s1 = None
        self.f_s2 = self.g_s2 = None
        self.sat_s2 = None

    def clock(self, mul_en, stage, k, up_f, up_g, add_en):
        p = self.params
        new_f2, new_g2, new_sat = self.f_s2, self.g_s2, 0
        if add_en:
            if any(value is None for value in (self.f_s1, self.d_s1, self.pkd_s1, self.pkf_s1)):
                new_f2 = new_g2 = None
                new_sat = None
            else:
                f_value, f_sat = saturate(self.f_s1 + self.pkd_s1, p.W)
                g_value, g_sat = saturate(self.pkf_s1 + self.d_s1, p.W)
                new_f2, new_g2, new_sat = f_value, g_value, int(f_sat or g_sat)
        if mul_en:
            f_op = up_f if stage == 0 else self.f_s2
            g_op = up_g if stage == 0 else self.g_s2
            d_op = self.state[stage]
            self.state[stage] = g_op
            self.f_s1, self.d_s1 = f_op, d_op
            if f_op is None or d_op is None:
                self.pkd_s1 = self.pkf_s1 = None
            else:
                self.pkd_s1 = round_product(p, k, d_op)
                self.pkf_s1 = round_product(p, k, f_op)
        self.f_s2, self.g_s2, self.sat_s2 = new_f2, new_g2, new_sat


def data_value(rng, bits):
    choice = rng.random()
    if choice < 0.15:
        return -(1 << (bits - 1))
    if choice < 0.3:
        return (1 << (bits - 1)) - 1
    return rng.randint(-(1 << (bits - 1)), (1 << (bits - 1)) - 1)


@cocotb.test()
async def test_lat_engine_random(dut):
    """Scheduled issues with random operands and coefficients; every result and pulse checked."""
    inputs = {"seq_mul_en_s0": 0, "seq_stage_s0": 0, "bank_k_s0": 0, "up_f": 0, "up_g": 0,
              "seq_add_en_s1": 0}
    await start_unit(dut, inputs)
    params, engine = unit_lat_params()
    Watchdog(dut.clk, WATCHDOG_CYCLES, "test_lat_engine_random")
    seq = SeqModel(params)
    stages = seq.stages_of(engine)
    schedule = engine_schedule(params, engine, rng_for(SEED_SCHEDULE), RANDOM_CYCLES)
    rng = rng_for(SEED_DATA)
    model = EngineModel(params, stages)
    counts = {"adds": 0, "sat": 0, "issues": [0] * stages}
    for cycle, (mul_en, stage, add_en) in enumerate(schedule):
        if cycle == RANDOM_CYCLES // 2:
            dut.seq_mul_en_s0.value = 0
            dut.seq_add_en_s1.value = 0
            await pulse_reset(dut, rng)
            model.reset()
            continue
        k = data_value(rng, params.BK) if rng.random() < 0.5 else rng.choice([params.k_min, params.k_max])
        if engine == 0:
            x = data_value(rng, params.BIN)
            up_f = up_g = x
        else:
            up_f = data_value(rng, params.W)
            up_g = data_value(rng, params.W)
        if not mul_en:
            stage = rng.randrange(stages) if rng.random() < 0.5 else stage
        dut.seq_mul_en_s0.value = int(mul_en)
        dut.seq_stage_s0.value = stage
        dut.bank_k_s0.value = to_unsigned(k, params.BK)
        dut.up_f.value = to_unsigned(up_f, params.W)
        dut.up_g.value = to_unsigned(up_g, params.W)
        dut.seq_add_en_s1.value = int(add_en)
        await RisingEdge(dut.clk)
        model.clock(mul_en, stage, k, up_f, up_g, add_en)
        await ReadOnly()
        where = f"cycle {cycle} (mul {int(mul_en)} stage {stage} add {int(add_en)})"
        for name, expected in (("eng_f_s2", model.f_s2), ("eng_g_s2", model.g_s2)):
            if expected is not None:
                seen = to_signed(int(getattr(dut, name).value), params.W)
                assert seen == expected, f"{where}: {name} {seen}, expected {expected}"
        if model.sat_s2 is not None:
            sat = int(dut.eng_sat_s2.value)
            assert sat == model.sat_s2, f"{where}: eng_sat_s2 {sat}, expected {model.sat_s2}"
        counts["adds"] += int(add_en)
        counts["sat"] += int(model.sat_s2 or 0)
        if mul_en:
            counts["issues"][stage] += 1
        await settle()
    dut._log.info(f"lat_engine {engine}: {counts}")
    assert counts["adds"] > 200 and counts["sat"] > 5 and min(counts["issues"]) > 20


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_lat_engine_sim(set_name):
    run_unit("lat_engine", "test_lat_engine", set_name, with_defaults(PARAMETER_SETS[set_name]))
