"""Unit test of dsp_coeff_bank: reset values, the one-cycle swap and the per-pass tap read.

From the shared cells' specification (the coefficient bank): after reset the active taps are zero
and qout is QOUT_RST, asynchronously; an edge with swap high copies all NTAPS shadow taps and the
shadow Qout at once; without swap nothing changes, whatever the shadow does. The read is a
multiplexer on pass_idx_s1 (PW = ceil(log2 ceil(NTAPS/L)) bits, 1 when that is 1): lane j gets
tap pass*L + j, zero where that index is NTAPS or more. qout comes from a flop.

Parameter sets, NTAPS not a multiple of L in both: the FIR core's NTAPS = 33 on L = 4 (nine passes,
one lane in the last) and the half-band decimator's NT = 19 set, K = 5 unique taps on L = 2 (three
passes, one lane in the last), BCOEFF = 18, QOUT_RST = 17.
"""

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))
from cellsim import run_cell  # noqa: E402
from dspbench import Watchdog, edge_then_settle, env_params, env_set_name, start_clock  # noqa: E402

WATCHDOG_CYCLES = 30000
RANDOM_CYCLES = 2500
SWEEP_STEP_PS = 50

SEED_DIRECTED = 0xCB11_0001
SEED_RANDOM = 0xCB11_0002

