"""Unit test of dsp_skid_buf against a two-entry FIFO model, checked every cycle.

The model follows the shared cells' specification (the skid buffer): in_ready while fewer than
two entries are held, out_valid while at least one is, out_data the oldest entry, all from
flops, and out_data stable while out_valid is high and out_ready low. The upstream driver
obeys the AXI4-Stream rules (valid and data held until the handshake).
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
from dspbench import Watchdog, edge_then_settle, env_params, start_clock  # noqa: E402

WATCHDOG_CYCLES = 20000
DEPTH = 2

# Named seeds of the random cases: (seed, probability of offering a beat, of out_ready).
RANDOM_PROFILES = {
    "balanced": (8101, 0.5, 0.5),
    "slow_sink": (8102, 0.9, 0.2),
    "slow_source": (8103, 0.2, 0.9),
    "bursty": (8104, 0.7, 0.7),
}


class SkidModel:
    """Two-entry FIFO with a registered ready."""

    def __init__(self, width):
        self.mask = (1 << width) - 1
        self.reset()

    def reset(self):
        """Empty; in_ready in the first cycle after release is left to test_reset_ready."""
        self.entries = []
        self.ready = None

    def outputs(self):
        return {
            "in_ready": self.ready,
            "out_valid": int(len(self.entries) > 0),
            "out_data": self.entries[0] if self.entries else None,
        }

    def step(self, in_valid, in_data, out_ready):
        """One rising edge out of reset; returns (pushed, popped value or None)."""
        popped = None
        push = bool(in_valid and self.ready)
        if out_ready and self.entries:
            popped = self.entries.pop(0)
        if push:
            self.entries.append(in_data & self.mask)
        assert len(self.entries) <= DEPTH
        self.ready = int(len(self.entries) < DEPTH)
        return push, popped


class Bench:
    def __init__(self, dut, name, seed):
        self.dut = dut
        self.name = name
        self.params = env_params()
        self.width = self.params["WIDTH"]
        self.rng = random.Random(seed)
        self.model = SkidModel(self.width)
        self.cycle = 0
        self.in_valid = 0
        self.in_data = 0
        self.sent = []
        self.received = []
        self.prev_out = None
        self.stats = {"push": 0, "pop": 0, "push_and_pop": 0, "full": 0, "stalled_valid": 0}
        dut.rst_n.value = 0
        dut.in_valid.value = 0
        dut.in_data.value = 0
        dut.out_ready.value = 0
        start_clock(dut.clk)
        Watchdog(dut.clk, WATCHDOG_CYCLES, name)

    def observe(self):
        return {
            "in_ready": int(self.dut.in_ready.value),
            "out_valid": int(self.dut.out_valid.value),
            "out_data": int(self.dut.out_data.value),
        }

    def compare(self, seen, where):
        expected = self.model.outputs()
        for field, value in expected.items():
            if value is not None and seen[field] != value:
                raise AssertionError(
                    f"{self.name}: cycle {self.cycle} ({where}): {field} expected {value:#x} "
                    f"seen {seen[field]:#x}; model entries {self.model.entries}")

    async def reset(self, cycles):
        """Assert rst_n between edges (async), hold `cycles` edges, release after an edge."""
        await Timer(3, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        seen = self.observe()
        assert seen["out_valid"] == 0, (
            f"{self.name}: cycle {self.cycle}: out_valid {seen['out_valid']} 1 ns after an "
            "asynchronous reset, expected 0 without a clock edge")
        self.model.reset()
        self.in_valid = 0
        self.dut.in_valid.value = 0
        self.sent = []
        self.received = []
        self.prev_out = None
        for _ in range(cycles):
            await edge_then_settle(self.dut.clk)
            self.cycle += 1
            await ReadOnly()
            assert int(self.dut.out_valid.value) == 0, f"{self.name}: out_valid high in reset"
        await edge_then_settle(self.dut.clk)
        self.cycle += 1
        self.dut.rst_n.value = 1

    async def run_cycle(self, offer, out_ready):
        """Drive one cycle (we are just after an edge), check at ReadOnly, take the edge."""
        if not self.in_valid and offer:
            self.in_valid = 1
            self.in_data = self.rng.getrandbits(self.width)
        before_inputs = self.observe()
        self.dut.in_valid.value = self.in_valid
        self.dut.in_data.value = self.in_data
        self.dut.out_ready.value = out_ready
        await ReadOnly()
        seen = self.observe()
        self.compare(seen, "before edge")
        assert seen == before_inputs, (
            f"{self.name}: cycle {self.cycle}: outputs followed the inputs without a clock edge "
            f"(they must come from flops): {before_inputs} -> {seen}")
        if self.prev_out is not None and self.prev_out["out_valid"] and not self.prev_out["ready"]:
            assert seen["out_valid"] == 1 and seen["out_data"] == self.prev_out["out_data"], (
                f"{self.name}: cycle {self.cycle}: output changed while stalled: was "
                f"{self.prev_out['out_data']:#x}, now valid {seen['out_valid']} data {seen['out_data']:#x}")
        self.prev_out = dict(seen, ready=out_ready)
        await edge_then_settle(self.dut.clk)
        self.cycle += 1
        pushed, popped = self.model.step(self.in_valid, self.in_data, out_ready)
        if pushed:
            self.sent.append(self.in_data & self.model.mask)
            self.in_valid = 0
            self.stats["push"] += 1
        if popped is not None:
            self.received.append(popped)
            self.stats["pop"] += 1
        if pushed and popped is not None:
            self.stats["push_and_pop"] += 1
        if len(self.model.entries) == DEPTH:
            self.stats["full"] += 1
        if seen["out_valid"] and not out_ready:
            self.stats["stalled_valid"] += 1

    async def start(self):
        await Timer(1, unit="ns")
        assert int(self.dut.out_valid.value) == 0, "out_valid high with rst_n low from time 0"
        for _ in range(3):
            await edge_then_settle(self.dut.clk)
            self.cycle += 1
        self.dut.rst_n.value = 1

    async def drain(self):
        for _ in range(6):
            await self.run_cycle(False, 1)
        assert not self.model.entries, f"{self.name}: model not drained"

    def check_order(self):
        assert self.received == self.sent[:len(self.received)], (
            f"{self.name}: order/loss/duplication: sent {self.sent[:20]} received {self.received[:20]}")


@cocotb.test()
async def test_reset_ready(dut):
    """in_ready and out_valid are low while rst_n is low; in_ready rises on the first edge after."""
    bench = Bench(dut, "reset_ready", 8100)
    await Timer(1, unit="ns")
    for _ in range(3):
        await ReadOnly()
        assert int(dut.in_ready.value) == 0, (
            f"cycle {bench.cycle}: in_ready high during reset (s_axis_tready must stay low until "
            "the first edge after the internal reset releases)")
        assert int(dut.out_valid.value) == 0, f"cycle {bench.cycle}: out_valid high during reset"
        await edge_then_settle(dut.clk)
        bench.cycle += 1
    dut.rst_n.value = 1
    await ReadOnly()
    assert int(dut.in_ready.value) == 0, "in_ready rose without a clock edge after reset release"
    await edge_then_settle(dut.clk)
    await ReadOnly()
    assert int(dut.in_ready.value) == 1, "in_ready not high on the first edge after reset release"
    await edge_then_settle(dut.clk)
    bench.model.ready = 1
    for _ in range(20):
        await bench.run_cycle(bench.rng.random() < 0.5, bench.rng.randint(0, 1))
    await bench.reset(2)
    bench.model.reset()
    await ReadOnly()
    assert int(dut.in_ready.value) == 0, "in_ready high right after a mid-operation reset release"
    await edge_then_settle(dut.clk)
    bench.cycle += 1
    bench.model.ready = 1
    for _ in range(20):
        await bench.run_cycle(bench.rng.random() < 0.5, bench.rng.randint(0, 1))
    bench.check_order()


@cocotb.test()
async def test_fill_and_drain(dut):
    """Directed: fill with out_ready low (third beat refused), hold, drain in order."""
    bench = Bench(dut, "fill_and_drain", 8105)
    await bench.start()
    await bench.run_cycle(False, 0)  # first cycle after release: ready still from reset
    for round_index in range(4):
        for _ in range(5):
            await bench.run_cycle(True, 0)
        assert len(bench.model.entries) == DEPTH and bench.in_valid == 1, "fill did not stop at two"
        for _ in range(4):
            await bench.run_cycle(False, 1)
        bench.check_order()
        if round_index == 1:
            await bench.reset(2)
            await bench.run_cycle(False, 0)
    await bench.drain()
    bench.check_order()
    assert bench.received == bench.sent, "beats lost"


@cocotb.test()
async def test_full_throughput(dut):
    """One push and one pop every cycle, sustained, with no bubble."""
    bench = Bench(dut, "full_throughput", 8106)
    await bench.start()
    await bench.run_cycle(False, 1)
    for phase in range(2):
        await bench.run_cycle(True, 1)
        before = dict(bench.stats)
        cycles = 300
        for _ in range(cycles):
            await bench.run_cycle(True, 1)
        assert bench.stats["push_and_pop"] - before["push_and_pop"] == cycles, (
            f"phase {phase}: only {bench.stats['push_and_pop'] - before['push_and_pop']} of {cycles} "
            "cycles pushed and popped")
        bench.check_order()
        if phase == 0:
            await bench.reset(3)
            await bench.run_cycle(False, 1)
    await bench.drain()
    bench.check_order()
    assert bench.received == bench.sent, "beats lost"


@cocotb.test()
async def test_random_traffic(dut):
    """Random valid/ready on fixed named seeds, a reset in the middle of each profile."""
    first = True
    for profile, (seed, offer_prob, ready_prob) in RANDOM_PROFILES.items():
        if first:
            bench = Bench(dut, f"random_{profile}", seed)
            await bench.start()
            first = False
        else:
            bench.name = f"random_{profile}"
            bench.rng = random.Random(seed)
            bench.stats = dict.fromkeys(bench.stats, 0)
        await bench.run_cycle(False, 0)
        for cycle in range(1500):
            await bench.run_cycle(bench.rng.random() < offer_prob, int(bench.rng.random() < ready_prob))
            if cycle == 700:
                bench.check_order()
                await bench.reset(bench.rng.randint(1, 3))
                await bench.run_cycle(False, 0)
        await bench.drain()
        bench.check_order()
        assert bench.received == bench.sent, f"{profile}: beats lost"
        for name, count in bench.stats.items():
            assert count > 0, f"{profile}: cover point {name} never hit"
        dut._log.info("profile %s covers %s", profile, bench.stats)


@pytest.mark.parametrize("width", [8, 13])
def test_dsp_skid_buf_sim(width):
    run_cell("dsp_skid_buf", "test_dsp_skid_buf", f"w{width}", {"WIDTH": width}, seed=8100 + width)
