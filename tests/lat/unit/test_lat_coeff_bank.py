"""Unit test of lat_coeff_bank: the commit wave, busy, the per-stage load enables and the per-engine
coefficient read, cycle by cycle against the wave model.

From the specification ("Commit and swap", "lat_coeff_bank"): after the start pulse in cycle t+1
the wave state is live in cycle t+2; K[1] loads at the end of the first advancing cycle from t+2
on and K[m] at the end of the advancing cycle 2(m-1) later; busy is high from cycle t+2 until the
edge that loads K[M]; engine e reads k of stage e*S + seq_stage_s0[e] from the active bank. The
start pulse comes only while not busy and the shadow changes only outside a commit, as lat_regs
guarantees; advance is random; an asynchronous reset lands in the middle (active bank back to
zero).
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from latsim import run_unit, with_defaults  # noqa: E402
from lat_model import to_signed  # noqa: E402
from lat_sched import SeqModel, WaveModel  # noqa: E402
from latunit import (Watchdog, pack, pulse_reset, rng_for, settle, stage_index_width, start_unit,  # noqa: E402
                     unpack)

SEED_RANDOM = 0x1A7E4001
WATCHDOG_CYCLES = 20000
RANDOM_CYCLES = 3000

# One set (the suite's CPU budget): two engines reading by stage index; one engine runs in
# the top-level sets.
PARAMETER_SETS = {
    "m5_e2": {"M": 5, "E": 2},
}


@cocotb.test()
async def test_lat_coeff_bank_random(dut):
    inputs = {"regs_commit_start": 0, "regs_shadow_k": 0, "seq_advance": 1, "seq_stage_s0": 0}
    params = await start_unit(dut, inputs)
    Watchdog(dut.clk, WATCHDOG_CYCLES, "test_lat_coeff_bank_random")
    rng = rng_for(SEED_RANDOM)
    jw = stage_index_width(params)
    seq = SeqModel(params)
    eu = seq.eu
    wave = WaveModel(params)
    shadow = [0] * params.M
    start_before = False
    counts = {"waves": 0, "loads": 0, "held_loads": 0}
    for cycle in range(RANDOM_CYCLES):
        if cycle == RANDOM_CYCLES // 2:
            dut.regs_commit_start.value = 0
            await pulse_reset(dut, rng)
            wave = WaveModel(params)
            start_before = False
            continue
        advance = rng.random() < (0.9, 0.5)[(cycle // 500) % 2]
        start = not wave.busy and not start_before and rng.random() < 0.05
        stages = [rng.randrange(seq.stages_of(engine)) for engine in range(eu)]
        dut.regs_commit_start.value = int(start)
        dut.seq_advance.value = int(advance)
        dut.seq_stage_s0.value = pack(stages, jw)
        dut.regs_shadow_k.value = pack(shadow, params.BK)
        await ReadOnly()
        where = f"cycle {cycle}"
        busy = int(dut.bank_busy.value)
        assert busy == int(wave.busy), f"{where}: bank_busy {busy}, expected {int(wave.busy)}"
        expected_loads = wave.loads(advance)
        load_mask = int(dut.bank_k_load.value)
        assert load_mask == pack([1 if index in expected_loads else 0 for index in range(params.M)], 1), (
            f"{where}: bank_k_load 0x{load_mask:x}, expected stages {[i + 1 for i in expected_loads]}")
        read = [to_signed(value, params.BK) for value in unpack(dut.bank_k_s0.value, params.BK, eu)]
        expected_read = [wave.active[engine * params.S + stages[engine]] for engine in range(eu)]
        assert read == expected_read, f"{where}: bank_k_s0 {read} for stages {stages}, expected {expected_read}"
        counts["loads"] += len(expected_loads)
        counts["held_loads"] += int(wave.busy and not advance)
        await RisingEdge(dut.clk)
        wave.clock(start, shadow, advance)
        counts["waves"] += int(start)
        start_before = start
        await settle()
        if not wave.busy and not start and rng.random() < 0.3:
            index = rng.randrange(params.M)
            shadow[index] = rng.randint(params.k_min, params.k_max)
    dut._log.info(f"lat_coeff_bank: {counts}")
    assert counts["waves"] > 10 and counts["held_loads"] > 20


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_lat_coeff_bank_sim(set_name):
    run_unit("lat_coeff_bank", "test_lat_coeff_bank", set_name, with_defaults(PARAMETER_SETS[set_name]))
