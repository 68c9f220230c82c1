"""Top-level self-checking tests of bq_top, and the pytest entry that runs them per parameter set.

Every output is compared bit for bit with the model; the tests also measure the cycles per
output and the latency, count idle toggles, check the error power against scipy's sosfilt and
count the test plan's cover points.
"""

import math
import re
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import bq_reference as ref  # noqa: E402
import dspsim  # noqa: E402
from dsptb import check_idle_toggles, cover_summary, rewrite_assertions_only  # noqa: E402
from bq_model import (  # noqa: E402
    C_A1, C_A2, C_B0, NCOEF, REG_COEFF_BASE, REG_COMMIT, REG_SECTIONS, REG_SHIFT_BASE, REG_STATUS,
    RESP_OKAY, RESP_SLVERR, STATUS_BUSY, STATUS_REJECTED, STATUS_SAT, reset_set, section_stable)
from bq_tb import (  # noqa: E402
    COVER_COUNTS, BqTb, ToggleCounter, burst_pause, check_epoch, coeff_addr,
    collect_signals, corner_shifts, cover, params_from_env, random_row, random_samples, random_set,
    required_cover_points, resolve_switch, shift_addr, spaced_pause, stall_pause,
    triangle_corners)

# Named fixed seeds, one per test.
SEED_PROGRAM_STREAM = 0xB0C0001
SEED_THROUGHPUT = 0xB0C0002
SEED_STALLS = 0xB0C0003
SEED_RESET = 0xB0C0004
SEED_COMMIT_STREAMING = 0xB0C0005
SEED_COMMIT_STALLED = 0xB0C0006
SEED_TRIANGLE = 0xB0C0007
SEED_ERRORS = 0xB0C0008
SEED_CHANNEL_ORDER = 0xB0C0009
SEED_HIGH_Q = 0xB0C000A
SEED_IDLE_TOGGLES = 0xB0C000B
SEED_FLOAT = 0xB0C000C

FLOAT_SAMPLES = 800
FLOAT_SETTLE = 50
FLOAT_TOLERANCE_DB = 1.0
DECAY_LIMIT_SAMPLES = 1500
DECAY_HOLD_SAMPLES = 40
IDLE_CYCLES = 200
HIGH_Q_RADIUS = 0.97
HIGH_Q_THETA = 2 * math.pi / 16
MEASUREMENTS = {}

# Registers the specification names, which the idle-toggle walk must find and see move.
SPEC_DATAPATH = ["u_seq.seq_x_s1", "u_engine.eng_y_s6", "u_out.out_res_data_s7"]
STAGE_REGISTER = re.compile(r"_s[2-6]$")
HISTORY_REGISTER = re.compile(r"\.(eng_h1|eng_h2|eng_xin1|eng_xin2)$")


def log(dut, text):
    dut._log.info(text)


def record(name, value):
    MEASUREMENTS[name] = value


