"""Testbench helpers shared by every block: named seeds, the parameter set of the running
simulation, clock, cycle watchdog, drive timing and the idle-toggle counter.

Block-specific testbenches import from here instead of keeping their own copies.
"""

import json
import os
import random
import zlib

import cocotb
from cocotb.clock import Clock
from cocotb.handle import ArrayObject, HierarchyArrayObject, HierarchyObject, ValueObjectBase
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge, Timer

CLOCK_PERIOD_NS = 10
# Clock-to-output delay of the drivers: stimulus never changes in the time step of an edge.
DRIVE_DELAY_PS = 1000
CLOCK_SIGNAL_NAMES = ("aclk", "clk")


def named_rng(seed, set_name=""):
    """A random stream for a named seed, different for each parameter set name."""
    return random.Random(seed ^ zlib.crc32(set_name.encode()))


def set_seed(set_name):
    """The simulator seed of a parameter set, derived from its name."""
    return zlib.crc32(set_name.encode()) & 0x7FFFFFFF


def start_clock(clk, start_high=True):
    return Clock(clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=start_high)


async def edge_then_settle(clk):
    """Rising edge, then a clock-to-output delay: stimulus never moves in an edge's time step."""
    await RisingEdge(clk)
    await Timer(DRIVE_DELAY_PS, unit="ps")


class Watchdog:
    """Fails the running test once `cycles` clock cycles have passed; a hang is a failure."""

    def __init__(self, clock, cycles, name):
        self.task = cocotb.start_soon(self._run(clock, cycles, name))

    @staticmethod
    async def _run(clock, cycles, name):
        await ClockCycles(clock, cycles)
        raise AssertionError(f"watchdog: {name} exceeded {cycles} cycles")

    def cancel(self):
        self.task.cancel()


def collect_signals(root):
    """Every value handle below `root` (array elements included), except clocks and checkers."""
    found = []
    stack = [(root, root._name)]
    while stack:
        handle, path = stack.pop()
        for child in handle:
            name = child._name
            full_name = f"{path}.{name}"
            if isinstance(child, (HierarchyObject, HierarchyArrayObject)):
                if "chk" not in name:
                    stack.append((child, full_name))
            elif isinstance(child, ArrayObject):
                stack.append((child, full_name))
            elif isinstance(child, ValueObjectBase):
                if name not in CLOCK_SIGNAL_NAMES:
                    found.append((full_name, child))
    return found


class ToggleCounter:
    """Counts value changes of a list of handles, sampled once per cycle in ReadOnly."""

    def __init__(self, signals):
        self.signals = signals
        self.toggles = {}

    async def count(self, clock, cycles):
        previous = [str(handle.value) for _, handle in self.signals]
        for _ in range(cycles):
            await RisingEdge(clock)
            await ReadOnly()
            for index, (name, handle) in enumerate(self.signals):
                value = str(handle.value)
                if value != previous[index]:
                    self.toggles[name] = self.toggles.get(name, 0) + 1
                    previous[index] = value
        return sum(self.toggles.values())


def env_params():
    """The HDL parameters of the running simulation (set by dspsim.run_param_set)."""
    return json.loads(os.environ["DSP_PARAMS"])


def env_set_name():
    """The name of the running simulation's parameter set (set by dspsim.run_param_set)."""
    return os.environ["DSP_SET"]
