"""Helpers shared by the lattice unit tests: start from random register values with the clock
and reset low before the first evaluation, an asynchronous reset in operation, packing of
per-engine and per-stage vectors, and the unit's parameters."""

from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from dspbench import CLOCK_PERIOD_NS, DRIVE_DELAY_PS, Watchdog, start_clock  # noqa: F401
from latsim import env_params, rng_for  # noqa: F401
from lat_model import LatParams


def hold_reset_from_time_zero(dut):
    """Clock and reset low before the first evaluation, so no checker sees the power-up state."""
    dut.clk.value = Immediate(0)
    dut.rst_n.value = Immediate(0)


async def start_unit(dut, inputs):
    """Reset from time zero with `inputs` (name -> value) driven, clock on, release after 3 edges.

    Returns the unit's parameters (LatParams).
    """
    hold_reset_from_time_zero(dut)
    for name, value in inputs.items():
        getattr(dut, name).value = Immediate(value)
    start_clock(dut.clk, start_high=False)
    for _ in range(3):
        await RisingEdge(dut.clk)
    await Timer(DRIVE_DELAY_PS, unit="ps")
    dut.rst_n.value = 1
    values = env_params()
    return LatParams(**{name: values[name] for name in LatParams.NAMES})


async def settle():
    """The drive point of a cycle: a clock-to-output delay after the edge."""
    await Timer(DRIVE_DELAY_PS, unit="ps")


async def next_cycle(dut):
    await RisingEdge(dut.clk)
    await settle()


async def pulse_reset(dut, rng, cycles=None):
    """Assert rst_n between edges (asynchronously), hold it for a few edges, release after an edge."""
    await Timer(rng.randint(1, CLOCK_PERIOD_NS * 1000 // 2 - DRIVE_DELAY_PS), unit="ps")
    dut.rst_n.value = 0
    for _ in range(cycles or rng.randint(1, 3)):
        await RisingEdge(dut.clk)
    await settle()
    dut.rst_n.value = 1


def pack(values, width):
    """Flat vector, element i at bits [i*width +: width]."""
    packed = 0
    for index, value in enumerate(values):
        packed |= (int(value) & ((1 << width) - 1)) << (index * width)
    return packed


def unpack(packed, width, count):
    return [(int(packed) >> (index * width)) & ((1 << width) - 1) for index in range(count)]


def stage_index_width(params):
    """JW = max(1, ceil(log2 S))."""
    return max(1, (params.S - 1).bit_length())


async def read_only():
    await ReadOnly()