def sections_to_measure(params):
    """SECTIONS values for the rate and latency checks: 1, NSEC, and one in between."""
    values = []
    for sections in (params.NSEC, 1, (params.NSEC + 1) // 2):
        if sections not in values:
            values.append(sections)
    return values


def gaps(edges):
    return [b - a for a, b in zip(edges, edges[1:])]


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_program_and_stream(dut):
    """Reset values, program and read back, commit, stream bit-exact with random gaps and
    backpressure; a reset in the middle of a stream."""
    tb = BqTb(dut, SEED_PROGRAM_STREAM, 200000, "test_program_and_stream")
    params, rng = tb.params, tb.rng
    await tb.reset()
    await tb.check_reset_registers()
    tb.set_random_flow()
    await tb.stream(random_samples(params, rng, 20), "reset bank")
    assert all(value == 0 for value in tb.epoch.outputs()), "the reset bank (all zero) gave a non-zero output"
    for round_index in range(3):
        new_set = random_set(params, rng, sections=params.NSEC if round_index == 0 else None,
                             shifts="unity" if round_index == 0 else "random")
        await tb.program(new_set)
        await tb.check_shadow(status=tb.regs.image(REG_STATUS))
        await tb.load(new_set, program=False)
        await tb.check_shadow()
        tb.set_random_flow(source_busy=0.3, sink_busy=0.3)
        await tb.stream(random_samples(params, rng, 120), f"round {round_index}")
        await tb.check_status_idle()
        if round_index == 0:
            tb.send(random_samples(params, rng, 100))
            await tb.wait_accepted(len(tb.epoch.samples) + 30, 8000)
            old = await tb.reset()
            check_epoch(old, complete=False, label="before the reset")
            await tb.check_reset_registers()


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_throughput_latency(dut):
    """5*ceil(SECTIONS/L) cycles per output at full load for several SECTIONS (changed between
    commits, history cleared), and the constant latency 5*SECTIONS + 8."""
    tb = BqTb(dut, SEED_THROUGHPUT, 300000, "test_throughput_latency")
    params, rng = tb.params, tb.rng
    await tb.reset()
    results = []
    for sections in sections_to_measure(params):
        new_set = random_set(params, rng, sections=sections)
        await tb.load(new_set)
        frame = params.frame(sections)
        latency = params.latency(sections)
        cover(f"frame at SECTIONS = {sections}")
        tb.set_full_rate()
        start = len(tb.epoch.samples)
        count = 36
        await tb.stream(random_samples(params, rng, count), f"full load, SECTIONS {sections}")
        steady = 4
        out_gaps = gaps(tb.epoch.m_edges[start + steady:])
        in_gaps = gaps(tb.epoch.s_edges[start + steady:])
        log(dut, f"SECTIONS {sections}: output gaps {sorted(set(out_gaps))}, input gaps "
            f"{sorted(set(in_gaps))}, frame {frame}")
        assert all(gap == frame for gap in out_gaps), (
            f"SECTIONS {sections}: cycles between outputs at full load {out_gaps}, expected {frame}")
        assert all(gap == frame for gap in in_gaps), (
            f"SECTIONS {sections}: cycles between accepted samples at full load {in_gaps}, expected {frame}")
        start = len(tb.epoch.samples)
        tb.source.set_pause_generator(spaced_pause(rng, frame, 3))
        await tb.stream(random_samples(params, rng, 24), f"spaced, SECTIONS {sections}")
        spacing = gaps(tb.epoch.s_edges[start:])
        assert all(gap >= frame for gap in spacing), f"testbench spacing {spacing} below the frame"
        assert frame in spacing, f"no sample spaced exactly one frame ({frame}): {spacing}"
        latencies = [m - s for s, m in zip(tb.epoch.s_edges[start:], tb.epoch.m_edges[start:])]
        log(dut, f"SECTIONS {sections}: latency {sorted(set(latencies))}, expected {latency}")
        assert all(value == latency for value in latencies), (
            f"SECTIONS {sections}: latencies {latencies}, expected 5*SECTIONS + 8 = {latency}")
        results.append({"sections": sections, "frame": sorted(set(out_gaps)),
                        "latency": sorted(set(latencies))})
    record("rate_latency", results)
    # A reset in the middle of a full-load stream.
    tb.set_full_rate()
    tb.send(random_samples(params, rng, 30))
    await tb.wait_accepted(len(tb.epoch.samples) + 10, 3000)
    old = await tb.reset()
    check_epoch(old, complete=False, label="before the reset")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_stall_every_slot(dut):
    """m_axis stalls that freeze engine 0 at every slot and between frames; random long stalls
    and source gaps on top; a reset while frozen."""
    tb = BqTb(dut, SEED_STALLS, 400000, "test_stall_every_slot")
    params, rng = tb.params, tb.rng
    await tb.reset()
    await tb.load(random_set(params, rng, sections=params.NSEC))
    latency = params.latency(params.NSEC)
    tb.source.clear_pause_generator()
    tb.source.pause = False
    delay = 0
    delay_limit = 3 * latency + 8
    while (any(count == 0 for count in tb.monitor.stall_slots.values())
           or not COVER_COUNTS.get("stall between frames")) and delay < delay_limit:
        # Three samples fill the output buffer and the output round stage while m_axis is held;
        # the fourth, sent `delay` cycles later, is at a slot that moves with the delay.
        tb.hold_m_axis(True)
        start = len(tb.epoch.samples)
        tb.send(random_samples(params, rng, 3))
        await tb.wait_accepted(start + 3, 400)
        await tb.cycles(delay)
        tb.send(random_samples(params, rng, 3))
        await tb.cycles(2 * latency + 8)
        tb.hold_m_axis(False)
        await tb.drain()
        delay += 1
    log(dut, f"directed sweep: stall cycles per slot {tb.monitor.stall_slots} after {delay} delays")
    frame = params.frame(params.NSEC)
    tb.sink.set_pause_generator(stall_pause(rng, frame, 3 * frame + 8, frame + 1))
    tb.source.set_pause_generator(burst_pause(rng, 0.4, frame))
    for _ in range(3):
        tb.send(random_samples(params, rng, 30))
        await tb.wait_accepted(len(tb.epoch.samples) + 30, 30 * 20 * latency)
    await tb.drain()
    check_epoch(tb.epoch, label="stalls")
    record("stall_cycles_per_slot", dict(tb.monitor.stall_slots))
    missing = [name for name, count in tb.monitor.stall_slots.items() if count == 0]
    assert not missing, f"no stall with engine 0 issuing slot {missing}"
    tb.set_full_rate()
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 20))
    await tb.wait_frozen(3000)
    old = await tb.reset()
    check_epoch(old, complete=False, label="before the reset")
    new_set = random_set(params, rng)
    await tb.load(new_set)
    tb.set_random_flow()
    await tb.stream(random_samples(params, rng, 40), "after the reset")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_reset_while_streaming(dut):
    """Asynchronous reset mid-stream: outputs idle, registers at reset, history zero after."""
    tb = BqTb(dut, SEED_RESET, 200000, "test_reset_while_streaming")
    params, rng = tb.params, tb.rng
    await tb.reset()
    for round_index in range(3):
        await tb.load(random_set(params, rng, shifts="random"))
        tb.set_random_flow(source_busy=0.2, sink_busy=0.4 if round_index == 1 else 0.2)
        tb.send(random_samples(params, rng, 100))
        await tb.wait_accepted(rng.randint(10, 50), 8000)
        before = COVER_COUNTS.get("reset while streaming", 0)
        old = await tb.reset()
        assert COVER_COUNTS.get("reset while streaming", 0) > before, "reset did not land mid-stream"
        check_epoch(old, complete=False, label=f"round {round_index} before the reset")
        await tb.check_no_output(params.latency(params.NSEC) + 20)
        assert not tb.epoch.samples and not tb.epoch.words
        await tb.check_reset_registers()
        # History is zero: the model from reset matches the next stream exactly, with the same
        # SECTIONS (= NSEC, the reset value) so that the swap itself clears nothing.
        same_sections = random_set(params, rng, sections=params.NSEC)
        await tb.load(same_sections)
        await tb.stream(random_samples(params, rng, 40), f"round {round_index} after the reset")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_commit_while_streaming(dut):
    """Set B committed while set A streams: one switch index s with c_w - 2 <= s <= c_r, history
    kept when SECTIONS is kept and cleared when it changes; the gap a multi-engine swap costs."""
    tb = BqTb(dut, SEED_COMMIT_STREAMING, 400000, "test_commit_while_streaming")
    params, rng = tb.params, tb.rng
    windows = []
    for round_index in range(4):
        await tb.reset()
        full_rate = round_index < 2
        sections_a = params.NSEC if round_index % 2 == 0 else rng.randint(1, params.NSEC)
        set_a = random_set(params, rng, sections=sections_a)
        if round_index % 2 == 0 or params.NSEC == 1:
            sections_b = sections_a
        else:
            sections_b = rng.choice([s for s in range(1, params.NSEC + 1) if s != sections_a])
        set_b = random_set(params, rng, sections=sections_b, shifts="random")
        await tb.load(set_a)
        if full_rate:
            tb.set_full_rate()
        else:
            tb.set_random_flow(source_busy=0.2, sink_busy=0.2)
        tb.send(random_samples(params, rng, 60))
        await tb.wait_accepted(12, 8000)
        await tb.program(set_b)
        await tb.cycles(round_index * 3 % params.frame(sections_a))
        await tb.commit()
        status = await tb.wait_not_busy()
        assert not status & STATUS_REJECTED, f"STATUS 0x{status:x} after committing a stable set"
        assert not tb.source.empty(), "the stream ended before the commit finished"
        cover("commit while streaming")
        await tb.drain()
        epoch = tb.epoch
        c_w, c_r = epoch.commit_window(epoch.last_commit_write())
        matches = resolve_switch(epoch, set_b, max(0, c_w - 2), c_r, label=f"round {round_index}")
        tb.active = set_b.copy()
        tb.regs.swapped()
        cover("swap keeps history" if sections_a == sections_b else "swap clears history")
        check_epoch(epoch, label=f"round {round_index}")
        assert len(epoch.swap_edges) == 2, f"{len(epoch.swap_edges)} swaps, expected 2 (A and B)"
        windows.append({"c_w": c_w, "c_r": c_r, "s": matches, "sections": [sections_a, sections_b]})
        log(dut, f"round {round_index}: switch index {matches}, c_w {c_w}, c_r {c_r}, SECTIONS "
            f"{sections_a} -> {sections_b}")
        if full_rate:
            # At full load the admissions keep one frame apart, except the one swap gap that
            # drains the cascade when more than one engine is used.
            engines = params.engines_used(sections_a)
            frame_a, frame_b = params.frame(sections_a), params.frame(sections_b)
            input_gaps = gaps(epoch.s_edges[4:])
            if engines == 1:
                allowed = {frame_a, frame_b}
                assert set(input_gaps) <= allowed, f"input gaps {sorted(set(input_gaps))}, expected {allowed}"
            else:
                assert max(input_gaps) <= max(engines * frame_a, frame_b), (
                    f"largest input gap {max(input_gaps)} over {engines} * {frame_a}")
    record("commit_while_streaming", windows)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_commit_while_m_axis_stalled(dut):
    """Commit with m_axis held and the pipeline full: BUSY holds, the shadow is locked, no swap
    until m_axis moves; a clean switch after; a reset while BUSY."""
    tb = BqTb(dut, SEED_COMMIT_STALLED, 200000, "test_commit_while_m_axis_stalled")
    params, rng = tb.params, tb.rng
    await tb.reset()
    set_a = random_set(params, rng, sections=params.NSEC)
    set_b = random_set(params, rng, sections=rng.randint(1, params.NSEC))
    await tb.load(set_a)
    tb.set_full_rate()
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 40))
    await tb.wait_frozen(3000)
    await tb.program(set_b)
    swaps_before = tb.monitor.swap_count
    await tb.commit()
    locked = await tb.read_shadow()
    assert locked[0] & STATUS_BUSY, f"STATUS 0x{locked[0]:x} right after the commit, expected BUSY"
    for addr in (REG_SECTIONS, shift_addr(params.NSEC - 1), coeff_addr(0, C_B0),
                 coeff_addr(params.NSEC - 1, C_A2), REG_COMMIT):
        await tb.write(addr, rng.getrandbits(4) | 1, busy=True)
        await tb.write(addr, 0xFF, strb=0x1, busy=True)
    await tb.write(REG_STATUS, 0, busy=True)   # STATUS writes stay OKAY while BUSY
    during = await tb.read_shadow()
    assert during[0] & STATUS_BUSY, "BUSY dropped while m_axis is stalled"
    assert during[1:] == locked[1:], "a write while BUSY changed the shadow"
    assert tb.monitor.swap_count == swaps_before, "swap while the engines were frozen"
    assert int(dut.u_seq.seq_advance.value) == 0, "the engines are not frozen any more"
    tb.sink.set_pause_generator(burst_pause(rng, 0.2, 4))
    status = await tb.wait_not_busy()
    assert not status & STATUS_REJECTED, f"STATUS 0x{status:x} after the stalled commit"
    await tb.drain()
    epoch = tb.epoch
    c_w, c_r = epoch.commit_window(epoch.last_commit_write())
    matches = resolve_switch(epoch, set_b, max(0, c_w - 2), c_r, label="stalled commit")
    tb.active = set_b.copy()
    tb.regs.swapped()
    check_epoch(epoch, label="stalled commit")
    record("commit_while_stalled", {"c_w": c_w, "c_r": c_r, "s": matches})
    assert COVER_COUNTS.get("swap while m_axis stalled", 0) > 0, "the swap did not follow a stall"
    # Reset while BUSY with a full pipeline.
    tb.set_full_rate()
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 20))
    await tb.wait_frozen(3000)
    await tb.program(set_a)
    await tb.commit()
    assert (await tb.read_ok(REG_STATUS)) & STATUS_BUSY, "BUSY not set by the commit"
    await tb.reset()
    await tb.check_reset_registers()
    await tb.load(set_b)
    tb.set_random_flow()
    await tb.stream(random_samples(params, rng, 30), "after the reset")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_commit_check_corners(dut):
    """At SHIFT = 0, below, at and above F = BCOEFF-2 and at the clamp of the scale (BCOEFF,
    BCOEFF+1, BACC-1): the last stable (A1, A2) one LSB inside each edge of the triangle is
    accepted and the first unstable one LSB outside is rejected (REJECTED, active set kept), in a
    random section, the verdict from the model at that section's SHIFT; each accepted corner set
    streams bit-exact; unchecked sections past SECTIONS; REJECTED held through the next check."""
    tb = BqTb(dut, SEED_TRIANGLE, 600000, "test_commit_check_corners")
    params, rng = tb.params, tb.rng
    await tb.reset()
    base = random_set(params, rng, sections=params.NSEC)
    await tb.load(base)
    for shift in corner_shifts(params):
        section = rng.randrange(params.NSEC)
        verdicts = []
        for name, a1, a2 in triangle_corners(params, shift):
            corner = tb.active.copy()
            corner.shifts[section] = shift
            corner.coeffs[section][C_A1], corner.coeffs[section][C_A2] = a1, a2
            stable = section_stable(a1, a2, shift)
            await tb.program_changes(corner)
            status = await tb.load(corner, expect_accept=stable, program=False)
            verdicts.append(stable)
            if stable:
                assert status & ~STATUS_SAT == 0, f"SHIFT {shift} {name}: STATUS 0x{status:x}"
                cover("accept at last stable")
            else:
                assert status == STATUS_REJECTED | (status & STATUS_SAT), (
                    f"SHIFT {shift} {name}: STATUS 0x{status:x}")
                cover("reject at first unstable")
        assert any(verdicts), f"SHIFT {shift}: no corner accepted"
        await tb.check_shadow()
        # The last accepted corner set streams bit-exact at this SHIFT.
        tb.set_random_flow(0.2, 0.2)
        await tb.stream(random_samples(params, rng, 12), f"SHIFT {shift} corners")
        # Back to a well-damped section at SHIFT = F (same SECTIONS: history kept).
        calm = tb.active.copy()
        calm.shifts[section] = params.F
        calm.coeffs[section] = random_row(params, rng)
        await tb.program_changes(calm)
        await tb.load(calm, program=False)
        await tb.stream([0] * 8, "calm")
    # The same integers at another SHIFT: a2 = A2/2^SHIFT. A2 = -2^(F-1) is stable at SHIFT = F
    # (a2 = -1/2) and rejected at SHIFT = F - 1 (a2 = -1).
    section = rng.randrange(params.NSEC)
    half = tb.active.copy()
    half.shifts[section] = params.F
    half.coeffs[section][C_A1], half.coeffs[section][C_A2] = 0, -(1 << (params.F - 1))
    await tb.program_changes(half)
    await tb.load(half, program=False)
    doubled = half.copy()
    doubled.shifts[section] = params.F - 1
    await tb.program_changes(doubled)
    await tb.load(doubled, expect_accept=False, program=False)
    await tb.stream(random_samples(params, rng, 12), "after a rejection by SHIFT")
    # Every section checked, not only the first: an unstable last section rejects.
    bad = tb.active.copy()
    bad.shifts[params.NSEC - 1] = params.F
    bad.coeffs[params.NSEC - 1][C_A2] = 1 << params.F
    await tb.load(bad, expect_accept=False)
    if params.NSEC > 1:
        # Sections past SECTIONS are not checked; b is never checked; SHIFT = BACC-1 (beyond the
        # clamp of the scale) accepts any stored pair.
        unchecked = bad.copy()
        unchecked.sections = params.NSEC - 1
        low, high = params.coeff_range()
        unchecked.coeffs[0][C_B0] = low
        unchecked.coeffs[0][C_A1], unchecked.coeffs[0][C_A2] = low, low
        unchecked.shifts[0] = params.BACC - 1
        await tb.load(unchecked, expect_accept=True)
        await tb.stream(random_samples(params, rng, 12), "unchecked section past SECTIONS")
    # REJECTED keeps its value while the next check runs, then clears on the swap; the stall
    # keeps the swap pending long enough to read it.
    await tb.load(bad, expect_accept=False)
    good = random_set(params, rng, sections=params.NSEC, shifts="random")
    tb.set_full_rate()
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 20))
    await tb.wait_frozen(3000)
    await tb.program(good)
    await tb.commit()
    status = await tb.read_ok(REG_STATUS)
    assert status & (STATUS_BUSY | STATUS_REJECTED) == STATUS_BUSY | STATUS_REJECTED, (
        f"STATUS 0x{status:x} while the new check runs, expected BUSY and REJECTED")
    tb.hold_m_axis(False)
    status = await tb.wait_not_busy()
    assert not status & STATUS_REJECTED, f"STATUS 0x{status:x}: REJECTED not cleared by the swap"
    await tb.drain()
    epoch = tb.epoch
    c_w, c_r = epoch.commit_window(epoch.last_commit_write())
    resolve_switch(epoch, good, max(0, c_w - 2), c_r, label="good after rejected")
    tb.active = good.copy()
    tb.regs.swapped()
    check_epoch(epoch, label="good after rejected")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_error_responses(dut):
    """SLVERR on unmapped offsets, out-of-range fields and the locked shadow; read-only bits;
    partial WSTRB; SAT sticky and cleared only with byte 0 strobed."""
    tb = BqTb(dut, SEED_ERRORS, 300000, "test_error_responses")
    params, rng = tb.params, tb.rng
    await tb.reset()
    await tb.load(random_set(params, rng))
    unmapped = [0x00C, 0x010, 0x03C, REG_SHIFT_BASE + 4 * params.NSEC, 0x0FC,
                coeff_addr(0, 5), coeff_addr(0, 7), coeff_addr(params.NSEC - 1, 6),
                REG_COEFF_BASE + 32 * params.NSEC, 0x800, 0xFFC]
    for addr in unmapped:
        data, resp = await tb.read(addr)
        assert resp == RESP_SLVERR and data == 0, f"read 0x{addr:03x}: resp {resp} data 0x{data:x}"
        await tb.write(addr, rng.getrandbits(32), busy=False)
    data = await tb.read_ok(REG_COMMIT)
    assert data == 0, f"COMMIT reads 0x{data:x}, expected 0"
    # STATUS: BUSY and REJECTED ignore writes (OKAY), unused bits read 0.
    await tb.write(REG_STATUS, 0xFFFFFFFB, busy=False)
    await tb.check_shadow(status=tb.regs.image(REG_STATUS))
    # SECTIONS and SHIFT range checks on the field; unused bits ignored.
    for value in sorted({0, params.NSEC + 1, 15}):
        await tb.write(REG_SECTIONS, value, busy=False)
    await tb.write(REG_SECTIONS, (rng.getrandbits(28) << 4) | params.NSEC, busy=False)
    shift_mask = (1 << params.SHW) - 1
    for value in sorted({params.BACC, shift_mask} - set(range(params.BACC))):
        await tb.write(shift_addr(0), value, busy=False)
    await tb.write(shift_addr(params.NSEC - 1), (rng.getrandbits(20) << params.SHW) | (params.BACC - 1), busy=False)
    await tb.write(shift_addr(params.NSEC - 1), 0, busy=False)
    await tb.check_shadow()
    # COEFF: unused bits ignored, read sign-extended; contiguous partial strobes byte by byte.
    for _ in range(4):
        section, coeff = rng.randrange(params.NSEC), rng.randrange(NCOEF)
        await tb.write(coeff_addr(section, coeff), rng.getrandbits(32), busy=False)
        for strb in (0x1, 0x2, 0x4, 0x8, 0x3, 0x6, 0xC, 0x7, 0xE):
            await tb.write(coeff_addr(section, coeff), rng.getrandbits(32), strb=strb, busy=False)
        await tb.check_shadow()
    # Partial strobes on SECTIONS and SHIFT: the merged field is range checked.
    for strb in (0x1, 0x2, 0x1, 0x3):
        await tb.write(REG_SECTIONS, rng.getrandbits(32), strb=strb, busy=False)
        await tb.write(shift_addr(0), rng.getrandbits(32), strb=strb, busy=False)
    await tb.write(REG_SECTIONS, rng.randint(1, params.NSEC), strb=0x1, busy=False)
    await tb.check_shadow()
    # COMMIT only with byte 0 strobed and START set: an unstable shadow shows any check.
    shadow = tb.regs.shadow.copy()
    unstable = shadow.copy()
    unstable.coeffs[0][C_A2] = 1 << params.F
    unstable.shifts[0] = params.F      # a2 = 1 at SHIFT = F: on the triangle's edge
    unstable.sections = max(1, shadow.sections)
    await tb.program(unstable)
    swaps = tb.monitor.swap_count
    for strb in (0x2, 0x4, 0x8, 0xE):
        resp, started = await tb.write(REG_COMMIT, 0xFFFFFFFF, strb=strb, busy=False)
        assert not started
    await tb.write(REG_COMMIT, 0xFFFFFFFE, busy=False)
    await tb.cycles(params.NSEC + 10)
    status = await tb.read_ok(REG_STATUS)
    assert not status & (STATUS_BUSY | STATUS_REJECTED), f"a COMMIT write without START checked (0x{status:x})"
    assert tb.monitor.swap_count == swaps
    await tb.load(unstable, expect_accept=False, program=False)
    # SAT: set by a saturating sample, sticky, cleared only by a W1C write with byte 0 strobed.
    loud = reset_set(params)
    loud.sections = 1
    low, _ = params.coeff_range()
    loud.coeffs[0][C_B0] = low
    await tb.load(loud)
    await tb.stream([params.in_range()[0]] * 3, "saturating")
    status = await tb.check_status_idle()
    assert status & STATUS_SAT, f"STATUS 0x{status:x}: SAT not set by a saturation"
    cover("section saturation")
    await tb.stream([0] * 4, "quiet")
    assert (await tb.check_status_idle()) & STATUS_SAT, "SAT is not sticky"
    for strb in (0x2, 0x4, 0x8):
        await tb.clear_sat(strb)
        assert (await tb.check_status_idle()) & STATUS_SAT, f"SAT cleared by a write with strobe 0x{strb:x}"
    await tb.write_ok(REG_STATUS, STATUS_BUSY | STATUS_REJECTED)
    assert (await tb.check_status_idle()) & STATUS_SAT, "SAT cleared by a write of 0"
    await tb.clear_sat(0x1)
    assert not (await tb.check_status_idle()) & STATUS_SAT, "SAT not cleared by a W1C write"
    # Locked while BUSY: with m_axis held the swap waits and every shadow write gets SLVERR.
    await tb.load(random_set(params, rng))
    tb.set_full_rate()
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 20))
    await tb.wait_frozen(3000)
    pending = random_set(params, rng, sections=tb.active.sections)
    await tb.program(pending)
    await tb.commit()
    for addr in (REG_SECTIONS, shift_addr(0), coeff_addr(0, C_A1), coeff_addr(params.NSEC - 1, C_B0),
                 REG_COMMIT, unmapped[0]):
        await tb.write(addr, rng.getrandbits(32), busy=True)
        await tb.write(addr, rng.getrandbits(32), strb=0x2, busy=True)
    for addr in unmapped[:3]:
        data, resp = await tb.read(addr)
        assert resp == RESP_SLVERR and data == 0
    status, *shadow_now = await tb.read_shadow()
    assert status & STATUS_BUSY
    await tb.check_shadow()
    tb.hold_m_axis(False)
    await tb.wait_not_busy()
    await tb.drain()
    epoch = tb.epoch
    c_w, c_r = epoch.commit_window(epoch.last_commit_write())
    resolve_switch(epoch, pending, max(0, c_w - 2), c_r, label="locked commit")
    tb.active = pending.copy()
    tb.regs.swapped()
    check_epoch(epoch, label="locked commit")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_axil_channel_order(dut):
    """AW before W, W before AW, both together; B and R held until READY; strobes with holes and
    WSTRB = 0; address bits 1:0 ignored; a reset with a response waiting."""
    tb = BqTb(dut, SEED_CHANNEL_ORDER, 80000, "test_axil_channel_order", axil_master=False)
    params, rng = tb.params, tb.rng
    bus = tb.raw
    await tb.reset()
    orders = ["aw_first", "w_first", "together"]
    regs = tb.regs
    for step in range(12):
        section, coeff = rng.randrange(params.NSEC), rng.randrange(NCOEF)
        addr = coeff_addr(section, coeff)
        data = rng.getrandbits(32)
        strb = rng.choice([0xF, 0x5, 0xA, 0x9, 0x0, 0xF])
        resp = await bus.write(addr + rng.randint(0, 3), data, strb=strb, order=orders[step % 3],
                               gap=rng.randint(0, 3), b_delay=rng.randint(0, 4))
        expected, _ = regs.write(addr, data, strb)
        assert resp == expected, f"write COEFF[{section}][{coeff}] strb 0x{strb:x} ({orders[step % 3]}): resp {resp}"
        read_data, resp = await bus.read(addr + rng.randint(0, 3), r_delay=rng.randint(0, 4))
        assert resp == RESP_OKAY and read_data == regs.image(addr), (
            f"COEFF[{section}][{coeff}] reads 0x{read_data:08x} after strb 0x{strb:x}, model 0x{regs.image(addr):08x}")
    # SECTIONS with a hole in the strobe: the merged field is checked.
    for data, strb in ((0x0000_0000, 0x5), (0x0000_0001, 0x5), (0xFFFF_FF00, 0xA), (0x0, 0x0)):
        resp = await bus.write(REG_SECTIONS, data, strb=strb, order=rng.choice(orders), gap=1)
        expected, _ = regs.write(REG_SECTIONS, data, strb)
        assert resp == expected, f"SECTIONS 0x{data:x} strb 0x{strb:x}: resp {resp}, model {expected}"
        read_data, _ = await bus.read(REG_SECTIONS)
        assert read_data == regs.image(REG_SECTIONS)
    # COMMIT with WSTRB = 0 or a hole at byte 0: OKAY, no commit.
    for strb in (0x0, 0xE, 0xA):
        resp = await bus.write(REG_COMMIT, 0xFFFFFFFF, strb=strb, order=rng.choice(orders), gap=1)
        assert resp == RESP_OKAY, f"COMMIT strb 0x{strb:x}: resp {resp}"
    await tb.cycles(params.NSEC + 10)
    data, _ = await bus.read(REG_STATUS)
    assert data == 0, f"COMMIT without byte 0 strobed started a commit (STATUS 0x{data:x})"
    assert tb.monitor.swap_count == 0
    for order in orders:
        resp = await bus.write(0x00C, 0x1234, order=order, gap=1, b_delay=2)
        assert resp == RESP_SLVERR, f"unmapped write ({order}): resp {resp}"
        resp = await bus.write(0x00C, 0x1234, strb=0, order=order, gap=1)
        assert resp == RESP_SLVERR, f"unmapped write with WSTRB = 0 ({order}): resp {resp}"
    data, resp = await bus.read(0xFFC, r_delay=3)
    assert resp == RESP_SLVERR and data == 0, f"unmapped read: resp {resp} data 0x{data:x}"
    # Reset with a B response waiting: BVALID drops, the registers return to reset.
    await bus.hold_write_response(coeff_addr(0, C_B0), 7)
    await tb.reset()
    for section in range(params.NSEC):
        data, resp = await bus.read(shift_addr(section))
        assert resp == RESP_OKAY and data == params.shift_reset, f"SHIFT[{section}] {data} after reset"
        for coeff in range(NCOEF):
            data, resp = await bus.read(coeff_addr(section, coeff))
            assert resp == RESP_OKAY and data == 0, f"COEFF[{section}][{coeff}] 0x{data:x} after reset"
    data, _ = await bus.read(REG_SECTIONS)
    assert data == params.NSEC, f"SECTIONS {data} after reset"
    data, _ = await bus.read(REG_STATUS)
    assert data == 0, f"STATUS 0x{data:x} after reset"


