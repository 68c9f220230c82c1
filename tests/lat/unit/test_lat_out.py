"""Unit test of lat_out: output shift or rounding, saturation, the SAT pulse, the equalizing
register and the push to the output buffer, cycle by cycle.

From the specification ("Arithmetic", "Equalization and full load", "Pipeline", "lat_out"): a final
result is rounded into out_y_s3 on seq_out_en_s2; a sample that did not wait passes through
out_y_s4 first, a sample that waited is pushed from out_y_s3; every register holds while advance
is low; out_push_data is the BOUT-bit result sign-extended to MW bits; out_sat_s3 pulses in the
cycle after a saturating output. The stimulus never lets a waited result enter out_y_s3 behind a
result bound for out_y_s4, which the schedule excludes.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from latsim import run_unit, with_defaults  # noqa: E402
from lat_model import output_value, to_unsigned  # noqa: E402
from latunit import Watchdog, pulse_reset, rng_for, settle, start_unit  # noqa: E402

SEED_RANDOM = 0x1A7E3001
WATCHDOG_CYCLES = 20000
RANDOM_CYCLES = 3000

# One set (the suite's CPU budget): BOUT < BIN, round half up by four bits, then saturate,
# which no top-level set has; BOUT = BIN and BOUT > BIN run in the top-level sets.
PARAMETER_SETS = {
    "narrow": {"BIN": 16, "BOUT": 12, "GUARD": 2},
}


class OutDataModel:
    def __init__(self, params):
        self.params = params
        self.valid_s3 = self.valid_s4 = False
        self.waited_s3 = False
        self.y_s3 = self.y_s4 = None
        self.sat_s3 = None

    @property
    def push_valid(self):
        return self.valid_s4 or (self.valid_s3 and self.waited_s3)

    @property
    def push_y(self):
        return self.y_s4 if self.valid_s4 else self.y_s3

    def clock(self, advance, out_en, waited, f_value):
        if not advance:
            return
        if self.valid_s3 and not self.waited_s3:
            self.valid_s4, self.y_s4 = True, self.y_s3
        else:
            self.valid_s4 = False
        if out_en:
            y_value, saturated = output_value(self.params, f_value)
            self.valid_s3, self.waited_s3, self.y_s3 = True, bool(waited), y_value
            self.sat_s3 = int(saturated)
        else:
            self.valid_s3 = False
            self.waited_s3 = False
            self.sat_s3 = 0


def f_value(rng, params):
    choice = rng.random()
    if choice < 0.1:
        return -(1 << (params.W - 1))
    if choice < 0.2:
        return (1 << (params.W - 1)) - 1
    if choice < 0.35:
        return rng.randint(-(1 << params.BIN), 1 << params.BIN)
    if choice < 0.5:
        drop = max(0, params.BIN - params.BOUT)
        return rng.randint(-8, 8) * (1 << drop) + (1 << max(0, drop - 1)) * rng.choice([-1, 0, 1])
    return rng.randint(-(1 << (params.W - 1)), (1 << (params.W - 1)) - 1)


@cocotb.test()
async def test_lat_out_random(dut):
    inputs = {"seq_advance": 1, "seq_out_en_s2": 0, "seq_out_waited_s2": 0, "eng_f_s2": 0}
    params = await start_unit(dut, inputs)
    Watchdog(dut.clk, WATCHDOG_CYCLES, "test_lat_out_random")
    rng = rng_for(SEED_RANDOM)
    model = OutDataModel(params)
    counts = {"pushes": 0, "waited": 0, "sat": 0, "holds": 0}
    for cycle in range(RANDOM_CYCLES):
        if cycle == RANDOM_CYCLES // 2:
            dut.seq_out_en_s2.value = 0
            await pulse_reset(dut, rng)
            model = OutDataModel(params)
            continue
        advance = rng.random() < (0.95, 0.6)[(cycle // 400) % 2]
        out_en = advance and rng.random() < 0.6
        waited = rng.random() < 0.4
        if out_en and waited and model.valid_s3 and not model.waited_s3:
            waited = False
        value = f_value(rng, params)
        dut.seq_advance.value = int(advance)
        dut.seq_out_en_s2.value = int(out_en)
        dut.seq_out_waited_s2.value = int(waited)
        dut.eng_f_s2.value = to_unsigned(value, params.W)
        await ReadOnly()
        where = f"cycle {cycle}"
        push_valid = int(dut.out_push_valid.value)
        assert push_valid == int(model.push_valid), f"{where}: out_push_valid {push_valid}, expected {int(model.push_valid)}"
        if model.push_valid and model.push_y is not None:
            data = int(dut.out_push_data.value)
            assert data == to_unsigned(model.push_y, params.m_width), (
                f"{where}: out_push_data 0x{data:x}, expected {model.push_y} sign-extended")
            counts["pushes"] += 1
            counts["waited"] += int(model.valid_s3 and model.waited_s3 and not model.valid_s4)
        await RisingEdge(dut.clk)
        model.clock(advance, out_en, waited, value)
        await ReadOnly()
        if advance and model.sat_s3 is not None:
            sat = int(dut.out_sat_s3.value)
            assert sat == model.sat_s3, f"{where}: out_sat_s3 {sat}, expected {model.sat_s3}"
            counts["sat"] += sat
        counts["holds"] += int(not advance)
        await settle()
    dut._log.info(f"lat_out: {counts}")
    assert counts["pushes"] > 500 and counts["waited"] > 100 and counts["sat"] > 50


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_lat_out_sim(set_name):
    run_unit("lat_out", "test_lat_out", set_name, with_defaults(PARAMETER_SETS[set_name]))
