"""Top-level self-checking tests of fir_top, and the pytest entry that runs them per parameter set.

Every output is compared bit for bit with the model; the tests also measure the cycles per
output, the latency, idle toggles and the SQNR, and count the test plan's cover points.
"""

import json
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import RisingEdge
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import firsim  # noqa: E402
from dsptb import check_idle_toggles, cover_summary  # noqa: E402
from fir_model import tap_abs_sum, to_signed, to_unsigned  # noqa: E402
from fir_tb import (  # noqa: E402
    COVER_COUNTS, REG_COEFF_BASE, REG_COMMIT, REG_QOUT, REG_STATUS, RESP_OKAY,
    RESP_SLVERR, STATUS_BUSY, STATUS_REJECTED, FirTb, ToggleCounter, bound_reachable,
    burst_pause, check_outputs, check_switch, collect_signals, cover, params_from_env, random_samples,
    random_taps, required_cover_points, spaced_pause, stall_pause, stall_reachable_passes,
    taps_with_abs_sum)

# Named fixed seeds, one per test.
SEED_PROGRAM_STREAM = 0x5EED0001
SEED_THROUGHPUT = 0x5EED0002
SEED_STALLS = 0x5EED0003
SEED_RESET = 0x5EED0004
SEED_COMMIT_STREAMING = 0x5EED0005
SEED_COMMIT_STALLED = 0x5EED0006
SEED_BOUND = 0x5EED0007
SEED_FULL_SCALE = 0x5EED0008
SEED_ERRORS = 0x5EED0009
SEED_CHANNEL_ORDER = 0x5EED000A
SEED_IDLE_TOGGLES = 0x5EED000B
SEED_SQNR = 0x5EED000C
SIM_SEED = 20261218

SQNR_SAMPLES = 2000
SQNR_TOLERANCE_DB = 1.0
IDLE_CYCLES = 200
STALL_CHUNK_SAMPLES = 40
STALL_RANDOM_CHUNKS = 4
MEASUREMENTS = {}

# Datapath registers the specification names; the idle-toggle walk must find every one.
DATAPATH_REGISTERS = ["sbuf_mem", "lane_x_s2", "lane_b_s2", "lane_prod_s3", "lane_acc_s4"]


def log(dut, text):
    dut._log.info(text)


def record(name, value):
    MEASUREMENTS[name] = value


