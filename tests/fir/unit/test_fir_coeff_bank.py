"""Unit test of the FIR core's active bank: dsp_coeff_bank at the core's mapping (NTAPS = N,
BCOEFF, QW, QOUT_RST = the Qout reset value, L): reset values, the one-cycle swap and the per-pass
tap read. The cell's ports carry the nets of fir_top named below: shadow_taps, shadow_qout
(regs_shadow_taps, regs_shadow_qout), swap (cc_swap), pass_idx_s1 (ctl_pass_idx_s1), taps_s1 and
qout (bank_taps_s1, bank_qout).

From the specification ("Commit check and swap", "Reset", "Units and their interfaces"): after
reset the active taps are zero and bank_qout is the Qout reset value; an edge with cc_swap high
copies all N shadow taps and the shadow Qout at once; without cc_swap nothing changes, whatever
the shadow does. The read is a multiplexer on ctl_pass_idx_s1: lane j gets tap pass*L+j, zero
where that index is N or more.
"""

import json
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from unitbench import (  # noqa: E402
    hold_reset_from_time_zero, named_rng, pack_taps, start_clock, unit_params, watchdog,
    with_defaults, PARAMS_ENV, SET_ENV, set_seed,
)
# unitbench has put tests/fir/model on the path.
from fir_model import FirParams, to_signed  # noqa: E402
# unitbench has put tests/fir/common on the path too.
import firsim  # noqa: E402

SEED_DIRECTED = 0xB0A40001
SEED_RANDOM = 0xB0A40002
WATCHDOG_CYCLES = 20000
RANDOM_CYCLES = 1500
SWEEP_STEP_PS = 50

PARAMETER_SETS = {
    "defaults": {},
    "n33_l4": {"N": 33, "L": 4},
    "n5_l3": {"N": 5, "L": 3},
    "l1": {"L": 1},
}


def random_taps(rng, params):
    half = 1 << (params.BCOEFF - 1)
    style = rng.random()
    if style < 0.1:
        return [rng.choice([-half, half - 1]) for _ in range(params.N)]
    return [rng.randrange(-half, half) for _ in range(params.N)]


def expected_read(taps, pass_idx, params):
    lanes = []
    for lane in range(params.L):
        index = pass_idx * params.L + lane
        lanes.append(taps[index] if index < params.N else 0)
    return lanes


class BankBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.active_taps = [0] * params.N
        self.active_qout = params.qout_reset
        self.cycle = 0

    def read_lanes(self):
        raw = int(self.dut.taps_s1.value)
        width = self.params.BCOEFF
        return [to_signed(raw >> (lane * width), width) for lane in range(self.params.L)]

    def check_read(self, pass_idx, what):
        seen = self.read_lanes()
        expected = expected_read(self.active_taps, pass_idx, self.params)
        assert seen == expected, f"{what}: pass {pass_idx}: expected lanes {expected}, seen {seen}"
        qout = int(self.dut.qout.value)
        assert qout == self.active_qout, f"{what}: bank_qout expected {self.active_qout}, seen {qout}"

    def drive_shadow(self, taps, qout):
        self.dut.shadow_taps.value = pack_taps(taps, self.params)
        self.dut.shadow_qout.value = qout

    async def sweep(self, what):
        """Read every pass index inside the current cycle (the read is combinational)."""
        for pass_idx in range(self.params.P):
            self.dut.pass_idx_s1.value = pass_idx
            await Timer(SWEEP_STEP_PS, unit="ps")
            self.check_read(pass_idx, what)

    async def step(self, taps, qout, swap, pass_idx):
        """Drive one cycle (between edges), clock it, then check the read at the new state."""
        self.drive_shadow(taps, qout)
        self.dut.swap.value = int(swap)
        self.dut.pass_idx_s1.value = pass_idx
        await ReadOnly()
        self.check_read(pass_idx, f"cycle {self.cycle} before the edge")
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        if swap:
            self.active_taps = list(taps)
            self.active_qout = qout
        await ReadOnly()
        self.check_read(pass_idx, f"cycle {self.cycle} after the edge (swap {int(swap)})")
        await FallingEdge(self.dut.clk)

    async def reset(self, cycles):
        """Assert rst_n between edges: the active bank clears at once, without an edge."""
        dut = self.dut
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        self.active_taps = [0] * self.params.N
        self.active_qout = self.params.qout_reset
        await ReadOnly()
        self.check_read(int(dut.pass_idx_s1.value), "asynchronous reset")
        await FallingEdge(dut.clk)
        # A swap request during reset must not load anything.
        self.drive_shadow(random_taps(self.rng, self.params), self.rng.randrange(self.params.BACC))
        dut.swap.value = 1
        await self.sweep("during reset")
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await FallingEdge(dut.clk)
        await self.sweep("during reset after edges")
        dut.swap.value = 0
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)
        await self.sweep("after reset release")


