"""Top-level self-checking tests of lat_top, and the pytest entry that runs them per parameter set.

Every output is compared bit for bit with the model; the tests also measure the cycles per
output, the latency, idle toggles and the error power against the float reference, and count
the test plan's cover points.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import latsim  # noqa: E402
from dsptb import check_idle_toggles, cover_summary  # noqa: E402
from lat_model import (REG_COMMIT, REG_K_BASE, REG_STATUS, RESP_OKAY, RESP_SLVERR, STATUS_BUSY,  # noqa: E402
                       LatFilter, k_after_write, k_image, output_value, step_up,
                       k_to_float, to_signed)
from lat_reference import TOLERANCE_DB, error_ratio_db, make_input, minimum_phase_lowpass_k  # noqa: E402
from lat_sched import all_phases, idle_latency, stall_phase_name  # noqa: E402
from lat_tb import (COVER_COUNTS, LatTb, ToggleCounter, burst_pause,  # noqa: E402
                    check_switch, check_wave, collect_signals, cover, decode_output, random_k,
                    random_samples, required_cover_points, spaced_pause, stall_pause)

# Named fixed seeds, one per test.
SEED_PROGRAM_STREAM = 0x1A7E5001
SEED_THROUGHPUT = 0x1A7E5002
SEED_STALLS = 0x1A7E5003
SEED_RESET = 0x1A7E5004
SEED_COMMIT_STREAMING = 0x1A7E5005
SEED_COMMIT_STALLED = 0x1A7E5006
SEED_ERRORS = 0x1A7E5007
SEED_SAT = 0x1A7E5008
SEED_K_MINUS_ONE = 0x1A7E5009
SEED_RANDOM_SETS = 0x1A7E500A
SEED_CHANNEL_ORDER = 0x1A7E500B
SEED_IDLE_TOGGLES = 0x1A7E500C
SEED_FLOAT = 0x1A7E500D
SIM_SEED = 20261219

FLOAT_SAMPLES = 2000
IDLE_CYCLES = 120
STALL_CHUNK_SAMPLES = 40
STALL_RANDOM_CHUNKS = 3
MEASUREMENTS = {}

# Datapath registers the specification names; the idle-toggle walk must find every one.
DATAPATH_REGISTERS = ["seq_x_s0", "eng_state", "eng_fq_s1", "eng_gq_s1", "eng_f_s1", "eng_d_s1",
                      "eng_f_s2", "eng_g_s2", "out_y_s3", "out_y_s4", "skid_head_data"]


def log(dut, text):
    dut._log.info(text)


def record(name, value):
    MEASUREMENTS[name] = value


def expected_segments(params, samples, segments):
    """Model outputs with the set changing at sample indices [(index, k), ...]; and SAT."""
    filt = LatFilter(params, segments[0][1])
    changes = dict(segments)
    outputs = []
    for index, x in enumerate(samples):
        if index in changes:
            filt.set_bank(changes[index])
        outputs.append(filt.step(x)[0])
    return outputs, filt.sat


def saturation_flags(params, samples, segments):
    """Per sample: did any of its stage sums or its output saturate (model, set changes)."""
    filt = LatFilter(params, segments[0][1])
    changes = dict(segments)
    flags = []
    for index, x in enumerate(samples):
        if index in changes:
            filt.set_bank(changes[index])
        flags.append(filt.step(x)[1])
    return flags


class Scoreboard:
    """The sets active over one epoch: a set loaded while idle applies from the next sample."""

    def __init__(self, tb):
        self.tb = tb
        self.epoch = None
        self.segments = None
        self.restart()

    def restart(self):
        """After a reset: the active set is zero from the first sample on."""
        self.epoch = self.tb.monitor.epoch
        self.segments = [(0, [0] * self.tb.params.M)]

    async def load(self, k):
        assert self.tb.monitor.in_flight() == 0, "load while samples are in flight"
        await self.tb.load_set(k)
        index = len(self.tb.monitor.epoch.samples)
        self.segments = [seg for seg in self.segments if seg[0] != index] + [(index, list(k))]

    def check(self, complete=True, label="stream"):
        """Bit-exact outputs; returns (outputs, the model's sticky SAT since the reset)."""
        params = self.tb.params
        epoch = self.tb.monitor.epoch
        assert epoch is self.epoch, "scoreboard not restarted after a reset"
        outputs = [decode_output(params, word, index) for index, word in enumerate(epoch.words)]
        assert len(outputs) <= len(epoch.samples), (
            f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs (duplicated output)")
        if complete:
            assert len(outputs) == len(epoch.samples), (
                f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs (dropped sample)")
        expected, sat = expected_segments(params, epoch.samples, self.segments)
        for index, value in enumerate(outputs):
            assert value == expected[index], (
                f"{label}: output {index} is {value}, model {expected[index]} "
                f"(input {epoch.samples[index]}, m_axis edge {epoch.m_edges[index]})")
        return outputs, sat


async def reset_and_restart(tb, board):
    old = await tb.reset()
    board.restart()
    return old


async def stream_and_check(tb, board, count, label, samples=None):
    """Stream samples with the current flow settings; scoreboard the epoch and SAT."""
    if samples is None:
        samples = random_samples(tb.params, tb.rng, count)
    tb.send(samples)
    await tb.drain()
    outputs, sat = board.check(label=label)
    await tb.check_sat(sat, label)
    return outputs


async def reset_mid_stream(tb, board, label, count=60, accepted=20):
    """Reset with samples in flight; what left before the reset matches the model."""
    tb.send(random_samples(tb.params, tb.rng, count))
    await tb.wait_accepted(len(tb.monitor.epoch.samples) + accepted, 20000)
    before = COVER_COUNTS.get("reset while streaming", 0)
    board.check(complete=False, label=f"{label} before reset")
    await reset_and_restart(tb, board)
    assert COVER_COUNTS.get("reset while streaming", 0) > before, "reset did not land mid-stream"


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_program_and_stream(dut):
    """Reset values, y = x with k = 0, program and read back, commit, stream with gaps and
    backpressure, a reset mid-stream, then a second set."""
    tb = LatTb(dut, SEED_PROGRAM_STREAM, 200000, "test_program_and_stream")
    params, rng = tb.params, tb.rng
    board = Scoreboard(tb)
    await reset_and_restart(tb, board)
    await tb.check_reset_registers()
    tb.set_random_flow(source_busy=0.3, sink_busy=0.3)
    outputs = await stream_and_check(tb, board, 80, "k = 0")
    samples = tb.monitor.epoch.samples
    assert outputs == [output_value(params, x)[0] for x in samples], "k = 0 did not give y = x"
    for round_index in range(2):
        k = random_k(params, rng)
        await tb.program(k)
        await tb.check_k(k)
        status = await tb.read_ok(REG_STATUS)
        assert not status & STATUS_BUSY, f"STATUS 0x{status:x}: BUSY without a commit"
        await board.load(k)
        await tb.check_k(k)
        tb.set_random_flow(source_busy=0.3, sink_busy=0.3)
        await stream_and_check(tb, board, 150, f"round {round_index}")
        if round_index == 0:
            await reset_mid_stream(tb, board, "round 0")
            await tb.check_reset_registers()


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_throughput_latency(dut):
    """One output every S cycles at full load and at exactly S spacing; constant latency
    2M + 5 with samples at least S cycles apart."""
    tb = LatTb(dut, SEED_THROUGHPUT, 150000, "test_throughput_latency")
    params, rng = tb.params, tb.rng
    board = Scoreboard(tb)
    await reset_and_restart(tb, board)
    await board.load(random_k(params, rng))
    latency = idle_latency(params)

    # Full load: s_axis_tvalid and m_axis_tready held high.
    tb.set_full_rate()
    count = 40 + 4 * params.engines_used
    await stream_and_check(tb, board, count, "full load")
    epoch = tb.monitor.epoch
    steady = epoch.m_edges[6:]
    pair_spans = sorted({b - a for a, b in zip(steady, steady[2:])})
    cycles_per_output = (steady[-1] - steady[0]) / (len(steady) - 1)
    log(dut, f"full load: spans over two outputs {pair_spans}, {cycles_per_output:.3f} cycles per "
             f"output, S = {params.S}")
    record("full_load_cycles_per_output", cycles_per_output)
    record("full_load_gaps", sorted({b - a for a, b in zip(steady, steady[1:])}))
    assert pair_spans == [2 * params.S], (
        f"full load: cycles spanned by two consecutive outputs {pair_spans}, expected 2S = {2 * params.S}")
    in_spans = sorted({b - a for a, b in zip(epoch.s_edges[6:], epoch.s_edges[8:])})
    assert in_spans == [2 * params.S], f"full load: input spans over two samples {in_spans}"

    await reset_mid_stream(tb, board, "full load")
    await board.load(random_k(params, rng))

    # Exactly S cycles apart: every output S cycles after the previous, latency 2M + 5.
    tb.source.set_pause_generator(spaced_pause(rng, params.S, 0))
    await stream_and_check(tb, board, 40, "spaced by S")
    epoch = tb.monitor.epoch
    in_gaps = sorted({b - a for a, b in zip(epoch.s_edges, epoch.s_edges[1:])})
    out_gaps = sorted({b - a for a, b in zip(epoch.m_edges, epoch.m_edges[1:])})
    latencies = sorted({m - s for s, m in zip(epoch.s_edges, epoch.m_edges)})
    log(dut, f"spaced by S: input gaps {in_gaps}, output gaps {out_gaps}, latencies {latencies}")
    assert in_gaps == [params.S], f"testbench spacing {in_gaps}, expected S = {params.S}"
    assert out_gaps == [params.S], f"output gaps {out_gaps} at input spacing S = {params.S}"
    assert latencies == [latency], f"latencies {latencies}, expected 2M + 5 = {latency}"

    # At least S apart, random extra spacing.
    start = len(epoch.samples)
    tb.source.set_pause_generator(spaced_pause(rng, params.S, 5))
    await stream_and_check(tb, board, 60, "spaced by S or more")
    spacing = [b - a for a, b in zip(epoch.s_edges[start:], epoch.s_edges[start + 1:])]
    assert min(spacing) >= params.S, f"testbench spacing {spacing} below S"
    latencies = sorted({m - s for s, m in zip(epoch.s_edges, epoch.m_edges)})
    log(dut, f"latency {latencies} edges, expected 2M + 5 = {latency}")
    record("latency", latencies)
    assert latencies == [latency], f"latencies {latencies}, expected 2M + 5 = {latency} for every sample"


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_stall_every_phase(dut):
    """m_axis stalls that freeze the engines at every wavefront phase (engine, stage)."""
    tb = LatTb(dut, SEED_STALLS, 400000, "test_stall_every_phase")
    params, rng = tb.params, tb.rng
    board = Scoreboard(tb)
    await reset_and_restart(tb, board)
    await board.load(random_k(params, rng))
    monitor = tb.monitor
    phases = all_phases(params)
    # Directed sweep: with m_axis held, three samples back to back fill the output buffer and the
    # push register; a fourth sample sent `delay` cycles later is due at a stage that moves with
    # the delay when the engines freeze.
    tb.source.clear_pause_generator()
    tb.source.pause = False
    delay = 0
    delay_limit = 2 * params.M + 2 * params.S + 12
    while any(monitor.stall_cycles.get(phase, 0) == 0 for phase in phases) and delay < delay_limit:
        tb.hold_m_axis(True)
        start = len(monitor.epoch.samples)
        tb.send(random_samples(params, rng, 3))
        await tb.wait_accepted(start + 3, 200)
        await tb.cycles(delay)
        tb.send(random_samples(params, rng, 1))
        await tb.cycles(2 * params.M + 12)
        tb.hold_m_axis(False)
        await tb.drain()
        delay += 1
    log(dut, f"directed sweep: {len(monitor.stall_cycles)} of {len(phases)} phases after {delay} delays")
    # Random source gaps and long random m_axis stalls on top.
    tb.sink.set_pause_generator(stall_pause(rng, params.S, 2 * params.M + 8, params.S + 2))
    tb.source.set_pause_generator(burst_pause(rng, 0.4, params.S + 1))
    for _ in range(STALL_RANDOM_CHUNKS):
        tb.send(random_samples(params, rng, STALL_CHUNK_SAMPLES))
        await tb.wait_accepted(len(monitor.epoch.samples) + STALL_CHUNK_SAMPLES,
                               STALL_CHUNK_SAMPLES * 40 * params.S + 2000)
    await tb.drain()
    _, sat = board.check(label="stalls")
    await tb.check_sat(sat, "stalls")
    counts = {stall_phase_name(params, *phase): monitor.stall_cycles.get(phase, 0) for phase in phases}
    log(dut, f"stall cycles per phase {counts}")
    record("stall_cycles_per_phase", counts)
    missing = [name for name, hits in counts.items() if hits == 0]
    assert not missing, f"no stall at phases {missing}"
    assert not monitor.unreachable_stalls, (
        f"stalls with an issue due at a stage the engine does not own (edge, engine, stage): "
        f"{monitor.unreachable_stalls[:10]}")
    if params.last_group < params.S:
        assert COVER_COUNTS.get("ragged engine stalled", 0) > 0, "ragged last engine never stalled"

    # Reset while the engines are frozen, then a short stream against a fresh model.
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 30))
    await tb.wait_frozen(3000)
    old = await tb.reset()
    board.restart()
    del old
    await board.load(random_k(params, rng))
    tb.set_random_flow()
    await stream_and_check(tb, board, 40, "after the reset")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_reset_while_streaming(dut):
    """Asynchronous reset mid-stream: outputs idle, registers at reset, fresh state after."""
    tb = LatTb(dut, SEED_RESET, 200000, "test_reset_while_streaming")
    params, rng = tb.params, tb.rng
    board = Scoreboard(tb)
    await reset_and_restart(tb, board)
    for round_index in range(3):
        k = random_k(params, rng)
        await board.load(k)
        tb.set_random_flow(source_busy=0.2, sink_busy=0.4 if round_index == 1 else 0.2)
        tb.send(random_samples(params, rng, 120, full_scale=0.5))
        await tb.wait_accepted(rng.randint(10, 60), 20000)
        if round_index == 2:
            # A shadow write just before the reset: the reset clears the shadow too.
            await tb.write_ok(REG_K_BASE, params.k_min)
        before = COVER_COUNTS.get("reset while streaming", 0)
        board.check(complete=False, label=f"round {round_index} before reset")
        await reset_and_restart(tb, board)
        assert COVER_COUNTS.get("reset while streaming", 0) > before, "reset did not land mid-stream"
        await tb.check_no_output(idle_latency(params) + 20)
        assert not tb.monitor.epoch.samples and not tb.monitor.epoch.words
        await tb.check_reset_registers()
        # The state is zero: a fresh model matches the next stream exactly.
        await board.load(random_k(params, rng))
        await stream_and_check(tb, board, 50, f"round {round_index} after reset")
        await reset_and_restart(tb, board)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_commit_while_streaming(dut):
    """Set B committed while set A streams: one switch index s with c_w - 2 <= s <= c_r, equal
    to the number of samples admitted before the swap edge; the COMMIT write is delayed over
    the rounds so that the swap lands at every phase of the wavefront."""
    tb = LatTb(dut, SEED_COMMIT_STREAMING, 400000, "test_commit_while_streaming")
    params, rng = tb.params, tb.rng
    board = Scoreboard(tb)
    rounds = min(2 * params.S, 6) if params.S > 1 else 3
    windows = []
    await reset_and_restart(tb, board)
    for round_index in range(rounds):
        if round_index == 1:
            tb.send(random_samples(params, rng, 60))
            await tb.wait_accepted(len(tb.monitor.epoch.samples) + 20, 20000)
        if round_index > 0:
            await reset_and_restart(tb, board)
        k_a = random_k(params, rng)
        k_b = random_k(params, rng)
        await board.load(k_a)
        tb.set_random_flow(source_busy=0.2 if round_index % 2 else 0.0, sink_busy=0.2)
        tb.send(random_samples(params, rng, 80 + 2 * params.M))
        await tb.wait_accepted(20, 20000)
        await tb.program(k_b)
        await tb.cycles(round_index * max(1, (2 * params.S) // rounds))
        waves_before = tb.monitor.wave_count
        await tb.commit()
        status = await tb.wait_not_busy()
        assert not status & STATUS_BUSY
        assert not tb.source.empty(), "stream ended before the wave finished: not a mid-stream commit"
        await tb.drain()
        epoch = tb.monitor.epoch
        assert tb.monitor.wave_count == waves_before + 1, "one commit, not one wave"
        swap_edge = check_wave(params, epoch.waves[-1], f"round {round_index}")
        c_w, c_r = epoch.commit_window(epoch.last_commit_write())
        admitted = epoch.admitted_before(swap_edge)
        switch, found, sat = check_switch(params, epoch, k_a, k_b, c_w, c_r, label=f"round {round_index}",
                                          defined=admitted)
        assert admitted in found, (
            f"round {round_index}: {admitted} samples admitted before the swap edge {swap_edge}, "
            f"but the outputs switch at {found}")
        await tb.check_sat(sat, f"round {round_index}")
        windows.append({"c_w": c_w, "c_r": c_r, "s": found})
        log(dut, f"round {round_index}: switch at {found}, admitted before swap edge {admitted}, "
                 f"c_w = {c_w}, c_r = {c_r}")
    record("commit_while_streaming", windows)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_commit_while_m_axis_stalled(dut):
    """Commit with m_axis held and the engines frozen: the wave waits, BUSY and the lock hold,
    STATUS writes still answer OKAY; after the release a clean switch."""
    tb = LatTb(dut, SEED_COMMIT_STALLED, 200000, "test_commit_while_m_axis_stalled")
    params, rng = tb.params, tb.rng
    board = Scoreboard(tb)
    await reset_and_restart(tb, board)
    k_a = random_k(params, rng)
    k_b = random_k(params, rng)
    await board.load(k_a)
    tb.set_full_rate()
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 60))
    await tb.wait_frozen(4000)
    await tb.program(k_b)
    waves_before = tb.monitor.wave_count
    await tb.commit()
    for _ in range(6):
        status = await tb.read_ok(REG_STATUS)
        assert status & STATUS_BUSY, f"STATUS 0x{status:x}: BUSY dropped while m_axis is stalled"
    # Locked: K and COMMIT writes get SLVERR and change nothing; STATUS writes are OKAY.
    for addr, value in [(REG_K_BASE, ~k_b[0]), (REG_K_BASE + 4 * (params.M - 1), 1), (REG_COMMIT, 1)]:
        resp = await tb.write(addr, value)
        assert resp == RESP_SLVERR, f"write 0x{addr:03x} while BUSY: resp {resp}, expected SLVERR"
    resp = await tb.write_byte(REG_K_BASE, 0, 0x5A)
    assert resp == RESP_SLVERR, f"byte write to K[1] while BUSY: resp {resp}, expected SLVERR"
    resp = await tb.write(REG_STATUS, 0x3)
    assert resp == RESP_OKAY, f"STATUS write while BUSY: resp {resp}, expected OKAY"
    status = await tb.read_ok(REG_STATUS)
    assert status & STATUS_BUSY, f"STATUS 0x{status:x}: a STATUS write cleared BUSY"
    await tb.check_k(k_b)
    assert not tb.monitor.epoch.waves[-1]["loads"], "a coefficient loaded while the engines were frozen"
    assert int(dut.u_seq.seq_advance.value) == 0, "engines not frozen any more"
    tb.sink.set_pause_generator(burst_pause(rng, 0.2, 4))
    status = await tb.wait_not_busy()
    await tb.drain()
    epoch = tb.monitor.epoch
    assert tb.monitor.wave_count == waves_before + 1
    swap_edge = check_wave(params, epoch.waves[-1], "stalled commit")
    c_w, c_r = epoch.commit_window(epoch.last_commit_write())
    admitted = epoch.admitted_before(swap_edge)
    switch, found, sat = check_switch(params, epoch, k_a, k_b, c_w, c_r, label="stalled commit",
                                      defined=admitted)
    assert admitted in found, (
        f"stalled commit: {admitted} samples admitted before the swap edge, outputs switch at {found}")
    await tb.check_sat(sat, "stalled commit")
    log(dut, f"stalled commit: switch at {found}, c_w = {c_w}, c_r = {c_r}")
    record("commit_while_stalled", {"c_w": c_w, "c_r": c_r, "s": found})
    assert COVER_COUNTS.get("swap while m_axis stalled", 0) > 0, "cover point swap while m_axis stalled missed"

    # BUSY lasts 2M cycles without stalls: reads on the edges around the end see it exactly.
    board_k = random_k(params, rng)
    await tb.program(board_k)
    bus_before = len(epoch.writes)
    await tb.commit()
    write = epoch.writes[bus_before]
    status = await tb.wait_not_busy()
    wave = epoch.waves[-1]
    last_load_edge = wave["loads"][-1][0]
    assert last_load_edge - write["bvalid_edge"] == 2 * params.M, (
        f"K[M] loaded {last_load_edge - write['bvalid_edge']} edges after BVALID, expected 2M")
    busy_reads = [read for read in epoch.reads if read["ar_edge"] >= write["bvalid_edge"]]
    for read in busy_reads:
        busy = bool(read["data"] & STATUS_BUSY)
        assert busy == (read["ar_edge"] < last_load_edge), (
            f"STATUS read with AR at edge {read['ar_edge']} shows BUSY {int(busy)}; "
            f"COMMIT BVALID at {write['bvalid_edge']}, K[M] loaded at {last_load_edge}")

    # Reset while frozen with a full pipeline and a waiting wave, then recover.
    tb.hold_m_axis(True)
    tb.send(random_samples(params, rng, 30))
    await tb.wait_frozen(4000)
    await tb.commit()
    assert (await tb.read_ok(REG_STATUS)) & STATUS_BUSY, "BUSY not set by the commit"
    await reset_and_restart(tb, board)
    await tb.check_reset_registers()
    tb.set_random_flow()
    await board.load(k_b)
    await stream_and_check(tb, board, 40, "after the reset")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_register_errors(dut):
    """SLVERR with data 0 on unmapped offsets; STATUS writes OKAY with BUSY and bit 1 ignored;
    K field width and sign extension; partial WSTRB; COMMIT without byte 0 or START."""
    tb = LatTb(dut, SEED_ERRORS, 200000, "test_register_errors")
    params, rng = tb.params, tb.rng
    board = Scoreboard(tb)
    await reset_and_restart(tb, board)
    k = random_k(params, rng)
    await board.load(k)
    shadow = list(k)

    unmapped = [0x008, 0x00C, 0x0FC, REG_K_BASE + 4 * params.M, 0x400, 0xFFC]
    if params.M < 32:
        unmapped.append(REG_K_BASE + 4 * 32)
    for addr in unmapped:
        data, resp = await tb.read(addr)
        assert resp == RESP_SLVERR and data == 0, f"read 0x{addr:03x}: resp {resp} data 0x{data:x}, expected SLVERR 0"
        resp = await tb.write(addr, rng.getrandbits(32))
        assert resp == RESP_SLVERR, f"write 0x{addr:03x}: resp {resp}, expected SLVERR"
    resp = await tb.write(REG_STATUS, 0xFFFFFFFB)
    assert resp == RESP_OKAY, f"write STATUS: resp {resp}, expected OKAY"
    status = await tb.read_ok(REG_STATUS)
    assert status == 0, f"STATUS 0x{status:x} after writing 1s to BUSY and bit 1, expected 0"
    data = await tb.read_ok(REG_COMMIT)
    assert data == 0, f"COMMIT reads 0x{data:x}, expected 0"
    await tb.check_k(shadow)
    assert len(tb.monitor.epoch.waves) == 1, "an error write or a STATUS write started a wave"

    # K unused bits ignored, reads sign-extended; partial WSTRB byte by byte.
    for index in rng.sample(range(params.M), min(params.M, 3)):
        value = rng.getrandbits(32)
        await tb.write_ok(REG_K_BASE + 4 * index, value)
        shadow[index] = to_signed(value, params.BK)
        assert await tb.read_ok(REG_K_BASE + 4 * index) == k_image(params, shadow[index]), f"K[{index + 1}] image"
        for lane in rng.sample(range(4), 4):
            byte = rng.getrandbits(8)
            resp = await tb.write_byte(REG_K_BASE + 4 * index, lane, byte)
            assert resp == RESP_OKAY, f"K[{index + 1}] byte {lane}: resp {resp}"
            shadow[index] = k_after_write(params, shadow[index], byte << (8 * lane), 1 << lane)
            image = await tb.read_ok(REG_K_BASE + 4 * index)
            assert image == k_image(params, shadow[index]), (
                f"K[{index + 1}] after byte {lane} = 0x{byte:02x}: 0x{image:08x}, "
                f"expected 0x{k_image(params, shadow[index]):08x}")
    await tb.check_k(shadow)

    # COMMIT without byte 0 strobed, or with START clear: no wave.
    waves = tb.monitor.wave_count
    for lane in (1, 2, 3):
        resp = await tb.write_byte(REG_COMMIT, lane, 0xFF)
        assert resp == RESP_OKAY, f"COMMIT byte {lane}: resp {resp}"
    await tb.write_ok(REG_COMMIT, 0xFFFFFFFE)
    status = await tb.read_ok(REG_STATUS)
    assert not status & STATUS_BUSY, "a COMMIT without START started a commit"
    await tb.cycles(2 * params.M + 10)
    assert tb.monitor.wave_count == waves, "a COMMIT write without START started a wave"
    # The stream still uses the first set; then the edited shadow goes in.
    tb.set_random_flow()
    await stream_and_check(tb, board, 40, "after error writes")
    await board.load(shadow)
    await stream_and_check(tb, board, 40, "edited shadow")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_sat_sticky_w1c(dut):
    """SAT sets on saturation, stays set, clears only by a STATUS write with byte 0 strobed and
    bit 2 set, sets again on the next saturation, and clears on reset."""
    tb = LatTb(dut, SEED_SAT, 200000, "test_sat_sticky_w1c")
    params, rng = tb.params, tb.rng
    board = Scoreboard(tb)
    await reset_and_restart(tb, board)
    tb.set_random_flow()
    quiet = [rng.randint(params.x_min // 4, params.x_max // 4) for _ in range(40)]
    await stream_and_check(tb, board, 0, "quiet, k = 0", samples=quiet)
    await tb.check_sat(False, "k = 0")
    k_growth = [params.k_min] * params.M
    await board.load(k_growth)
    loud = [params.x_max if n % 2 == 0 else params.x_min for n in range(6)] + \
        random_samples(params, rng, 30, full_scale=1.0)
    await stream_and_check(tb, board, 0, "saturating", samples=loud)
    await tb.check_sat(True, "saturating stream")
    cover("sat set")
    for lane, value in ((1, 0xFF), (2, 0xFF), (3, 0xFF)):
        assert await tb.write_byte(REG_STATUS, lane, value) == RESP_OKAY
    await tb.write_ok(REG_STATUS, 0xFFFFFFFB)
    await tb.check_sat(True, "after writes that do not clear SAT")
    await tb.write_ok(REG_STATUS, 0x4)
    status = await tb.check_sat(False, "after the W1C write")
    assert status == 0, f"STATUS 0x{status:x} after clearing SAT"
    cover("sat cleared")
    # Quiet stream with k = 0 again: SAT stays clear.
    await board.load([0] * params.M)
    tb.send(quiet)
    await tb.drain()
    board.check(label="quiet after clear")
    await tb.check_sat(False, "quiet stream after the clear")
    # Saturate again, clear with a byte write to lane 0 mid-stream; samples sent after the clear
    # saturate again (the model says so) and set SAT again.
    await board.load(k_growth)
    tb.send(random_samples(params, rng, 40, full_scale=1.0))
    await tb.wait_accepted(len(tb.monitor.epoch.samples) + 10, 5000)
    assert await tb.write_byte(REG_STATUS, 0, 0x04) == RESP_OKAY
    cover("sat cleared")
    after_clear = len(tb.monitor.epoch.samples) + 40
    tb.send(loud)
    await tb.drain()
    board.check(label="saturating after clear")
    flags = saturation_flags(params, tb.monitor.epoch.samples, board.segments)
    assert len(flags) >= after_clear and any(flags[after_clear - len(loud):]), (
        "the model shows no saturation in the samples sent after the clear")
    await tb.check_sat(True, "saturation after a clear mid-stream")
    await reset_and_restart(tb, board)
    await tb.check_sat(False, "after reset")


# --------------------------------------------------------------------------------------------
def matched_full_scale(params, k, count):
    """Full-scale samples whose signs follow the time-reversed taps: the largest growth."""
    taps = step_up(k_to_float(params, k))
    signs = [1 if tap >= 0 else -1 for tap in taps[::-1]]
    return [params.x_max if signs[n % len(signs)] > 0 else params.x_min for n in range(count)]


@cocotb.test()
async def test_k_minus_one_full_scale(dut):
    """k = -1 on every stage with full-scale inputs: growth through the guard bits, stage and
    output saturation, bit-exact, SAT as the model says."""
    tb = LatTb(dut, SEED_K_MINUS_ONE, 200000, "test_k_minus_one_full_scale")
    params, rng = tb.params, tb.rng
    board = Scoreboard(tb)
    k = [params.k_min] * params.M
    cases = [
        ("matched signs", matched_full_scale(params, k, 4 * (params.M + 1) + 20)),
        ("full-scale negative step", [0] * 4 + [params.x_min] * 40),
        ("alternating full scale", [params.x_min if n % 2 else params.x_max for n in range(50)]),
        ("random full scale", random_samples(params, rng, 60, full_scale=1.0)),
    ]
    saturated_outputs = 0
    await reset_and_restart(tb, board)
    for index, (label, samples) in enumerate(cases):
        await board.load(k)
        tb.set_random_flow()
        outputs = await stream_and_check(tb, board, 0, label, samples=samples)
        model = LatFilter(params, k)
        model.filter(tb.monitor.epoch.samples)
        saturated = sum(1 for value in outputs if value in (params.y_min, params.y_max))
        saturated_outputs += saturated
        log(dut, f"{label}: {saturated} of {len(outputs)} outputs at full scale, model saturation "
                 f"counts {model.sat_counts}")
        if index == 0:
            grows = sum(abs(tap) for tap in step_up(k_to_float(params, k))) > 2 ** params.GUARD
            assert model.sat_counts["out"] > 0, "matched signs did not saturate the output"
            if grows:
                assert model.sat_counts["f"] + model.sat_counts["g"] > 0, "no stage saturated"
        tb.send([params.x_min] * 30)
        await tb.wait_accepted(len(tb.monitor.epoch.samples) + 10, 5000)
        await reset_and_restart(tb, board)
    assert saturated_outputs > 0, "no output saturated"


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_random_k_sets(dut):
    """Random sets (extremes included) one after the other on one stream, bit-exact."""
    tb = LatTb(dut, SEED_RANDOM_SETS, 200000, "test_random_k_sets")
    params, rng = tb.params, tb.rng
    board = Scoreboard(tb)
    await reset_and_restart(tb, board)
    sets = [random_k(params, rng, extremes=share) for share in (0.0, 0.3, 0.6, 1.0)]
    for index, k in enumerate(sets):
        await board.load(k)
        tb.set_random_flow(source_busy=0.2 * index, sink_busy=0.1 * (3 - index))
        await stream_and_check(tb, board, 60, f"set {index}")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_axil_channel_order(dut):
    """AW before W, W before AW, together; B and R held until READY; WSTRB = 0; address bits 1:0;
    a reset with a B response waiting."""
    tb = LatTb(dut, SEED_CHANNEL_ORDER, 100000, "test_axil_channel_order", axil_master=False)
    params, rng = tb.params, tb.rng
    bus = tb.raw
    await tb.reset()
    orders = ["aw_first", "w_first", "together"]
    expected = {}
    for step in range(9):
        index = rng.randrange(params.M)
        value = rng.randint(params.k_min, params.k_max)
        addr = REG_K_BASE + 4 * index + rng.randint(0, 3)
        resp = await bus.write(addr, value, order=orders[step % 3], gap=rng.randint(0, 3),
                               b_delay=rng.randint(0, 4))
        assert resp == RESP_OKAY, f"write K[{index + 1}] ({orders[step % 3]}): resp {resp}"
        expected[index] = value
        data, resp = await bus.read(REG_K_BASE + 4 * index + rng.randint(0, 3), r_delay=rng.randint(0, 4))
        assert resp == RESP_OKAY and data == k_image(params, value), (
            f"K[{index + 1}] reads 0x{data:08x} resp {resp} after a {orders[step % 3]} write")
    index = next(iter(expected))
    resp = await bus.write(REG_K_BASE + 4 * index, ~expected[index], strb=0, order="w_first", gap=2)
    assert resp == RESP_OKAY, f"WSTRB = 0: resp {resp}, expected OKAY"
    data, _ = await bus.read(REG_K_BASE + 4 * index)
    assert data == k_image(params, expected[index]), "WSTRB = 0 changed K"
    value = expected[index]
    resp = await bus.write(REG_K_BASE + 4 * index, 0x00A5005A, strb=0b0101, order="together")
    assert resp == RESP_OKAY
    expected[index] = k_after_write(params, value, 0x00A5005A, 0b0101)
    data, _ = await bus.read(REG_K_BASE + 4 * index)
    assert data == k_image(params, expected[index]), f"WSTRB 0101: K reads 0x{data:08x}"
    resp = await bus.write(REG_COMMIT, 0xFFFFFFFF, strb=0, order="aw_first", gap=1)
    assert resp == RESP_OKAY, f"COMMIT with WSTRB = 0: resp {resp}"
    data, _ = await bus.read(REG_STATUS)
    assert data == 0, f"COMMIT with WSTRB = 0 started a commit (STATUS 0x{data:x})"
    for order in orders:
        resp = await bus.write(0x008, 0x1234, order=order, gap=1, b_delay=2)
        assert resp == RESP_SLVERR, f"unmapped write ({order}): resp {resp}"
    data, resp = await bus.read(0xFFC, r_delay=3)
    assert resp == RESP_SLVERR and data == 0, f"unmapped read: resp {resp} data 0x{data:x}"
    # A commit, then a K write with WSTRB = 0 while BUSY: the lock still answers SLVERR.
    resp = await bus.write(REG_COMMIT, 1, order="together")
    assert resp == RESP_OKAY
    resp = await bus.write(REG_K_BASE, 0, strb=0, order="together")
    if params.M >= 4:
        # BUSY lasts 2M cycles after the COMMIT write; this write comes within six of it.
        assert resp == RESP_SLVERR, f"K write with WSTRB = 0 while BUSY: resp {resp}, expected SLVERR"
    for _ in range(2 * params.M + 4):
        await RisingEdge(dut.aclk)
    # Reset with a B response waiting: BVALID drops, the registers return to reset.
    await bus.hold_write_response(REG_K_BASE, 7)
    await tb.reset()
    for index in range(params.M):
        data, resp = await bus.read(REG_K_BASE + 4 * index)
        assert resp == RESP_OKAY and data == 0, f"K[{index + 1}] 0x{data:x} after reset"
    data, _ = await bus.read(REG_STATUS)
    assert data == 0, f"STATUS 0x{data:x} after reset"


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_zero_toggles_idle(dut):
    """With s_axis idle and the pipeline drained no signal of the block changes."""
    tb = LatTb(dut, SEED_IDLE_TOGGLES, 100000, "test_zero_toggles_idle")
    params, rng = tb.params, tb.rng
    board = Scoreboard(tb)
    await reset_and_restart(tb, board)
    signals = collect_signals(dut)
    names = [name for name, _ in signals]
    # The walk must see the datapath registers the specification names; a missing name fails the
    # test at its end, after the toggle counts, so both findings are reported.
    unnamed = [register for register in DATAPATH_REGISTERS if not any(register in name for name in names)]
    log(dut, f"idle-toggle check over {len(signals)} signals")
    record("idle_signals", len(signals))
    await board.load(random_k(params, rng))
    tb.set_full_rate()
    tb.send(random_samples(params, rng, 20))
    counter = ToggleCounter(signals)
    await counter.count(dut.aclk, 10 * params.S + 2 * params.M + 20)
    moving = [register for register in DATAPATH_REGISTERS if register not in unnamed and
              not any(register in name for name in counter.toggles)]
    assert not moving, f"toggle counter saw no change of {moving} while streaming"
    await tb.drain()
    counts = []
    for round_index in range(2):
        await board.load(random_k(params, rng))
        tb.set_random_flow()
        await stream_and_check(tb, board, 60, f"round {round_index}")
        tb.set_full_rate()
        await tb.cycles(idle_latency(params) + 10)
        counts.append(await check_idle_toggles(dut, signals, IDLE_CYCLES, f"round {round_index}"))
        await RisingEdge(dut.aclk)
        if round_index == 0:
            await reset_mid_stream(tb, board, "idle round 0", count=40, accepted=15)
    record("idle_toggles", counts)
    assert not unnamed, (f"the hierarchy walk ({len(signals)} signals) found no register named "
                         f"{unnamed}, which the specification's unit list names")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_float_reference(dut):
    """Against lfilter with the step-up taps on the unquantized input, for the designed
    minimum-phase lowpass set: outputs bit-exact, no saturation, error power within the test
    plan's tolerance of the predicted figure."""
    tb = LatTb(dut, SEED_FLOAT, 800000, "test_float_reference")
    params = tb.params
    board = Scoreboard(tb)
    # The designed set here; the random and alternating sets run in the model tests.
    sets = [("min_phase_lowpass", minimum_phase_lowpass_k(params))]
    results = []
    for set_index, (name, k) in enumerate(sets):
        await reset_and_restart(tb, board)
        await board.load(k)
        tb.set_full_rate()
        x_float, x_int = make_input(params, k, FLOAT_SAMPLES, SEED_FLOAT + set_index)
        tb.send(x_int)
        await tb.drain(limit_cycles=FLOAT_SAMPLES * (params.S + 2) + 2000)
        outputs, sat = board.check(label=name)
        assert not sat, f"{name}: the model saturated on the float-check input"
        await tb.check_sat(False, name)
        measured, predicted, ratio_db = error_ratio_db(params, k, outputs, x_float)
        log(dut, f"{name}: error power {measured:.3e}, predicted {predicted:.3e} ({ratio_db:+.2f} dB)")
        results.append({"set": name, "measured": measured, "predicted": predicted,
                        "ratio_db": round(ratio_db, 3)})
        assert abs(ratio_db) <= TOLERANCE_DB, (
            f"{name}: error power {measured:.3e} vs predicted {predicted:.3e}: {ratio_db:+.2f} dB, "
            f"beyond {TOLERANCE_DB} dB")
    record("float_reference", results)


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_cover_summary(dut):
    """Every required cover point of this parameter set was hit by the tests above."""
    await cover_summary(dut, required_cover_points(latsim.sim_params()), MEASUREMENTS)


# --------------------------------------------------------------------------------------------
PARAMETER_SETS = {
    "defaults": {"M": 8, "BIN": 16, "BK": 16, "GUARD": 3, "BOUT": 16, "E": 1},
    "e_eq_m": {"M": 8, "BIN": 16, "BK": 16, "GUARD": 3, "BOUT": 16, "E": 8},
    # M not a multiple of E: the last engine owns two stages of three.
    "ragged": {"M": 5, "BIN": 16, "BK": 16, "GUARD": 3, "BOUT": 16, "E": 2},
    "m1": {"M": 1, "BIN": 16, "BK": 16, "GUARD": 3, "BOUT": 16, "E": 1},
    # Widest words: 32-bit internal word and output, 24-bit input in a 24-bit bus.
    "wide": {"M": 32, "BIN": 24, "BK": 24, "GUARD": 8, "BOUT": 32, "E": 4},
}
ALL_TESTS = [
    "test_program_and_stream", "test_throughput_latency", "test_stall_every_phase",
    "test_reset_while_streaming", "test_commit_while_streaming", "test_commit_while_m_axis_stalled",
    "test_register_errors", "test_sat_sticky_w1c", "test_k_minus_one_full_scale",
    "test_random_k_sets", "test_axil_channel_order", "test_zero_toggles_idle",
    "test_float_reference", "test_cover_summary",
]


@pytest.mark.parametrize("name", list(PARAMETER_SETS))
def test_top_sim(name):
    parameters = PARAMETER_SETS[name]
    num_tests = latsim.run_sim("lat_top", latsim.top_sources(), "test_top", f"top_{name}", name,
                               parameters, seed=SIM_SEED, testcase=ALL_TESTS)
    assert num_tests == len(ALL_TESTS), f"{num_tests} cocotb tests ran, expected {len(ALL_TESTS)}"