# --------------------------------------------------------------------------------------------
def decay_length(cascade, bound, limit):
    """Zero-input samples until the model output stays within `bound` for DECAY_HOLD_SAMPLES."""
    inside = 0
    for index in range(limit):
        if abs(cascade.step(0).output) <= bound:
            inside += 1
            if inside >= DECAY_HOLD_SAMPLES:
                return index + 1
        else:
            inside = 0
    raise AssertionError(f"the model does not decay within {limit} zero samples")


async def check_zero_input_decay(tb, rows, label):
    """Zero input after a stream: bit-exact, and the output settles to zero or to a limit cycle
    within the stated bound (rounding errors through their paths to the output)."""
    params = tb.params
    bound = ref.limit_cycle_bound_lsb(params, rows)
    _, _, cascade = tb.epoch.replay_state()
    length = decay_length(cascade, bound, DECAY_LIMIT_SAMPLES)
    start = len(tb.epoch.samples)
    await tb.stream([0] * length, f"{label}: zero input")
    tail = tb.epoch.outputs()[start:][-DECAY_HOLD_SAMPLES:]
    peak = max(abs(value) for value in tail)
    assert peak <= bound, f"{label}: zero-input tail reaches {peak} LSB, bound {bound}"
    cover("zero-input decay")
    return {"samples": length, "tail_peak_lsb": peak, "bound_lsb": bound}


