"""Top-level self-checking tests of hbd_top, and the pytest entry that runs them per parameter set.

Every output is compared bit for bit with the model; the tests also measure the cycles per
output and the latency, check the swap point against the port-event window, count idle toggles,
watch the lanes of the ragged pass, measure the SQNR against scipy's lfilter followed by
decimation, and count the test plan's cover points.
"""

import math
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import RisingEdge
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import dspsim  # noqa: E402
from dsptb import check_idle_toggles, cover_summary, rewrite_assertions_only  # noqa: E402
from hbd_model import (  # noqa: E402
    COMMIT_START, REG_COMMIT, REG_QOUT, REG_STATUS, STATUS_BUSY, STATUS_REJECTED, STATUS_SAT, commit_check,
    design_halfband_remez, expand_taps_int, quantize_halfband)
from hbd_tb import (  # noqa: E402
    COVER_COUNTS, RESP_OKAY, RESP_SLVERR, HbdTb, LaneHoldWatch, ToggleCounter,
    bound_reachable, burst_pause, check_epoch, coeff_addr, collect_signals, cover,
    largest_accepted_sum, loud_taps, outputs_for, params_from_env, positive_taps_with_sum,
    random_qout, random_samples, random_taps, required_cover_points, spaced_pause, stall_pause,
    stall_reachable_passes)

# Named fixed seeds, one per test.
SEED_PROGRAM_STREAM = 0x4BD0001
SEED_THROUGHPUT = 0x4BD0002
SEED_STALLS = 0x4BD0003
SEED_PHASE = 0x4BD0004
SEED_RESET = 0x4BD0005
SEED_COMMIT_STREAMING = 0x4BD0006
SEED_COMMIT_STALLED = 0x4BD0007
SEED_BOUND = 0x4BD0008
SEED_FULL_SCALE = 0x4BD0009
SEED_ERRORS = 0x4BD000A
SEED_CHANNEL_ORDER = 0x4BD000B
SEED_LANES = 0x4BD000C
SEED_IDLE_TOGGLES = 0x4BD000D
SEED_SQNR = 0x4BD000E

SQNR_SAMPLES = 2400
SQNR_TOLERANCE_DB = 1.0
HALFBAND_PASSBAND_EDGE = 0.2     # cycles per sample at the input rate (fs = 1)
IDLE_CYCLES = 200
MEASUREMENTS = {}

# Datapath registers the specification names; the idle-toggle walk must find every one and see
# every one move while samples flow.
DATAPATH_REGISTERS = ["sbuf_even_mem", "sbuf_odd_mem", "lane_x_s2", "lane_c_s2", "lane_prod_s3",
                      "lane_acc_s4", "fa_centre_s2", "fa_centre_s3", "fa_centre_s4"]


def log(dut, text):
    dut._log.info(text)


def record(name, value):
    MEASUREMENTS[name] = value


def gaps(edges):
    return [b - a for a, b in zip(edges, edges[1:])]


def closest_then_spaced(rng, spacing, beats, extra):
    """Pause generator for s_axis: `beats` beats at exactly one every `spacing` cycles, then at
    least that spacing with up to `extra` random cycles more."""
    for _ in range(beats):
        yield False
        for _ in range(spacing - 1):
            yield True
    yield from spaced_pause(rng, spacing, extra)