def alternating_taps(params):
    """b_i = -M, +M, -M, ... at the largest M that keeps N*M within the bound."""
    magnitude = min((1 << (params.BCOEFF - 1)) - 1, (params.sum_bound - 1) // params.N)
    return [-magnitude if index % 2 == 0 else magnitude for index in range(params.N)]


async def stream_and_check(tb, taps, qout, count, label):
    """Stream `count` random samples with the current flow settings; scoreboard the epoch."""
    tb.send(random_samples(tb.params, tb.rng, count))
    await tb.drain()
    return check_outputs(tb.params, tb.monitor.epoch, taps, qout, label=label)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_program_and_stream(dut):
    """Program taps and Qout, commit, read back, stream with random gaps and backpressure."""
    tb = FirTb(dut, SEED_PROGRAM_STREAM, 120000, "test_program_and_stream")
    params, rng = tb.params, tb.rng
    await tb.reset()
    await tb.check_reset_registers()
    for round_index in range(2):
        taps = random_taps(params, rng)
        qout = params.qout_reset if round_index == 0 else rng.randint(0, params.BACC - 1)
        await tb.program(taps, qout)
        await tb.check_registers(taps, qout, status=0)
        await tb.commit()
        status = await tb.wait_not_busy()
        assert status == 0, f"STATUS 0x{status:x} after an accepted commit, expected 0"
        await tb.check_registers(taps, qout, status=0)
        tb.set_random_flow(source_busy=0.3, sink_busy=0.3)
        await stream_and_check(tb, taps, qout, 150, f"round {round_index}")
        if round_index == 0:
            # Reset in the middle of a stream: what left before it matches, the rest is dropped.
            tb.send(random_samples(params, rng, 100))
            await tb.wait_accepted(len(tb.monitor.epoch.samples) + 40, 5000)
            old = await tb.reset()
            check_outputs(params, old, taps, qout, complete=False, label="before the reset")
            await tb.check_reset_registers()


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_throughput_latency(dut):
    """P cycles per output at full rate; latency P + K with one sample every P or more cycles."""
    tb = FirTb(dut, SEED_THROUGHPUT, 60000, "test_throughput_latency")
    params, rng = tb.params, tb.rng
    await tb.reset()
    taps = random_taps(params, rng)
    qout = params.qout_reset
    await tb.load_bank(taps, qout)

    tb.set_full_rate()
    count = 48
    await stream_and_check(tb, taps, qout, count, "full rate")
    epoch = tb.monitor.epoch
    steady = 6
    out_gaps = [b - a for a, b in zip(epoch.m_edges[steady:], epoch.m_edges[steady + 1:])]
    in_gaps = [b - a for a, b in zip(epoch.s_edges[steady:], epoch.s_edges[steady + 1:])]
    log(dut, f"full rate: output gaps {sorted(set(out_gaps))}, input gaps {sorted(set(in_gaps))}, P = {params.P}")
    record("cycles_per_output", sorted(set(out_gaps)))
    assert all(gap == params.P for gap in out_gaps), (
        f"cycles between outputs at full rate {out_gaps}, expected P = {params.P} every time")
    assert all(gap == params.P for gap in in_gaps), (
        f"cycles between accepted samples at full rate {in_gaps}, expected P = {params.P}")

    # Reset in the middle of a full-rate stream, then measure the latency.
    tb.send(random_samples(params, rng, 30))
    await tb.wait_accepted(len(epoch.samples) + 10, 2000)
    await tb.reset()
    await tb.load_bank(taps, qout)
    tb.source.set_pause_generator(spaced_pause(rng, params.P, 3))
    await stream_and_check(tb, taps, qout, 40, "spaced")
    epoch = tb.monitor.epoch
    spacing = [b - a for a, b in zip(epoch.s_edges, epoch.s_edges[1:])]
    assert all(gap >= params.P for gap in spacing), f"testbench spacing {spacing} below P"
    assert params.P in spacing, f"no sample spaced exactly P = {params.P} cycles: {spacing}"
    latencies = [m - s for s, m in zip(epoch.s_edges, epoch.m_edges)]
    log(dut, f"latency {sorted(set(latencies))} edges, expected P + K = {params.latency}")
    record("latency", sorted(set(latencies)))
    assert all(latency == params.latency for latency in latencies), (
        f"latencies {latencies}, expected P + K = {params.latency} for every sample")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_stall_every_pass(dut):
    """m_axis stalls that freeze the engine at every pass index, the ragged last pass included."""
    tb = FirTb(dut, SEED_STALLS, 200000, "test_stall_every_pass")
    params, rng = tb.params, tb.rng
    await tb.reset()
    taps = random_taps(params, rng)
    qout = params.qout_reset
    await tb.load_bank(taps, qout)
    # Directed sweep: with m_axis held, three samples back to back fill the output buffer and
    # the round stage; a fourth sample sent `delay` cycles later is at a pass that moves with
    # the delay when the engine freezes.
    tb.source.clear_pause_generator()
    tb.source.pause = False
    delay = 0
    delay_limit = 3 * (params.P + params.K) + 8
    reachable = stall_reachable_passes(params)
    while any(tb.monitor.stall_cycles[index] == 0 for index in reachable) and delay < delay_limit:
        tb.hold_m_axis(True)
        start = len(tb.monitor.epoch.samples)
        tb.send(random_samples(params, rng, 3))
        await tb.wait_accepted(start + 3, 100)
        await tb.cycles(delay)
        tb.send(random_samples(params, rng, 3))
        await tb.cycles(2 * (params.P + params.K) + 8)
        tb.hold_m_axis(False)
        await tb.drain()
        delay += 1
    log(dut, f"directed sweep: stall cycles per pass index {tb.monitor.stall_cycles} after {delay} delays")
    # Random source gaps and long random m_axis stalls on top.
    tb.sink.set_pause_generator(stall_pause(rng, params.P, 3 * params.P + params.K + 4, params.P + 1))
    tb.source.set_pause_generator(burst_pause(rng, 0.4, params.P))
    for _ in range(STALL_RANDOM_CHUNKS):
        tb.send(random_samples(params, rng, STALL_CHUNK_SAMPLES))
        await tb.wait_accepted(len(tb.monitor.epoch.samples) + STALL_CHUNK_SAMPLES,
                               STALL_CHUNK_SAMPLES * 20 * (params.P + params.K))
    await tb.drain()
    check_outputs(params, tb.monitor.epoch, taps, qout, label="stalls")
    log(dut, f"stall cycles per pass index {tb.monitor.stall_cycles}")
    record("stall_cycles_per_pass", list(tb.monitor.stall_cycles))
    reachable = stall_reachable_passes(params)
    missing = [index for index in reachable if tb.monitor.stall_cycles[index] == 0]
    assert not missing, f"no stall at pass indices {missing} (reachable: {reachable})"
    beyond = [index for index in range(params.P) if index not in reachable and tb.monitor.stall_cycles[index]]
    assert not beyond, f"stalls at pass indices {beyond}, which the advance equation excludes"
    if params.R < params.L and params.P - 1 in reachable:
        assert COVER_COUNTS.get("ragged pass stalled", 0) > 0, "ragged last pass never stalled"

    # Reset while the engine is frozen, then a short stream against a fresh model.
    tb.send(random_samples(params, rng, 30))
    await tb.wait_accepted(len(tb.monitor.epoch.samples) + 15, 5000)
    old = await tb.reset()
    check_outputs(params, old, taps, qout, complete=False, label="before the reset")
    await tb.load_bank(taps, qout)
    await stream_and_check(tb, taps, qout, 40, "after the reset")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_reset_while_streaming(dut):
    """Asynchronous reset mid-stream: outputs idle, registers at reset, fresh history after."""
    tb = FirTb(dut, SEED_RESET, 120000, "test_reset_while_streaming")
    params, rng = tb.params, tb.rng
    await tb.reset()
    for round_index in range(3):
        taps = random_taps(params, rng)
        qout = rng.randint(0, params.BACC - 1)
        await tb.load_bank(taps, qout)
        tb.set_random_flow(source_busy=0.2, sink_busy=0.4 if round_index == 1 else 0.2)
        tb.send(random_samples(params, rng, 120))
        await tb.wait_accepted(rng.randint(10, 60), 8000)
        before_hits = COVER_COUNTS.get("reset while streaming", 0)
        old = await tb.reset()
        assert COVER_COUNTS.get("reset while streaming", 0) > before_hits, "reset did not land mid-stream"
        check_outputs(params, old, taps, qout, complete=False, label=f"round {round_index} before reset")
        # Nothing that was in flight may come out after the reset.
        await tb.check_no_output(params.latency + 20)
        assert not tb.monitor.epoch.samples and not tb.monitor.epoch.words
        await tb.check_reset_registers()
        # History is zero: a fresh model matches the next stream exactly.
        new_taps = random_taps(params, rng)
        await tb.load_bank(new_taps, params.qout_reset)
        await stream_and_check(tb, new_taps, params.qout_reset, 50, f"round {round_index} after reset")
        await tb.reset()


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_commit_while_streaming(dut):
    """Set B committed while set A streams: one switch index s with c_w - 2 <= s <= c_r.

    The COMMIT write is delayed by 0..P-1 extra cycles over the rounds, so the end of the
    check lands at every phase of the pass sequence.
    """
    tb = FirTb(dut, SEED_COMMIT_STREAMING, 200000, "test_commit_while_streaming")
    params, rng = tb.params, tb.rng
    await tb.reset()
    windows = []
    for round_index in range(max(params.P, 2)):
        if round_index == 1:
            # Reset in the middle of a stream between two rounds.
            tb.send(random_samples(params, rng, 60))
            await tb.wait_accepted(len(tb.monitor.epoch.samples) + 20, 5000)
        if round_index > 0:
            await tb.reset()
        bank_a = (random_taps(params, rng), rng.randint(max(0, params.qout_reset - 2), params.qout_reset))
        bank_b = (random_taps(params, rng), rng.randint(max(0, params.qout_reset - 2), params.qout_reset))
        await tb.load_bank(*bank_a)
        tb.set_random_flow(source_busy=0.2, sink_busy=0.2)
        tb.send(random_samples(params, rng, 80 + params.N))
        await tb.wait_accepted(20, 8000)
        await tb.program(*bank_b)
        await tb.cycles(round_index % params.P)
        await tb.commit()
        status = await tb.wait_not_busy()
        assert status == 0, f"STATUS 0x{status:x} after committing an accepted set"
        assert not tb.source.empty(), "stream ended before the commit finished: not a mid-stream commit"
        await tb.drain()
        epoch = tb.monitor.epoch
        c_w, c_r = epoch.commit_window(epoch.last_commit_write())
        low, high = check_switch(params, epoch, bank_a, bank_b, c_w, c_r, label=f"round {round_index}")
        windows.append({"c_w": c_w, "c_r": c_r, "s_range": [low, high]})
        log(dut, f"round {round_index}: switch index in [{low}, {high}], c_w = {c_w}, c_r = {c_r}")
        assert len(epoch.swap_edges) == 2, f"{len(epoch.swap_edges)} swaps, expected 2 (A and B)"
    record("commit_while_streaming", windows)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_commit_while_m_axis_stalled(dut):
    """Commit with m_axis held and the pipeline full: BUSY stays 1 until released, clean switch."""
    tb = FirTb(dut, SEED_COMMIT_STALLED, 100000, "test_commit_while_m_axis_stalled")
    params, rng = tb.params, tb.rng
    await tb.reset()
    bank_a = (random_taps(params, rng), params.qout_reset)
    bank_b = (random_taps(params, rng), params.qout_reset)
    await tb.load_bank(*bank_a)
    tb.set_full_rate()
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 60))
    await tb.wait_frozen(2000)
    await tb.program(*bank_b)
    swaps_before = tb.monitor.swap_count
    await tb.commit()
    for _ in range(8 + params.N // 4):
        status = await tb.read_ok(REG_STATUS)
        assert status & STATUS_BUSY, f"STATUS 0x{status:x}: BUSY dropped while m_axis is stalled"
    assert tb.monitor.swap_count == swaps_before, "swap while the engine was frozen"
    assert int(dut.u_stream_ctl.ctl_advance.value) == 0, "engine not frozen any more"
    tb.sink.set_pause_generator(burst_pause(rng, 0.2, 4))
    status = await tb.wait_not_busy()
    assert status == 0, f"STATUS 0x{status:x} after the stalled commit"
    await tb.drain()
    epoch = tb.monitor.epoch
    c_w, c_r = epoch.commit_window(epoch.last_commit_write())
    low, high = check_switch(params, epoch, bank_a, bank_b, c_w, c_r, label="stalled commit")
    log(dut, f"stalled commit: switch index in [{low}, {high}], c_w = {c_w}, c_r = {c_r}")
    record("commit_while_stalled", {"c_w": c_w, "c_r": c_r, "s_range": [low, high]})
    assert COVER_COUNTS.get("swap while m_axis stalled", 0) > 0, "cover point swap while m_axis stalled missed"

    # Reset while frozen with a full pipeline, then recover.
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 30))
    await tb.wait_frozen(2000)
    await tb.reset()
    await tb.check_reset_registers()
    tb.set_random_flow()
    await tb.load_bank(*bank_b)
    await stream_and_check(tb, *bank_b, 40, "after the reset")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_commit_bound(dut):
    """sum|b| = bound - 1 accepted; sum = bound rejected (old set kept); a good commit clears it."""
    tb = FirTb(dut, SEED_BOUND, 120000, "test_commit_bound")
    params, rng = tb.params, tb.rng
    await tb.reset()
    qout = params.qout_reset
    if not bound_reachable(params):
        # N * 2^(BCOEFF-1) is below the bound: every representable set is accepted.
        largest = [-(1 << (params.BCOEFF - 1))] * params.N
        log(dut, f"bound {params.sum_bound} unreachable: largest sum {tap_abs_sum(largest)} accepted")
        await tb.load_bank(largest, qout, expect_accept=True)
        tb.set_random_flow()
        await stream_and_check(tb, largest, qout, 60, "largest set")
        tb.send(random_samples(params, rng, 30))
        await tb.wait_accepted(len(tb.monitor.epoch.samples) + 10, 3000)
        await tb.reset()
        await tb.check_reset_registers()
        return

    at_bound = taps_with_abs_sum(params, params.sum_bound - 1, rng)
    over_bound = taps_with_abs_sum(params, params.sum_bound, rng)
    good = random_taps(params, rng)
    await tb.load_bank(at_bound, qout, expect_accept=True)
    cover("accept at bound")
    tb.set_random_flow()
    tb.send(random_samples(params, rng, 60))
    await tb.drain()
    await tb.load_bank(over_bound, qout, expect_accept=False)
    cover("reject at bound+1")
    await tb.check_registers(over_bound, qout, status=STATUS_REJECTED)
    tb.send(random_samples(params, rng, 60))
    await tb.drain()
    check_outputs(params, tb.monitor.epoch, at_bound, qout, label="after the rejection")

    # REJECTED keeps its value while the next check runs, then clears on the swap.
    await tb.program(good, qout)
    await tb.commit()
    status = await tb.read_ok(REG_STATUS)
    assert status == STATUS_BUSY | STATUS_REJECTED, (
        f"STATUS 0x{status:x} right after the commit, expected BUSY and REJECTED")
    status = await tb.wait_not_busy()
    assert status == 0, f"STATUS 0x{status:x} after a good commit, expected REJECTED cleared"
    tb.send(random_samples(params, rng, 60))
    await tb.drain()
    epoch = tb.monitor.epoch
    c_w, c_r = epoch.commit_window(epoch.last_commit_write())
    check_switch(params, epoch, (at_bound, qout), (good, qout), c_w, c_r, label="good after rejected")

    # Reset mid-stream: the active bank is zero; an over-bound commit then leaves it zero.
    tb.send(random_samples(params, rng, 60))
    await tb.wait_accepted(len(epoch.samples) + 20, 5000)
    await tb.reset()
    await tb.check_reset_registers()
    await tb.load_bank(over_bound, qout, expect_accept=False)
    await stream_and_check(tb, [0] * params.N, params.qout_reset, 40, "zero bank after rejection")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_full_scale_negative(dut):
    """-2^(BIN-1) on every sample against alternating-sign full-magnitude taps; saturation."""
    tb = FirTb(dut, SEED_FULL_SCALE, 120000, "test_full_scale_negative")
    params, rng = tb.params, tb.rng
    taps = alternating_taps(params)
    most_negative = -(1 << (params.BIN - 1))
    most_positive = (1 << (params.BIN - 1)) - 1
    out_max = (1 << (params.BOUT - 1)) - 1
    out_min = -(1 << (params.BOUT - 1))
    cases = [
        ("full-scale negative, aligned Qout", [most_negative] * 80, params.qout_reset),
        ("full-scale negative, Qout 0", [most_negative] * 80, 0),
        ("alternating full scale", [most_negative if i % 2 == 0 else most_positive for i in range(80)],
         params.qout_reset),
    ]
    saturated_total = 0
    await tb.reset()
    for index, (label, samples, qout) in enumerate(cases):
        await tb.load_bank(taps, qout)
        tb.set_random_flow()
        tb.send(samples)
        await tb.drain()
        outputs = check_outputs(params, tb.monitor.epoch, taps, qout, label=label)
        saturated = sum(1 for value in outputs if value in (out_max, out_min))
        saturated_total += saturated
        log(dut, f"{label}: {saturated} of {len(outputs)} outputs saturated")
        # Reset mid-stream between the cases (history back to zero for the next one).
        tb.send([most_negative] * 40)
        await tb.wait_accepted(len(tb.monitor.epoch.samples) + 10, 3000)
        await tb.reset()
    assert saturated_total > 0, "no output saturated: the scenario did not reach saturation"


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_error_responses(dut):
    """SLVERR on unmapped offsets, STATUS writes, locked shadow and QOUT range; partial WSTRB."""
    tb = FirTb(dut, SEED_ERRORS, 150000, "test_error_responses")
    params, rng = tb.params, tb.rng
    await tb.reset()
    coeff_mask = (1 << params.BCOEFF) - 1
    qout_mask = (1 << params.qout_width) - 1
    bank_a = (random_taps(params, rng), params.qout_reset)
    await tb.load_bank(*bank_a)
    snapshot = await tb.read_registers()

    unmapped = [0x00C, 0x010, 0x3FC, REG_COEFF_BASE + 4 * params.N, 0xFFC]
    for addr in unmapped:
        data, resp = await tb.read(addr)
        assert resp == RESP_SLVERR and data == 0, f"read 0x{addr:03x}: resp {resp} data 0x{data:x}, expected SLVERR 0"
        resp = await tb.write(addr, rng.getrandbits(32))
        assert resp == RESP_SLVERR, f"write 0x{addr:03x}: resp {resp}, expected SLVERR"
    resp = await tb.write(REG_STATUS, 0xFFFFFFFF)
    assert resp == RESP_SLVERR, f"write STATUS: resp {resp}, expected SLVERR"
    data = await tb.read_ok(REG_COMMIT)
    assert data == 0, f"COMMIT reads 0x{data:x}, expected 0"
    assert await tb.read_registers() == snapshot, "an error write changed a register"

    # QOUT range check on the field; unused bits ignored.
    qout_now = snapshot[1]
    for value in range(params.BACC, qout_mask + 1):
        resp = await tb.write(REG_QOUT, value)
        assert resp == RESP_SLVERR, f"QOUT = {value} (> BACC-1): resp {resp}, expected SLVERR"
        assert await tb.read_ok(REG_QOUT) == qout_now, f"QOUT changed by the rejected value {value}"
    valid_qout = rng.randint(0, params.BACC - 1)
    await tb.write_ok(REG_QOUT, (rng.getrandbits(32 - params.qout_width) << params.qout_width) | valid_qout)
    assert await tb.read_ok(REG_QOUT) == valid_qout, "QOUT unused bits not ignored"

    # COEFF unused bits ignored, reads sign-extended; partial WSTRB byte by byte.
    shadow = list(snapshot[2])
    for index in rng.sample(range(params.N), min(params.N, 4)):
        value = rng.getrandbits(32)
        await tb.write_ok(REG_COEFF_BASE + 4 * index, value)
        shadow[index] = to_unsigned(to_signed(value, params.BCOEFF), 32)
        assert await tb.read_ok(REG_COEFF_BASE + 4 * index) == shadow[index], f"COEFF[{index}] image"
        for lane in rng.sample(range(4), 4):
            byte = rng.getrandbits(8)
            resp = await tb.write_byte(REG_COEFF_BASE + 4 * index, lane, byte)
            assert resp == RESP_OKAY, f"COEFF[{index}] byte {lane}: resp {resp}"
            merged = (shadow[index] & ~(0xFF << (8 * lane))) | (byte << (8 * lane))
            shadow[index] = to_unsigned(to_signed(merged & coeff_mask, params.BCOEFF), 32)
            image = await tb.read_ok(REG_COEFF_BASE + 4 * index)
            assert image == shadow[index], (
                f"COEFF[{index}] after byte {lane} = 0x{byte:02x}: 0x{image:08x}, expected 0x{shadow[index]:08x}")
    # Partial WSTRB on QOUT: the merged field is range checked.
    for lane in range(4):
        byte = rng.getrandbits(8)
        merged = ((valid_qout & ~(0xFF << (8 * lane))) | (byte << (8 * lane))) & qout_mask
        resp = await tb.write_byte(REG_QOUT, lane, byte)
        if merged <= params.BACC - 1:
            assert resp == RESP_OKAY, f"QOUT byte {lane} = 0x{byte:02x}: resp {resp}, expected OKAY"
            valid_qout = merged
        else:
            assert resp == RESP_SLVERR, f"QOUT byte {lane} = 0x{byte:02x}: merged {merged}, expected SLVERR"
        assert await tb.read_ok(REG_QOUT) == valid_qout, f"QOUT after byte {lane}"
    # A set within the bound for the locked commit below (the byte writes may exceed it).
    bank_b = (random_taps(params, rng), valid_qout)
    await tb.program(*bank_b)

    # COMMIT without byte 0 strobed, or with START clear: no commit.
    swaps = tb.monitor.swap_count
    for lane in (1, 2, 3):
        resp = await tb.write_byte(REG_COMMIT, lane, 0xFF)
        assert resp == RESP_OKAY, f"COMMIT byte {lane}: resp {resp}"
        status = await tb.read_ok(REG_STATUS)
        assert not status & STATUS_BUSY, f"COMMIT with only byte {lane} strobed started a commit"
    await tb.write_ok(REG_COMMIT, 0xFFFFFFFE)
    status = await tb.read_ok(REG_STATUS)
    assert not status & STATUS_BUSY, "COMMIT with START clear started a commit"
    await tb.cycles(2 * params.N + 10)
    assert tb.monitor.swap_count == swaps, "a COMMIT write without START swapped the bank"

    # Shadow lock while BUSY: hold m_axis with a full pipeline so the swap waits.
    tb.set_full_rate()
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 40))
    await tb.wait_frozen(2000)
    locked_shadow = await tb.read_registers()
    # The COEFF write is queued behind the COMMIT, so it reaches the core right after its B.
    commit_task = cocotb.start_soon(tb.write(REG_COMMIT, 1))
    tap_task = cocotb.start_soon(tb.write(REG_COEFF_BASE, ~shadow[0]))
    assert await commit_task == RESP_OKAY, "COMMIT write not OKAY"
    assert await tap_task == RESP_SLVERR, "COEFF write right after COMMIT not SLVERR"
    status = await tb.read_ok(REG_STATUS)
    assert status & STATUS_BUSY, f"STATUS 0x{status:x} while the swap waits, expected BUSY"
    for addr, value in [(REG_COEFF_BASE + 4 * (params.N - 1), 1), (REG_QOUT, 1), (REG_COMMIT, 1)]:
        resp = await tb.write(addr, value)
        assert resp == RESP_SLVERR, f"write 0x{addr:03x} while BUSY: resp {resp}, expected SLVERR"
    resp = await tb.write_byte(REG_COEFF_BASE, 0, 0x5A)
    assert resp == RESP_SLVERR, f"byte write to COEFF[0] while BUSY: resp {resp}, expected SLVERR"
    during = await tb.read_registers()
    assert during[0] & STATUS_BUSY, "BUSY dropped while m_axis is stalled"
    assert during[1:] == locked_shadow[1:], "a write while BUSY changed the shadow"
    tb.hold_m_axis(False)
    status = await tb.wait_not_busy()
    assert status == 0, f"STATUS 0x{status:x} after the locked commit"
    await tb.drain()
    epoch = tb.monitor.epoch
    c_w, c_r = epoch.commit_window(epoch.last_commit_write())
    check_switch(params, epoch, bank_a, bank_b, c_w, c_r, label="locked commit")

    # Reset while BUSY: STATUS and the banks return to their reset values.
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 40))
    await tb.wait_frozen(2000)
    await tb.commit()
    assert (await tb.read_ok(REG_STATUS)) & STATUS_BUSY, "BUSY not set by the commit"
    await tb.reset()
    await tb.check_reset_registers()


