"""Top-level self-checking tests of cic_top, and the pytest entry that runs them per parameter set.

Every output word is compared bit for bit with the model (the SHIFT of each output frame within
the bounds of the specification); the tests also measure throughput and latency, count idle
toggles and comb activity, check the response against the sinc^ORDER formula and the float
reference, and count the test plan's cover points.
"""

import math
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import cicsim  # noqa: E402
import sigma_delta  # noqa: E402
from dsptb import check_idle_toggles, cover_summary  # noqa: E402
from cic_model import (  # noqa: E402
    REG_CTRL, REG_RATE, REG_SHIFT, REG_STATUS, RESP_OKAY, RESP_SLVERR, STATUS_ENABLED,
    STATUS_FRAME_ERR, STATUS_SAT, boxcar_kernel, dc_gain,
    impulse_response_from_outputs, impulse_response_stimulus, input_range, measured_magnitude,
    merge_bytes, sinc_response)
from cic_tb import (  # noqa: E402
    COVER_COUNTS, CicTb, ToggleCounter, burst_pause, check_epoch, collect_signals,
    cover, float_reference_check, run_model, stall_pause)

# Named fixed seeds, one per test.
SEED_PROGRAM_STREAM = 0xC1C10001
SEED_THROUGHPUT = 0xC1C10002
SEED_BACKPRESSURE = 0xC1C10003
SEED_RESET = 0xC1C10004
SEED_DISABLE = 0xC1C10005
SEED_RATE = 0xC1C10006
SEED_SHIFT = 0xC1C10007
SEED_DC = 0xC1C10008
SEED_FRAMES = 0xC1C10009
SEED_ERRORS = 0xC1C1000A
SEED_CHANNEL_ORDER = 0xC1C1000B
SEED_IDLE = 0xC1C1000C
SEED_RESPONSE = 0xC1C1000D
SEED_SINE = 0xC1C1000E

IDLE_CYCLES = 100
DC_CYCLE_CAP = 12000          # DC stream length cap, beyond the last integrator's first wrap
MEASUREMENTS = {}
REQUIRED_COVER = [
    "reset while streaming", "s_axis stalled by m_axis", "disable mid-frame",
    "start waited for drain", "shift switched mid-stream", "early tlast", "missing tlast",
    "sat", "last integrator wrapped", "rate 2", "rate rmax",
]


def log(dut, text):
    dut._log.info(text)


def record(name, value):
    MEASUREMENTS[name] = value


