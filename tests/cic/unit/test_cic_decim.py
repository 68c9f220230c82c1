"""Unit test of cic_decim: the snapshot of the last integrator and the one-word-a-cycle readout.

From the specification ("Pipeline", "Latency", "Units and their interfaces"): on the edge with
frm_snap_en the NCH words of intg_state load into the snapshot; on each following edge with
frm_advance the readout presents channel 0, 1, ..., NCH-1 of the snapshot on dec_*_d1 (valid);
with advance and no readout the valid bit clears; with advance low everything holds. A new
snapshot may come on the edge that reads the previous frame's last word (strobes at least NCH
advancing cycles apart); the word read on that edge is still the old snapshot's.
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

SEED_RANDOM = 0xC1D10001
WATCHDOG_CYCLES = 20000
RANDOM_CYCLES = 3000

PARAMETER_SETS = {
    # Five channels (three index bits, not all used), BREG = 14.
    "nch5": {"ORDER": 2, "D": 1, "RMAX": 8, "BIN": 8, "BOUT": 10, "NCH": 5},
}


class DecimModel:
    def __init__(self, params):
        self.params = params
        self.snap = None
        self.busy = 0
        self.index = 0
        self.valid = 0
        self.chan = None
        self.data = None
        self.since_snap = None    # advancing edges since the last snapshot

    def reset(self):
        self.busy = 0
        self.index = 0
        self.valid = 0
        self.since_snap = None

    def step(self, drive):
        if not drive["advance"]:
            return
        if self.since_snap is not None:
            self.since_snap += 1
        if self.busy:
            self.valid = 1
            self.chan = self.index
            self.data = None if self.snap is None else self.snap[self.index]
            self.index += 1
            if self.index == self.params.NCH:
                self.busy = 0
        else:
            self.valid = 0
        if drive["snap"]:
            self.snap = list(drive["state"])
            self.busy = 1
            self.index = 0
            self.since_snap = 0


@cocotb.test()
async def test_decim_random(dut):
    """Random advance, snapshot strobes at the closest legal spacing and farther, random state
    words changing every cycle; a reset in the middle."""
    params = env_params()
    hold_reset_from_time_zero(dut, [dut.frm_advance, dut.frm_snap_en])
    dut.intg_state.value = 0
    start_clock(dut.clk, start_high=False)
    await settle_after_edge(dut)
    await settle_after_edge(dut)
    dut.rst_n.value = 1
    await settle_after_edge(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_decim_random")
    rng = set_rng(SEED_RANDOM)
    model = DecimModel(params)
    mask = (1 << params.BREG) - 1
    previous = None
    words_seen = 0
    back_to_back = 0
    for cycle in range(RANDOM_CYCLES):
        in_reset = False
        if cycle == RANDOM_CYCLES // 2:
            dut.rst_n.value = 0
            in_reset = True
        if cycle == RANDOM_CYCLES // 2 + 3:
            dut.rst_n.value = 1
        if RANDOM_CYCLES // 2 <= cycle < RANDOM_CYCLES // 2 + 3:
            in_reset = True
        phase = (cycle // 200) % 3
        advance = int(rng.random() < [0.95, 0.6, 1.0][phase])
        state = [rng.randrange(1 << params.BREG) for _ in range(params.NCH)]
        spacing_ok = model.since_snap is None or model.since_snap + 1 >= params.NCH
        snap = int(advance and spacing_ok and not in_reset and rng.random() < [0.5, 0.2, 0.9][phase])
        dut.frm_advance.value = advance
        dut.frm_snap_en.value = snap
        packed = 0
        for chan, word in enumerate(state):
            packed |= (word & mask) << (chan * params.BREG)
        dut.intg_state.value = packed
        if in_reset:
            model.reset()
            previous = None
        else:
            if snap and model.busy and model.index == params.NCH - 1:
                back_to_back += 1
            model.step({"advance": advance, "snap": snap, "state": state})
        await settle_after_edge(dut)
        await ReadOnly()
        where = f"cycle {cycle}"
        seen = {"valid": value(dut.dec_valid_d1), "chan": value(dut.dec_chan_d1),
                "data": value(dut.dec_data_d1)}
        assert seen["valid"] == model.valid, f"{where}: dec_valid_d1 {seen['valid']}, expected {model.valid}"
        if model.valid and not in_reset:
            assert seen["chan"] == model.chan, f"{where}: dec_chan_d1 {seen['chan']}, expected {model.chan}"
            if model.data is not None:
                assert seen["data"] == model.data, (
                    f"{where}: dec_data_d1 0x{seen['data']:x}, expected 0x{model.data:x}")
                words_seen += 1
        if previous is not None and not advance and not in_reset:
            assert seen == previous, f"{where}: readout moved with advance low"
        previous = seen
        await Timer(1, unit="ps")
    assert words_seen > 100 and back_to_back > 0, (words_seen, back_to_back)
    watchdog.cancel()


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_cic_decim_sim(set_name):
    cicsim.run_unit(["cic_decim"], "cic_decim", "test_cic_decim", set_name,
                    cicsim.with_defaults(PARAMETER_SETS[set_name]))