PARAMETER_SETS = {
    "fir_n33_l4": {"NTAPS": 33, "BCOEFF": 12, "QW": 5, "QOUT_RST": 7, "L": 4},
    "hbd_k5_l2": {"NTAPS": 5, "BCOEFF": 18, "QW": 6, "QOUT_RST": 17, "L": 2},
}


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Config:
    def __init__(self, params):
        self.ntaps = params["NTAPS"]
        self.bcoeff = params["BCOEFF"]
        self.qw = params["QW"]
        self.qout_rst = params["QOUT_RST"]
        self.lanes = params["L"]
        self.passes = -(-self.ntaps // self.lanes)
        self.pw = max(1, (self.passes - 1).bit_length())
        self.top = 1 << (self.bcoeff - 1)

    def pack(self, taps):
        packed = 0
        for index, tap in enumerate(taps):
            packed |= (tap & ((1 << self.bcoeff) - 1)) << (index * self.bcoeff)
        return packed

    def read(self, taps, pass_idx):
        lanes = []
        for lane in range(self.lanes):
            index = pass_idx * self.lanes + lane
            lanes.append(taps[index] if index < self.ntaps else 0)
        return lanes


class Bench:
    def __init__(self, dut, name, seed):
        self.dut = dut
        self.name = f"{env_set_name()}/{name}"
        self.cfg = Config(env_params())
        self.rng = random.Random(seed)
        self.active = [0] * self.cfg.ntaps
        self.qout = self.cfg.qout_rst
        self.shadow = [0] * self.cfg.ntaps
        self.shadow_qout = 0
        self.cycle = 0
        self.stats = {"swap": 0, "swap_same": 0, "shadow_changed_no_swap": 0, "reset_after_swap": 0}
        self.pass_seen = set()
        dut.rst_n.value = 0
        dut.swap.value = 0
        dut.pass_idx_s1.value = 0
        dut.shadow_taps.value = 0
        dut.shadow_qout.value = 0
        start_clock(dut.clk)
        Watchdog(dut.clk, WATCHDOG_CYCLES, self.name)

    def lanes_seen(self):
        raw = int(self.dut.taps_s1.value)
        width = self.cfg.bcoeff
        return [to_signed(raw >> (lane * width), width) for lane in range(self.cfg.lanes)]

    def check(self, pass_idx, where):
        seen = self.lanes_seen()
        expected = self.cfg.read(self.active, pass_idx)
        assert seen == expected, (
            f"{self.name}: cycle {self.cycle} ({where}): pass {pass_idx}: lanes expected "
            f"{expected}, seen {seen}")
        qout = int(self.dut.qout.value)
        assert qout == self.qout, (
            f"{self.name}: cycle {self.cycle} ({where}): qout expected {self.qout}, seen {qout}")
        self.pass_seen.add(pass_idx)

    def random_taps(self):
        cfg, rng = self.cfg, self.rng
        if rng.random() < 0.15:
            return [rng.choice([-cfg.top, cfg.top - 1, 0, -1]) for _ in range(cfg.ntaps)]
        return [rng.randrange(-cfg.top, cfg.top) for _ in range(cfg.ntaps)]

    async def start(self):
        await Timer(1, unit="ns")
        for _ in range(3):
            await edge_then_settle(self.dut.clk)
            self.cycle += 1
            self.dut.shadow_taps.value = self.cfg.pack(self.random_taps())
            self.dut.swap.value = 1
            await ReadOnly()
            self.check(0, "in reset")
        await edge_then_settle(self.dut.clk)
        self.cycle += 1
        self.dut.swap.value = 0
        self.dut.rst_n.value = 1

    async def step(self, swap=False, new_shadow=True, pass_idx=None, sweep=False):
        """Drive one cycle (just after an edge), check at ReadOnly, take the next edge."""
        dut, cfg, rng = self.dut, self.cfg, self.rng
        if new_shadow:
            self.shadow = self.random_taps()
            self.shadow_qout = rng.randrange(1 << cfg.qw)
            dut.shadow_taps.value = cfg.pack(self.shadow)
            dut.shadow_qout.value = self.shadow_qout
            if not swap:
                self.stats["shadow_changed_no_swap"] += 1
        if pass_idx is None:
            pass_idx = rng.randrange(cfg.passes)
        dut.swap.value = int(swap)
        if sweep:
            # The read is combinational from pass_idx_s1: every pass within one cycle.
            for index in range(cfg.passes):
                dut.pass_idx_s1.value = index
                await Timer(SWEEP_STEP_PS, unit="ps")
                self.check(index, "sweep")
        dut.pass_idx_s1.value = pass_idx
        await ReadOnly()
        self.check(pass_idx, "before edge")
        await edge_then_settle(dut.clk)
        self.cycle += 1
        if swap:
            if self.shadow == self.active and self.shadow_qout == self.qout:
                self.stats["swap_same"] += 1
            self.active = list(self.shadow)
            self.qout = self.shadow_qout
            self.stats["swap"] += 1
        # After the edge, before any new drive: the new bank (or the old one) is visible.
        await ReadOnly()
        self.check(pass_idx, "after edge")
        await leave_read_only()

    async def reset(self, cycles):
        dut = self.dut
        if self.active != [0] * self.cfg.ntaps:
            self.stats["reset_after_swap"] += 1
        await Timer(3, unit="ns")
        dut.rst_n.value = 0
        self.active = [0] * self.cfg.ntaps
        self.qout = self.cfg.qout_rst
        await ReadOnly()
        self.check(int(dut.pass_idx_s1.value), "asynchronous reset")
        for _ in range(cycles):
            await edge_then_settle(dut.clk)
            self.cycle += 1
            dut.swap.value = 1     # a swap request in reset does nothing
            await ReadOnly()
            self.check(int(dut.pass_idx_s1.value), "in reset")
        await edge_then_settle(dut.clk)
        self.cycle += 1
        dut.swap.value = 0
        dut.rst_n.value = 1


async def leave_read_only():
    """Leave the ReadOnly phase of the post-edge check without waiting for another edge."""
    await Timer(1, unit="ps")


@cocotb.test()
async def test_directed(dut):
    """Reset values, a swap of extreme values, no change without swap, every pass swept, the
    ragged last pass reading zeros, back-to-back swaps, reset after a swap."""
    bench = Bench(dut, "directed", SEED_DIRECTED)
    cfg, rng = bench.cfg, bench.rng
    await bench.start()
    for _ in range(3):
        await bench.step(swap=False, sweep=True)
    # Extremes: every tap -2^(BCOEFF-1), then 2^(BCOEFF-1) - 1, Qout 0 and 2^QW - 1.
    for value, qout in ((-cfg.top, 0), (cfg.top - 1, (1 << cfg.qw) - 1), (0, cfg.qout_rst)):
        dut.shadow_taps.value = cfg.pack([value] * cfg.ntaps)
        dut.shadow_qout.value = qout
        bench.shadow, bench.shadow_qout = [value] * cfg.ntaps, qout
        await bench.step(swap=True, new_shadow=False, sweep=True)
        for _ in range(3):
            await bench.step(swap=False, sweep=True)
    # Tap index pattern: tap i = i + 1 (signed), so a wrong lane or pass shows at once.
    ramp = [(index + 1) * (1 if index % 2 else -1) for index in range(cfg.ntaps)]
    dut.shadow_taps.value = cfg.pack(ramp)
    dut.shadow_qout.value = 3
    bench.shadow, bench.shadow_qout = ramp, 3
    await bench.step(swap=True, new_shadow=False, sweep=True)
    for pass_idx in range(cfg.passes):
        await bench.step(swap=False, pass_idx=pass_idx)
    last = cfg.read(bench.active, cfg.passes - 1)
    ragged = cfg.ntaps - (cfg.passes - 1) * cfg.lanes
    assert ragged < cfg.lanes and last[ragged:] == [0] * (cfg.lanes - ragged)
    # Back-to-back swaps, each with new values.
    for _ in range(6):
        await bench.step(swap=True, sweep=rng.random() < 0.5)
    await bench.step(swap=False)
    await bench.reset(2)
    for _ in range(3):
        await bench.step(swap=False, sweep=True)
    await bench.step(swap=True)
    await bench.step(swap=False, sweep=True)
    assert bench.pass_seen == set(range(cfg.passes))
    for name, count in bench.stats.items():
        if name != "swap_same":
            assert count > 0, f"{bench.name}: cover point {name} never hit: {bench.stats}"


@cocotb.test()
async def test_random(dut):
    """Random shadow traffic, rare swaps and random pass indices on a named seed, two resets."""
    bench = Bench(dut, "random", SEED_RANDOM)
    rng = bench.rng
    await bench.start()
    for cycle in range(RANDOM_CYCLES):
        await bench.step(swap=rng.random() < 0.08, new_shadow=rng.random() < 0.6,
                         sweep=rng.random() < 0.05)
        if cycle in (RANDOM_CYCLES // 3, 2 * RANDOM_CYCLES // 3):
            await bench.reset(rng.randint(1, 3))
    assert bench.stats["swap"] > 50 and bench.stats["reset_after_swap"] >= 1, bench.stats
    dut._log.info("%s: %s", bench.name, bench.stats)


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_dsp_coeff_bank_sim(set_name):
    run_cell("dsp_coeff_bank", "test_dsp_coeff_bank", set_name, PARAMETER_SETS[set_name])
