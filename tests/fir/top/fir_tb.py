"""Top-level testbench library for fir_top.

The shared testbench routines (tests/lib/dsptb.py: clock and reset, the cocotbext-axi bus
models, the port monitor, register access and stream flow) with what is the FIR core's own:
the observation points of its pipeline and commit check, the scoreboard against the bit-true
model, the commit-window check and the cover points.
"""

import json
import os
import random

import dsptb
from dspbench import CLOCK_PERIOD_NS, ToggleCounter, Watchdog, collect_signals  # noqa: F401  (re-exported)
from dsptb import (COVER_COUNTS, RESP_OKAY, RESP_SLVERR, DspTb, StreamEpoch,  # noqa: F401  (re-exported)
                   burst_pause, check_counts, cover, spaced_pause, stall_pause, switch_bounds)
from fir_model import FirFilter, FirParams, tap_abs_sum, to_unsigned

REG_STATUS = 0x000
REG_COMMIT = 0x004
REG_QOUT = 0x008
REG_COEFF_BASE = 0x400
STATUS_BUSY = 0x1
STATUS_REJECTED = 0x2
COMMIT_START = 0x1

READY_RISE_EDGE = 3          # ready outputs rise on the third edge after aresetn rises
STATUS_POLL_LIMIT = 2000     # STATUS reads before a commit that never finishes fails the test
# The STATUS and COMMIT registers, as the shared epoch and testbench classes take them.
COMMIT_REGISTERS = (REG_STATUS, STATUS_BUSY, REG_COMMIT, COMMIT_START)


def params_from_env():
    """The parameter set of this simulation, passed by the pytest entry as JSON."""
    return FirParams(**json.loads(os.environ["FIR_PARAMS"]))


def bound_reachable(params):
    """True if N taps can reach the bound (all taps at -2^(BCOEFF-1) sum to it or more)."""
    return params.N * (1 << (params.BCOEFF - 1)) >= params.sum_bound


def stall_reachable_passes(params):
    """Pass indices at which the engine can freeze under the specification's advance equation.

    advance falls only in the cycle a result enters the round stage with the output buffer
    full (edge a+P+4+T for the output whose pass 0 issued at a+1). The next output issues its
    pass 0 at a+P+1 at the earliest, so it can be frozen at pass 3+T at most.
    """
    return list(range(min(params.P, 4 + params.tree_stages)))


def required_cover_points(params):
    reachable = stall_reachable_passes(params)
    names = [f"stall at pass {index}" for index in reachable]
    if params.R < params.L and params.P - 1 in reachable:
        names.append("ragged pass stalled")
    names += ["swap while m_axis stalled", "reset while streaming"]
    if bound_reachable(params):
        names += ["accept at bound", "reject at bound+1"]
    return names


def taps_with_abs_sum(params, total, rng):
    """A tap set whose sum of |b_i| is exactly `total` (full-scale taps first, random signs)."""
    full_scale = 1 << (params.BCOEFF - 1)
    assert 0 <= total <= params.N * full_scale, f"sum {total} not reachable with N = {params.N}"
    taps = []
    remaining = total
    for _ in range(params.N):
        magnitude = min(remaining, full_scale)
        remaining -= magnitude
        if magnitude == full_scale:
            taps.append(-magnitude)   # +2^(BCOEFF-1) is not representable
        else:
            taps.append(magnitude if rng.random() < 0.5 else -magnitude)
    rng.shuffle(taps)
    assert tap_abs_sum(taps) == total
    return taps


