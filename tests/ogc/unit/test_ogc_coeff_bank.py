"""Unit test of ogc_coeff_bank against the specification's swap, checked every cycle.

regs_commit (the cycle the COMMIT write executes) sets bank_busy on its edge; the swap copies
every shadow OFFSET and GAIN into the active set on the first frame boundary edge after that
(frm_swap_ok high in the cycle before it), where bank_busy falls; bank_swap (observation point)
is high in the cycle whose edge swaps. bank_bypass loads regs_bypass on every frame boundary
edge. bank_offset and bank_gain are the active pair of channel frm_chan in the same cycle.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from ogcunit import hold_reset_from_time_zero, named_rng, run_unit, unit_params, with_defaults  # noqa: E402
from dspbench import Watchdog, edge_then_settle, start_clock  # noqa: E402
from ogc_model import to_signed, to_unsigned  # noqa: E402

SEED_DIRECTED = 0xBA410001
SEED_RANDOM = 0xBA410002
WATCHDOG_CYCLES = 40000

# One set: the widest (every channel index and field at its largest); the defaults run in the
# top-level tests.
PARAMETER_SETS = {
    "nch8_wide": {"NCH": 8, "BIN": 24, "BGAIN": 24, "BOUT": 32},
}


class BankModel:
    def __init__(self, params):
        self.params = params
        self.reset()

    def reset(self):
        p = self.params
        self.offsets = [0] * p.NCH
        self.gains = [p.UNITY] * p.NCH
        self.bypass = 0
        self.busy = 0

    def edge(self, commit, swap_ok, shadow_offsets, shadow_gains, regs_bypass):
        """Returns True if this edge swaps."""
        swap = bool(self.busy and swap_ok)
        if swap:
            self.offsets = list(shadow_offsets)
            self.gains = list(shadow_gains)
            self.busy = 0
        if commit:
            self.busy = 1
        if swap_ok:
            self.bypass = regs_bypass
        return swap


class BankBench:
    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        self.params = unit_params()
        self.rng = named_rng(seed)
        self.model = BankModel(self.params)
        p = self.params
        self.shadow_offsets = [0] * p.NCH
        self.shadow_gains = [p.UNITY] * p.NCH
        self.regs_bypass = 0
        self.cycle = 0
        self.swaps = 0
        self.covers = {"swap": 0, "commit waits": 0, "bypass change": 0, "swap at once": 0}
        hold_reset_from_time_zero(dut)
        for name in ("regs_commit", "regs_bypass", "frm_swap_ok", "frm_chan"):
            getattr(dut, name).value = 0
        self.drive_shadow()
        start_clock(dut.clk, start_high=False)
        Watchdog(dut.clk, WATCHDOG_CYCLES, name)

    def drive_shadow(self):
        p = self.params
        packed_offsets = 0
        packed_gains = 0
        for chan in range(p.NCH):
            packed_offsets |= to_unsigned(self.shadow_offsets[chan], p.OW) << (chan * p.OW)
            packed_gains |= to_unsigned(self.shadow_gains[chan], p.BGAIN) << (chan * p.BGAIN)
        self.dut.regs_shadow_offset.value = packed_offsets
        self.dut.regs_shadow_gain.value = packed_gains

    def random_shadow(self):
        p = self.params
        rng = self.rng
        self.shadow_offsets = [rng.choice([p.offset_min, p.offset_max, rng.randint(p.offset_min, p.offset_max)])
                               for _ in range(p.NCH)]
        self.shadow_gains = [rng.choice([p.gain_min, p.gain_max, rng.randint(p.gain_min, p.gain_max)])
                             for _ in range(p.NCH)]

    async def start(self):
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        await Timer(5, unit="ns")
        self.dut.rst_n.value = 1
        await RisingEdge(self.dut.clk)
        await Timer(1, unit="ns")

    async def cycle_once(self, commit=0, swap_ok=0, chan=None, write_shadow=False):
        dut = self.dut
        p = self.params
        model = self.model
        if chan is None:
            chan = self.rng.randrange(p.NCH)
        if write_shadow:
            # The register file changes the shadow only while no commit is pending.
            assert not model.busy and not commit
            self.random_shadow()
            self.drive_shadow()
        if self.rng.random() < 0.1:
            self.regs_bypass = self.rng.randrange(2)
        dut.regs_commit.value = commit
        dut.regs_bypass.value = self.regs_bypass
        dut.frm_swap_ok.value = swap_ok
        dut.frm_chan.value = chan
        await ReadOnly()
        seen = {"bank_busy": int(dut.bank_busy.value), "bank_bypass": int(dut.bank_bypass.value),
                "bank_offset": to_signed(int(dut.bank_offset.value), p.OW),
                "bank_gain": to_signed(int(dut.bank_gain.value), p.BGAIN),
                "bank_swap": int(dut.bank_swap.value)}
        expected = {"bank_busy": model.busy, "bank_bypass": model.bypass, "bank_offset": model.offsets[chan],
                    "bank_gain": model.gains[chan], "bank_swap": int(bool(model.busy and swap_ok))}
        assert seen == expected, f"{self.name}: cycle {self.cycle}: channel {chan}: seen {seen}, expected {expected}"
        if model.busy and not swap_ok:
            self.covers["commit waits"] += 1
        if swap_ok and model.bypass != self.regs_bypass:
            self.covers["bypass change"] += 1
        if model.edge(commit, swap_ok, self.shadow_offsets, self.shadow_gains, self.regs_bypass):
            self.covers["swap"] += 1
            self.swaps += 1
        await edge_then_settle(dut.clk)
        self.cycle += 1

    async def check_all_channels(self):
        for chan in range(self.params.NCH):
            await self.cycle_once(chan=chan)

    async def reset(self):
        dut = self.dut
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        # The register file and the frame unit are reset with the bank: no commit strobe, no
        # boundary and BYPASS 0 across the release.
        dut.regs_commit.value = 0
        dut.frm_swap_ok.value = 0
        dut.regs_bypass.value = 0
        self.regs_bypass = 0
        self.model.reset()
        await Timer(500, unit="ps")
        assert int(dut.bank_busy.value) == 0, "bank_busy not cleared by the asynchronous reset"
        await RisingEdge(dut.clk)
        await Timer(4, unit="ns")
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")


@cocotb.test()
async def test_bank_directed(dut):
    """Reset values; a boundary in the commit cycle does not swap; the swap waits for the next
    boundary; BUSY at least one cycle; BYPASS only at boundaries; reset while pending."""
    bench = BankBench(dut, SEED_DIRECTED, "bank_directed")
    await bench.start()
    await bench.check_all_channels()
    for wait in (0, 1, 5):
        await bench.cycle_once(write_shadow=True)
        await bench.cycle_once(commit=1, swap_ok=1)      # boundary in the commit cycle: no swap
        assert bench.model.busy
        for _ in range(wait):
            await bench.cycle_once(swap_ok=0)
        swaps = bench.swaps
        await bench.cycle_once(swap_ok=1)
        assert bench.swaps == swaps + 1, "no swap at the first boundary after the commit"
        if wait == 0:
            bench.covers["swap at once"] += 1
        await bench.check_all_channels()
    # Boundaries without a pending commit never copy the shadow.
    await bench.cycle_once(write_shadow=True)
    for _ in range(10):
        await bench.cycle_once(swap_ok=1)
    assert bench.swaps == 3
    # BYPASS follows regs_bypass at boundaries only.
    bench.regs_bypass = 1
    for _ in range(3):
        await bench.cycle_once(swap_ok=0)
    await bench.cycle_once(swap_ok=1)
    await bench.cycle_once(swap_ok=0)
    # Reset with a commit pending: busy clear, active set at reset values.
    await bench.cycle_once(write_shadow=True)
    await bench.cycle_once(commit=1)
    await bench.cycle_once(swap_ok=0)
    await bench.reset()
    await bench.check_all_channels()


@cocotb.test()
async def test_bank_random(dut):
    """Random commits, boundaries, channels and shadow values on a fixed seed, with resets."""
    bench = BankBench(dut, SEED_RANDOM, "bank_random")
    await bench.start()
    rng = bench.rng
    for cycle in range(3000):
        if not bench.model.busy and rng.random() < 0.2:
            await bench.cycle_once(write_shadow=True, swap_ok=int(rng.random() < 0.5))
        commit = int(not bench.model.busy and rng.random() < 0.08)
        await bench.cycle_once(commit=commit, swap_ok=int(rng.random() < 0.3))
        if cycle % 1000 == 999:
            await bench.reset()
    for name in ("swap", "commit waits", "bypass change"):
        assert bench.covers[name] > 0, f"cover point {name} never hit: {bench.covers}"


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_ogc_coeff_bank_sim(set_name):
    run_unit(["ogc_coeff_bank"], "ogc_coeff_bank", "test_ogc_coeff_bank", set_name,
             with_defaults(PARAMETER_SETS[set_name]))