async def start_bank(dut, seed):
    hold_reset_from_time_zero(dut)
    params = unit_params()
    rng = named_rng(seed)
    bench = BankBench(dut, params, rng)
    bench.drive_shadow(random_taps(rng, params), rng.randrange(params.BACC))
    dut.swap.value = 0
    dut.pass_idx_s1.value = 0
    start_clock(dut.clk, start_high=False)
    await RisingEdge(dut.clk)
    await bench.reset(3)
    return params, rng, bench


@cocotb.test()
async def test_fir_coeff_bank_directed(dut):
    """Reset values, swap in one edge, no change without a swap, reset with a loaded bank."""
    params, rng, bench = await start_bank(dut, SEED_DIRECTED)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, "test_fir_coeff_bank_directed"))
    p = params
    half = 1 << (p.BCOEFF - 1)

    # Shadow changes without cc_swap: the active bank stays at its reset values.
    for cycle in range(3 * p.P):
        await bench.step(random_taps(rng, p), rng.randrange(p.BACC), False, cycle % p.P)
    await bench.sweep("no swap after reset")

    directed_sets = [
        ([index + 1 for index in range(p.N)], 0),
        ([-half] * p.N, p.BACC - 1),
        ([half - 1] * p.N, 1),
        ([(-1) ** index * (index % half) for index in range(p.N)], p.qout_reset),
    ]
    for taps, qout in directed_sets:
        await bench.step(taps, qout, True, rng.randrange(p.P))
        # Right after the swap edge the shadow moves on: every pass must show the copied set.
        bench.drive_shadow(random_taps(rng, p), rng.randrange(p.BACC))
        await bench.sweep("after a one-cycle swap")
        for cycle in range(p.P + 2):
            await bench.step(random_taps(rng, p), rng.randrange(p.BACC), False, cycle % p.P)

    # Swaps on consecutive edges: each edge loads the shadow of its own cycle.
    for _ in range(4):
        await bench.step(random_taps(rng, p), rng.randrange(p.BACC), True, rng.randrange(p.P))
    await bench.sweep("after consecutive swaps")

    # Reset with a loaded bank.
    await bench.step(random_taps(rng, p), rng.randrange(1, p.BACC), True, 0)
    await bench.reset(2)
    for cycle in range(p.P):
        await bench.step(random_taps(rng, p), rng.randrange(p.BACC), False, cycle)


@cocotb.test()
async def test_fir_coeff_bank_random(dut):
    """Random shadow traffic, swaps and pass indices against the bank model, reset midway."""
    params, rng, bench = await start_bank(dut, SEED_RANDOM)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, "test_fir_coeff_bank_random"))
    p = params
    taps = random_taps(rng, p)
    qout = rng.randrange(p.BACC)
    swaps = 0
    for cycle in range(RANDOM_CYCLES):
        if cycle == RANDOM_CYCLES // 2:
            await bench.reset(rng.randint(1, 3))
        if rng.random() < 0.4:
            taps = random_taps(rng, p)
            qout = rng.randrange(p.BACC)
        swap = rng.random() < 0.08
        swaps += int(swap)
        await bench.step(taps, qout, swap, rng.randrange(p.P))
        if swap:
            await bench.sweep(f"cycle {bench.cycle} after a swap")
    dut._log.info("%d swaps", swaps)
    assert swaps > 10


def cell_parameters(params):
    """dsp_coeff_bank's parameters at the FIR core's mapping, as fir_top sets them."""
    return {"NTAPS": params.N, "BCOEFF": params.BCOEFF, "QW": params.qout_width,
            "QOUT_RST": params.qout_reset, "L": params.L}


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_fir_coeff_bank_sim(set_name):
    # The cell at the core's mapping; the cocotb module reads the core's six parameters.
    params = with_defaults(PARAMETER_SETS[set_name])
    firsim.run_cocotb(
        "dsp_coeff_bank", firsim.unit_sources([]), "test_fir_coeff_bank",
        f"ut2_fir_coeff_bank_{set_name}", cell_parameters(FirParams(**params)),
        seed=set_seed(set_name), extra_env={PARAMS_ENV: json.dumps(params), SET_ENV: set_name})
