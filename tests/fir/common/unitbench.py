"""Helpers shared by the unit tests: parameters and named seeds, the clock, the watchdog and the
pytest entry that builds one unit and runs its cocotb module.

The pytest entry hands the parameter set to the simulation in two environment variables: the HDL
parameters as JSON and the name of the set, which keeps the named seeds distinct per set.
"""

import json
import os
import random
import sys
import zlib
from pathlib import Path

from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import firsim  # noqa: E402
from fir_model import FirParams, to_unsigned  # noqa: E402

PARAMS_ENV = "FIR_UT_PARAMS"
SET_ENV = "FIR_UT_SET"
CLOCK_PERIOD_NS = 10
# Clock-to-output delay of the drivers: stimulus never changes in the time step of an edge.
DRIVE_DELAY_PS = 1000


def with_defaults(overrides):
    """The core's default parameters with `overrides` applied."""
    params = dict(firsim.DEFAULT_PARAMS)
    params.update(overrides)
    return params


def env_params():
    """The HDL parameters of the running simulation, as a dictionary."""
    return json.loads(os.environ[PARAMS_ENV])


def unit_params():
    """The HDL parameters of the running simulation, as FirParams."""
    return FirParams(**env_params())


def named_rng(seed):
    """A random stream for a named seed, different for each parameter set."""
    return random.Random(seed ^ zlib.crc32(os.environ[SET_ENV].encode()))


def set_seed(set_name):
    """The simulator seed of a parameter set, derived from its name."""
    return zlib.crc32(set_name.encode()) & 0x7FFFFFFF


def clog2(value):
    return max(0, (value - 1).bit_length())


def pack_taps(taps, params):
    """N taps as one flat bus, tap 0 in the least significant BCOEFF bits."""
    packed = 0
    for index, tap in enumerate(taps):
        packed |= to_unsigned(tap, params.BCOEFF) << (index * params.BCOEFF)
    return packed


def hold_reset_from_time_zero(dut):
    """Clock and reset low before the first evaluation, so no checker sees the power-up state."""
    dut.clk.value = Immediate(0)
    dut.rst_n.value = Immediate(0)


def start_clock(clk, start_high=True):
    return Clock(clk, CLOCK_PERIOD_NS, unit="ns").start(start_high=start_high)


async def watchdog(clk, max_cycles, name):
    await ClockCycles(clk, max_cycles)
    raise AssertionError(f"{name}: watchdog expired after {max_cycles} cycles")


async def edge_then_settle(clk):
    """Rising edge, then a clock-to-output delay: stimulus never moves in an edge's time step."""
    await RisingEdge(clk)
    await Timer(DRIVE_DELAY_PS, unit="ps")


def run_unit(units, toplevel, test_module, build_prefix, set_name, params, seed=None):
    """Build `toplevel` from `units` with `params` and run `test_module` on it.

    The build lands in build/sim/<build_prefix>_<set_name>; without `seed` the simulator seed is
    derived from the set name.
    """
    if seed is None:
        seed = set_seed(set_name)
    return firsim.run_cocotb(
        toplevel,
        firsim.unit_sources(units),
        test_module,
        f"{build_prefix}_{set_name}",
        params,
        seed=seed,
        extra_env={PARAMS_ENV: json.dumps(params), SET_ENV: set_name},
    )