@cocotb.test()
async def test_axil_channel_order(dut):
    """AW before W, W before AW, both together; B and R held until READY; WSTRB 0; addr bits 1:0."""
    tb = FirTb(dut, SEED_CHANNEL_ORDER, 60000, "test_axil_channel_order", axil_master=False)
    params, rng = tb.params, tb.rng
    bus = tb.raw
    await tb.reset()
    orders = ["aw_first", "w_first", "together"]
    expected = {}
    for step in range(12):
        index = rng.randrange(params.N)
        tap = rng.randint(-(1 << (params.BCOEFF - 1)), (1 << (params.BCOEFF - 1)) - 1)
        addr = REG_COEFF_BASE + 4 * index + rng.randint(0, 3)   # bits 1:0 are ignored
        resp = await bus.write(addr, tap, order=orders[step % 3], gap=rng.randint(0, 3),
                               b_delay=rng.randint(0, 4))
        assert resp == RESP_OKAY, f"write COEFF[{index}] ({orders[step % 3]}): resp {resp}"
        expected[index] = tap
        data, resp = await bus.read(REG_COEFF_BASE + 4 * index + rng.randint(0, 3), r_delay=rng.randint(0, 4))
        assert resp == RESP_OKAY and data == to_unsigned(tap, 32), (
            f"COEFF[{index}] reads 0x{data:08x} resp {resp} after a {orders[step % 3]} write, expected {tap}")
    # WSTRB = 0: OKAY and nothing changes.
    index = next(iter(expected))
    resp = await bus.write(REG_COEFF_BASE + 4 * index, ~expected[index], strb=0, order="w_first", gap=2)
    assert resp == RESP_OKAY, f"WSTRB = 0: resp {resp}, expected OKAY"
    data, _ = await bus.read(REG_COEFF_BASE + 4 * index)
    assert data == to_unsigned(expected[index], 32), "WSTRB = 0 changed COEFF"
    resp = await bus.write(REG_COMMIT, 0xFFFFFFFF, strb=0, order="aw_first", gap=1)
    assert resp == RESP_OKAY, f"COMMIT with WSTRB = 0: resp {resp}"
    data, _ = await bus.read(REG_STATUS)
    assert data == 0, f"COMMIT with WSTRB = 0 started a commit (STATUS 0x{data:x})"
    # Error responses in every channel order as well.
    for order in orders:
        resp = await bus.write(0x00C, 0x1234, order=order, gap=1, b_delay=2)
        assert resp == RESP_SLVERR, f"unmapped write ({order}): resp {resp}"
    data, resp = await bus.read(0xFFC, r_delay=3)
    assert resp == RESP_SLVERR and data == 0, f"unmapped read: resp {resp} data 0x{data:x}"
    # Reset with a B response waiting: BVALID drops, the registers return to reset.
    await bus.hold_write_response(REG_COEFF_BASE, 7)
    await tb.reset()
    for index in range(params.N):
        data, resp = await bus.read(REG_COEFF_BASE + 4 * index)
        assert resp == RESP_OKAY and data == 0, f"COEFF[{index}] 0x{data:x} after reset"
    data, _ = await bus.read(REG_QOUT)
    assert data == params.qout_reset, f"QOUT {data} after reset, expected {params.qout_reset}"
    data, _ = await bus.read(REG_STATUS)
    assert data == 0, f"STATUS 0x{data:x} after reset"


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_zero_toggles_idle(dut):
    """With s_axis idle and the pipeline drained no signal of the core changes."""
    tb = FirTb(dut, SEED_IDLE_TOGGLES, 60000, "test_zero_toggles_idle")
    params, rng = tb.params, tb.rng
    await tb.reset()
    signals = collect_signals(dut)
    names = [name for name, _ in signals]
    missing = [register for register in DATAPATH_REGISTERS if not any(register in name for name in names)]
    assert not missing, f"hierarchy walk found {len(signals)} signals but not {missing}"
    log(dut, f"idle-toggle check over {len(signals)} signals")
    record("idle_signals", len(signals))
    # The counter itself must see the datapath move while samples flow.
    taps = random_taps(params, rng)
    await tb.load_bank(taps, params.qout_reset)
    tb.set_full_rate()
    tb.send(random_samples(params, rng, 20))
    counter = ToggleCounter(signals)
    await counter.count(dut.aclk, 10 * params.P)
    moving = [register for register in DATAPATH_REGISTERS
              if not any(register in name for name in counter.toggles)]
    assert not moving, f"toggle counter saw no change of {moving} while streaming"
    await tb.drain()
    await tb.reset()
    counts = []
    for round_index in range(2):
        taps = random_taps(params, rng)
        await tb.load_bank(taps, params.qout_reset)
        tb.set_random_flow()
        await stream_and_check(tb, taps, params.qout_reset, 60, f"round {round_index}")
        tb.set_full_rate()
        await tb.cycles(params.latency + 10)
        counts.append(await check_idle_toggles(dut, signals, IDLE_CYCLES, f"round {round_index}"))
        await RisingEdge(dut.aclk)
        if round_index == 0:
            tb.set_random_flow()
            tb.send(random_samples(params, rng, 40))
            await tb.wait_accepted(15, 3000)
            await tb.reset()
    record("idle_toggles", counts)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_sqnr_design_sets(dut):
    """SQNR of the three designed sets within 1 dB of the prediction, outputs bit-exact."""
    import fir_sqnr

    tb = FirTb(dut, SEED_SQNR, 400000, "test_sqnr_design_sets")
    params, rng = tb.params, tb.rng
    await tb.reset()
    results = []
    for set_index, (name, _float_taps, int_taps, qout) in enumerate(fir_sqnr.design_coeff_sets(params)):
        if set_index == 1:
            # Reset in the middle of a stream before this set.
            tb.set_random_flow()
            tb.send(random_samples(params, rng, 40))
            await tb.wait_accepted(len(tb.monitor.epoch.samples) + 15, 3000)
        await tb.reset()
        await tb.load_bank(int_taps, qout)
        tb.set_full_rate()
        x_float, x_int = fir_sqnr.test_input(params, SQNR_SAMPLES, SEED_SQNR + set_index)
        tb.send(x_int)
        await tb.drain(limit_cycles=SQNR_SAMPLES * (params.P + 2) + 1000)
        outputs = check_outputs(params, tb.monitor.epoch, int_taps, qout, label=name)
        reference = signal.lfilter(np.asarray(int_taps, dtype=float) / (1 << (params.BCOEFF - 1)), 1.0, x_float)
        measured = fir_sqnr.measured_sqnr_db(outputs, reference, params, qout)
        predicted = fir_sqnr.predicted_sqnr_db(params, int_taps, qout, float(np.var(x_float)))
        log(dut, f"{name}: measured {measured:.2f} dB, predicted {predicted:.2f} dB")
        results.append({"set": name, "measured_db": round(measured, 3), "predicted_db": round(predicted, 3)})
        assert abs(measured - predicted) <= SQNR_TOLERANCE_DB, (
            f"{name}: measured SQNR {measured:.2f} dB vs predicted {predicted:.2f} dB, beyond 1 dB")
    record("sqnr", results)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_cover_summary(dut):
    """Every required cover point of this parameter set was hit by the tests above."""
    await cover_summary(dut, required_cover_points(params_from_env()), MEASUREMENTS)