def mid_rate(params):
    """A middle R, not a power of two where RMAX allows, 23 at most (short runs)."""
    return max(2, min(params.RMAX, 2 + params.RMAX // 3, 23))


def small_rate(params, limit=64):
    """A rate for long tests on sets with a large RMAX."""
    return min(params.RMAX, limit)


def outputs_frames(rate, outputs):
    return rate * outputs


def note_rate(params, rate):
    if rate == 2:
        cover("rate 2")
    if rate == params.RMAX:
        cover("rate rmax")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_program_and_stream(dut):
    """Registers at reset, RATE and SHIFT programmed, random gaps and backpressure, bit-exact and
    within 1/2 LSB of the float reference; R = 2, a middle R and RMAX (or 64 at most)."""
    tb = CicTb(dut, SEED_PROGRAM_STREAM, 400000, "test_program_and_stream")
    params, rng = tb.params, tb.rng
    await tb.reset()
    await tb.check_reset_registers()
    rates = [2, mid_rate(params), small_rate(params)]
    for round_index, rate in enumerate(rates):
        shift = params.shift_reset if round_index == 0 else rng.randint(
            max(0, params.shift_reset - 3), params.BREG - 1)
        await tb.start(rate=rate, shift=shift)
        note_rate(params, rate)
        await tb.check_registers(status=STATUS_ENABLED)
        tb.set_random_flow(source_busy=0.3, sink_busy=0.3)
        result = await tb.stream_and_check(outputs_frames(rate, 12), f"R = {rate}")
        checked, worst = float_reference_check(params, tb.epoch, result)
        assert checked > 0, "no output compared with the float reference"
        log(dut, f"R = {rate}, SHIFT = {shift}: {len(result.frames)} frames, float reference "
                 f"worst {worst:.3f} LSB over {checked} words")
        await tb.check_status(enabled=True)
        if round_index == 0:
            # Reset in the middle of a stream: what left before it matches, the rest is dropped.
            tb.send_random(outputs_frames(rate, 20))
            await tb.wait_accepted(len(tb.epoch.s_beats) + 3 * rate * params.NCH, 20000)
            old = await tb.reset()
            check_epoch(params, old, complete=False, label="before the reset")
            await tb.check_reset_registers()
        await tb.clear_sticky()


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_throughput_latency(dut):
    """One input sample per cycle at full load for R = 2, a middle R and RMAX; the latency of
    every output word is 2*ORDER + 6 + channel, at full rate and with random source gaps."""
    tb = CicTb(dut, SEED_THROUGHPUT, 200000, "test_throughput_latency")
    params = tb.params
    await tb.reset()
    measured = {}
    for rate in sorted({2, mid_rate(params), params.RMAX}):
        long_run = rate * params.NCH > 2000
        outputs = 2 if long_run else 8
        for flow in (("full",) if long_run else ("full", "gaps")):
            await tb.reset()
            await tb.start(rate=rate)
            note_rate(params, rate)
            if flow == "full":
                tb.set_full_rate()
            else:
                tb.set_full_rate()
                tb.source.set_pause_generator(burst_pause(tb.rng, 0.4, 5))
            frames = outputs_frames(rate, outputs)
            result = await tb.stream_and_check(frames, f"R = {rate} {flow}")
            epoch = tb.epoch
            edges = epoch.s_edges()
            if flow == "full":
                gaps = sorted({b - a for a, b in zip(edges, edges[1:])})
                assert gaps == [1], f"R = {rate}: cycles between accepted samples {gaps}, expected 1"
                blocked = [e for e in epoch.blocked_edges if edges[0] <= e <= edges[-1]]
                assert not blocked, f"R = {rate}: s_axis_tready low at edges {blocked[:10]}"
            expected = [params.latency + channel for channel in range(params.NCH)]
            wrong = [(index, lat) for index, lat in enumerate(result.latencies) if lat != expected]
            assert not wrong, (f"R = {rate} {flow}: latencies {wrong[:4]}, expected {expected} "
                               "(edges from the last input of the decimating frame to m_axis_tvalid)")
            assert len(result.latencies) == outputs
            measured[f"R={rate} {flow}"] = sorted({lat[0] for lat in result.latencies})
            log(dut, f"R = {rate} {flow}: {len(edges)} samples, latency {measured[f'R={rate} {flow}']}")
    record("latency", measured)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_backpressure_stalls(dut):
    """Long random m_axis stalls stall s_axis; nothing dropped or duplicated; reset while held."""
    tb = CicTb(dut, SEED_BACKPRESSURE, 300000, "test_backpressure_stalls")
    params, rng = tb.params, tb.rng
    await tb.reset()
    rate = 2
    await tb.start(rate=rate)
    note_rate(params, rate)
    tb.source.set_pause_generator(burst_pause(rng, 0.2, 3))
    tb.sink.set_pause_generator(stall_pause(rng, 4, 6 * params.NCH + 20, params.NCH + 2))
    result = await tb.stream_and_check(outputs_frames(rate, 40), "stalls")
    epoch = tb.epoch
    blocked = [e for e in epoch.blocked_edges if epoch.s_beats[0]["edge"] <= e]
    assert blocked, "m_axis stalls never stalled s_axis"
    cover("s_axis stalled by m_axis", len(blocked))
    log(dut, f"stalls: {len(result.frames)} frames, s_axis blocked {len(blocked)} cycles")
    # Hold m_axis until s_axis stops, then reset with the pipeline full.
    tb.hold_m_axis(True)
    tb.send_random(outputs_frames(rate, 20))
    await tb.cycles(8 * params.NCH + 60)
    assert not int(dut.s_axis_tready.value), "s_axis_tready still high with m_axis held"
    old = await tb.reset()
    check_epoch(params, old, complete=False, label="before the reset")
    tb.hold_m_axis(False)
    await tb.start(rate=mid_rate(params))
    tb.set_random_flow()
    await tb.stream_and_check(outputs_frames(mid_rate(params), 8), "after the reset")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_reset_while_streaming(dut):
    """Asynchronous reset mid-stream: outputs idle, registers at reset, fresh state after."""
    tb = CicTb(dut, SEED_RESET, 300000, "test_reset_while_streaming")
    params, rng = tb.params, tb.rng
    await tb.reset()
    for round_index in range(3):
        rate = [2, mid_rate(params), small_rate(params)][round_index]
        await tb.start(rate=rate, shift=rng.randint(0, params.BREG - 1))
        tb.set_random_flow(source_busy=0.2, sink_busy=0.4 if round_index == 1 else 0.2)
        tb.send_random(outputs_frames(rate, 10))
        await tb.wait_accepted(rng.randint(rate * params.NCH, 4 * rate * params.NCH), 40000)
        before = COVER_COUNTS.get("reset while streaming", 0)
        old = await tb.reset()
        assert COVER_COUNTS.get("reset while streaming", 0) > before, "reset did not land mid-stream"
        check_epoch(params, old, complete=False, label=f"round {round_index} before reset")
        await tb.check_no_output(params.latency + params.NCH + 20)
        assert not tb.epoch.s_beats and not tb.epoch.m_beats
        await tb.check_reset_registers()
        # The enable after reset zeroes the state: a fresh model matches.
        await tb.start(rate=rate)
        await tb.stream_and_check(outputs_frames(rate, 6), f"round {round_index} after reset")
        await tb.check_status(enabled=True)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_disable_reenable(dut):
    """Disable mid-stream drops s_axis_tready at the write's execution edge, computed frames still
    leave, the partial frame is abandoned; re-enable clears every integrator and comb; a start
    while the pipeline is held waits with ENABLED = 0; s_axis_tready rises with ENABLED and, at
    full rate, stays high up to the disabling edge and falls exactly on it."""
    tb = CicTb(dut, SEED_DISABLE, 400000, "test_disable_reenable")
    params, rng = tb.params, tb.rng
    await tb.reset()
    rate = mid_rate(params)
    for round_index in range(3):
        await tb.start(rate=rate)
        run = tb.epoch.runs[-1]
        assert run.ready_edge == run.enable_edge + 2, (
            f"s_axis_tready rose at edge {run.ready_edge}, expected {run.enable_edge + 2} "
            "(two edges after the enabling write)")
        tb.set_random_flow(source_busy=0.2, sink_busy=0.2)
        tb.send_random(outputs_frames(rate, 8))
        await tb.wait_accepted(len(tb.epoch.s_beats) + rng.randint(2, 4) * rate * params.NCH + rng.randint(1, rate * params.NCH - 1), 40000)
        await tb.disable()
        disable_edge = tb.epoch.writes[-1]["exec_edge"]
        if params.NCH > 1 and not tb.epoch.s_beats[-1]["tlast"]:
            cover("disable mid-frame")
        elif params.NCH == 1:
            cover("disable mid-frame")
        await tb.drain(source=False)
        late = [b["edge"] for b in tb.epoch.s_beats if b["edge"] > disable_edge]
        assert not late, f"samples accepted after the disabling write executed: edges {late}"
        check_epoch(params, tb.epoch, label=f"round {round_index} disabled")
        status = await tb.read_ok(REG_STATUS)
        assert not status & STATUS_ENABLED, f"STATUS 0x{status:x} after disable"
        if round_index == 2:
            # The rest of the stream goes into a fresh run after the re-enable.
            await tb.enable()
            await tb.drain()
            check_epoch(params, tb.epoch, label="re-enabled")
            await tb.check_status(enabled=True)
            await tb.clear_sticky()
            await tb.disable()
        tb.source.clear()

    # Disable and enable back to back: the start waits until the pipeline is drained.
    await tb.enable()
    tb.set_full_rate()
    tb.send_random(outputs_frames(rate, 4))
    await tb.wait_accepted(len(tb.epoch.s_beats) + rate * params.NCH * 2 - 1, 20000)
    await tb.disable()
    await tb.enable(wait=False)
    run = tb.epoch.runs[-1]
    await tb.wait_enabled()
    assert run.ready_edge is not None and run.ready_edge >= run.enable_edge + 2
    if run.ready_edge > run.enable_edge + 2:
        cover("start waited for drain")
    await tb.drain()
    check_epoch(params, tb.epoch, label="back-to-back disable, enable")

    # A start while m_axis holds the pipeline: ENABLED stays 0 until it drains.
    tb.hold_m_axis(True)
    tb.send_random(outputs_frames(rate, 6))
    await tb.cycles(rate * params.NCH * 3 + 8 * params.NCH + 40)
    await tb.disable()
    tb.source.clear()
    await tb.enable(wait=False)
    for _ in range(4):
        status = await tb.read_ok(REG_STATUS)
        assert not status & STATUS_ENABLED, f"STATUS 0x{status:x}: started with the pipeline held"
        assert await tb.read_ok(REG_CTRL) == 1
    assert not int(dut.s_axis_tready.value)
    cover("start waited for drain")
    tb.hold_m_axis(False)
    await tb.wait_enabled()
    tb.set_random_flow()
    await tb.stream_and_check(outputs_frames(rate, 4), "after a held start")
    await tb.check_status(enabled=True)

    # s_axis_tready is a flop loaded with the next cycle's buffer room, RUN and ENABLE: it rises
    # with ENABLED (the monitor checks every run) and falls on the edge that executes ENABLE = 0,
    # not before. At full rate with m_axis free the buffer never fills, so from its rise to that
    # edge tready never drops.
    await tb.disable()
    await tb.start(rate=rate)
    run = tb.epoch.runs[-1]
    tb.set_full_rate()
    tb.send_random(outputs_frames(rate, 6))
    frame_beats = rate * params.NCH
    await tb.wait_accepted(len(tb.epoch.s_beats) + frame_beats + rng.randint(1, frame_beats), 20000)
    await tb.disable()
    disable_edge = tb.epoch.writes[-1]["exec_edge"]
    changes = [(edge, value) for edge, value in tb.epoch.ready_changes if run.ready_edge < edge]
    assert changes and changes[0] == (disable_edge, 0), (
        f"s_axis_tready changes {changes[:4]} after its rise at edge {run.ready_edge}: expected it "
        f"high until the disabling write's edge {disable_edge}, low from it on")
    assert tb.epoch.tready_after(disable_edge - 1) == 1 and tb.epoch.tready_after(disable_edge) == 0
    await tb.drain(source=False)
    check_epoch(params, tb.epoch, label="full-rate disable")
    tb.source.clear()


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_rate_changes(dut):
    """RATE: SLVERR while ENABLE = 1 (any value, any WSTRB) and out of range; a new R applies at
    the next enable; R = 2, R = RMAX and random values."""
    tb = CicTb(dut, SEED_RATE, 400000, "test_rate_changes")
    params, rng = tb.params, tb.rng
    await tb.reset()
    await tb.enable()
    for value in (2, params.RMAX, mid_rate(params), 0, params.RMAX + 1):
        await tb.write_err(REG_RATE, value)
    await tb.write_err(REG_RATE, 3, strb=0x2)
    assert await tb.read_ok(REG_RATE) == params.RMAX
    await tb.disable()
    bad = [0, 1, params.RMAX + 1, (1 << params.rate_width) - 1, 1 << params.rate_width,
           0x80000000 | 2, 0xFFFFFFFF]
    for value in bad:
        if 2 <= value <= params.RMAX:
            continue
        await tb.write_err(REG_RATE, value)
        assert await tb.read_ok(REG_RATE) == params.RMAX, f"RATE changed by {value:#x}"
    rates = [params.RMAX if params.RMAX * params.NCH <= 1024 else 64, 2,
             rng.randint(2, small_rate(params)), rng.randint(2, min(params.RMAX, 12))]
    for rate in rates:
        await tb.set_rate(rate)
        assert await tb.read_ok(REG_RATE) == rate
        await tb.enable()
        note_rate(params, rate)
        await tb.write_err(REG_RATE, 2 if rate != 2 else 3)
        tb.set_random_flow(source_busy=0.2, sink_busy=0.2)
        result = await tb.stream_and_check(outputs_frames(rate, 6), f"R = {rate}")
        assert all(frame.run.rate == rate for frame, *_ in result.frames[-6:])
        await tb.disable()
    await tb.check_registers()


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_shift_changes(dut):
    """SHIFT written at random times while streaming: every output frame uses one value, the
    old one if its channel-0 word left before the write executed, the new one if its decimating
    frame began after that; SHIFT 0 and BREG-1; out-of-range values SLVERR."""
    tb = CicTb(dut, SEED_SHIFT, 400000, "test_shift_changes")
    params, rng = tb.params, tb.rng
    await tb.reset()
    rate = 2 if params.NCH > 1 else 3
    await tb.start(rate=rate)
    tb.set_random_flow(source_busy=0.2, sink_busy=0.3, longest_burst=4)
    tb.send_random(outputs_frames(rate, 60))
    values = [0, params.BREG - 1] + [rng.randint(0, params.BREG - 1) for _ in range(10)]
    values += [params.shift_reset]
    for value in values:
        await tb.cycles(rng.randint(0, 3 * rate * params.NCH))
        await tb.set_shift(value)
        assert await tb.read_ok(REG_SHIFT) == value
    await tb.drain()
    result = check_epoch(params, tb.epoch, label="shift changes")
    used = [shift for _, shift, *_ in result.frames]
    switches = sum(1 for a, b in zip(used, used[1:]) if a != b)
    cover("shift switched mid-stream", switches)
    log(dut, f"{len(used)} frames, SHIFT switched {switches} times: {used}")
    assert switches >= 3, f"SHIFT switched only {switches} times in the stream"
    # Out of range: SLVERR, SHIFT unchanged.
    for value in (params.BREG, (1 << params.shift_width) - 1, 1 << params.shift_width, 0xFFFFFFFF):
        if value <= params.BREG - 1:
            continue
        await tb.write_err(REG_SHIFT, value)
    assert await tb.read_ok(REG_SHIFT) == params.shift_reset


# --------------------------------------------------------------------------------------------
def first_wraps(params, level):
    """Frames of constant `level` after which integrator k (1..ORDER) first leaves BREG bits:
    its exact value is level * C(n + k - 1, k)."""
    limit = 1 << (params.BREG - 1)

    def wrapped(n, k):
        value = level * math.comb(n + k - 1, k)
        return value < -limit or value > limit - 1

    needed = []
    for k in range(1, params.ORDER + 1):
        high = 1
        while not wrapped(high, k):
            high *= 2
        low = high // 2
        while low < high:
            mid = (low + high) // 2
            if wrapped(mid, k):
                high = mid
            else:
                low = mid + 1
        needed.append(low)
    return needed


@cocotb.test()
async def test_full_scale_dc(dut):
    """Most negative full-scale DC at R = RMAX long enough to wrap the integrators (every one
    where the cycle cap allows, always the last): outputs exact and, once settled, the most
    negative BREG value and output word; most positive DC likewise; SHIFT 0 saturates and sets
    SAT, which is write-one-to-clear."""
    tb = CicTb(dut, SEED_DC, 1200000, "test_full_scale_dc")
    params = tb.params
    low, high = input_range(params)
    await tb.reset()
    results = {}
    for level in (low, high):
        needed = first_wraps(params, level)
        every = needed[0] * params.NCH <= DC_CYCLE_CAP
        if level == low:
            rate = params.RMAX
            target = max([needed[-1]] + [n for n in needed if n * params.NCH <= DC_CYCLE_CAP])
        else:
            rate = small_rate(params)
            target = params.ORDER * (rate * params.D - 1) + 1
        frames = -(-target // rate) * rate
        await tb.reset()
        await tb.start(rate=rate)
        note_rate(params, rate)
        tb.set_full_rate()
        tb.send_channels([[level] * frames for _ in range(params.NCH)])
        await tb.drain(limit_cycles=frames * params.NCH + 10000)
        result = check_epoch(params, tb.epoch, label=f"DC {level} at R = {rate}")
        model = run_model(params, tb.epoch, tb.epoch.runs[-1])[0]
        wrapped = [count > 0 for count in model.wraps]
        frame, shift, values, saturated, _ = result.frames[-1]
        log(dut, f"DC {level} at R = {rate}: {frames} frames, integrators wrapped {wrapped} (first "
                 f"wraps after {needed} frames), last v {frame.frame.values}, y {values}")
        results[f"{level} R={rate}"] = {"frames": frames, "wrapped": wrapped, "y": values}
        if level == low:
            assert wrapped[-1], "the last integrator never wrapped"
            cover("last integrator wrapped")
            if every:
                assert all(wrapped), f"not every integrator wrapped: {wrapped}"
                cover("every integrator wrapped")
        settled = frames >= params.ORDER * (rate * params.D - 1) + 1
        if settled:
            gain = dc_gain(params.ORDER, rate, params.D)
            assert frame.frame.values == [level * gain] * params.NCH, "DC output not settled"
            if level == low and params.BIN > 1 and rate == params.RMAX:
                assert frame.frame.values[0] == -(1 << (params.BREG - 1))
                assert values[0] == -(1 << (params.BOUT - 1)) and not saturated
        await tb.check_status(enabled=True)
    record("full_scale_dc", results)
    # SHIFT 0: full-scale DC at the smallest R whose DC gain takes it beyond BOUT bits.
    await tb.clear_sticky()
    rate = next(r for r in range(2, params.RMAX + 1)
                if abs(low) * dc_gain(params.ORDER, r, params.D) > 1 << (params.BOUT - 1))
    await tb.start(rate=rate, shift=0)
    tb.set_random_flow()
    tb.send_channels([[low] * (params.ORDER * params.D * rate + 2 * rate) for _ in range(params.NCH)])
    await tb.drain()
    result = check_epoch(params, tb.epoch, label="DC saturating")
    assert result.saturated_frames, "no output saturated"
    cover("sat")
    status = await tb.check_status(enabled=True)
    assert status & STATUS_SAT
    await tb.write_ok(REG_STATUS, STATUS_SAT)
    assert not (await tb.read_ok(REG_STATUS)) & STATUS_SAT, "SAT not cleared by W1C"


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_frame_errors(dut):
    """Early and missing TLAST: FRAME_ERR (sticky, W1C), channel counter restart, no sample
    dropped, every output frame NCH words with m_axis_tlast on channel NCH-1; short frames
    that end decimating frames too close together hold s_axis off."""
    tb = CicTb(dut, SEED_FRAMES, 400000, "test_frame_errors")
    params, rng = tb.params, tb.rng
    await tb.reset()
    nch = params.NCH
    rate = 2
    await tb.start(rate=rate)
    tb.set_random_flow(source_busy=0.2, sink_busy=0.2)
    # Well-formed frames: no FRAME_ERR.
    await tb.stream_and_check(outputs_frames(rate, 4), "good frames")
    await tb.check_status(enabled=True)
    cases = []
    if nch > 1:
        cases.append(("early tlast", [tb.random_samples(rng.randint(1, nch - 1))]))
    cases.append(("missing tlast", [tb.random_samples(nch + rng.randint(1, nch))]))
    for label, bad in cases:
        good = [tb.random_samples(nch) for _ in range(3 * rate)]
        tb.send_frames(good[:rate] + bad + good[rate:])
        await tb.drain()
        check_epoch(params, tb.epoch, label=label)
        status = await tb.check_status(enabled=True)
        assert status & STATUS_FRAME_ERR, f"{label}: FRAME_ERR not set"
        cover(label)
        await tb.write_ok(REG_STATUS, STATUS_FRAME_ERR)
        await tb.check_status(enabled=True)
        # Well-formed frames again: FRAME_ERR stays clear.
        await tb.stream_and_check(outputs_frames(rate, 3), f"after {label}")
        await tb.check_status(enabled=True)
    # Random frame lengths with random flow.
    lengths = [rng.choice([1, nch, nch, nch, nch + 1, max(1, nch - 1), 2 * nch]) for _ in range(80)]
    tb.send_frames([tb.random_samples(length) for length in lengths])
    await tb.drain()
    check_epoch(params, tb.epoch, label="random frame lengths")
    await tb.check_status(enabled=True)
    # One-sample frames at R = 2: decimating frames end every second sample; with NCH > 2 the
    # readout holds s_axis off.
    await tb.clear_sticky()
    tb.set_full_rate()
    start = len(tb.epoch.blocked_edges)
    tb.send_frames([[sample] for sample in tb.random_samples(40)])
    await tb.drain()
    check_epoch(params, tb.epoch, label="one-sample frames")
    held_off = len(tb.epoch.blocked_edges) - start
    log(dut, f"one-sample frames: s_axis held off {held_off} cycles")
    if nch > 2:
        assert held_off > 0, "no hold-off with decimating frames closer than NCH cycles"
        cover("hold-off", held_off)
    await tb.check_status(enabled=True)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_error_responses(dut):
    """SLVERR on unmapped offsets (read data 0), STATUS bit 0, RATE while enabled and out of
    range, SHIFT out of range; nothing changes on SLVERR; partial WSTRB merged byte by byte."""
    tb = CicTb(dut, SEED_ERRORS, 200000, "test_error_responses")
    params, rng = tb.params, tb.rng
    await tb.reset()
    for addr in (0x010, 0x014, 0x100, 0x7FC, 0xFFC):
        data, resp = await tb.read(addr)
        assert resp == RESP_SLVERR and data == 0, f"read 0x{addr:03x}: resp {resp} data 0x{data:x}"
        await tb.write_err(addr, rng.getrandbits(32))
    await tb.check_reset_registers()
    # STATUS: bit 0 is read-only; with SAT and FRAME_ERR set, a write with bit 0 clears nothing.
    await tb.start(rate=2, shift=0)
    low, _ = input_range(params)
    tb.send_frames([[low] * (params.NCH + 1)] + [[low] * params.NCH for _ in range(12)])
    await tb.drain()
    check_epoch(params, tb.epoch, label="sticky setup")
    status = await tb.check_status(enabled=True)
    expected_sticky = status & (STATUS_SAT | STATUS_FRAME_ERR)
    assert status & STATUS_FRAME_ERR, "FRAME_ERR not set by the short frame"
    for data in (STATUS_ENABLED, 0xFFFFFFFF, STATUS_ENABLED | STATUS_SAT):
        await tb.write_err(REG_STATUS, data)
        assert (await tb.read_ok(REG_STATUS)) == STATUS_ENABLED | expected_sticky
    await tb.write_ok(REG_STATUS, 0xFFFFFFF8)          # ignored bits, no clear
    assert (await tb.read_ok(REG_STATUS)) == STATUS_ENABLED | expected_sticky
    await tb.write_ok(REG_STATUS, STATUS_FRAME_ERR, strb=0x2)   # byte 0 not strobed
    assert (await tb.read_ok(REG_STATUS)) == STATUS_ENABLED | expected_sticky
    await tb.clear_sticky()
    assert await tb.read_ok(REG_STATUS) == STATUS_ENABLED
    # CTRL: bits 1..31 ignored; reads back 1.
    await tb.write_ok(REG_CTRL, 0xFFFFFFFF)
    assert await tb.read_ok(REG_CTRL) == 1
    # RATE while enabled.
    await tb.write_err(REG_RATE, 2)
    await tb.write_err(REG_RATE, 3, strb=0x1)
    # SHIFT range and partial strobes, while enabled.
    shift = tb.monitor.mirror.shift
    for _ in range(12):
        lane = rng.randrange(4)
        byte = rng.choice([rng.getrandbits(8), rng.randint(0, params.BREG - 1), 0])
        merged = merge_bytes(shift, byte << (8 * lane), 1 << lane)
        resp = await tb.write(REG_SHIFT, byte << (8 * lane), strb=1 << lane)
        if merged <= params.BREG - 1:
            assert resp == RESP_OKAY, f"SHIFT byte {lane} = 0x{byte:02x}: resp {resp}"
            shift = merged
        else:
            assert resp == RESP_SLVERR, f"SHIFT byte {lane} = 0x{byte:02x}: merged {merged}, resp {resp}"
        assert await tb.read_ok(REG_SHIFT) == shift
    # RATE partial strobes while disabled.
    await tb.disable()
    rate = tb.monitor.mirror.rate
    for _ in range(12):
        lane = rng.randrange(2)
        byte = rng.choice([rng.getrandbits(8), rng.randint(0, min(255, params.RMAX)), 0,
                           params.RMAX >> 8])
        merged = merge_bytes(rate, byte << (8 * lane), 1 << lane)
        resp = await tb.write(REG_RATE, byte << (8 * lane), strb=1 << lane)
        if 2 <= merged <= params.RMAX:
            assert resp == RESP_OKAY, f"RATE byte {lane} = 0x{byte:02x}: resp {resp}"
            rate = merged
        else:
            assert resp == RESP_SLVERR, f"RATE byte {lane} = 0x{byte:02x}: merged {merged}, resp {resp}"
        assert await tb.read_ok(REG_RATE) == rate
    await tb.check_registers()
    # Reset: every register back to its reset value.
    await tb.reset()
    await tb.check_reset_registers()


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_axil_channel_order(dut):
    """Hand-driven AXI4-Lite: AW before W, W before AW, together; B and R held until READY;
    WSTRB = 0 and non-contiguous strobes; reset with a response waiting."""
    tb = CicTb(dut, SEED_CHANNEL_ORDER, 100000, "test_axil_channel_order", axil_master=False)
    params, rng = tb.params, tb.rng
    bus = tb.raw
    await tb.reset()
    orders = ["aw_first", "w_first", "together"]
    shift = params.shift_reset
    for step in range(9):
        value = rng.randint(0, params.BREG - 1)
        resp = await bus.write(REG_SHIFT + rng.randint(0, 3), value, order=orders[step % 3],
                               gap=rng.randint(0, 3), b_delay=rng.randint(0, 4))
        assert resp == RESP_OKAY, f"SHIFT write ({orders[step % 3]}): resp {resp}"
        shift = value
        data, resp = await bus.read(REG_SHIFT, r_delay=rng.randint(0, 4))
        assert (data, resp) == (shift, RESP_OKAY), f"SHIFT reads {data} resp {resp}, expected {shift}"
    # WSTRB = 0: OKAY and nothing changes (also RATE while disabled, CTRL).
    for addr in (REG_SHIFT, REG_RATE, REG_CTRL):
        resp = await bus.write(addr, 0xFFFFFFFF, strb=0, order="w_first", gap=2)
        assert resp == RESP_OKAY, f"WSTRB = 0 write 0x{addr:03x}: resp {resp}"
    for addr, expected in ((REG_SHIFT, shift), (REG_RATE, params.RMAX), (REG_CTRL, 0)):
        data, _ = await bus.read(addr)
        assert data == expected, f"WSTRB = 0 changed 0x{addr:03x}: {data}"
    # Non-contiguous strobes: bytes 0 and 2 of RATE (byte 1 keeps its old value, 0).
    if params.RMAX >= 3:
        resp = await bus.write(REG_RATE, 2)
        assert resp == RESP_OKAY
        value = 3 | (0x00 << 16)
        resp = await bus.write(REG_RATE, value | 0xAB00, strb=0x5)
        assert resp == RESP_OKAY
        data, _ = await bus.read(REG_RATE)
        assert data == 3, f"RATE with strobes 0101 reads {data}"
        resp = await bus.write(REG_RATE, 0x00010000 | 4, strb=0x5)
        assert resp == RESP_SLVERR, "RATE with bit 16 set accepted"
    # Errors in every channel order.
    for order in orders:
        resp = await bus.write(0x010, 0x1234, order=order, gap=1, b_delay=2)
        assert resp == RESP_SLVERR, f"unmapped write ({order}): resp {resp}"
    data, resp = await bus.read(0xFFC, r_delay=3)
    assert resp == RESP_SLVERR and data == 0, f"unmapped read: resp {resp} data 0x{data:x}"
    # Reset with a B response waiting.
    await bus.hold_write_response(REG_SHIFT, 1)
    await tb.reset()
    for addr, expected in ((REG_STATUS, 0), (REG_CTRL, 0), (REG_RATE, params.RMAX),
                           (REG_SHIFT, params.shift_reset)):
        data, resp = await bus.read(addr)
        assert (data, resp) == (expected, RESP_OKAY), f"0x{addr:03x} = {data} after reset"


# --------------------------------------------------------------------------------------------
def comb_round_signals(signals):
    """Signals driven by the combs and the round stage (their names carry the unit prefix)."""
    chosen = []
    for name, handle in signals:
        leaf = name.split(".")[-1]
        if leaf.startswith("comb_") or leaf.startswith("rnd_"):
            chosen.append((name, handle))
    return chosen


@cocotb.test()
async def test_zero_toggles_idle(dut):
    """With s_axis idle no signal of the design changes (enabled and disabled); combs and the
    round stage change only in the window of a decimated frame."""
    tb = CicTb(dut, SEED_IDLE, 300000, "test_zero_toggles_idle")
    params = tb.params
    await tb.reset()
    signals = collect_signals(dut)
    names = [name for name, _ in signals]
    for prefix in ("intg_", "comb_", "rnd_", "dec_", "frm_"):
        assert any(name.split(".")[-1].startswith(prefix) for name in names), (
            f"hierarchy walk found {len(signals)} signals but none named {prefix}*")
    log(dut, f"idle-toggle check over {len(signals)} signals")
    record("idle_signals", len(signals))
    rate = 2
    await tb.start(rate=rate)
    # The counter must see the datapath move while samples flow.
    tb.set_full_rate()
    tb.send_random(outputs_frames(rate, 2))
    counter = ToggleCounter(signals)
    await counter.count(dut.aclk, rate * params.NCH * 2 + params.latency + params.NCH + 4)
    for prefix in ("intg_", "comb_", "rnd_", "dec_"):
        assert any(name.split(".")[-1].startswith(prefix) for name in counter.toggles), (
            f"toggle counter saw no {prefix}* signal change while streaming")
    await tb.drain()
    counts = {}
    for state in ("enabled", "disabled"):
        if state == "enabled":
            tb.set_random_flow()
            await tb.stream_and_check(outputs_frames(rate, 3), state)
        else:
            await tb.disable()
        tb.set_full_rate()
        await tb.cycles(params.drain_cycles + 10)
        counts[state] = await check_idle_toggles(dut, signals, IDLE_CYCLES, state)
    record("idle_toggles", counts)

    # Combs quiet between decimated frames: watch comb_* and rnd_* every cycle.
    await tb.enable()
    watched = comb_round_signals(signals)
    assert watched, "no comb_* or rnd_* signal found"
    rate = params.RMAX if params.RMAX * params.NCH <= 512 else max(2, 256 // params.NCH)
    await tb.disable()
    await tb.set_rate(rate)
    await tb.enable()
    tb.set_full_rate()
    tb.source.set_pause_generator(burst_pause(tb.rng, 0.1, 3))
    tb.send_random(outputs_frames(rate, 5))
    previous = [str(handle.value) for _, handle in watched]
    change_edges = []
    first_edge = tb.edge
    cycles = outputs_frames(rate, 5) * params.NCH * 2 + 200
    for _ in range(cycles):
        await RisingEdge(dut.aclk)
        await ReadOnly()
        values = [str(handle.value) for _, handle in watched]
        if values != previous:
            change_edges.append(tb.edge)
        previous = values
        if tb.source.empty() and tb.source.idle() and len(change_edges) and \
                tb.edge - change_edges[-1] > params.latency + params.NCH + 20:
            break
    await RisingEdge(dut.aclk)
    await tb.drain()
    result = check_epoch(params, tb.epoch, label="comb activity")
    windows = [(frame.last_edge + 1, frame.last_edge + params.latency + params.NCH + 1)
               for frame, *_ in result.frames if frame.last_edge >= first_edge]
    assert windows, "no decimated frame while watching the combs"
    outside = [edge for edge in change_edges
               if edge > first_edge and not any(low <= edge <= high for low, high in windows)]
    span = sum(high - low + 1 for low, high in windows)
    log(dut, f"comb/round activity on {len(change_edges)} edges, all within {len(windows)} frame "
             f"windows ({span} of {change_edges[-1] - first_edge if change_edges else 0} edges)")
    assert change_edges, "no comb/round activity seen"
    assert not outside, f"combs or round stage changed outside a decimated frame at edges {outside[:10]}"


# --------------------------------------------------------------------------------------------
def response_rate(params):
    """The largest R <= 8 at which the impulse response leaves unshifted without saturating."""
    for rate in range(min(8, params.RMAX), 1, -1):
        kernel = boxcar_kernel(params.ORDER, rate * params.D)
        if params.BIN == 1:
            peak = dc_gain(params.ORDER, rate, params.D)
        else:
            peak = int(max(kernel)) * params.NCH
        if peak <= (1 << (params.BOUT - 1)) - 1:
            return rate
    raise AssertionError("no rate fits the impulse response into BOUT bits unshifted")


@cocotb.test()
async def test_frequency_response(dut):
    """Impulse responses of the RTL at every decimation phase (SHIFT = 0) equal the boxcar^ORDER
    kernel; their DTFT equals |sin(pi f R D) / (R D sin(pi f))|^ORDER within 1e-9."""
    tb = CicTb(dut, SEED_RESPONSE, 400000, "test_frequency_response")
    params = tb.params
    await tb.reset()
    rate = response_rate(params)
    samples, baseline, amplitude, starts = impulse_response_stimulus(params, rate, amplitude=1)
    scales = [1 if params.BIN == 1 else channel + 1 for channel in range(params.NCH)]
    channels = []
    for scale in scales:
        channels.append([baseline + (s - baseline) * scale for s in samples])
    await tb.start(rate=rate, shift=0)
    tb.set_random_flow(source_busy=0.2, sink_busy=0.2)
    tb.send_channels(channels)
    await tb.drain()
    result = check_epoch(params, tb.epoch, label="impulse response")
    freqs = np.linspace(0.0, 0.5, 129)[1:]
    formula = sinc_response(freqs, params.ORDER, rate, params.D)
    kernel = [int(v) for v in boxcar_kernel(params.ORDER, rate * params.D)]
    worst = 0.0
    for channel, scale in enumerate(scales):
        outputs = [values[channel] for _, _, values, _, _ in result.frames]
        response = impulse_response_from_outputs(params, rate, outputs, baseline,
                                                 amplitude * scale, starts)
        assert response == kernel, f"channel {channel}: impulse response is not the kernel"
        error = float(np.max(np.abs(measured_magnitude(response, freqs) - formula)))
        worst = max(worst, error)
        assert error < 1e-9, f"channel {channel}: |H| differs from sinc^ORDER by {error}"
    log(dut, f"R = {rate}: impulse response of {len(kernel)} taps, |H| error {worst:.2e}")
    record("frequency_response", {"rate": rate, "taps": len(kernel), "max_error": worst})


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_sine_stream(dut):
    """BIN = 1: a second-order sigma-delta modulated sine (fixed seed) at R = RMAX (64 at most),
    SQNR against the float reference within 10 dB of the modulator's formula; BIN > 1: a
    quantised sine, every word within 1/2 LSB of the float reference and the fitted amplitude
    within the derived tolerance of |H(f)|."""
    from scipy import signal

    tb = CicTb(dut, SEED_SINE, 600000, "test_sine_stream")
    params = tb.params
    await tb.reset()
    rate = small_rate(params, 64 if params.BIN == 1 else 16)
    outputs = 160 if params.BIN == 1 else 48
    count = rate * outputs
    kernel = np.asarray([float(v) for v in boxcar_kernel(params.ORDER, rate * params.D)])
    skip = -(-len(kernel) // rate) + 1
    streams = []
    for channel in range(params.NCH):
        if params.BIN == 1:
            bits, u = sigma_delta.sine_stream(count, rate, SEED_SINE + channel)
            streams.append((bits, u))
        else:
            amplitude = 0.9 * ((1 << (params.BIN - 1)) - 1)
            frequency = (3 + channel) / (rate * outputs)
            n = np.arange(count)
            x = np.round(amplitude * np.sin(2 * np.pi * frequency * n + 0.3 * channel)).astype(int)
            streams.append(([int(v) for v in x], (amplitude, frequency)))
    # SHIFT that puts the largest output at R into BOUT bits (none if it already fits).
    growth = (dc_gain(params.ORDER, rate, params.D) - 1).bit_length()
    shift = max(0, params.bin_eff + growth - params.BOUT)
    await tb.start(rate=rate, shift=shift)
    tb.set_random_flow(source_busy=0.1, sink_busy=0.1)
    tb.send_channels([stream for stream, _ in streams])
    await tb.drain(limit_cycles=count * params.NCH * 3 + 2000)
    result = check_epoch(params, tb.epoch, label="sine stream")
    assert all(used == shift for _, used, *_ in result.frames)
    report = {}
    for channel, (stream, info) in enumerate(streams):
        y = np.asarray([values[channel] for _, _, values, _, _ in result.frames], dtype=float)
        if params.BIN == 1:
            u = info
            delayed = np.concatenate([np.zeros(sigma_delta.SIGNAL_DELAY), u[:-sigma_delta.SIGNAL_DELAY]])
            reference = signal.lfilter(kernel, 1.0, delayed)[rate - 1::rate][:len(y)] / 2.0 ** shift
            error = y[skip:] - reference[skip:]
            sqnr = 10 * np.log10(np.mean(reference[skip:] ** 2) / np.mean(error ** 2))
            predicted = sigma_delta.predicted_sqnr_db(rate) + 20 * np.log10(0.9 * sigma_delta.STABLE_AMPLITUDE)
            report[channel] = {"sqnr_db": round(float(sqnr), 2), "predicted_db": round(float(predicted), 2)}
            log(dut, f"channel {channel}: SQNR {sqnr:.1f} dB, modulator formula {predicted:.1f} dB")
            assert sqnr >= predicted - 10.0, f"SQNR {sqnr:.1f} dB, more than 10 dB below {predicted:.1f} dB"
        else:
            amplitude, frequency = info
            checked, worst = float_reference_check(params, tb.epoch, result)
            assert checked > 0
            times = np.asarray([frame.frame.last_input for frame, *_ in result.frames], dtype=float)
            times = (times[skip:] + 1) / params.NCH - 1
            delay = params.ORDER * (rate * params.D - 1) / 2.0
            basis = np.column_stack([np.sin(2 * np.pi * frequency * (times - delay) + 0.3 * channel),
                                     np.cos(2 * np.pi * frequency * (times - delay) + 0.3 * channel)])
            coeffs, *_ = np.linalg.lstsq(basis, y[skip:], rcond=None)
            gain = dc_gain(params.ORDER, rate, params.D) / 2.0 ** shift
            measured = float(np.hypot(*coeffs) / (amplitude * gain))
            expected = float(sinc_response([frequency], params.ORDER, rate, params.D)[0])
            tolerance = math.sqrt(2) / amplitude + 2.0 / (amplitude * gain)
            assert tolerance <= 0.25, f"tolerance {tolerance}: the output has too few bits"
            report[channel] = {"measured": measured, "formula": expected, "tolerance": tolerance,
                               "float_worst_lsb": worst}
            log(dut, f"channel {channel}: |H| measured {measured:.6f}, formula {expected:.6f} "
                     f"(tolerance {tolerance:.2e}), float reference worst {worst:.3f} LSB")
            assert abs(measured - expected) <= tolerance
    record("sine_stream", report)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_cover_summary(dut):
    """Every required cover point was hit by the tests above."""
    params = cicsim.env_params()
    required = [name for name in REQUIRED_COVER if not (name == "early tlast" and params.NCH == 1)]
    if params.NCH > 2:
        required.append("hold-off")
    if first_wraps(params, input_range(params)[0])[0] * params.NCH <= DC_CYCLE_CAP:
        required.append("every integrator wrapped")
    await cover_summary(dut, required, MEASUREMENTS)


# --------------------------------------------------------------------------------------------
PARAMETER_SETS = {
    "defaults": {"ORDER": 5, "D": 1, "RMAX": 64, "BIN": 4, "BOUT": 24, "NCH": 1},
    "nch8": {"ORDER": 4, "D": 1, "RMAX": 32, "BIN": 12, "BOUT": 20, "NCH": 8},
    "d2": {"ORDER": 2, "D": 2, "RMAX": 8, "BIN": 8, "BOUT": 10, "NCH": 2},
    "bin1": {"ORDER": 3, "D": 1, "RMAX": 16, "BIN": 1, "BOUT": 12, "NCH": 1},
    "wide": {"ORDER": 6, "D": 2, "RMAX": 4096, "BIN": 16, "BOUT": 32, "NCH": 2},
}
ALL_TESTS = [
    "test_program_and_stream", "test_throughput_latency", "test_backpressure_stalls",
    "test_reset_while_streaming", "test_disable_reenable", "test_rate_changes",
    "test_shift_changes", "test_full_scale_dc", "test_frame_errors", "test_error_responses",
    "test_axil_channel_order", "test_zero_toggles_idle", "test_frequency_response",
    "test_sine_stream", "test_cover_summary",
]


@pytest.mark.parametrize("name", list(PARAMETER_SETS))
def test_top_sim(name):
    num_tests = cicsim.run_top("test_top", name, PARAMETER_SETS[name], testcase=ALL_TESTS)
    assert num_tests == len(ALL_TESTS), f"{num_tests} cocotb tests ran, expected {len(ALL_TESTS)}"
