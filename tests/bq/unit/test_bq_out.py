"""Unit test of bq_out, the output round stage, against a cycle model from the specification.

"Pipeline" and "Units and their interfaces": on advance with a final section output in
eng_y_s6 (eng_final_s6 of one engine), out_res_data_s7 loads y rounded half up from BDATA to
BOUT bits, saturated and sign-extended to MW bits, and out_res_valid_s7 rises; on advance without
one the valid falls; with advance low both hold. out_sat is one cycle per saturating result.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from bqunit import (DRIVE_DELAY_PS, Watchdog, pack, power_up, run_unit, set_rng,  # noqa: E402
                    unit_params)
from bq_model import round_shift, saturate, to_signed, to_unsigned  # noqa: E402

SEED_DIRECTED = 0xB0D0001
SEED_RANDOM = 0xB0D0002
RANDOM_CYCLES = 3000
# The top-level sets check the output round bit-exactly at D = 6, 8 and 10; this set adds three
# engines, no bits dropped (BOUT = BDATA) and sign extension from 12 to 16 bits.
PARAMETER_SETS = {
    "l3_no_drop": {"NSEC": 3, "L": 3, "BIN": 12, "BCOEFF": 12, "BDATA": 12, "BACC": 26, "BOUT": 12},
}


def output_of(params, y_value):
    """(rounded and saturated output, saturated?) of one final section output."""
    return saturate(round_shift(y_value, params.out_drop), params.BOUT)


class OutBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.valid = 0
        self.data = None
        self.result_id = None
        self.result_sat = False
        self.next_id = 0
        self.saturated_ids = set()
        self.pulsed = {}
        self.excused = set()
        self.cycle = 0
        self.drive = {"advance": 0, "finals": 0, "ys": [0] * params.L}

    def apply(self, drive):
        dut = self.dut
        params = self.params
        dut.seq_advance.value = drive["advance"]
        dut.eng_final_s6.value = drive["finals"]
        dut.eng_y_s6.value = pack(drive["ys"], params.BDATA)
        self.drive = drive

    def clock_model(self, in_reset):
        drive = self.drive
        if in_reset:
            if self.valid and self.result_sat:
                self.excused.add(self.result_id)
            self.valid = 0
            self.data = None      # a datapath register: no reset value to expect
            return
        if not drive["advance"]:
            return
        if drive["finals"]:
            engine = (drive["finals"] & -drive["finals"]).bit_length() - 1
            value, clipped = output_of(self.params, drive["ys"][engine])
            self.data = value
            self.valid = 1
            self.result_id = self.next_id
            self.result_sat = clipped
            if clipped:
                self.saturated_ids.add(self.next_id)
            self.next_id += 1
        else:
            self.valid = 0

    def check_registers(self):
        dut = self.dut
        params = self.params
        valid = int(dut.out_res_valid_s7.value)
        assert valid == self.valid, f"cycle {self.cycle}: out_res_valid_s7 {valid}, model {self.valid}"
        if self.data is not None:
            word = int(dut.out_res_data_s7.value)
            expected = to_unsigned(self.data, params.MW)
            assert word == expected, (
                f"cycle {self.cycle}: out_res_data_s7 0x{word:x}, model 0x{expected:x} ({self.data})")

    def check_sat(self):
        if int(self.dut.out_sat.value):
            assert self.valid and self.result_sat, (
                f"cycle {self.cycle}: out_sat high without a saturated result in s7")
            self.pulsed[self.result_id] = self.pulsed.get(self.result_id, 0) + 1

    async def cycle_step(self, drive, in_reset=False):
        """One clock: the edge updates the model, registered outputs are checked after it; the
        next cycle's inputs are driven and out_sat sampled once they settle."""
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.clock_model(in_reset)
        await ReadOnly()
        self.check_registers()
        await Timer(DRIVE_DELAY_PS, unit="ps")
        self.apply(drive)
        await ReadOnly()
        self.check_sat()
        await Timer(1, unit="ps")

    def final_check(self):
        for result_id in self.saturated_ids - self.excused:
            assert self.pulsed.get(result_id, 0) == 1, (
                f"saturated result {result_id}: out_sat high for {self.pulsed.get(result_id, 0)} cycles")
        for result_id, count in self.pulsed.items():
            assert count == 1, f"result {result_id}: out_sat high for {count} cycles"