# --------------------------------------------------------------------------------------------
PARAMETER_SETS = {
    "defaults": {"N": 32, "BIN": 8, "BCOEFF": 12, "BACC": 24, "BOUT": 12, "L": 4},
    "n33_l4": {"N": 33, "BIN": 8, "BCOEFF": 12, "BACC": 24, "BOUT": 12, "L": 4},
    "n_eq_l": {"N": 4, "BIN": 8, "BCOEFF": 12, "BACC": 24, "BOUT": 12, "L": 4},
    # L = 1 also exercises s_axis pad bits (BIN = 10 in a 16-bit bus) and BACC = BIN + BCOEFF.
    "l1": {"N": 8, "BIN": 10, "BCOEFF": 12, "BACC": 22, "BOUT": 12, "L": 1},
    # P = 2 with a ragged last pass (R = 2) that the engine can freeze in.
    "n6_l4": {"N": 6, "BIN": 8, "BCOEFF": 12, "BACC": 24, "BOUT": 12, "L": 4},
}
ALL_TESTS = [
    "test_program_and_stream", "test_throughput_latency", "test_stall_every_pass",
    "test_reset_while_streaming", "test_commit_while_streaming", "test_commit_while_m_axis_stalled",
    "test_commit_bound", "test_full_scale_negative", "test_error_responses", "test_axil_channel_order",
    "test_zero_toggles_idle", "test_sqnr_design_sets", "test_cover_summary",
]


@pytest.mark.parametrize("name", list(PARAMETER_SETS))
def test_top_sim(name):
    parameters = PARAMETER_SETS[name]
    num_tests = firsim.run_cocotb("fir_top", firsim.rtl_sources() + firsim.checker_sources(), "test_top",
                                  f"top_{name}", parameters, SIM_SEED, testcase=ALL_TESTS,
                                  extra_env={"FIR_PARAMS": json.dumps(parameters)})
    assert num_tests == len(ALL_TESTS), f"{num_tests} cocotb tests ran, expected {len(ALL_TESTS)}"
