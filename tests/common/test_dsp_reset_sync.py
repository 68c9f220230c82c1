"""Unit test of dsp_reset_sync against a two-flop model of the reset synchroniser.

The model clears both flops the moment arst_n is low (asynchronous assert) and, on every
rising edge with arst_n high, shifts a one into the first flop and the first into the second,
so rst_n_sync rises on the second rising edge after arst_n rises (the shared cells'
specification, the reset synchroniser).
"""

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.handle import Immediate
from cocotb.triggers import RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))
from cellsim import run_cell  # noqa: E402
from dspbench import Watchdog, start_clock  # noqa: E402

SEED_RANDOM_PULSES = 7101
SEED_GLITCHES = 7102
WATCHDOG_CYCLES = 5000


class ResetSyncModel:
    """Two flops, asynchronous clear, synchronous release."""

    def __init__(self):
        self.first = None
        self.second = None
        self.arst_n = 1

    def set_arst(self, value):
        self.arst_n = value
        if value == 0:
            self.first = 0
            self.second = 0

    def edge(self):
        if self.arst_n == 0:
            return
        self.second = self.first
        self.first = 1

    def output(self):
        """Expected rst_n_sync, None while still random from power-up."""
        return self.second


class Bench:
    def __init__(self, dut, name):
        self.dut = dut
        self.name = name
        self.model = ResetSyncModel()
        self.edges = 0
        # The clock starts low, so that the first rising edge comes after the test has set
        # arst_n; the edges keep their phase relation to the test's timers.
        dut.clk.value = Immediate(0)
        start_clock(dut.clk, start_high=False)
        Watchdog(dut.clk, WATCHDOG_CYCLES, name)

    def check(self, where):
        expected = self.model.output()
        seen = int(self.dut.rst_n_sync.value)
        if expected is not None:
            assert seen == expected, (
                f"{self.name}: {where}, edge {self.edges}: rst_n_sync expected {expected} seen {seen}")

    def set_arst(self, value):
        self.dut.arst_n.value = value
        self.model.set_arst(value)

    async def edge(self):
        """Wait for the next rising edge, update the model, check 1 ns after it."""
        await RisingEdge(self.dut.clk)
        self.model.edge()
        self.edges += 1
        await Timer(1, unit="ns")
        self.check("1 ns after a rising edge")

    async def pulse_between_edges(self, low_ns):
        """Drive arst_n low for low_ns inside the low clock phase; no edge in between."""
        await Timer(4, unit="ns")
        self.set_arst(0)
        await Timer(500, unit="ps")
        self.check("500 ps after arst_n fell, no clock edge")
        await Timer(low_ns * 1000 - 500, unit="ps")
        self.set_arst(1)
        await Timer(500, unit="ps")
        self.check("500 ps after arst_n rose, no clock edge")

    async def reset_and_release(self):
        """Assert arst_n between edges, hold two edges, release and count the two sync edges."""
        await self.pulse_between_edges(2)
        self.set_arst(0)
        await self.edge()
        await self.edge()
        await Timer(2, unit="ns")
        self.set_arst(1)
        await Timer(500, unit="ps")
        self.check("after release, before any edge")
        assert int(self.dut.rst_n_sync.value) == 0, f"{self.name}: released without an edge"
        await self.edge()
        assert int(self.dut.rst_n_sync.value) == 0, (
            f"{self.name}: rst_n_sync rose on the first edge after arst_n rose (expected the second)")
        await self.edge()
        assert int(self.dut.rst_n_sync.value) == 1, (
            f"{self.name}: rst_n_sync still low on the second edge after arst_n rose")


@cocotb.test()
async def test_power_up_random_state(dut):
    """From random flop values, arst_n asserted before the first edge clears the output at once."""
    dut.arst_n.value = 1
    bench = Bench(dut, "power_up_random_state")
    await Timer(3, unit="ns")
    bench.set_arst(0)
    await Timer(500, unit="ps")
    bench.check("500 ps after arst_n fell from power-up, no clock edge")
    assert int(dut.rst_n_sync.value) == 0, "random power-up state not cleared by arst_n"
    await bench.edge()
    await Timer(2, unit="ns")
    bench.set_arst(1)
    await bench.edge()
    await bench.edge()
    assert int(dut.rst_n_sync.value) == 1, "rst_n_sync not 1 two edges after the power-up reset"
    await bench.reset_and_release()
    for _ in range(5):
        await bench.edge()


@cocotb.test()
async def test_async_assert_and_release(dut):
    """Async assert with no clock edge, release after exactly two edges, and a reset mid-way."""
    dut.arst_n.value = 0
    bench = Bench(dut, "async_assert_and_release")
    bench.set_arst(0)
    await Timer(1, unit="ns")
    bench.check("at time 1 ns, arst_n low from time 0")
    assert int(dut.rst_n_sync.value) == 0, "rst_n_sync not low while arst_n low from power-up"
    await bench.edge()
    await Timer(2, unit="ns")
    bench.set_arst(1)
    await bench.edge()
    assert int(dut.rst_n_sync.value) == 0, "rst_n_sync high after one edge"
    await bench.edge()
    assert int(dut.rst_n_sync.value) == 1, "rst_n_sync low after two edges"
    for _ in range(10):
        await bench.edge()
    # reset in the middle of operation: falls at once, between two edges
    await bench.reset_and_release()
    for _ in range(10):
        await bench.edge()


@cocotb.test()
async def test_glitch_during_release(dut):
    """A short arst_n pulse after the first release edge restarts the two-edge count."""
    dut.arst_n.value = 0
    bench = Bench(dut, "glitch_during_release")
    bench.set_arst(0)
    rng = random.Random(SEED_GLITCHES)
    await bench.edge()
    for trial in range(20):
        bench.set_arst(0)
        await bench.edge()
        await Timer(2, unit="ns")
        bench.set_arst(1)
        await bench.edge()  # first flop now 1, output still 0
        assert int(dut.rst_n_sync.value) == 0, f"trial {trial}: high after one edge"
        # glitch inside the low phase of this cycle, between edges
        await bench.pulse_between_edges(rng.choice([1, 2, 3]))
        assert int(dut.rst_n_sync.value) == 0, f"trial {trial}: high after glitch"
        await bench.edge()
        assert int(dut.rst_n_sync.value) == 0, (
            f"trial {trial}: glitch did not restart the count (high one edge after the glitch)")
        await bench.edge()
        assert int(dut.rst_n_sync.value) == 1, f"trial {trial}: low two edges after the glitch"
        for _ in range(rng.randint(1, 4)):
            await bench.edge()
        if trial == 10:
            await bench.reset_and_release()


@cocotb.test()
async def test_random_pulses(dut):
    """Random arst_n activity at random times between edges against the model."""
    dut.arst_n.value = 0
    bench = Bench(dut, "random_pulses")
    bench.set_arst(0)
    rng = random.Random(SEED_RANDOM_PULSES)
    await bench.edge()
    bench.set_arst(1)
    for cycle in range(2000):
        # change arst_n at a random point of this cycle, away from the rising edges
        if rng.random() < 0.25:
            await Timer(rng.randint(2000, 7000), unit="ps")
            bench.set_arst(rng.choice([0, 1]))
            await Timer(500, unit="ps")
            bench.check(f"cycle {cycle}: 500 ps after an arst_n change")
        await bench.edge()
        if cycle == 1000:
            await bench.reset_and_release()


@pytest.mark.parametrize("set_name", ["default"])
def test_dsp_reset_sync_sim(set_name):
    run_cell("dsp_reset_sync", "test_dsp_reset_sync", set_name, {}, seed=7100)