def alternating(params, count, low_first):
    """Full-scale alternating input: -2^(BIN-1) and 2^(BIN-1)-1, starting with the low one or not."""
    first, second = (params.in_min, params.in_max) if low_first else (params.in_max, params.in_min)
    return [first if index % 2 == 0 else second for index in range(count)]


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_program_and_stream(dut):
    """Program taps and Qout, commit, read back, stream with random gaps and backpressure;
    counts ceil(inputs/2); reset in the middle of a stream."""
    tb = HbdTb(dut, SEED_PROGRAM_STREAM, 150000, "test_program_and_stream")
    params, rng = tb.params, tb.rng
    await tb.reset()
    await tb.check_reset_registers()
    for round_index in range(2):
        taps = random_taps(params, rng)
        qout = params.qout_reset if round_index == 0 else rng.randint(0, params.BACC - 1)
        await tb.program(taps, qout)
        await tb.check_shadow()
        await tb.load_bank(taps, qout, program=False)
        await tb.check_shadow()
        await tb.check_status_idle()
        tb.set_random_flow(source_busy=0.3, sink_busy=0.3)
        count = 150 + round_index     # round 1 ends on an odd sample, which makes no output
        await tb.stream(random_samples(params, rng, count), f"round {round_index}")
        await tb.check_status_idle()
        if round_index == 0:
            tb.send(random_samples(params, rng, 100))
            await tb.wait_accepted(tb.accepted() + 41, 5000)
            old = await tb.reset()
            check_epoch(old, complete=False, label="before the reset")
            await tb.check_reset_registers()


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_throughput_latency(dut):
    """One output every max(2, P) cycles at full load (one input a cycle for P <= 2); latency
    P + 6 + T from the even sample's s_axis handshake with the engine idle."""
    tb = HbdTb(dut, SEED_THROUGHPUT, 80000, "test_throughput_latency")
    params, rng = tb.params, tb.rng
    cpo = params.cycles_per_output
    await tb.reset()
    taps = random_taps(params, rng)
    await tb.load_bank(taps, params.qout_reset)

    tb.set_full_rate()
    await tb.stream(random_samples(params, rng, 64), "full rate")
    epoch = tb.epoch
    steady = 4
    out_gaps = gaps(epoch.m_edges)[steady:]
    pair_gaps = [epoch.s_edges[i + 2] - epoch.s_edges[i] for i in range(2 * steady, len(epoch.s_edges) - 2, 2)]
    log(dut, f"full rate: output gaps {sorted(set(out_gaps))}, even-sample gaps {sorted(set(pair_gaps))}, "
        f"max(2, P) = {cpo}")
    record("cycles_per_output", sorted(set(out_gaps)))
    assert all(gap == cpo for gap in out_gaps), (
        f"cycles between outputs at full load {out_gaps}, expected max(2, P) = {cpo} every time")
    assert all(gap == cpo for gap in pair_gaps), (
        f"cycles between accepted even samples at full load {pair_gaps}, expected {cpo}")
    if params.P <= 2:
        in_gaps = gaps(epoch.s_edges)
        record("input_gaps_full_rate", sorted(set(in_gaps)))
        assert all(gap == 1 for gap in in_gaps), f"input gaps at full rate {in_gaps}: not one sample a cycle"
        latencies = [m - epoch.s_edges[2 * index] for index, m in enumerate(epoch.m_edges)]
        assert all(latency == params.latency for latency in latencies), (
            f"latencies at full rate {latencies}, expected P + 6 + T = {params.latency}")

    # Reset in the middle of a full-rate stream, then the latency with the engine idle.
    tb.send(random_samples(params, rng, 40))
    await tb.wait_accepted(tb.accepted() + 11, 2000)
    await tb.reset()
    await tb.load_bank(taps, params.qout_reset)
    spacing = math.ceil(cpo / 2)
    tb.set_full_rate()
    tb.source.set_pause_generator(closest_then_spaced(rng, spacing, 12, 2))
    await tb.stream(random_samples(params, rng, 48), "spaced")
    epoch = tb.epoch
    even_spacing = [epoch.s_edges[i + 2] - epoch.s_edges[i] for i in range(0, len(epoch.s_edges) - 2, 2)]
    assert min(even_spacing) >= cpo, f"testbench spacing of even samples {even_spacing} below {cpo}"
    assert even_spacing[0] == 2 * spacing, f"even samples not at the closest spacing first: {even_spacing}"
    latencies = [m - epoch.s_edges[2 * index] for index, m in enumerate(epoch.m_edges)]
    log(dut, f"latency {sorted(set(latencies))} edges, expected P + 6 + T = {params.latency}")
    record("latency", sorted(set(latencies)))
    assert all(latency == params.latency for latency in latencies), (
        f"latencies {latencies}, expected P + 6 + T = {params.latency} for every output")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_stall_every_pass(dut):
    """m_axis stalls that freeze the issue stage at every reachable pass index (the ragged last
    pass included), never at another; random stalls and gaps; reset while frozen."""
    tb = HbdTb(dut, SEED_STALLS, 300000, "test_stall_every_pass")
    params, rng = tb.params, tb.rng
    cpo = params.cycles_per_output
    await tb.reset()
    await tb.load_bank(random_taps(params, rng), params.qout_reset)
    # Directed sweep: with m_axis held, six samples (three outputs) fill the output buffer and
    # the round stage; six more sent `delay` cycles later are at a pass that moves with the
    # delay when the engine freezes.
    tb.set_full_rate()
    reachable = stall_reachable_passes(params)
    delay = 0
    delay_limit = 3 * (cpo + params.latency) + 8
    while any(tb.monitor.stall_cycles[index] == 0 for index in reachable) and delay < delay_limit:
        tb.hold_m_axis(True)
        start = tb.accepted()
        tb.send(random_samples(params, rng, 6))
        await tb.wait_accepted(start + 6, 200)
        await tb.cycles(delay)
        tb.send(random_samples(params, rng, 6))
        await tb.cycles(2 * (3 * cpo + params.latency) + 8)
        tb.hold_m_axis(False)
        await tb.drain()
        delay += 1
    log(dut, f"directed sweep: stall cycles per pass index {tb.monitor.stall_cycles} after {delay} delays")
    check_epoch(tb.epoch, label="directed sweep")
    # Random source gaps and long random m_axis stalls on top.
    tb.sink.set_pause_generator(stall_pause(rng, cpo, 3 * cpo + params.latency + 4, cpo + 1))
    tb.source.set_pause_generator(burst_pause(rng, 0.4, params.P + 1))
    for _ in range(3):
        tb.send(random_samples(params, rng, 40))
        await tb.wait_accepted(tb.accepted() + 40, 40 * 20 * (cpo + params.latency))
    await tb.drain()
    check_epoch(tb.epoch, label="stalls")
    record("stall_cycles_per_pass", list(tb.monitor.stall_cycles))
    missing = [index for index in reachable if tb.monitor.stall_cycles[index] == 0]
    assert not missing, f"no stall at pass indices {missing} (reachable: {reachable})"
    beyond = [index for index in range(params.P) if index not in reachable and tb.monitor.stall_cycles[index]]
    assert not beyond, f"stalls at pass indices {beyond}, which the specification excludes"
    if params.R < params.L and params.P - 1 in reachable:
        assert COVER_COUNTS.get("ragged pass stalled", 0) > 0, "ragged last pass never stalled"

    # Reset while the engine is frozen, then a short stream against a fresh model.
    tb.set_full_rate()
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 30))
    await tb.wait_frozen(3000)
    old = await tb.reset()
    check_epoch(old, complete=False, label="before the reset")
    await tb.load_bank(random_taps(params, rng), params.qout_reset)
    tb.set_random_flow()
    await tb.stream(random_samples(params, rng, 40), "after the reset")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_phase_across_stalls_gaps(dut):
    """An odd number of samples before a gap and before a stall: the phase is kept, the next
    sample goes to the odd line whenever it comes; bit-exact throughout."""
    tb = HbdTb(dut, SEED_PHASE, 200000, "test_phase_across_stalls_gaps")
    params, rng = tb.params, tb.rng
    await tb.reset()
    await tb.load_bank(random_taps(params, rng), params.qout_reset)
    tb.set_full_rate()
    # Gaps after an odd count: the input buffer runs empty with an odd sample due.
    for count in (1, 2, 4, 6):
        before = COVER_COUNTS.get("gap with an odd sample due", 0)
        target = tb.accepted() + count
        tb.send(random_samples(params, rng, count))
        await tb.wait_admitted(target, 1000)
        await tb.cycles(rng.randint(5, 30))
        assert tb.monitor.admitted % 2 == 1, f"{tb.monitor.admitted} samples admitted, expected an odd count"
        assert COVER_COUNTS.get("gap with an odd sample due", 0) > before, (
            f"no idle cycle with an odd sample due after {tb.monitor.admitted} samples")
        cover("odd count before a gap")
    await tb.drain()
    check_epoch(tb.epoch, label="odd counts before gaps")
    # Stalls after an odd count: m_axis held, three outputs' samples ending on an odd total
    # (five from phase 0, six from phase 1) fill the output buffer and the round stage, so the
    # engine freezes with an odd sample due; then more samples, released later.
    for follow in (3, 4, 7, 8):
        tb.hold_m_axis(True)
        before = COVER_COUNTS.get("stall with an odd sample due", 0)
        count = 5 if tb.monitor.admitted % 2 == 0 else 6
        target = tb.accepted() + count
        tb.send(random_samples(params, rng, count))
        await tb.wait_admitted(target, 2000)
        await tb.wait_advance_low(2000)
        await tb.cycles(rng.randint(5, 20))
        assert tb.monitor.admitted % 2 == 1, f"engine frozen after {tb.monitor.admitted} admissions"
        assert COVER_COUNTS.get("stall with an odd sample due", 0) > before, "no stall with an odd sample due"
        cover("odd count before a stall")
        tb.send(random_samples(params, rng, follow))
        await tb.cycles(rng.randint(10, 30))
        tb.hold_m_axis(False)
        await tb.drain()
    check_epoch(tb.epoch, label="odd counts before stalls")
    # Random flows with long bursts on both sides.
    tb.set_random_flow(source_busy=0.5, sink_busy=0.4, longest_burst=9)
    await tb.stream(random_samples(params, rng, 101), "random gaps and stalls")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_reset_while_streaming(dut):
    """Asynchronous reset mid-stream: outputs idle, registers at reset, fresh history after."""
    tb = HbdTb(dut, SEED_RESET, 150000, "test_reset_while_streaming")
    params, rng = tb.params, tb.rng
    await tb.reset()
    for round_index in range(2):
        await tb.load_bank(random_taps(params, rng), random_qout(params, rng))
        tb.set_random_flow(source_busy=0.2, sink_busy=0.4 if round_index == 1 else 0.2)
        tb.send(random_samples(params, rng, 120))
        await tb.wait_accepted(rng.randint(10, 60), 8000)
        before_hits = COVER_COUNTS.get("reset while streaming", 0)
        old = await tb.reset()
        assert COVER_COUNTS.get("reset while streaming", 0) > before_hits, "reset did not land mid-stream"
        check_epoch(old, complete=False, label=f"round {round_index} before the reset")
        # Nothing that was in flight may come out after the reset.
        await tb.check_no_output(params.latency + 20)
        assert not tb.epoch.samples and not tb.epoch.words
        await tb.check_reset_registers()
        # History and phase are zero: a fresh model matches the next stream exactly.
        await tb.load_bank(random_taps(params, rng), params.qout_reset)
        await tb.stream(random_samples(params, rng, 51), f"round {round_index} after the reset")
        await tb.reset()


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_commit_while_streaming(dut):
    """Set B committed while set A streams: one switch index s, ceil(c_w/2)-1 <= s <= ceil(c_r/2),
    equal to ceil(A/2) for the A samples admitted before the swap edge. The COMMIT lands 0, 1, 2
    cycles later over the rounds; the last round runs at full rate."""
    tb = HbdTb(dut, SEED_COMMIT_STREAMING, 250000, "test_commit_while_streaming")
    params, rng = tb.params, tb.rng
    await tb.reset()
    windows = []
    for round_index in range(3):
        if round_index == 1:
            # Reset in the middle of a stream between two rounds.
            tb.send(random_samples(params, rng, 60))
            await tb.wait_accepted(tb.accepted() + 20, 5000)
        if round_index > 0:
            await tb.reset()
        bank_a = (random_taps(params, rng), random_qout(params, rng))
        bank_b = (random_taps(params, rng), random_qout(params, rng))
        await tb.load_bank(*bank_a)
        if round_index == 2:
            tb.set_full_rate()
        else:
            tb.set_random_flow(source_busy=0.2, sink_busy=0.2)
        tb.send(random_samples(params, rng, 200 + 4 * params.K))
        await tb.wait_accepted(20, 8000)
        await tb.program(*bank_b)
        await tb.cycles(round_index)
        await tb.commit()
        status = await tb.wait_not_busy()
        assert not status & STATUS_REJECTED, f"STATUS 0x{status:x} after committing an accepted set"
        assert not tb.source.empty(), "stream ended before the commit finished: not a mid-stream commit"
        await tb.drain()
        window = tb.commit_resolved(f"round {round_index}")
        check_epoch(tb.epoch, label=f"round {round_index}")
        windows.append(window)
        log(dut, f"round {round_index}: {window}")
        assert len(tb.epoch.swap_edges) == 2, f"{len(tb.epoch.swap_edges)} swaps, expected 2 (A and B)"
    record("commit_while_streaming", windows)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_commit_while_m_axis_stalled(dut):
    """Commit with m_axis held and the pipeline full: BUSY stays 1 and no swap until released,
    then a clean switch inside the window; reset while frozen."""
    tb = HbdTb(dut, SEED_COMMIT_STALLED, 120000, "test_commit_while_m_axis_stalled")
    params, rng = tb.params, tb.rng
    await tb.reset()
    bank_a = (random_taps(params, rng), params.qout_reset)
    bank_b = (random_taps(params, rng), random_qout(params, rng))
    await tb.load_bank(*bank_a)
    tb.set_full_rate()
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 60))
    await tb.wait_frozen(3000)
    await tb.program(*bank_b)
    swaps_before = tb.monitor.swap_count
    await tb.commit()
    for _ in range(8 + params.K):
        status = await tb.read_ok(REG_STATUS)
        assert status & STATUS_BUSY, f"STATUS 0x{status:x}: BUSY dropped while m_axis is stalled"
    assert tb.monitor.swap_count == swaps_before, "swap while the engine was frozen"
    assert int(dut.u_stream_ctl.ctl_advance.value) == 0, "engine not frozen any more"
    tb.sink.set_pause_generator(burst_pause(rng, 0.2, 4))
    status = await tb.wait_not_busy()
    assert not status & STATUS_REJECTED, f"STATUS 0x{status:x} after the stalled commit"
    await tb.drain()
    window = tb.commit_resolved("stalled commit")
    check_epoch(tb.epoch, label="stalled commit")
    log(dut, f"stalled commit: {window}")
    record("commit_while_stalled", window)
    assert COVER_COUNTS.get("swap while m_axis stalled", 0) > 0, "cover point swap while m_axis stalled missed"

    # Reset while frozen with a full pipeline, then recover.
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 30))
    await tb.wait_frozen(3000)
    await tb.reset()
    await tb.check_reset_registers()
    tb.set_random_flow()
    await tb.load_bank(*bank_b)
    await tb.stream(random_samples(params, rng, 40), "after the reset")


