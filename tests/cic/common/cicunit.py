"""Helpers shared by the CIC unit tests: parameters and named seeds of the running set, reset
from time zero, the clock, the drive timing and a cycle-by-cycle bench loop."""

import sys
from pathlib import Path

from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))
from cicsim import env_params, env_set_name  # noqa: E402,F401
from dspbench import DRIVE_DELAY_PS, Watchdog, named_rng, start_clock  # noqa: E402,F401


def set_rng(seed):
    """The random stream of a named seed for the running parameter set."""
    return named_rng(seed, env_set_name())


def hold_reset_from_time_zero(dut, inputs=()):
    """Clock, reset and the named inputs low before the first evaluation: no checker sees the
    random power-up state at a clock edge."""
    dut.clk.value = Immediate(0)
    dut.rst_n.value = Immediate(0)
    for handle in inputs:
        handle.value = Immediate(0)


async def settle_after_edge(dut):
    """Rising edge, then the drivers' clock-to-output delay."""
    await RisingEdge(dut.clk)
    await Timer(DRIVE_DELAY_PS, unit="ps")


async def sample_after_edge(dut):
    """Rising edge, then ReadOnly: the values the edge produced."""
    await RisingEdge(dut.clk)
    await ReadOnly()


def value(handle):
    return int(handle.value)
