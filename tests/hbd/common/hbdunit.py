"""Helpers shared by the hbd unit tests: the block's parameters and derived values as the
specification states them ("Parameters"), the unit's sources with its bound checker, the pytest
entry that builds one parameter set, named seeds, reset from time zero and in operation, the drive
and sample timing, and small integer helpers (packing, two's complement, round and saturate).

The derived values and the arithmetic here are written from the specification, independently of
the RTL, so that the unit tests compute their expected values without the design.
"""

import sys
from pathlib import Path

from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))
import dspsim  # noqa: E402
from dspbench import (  # noqa: E402,F401
    DRIVE_DELAY_PS, Watchdog, edge_then_settle, env_params, env_set_name, named_rng, start_clock,
)

BLOCK = "hbd"
RTL_DIR = dspsim.REPO / "rtl" / BLOCK
CHK_DIR = RTL_DIR / "checkers"
COMMON_DIR = dspsim.REPO / "rtl" / "common"
COMMON_CHK_DIR = COMMON_DIR / "checkers"
COMMON_CHECKER_LIST = COMMON_CHK_DIR / "common_checkers.f"
# Protocol checkers that the bound checkers instantiate; always compiled.
GENERIC_CHECKERS = [COMMON_CHK_DIR / name
                    for name in ("dsp_axis_chk.sv", "dsp_axil_chk.sv", "dsp_skid_ref.sv")]

DEFAULT_PARAMS = {"NT": 23, "BIN": 16, "BCOEFF": 18, "BACC": 40, "BOUT": 16, "L": 3}
# The ragged set: K = 5 unique taps on L = 2 lanes, P = 3 passes, one lane busy in the last.
RAGGED = {"NT": 19, "L": 2}


def clog2(value):
    return max(0, (value - 1).bit_length())


def tree_stages(addends):
    """Adder-tree stages over `addends` inputs, four per group: ceil(log4(addends))."""
    stages, span = 0, 1
    while span < addends:
        span *= 4
        stages += 1
    return stages


