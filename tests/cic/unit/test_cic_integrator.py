"""Unit test of cic_integrator: per-channel state words, the stage output, clear and hold.

From the specification ("Pipeline", "Units and their interfaces"): on an edge with frm_advance
and in_valid_s0 the word of channel in_chan_s0 becomes the old word plus in_data_s0 (wrapping
in BREG bits) and the sum, the channel and a valid bit load into the stage output; with advance
and no valid input the valid bit clears and the data hold; with advance low everything holds;
frm_clear zeroes every word; words of other channels never change. The state words have no
reset (unknown until the first clear), the valid bit has.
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

SEED_DIRECTED = 0xC1A10001
SEED_RANDOM = 0xC1A10002
WATCHDOG_CYCLES = 20000
RANDOM_CYCLES = 3000

PARAMETER_SETS = {
    # BREG = 94 (the widest add), five channels (a channel index of three bits, not all used).
    "nch5_wide": {"ORDER": 6, "D": 2, "RMAX": 4096, "BIN": 16, "BOUT": 32, "NCH": 5},
}


class IntegratorModel:
    """Cycle model; None marks a value not known yet (no reset on the datapath)."""

    def __init__(self, params):
        self.params = params
        self.mask = (1 << params.BREG) - 1
        self.words = [None] * params.NCH
        self.valid = 0
        self.chan = None
        self.data = None

    def reset(self):
        self.valid = 0
        self.words = [None] * self.params.NCH   # not reset: unknown until the next clear

    def step(self, drive):
        if drive["clear"]:
            self.words = [0] * self.params.NCH
        if drive["advance"]:
            if drive["valid"]:
                chan = drive["chan"]
                old = self.words[chan]
                new = None if old is None else (old + drive["data"]) & self.mask
                self.words[chan] = new
                self.data = new
                self.chan = chan
                self.valid = 1
            else:
                self.valid = 0


class IntegratorBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.model = IntegratorModel(params)
        self.previous = None
        self.cycle = 0

    def drive(self, drive):
        dut = self.dut
        dut.frm_advance.value = drive["advance"]
        dut.frm_clear.value = drive["clear"]
        dut.in_valid_s0.value = drive["valid"]
        dut.in_chan_s0.value = drive["chan"]
        dut.in_data_s0.value = drive["data"]

    def observe(self):
        dut = self.dut
        state = value(dut.intg_state)
        breg = self.params.BREG
        words = [(state >> (c * breg)) & self.model.mask for c in range(self.params.NCH)]
        return {"valid": value(dut.intg_valid_s1), "chan": value(dut.intg_chan_s1),
                "data": value(dut.intg_data_s1), "words": words}

    def check(self, loaded_output):
        seen = self.observe()
        model = self.model
        where = f"cycle {self.cycle}"
        assert seen["valid"] == model.valid, f"{where}: intg_valid_s1 {seen['valid']}, expected {model.valid}"
        if model.valid and model.data is not None:
            assert seen["chan"] == model.chan, f"{where}: intg_chan_s1 {seen['chan']}, expected {model.chan}"
            assert seen["data"] == model.data, f"{where}: intg_data_s1 0x{seen['data']:x}, expected 0x{model.data:x}"
        for chan, word in enumerate(model.words):
            if word is not None:
                assert seen["words"][chan] == word, (
                    f"{where}: channel {chan} word 0x{seen['words'][chan]:x}, expected 0x{word:x}")
        if self.previous is not None and not loaded_output:
            for name in ("chan", "data"):
                assert seen[name] == self.previous[name], f"{where}: intg_{name}_s1 changed without a load"
        self.previous = seen

    async def step(self, drive, in_reset=False):
        """Drive one cycle, clock it, check every output."""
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
        data = rng.choice([rng.randrange(top), top - 1, 1 << (params.BREG - 1),
                           (1 << (params.BREG - 1)) - 1, 1, rng.randrange(1 << 16)])
        drive = {"advance": int(rng.random() < advance_prob), "clear": 0,
                 "valid": int(rng.random() < valid_prob), "chan": rng.randrange(params.NCH),
                 "data": data}
        if rng.random() < clear_prob:
            drive.update(clear=1, valid=0)
        return drive


async def start(dut):
    hold_reset_from_time_zero(dut, [dut.frm_advance, dut.frm_clear, dut.in_valid_s0])
    dut.in_chan_s0.value = 0
    dut.in_data_s0.value = 0
    start_clock(dut.clk, start_high=False)
    await settle_after_edge(dut)
    await settle_after_edge(dut)
    dut.rst_n.value = 1
    await settle_after_edge(dut)


def idle(bench, advance=1):
    drive = bench.random_drive(0, 0)
    drive["advance"] = advance
    return drive


@cocotb.test()
async def test_integrator_directed(dut):
    """Clear, accumulation per channel, wrap at BREG bits, hold with advance low."""
    params = env_params()
    await start(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_integrator_directed")
    bench = IntegratorBench(dut, params, set_rng(SEED_DIRECTED))
    await bench.step(idle(bench))
    clear = idle(bench)
    clear["clear"] = 1
    await bench.step(clear)
    assert bench.model.words == [0] * params.NCH
    top = 1 << params.BREG
    # Channel c accumulates c+1 copies of the largest positive word: wraps from the second.
    for repeat in range(params.NCH + 1):
        for chan in range(params.NCH):
            if repeat <= chan:
                await bench.step({"advance": 1, "clear": 0, "valid": 1, "chan": chan,
                                  "data": (1 << (params.BREG - 1)) - 1})
    # The most negative word into every channel, then hold with advance low and valid high.
    for chan in reversed(range(params.NCH)):
        await bench.step({"advance": 1, "clear": 0, "valid": 1, "chan": chan, "data": top // 2})
    for _ in range(6):
        drive = bench.random_drive(0, 1)
        await bench.step(drive)
    # Advance with no valid input: the valid bit clears, the data hold.
    await bench.step(idle(bench))
    assert bench.model.valid == 0
    # -1 into channel 0 until it wraps below zero.
    await bench.step({"advance": 1, "clear": 0, "valid": 1, "chan": 0, "data": top - 1})
    watchdog.cancel()


@cocotb.test()
async def test_integrator_random(dut):
    """Random advance, valid, channel and data patterns against the model; a clear from time
    to time; a reset in the middle (words unknown until the next clear)."""
    params = env_params()
    await start(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_integrator_random")
    bench = IntegratorBench(dut, params, set_rng(SEED_RANDOM))
    clear = idle(bench)
    clear["clear"] = 1
    await bench.step(clear)
    for cycle in range(RANDOM_CYCLES):
        if cycle == RANDOM_CYCLES // 2:
            dut.rst_n.value = 0
            await Timer(1, unit="ns")
            await ReadOnly()
            assert value(dut.intg_valid_s1) == 0, "intg_valid_s1 not cleared by reset"
            await Timer(1, unit="ps")
            bench.model.reset()
            bench.previous = None
            for _ in range(3):
                await bench.step(bench.random_drive(0.5, 0.5), in_reset=True)
            dut.rst_n.value = 1
            await bench.step(idle(bench))
            clear = idle(bench)
            clear["clear"] = 1
            await bench.step(clear)
        phase = (cycle // 250) % 3
        advance_prob, valid_prob = [(0.9, 0.9), (0.5, 0.7), (1.0, 1.0)][phase]
        await bench.step(bench.random_drive(advance_prob, valid_prob, clear_prob=0.01))
    watchdog.cancel()


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_cic_integrator_sim(set_name):
    cicsim.run_unit(["cic_integrator"], "cic_integrator", "test_cic_integrator", set_name,
                    cicsim.with_defaults(PARAMETER_SETS[set_name]))
