"""Unit test of bq_coeff_bank against the specification's "Swap" and "Units and their interfaces".

The swap (cc_swap) copies the shadow coefficients, SHIFT values and SECTIONS in one cycle,
section s into engine floor(s/G) place s mod G of the new G = cc_group; the read ports give each
engine the coefficient and shift of its issued slot (seq_sec_s1, seq_slot_s1) from the active
bank; the per-engine configuration (used, last section, final) follows the active SECTIONS and G;
bank_hist_clear is cc_swap with a SECTIONS change. Reset: coefficients 0, SHIFT BCOEFF-2,
SECTIONS NSEC.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from bqunit import (DRIVE_DELAY_PS, Watchdog, pack, power_up, run_unit, set_rng,  # noqa: E402
                    unit_params, unpack)
from bq_model import C_A1, C_A2, C_B0, C_B1, C_B2, NCOEF, reset_set, to_signed  # noqa: E402

SEED_RANDOM = 0xB0F0001
RANDOM_CYCLES = 2500
SLOT_COEFF = [C_B2, C_B1, C_A2, C_A1, C_B0]
PARAMETER_SETS = {
    # Ragged groups (3, 3, 2 at SECTIONS = 8), a two-bit section index.
    "n8_l3": {"NSEC": 8, "L": 3},
}


class BankBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.active = reset_set(params)
        self.group = -(-params.NSEC // params.L)
        self.shadow = reset_set(params)
        self.cycle = 0
        self.swaps = 0
        self.clears = 0

    def random_shadow(self):
        params, rng = self.params, self.rng
        low, high = -(1 << (params.BCOEFF - 1)), (1 << (params.BCOEFF - 1)) - 1
        shadow = reset_set(params)
        shadow.sections = rng.randint(1, params.NSEC)
        for section in range(params.NSEC):
            shadow.coeffs[section] = [rng.randint(low, high) for _ in range(NCOEF)]
            shadow.shifts[section] = rng.randint(0, params.BACC - 1)
        return shadow

    def drive_shadow(self):
        params = self.params
        dut = self.dut
        dut.regs_shadow_coeff.value = pack([v for row in self.shadow.coeffs for v in row], params.BCOEFF)
        dut.regs_shadow_shift.value = pack(self.shadow.shifts, params.SHW)
        dut.regs_shadow_sections.value = self.shadow.sections
        dut.cc_group.value = -(-self.shadow.sections // params.L)

    def owned(self):
        """Per engine, the cascade sections it owns in the active bank."""
        group = self.group
        sections = self.active.sections
        return [list(range(e * group, min(sections, (e + 1) * group))) for e in range(self.params.L)]

    def check_configuration(self):
        dut = self.dut
        params = self.params
        owned = self.owned()
        used = int(dut.bank_eng_used.value)
        final = int(dut.bank_eng_final.value)
        last_secs = unpack(int(dut.bank_eng_last_sec.value), params.GW, params.L)
        used_expected = sum(1 << e for e in range(params.L) if owned[e])
        final_engine = max(e for e in range(params.L) if owned[e])
        assert used == used_expected, f"cycle {self.cycle}: bank_eng_used 0x{used:x}, expected 0x{used_expected:x}"
        assert final == 1 << final_engine, f"cycle {self.cycle}: bank_eng_final 0x{final:x}, expected engine {final_engine}"
        for engine in range(params.L):
            if owned[engine]:
                assert last_secs[engine] == len(owned[engine]) - 1, (
                    f"cycle {self.cycle}: engine {engine} last section {last_secs[engine]}, owns {owned[engine]}")
        assert int(dut.bank_g1.value) == int(self.group == 1), f"cycle {self.cycle}: bank_g1 with G = {self.group}"
        assert int(dut.bank_sections.value) == self.active.sections
        assert int(dut.bank_group.value) == self.group

    def check_ports(self, secs, slots, swap):
        dut = self.dut
        params = self.params
        owned = self.owned()
        coeffs = unpack(int(dut.bank_coeff_s1.value), params.BCOEFF, params.L)
        shifts = unpack(int(dut.bank_shift_s1.value), params.SHW, params.L)
        for engine in range(params.L):
            if not owned[engine] or secs[engine] >= len(owned[engine]):
                continue
            section = owned[engine][secs[engine]]
            expected = self.active.coeffs[section][SLOT_COEFF[slots[engine]]]
            seen = to_signed(coeffs[engine], params.BCOEFF)
            assert seen == expected, (
                f"cycle {self.cycle}: engine {engine} place {secs[engine]} slot {slots[engine]} coefficient "
                f"{seen}, expected section {section}'s {expected}")
            assert shifts[engine] == self.active.shifts[section], (
                f"cycle {self.cycle}: engine {engine} shift {shifts[engine]}, expected {self.active.shifts[section]}")
        clear = int(swap and self.shadow.sections != self.active.sections)
        assert int(dut.bank_hist_clear.value) == clear, (
            f"cycle {self.cycle}: bank_hist_clear {int(dut.bank_hist_clear.value)}, expected {clear}")

    async def step(self, swap, change_shadow=False):
        """Drive one cycle (random read addresses), check the ports, clock the swap."""
        dut = self.dut
        params, rng = self.params, self.rng
        await Timer(DRIVE_DELAY_PS, unit="ps")
        if change_shadow:
            self.shadow = self.random_shadow()
        self.drive_shadow()
        owned = self.owned()
        secs = [rng.randrange(max(1, len(owned[e]))) if owned[e] else rng.randrange(1 << params.GW)
                for e in range(params.L)]
        slots = [rng.randrange(5) for _ in range(params.L)]
        dut.seq_sec_s1.value = pack(secs, params.GW)
        dut.seq_slot_s1.value = pack(slots, 3)
        dut.cc_swap.value = swap
        await ReadOnly()
        self.check_ports(secs, slots, swap)
        await RisingEdge(dut.clk)
        self.cycle += 1
        if swap:
            self.swaps += 1
            self.clears += int(self.shadow.sections != self.active.sections)
            self.active = self.shadow.copy()
            self.group = -(-self.shadow.sections // params.L)
        await ReadOnly()
        self.check_configuration()


@cocotb.test()
async def test_coeff_bank_random(dut):
    """Random shadows, swaps and read addresses; the bank holds between swaps; reset values."""
    params = unit_params()
    await power_up(dut, [dut.cc_swap])
    watchdog = Watchdog(dut.clk, 20000, "test_coeff_bank_random")
    rng = set_rng(SEED_RANDOM)
    bench = BankBench(dut, params, rng)
    await RisingEdge(dut.clk)
    await ReadOnly()
    bench.check_configuration()
    await RisingEdge(dut.clk)
    for _ in range(20):
        await bench.step(swap=0, change_shadow=rng.random() < 0.3)
    for cycle in range(RANDOM_CYCLES):
        if cycle == RANDOM_CYCLES // 2:
            await Timer(DRIVE_DELAY_PS, unit="ps")
            dut.rst_n.value = 0
            dut.cc_swap.value = 0
            await RisingEdge(dut.clk)
            bench.active = reset_set(params)
            bench.group = -(-params.NSEC // params.L)
            await ReadOnly()
            bench.check_configuration()
            await RisingEdge(dut.clk)
            await Timer(DRIVE_DELAY_PS, unit="ps")
            dut.rst_n.value = 1
            await RisingEdge(dut.clk)
        swap = int(rng.random() < 0.05)
        await bench.step(swap=swap, change_shadow=rng.random() < 0.05)
        if swap:
            # The shadow is locked until the swap; afterwards the next set may be written.
            await bench.step(swap=0, change_shadow=True)
    assert bench.swaps > 20 and bench.clears > 5, f"{bench.swaps} swaps, {bench.clears} clearing"
    watchdog.cancel()


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_bq_coeff_bank_sim(set_name):
    run_unit("bq_coeff_bank", set_name, PARAMETER_SETS[set_name])