# --------------------------------------------------------------------------------------------
async def finish_idle_commit(tb, expect_accept):
    """The part of a commit after its write, with the stream idle: wait, verdict, swap."""
    status = await tb.wait_not_busy()
    verdict = tb.regs.verdict()
    assert verdict.accepted == expect_accept
    assert bool(status & STATUS_REJECTED) != expect_accept, (
        f"STATUS 0x{status:x} after a commit of S = {verdict.s} (bound {verdict.bound})")
    if expect_accept:
        tb.regs.swapped()
        tb.active = (list(tb.regs.shadow_taps), tb.regs.shadow_qout)
        tb.epoch.swaps.append((outputs_for(len(tb.epoch.samples)), list(tb.active[0]), tb.active[1]))
    return status


@cocotb.test()
async def test_commit_bound(dut):
    """The largest accepted sum and one LSB more: accepted, then REJECTED with the active set
    kept; REJECTED read-only, kept through the next check and cleared by its swap. Streams at
    the bound reach the accumulator's extreme with nothing wrapping."""
    tb = HbdTb(dut, SEED_BOUND, 150000, "test_commit_bound")
    params, rng = tb.params, tb.rng
    K = params.K
    qout = params.qout_reset
    await tb.reset()
    extreme = [params.in_min] * (4 * K + 6) + [params.in_max] * (4 * K + 6)
    if not bound_reachable(params):
        # Every representable set is accepted: the largest one streams bit-exact.
        largest = [params.tap_min] * K
        verdict = commit_check(params, largest)
        log(dut, f"bound {verdict.bound} unreachable: largest S = {verdict.s} accepted")
        await tb.load_bank(largest, qout, expect_accept=True)
        cover("largest set accepted")
        tb.set_random_flow()
        await tb.stream(extreme + random_samples(params, rng, 40), "largest set")
        await tb.check_status_idle()
        record("commit_bound", {"reachable": False, "largest_s": verdict.s, "bound": verdict.bound})
        tb.send(random_samples(params, rng, 30))
        await tb.wait_accepted(tb.accepted() + 10, 3000)
        await tb.reset()
        await tb.check_reset_registers()
        return

    total = largest_accepted_sum(params)
    at_bound = positive_taps_with_sum(params, total, rng)
    over_bound = list(at_bound)
    bump = next(index for index, tap in enumerate(over_bound) if tap < params.tap_max)
    over_bound[bump] += 1
    accepted, rejected = commit_check(params, at_bound), commit_check(params, over_bound)
    assert accepted.accepted and not rejected.accepted
    log(dut, f"bound {accepted.bound}: S = {accepted.s} accepted, S = {rejected.s} rejected")
    record("commit_bound", {"reachable": True, "accepted_s": accepted.s, "rejected_s": rejected.s,
                            "bound": accepted.bound})
    await tb.load_bank(at_bound, qout, expect_accept=True)
    cover("accept at bound")
    # Every tap positive and every sample -2^(BIN-1): acc = -S * 2^(BIN-1), the most negative
    # sum the rule allows, then the positive extreme.
    tb.set_random_flow()
    await tb.stream(extreme + random_samples(params, rng, 40), "at the bound")
    most_negative = min(result.acc for result in tb.epoch.replay())
    assert most_negative == -accepted.s * (1 << (params.BIN - 1)), (
        f"the stimulus reached acc {most_negative}, not -S * 2^(BIN-1)")
    await tb.check_status_idle()
    await tb.load_bank(over_bound, qout, expect_accept=False)
    cover("reject at bound+1")
    await tb.check_shadow()
    # REJECTED and BUSY ignore writes.
    resp, _ = await tb.reg_write(REG_STATUS, STATUS_BUSY | STATUS_REJECTED)
    status = await tb.check_status_idle()
    assert status & STATUS_REJECTED, f"STATUS 0x{status:x}: a write cleared REJECTED"
    await tb.stream(random_samples(params, rng, 60), "after the rejection")

    # REJECTED keeps its value while the next check runs, then clears on the swap.
    good = random_taps(params, rng)
    await tb.program(good, qout)
    await tb.commit()
    status = await tb.read_ok(REG_STATUS)
    assert status & (STATUS_BUSY | STATUS_REJECTED) == STATUS_BUSY | STATUS_REJECTED, (
        f"STATUS 0x{status:x} right after the commit, expected BUSY and REJECTED")
    status = await finish_idle_commit(tb, True)
    assert not status & STATUS_REJECTED, f"STATUS 0x{status:x} after a good commit: REJECTED not cleared"
    await tb.stream(random_samples(params, rng, 60), "good after rejected")

    # Reset mid-stream: the active bank is zero; an over-bound commit then leaves it zero.
    tb.send(random_samples(params, rng, 60))
    await tb.wait_accepted(tb.accepted() + 20, 5000)
    await tb.reset()
    await tb.check_reset_registers()
    await tb.load_bank(over_bound, qout, expect_accept=False)
    await tb.stream(random_samples(params, rng, 40), "zero bank after the rejection")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_full_scale_alternating(dut):
    """Full-scale alternating input: into a remez half-band design (the fs/2 null, within half
    an LSB of the float reference, no SAT); into loud taps (saturation high and low, SAT sticky,
    cleared only by a W1C write with byte 0 strobed)."""
    tb = HbdTb(dut, SEED_FULL_SCALE, 150000, "test_full_scale_alternating")
    params = tb.params
    K = params.K
    await tb.reset()
    design = design_halfband_remez(params.NT, HALFBAND_PASSBAND_EDGE)
    taps = quantize_halfband(params, design)
    await tb.load_bank(taps, params.qout_reset)
    tb.set_random_flow()
    samples = alternating(params, 16 * K, low_first=True)
    outputs = await tb.stream(samples, "half-band design, alternating full scale")
    assert not tb.epoch.expected_sat(), "the half-band design saturates on the alternating input"
    full = np.asarray(expand_taps_int(params, taps), dtype=float)
    reference = signal.lfilter(full, 1.0, np.asarray(samples, dtype=float))[::2] / (1 << params.qout_reset)
    worst = float(np.max(np.abs(np.asarray(outputs, dtype=float) - reference)))
    assert worst <= 0.5, f"alternating input: output {worst:.3f} LSB from the exact reference"
    status = await tb.check_status_idle()
    assert not status & STATUS_SAT, f"STATUS 0x{status:x}: SAT without a saturation"
    peak = int(max(abs(value) for value in outputs[2 * K:]))
    record("alternating_halfband", {"peak_lsb_after_settling": peak, "max_error_lsb": worst})

    await tb.reset()
    await tb.load_bank(loud_taps(params), params.qout_reset)
    await tb.stream(alternating(params, 8 * K, low_first=True), "loud taps, low sample first")
    assert tb.epoch.expected_sat(), "loud taps did not saturate"
    assert COVER_COUNTS.get("output saturation high", 0) > 0, "no output saturated high"
    status = await tb.check_status_idle()
    assert status & STATUS_SAT, f"STATUS 0x{status:x}: SAT not set by a saturation"
    await tb.stream([0] * (4 * K + 4), "zeros after the loud stream")
    for strb in (0x2, 0x4, 0x8, 0xE):
        await tb.clear_sat(strb)
        status = await tb.check_status_idle()
        assert status & STATUS_SAT, f"SAT cleared by a write with strobes 0x{strb:x}"
    await tb.reg_write(REG_STATUS, STATUS_BUSY | STATUS_REJECTED)
    assert (await tb.check_status_idle()) & STATUS_SAT, "SAT cleared by a write without bit 2"
    await tb.clear_sat(0x1)
    status = await tb.check_status_idle()
    assert not status & STATUS_SAT, f"STATUS 0x{status:x}: SAT not cleared by its W1C write"
    cover("SAT cleared")
    await tb.stream([0] * 10, "quiet")
    assert not (await tb.check_status_idle()) & STATUS_SAT, "SAT set without a saturation"
    tb.set_random_flow()
    await tb.stream(alternating(params, 8 * K, low_first=False), "loud taps, high sample first")
    assert COVER_COUNTS.get("output saturation low", 0) > 0, "no output saturated low"
    assert (await tb.check_status_idle()) & STATUS_SAT, "SAT not set by a low saturation"
    # Reset in the middle of a saturating stream: SAT returns to 0.
    tb.send(alternating(params, 40, low_first=True))
    await tb.wait_accepted(tb.accepted() + 15, 3000)
    await tb.reset()
    await tb.check_reset_registers()


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_error_responses(dut):
    """SLVERR on unmapped offsets, QOUT out of range and the locked shadow; read-only STATUS
    bits; partial WSTRB; COMMIT only with byte 0 and START; reset while BUSY."""
    tb = HbdTb(dut, SEED_ERRORS, 250000, "test_error_responses")
    params, rng = tb.params, tb.rng
    K = params.K
    await tb.reset()
    await tb.load_bank(random_taps(params, rng), params.qout_reset)
    unmapped = [0x00C, 0x010, 0x100, 0x3FC, coeff_addr(K), coeff_addr(K) + 3, 0x480, 0x800, 0xFFC]
    for addr in unmapped:
        await tb.reg_read(addr)
        await tb.reg_write(addr, rng.getrandbits(32))
    await tb.check_shadow()
    await tb.reg_read(REG_COMMIT)
    # STATUS: BUSY and REJECTED ignore writes (OKAY).
    await tb.reg_write(REG_STATUS, 0xFFFFFFFB)
    await tb.check_status_idle()
    # QOUT: the field is range checked, the bits above it ignored.
    for value in range(params.BACC, 1 << params.QW):
        await tb.reg_write(REG_QOUT, value)
    await tb.reg_write(REG_QOUT, (rng.getrandbits(32 - params.QW) << params.QW) | rng.randint(0, params.BACC - 1))
    await tb.check_shadow()
    # COEFF: unused bits ignored, read sign-extended; contiguous partial strobes byte by byte.
    for k in rng.sample(range(K), min(K, 3)):
        await tb.reg_write(coeff_addr(k), rng.getrandbits(32))
        for strb in (0x1, 0x2, 0x4, 0x8, 0x3, 0x6, 0xC, 0x7, 0xE):
            await tb.reg_write(coeff_addr(k), rng.getrandbits(32), strb=strb)
        await tb.check_shadow()
    # Partial strobes on QOUT: the merged field is range checked.
    for strb in (0x1, 0x2, 0x1, 0x3, 0x1):
        await tb.reg_write(REG_QOUT, rng.getrandbits(32), strb=strb)
        await tb.check_shadow()
    await tb.reg_write(REG_QOUT, params.qout_reset)
    # COMMIT without byte 0 strobed, or with START clear: no commit.
    swaps = tb.monitor.swap_count
    for strb in (0x2, 0x4, 0x8, 0xE):
        _, started = await tb.reg_write(REG_COMMIT, 0xFFFFFFFF, strb=strb)
        assert not started
    _, started = await tb.reg_write(REG_COMMIT, 0xFFFFFFFE)
    assert not started
    await tb.cycles(K + 10)
    status = await tb.check_status_idle()
    assert not status & STATUS_BUSY, f"STATUS 0x{status:x}: a COMMIT write without START started a commit"
    assert tb.monitor.swap_count == swaps, "a COMMIT write without START swapped the bank"
    # A legal set for the locked commit (the byte writes may have left the shadow over the bound).
    bank_b = (random_taps(params, rng), params.qout_reset)
    await tb.program(*bank_b)

    # Shadow lock while BUSY: hold m_axis with a full pipeline so the swap waits.
    tb.set_full_rate()
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 40))
    await tb.wait_frozen(3000)
    # The COEFF write is queued behind the COMMIT, so it reaches the block right after it.
    commit_task = cocotb.start_soon(tb.reg_write(REG_COMMIT, COMMIT_START))
    tap_task = cocotb.start_soon(tb.reg_write(coeff_addr(0), ~bank_b[0][0], busy=True))
    resp, started = await commit_task
    assert resp == RESP_OKAY and started, f"COMMIT write: resp {resp}"
    resp, _ = await tap_task
    assert resp == RESP_SLVERR, f"COEFF write right after COMMIT: resp {resp}, expected SLVERR"
    status = await tb.read_ok(REG_STATUS)
    assert status & STATUS_BUSY, f"STATUS 0x{status:x} while the swap waits, expected BUSY"
    for addr, strb in ((coeff_addr(K - 1), 0xF), (REG_QOUT, 0xF), (REG_COMMIT, 0xF),
                       (coeff_addr(0), 0x1), (REG_QOUT, 0x1), (REG_COMMIT, 0x1), (coeff_addr(K - 1), 0x6)):
        await tb.reg_write(addr, rng.getrandbits(32) | 1, strb=strb, busy=True)
    await tb.reg_write(REG_STATUS, STATUS_BUSY | STATUS_REJECTED, busy=True)
    for addr in unmapped[:3]:
        await tb.reg_write(addr, rng.getrandbits(32), busy=True)
        await tb.reg_read(addr, busy=True)
    await tb.check_shadow()
    status = await tb.read_ok(REG_STATUS)
    assert status & STATUS_BUSY, "BUSY dropped while m_axis is stalled"
    tb.hold_m_axis(False)
    status = await tb.wait_not_busy()
    assert not status & STATUS_REJECTED
    await tb.drain()
    tb.commit_resolved("locked commit")
    check_epoch(tb.epoch, label="locked commit")

    # Reset while BUSY: STATUS and the banks return to their reset values.
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 40))
    await tb.wait_frozen(3000)
    await tb.commit()
    assert (await tb.read_ok(REG_STATUS)) & STATUS_BUSY, "BUSY not set by the commit"
    await tb.reset()
    await tb.check_reset_registers()



# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_axil_channel_order(dut):
    """AW before W, W before AW, both together; B and R held until READY; strobes with holes and
    WSTRB = 0; address bits 1:0 ignored; a reset with a response waiting."""
    tb = HbdTb(dut, SEED_CHANNEL_ORDER, 80000, "test_axil_channel_order", axil_master=False)
    params, rng = tb.params, tb.rng
    bus = tb.raw
    await tb.reset()
    orders = ["aw_first", "w_first", "together"]
    for step in range(12):
        k = rng.randrange(params.K)
        addr = coeff_addr(k)
        data = rng.getrandbits(32)
        strb = rng.choice([0xF, 0x5, 0xA, 0x9, 0x0, 0x3, 0xF])
        order = orders[step % 3]
        resp = await bus.write(addr + rng.randint(0, 3), data, strb=strb, order=order,
                               gap=rng.randint(0, 3), b_delay=rng.randint(0, 4))
        expected, _ = tb.regs.write(addr, data, strb)
        assert resp == expected, f"write COEFF[{k}] strb 0x{strb:x} ({order}): resp {resp}, model {expected}"
        read_data, resp = await bus.read(addr + rng.randint(0, 3), r_delay=rng.randint(0, 4))
        assert resp == RESP_OKAY and read_data == tb.regs.image(addr), (
            f"COEFF[{k}] reads 0x{read_data:08x} after strb 0x{strb:x} ({order}), model 0x{tb.regs.image(addr):08x}")
    # QOUT with holes in the strobes: the merged field is range checked.
    for data, strb in ((0x0000_FF00 | (params.BACC - 1), 0x5), (0xFFFF_FFFF, 0x5), (0xFFFF_FF00, 0xA),
                       (0x0, 0x0), (0x1, 0x9)):
        resp = await bus.write(REG_QOUT, data, strb=strb, order=rng.choice(orders), gap=1)
        expected, _ = tb.regs.write(REG_QOUT, data, strb)
        assert resp == expected, f"QOUT 0x{data:x} strb 0x{strb:x}: resp {resp}, model {expected}"
        read_data, _ = await bus.read(REG_QOUT)
        assert read_data == tb.regs.image(REG_QOUT), f"QOUT reads {read_data}, model {tb.regs.image(REG_QOUT)}"
    # COMMIT with WSTRB = 0 or without byte 0: OKAY, no commit.
    for strb in (0x0, 0xE, 0xA):
        resp = await bus.write(REG_COMMIT, 0xFFFFFFFF, strb=strb, order=rng.choice(orders), gap=1)
        assert resp == RESP_OKAY, f"COMMIT strb 0x{strb:x}: resp {resp}"
    await tb.cycles(params.K + 10)
    data, _ = await bus.read(REG_STATUS)
    assert data == 0, f"COMMIT without byte 0 strobed started a commit (STATUS 0x{data:x})"
    assert tb.monitor.swap_count == 0
    # Errors in every channel order, also with WSTRB = 0 (the error takes precedence).
    for order in orders:
        resp = await bus.write(0x00C, 0x1234, order=order, gap=1, b_delay=2)
        assert resp == RESP_SLVERR, f"unmapped write ({order}): resp {resp}"
        resp = await bus.write(coeff_addr(params.K), 0x1234, strb=0, order=order, gap=1)
        assert resp == RESP_SLVERR, f"unmapped write with WSTRB = 0 ({order}): resp {resp}"
        resp = await bus.write(REG_QOUT, params.BACC, order=order, gap=2)
        assert resp == RESP_SLVERR, f"QOUT = BACC ({order}): resp {resp}"
    data, resp = await bus.read(0xFFC, r_delay=3)
    assert resp == RESP_SLVERR and data == 0, f"unmapped read: resp {resp} data 0x{data:x}"
    # Reset with a B response waiting: BVALID drops, the registers return to reset.
    await bus.hold_write_response(coeff_addr(0), 7)
    await tb.reset()
    for addr, value in sorted(tb.regs.reset_values().items()):
        data, resp = await bus.read(addr)
        assert resp == RESP_OKAY and data == value, f"register 0x{addr:03x} reads 0x{data:x} after reset"


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_ragged_lanes_held(dut):
    """Lanes R..L-1 have no tap in the last pass: their operands, product and accumulator do not
    change on the edges that move the last pass into fetch, multiply and accumulate; the working
    lanes do. Under random flow, stalls and full rate; bit-exact."""
    tb = HbdTb(dut, SEED_LANES, 200000, "test_ragged_lanes_held")
    params, rng = tb.params, tb.rng
    cpo = params.cycles_per_output
    await tb.reset()
    await tb.load_bank(random_taps(params, rng), params.qout_reset)
    watch = LaneHoldWatch(tb)
    outputs_before = len(tb.epoch.words)
    watch.start()
    tb.set_random_flow(source_busy=0.3, sink_busy=0.3)
    await tb.stream(random_samples(params, rng, 100), "random flow")
    tb.sink.set_pause_generator(stall_pause(rng, cpo, 3 * cpo + params.latency, cpo + 1))
    await tb.stream(random_samples(params, rng, 100), "stalls")
    tb.set_full_rate()
    await tb.stream(random_samples(params, rng, 60), "full rate")
    watch.stop()
    outputs = len(tb.epoch.words) - outputs_before
    log(dut, f"R = {params.R} of L = {params.L}: {watch.last_pass_moves} last-pass stage moves, "
        f"{watch.busy_changes} working-lane loads, {len(watch.held_changes)} held-lane changes")
    record("ragged_lanes", {"R": params.R, "L": params.L, "last_pass_moves": watch.last_pass_moves,
                            "working_changes": watch.busy_changes, "held_changes": len(watch.held_changes)})
    assert watch.last_pass_moves == 3 * outputs, (
        f"{watch.last_pass_moves} last-pass moves into fetch, multiply and accumulate for {outputs} "
        "outputs, expected three per output")
    assert watch.busy_changes > 0, "no working lane register changed in the last pass"
    assert not watch.held_changes, f"lanes past the ragged pass changed: {watch.held_changes[:8]}"
    if params.R < params.L:
        cover("ragged lanes held")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_zero_toggles_idle(dut):
    """With s_axis idle and the pipeline drained no signal of the design changes; the counter
    sees every datapath register move while samples flow."""
    tb = HbdTb(dut, SEED_IDLE_TOGGLES, 80000, "test_zero_toggles_idle")
    params, rng = tb.params, tb.rng
    await tb.reset()
    signals = collect_signals(dut)
    names = [name for name, _ in signals]
    missing = [register for register in DATAPATH_REGISTERS if not any(register in name for name in names)]
    assert not missing, f"hierarchy walk found {len(signals)} signals but not {missing}"
    log(dut, f"idle-toggle check over {len(signals)} signals")
    record("idle_signals", len(signals))
    await tb.load_bank(random_taps(params, rng), params.qout_reset)
    tb.set_full_rate()
    tb.send(random_samples(params, rng, 24))
    counter = ToggleCounter(signals)
    await counter.count(dut.aclk, 12 * params.cycles_per_output)
    moving = [register for register in DATAPATH_REGISTERS
              if not any(register in name for name in counter.toggles)]
    assert not moving, f"toggle counter saw no change of {moving} while streaming"
    await tb.drain()
    counts = []
    for round_index in range(2):
        await tb.load_bank(random_taps(params, rng), params.qout_reset)
        tb.set_random_flow()
        await tb.stream(random_samples(params, rng, 61), f"round {round_index}")
        tb.set_full_rate()
        await tb.cycles(params.latency + 10)
        counts.append(await check_idle_toggles(dut, signals, IDLE_CYCLES, f"round {round_index}"))
        await RisingEdge(dut.aclk)
        if round_index == 0:
            tb.set_random_flow()
            tb.send(random_samples(params, rng, 40))
            await tb.wait_accepted(tb.accepted() + 15, 3000)
            await tb.reset()
    record("idle_toggles", counts)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_sqnr_remez(dut):
    """Three remez half-band designs: outputs bit-exact, every output within the deterministic
    error bound of lfilter-then-decimate, the SQNR within 1 dB of the reference expression."""
    import hbd_sqnr

    tb = HbdTb(dut, SEED_SQNR, 400000, "test_sqnr_remez")
    params, rng = tb.params, tb.rng
    results = []
    for index, (name, _full, taps, qout) in enumerate(hbd_sqnr.design_sets(params)):
        if index == 1:
            # Reset in the middle of a stream before this design.
            tb.set_random_flow()
            tb.send(random_samples(params, rng, 40))
            await tb.wait_accepted(tb.accepted() + 15, 3000)
        await tb.reset()
        await tb.load_bank(taps, qout)
        x_float, x_int = hbd_sqnr.test_input(params, SQNR_SAMPLES, SEED_SQNR + index)
        tb.set_full_rate()
        await tb.stream(x_int, name)
        outputs = check_epoch(tb.epoch, label=name)
        assert not tb.epoch.expected_sat(), f"{name}: the test input saturates"
        reference = hbd_sqnr.reference_output(params, taps, x_float)
        output_lsb = hbd_sqnr.output_lsb(params, qout)
        error = np.asarray(outputs, dtype=float) * output_lsb - reference
        full = hbd_sqnr.full_taps_float(params, taps)
        bound = float(np.sum(np.abs(full))) * 2.0 ** -params.BIN + output_lsb / 2
        worst = float(np.max(np.abs(error)))
        assert worst <= bound * (1 + 1e-9), f"{name}: |error| {worst:.3e} over the bound {bound:.3e}"
        measured = hbd_sqnr.measured_sqnr_db(params, outputs, reference, qout)
        predicted = hbd_sqnr.predicted_sqnr_db(params, taps, qout, float(np.var(x_float)))
        log(dut, f"{name}: SQNR measured {measured:.2f} dB, predicted {predicted:.2f} dB")
        results.append({"design": name, "measured_db": round(measured, 3),
                        "predicted_db": round(predicted, 3), "max_error": worst, "bound": bound})
        assert abs(measured - predicted) <= SQNR_TOLERANCE_DB, (
            f"{name}: measured SQNR {measured:.2f} dB vs predicted {predicted:.2f} dB, beyond 1 dB")
    record("sqnr", results)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_cover_summary(dut):
    """Every required cover point of this parameter set was hit by the tests above."""
    await cover_summary(dut, required_cover_points(params_from_env()), MEASUREMENTS, other_cover=True)


