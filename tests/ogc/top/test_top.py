"""Top-level self-checking tests of ogc_top, and the pytest entry that runs them per parameter set.

Every output is compared bit for bit with the model; the tests also measure throughput and
latency, check the error against a double-precision reference, count idle toggles and the
test plan's cover points.
"""

import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "lib"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import dspsim  # noqa: E402
from dsptb import check_idle_toggles, cover_summary  # noqa: E402
from ogc_tb import (  # noqa: E402
    COVER_COUNTS, CTRL_BYPASS, CTRL_CAL_LOG2_LSB, CTRL_CAL_START, MAX_IN_FLIGHT,
    OKAY, REG_CAL_RESULT_BASE, REG_COMMIT, REG_CTRL, REG_GAIN_BASE, REG_OFFSET_BASE, REG_STATUS,
    SLVERR, STATUS_BUSY, STATUS_CAL_DONE, STATUS_FRAME_ERR, STATUS_SAT_LSB, Config, OgcTb,
    RegModel, ToggleCounter, cal_results, check_outputs, check_switch, collect_signals,
    cover, frame_channels, framed_tlasts, params_from_env, random_config, random_samples,
    reset_config, to_signed, to_unsigned)

# Named fixed seeds, one per test.
SEED_PROGRAM_STREAM = 0x0C5E0001
SEED_THROUGHPUT = 0x0C5E0002
SEED_RESET = 0x0C5E0003
SEED_COMMIT_STREAMING = 0x0C5E0004
SEED_COMMIT_STALLED = 0x0C5E0005
SEED_EXTREMES = 0x0C5E0006
SEED_BYPASS = 0x0C5E0007
SEED_FRAMING = 0x0C5E0008
SEED_SAT = 0x0C5E0009
SEED_CAL = 0x0C5E000A
SEED_CAL_LONG = 0x0C5E000B
SEED_ERRORS = 0x0C5E000C
SEED_IDLE = 0x0C5E000D
SEED_FLOAT = 0x0C5E000E
SIM_SEED = 20261219

IDLE_CYCLES = 200
FLOAT_SAMPLES = 600
MEASUREMENTS = {}
SAT_MASK = 0xFF << STATUS_SAT_LSB

# Datapath registers the specification names; the idle-toggle walk must find every one.
DATAPATH_REGISTERS = ["dp_diff_s1", "dp_gain_s1", "dp_prod_s2", "dp_res_s3", "cal_x_s1", "cal_acc_s2"]


def log(dut, text):
    dut._log.info(text)


def record(name, value):
    MEASUREMENTS[name] = value


async def stream_and_check(tb, count, label, tlasts=None, samples=None):
    """Stream `count` random samples (correctly framed unless `tlasts`), drain, scoreboard the
    epoch with the active configuration; the model's SAT and FRAME_ERR events are recorded."""
    params = tb.params
    if samples is None:
        samples = random_samples(params, tb.rng, count)
    start = len(tb.monitor.epoch.samples)
    tb.send(samples, tlasts)
    await tb.drain()
    outputs, sats = check_outputs(params, tb.monitor.epoch, label=label, sat_from=start)
    tb.regs.set_sat(sats)
    _, errors, _ = frame_channels(tb.monitor.epoch.tlasts, params.NCH)
    if any(errors):
        tb.regs.set_frame_err()
    return outputs