@cocotb.test()
async def test_high_q_saturation(dut):
    """A full-scale square wave into a high-Q section saturates (SAT) and the section does not
    oscillate once the input stops; SECTIONS changes between the commits."""
    tb = BqTb(dut, SEED_HIGH_Q, 400000, "test_high_q_saturation")
    params, rng = tb.params, tb.rng
    await tb.reset()
    row = ref.high_q_rows(params, HIGH_Q_RADIUS, HIGH_Q_THETA)
    results = []
    for sections in sorted({1, params.NSEC}):
        high_q = random_set(params, rng, sections=sections)
        high_q.coeffs[sections - 1] = list(row)
        for section in range(sections - 1):
            high_q.coeffs[section] = [1 << params.F, 0, 0, 0, 0]   # pass-through before it
        await tb.load(high_q)
        await tb.clear_sat()
        low, high = params.in_range()
        square = ([high] * 8 + [low] * 8) * 10
        tb.set_random_flow(0.2, 0.2)
        start = len(tb.epoch.samples)
        await tb.stream(square, f"square wave, SECTIONS {sections}")
        _, results_seen = tb.epoch.replay()
        assert any(result.saturated for result in results_seen[start:]), "the square wave did not saturate"
        status = await tb.check_status_idle()
        assert status & STATUS_SAT, f"STATUS 0x{status:x}: SAT not set"
        decay = await check_zero_input_decay(tb, [row], f"high Q, SECTIONS {sections}")
        decay["sections"] = sections
        results.append(decay)
        assert (await tb.check_status_idle()) & STATUS_SAT, "SAT not sticky"
    record("high_q", results)
    tb.send(square)
    await tb.wait_accepted(len(tb.epoch.samples) + 20, 5000)
    old = await tb.reset()
    check_epoch(old, complete=False, label="before the reset")