# --------------------------------------------------------------------------------------------
PARAMETER_SETS = {
    "defaults": {"NT": 23, "BIN": 16, "BCOEFF": 18, "BACC": 40, "BOUT": 16, "L": 3},
    # K = 5 not a multiple of L = 2: P = 3, one lane busy in the ragged last pass.
    "nt19_l2": {"NT": 19, "BIN": 16, "BCOEFF": 18, "BACC": 40, "BOUT": 16, "L": 2},
    # One lane, P = 6: the stall cannot reach pass 5 (3 + T = 4).
    "l1": {"NT": 23, "BIN": 16, "BCOEFF": 18, "BACC": 40, "BOUT": 16, "L": 1},
    # L = K = 6: one pass, one output every two cycles, T = 2.
    "p1": {"NT": 23, "BIN": 16, "BCOEFF": 18, "BACC": 40, "BOUT": 16, "L": 6},
    # BACC = BIN + BCOEFF + 1: the commit bound is reachable; pad bits on both streams
    # (BIN 20 in 24, BOUT 30 in 32); K = 7 with L = 4: ragged (R = 3), T = 2.
    "tight": {"NT": 27, "BIN": 20, "BCOEFF": 24, "BACC": 45, "BOUT": 30, "L": 4},
}
ALL_TESTS = [
    "test_program_and_stream", "test_throughput_latency", "test_stall_every_pass",
    "test_phase_across_stalls_gaps", "test_reset_while_streaming", "test_commit_while_streaming",
    "test_commit_while_m_axis_stalled", "test_commit_bound", "test_full_scale_alternating",
    "test_error_responses", "test_axil_channel_order", "test_ragged_lanes_held",
    "test_zero_toggles_idle", "test_sqnr_remez", "test_cover_summary",
]
# Assertion rewriting only for the test files: rewriting every imported module costs CPU.
REWRITE_FILES = "test_top.py hbd_tb.py"


@pytest.mark.parametrize("name", list(PARAMETER_SETS))
def test_top_sim(name):
    sources = dspsim.rtl_sources("hbd") + dspsim.checker_sources("hbd")
    with rewrite_assertions_only(REWRITE_FILES):
        num_tests = dspsim.run_param_set("hbd", "hbd_top", sources, "test_top", name,
                                         PARAMETER_SETS[name], "top", testcase=ALL_TESTS)
    assert num_tests == len(ALL_TESTS), f"{num_tests} cocotb tests ran, expected {len(ALL_TESTS)}"