class HbdParams:
    """The six block parameters and the derived values of the specification ("Parameters")."""

    def __init__(self, NT, BIN, BCOEFF, BACC, BOUT, L):  # noqa: N803 - HDL parameter names
        self.NT, self.BIN, self.BCOEFF, self.BACC, self.BOUT, self.L = NT, BIN, BCOEFF, BACC, BOUT, L
        self.K = (NT + 1) // 4
        self.P = -(-self.K // L)
        self.R = self.K - (self.P - 1) * L
        self.EVEN_N = 2 * self.K
        self.EW = clog2(self.EVEN_N)
        self.OW = max(1, clog2(self.K))
        self.PW = clog2(self.P) if self.P > 1 else 1
        self.QW = clog2(BACC)
        self.SW = 8 * -(-BIN // 8)
        self.MW = 8 * -(-BOUT // 8)
        self.XW = BIN + 1
        self.PROD_W = BIN + 1 + BCOEFF
        self.NIN = L + 1
        self.T = tree_stages(self.NIN)
        self.LAT_K = 6 + self.T
        self.QOUT_RST = max(0, BIN + BCOEFF - 1 - BOUT)
        self.CENTRE_LOG2 = BCOEFF - 2
        self.CYCLES_PER_OUTPUT = max(2, self.P)

    def as_dict(self):
        return {"NT": self.NT, "BIN": self.BIN, "BCOEFF": self.BCOEFF, "BACC": self.BACC,
                "BOUT": self.BOUT, "L": self.L}

    def tap(self, pass_idx, lane):
        """Unique tap index served by `lane` in `pass_idx`, None where the lane is disabled."""
        k = pass_idx * self.L + lane
        return k if k < self.K else None

    def lane_mask(self, pass_idx):
        """Enabled lanes of a pass: all L, or lanes 0..R-1 in the last pass."""
        lanes = self.R if pass_idx == self.P - 1 else self.L
        return (1 << lanes) - 1

    def describe(self):
        return (f"NT={self.NT} K={self.K} L={self.L} P={self.P} R={self.R} BIN={self.BIN} "
                f"BCOEFF={self.BCOEFF} BACC={self.BACC} BOUT={self.BOUT} T={self.T}")


def with_defaults(overrides):
    params = dict(DEFAULT_PARAMS)
    params.update(overrides)
    return params


def unit_params():
    return HbdParams(**env_params())


def set_rng(seed):
    """A random stream for a named seed, distinct per parameter set."""
    return named_rng(seed, env_set_name())


def listed_common_checkers():
    return dspsim.read_file_list(COMMON_CHECKER_LIST)


def unit_sources(unit, common=()):
    """The unit's RTL, the common cells it instantiates with their bound checkers (those listed
    in the common checker list), the protocol checkers and the unit's bound checker."""
    files = [RTL_DIR / f"{unit}.v"] + [COMMON_DIR / f"{cell}.v" for cell in common]
    files += GENERIC_CHECKERS
    listed = set(listed_common_checkers())
    files += [COMMON_CHK_DIR / f"{cell}_chk.sv" for cell in common
              if COMMON_CHK_DIR / f"{cell}_chk.sv" in listed]
    files += [CHK_DIR / f"{unit}_chk.sv"]
    missing = [str(path) for path in files if not path.is_file()]
    if missing:
        raise FileNotFoundError("missing source or checker: " + ", ".join(missing))
    return files


def run_unit(unit, set_name, overrides, common=(), testcase=None):
    """Build `unit` at the named parameter set (the defaults with `overrides`) and run its cocotb
    module test_<unit>. The build lands in <build>/sim/hbd/unit_<unit>_<set_name>."""
    return dspsim.run_param_set(BLOCK, unit, unit_sources(unit, common), f"test_{unit}", set_name,
                                with_defaults(overrides), f"unit_{unit}", testcase=testcase)


# ----------------------------------------------------------------------------- reset and timing

def hold_reset_from_time_zero(dut, inputs=()):
    """Clock low, rst_n high and the named inputs low before the first evaluation; power_up()
    then lets rst_n fall, so every flop with an asynchronous reset clears on that edge and no
    checker samples the random power-up state."""
    dut.clk.value = Immediate(0)
    if hasattr(dut, "rst_n"):
        dut.rst_n.value = Immediate(1)
    for handle in inputs:
        handle.value = Immediate(0)


async def power_up(dut, inputs=(), reset_cycles=3):
    """Reset from time zero, start the clock, release rst_n a drive delay after the
    `reset_cycles`-th edge. Returns between edges, with rst_n high."""
    hold_reset_from_time_zero(dut, inputs)
    await Timer(1, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    start_clock(dut.clk, start_high=False)
    for _ in range(reset_cycles):
        await RisingEdge(dut.clk)
    await Timer(DRIVE_DELAY_PS, unit="ps")
    dut.rst_n.value = 1


async def sample_after_edge(dut):
    await RisingEdge(dut.clk)
    await ReadOnly()


# ----------------------------------------------------------------------------- integers

def to_unsigned(value, width):
    return value & ((1 << width) - 1)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) & 1 else value


def pack(values, width):
    """Flat vector with element i at bits [i*width +: width] (values may be negative)."""
    packed = 0
    for index, value in enumerate(values):
        packed |= (value & ((1 << width) - 1)) << (index * width)
    return packed


def unpack(packed, width, count, signed=False):
    raw = [(packed >> (index * width)) & ((1 << width) - 1) for index in range(count)]
    return [to_signed(v, width) for v in raw] if signed else raw


def signed_range(width):
    return -(1 << (width - 1)), (1 << (width - 1)) - 1


def round_saturate(total, qout, bout):
    """(y, sat): (total + 2^(qout-1)) >>> qout for qout > 0 (total itself for qout = 0),
    round half up, then saturated to `bout` bits signed; sat tells the value was clamped."""
    shifted = (total + (1 << (qout - 1))) >> qout if qout > 0 else total
    low, high = signed_range(bout)
    if shifted > high:
        return high, True
    if shifted < low:
        return low, True
    return shifted, False