def corner_values(params):
    high = (1 << (params.BDATA - 1)) - 1
    low = -(1 << (params.BDATA - 1))
    drop = params.out_drop
    values = [0, 1, -1, high, low, high - 1, low + 1]
    if drop:
        half = 1 << (drop - 1)
        values += [half, -half, half - 1, -half - 1, high - half + 1, high - half, low + half]
    return [v for v in values if low <= v <= high]


def random_drive(params, rng, advance_probability=0.75, final_probability=0.5):
    corners = corner_values(params)
    ys = [rng.choice(corners) if rng.random() < 0.3 else
          rng.randint(-(1 << (params.BDATA - 1)), (1 << (params.BDATA - 1)) - 1) for _ in range(params.L)]
    finals = (1 << rng.randrange(params.L)) if rng.random() < final_probability else 0
    return {"advance": int(rng.random() < advance_probability), "finals": finals, "ys": ys}


async def start(dut):
    params = unit_params()
    await power_up(dut, [dut.seq_advance, dut.eng_final_s6])
    return params


@cocotb.test()
async def test_bq_out_directed(dut):
    """Every rounding corner through each engine, the worked numbers, hold while advance is low."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 20000, "test_bq_out_directed")
    rng = set_rng(SEED_DIRECTED)
    bench = OutBench(dut, params, rng)
    if params.BDATA == 24 and params.BOUT == 16:
        assert output_of(params, 0x000080) == (1, False)
        assert output_of(params, to_signed(0xFFFF80, 24)) == (0, False)
        assert output_of(params, 0x7FFF80) == (0x7FFF, True)
    for engine in range(params.L):
        for value in corner_values(params):
            ys = [rng.randint(-100, 100) for _ in range(params.L)]
            ys[engine] = value
            await bench.cycle_step({"advance": 1, "finals": 1 << engine, "ys": ys})
            # Advance low with a different final offered: the result holds.
            await bench.cycle_step({"advance": 0, "finals": 1 << engine, "ys": [v ^ 0x55 for v in ys]})
            await bench.cycle_step({"advance": 0, "finals": 0, "ys": ys})
    await bench.cycle_step({"advance": 1, "finals": 0, "ys": [0] * params.L})
    await bench.cycle_step({"advance": 1, "finals": 0, "ys": [0] * params.L})
    bench.final_check()
    watchdog.cancel()


@cocotb.test()
async def test_bq_out_random(dut):
    """Random advance, finals and values against the cycle model, with a reset in operation."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 20000, "test_bq_out_random")
    rng = set_rng(SEED_RANDOM)
    bench = OutBench(dut, params, rng)
    for cycle in range(RANDOM_CYCLES):
        if cycle == RANDOM_CYCLES // 2:
            dut.rst_n.value = 0
            for _ in range(3):
                await bench.cycle_step(random_drive(params, rng), in_reset=True)
            await Timer(DRIVE_DELAY_PS, unit="ps")
            dut.rst_n.value = 1
        probability = (0.3, 0.75, 1.0)[(cycle // 300) % 3]
        await bench.cycle_step(random_drive(params, rng, advance_probability=probability))
    await bench.cycle_step({"advance": 1, "finals": 0, "ys": [0] * params.L})
    await bench.cycle_step({"advance": 1, "finals": 0, "ys": [0] * params.L})
    assert bench.saturated_ids or params.out_drop == 0, "no saturating result was driven"
    bench.final_check()
    watchdog.cancel()


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_bq_out_sim(set_name):
    run_unit("bq_out", set_name, PARAMETER_SETS[set_name])