# --------------------------------------------------------------------------------------------
def register_under(name, engine):
    return f"g_engine[{engine}].u_engine." in name and (
        STAGE_REGISTER.search(name) or HISTORY_REGISTER.search(name))


def history_of(name, engine, place):
    return f"g_engine[{engine}].u_engine.g_hist.g_hist[{place}]." in name and HISTORY_REGISTER.search(name)


@cocotb.test()
async def test_zero_toggles_idle(dut):
    """With s_axis idle and the pipeline drained no signal changes; while streaming with fewer
    SECTIONS, unused engines and the history of sections past SECTIONS hold."""
    tb = BqTb(dut, SEED_IDLE_TOGGLES, 200000, "test_zero_toggles_idle")
    params, rng = tb.params, tb.rng
    await tb.reset()
    signals = collect_signals(dut)
    names = [name for name, _ in signals]
    missing = [spec for spec in SPEC_DATAPATH if not any(name.endswith(spec) for name in names)]
    assert not missing, f"hierarchy walk found {len(signals)} signals but not {missing}"
    log(dut, f"idle-toggle check over {len(signals)} signals")
    record("idle_signals", len(signals))
    await tb.load(random_set(params, rng, sections=params.NSEC))
    tb.set_full_rate()
    tb.send(random_samples(params, rng, 20))
    counter = ToggleCounter(signals)
    await counter.count(dut.aclk, 8 * params.frame(params.NSEC))
    moving = [spec for spec in SPEC_DATAPATH if not any(name.endswith(spec) for name in counter.toggles)]
    stages = [suffix for suffix in ("_s2", "_s3", "_s4", "_s5", "_s6")
              if not any("g_engine[0].u_engine." in name and name.endswith(suffix) for name in counter.toggles)]
    assert not moving and not stages, f"no change seen while streaming: {moving} {stages}"
    await tb.drain()
    counts = []
    for round_index in range(2):
        new_set = random_set(params, rng)
        await tb.load(new_set)
        tb.set_random_flow()
        await tb.stream(random_samples(params, rng, 50), f"round {round_index}")
        tb.set_full_rate()
        await tb.cycles(params.latency(params.NSEC) + 10)
        counts.append(await check_idle_toggles(dut, signals, IDLE_CYCLES, f"round {round_index}"))
        if round_index == 0:
            tb.set_random_flow()
            tb.send(random_samples(params, rng, 30))
            await tb.wait_accepted(10, 3000)
            await tb.reset()
    record("idle_toggles", counts)
    # Streaming with fewer sections: unused engines and sections past SECTIONS hold.
    held_report = []
    for sections in sorted({1, (params.NSEC + 1) // 2} - {params.NSEC}):
        await tb.load(random_set(params, rng, sections=sections))
        owned = params.engine_sections(sections)
        watched = []
        for engine in range(params.L):
            if not owned[engine]:
                watched += [(name, handle) for name, handle in signals if register_under(name, engine)]
                cover("unused engine held")
            for place in range(len(owned[engine]), params.GMAX):
                watched += [(name, handle) for name, handle in signals if history_of(name, engine, place)]
                cover("sections past SECTIONS held")
        tb.set_full_rate()
        tb.send(random_samples(params, rng, 30))
        counter = ToggleCounter(watched)
        toggles = await counter.count(dut.aclk, 20 * params.frame(sections))
        await tb.drain()
        check_epoch(tb.epoch, label=f"SECTIONS {sections}")
        held_report.append({"sections": sections, "watched": len(watched), "toggles": toggles})
        assert watched, f"SECTIONS {sections}: no unused engine or section register found to watch"
        assert toggles == 0, (
            f"SECTIONS {sections}: unused engines or sections toggled: "
            f"{sorted(counter.toggles.items(), key=lambda item: -item[1])[:10]}")
    record("held_while_streaming", held_report)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_float_reference(dut):
    """butter, cheby1 and ellip designs (output='sos') quantized: bit-exact to the model, every
    output within the deterministic error bound of sosfilt, the error power within 1 dB of the
    rounding-point prediction; zero input then decays."""
    tb = BqTb(dut, SEED_FLOAT, 600000, "test_float_reference")
    params = tb.params
    results = []
    sections = min(params.NSEC, 4)
    for design_index, kind in enumerate(("butter", "cheby1", "ellip")):
        if design_index == 1:
            tb.set_random_flow()
            tb.send(random_samples(params, tb.rng, 30))
            await tb.wait_accepted(len(tb.epoch.samples) + 10, 3000)
        await tb.reset()
        rows = ref.design_coeff_rows(params, kind, sections)
        design = reset_set(params)
        design.sections = sections
        for section, row in enumerate(rows):
            design.coeffs[section] = row
        await tb.load(design)
        amplitude = min(0.5, 0.9 / max(ref.cascade_l1_gains(params, rows)))
        generator = np.random.default_rng(SEED_FLOAT + design_index)
        low, high = params.in_range()
        x_int = np.clip(np.round(generator.uniform(-amplitude, amplitude, FLOAT_SAMPLES) * (high + 1)),
                        low, high).astype(int).tolist()
        tb.set_full_rate()
        tb.send(x_int)
        await tb.drain(limit_cycles=FLOAT_SAMPLES * (params.frame(sections) + 2) + 2000)
        outputs = check_epoch(tb.epoch, label=kind)
        assert not tb.epoch.expected_sat(), f"{kind}: the input saturates; lower the amplitude"
        reference = ref.reference_output(params, rows, x_int)
        error = ref.measured_error(params, outputs, reference)
        bound = ref.error_bound(params, rows)
        worst = float(np.max(np.abs(error)))
        assert worst <= bound * (1 + 1e-9), f"{kind}: |error| {worst:.3e} over the bound {bound:.3e}"
        measured, predicted = ref.error_power_db_gap(params, outputs, reference, rows,
                                                     design.shifts[:sections], settle=FLOAT_SETTLE)
        log(dut, f"{kind}: error power {measured:.2f} dB, predicted {predicted:.2f} dB, "
            f"max |e| {worst:.3e} (bound {bound:.3e})")
        assert abs(measured - predicted) <= FLOAT_TOLERANCE_DB, (
            f"{kind}: error power {measured:.2f} dB vs predicted {predicted:.2f} dB")
        status = await tb.check_status_idle()
        assert not status & STATUS_SAT
        entry = {"design": kind, "measured_db": round(measured, 3), "predicted_db": round(predicted, 3),
                 "max_error": worst, "bound": bound}
        if kind == "butter":
            entry["decay"] = await check_zero_input_decay(tb, rows, kind)
        results.append(entry)
    record("float_reference", results)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_cover_summary(dut):
    """Every required cover point of this parameter set was hit by the tests above."""
    await cover_summary(dut, required_cover_points(params_from_env()), MEASUREMENTS)


# --------------------------------------------------------------------------------------------
PARAMETER_SETS = {
    "defaults": {"NSEC": 4, "BIN": 16, "BCOEFF": 18, "BDATA": 24, "BACC": 48, "BOUT": 16, "L": 1},
    "l_eq_nsec": {"NSEC": 4, "BIN": 16, "BCOEFF": 18, "BDATA": 24, "BACC": 48, "BOUT": 16, "L": 4},
    "ragged": {"NSEC": 3, "BIN": 16, "BCOEFF": 18, "BDATA": 24, "BACC": 48, "BOUT": 16, "L": 2},
    # One section; narrow widths with BACC at its minimum and input pad bits (BIN 12 in 16).
    "nsec1": {"NSEC": 1, "BIN": 12, "BCOEFF": 12, "BDATA": 16, "BACC": 30, "BOUT": 10, "L": 1},
    # Widest widths; three engines of 3, 3 and 2 sections, pad bits on both streams.
    "wide": {"NSEC": 8, "BIN": 20, "BCOEFF": 24, "BDATA": 32, "BACC": 64, "BOUT": 22, "L": 3},
}
ALL_TESTS = [
    "test_program_and_stream", "test_throughput_latency", "test_stall_every_slot",
    "test_reset_while_streaming", "test_commit_while_streaming", "test_commit_while_m_axis_stalled",
    "test_commit_check_corners", "test_error_responses", "test_axil_channel_order",
    "test_high_q_saturation", "test_zero_toggles_idle", "test_float_reference", "test_cover_summary",
]
# Assertion rewriting only for the test files: rewriting every imported module costs CPU.
REWRITE_FILES = "test_top.py bq_tb.py"


@pytest.mark.parametrize("name", list(PARAMETER_SETS))
def test_top_sim(name):
    sources = dspsim.rtl_sources("bq") + dspsim.checker_sources("bq")
    with rewrite_assertions_only(REWRITE_FILES):
        num_tests = dspsim.run_param_set("bq", "bq_top", sources, "test_top", name,
                                         PARAMETER_SETS[name], "top", testcase=ALL_TESTS)
    assert num_tests == len(ALL_TESTS), f"{num_tests} cocotb tests ran, expected {len(ALL_TESTS)}"
