"""Helpers shared by the bq unit tests: the unit's sources with its bound checker, the pytest entry
that builds one parameter set, the running set's parameters and named seeds, reset from time
zero, and the drive and sample timing."""

import sys
from pathlib import Path

from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import dspsim  # noqa: E402
from bq_model import DEFAULT_PARAMS, BqParams  # noqa: E402
from dspbench import DRIVE_DELAY_PS, Watchdog, env_params, env_set_name, named_rng, start_clock  # noqa: E402,F401

BLOCK = "bq"
RTL_DIR = dspsim.REPO / "rtl" / BLOCK
CHK_DIR = RTL_DIR / "checkers"
COMMON_DIR = dspsim.REPO / "rtl" / "common"
GENERIC_CHECKERS = [COMMON_DIR / "checkers" / name for name in ("dsp_axis_chk.sv", "dsp_axil_chk.sv")]


def with_defaults(overrides):
    params = dict(DEFAULT_PARAMS)
    params.update(overrides)
    return params


def unit_sources(unit, common=()):
    """The unit's RTL, the common cells it instantiates, the protocol checkers, its checker."""
    files = [RTL_DIR / f"{unit}.v"] + [COMMON_DIR / f"{cell}.v" for cell in common]
    files += GENERIC_CHECKERS + [CHK_DIR / f"{unit}_chk.sv"]
    missing = [str(path) for path in files if not path.is_file()]
    if missing:
        raise FileNotFoundError("missing source or checker: " + ", ".join(missing))
    return files


def run_unit(unit, set_name, overrides, common=(), testcase=None, build_prefix=None):
    """Build `unit` at the named parameter set and run its cocotb module test_<unit> (or only
    the named cocotb tests)."""
    return dspsim.run_param_set(BLOCK, unit, unit_sources(unit, common), f"test_{unit}", set_name,
                                with_defaults(overrides), build_prefix or f"unit_{unit}",
                                testcase=testcase)


def unit_params():
    return BqParams(**env_params())


def set_rng(seed):
    return named_rng(seed, env_set_name())


def hold_reset_from_time_zero(dut, inputs=()):
    """Clock low, rst_n high and the named inputs low before the first evaluation; power_up()
    then lets rst_n fall, so every flop with an asynchronous reset clears on that edge and no
    checker samples the random power-up state."""
    dut.clk.value = Immediate(0)
    dut.rst_n.value = Immediate(1)
    for handle in inputs:
        handle.value = Immediate(0)


async def power_up(dut, inputs=(), reset_cycles=3):
    """Reset from time zero, start the clock, release rst_n after `reset_cycles` edges between
    two edges. Returns when the first edge out of reset has passed."""
    hold_reset_from_time_zero(dut, inputs)
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    start_clock(dut.clk, start_high=False)
    for _ in range(reset_cycles):
        await RisingEdge(dut.clk)
    await Timer(DRIVE_DELAY_PS, unit="ps")
    dut.rst_n.value = 1


async def reset_in_operation(dut, cycles=2):
    """rst_n low between two edges for a few cycles (asynchronous assert), then released."""
    await Timer(DRIVE_DELAY_PS, unit="ps")
    dut.rst_n.value = 0
    for _ in range(cycles):
        await RisingEdge(dut.clk)
    await Timer(DRIVE_DELAY_PS, unit="ps")
    dut.rst_n.value = 1


async def settle_after_edge(dut):
    await RisingEdge(dut.clk)
    await Timer(DRIVE_DELAY_PS, unit="ps")


async def sample_after_edge(dut):
    await RisingEdge(dut.clk)
    await ReadOnly()


def pack(values, width):
    """Flat vector with element i at bits [i*width +: width]."""
    packed = 0
    for index, value in enumerate(values):
        packed |= (value & ((1 << width) - 1)) << (index * width)
    return packed


def unpack(packed, width, count):
    return [(packed >> (index * width)) & ((1 << width) - 1) for index in range(count)]