def whole_frames(params, count):
    return max(params.NCH, (count // params.NCH) * params.NCH)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_program_and_stream(dut):
    """Reset values, program and commit, read back, stream with random gaps and backpressure."""
    tb = OgcTb(dut, SEED_PROGRAM_STREAM, 150000, "test_program_and_stream")
    params, rng = tb.params, tb.rng
    await tb.reset()
    await check_reset_registers(tb)
    tb.set_random_flow()
    await stream_and_check(tb, whole_frames(params, 60), "reset configuration")
    await tb.check_status("after the reset-configuration stream", SAT_MASK | STATUS_FRAME_ERR)
    for round_index in range(2):
        config = random_config(params, rng)
        await tb.load(config)
        await tb.check_shadow(f"round {round_index}")
        tb.set_random_flow(source_busy=0.3, sink_busy=0.3)
        await stream_and_check(tb, whole_frames(params, 40 * params.NCH), f"round {round_index}")
        await tb.check_status(f"round {round_index}", SAT_MASK | STATUS_FRAME_ERR)
        if round_index == 0:
            tb.send(random_samples(params, rng, whole_frames(params, 100)))
            await tb.wait_accepted(len(tb.monitor.epoch.samples) + 30, 5000)
            old = await tb.reset()
            check_outputs(params, old, complete=False, label="before the reset")
            await check_reset_registers(tb)


async def check_reset_registers(tb):
    params = tb.params
    model = RegModel(params)
    for addr in [REG_STATUS, REG_CTRL, REG_COMMIT] + \
            [base + 4 * chan for base in (REG_OFFSET_BASE, REG_GAIN_BASE, REG_CAL_RESULT_BASE)
             for chan in range(params.NCH)]:
        data = await tb.read_ok(addr)
        expected, _ = model.read(addr)
        assert data == expected, f"reset value of 0x{addr:03x}: 0x{data:08x}, expected 0x{expected:08x}"


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_throughput_latency(dut):
    """One sample per cycle at full load; latency 4 edges to m_axis_tvalid, constant."""
    tb = OgcTb(dut, SEED_THROUGHPUT, 80000, "test_throughput_latency")
    params, rng = tb.params, tb.rng
    await tb.reset()
    await tb.load(random_config(params, rng))
    tb.set_full_rate()
    count = whole_frames(params, 200)
    await stream_and_check(tb, count, "full rate")
    epoch = tb.monitor.epoch
    in_gaps = sorted(set(b - a for a, b in zip(epoch.s_edges, epoch.s_edges[1:])))
    out_gaps = sorted(set(b - a for a, b in zip(epoch.m_edges, epoch.m_edges[1:])))
    latencies = sorted(set(m - s for s, m in zip(epoch.s_edges, epoch.m_edges)))
    log(dut, f"full rate: input gaps {in_gaps}, output gaps {out_gaps}, s-to-m handshake {latencies}")
    record("full_rate_gaps", {"in": in_gaps, "out": out_gaps})
    assert in_gaps == [1] and out_gaps == [1], (
        f"full load: cycles between accepted samples {in_gaps}, between outputs {out_gaps}; expected 1")
    assert latencies == [params.latency + 1], (
        f"s_axis to m_axis handshake {latencies} edges, expected {params.latency + 1} (m_axis_tvalid "
        f"{params.latency} edges after acceptance, handshake on the next)")

    # Random source gaps, m_axis always ready: the latency stays constant.
    tb.source.set_pause_generator(iter(lambda: rng.random() < 0.4, None))
    start = len(epoch.samples)
    await stream_and_check(tb, whole_frames(params, 120), "random gaps")
    latencies = sorted(set(m - s for s, m in zip(epoch.s_edges[start:], epoch.m_edges[start:])))
    assert latencies == [params.latency + 1], f"latency with source gaps {latencies}"
    # Isolated samples: m_axis_tvalid rises exactly `latency` edges after the acceptance.
    tb.set_full_rate()
    for _ in range(3):
        start = len(epoch.samples)
        await stream_and_check(tb, params.NCH, "isolated frame")
        rise_edge, index = next((edge, index) for edge, index in epoch.m_rise_edges if index == start)
        assert rise_edge - epoch.s_edges[start] == params.latency, (
            f"m_axis_tvalid rose {rise_edge - epoch.s_edges[start]} edges after the acceptance, "
            f"expected {params.latency}")
    record("latency", params.latency)

    # m_axis held: the block holds at most 7 samples, then s_axis_tready falls.
    tb.hold_m_axis(True)
    start = len(epoch.samples)
    tb.send(random_samples(params, rng, whole_frames(params, 24)))
    await tb.wait_frozen(500)
    held = len(epoch.samples) - len(epoch.words)
    log(dut, f"m_axis held: {held} samples in flight")
    record("held_in_flight", held)
    assert held == MAX_IN_FLIGHT, f"{held} samples accepted with m_axis held, expected {MAX_IN_FLIGHT}"
    tb.hold_m_axis(False)
    await tb.drain()
    check_outputs(params, epoch, label="after the hold")
    # Reset in the middle of a full-rate stream, then the figures again.
    tb.send(random_samples(params, rng, whole_frames(params, 60)))
    await tb.wait_accepted(len(epoch.samples) + 20, 2000)
    await tb.reset()
    tb.set_full_rate()
    await stream_and_check(tb, whole_frames(params, 60), "after the reset")
    epoch = tb.monitor.epoch
    assert sorted(set(m - s for s, m in zip(epoch.s_edges, epoch.m_edges))) == [params.latency + 1]


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_reset_while_streaming(dut):
    """Asynchronous reset mid-stream: outputs idle, registers and active set at reset."""
    tb = OgcTb(dut, SEED_RESET, 150000, "test_reset_while_streaming")
    params, rng = tb.params, tb.rng
    await tb.reset()
    for round_index in range(3):
        config = random_config(params, rng)
        config.bypass = int(round_index == 2)
        await tb.load(config)
        tb.set_random_flow(source_busy=0.2, sink_busy=0.4 if round_index == 1 else 0.2)
        tb.send(random_samples(params, rng, whole_frames(params, 120)))
        await tb.wait_accepted(rng.randint(10, 60), 8000)
        before = COVER_COUNTS.get("reset while streaming", 0)
        old = await tb.reset()
        assert COVER_COUNTS.get("reset while streaming", 0) > before, "reset did not land mid-stream"
        check_outputs(params, old, complete=False, label=f"round {round_index} before the reset")
        await tb.check_no_output(params.latency + 20)
        assert not tb.monitor.epoch.samples and not tb.monitor.epoch.words
        await check_reset_registers(tb)
        # The active set is back at reset too: unity gain, no offset, no bypass.
        tb.set_random_flow()
        await stream_and_check(tb, whole_frames(params, 40), f"round {round_index} after the reset")


# --------------------------------------------------------------------------------------------
def commit_window(epoch, params):
    """[low, high] of the first new-set sample from port events and the observed swap edge."""
    commit = epoch.last_write(REG_COMMIT, lambda w: w["strb"] & 1 and w["data"] & 1)
    read = epoch.read_after(commit["exec_edge"], REG_STATUS, lambda r: not r["data"] & STATUS_BUSY)
    low = epoch.accepted_up_to(commit["exec_edge"]) - 2
    high = epoch.accepted_up_to(read["r_edge"])
    swaps = [edge for edge in epoch.swap_edges if edge > commit["exec_edge"]]
    assert len(swaps) == 1, f"{len(swaps)} swaps after the COMMIT write (edge {commit['exec_edge']})"
    swap = swaps[0]
    low = max(low, epoch.accepted_up_to(swap) - 2)
    high = min(high, epoch.accepted_up_to(swap))
    return low, high, commit, swap


@cocotb.test()
async def test_commit_while_streaming(dut):
    """Set B committed while set A streams: one switch at a frame start, inside its window."""
    tb = OgcTb(dut, SEED_COMMIT_STREAMING, 300000, "test_commit_while_streaming")
    params, rng = tb.params, tb.rng
    await tb.reset()
    windows = []
    for round_index in range(max(params.NCH, 3)):
        if round_index > 0:
            if round_index == 1:
                tb.send(random_samples(params, rng, whole_frames(params, 40)))
                await tb.wait_accepted(len(tb.monitor.epoch.samples) + 10, 5000)
            await tb.reset()
        config_a = random_config(params, rng)
        config_b = random_config(params, rng)
        await tb.load(config_a)
        tb.set_random_flow(source_busy=0.2, sink_busy=0.2)
        tb.send(random_samples(params, rng, whole_frames(params, 60 + 12 * params.NCH)))
        await tb.wait_accepted(10 + round_index, 8000)
        await tb.program(config_b)
        await tb.cycles(round_index)
        await tb.commit()
        await tb.wait_not_busy()
        assert not tb.source.empty(), "stream ended before the swap: not a mid-stream commit"
        await tb.drain()
        epoch = tb.monitor.epoch
        low, high, _, _ = commit_window(epoch, params)
        candidates = check_switch(params, epoch, config_b, low, high, label=f"round {round_index}")
        windows.append({"window": [low, high], "switch": candidates})
        log(dut, f"round {round_index}: switch at {candidates}, window [{low}, {high}]")
        tb.set_config(config_b, candidates[0])

    # BYPASS set while streaming: taken at a frame boundary as well.
    await tb.reset()
    config = random_config(params, rng)
    await tb.load(config)
    tb.set_random_flow(source_busy=0.2, sink_busy=0.2)
    tb.send(random_samples(params, rng, whole_frames(params, 40 * params.NCH)))
    await tb.wait_accepted(15, 8000)
    await tb.write_ok(REG_CTRL, CTRL_BYPASS, 0x1)
    await tb.drain()
    epoch = tb.monitor.epoch
    write = epoch.last_write(REG_CTRL)
    low = epoch.accepted_up_to(write["exec_edge"]) - 2
    high = epoch.accepted_up_to(write["exec_edge"]) + params.NCH
    bypassed = Config(config.offsets, config.gains, 1)
    candidates = check_switch(params, epoch, bypassed, low, high, label="BYPASS while streaming")
    windows.append({"bypass_window": [low, high], "switch": candidates})
    record("commit_while_streaming", windows)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_commit_while_m_axis_stalled(dut):
    """Commit with m_axis held: inside a frame BUSY stays 1 until the frame ends; at a frame
    boundary the swap happens at once, stall or not. No frame is split."""
    tb = OgcTb(dut, SEED_COMMIT_STALLED, 150000, "test_commit_while_m_axis_stalled")
    params, rng = tb.params, tb.rng
    await tb.reset()
    config_a = random_config(params, rng)
    config_b = random_config(params, rng)
    await tb.load(config_a)
    tb.set_full_rate()
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, whole_frames(params, 30)))
    await tb.wait_frozen(2000)
    frame_open = int(dut.u_frame.frm_open.value)
    await tb.program(config_b)
    swaps = tb.monitor.swap_count
    await tb.commit()
    if frame_open:
        for _ in range(10):
            status = await tb.status()
            assert status & STATUS_BUSY, f"STATUS 0x{status:x}: BUSY dropped while stalled inside a frame"
        assert tb.monitor.swap_count == swaps, "swap while stalled inside a frame"
        assert int(dut.u_datapath.dp_advance.value) == 0, "pipeline not frozen any more"
    tb.sink.set_pause_generator(iter(lambda: rng.random() < 0.3, None))
    await tb.wait_not_busy()
    await tb.drain()
    epoch = tb.monitor.epoch
    low, high, _, _ = commit_window(epoch, params)
    candidates = check_switch(params, epoch, config_b, low, high, label="stalled commit")
    record("commit_while_stalled", {"frame_open": frame_open, "window": [low, high], "switch": candidates})
    tb.set_config(config_b, candidates[0])

    # Held at a frame boundary (every sample admitted, whole frames): the swap does not wait.
    if params.NCH <= MAX_IN_FLIGHT - 2:
        frames = max(1, (MAX_IN_FLIGHT - 2) // params.NCH)
        await tb.reset()
        await tb.load(config_a)
        tb.set_full_rate()
        tb.hold_m_axis(True)
        tb.send(random_samples(params, rng, frames * params.NCH))
        await tb.wait_accepted(frames * params.NCH, 200)
        await tb.cycles(6)
        assert not int(dut.u_frame.frm_open.value), "stream not held at a frame boundary"
        await tb.program(config_b)
        await tb.commit()
        status = await tb.wait_not_busy()
        assert int(dut.m_axis_tvalid.value) and not int(dut.m_axis_tready.value), "stall ended early"
        tb.send(random_samples(params, rng, whole_frames(params, 20)))
        tb.hold_m_axis(False)
        await tb.drain()
        epoch = tb.monitor.epoch
        low, high, _, _ = commit_window(epoch, params)
        candidates = check_switch(params, epoch, config_b, low, high, label="stalled at a boundary")
        assert frames * params.NCH in candidates, f"switch {candidates}, expected {frames * params.NCH}"
        tb.set_config(config_b, frames * params.NCH)

    # Reset while frozen with a commit pending, then recover.
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, whole_frames(params, 30)))
    await tb.wait_frozen(2000)
    await tb.program(config_a)
    await tb.commit()
    await tb.reset()
    await check_reset_registers(tb)
    tb.set_random_flow()
    await stream_and_check(tb, whole_frames(params, 40), "after the reset")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_gain_offset_extremes(dut):
    """Gain -2 and the largest gain below 2 at full scale, offset at both extremes; SAT[c]."""
    tb = OgcTb(dut, SEED_EXTREMES, 200000, "test_gain_offset_extremes")
    params, rng = tb.params, tb.rng
    p = params
    pairs = [(0, p.gain_min, "gain -2 at full scale"), (0, p.gain_max, "gain below 2 at full scale"),
             (p.offset_min, p.gain_max, "offset at minimum"), (p.offset_max, p.gain_min, "offset at maximum"),
             (p.offset_max, p.UNITY, "offset at maximum"), (p.offset_min, -p.UNITY, "offset at minimum"),
             (p.offset_min, p.gain_min, "offset at minimum"), (p.offset_max, p.gain_max, "offset at maximum")]
    await tb.reset()
    full_scale = [p.x_min, p.x_max, p.x_min, p.x_max, 0, -1, p.x_max, p.x_min]
    saturated_total = 0
    for start in range(0, len(pairs), p.NCH):
        chosen = [pairs[(start + chan) % len(pairs)] for chan in range(p.NCH)]
        config = Config([c[0] for c in chosen], [c[1] for c in chosen], 0)
        await tb.load(config)
        await tb.clear_status()
        samples = [full_scale[index % len(full_scale)] for index in range(whole_frames(p, 16 * p.NCH))]
        samples += random_samples(p, rng, whole_frames(p, 8 * p.NCH))
        tb.set_random_flow()
        outputs = await stream_and_check(tb, 0, f"extremes {chosen}", samples=samples)
        saturated = sum(1 for y in outputs if y in (p.y_min, p.y_max))
        saturated_total += saturated
        for _, _, name in chosen:
            cover(name)
        await tb.check_status(f"extremes {[c[2] for c in chosen]}", SAT_MASK)
        tb.send(random_samples(p, rng, whole_frames(p, 20)))
        await tb.wait_accepted(len(tb.monitor.epoch.samples) + 6, 3000)
        await tb.reset()
    assert saturated_total > 0, "no output saturated"


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_bypass(dut):
    """BYPASS passes x with the width change only (SAT when rounding overflows), keeps the
    active set for later, and is taken at a frame boundary."""
    tb = OgcTb(dut, SEED_BYPASS, 150000, "test_bypass")
    params, rng = tb.params, tb.rng
    p = params
    await tb.reset()
    config = random_config(p, rng)
    await tb.load(config)
    tb.set_random_flow()
    await stream_and_check(tb, whole_frames(p, 30), "corrected")
    await tb.clear_status()
    await tb.set_bypass(1)
    tb.set_config(Config(config.offsets, config.gains, 1))
    ctrl = await tb.read_ok(REG_CTRL)
    assert ctrl & CTRL_BYPASS, f"CTRL 0x{ctrl:x} does not read back BYPASS"
    samples = [p.x_max, p.x_min, p.x_max - 1, 0] * (whole_frames(p, 8) // 4 + 1)
    samples = samples[:whole_frames(p, len(samples))] + random_samples(p, rng, whole_frames(p, 40))
    await stream_and_check(tb, 0, "bypass", samples=samples)
    status = await tb.check_status("bypass", SAT_MASK)
    if p.BOUT < p.BIN:
        assert status & SAT_MASK, "x_max in BYPASS with BOUT < BIN must round up and saturate"
        cover("bypass saturation")
    else:
        assert not status & SAT_MASK, "BYPASS with BOUT >= BIN saturated"
    await tb.set_bypass(0)
    tb.set_config(Config(config.offsets, config.gains, 0))
    await stream_and_check(tb, whole_frames(p, 30), "active set kept through BYPASS")
    # BYPASS set with m_axis held inside a frame: it waits for the frame's end as well.
    if p.NCH > 1:
        tb.set_full_rate()
        tb.hold_m_axis(True)
        tb.send(random_samples(p, rng, whole_frames(p, 30)))
        await tb.wait_frozen(2000)
        await tb.write_ok(REG_CTRL, CTRL_BYPASS, 0x1)
        await tb.cycles(10)
        tb.hold_m_axis(False)
        await tb.drain()
        epoch = tb.monitor.epoch
        write = epoch.last_write(REG_CTRL)
        low = epoch.accepted_up_to(write["exec_edge"]) - 2
        check_switch(p, epoch, Config(config.offsets, config.gains, 1), low,
                     epoch.accepted_up_to(write["exec_edge"]) + p.NCH, label="BYPASS while stalled")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_framing_errors(dut):
    """Early and missing TLAST: FRAME_ERR sticky and W1C, channel restart, no sample lost."""
    tb = OgcTb(dut, SEED_FRAMING, 150000, "test_framing_errors")
    params, rng = tb.params, tb.rng
    p = params
    await tb.reset()
    # Distinct gains per channel make the channel each sample was processed as visible.
    config = Config([rng.randint(-100, 100) for _ in range(p.NCH)],
                    [p.UNITY // 4 + chan * (p.UNITY // (2 * p.NCH)) + 1 for chan in range(p.NCH)], 0)
    await tb.load(config)
    tb.set_random_flow()
    await stream_and_check(tb, whole_frames(p, 20), "good frames")
    await tb.check_status("good frames", STATUS_FRAME_ERR)
    assert not tb.regs.frame_err
    sequences = []
    if p.NCH > 1:
        # Early TLAST on channel 1, then good frames: restart at channel 0.
        sequences.append(("frame error early tlast", [0, 1] + framed_tlasts(p, 2 * p.NCH)))
        # TLAST on channel 0 right after a good frame.
        sequences.append(("frame error early tlast", [1] + framed_tlasts(p, p.NCH)))
    # Missing TLAST: NCH + 3 beats without, then a TLAST; further samples stay channel NCH-1.
    sequences.append(("frame error missing tlast", [0] * (p.NCH + 3) + [1] + framed_tlasts(p, p.NCH)))
    for name, tlasts in sequences:
        await tb.clear_status()
        await tb.check_status(f"{name}: cleared", STATUS_FRAME_ERR)
        start = len(tb.monitor.epoch.samples)
        tb.send(random_samples(p, rng, len(tlasts)), tlasts)
        await tb.drain()
        outputs, sats = check_outputs(p, tb.monitor.epoch, label=name, sat_from=start)
        tb.regs.set_sat(sats)
        tb.regs.set_frame_err()
        cover(name)
        status = await tb.check_status(name, STATUS_FRAME_ERR)
        assert status & STATUS_FRAME_ERR, f"{name}: FRAME_ERR not set"
        # Sticky: good frames afterwards leave it set.
        await stream_and_check(tb, whole_frames(p, 3 * p.NCH), f"{name}: good frames after")
        await tb.check_status(f"{name}: sticky", STATUS_FRAME_ERR)
        log(dut, f"{name}: channels {frame_channels(tb.monitor.epoch.tlasts[start:], p.NCH)[0][:12]}")
    # W1C: writing 0 or only byte 1 leaves it; writing 1 to bit 2 clears it.
    await tb.write_ok(REG_STATUS, 0)
    await tb.write_ok(REG_STATUS, 0xFFFFFFFF, 0x2)
    tb.regs.sat = 0
    await tb.check_status("FRAME_ERR after writes that do not clear it", STATUS_FRAME_ERR | SAT_MASK)
    await tb.write_ok(REG_STATUS, STATUS_FRAME_ERR, 0x1)
    tb.regs.frame_err = 0
    await tb.check_status("FRAME_ERR after W1C", STATUS_FRAME_ERR)
    # A reset in the middle of a broken frame: the counter restarts at channel 0.
    tb.send(random_samples(p, rng, 3 * p.NCH + 1), [0] * (3 * p.NCH) + [1])
    await tb.wait_accepted(len(tb.monitor.epoch.samples) + 2, 3000)
    await tb.reset()
    await tb.check_status("after reset", STATUS_FRAME_ERR)
    await stream_and_check(tb, whole_frames(p, 4 * p.NCH), "after reset")
    await tb.check_status("after reset, good frames", STATUS_FRAME_ERR)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_sat_w1c(dut):
    """SAT[c] per channel: set only by that channel's clamps, cleared bit by bit by W1C."""
    tb = OgcTb(dut, SEED_SAT, 150000, "test_sat_w1c")
    params, rng = tb.params, tb.rng
    p = params
    await tb.reset()
    saturating = [chan for chan in range(p.NCH) if chan % 2 == 0] if p.NCH > 1 else [0]
    gains = [p.gain_max if chan in saturating else p.UNITY // 2 for chan in range(p.NCH)]
    config = Config([0] * p.NCH, gains, 0)
    await tb.load(config)
    samples = [p.x_max if index % 3 else p.x_min for index in range(whole_frames(p, 6 * p.NCH))]
    tb.set_random_flow()
    await stream_and_check(tb, 0, "saturating channels", samples=samples)
    status = await tb.check_status("SAT per channel", SAT_MASK)
    assert (status >> STATUS_SAT_LSB) == sum(1 << chan for chan in saturating), f"SAT bits 0x{status:x}"
    # Writes that must not clear: zero, byte 0 only.
    await tb.write_ok(REG_STATUS, 0)
    await tb.write_ok(REG_STATUS, 0xFFFFFFFF, 0x1)
    tb.regs.cal_done = 0
    tb.regs.frame_err = 0
    await tb.check_status("SAT after non-clearing writes", SAT_MASK)
    for chan in saturating:
        await tb.write_ok(REG_STATUS, 1 << (STATUS_SAT_LSB + chan), 0x2)
        tb.regs.sat &= ~(1 << chan)
        await tb.check_status(f"SAT after clearing channel {chan}", SAT_MASK)
    assert tb.regs.sat == 0
    # Set again, clear all at once.
    await stream_and_check(tb, 0, "saturating again", samples=samples)
    await tb.check_status("SAT again", SAT_MASK)
    await tb.write_ok(REG_STATUS, 0xFF << STATUS_SAT_LSB)
    tb.regs.sat = 0
    await tb.check_status("SAT cleared", SAT_MASK)


# --------------------------------------------------------------------------------------------
async def start_cal(tb, log2, expect=OKAY, extra=0):
    cal_busy = int(tb.dut.u_cal.cal_state.value) != 0
    value = CTRL_CAL_START | (log2 << CTRL_CAL_LOG2_LSB) | extra
    resp, _, _ = await tb.write_expect(REG_CTRL, value, 0x3, cal_busy=cal_busy, what=f"CAL_START k={log2}")
    assert resp == expect
    return resp


async def wait_cal_done(tb, limit=4000):
    for _ in range(limit):
        status = await tb.status()
        if status & STATUS_CAL_DONE:
            return status
    raise AssertionError("CAL_DONE never set")


async def check_cal(tb, log2, label, window):
    """CAL_RESULT[c] equals the exact mean of a frame-aligned window start within [low, high]."""
    params = tb.params
    epoch = tb.monitor.epoch
    channels, _, starts = frame_channels(epoch.tlasts, params.NCH)
    results = []
    for chan in range(params.NCH):
        data = await tb.read_ok(REG_CAL_RESULT_BASE + 4 * chan)
        value = to_signed(data, 32)
        assert data == to_unsigned(to_signed(data, params.BIN), 32), (
            f"{label}: CAL_RESULT[{chan}] 0x{data:08x} not sign-extended from {params.BIN} bits")
        results.append(value)
    low, high = window
    matches = [s for s in starts if low <= s <= high and
               cal_results(epoch.samples, channels, s, log2, params.NCH) == results]
    assert matches, (
        f"{label}: CAL_RESULT {results} matches no frame-aligned window starting in [{low}, {high}]; "
        f"candidates give {[(s, cal_results(epoch.samples, channels, s, log2, params.NCH)) for s in starts if low <= s <= high]}")
    tb.regs.post_cal(results)
    return matches


@cocotb.test()
async def test_calibration(dut):
    """Calibration over 2^0 and 2^k samples, started idle and while streaming, refused while it
    runs; CAL_DONE set and cleared; the stream is never disturbed."""
    tb = OgcTb(dut, SEED_CAL, 250000, "test_calibration")
    params, rng = tb.params, tb.rng
    p = params
    await tb.reset()
    config = random_config(p, rng)
    await tb.load(config)
    rounds = [(0, "idle"), (3, "idle"), (2, "streaming"), (4, "streaming")]
    for log2, when in rounds:
        tb.set_full_rate()
        epoch = tb.monitor.epoch
        start = len(epoch.samples)
        # While streaming, enough samples remain after the CAL_START write for the whole count.
        count = whole_frames(p, (1 << log2) * p.NCH + 6 * p.NCH + (0 if when == "idle" else 80))
        samples = random_samples(p, rng, count)
        if when == "idle":
            await start_cal(tb, log2)
            write = epoch.last_write(REG_CTRL)
            status = await tb.status()
            assert not status & STATUS_CAL_DONE, f"CAL_DONE 0x{status:x} not cleared by CAL_START"
            # A second CAL_START while this one waits for samples: SLVERR, CTRL unchanged.
            assert int(dut.u_cal.cal_state.value) != 0, "calibration not running after CAL_START"
            ctrl = await tb.read_ok(REG_CTRL)
            await start_cal(tb, (log2 + 1) % 17, expect=SLVERR, extra=CTRL_BYPASS)
            assert await tb.read_ok(REG_CTRL) == ctrl, "a refused CAL_START changed CTRL"
            cover("cal start refused")
            tb.send(samples)
        else:
            tb.set_random_flow(source_busy=0.2, sink_busy=0.2)
            tb.send(samples)
            await tb.wait_accepted(start + p.NCH + 3, 5000)
            await start_cal(tb, log2)
            write = epoch.last_write(REG_CTRL)
            status = await tb.status()
            assert not status & STATUS_CAL_DONE, f"CAL_DONE 0x{status:x} not cleared by CAL_START"
        await wait_cal_done(tb)
        await tb.drain()
        run_edges = [edge for edge in epoch.run_edges if edge > write["exec_edge"]]
        assert run_edges, "the calibration never entered RUN"
        window = (epoch.accepted_up_to(write["exec_edge"]) - 2, epoch.accepted_up_to(run_edges[0]))
        matches = await check_cal(tb, log2, f"k={log2} ({when})", window)
        cover(f"cal 2^{log2}")
        log(dut, f"k={log2} ({when}): window start {matches}, results {tb.regs.cal_result}")
        # Never disturbed: every output bit-exact; at full rate one sample per cycle.
        outputs, sats = check_outputs(p, epoch, label=f"stream during calibration k={log2}", sat_from=start)
        tb.regs.set_sat(sats)
        if when == "idle":
            gaps = sorted(set(b - a for a, b in zip(epoch.s_edges[start:], epoch.s_edges[start + 1:])))
            assert gaps == [1], f"calibration disturbed the flow: input gaps {gaps}"
        await tb.check_status(f"k={log2}", STATUS_CAL_DONE)
    # CAL_DONE is W1C; CAL_LOG2 above 16 is refused and starts nothing.
    await tb.write_ok(REG_STATUS, STATUS_CAL_DONE, 0x1)
    tb.regs.cal_done = 0
    await tb.check_status("CAL_DONE cleared", STATUS_CAL_DONE)
    for log2 in (17, 31):
        await start_cal(tb, log2, expect=SLVERR)
        assert int(dut.u_cal.cal_state.value) == 0, "a refused CAL_LOG2 started a calibration"
    assert (await tb.read_ok(REG_CTRL)) == tb.regs.ctrl_image()
    # Results are kept until the next posting; a reset clears them.
    for chan in range(p.NCH):
        assert await tb.read_ok(REG_CAL_RESULT_BASE + 4 * chan) == to_unsigned(tb.regs.cal_result[chan], 32)
    # A reset while a calibration runs.
    await start_cal(tb, 6)
    tb.send(random_samples(p, rng, whole_frames(p, 10 * p.NCH)))
    await tb.wait_accepted(len(tb.monitor.epoch.samples) + 5, 3000)
    await tb.reset()
    await check_reset_registers(tb)


@cocotb.test()
async def test_calibration_long(dut):
    """2^16 samples per channel (run at NCH = 1 only, to keep it short)."""
    tb = OgcTb(dut, SEED_CAL_LONG, 400000, "test_calibration_long")
    params, rng = tb.params, tb.rng
    p = params
    assert p.NCH == 1, "the 2^16-sample calibration is scheduled at the NCH = 1 set only"
    await tb.reset()
    log2 = 16
    await tb.load(random_config(p, rng))
    await start_cal(tb, log2)
    write = tb.monitor.epoch.last_write(REG_CTRL)
    tb.set_full_rate()
    count = (1 << log2) + 40
    # Full-scale-heavy samples stress the accumulator's width.
    samples = [rng.choice([p.x_min, p.x_max, rng.randint(p.x_min, p.x_max)]) for _ in range(count)]
    tb.send(samples)
    await tb.drain(limit_cycles=count * 3 + 2000)
    epoch = tb.monitor.epoch
    run_edges = [edge for edge in epoch.run_edges if edge > write["exec_edge"]]
    assert run_edges, "the calibration never entered RUN"
    status = await tb.status()
    assert status & STATUS_CAL_DONE, f"CAL_DONE not set after 2^16 samples (STATUS 0x{status:x})"
    await check_cal(tb, log2, "k=16", (epoch.accepted_up_to(write["exec_edge"]) - 2,
                                       epoch.accepted_up_to(run_edges[0])))
    cover("cal 2^16")
    check_outputs(p, epoch, label="stream during the long calibration")
    gaps = sorted(set(b - a for a, b in zip(epoch.s_edges, epoch.s_edges[1:])))
    assert gaps == [1], f"the long calibration disturbed the flow: input gaps {gaps}"


@cocotb.test()
async def test_error_responses(dut):
    """SLVERR on unmapped offsets, CAL_RESULT writes, locked shadow, CAL_LOG2 range; partial
    WSTRB byte by byte; STATUS writes always OKAY; COMMIT reads 0."""
    tb = OgcTb(dut, SEED_ERRORS, 200000, "test_error_responses")
    params, rng = tb.params, tb.rng
    p = params
    await tb.reset()
    await tb.load(random_config(p, rng))
    regs = tb.regs
    for addr in regs.unmapped_offsets() + [rng.randrange(0x400, 0x1000) & 0xFFC for _ in range(3)]:
        data, resp = await tb.read(addr)
        assert (data, resp) == (0, SLVERR), f"read 0x{addr:03x}: 0x{data:x} resp {resp}, expected SLVERR 0"
        await tb.write_expect(addr, rng.getrandbits(32), what="unmapped")
    for chan in range(p.NCH):
        await tb.write_expect(REG_CAL_RESULT_BASE + 4 * chan, rng.getrandbits(32), what="CAL_RESULT")
    await tb.write_expect(REG_STATUS, STATUS_BUSY, what="STATUS BUSY bit")
    assert await tb.read_ok(REG_COMMIT) == 0, "COMMIT does not read 0"
    await tb.check_shadow("after error writes")
    # OFFSET and GAIN: bits above the field ignored, reads sign-extended, byte by byte.
    for chan in rng.sample(range(p.NCH), min(p.NCH, 3)):
        for base in (REG_OFFSET_BASE, REG_GAIN_BASE):
            await tb.write_expect(base + 4 * chan, rng.getrandbits(32), what="full word")
            for lane in rng.sample(range(4), 4):
                await tb.write_expect(base + 4 * chan, rng.getrandbits(32), 1 << lane, what=f"byte {lane}")
                await tb.check_shadow(f"0x{base + 4 * chan:03x} byte {lane}")
            await tb.write_expect(base + 4 * chan, rng.getrandbits(32), 0x6, what="bytes 1-2")
            await tb.check_shadow(f"0x{base + 4 * chan:03x} bytes 1-2")
    # CTRL: CAL_LOG2 above 16 refused, unused bits ignored, partial writes.
    for value in [(17 << 8), (31 << 8) | CTRL_BYPASS, (16 << 8) | 0xFFFF0000, 0xE0FC, CTRL_BYPASS]:
        await tb.write_expect(REG_CTRL, value, 0xF, what=f"CTRL 0x{value:x}")
        ctrl = await tb.read_ok(REG_CTRL)
        assert ctrl == regs.ctrl_image(), f"CTRL 0x{ctrl:x}, expected 0x{regs.ctrl_image():x}"
    await tb.write_expect(REG_CTRL, 20 << 8, 0x2, what="CTRL byte 1 out of range")
    await tb.write_expect(REG_CTRL, 9 << 8, 0x2, what="CTRL byte 1")
    assert await tb.read_ok(REG_CTRL) == regs.ctrl_image()
    await tb.write_expect(REG_CTRL, 0, 0x1, what="CTRL byte 0")
    assert await tb.read_ok(REG_CTRL) == regs.ctrl_image()
    await tb.cycles(4)
    # COMMIT without byte 0 or without START: nothing.
    swaps = tb.monitor.swap_count
    for value, strb in ((0xFFFFFFFF, 0x2), (0xFFFFFFFF, 0x8), (0xFFFFFFFE, 0xF)):
        await tb.write_expect(REG_COMMIT, value, strb, what="COMMIT without START")
    await tb.cycles(10)
    assert tb.monitor.swap_count == swaps, "a COMMIT write without START swapped"

    # Lock while BUSY: stall inside a frame so the swap waits.
    if p.NCH > 1:
        tb.set_full_rate()
        tb.hold_m_axis(True)
        tb.send(random_samples(p, rng, whole_frames(p, 30)))
        await tb.wait_frozen(2000)
        assert int(dut.u_frame.frm_open.value), "stall not inside a frame"
        await tb.write_ok(REG_COMMIT, 1)
        status = await tb.status()
        assert status & STATUS_BUSY, f"STATUS 0x{status:x} with the commit pending, expected BUSY"
        snapshot = (list(regs.offsets), list(regs.gains))
        for chan in range(p.NCH):
            await tb.write_expect(REG_OFFSET_BASE + 4 * chan, rng.getrandbits(32), busy=True, what="locked OFFSET")
            await tb.write_expect(REG_GAIN_BASE + 4 * chan, rng.getrandbits(32), 1 << rng.randrange(4),
                                  busy=True, what="locked GAIN")
        await tb.write_expect(REG_COMMIT, 1, busy=True, what="locked COMMIT")
        await tb.write_expect(REG_CTRL, regs.ctrl_image(), what="CTRL while BUSY")
        await tb.write_expect(REG_STATUS, 0, what="STATUS while BUSY")
        assert (regs.offsets, regs.gains) == snapshot
        await tb.check_shadow("locked")
        for chan in range(p.NCH):
            await tb.read_ok(REG_CAL_RESULT_BASE + 4 * chan)
        assert (await tb.status()) & STATUS_BUSY, "BUSY dropped while stalled"
        tb.hold_m_axis(False)
        await tb.wait_not_busy()
        await tb.drain()
        cover("locked while busy")
    # Reset while BUSY: everything back to reset values.
    if p.NCH > 1:
        tb.hold_m_axis(True)
        tb.send(random_samples(p, rng, whole_frames(p, 30)))
        await tb.wait_frozen(2000)
        await tb.commit()
        assert (await tb.status()) & STATUS_BUSY
        await tb.reset()
        await check_reset_registers(tb)
        tb.hold_m_axis(False)


@cocotb.test()
async def test_axil_channel_order(dut):
    """AW before W, W before AW, together; B and R held; WSTRB = 0; address bits 1:0 ignored."""
    tb = OgcTb(dut, SEED_ERRORS ^ 0x55, 80000, "test_axil_channel_order", axil_master=False)
    params, rng = tb.params, tb.rng
    p = params
    bus = tb.raw
    await tb.reset()
    orders = ["aw_first", "w_first", "together"]
    regs = RegModel(p)
    for step in range(12):
        chan = rng.randrange(p.NCH)
        base = rng.choice([REG_OFFSET_BASE, REG_GAIN_BASE])
        value = rng.getrandbits(32)
        addr = base + 4 * chan + rng.randint(0, 3)
        expected, _, _ = regs.write(addr, value, 0xF)
        resp = await bus.write(addr, value, order=orders[step % 3], gap=rng.randint(0, 4), b_delay=rng.randint(0, 4))
        assert resp == expected == OKAY, f"write 0x{addr:03x} ({orders[step % 3]}): resp {resp}"
        data, resp = await bus.read(base + 4 * chan + rng.randint(0, 3), r_delay=rng.randint(0, 4))
        assert (data, resp) == regs.read(addr), f"0x{addr:03x} reads 0x{data:08x} after a {orders[step % 3]} write"
    # WSTRB = 0: OKAY and nothing changes, COMMIT with WSTRB = 0 starts nothing.
    resp = await bus.write(REG_GAIN_BASE, 0x12345678, strb=0, order="w_first", gap=2)
    assert resp == OKAY
    assert (await bus.read(REG_GAIN_BASE)) == regs.read(REG_GAIN_BASE), "WSTRB = 0 changed GAIN[0]"
    swaps = tb.monitor.swap_count
    assert await bus.write(REG_COMMIT, 0xFFFFFFFF, strb=0, order="aw_first", gap=1) == OKAY
    await ClockCycles(dut.aclk, 10)
    assert tb.monitor.swap_count == swaps, "COMMIT with WSTRB = 0 swapped"
    assert await bus.write(REG_CTRL, 0xFFFFFFFF, strb=0) == OKAY
    assert (await bus.read(REG_CTRL)) == (0, OKAY), "CTRL with WSTRB = 0 changed"
    for order in orders:
        assert await bus.write(0x00C, 0x1234, order=order, gap=1, b_delay=2) == SLVERR
    assert await bus.read(0xFFC, r_delay=3) == (0, SLVERR)
    # Reset with a B response waiting.
    await bus.hold_write_response(REG_OFFSET_BASE, 7)
    await tb.reset()
    for chan in range(p.NCH):
        assert await bus.read(REG_OFFSET_BASE + 4 * chan) == (0, OKAY)
        assert await bus.read(REG_GAIN_BASE + 4 * chan) == (p.UNITY, OKAY)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_zero_toggles_idle(dut):
    """With s_axis idle and the pipeline drained no signal of the block changes."""
    tb = OgcTb(dut, SEED_IDLE, 80000, "test_zero_toggles_idle")
    params, rng = tb.params, tb.rng
    p = params
    await tb.reset()
    signals = collect_signals(dut)
    names = [name for name, _ in signals]
    missing = [register for register in DATAPATH_REGISTERS if not any(register in name for name in names)]
    assert not missing, f"hierarchy walk found {len(signals)} signals but not {missing}"
    log(dut, f"idle-toggle check over {len(signals)} signals")
    record("idle_signals", len(signals))
    await tb.load(random_config(p, rng))
    await start_cal(tb, 2)
    tb.set_full_rate()
    tb.send(random_samples(p, rng, whole_frames(p, 40)))
    counter = ToggleCounter(signals)
    await counter.count(dut.aclk, 30)
    moving = [register for register in DATAPATH_REGISTERS if not any(register in name for name in counter.toggles)]
    assert not moving, f"toggle counter saw no change of {moving} while streaming"
    await tb.drain()
    counts = []
    for round_index in range(2):
        tb.set_random_flow()
        if round_index == 1:
            await start_cal(tb, 8)     # a calibration left running: its registers stay still too
        await stream_and_check(tb, whole_frames(p, 60), f"round {round_index}")
        tb.set_full_rate()
        await tb.cycles(p.latency + 10)
        counts.append(await check_idle_toggles(dut, signals, IDLE_CYCLES, f"round {round_index}"))
    record("idle_toggles", counts)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_float_reference(dut):
    """Outputs against a double-precision numpy reference of the correction: the error stays
    within half an output LSB where SH > 0 (zero where SH <= 0), clamps exactly at the rails."""
    tb = OgcTb(dut, SEED_FLOAT, 80000, "test_float_reference")
    params, rng = tb.params, tb.rng
    p = params
    await tb.reset()
    config = random_config(p, rng)
    await tb.load(config)
    tb.set_full_rate()
    count = whole_frames(p, FLOAT_SAMPLES)
    phase = np.arange(count)
    x_float = 0.7 * np.sin(2 * np.pi * 0.0123 * phase) + 0.25 * np.sin(2 * np.pi * 0.31 * phase + 1.0)
    x_int = [int(v) for v in np.clip(np.round(x_float * (1 << (p.BIN - 1))), p.x_min, p.x_max)]
    outputs = await stream_and_check(tb, 0, "float reference", samples=x_int)
    channels = np.arange(count) % p.NCH
    offsets = np.asarray(config.offsets, dtype=np.float64)[channels]
    gains = np.asarray(config.gains, dtype=np.float64)[channels] / p.UNITY
    reference = (np.asarray(x_int, dtype=np.float64) - offsets) * gains * 2.0 ** (p.BOUT - p.BIN)
    clipped = np.clip(reference, p.y_min, p.y_max)
    error = np.asarray(outputs, dtype=np.float64) - clipped
    bound = 0.5 if p.SH > 0 else 0.0
    inside = (reference >= p.y_min) & (reference <= p.y_max)
    worst = float(np.max(np.abs(error[inside]))) if inside.any() else 0.0
    log(dut, f"float reference: worst error {worst:.4f} LSB (bound {bound}), "
             f"{int((~inside).sum())} clamped samples")
    record("float_worst_error_lsb", worst)
    assert np.all(error[inside] > -bound - 1e-12) and np.all(error[inside] <= bound + 1e-12), (
        f"error against the float reference beyond {bound} LSB: worst {worst}")
    assert np.all(np.abs(error[~inside]) <= bound + 1e-12), "a clamped output is not at the rail"
    if bound:
        mean_error = float(np.mean(error[inside]))
        assert abs(mean_error) < 0.1, f"mean error {mean_error} LSB: rounding is biased"


# --------------------------------------------------------------------------------------------
def required_cover_points(params):
    names = ["reset while streaming", "reset while calibrating", "gain -2 at full scale",
             "gain below 2 at full scale", "offset at minimum", "offset at maximum",
             "frame error missing tlast", "cal 2^0", "cal start refused"]
    if params.NCH > 1:
        names += ["frame error early tlast", "commit pending while m_axis stalled",
                  "swap after a stall with the commit pending", "locked while busy"]
    if params.NCH <= MAX_IN_FLIGHT - 2:
        names.append("swap while m_axis stalled")
    if params.NCH == 1:
        names.append("cal 2^16")
    if params.BOUT < params.BIN:
        names.append("bypass saturation")
    return names


@cocotb.test()
async def test_cover_summary(dut):
    """Every required cover point of this parameter set was hit by the tests above."""
    await cover_summary(dut, required_cover_points(params_from_env()), MEASUREMENTS)


# --------------------------------------------------------------------------------------------
PARAMETER_SETS = {
    "defaults": {"NCH": 4, "BIN": 16, "BGAIN": 18, "BOUT": 16},
    "nch1": {"NCH": 1, "BIN": 16, "BGAIN": 18, "BOUT": 16},
    "bout_above_bin": {"NCH": 4, "BIN": 12, "BGAIN": 18, "BOUT": 20},
    "bout_below_bin": {"NCH": 4, "BIN": 16, "BGAIN": 18, "BOUT": 10},
    "nch8_wide": {"NCH": 8, "BIN": 24, "BGAIN": 24, "BOUT": 32},
}
COMMON_TESTS = [
    "test_program_and_stream", "test_throughput_latency", "test_reset_while_streaming",
    "test_commit_while_streaming", "test_commit_while_m_axis_stalled", "test_gain_offset_extremes",
    "test_bypass", "test_framing_errors", "test_sat_w1c", "test_calibration",
    "test_error_responses", "test_axil_channel_order", "test_zero_toggles_idle", "test_float_reference",
]


def cocotb_tests_of(parameters):
    """The cocotb tests of one set: the 2^16-sample calibration only at NCH = 1; the cover
    summary last."""
    names = list(COMMON_TESTS)
    if parameters["NCH"] == 1:
        names.append("test_calibration_long")
    return names + ["test_cover_summary"]


@pytest.mark.parametrize("name", list(PARAMETER_SETS))
def test_top_sim(name):
    parameters = PARAMETER_SETS[name]
    tests = cocotb_tests_of(parameters)
    num_tests = dspsim.run_param_set("ogc", "ogc_top", dspsim.rtl_sources("ogc") + dspsim.checker_sources("ogc"),
                                     "test_top", name, parameters, "top", seed=SIM_SEED, testcase=tests)
    assert num_tests == len(tests), f"{num_tests} cocotb tests ran, expected {len(tests)}"
