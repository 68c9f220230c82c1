"""Unit test of cic_comb: per-channel differential delay, the stage output, clear and hold.

From the specification ("Arithmetic", "Pipeline", "Units and their interfaces"): on an edge
with frm_advance and in_valid_s0 the output becomes in_data_s0 minus the channel's word of D
decimated samples ago (wrapping in BREG bits), and the channel's delays shift by one; with
advance and no valid input the valid bit clears and the data hold; with advance low everything
holds; frm_clear zeroes every delay; the delays of other channels never move.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
import cicsim  # noqa: E402
from cicunit import (  # noqa: E402
    Watchdog, env_params, hold_reset_from_time_zero, set_rng, settle_after_edge, start_clock, value)

SEED_DIRECTED = 0xC1B10001
SEED_RANDOM = 0xC1B10002
WATCHDOG_CYCLES = 20000
RANDOM_CYCLES = 3000

PARAMETER_SETS = {
    # D = 2 (two delay words per channel), three channels, BREG = 94.
    "d2_nch3_wide": {"ORDER": 6, "D": 2, "RMAX": 4096, "BIN": 16, "BOUT": 32, "NCH": 3},
}


class CombModel:
    def __init__(self, params):
        self.params = params
        self.mask = (1 << params.BREG) - 1
        self.delays = [[None] * params.D for _ in range(params.NCH)]
        self.valid = 0
        self.chan = None
        self.data = None

    def reset(self):
        self.valid = 0
        self.delays = [[None] * self.params.D for _ in range(self.params.NCH)]

    def step(self, drive):
        if drive["clear"]:
            self.delays = [[0] * self.params.D for _ in range(self.params.NCH)]
        if drive["advance"]:
            if drive["valid"]:
                chan = drive["chan"]
                line = self.delays[chan]
                oldest = line[-1]
                self.data = None if oldest is None else (drive["data"] - oldest) & self.mask
                self.chan = chan
                self.valid = 1
                self.delays[chan] = [drive["data"]] + line[:-1]
            else:
                self.valid = 0


class CombBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.model = CombModel(params)
        self.previous = None
        self.cycle = 0

    def drive(self, drive):
        dut = self.dut
        dut.frm_advance.value = drive["advance"]
        dut.frm_clear.value = drive["clear"]
        dut.in_valid_s0.value = drive["valid"]
        dut.in_chan_s0.value = drive["chan"]
        dut.in_data_s0.value = drive["data"]

    def check(self, loaded):
        dut = self.dut
        model = self.model
        seen = {"valid": value(dut.comb_valid_s1), "chan": value(dut.comb_chan_s1),
                "data": value(dut.comb_data_s1)}
        where = f"cycle {self.cycle}"
        assert seen["valid"] == model.valid, f"{where}: comb_valid_s1 {seen['valid']}, expected {model.valid}"
        if model.valid and model.data is not None:
            assert seen["chan"] == model.chan, f"{where}: comb_chan_s1 {seen['chan']}, expected {model.chan}"
            assert seen["data"] == model.data, (
                f"{where}: comb_data_s1 0x{seen['data']:x}, expected 0x{model.data:x}")
        if self.previous is not None and not loaded:
            for name in ("chan", "data"):
                assert seen[name] == self.previous[name], f"{where}: comb_{name}_s1 changed without a load"
        self.previous = seen

    async def step(self, drive, in_reset=False):
        self.drive(drive)
        if in_reset:
            self.model.reset()
            self.previous = None
        else:
            self.model.step(drive)
        await settle_after_edge(self.dut)
        self.cycle += 1
        await ReadOnly()
        self.check(drive["advance"] and drive["valid"] and not in_reset)
        await Timer(1, unit="ps")

    def random_drive(self, advance_prob, valid_prob, clear_prob=0.0):
        params = self.params
        rng = self.rng
        top = 1 << params.BREG
        data = rng.choice([rng.randrange(top), top - 1, top // 2, top // 2 - 1, 0,
                           rng.randrange(1 << 12)])
        drive = {"advance": int(rng.random() < advance_prob), "clear": 0,
                 "valid": int(rng.random() < valid_prob), "chan": rng.randrange(params.NCH),
                 "data": data}
        if rng.random() < clear_prob:
            drive.update(clear=1, valid=0)
        return drive

    def sample(self, chan, data):
        return {"advance": 1, "clear": 0, "valid": 1, "chan": chan, "data": data}


async def start(dut):
    hold_reset_from_time_zero(dut, [dut.frm_advance, dut.frm_clear, dut.in_valid_s0])
    dut.in_chan_s0.value = 0
    dut.in_data_s0.value = 0
    start_clock(dut.clk, start_high=False)
    await settle_after_edge(dut)
    await settle_after_edge(dut)
    dut.rst_n.value = 1
    await settle_after_edge(dut)


def clear_drive(bench):
    drive = bench.random_drive(1, 0)
    drive["clear"] = 1
    return drive


@cocotb.test()
async def test_comb_directed(dut):
    """After a clear the first D outputs of a channel are its inputs; then in - in(D ago);
    channels do not mix; wrap at BREG bits; hold with advance low."""
    params = env_params()
    await start(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_comb_directed")
    bench = CombBench(dut, params, set_rng(SEED_DIRECTED))
    await bench.step(bench.random_drive(1, 0))
    await bench.step(clear_drive(bench))
    top = 1 << params.BREG
    for index in range(params.D + 3):
        for chan in range(params.NCH):
            data = (index * 1000 + chan * 7) % top
            await bench.step(bench.sample(chan, data))
            if index < params.D:
                assert bench.model.data == data
    # The most negative minus the largest positive word: wraps.
    for chan in range(params.NCH):
        for data in [(top // 2) - 1] * params.D + [top // 2]:
            await bench.step(bench.sample(chan, data))
        assert bench.model.data == (top // 2 - (top // 2 - 1)) & bench.model.mask
    for _ in range(5):
        await bench.step(bench.random_drive(0, 1))
    await bench.step(bench.random_drive(1, 0))
    watchdog.cancel()


@cocotb.test()
async def test_comb_random(dut):
    """Random advance, valid, channel and data patterns; clears; a reset in the middle."""
    params = env_params()
    await start(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_comb_random")
    bench = CombBench(dut, params, set_rng(SEED_RANDOM))
    await bench.step(clear_drive(bench))
    for cycle in range(RANDOM_CYCLES):
        if cycle == RANDOM_CYCLES // 2:
            dut.rst_n.value = 0
            await Timer(1, unit="ns")
            await ReadOnly()
            assert value(dut.comb_valid_s1) == 0, "comb_valid_s1 not cleared by reset"
            await Timer(1, unit="ps")
            for _ in range(3):
                await bench.step(bench.random_drive(0.5, 0.5), in_reset=True)
            dut.rst_n.value = 1
            await bench.step(bench.random_drive(1, 0))
            await bench.step(clear_drive(bench))
        phase = (cycle // 250) % 3
        advance_prob, valid_prob = [(0.9, 0.9), (0.5, 0.6), (1.0, 1.0)][phase]
        await bench.step(bench.random_drive(advance_prob, valid_prob, clear_prob=0.01))
    watchdog.cancel()


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_cic_comb_sim(set_name):
    cicsim.run_unit(["cic_comb"], "cic_comb", "test_cic_comb", set_name,
                    cicsim.with_defaults(PARAMETER_SETS[set_name]))