def random_taps(params, rng, fraction=0.9):
    """Random taps whose |b| sum stays below `fraction` of the bound."""
    full_scale = 1 << (params.BCOEFF - 1)
    limit = min(full_scale - 1, int(fraction * (params.sum_bound - 1)) // params.N)
    limit = max(limit, 1)
    return [rng.randint(-limit, limit) for _ in range(params.N)]


def random_samples(params, rng, count):
    low = -(1 << (params.BIN - 1))
    high = (1 << (params.BIN - 1)) - 1
    return [rng.randint(low, high) for _ in range(count)]


class Epoch(StreamEpoch):
    """Everything the ports showed between two resets; the commit window starts at the COMMIT
    write's B handshake."""

    REG_STATUS, STATUS_BUSY, REG_COMMIT, COMMIT_START = COMMIT_REGISTERS


class PortMonitor(dsptb.PortMonitor):
    """The shared port monitor, with the engine's advance and issued pass and the swap strobe."""

    TRACK_COMMIT_STALL = True

    def __init__(self, tb):
        super().__init__(tb)
        self.stall_cycles = [0] * self.params.P
        self.advance_low_cycles = 0
        self.swap_count = 0
        self.stream_ctl = self.dut.u_stream_ctl
        self.swap_strobe = self.dut.cc_swap   # the commit check's swap, as fir_top wires it

    def make_epoch(self, start_edge):
        return Epoch(start_edge)

    def sample_points(self, sample):
        sample["advance"] = int(self.stream_ctl.ctl_advance.value)
        sample["valid_s1"] = int(self.stream_ctl.ctl_valid_s1.value)
        sample["pass_s1"] = int(self.stream_ctl.ctl_pass_idx_s1.value)
        sample["swap"] = int(self.swap_strobe.value)

    def apply_points(self, sample, edge):
        params = self.params
        if not sample["advance"]:
            self.advance_low_cycles += 1
            if sample["valid_s1"]:
                pass_index = sample["pass_s1"]
                assert pass_index < params.P, f"edge {edge}: issued pass index {pass_index} >= P"
                self.stall_cycles[pass_index] += 1
                cover(f"stall at pass {pass_index}")
                if pass_index == params.P - 1 and params.R < params.L:
                    cover("ragged pass stalled")
            self.track_commit_stall(sample)
        if sample["swap"]:
            self.epoch.swap_edges.append(edge)
            self.swap_count += 1
            self.track_commit_swap()


def decode_output(params, word, index):
    """The signed BOUT-bit output of one m_axis word; the pad bits must be its sign extension."""
    return dsptb.decode_output(word, params.BOUT, params.m_width, index)


def expected_outputs(params, samples, taps, qout):
    return FirFilter(params, taps, qout).filter(samples)


def check_outputs(params, epoch, taps, qout, complete=True, label="stream"):
    """Every output of the epoch equals the model with one bank; counts match if complete."""
    outputs = [decode_output(params, word, index) for index, word in enumerate(epoch.words)]
    check_counts(len(outputs), len(epoch.samples), complete, label)
    expected = expected_outputs(params, epoch.samples, taps, qout)
    for index, value in enumerate(outputs):
        assert value == expected[index], (
            f"{label}: output {index} is {value}, model {expected[index]} "
            f"(input {epoch.samples[index]}, m_axis edge {epoch.m_edges[index]})")
    return outputs


def check_switch(params, epoch, bank_old, bank_new, c_w, c_r, complete=True, label="switch"):
    """Outputs use the old bank, then the new one, from one switch index s in [c_w-2, c_r]."""
    outputs = [decode_output(params, word, index) for index, word in enumerate(epoch.words)]
    check_counts(len(outputs), len(epoch.samples), complete, label)
    old = expected_outputs(params, epoch.samples, *bank_old)
    new = expected_outputs(params, epoch.samples, *bank_new)
    prefix_old, suffix_new = switch_bounds(outputs, old, new, label, "bank")
    low = max(suffix_new, c_w - 2)
    high = min(prefix_old, c_r)
    assert low <= high, (
        f"{label}: switch index in [{suffix_new}, {prefix_old}] outside the window "
        f"[c_w-2, c_r] = [{c_w - 2}, {c_r}]")
    return low, high


class FirTb(DspTb):
    """One fir_top instance: the shared testbench with the FIR core's register routines."""

    REG_STATUS, STATUS_BUSY, REG_COMMIT, COMMIT_START = COMMIT_REGISTERS
    STATUS_POLL_LIMIT = STATUS_POLL_LIMIT

    def __init__(self, dut, seed, watchdog_cycles, name, axil_master=True):
        params = params_from_env()
        super().__init__(dut, params, random.Random(seed), watchdog_cycles, name, params.BIN,
                         params.s_width, axil_master)

    def make_monitor(self):
        return PortMonitor(self)

    def advance_handle(self):
        return self.dut.u_stream_ctl.ctl_advance

    async def program(self, taps, qout):
        """Write the shadow bank: every tap, then QOUT."""
        for index, tap in enumerate(taps):
            await self.write_ok(REG_COEFF_BASE + 4 * index, tap)
        await self.write_ok(REG_QOUT, qout)

    async def load_bank(self, taps, qout, expect_accept=True):
        """Program, commit and wait; check REJECTED against the expectation."""
        await self.program(taps, qout)
        swaps_before = self.monitor.swap_count
        await self.commit()
        status = await self.wait_not_busy()
        rejected = bool(status & STATUS_REJECTED)
        assert rejected != expect_accept, (
            f"commit of a set with sum|b| = {tap_abs_sum(taps)} (bound {self.params.sum_bound}): "
            f"STATUS 0x{status:x}, expected {'accept' if expect_accept else 'reject'}")
        swaps = self.monitor.swap_count - swaps_before
        assert swaps == (1 if expect_accept else 0), f"{swaps} swaps seen for one commit"
        return status

    async def read_registers(self):
        """(STATUS, QOUT, [COEFF images]) as read over AXI4-Lite."""
        status = await self.read_ok(REG_STATUS)
        qout = await self.read_ok(REG_QOUT)
        images = [await self.read_ok(REG_COEFF_BASE + 4 * index) for index in range(self.params.N)]
        return status, qout, images

    async def check_registers(self, taps, qout, status=None):
        """Shadow taps read sign-extended to 32 bits, QOUT and optionally STATUS as expected."""
        read_status, read_qout, images = await self.read_registers()
        if status is not None:
            assert read_status == status, f"STATUS 0x{read_status:x}, expected 0x{status:x}"
        assert read_qout == qout, f"QOUT {read_qout}, expected {qout}"
        for index, (image, tap) in enumerate(zip(images, taps)):
            assert image == to_unsigned(tap, 32), (
                f"COEFF[{index}] reads 0x{image:08x}, expected {tap} sign-extended (0x{to_unsigned(tap, 32):08x})")

    async def check_reset_registers(self):
        await self.check_registers([0] * self.params.N, self.params.qout_reset, status=0)
