"""Top-level testbench library for bq_top.

The shared testbench routines (tests/lib/dsptb.py: clock and reset, the cocotbext-axi bus
models, the port monitor, register access and stream flow) with what is the biquad cascade's
own: the observation points of its sequencer and commit check, a scoreboard that replays each
reset epoch through the bit-true model with every swap at its sample index, the register-model
checks and the cover points.
"""

import math

import dsptb
from bq_model import (  # noqa: F401  (corner_shifts and triangle_corners re-exported to the tests)
    COMMIT_START, NCOEF, REG_COEFF_BASE, REG_COMMIT, REG_SECTIONS, REG_SHIFT_BASE, REG_STATUS,
    RESP_OKAY, SLOT_NAMES, STATUS_BUSY, STATUS_REJECTED, STATUS_SAT, BqCascade, BqParams,
    BqRegisters, commit_verdict, corner_shifts, reset_set, to_unsigned, triangle_corners)
# ToggleCounter and collect_signals are re-exported to the tests.
from dspbench import CLOCK_PERIOD_NS, ToggleCounter, Watchdog, collect_signals, env_params  # noqa: F401
from dspbench import env_set_name, named_rng
from dsptb import (COVER_COUNTS, DspTb, RawAxiLite, StreamEpoch, burst_pause,  # noqa: F401  (re-exported)
                   check_counts, cover, spaced_pause, stall_pause)

READY_LOW_EDGES = 2          # the internal reset releases on the second edge after aresetn rises
READY_RISE_LIMIT = 4         # every ready output is high by this edge after aresetn rises
STATUS_POLL_LIMIT = 2000     # STATUS reads before a commit that never finishes fails the test
COEFF_STRIDE = 32
# The STATUS and COMMIT registers, as the shared epoch and testbench classes take them.
COMMIT_REGISTERS = (REG_STATUS, STATUS_BUSY, REG_COMMIT, COMMIT_START)


def params_from_env():
    return BqParams(**env_params())


def coeff_addr(section, coeff):
    return REG_COEFF_BASE + COEFF_STRIDE * section + 4 * coeff


def shift_addr(section):
    return REG_SHIFT_BASE + 4 * section


def required_cover_points(params):
    names = [f"stall at slot {name}" for name in SLOT_NAMES]
    names += ["stall between frames", "swap while m_axis stalled", "reset while streaming",
              "commit while streaming", "swap keeps history",
              "accept at last stable", "reject at first unstable", "section saturation",
              "output saturation", "frame at SECTIONS = 1", f"frame at SECTIONS = {params.NSEC}",
              "zero-input decay"]
    if params.L > 1:
        names += ["stall in a later engine", "unused engine held"]
    if params.NSEC > 1:
        # With one section SECTIONS cannot change: no swap clears history.
        names += ["sections past SECTIONS held", "swap clears history"]
    return names


# ------------------------------------------------------------------ stimulus
def random_row(params, rng, max_radius=0.9, max_gain=1.5, shift=None, tries=200):
    """A stable section: random poles inside max_radius, b scaled to an L1 gain up to max_gain,
    the five coefficients at the scale 2^shift of the section's SHIFT (F unless given). Poles
    whose a1 or a2 does not fit the BCOEFF-bit field at that scale, or that the model's commit
    check rejects, are drawn again (at SHIFT = F every draw fits)."""
    if shift is None:
        shift = params.F
    scale = 1 << shift
    low, high = params.coeff_range()
    for _ in range(tries):
        radius = rng.uniform(0.0, max_radius)
        if rng.random() < 0.7:
            theta = rng.uniform(0.0, math.pi)
            a1 = -2.0 * radius * math.cos(theta)
            a2 = radius * radius
        else:
            other = rng.uniform(-max_radius, max_radius)
            a1 = -(radius + other)
            a2 = radius * other
        b_raw = [rng.uniform(-1.0, 1.0) for _ in range(3)]
        norm = sum(abs(value) for value in b_raw) or 1.0
        poles_gain = 1.0 / ((1.0 - max(radius, 0.0)) ** 2)
        gain = rng.uniform(0.3, max_gain) / poles_gain / norm
        row = [max(low, min(high, int(round(value * gain * scale)))) for value in b_raw]
        feedback = [int(round(a1 * scale)), int(round(a2 * scale))]
        if all(low <= value <= high for value in feedback):
            row += feedback
            if commit_verdict(params, [row], 1, [shift]):
                return row
    raise AssertionError(f"no stable section drawn at SHIFT = {shift} in {tries} tries")


def random_set(params, rng, sections=None, shifts="unity"):
    """A stable set: SHIFT = F in every section ("unity") or random in F-2 .. F+2 ("random"),
    each section's coefficients at the scale of its SHIFT."""
    active = reset_set(params)
    active.sections = sections if sections is not None else rng.randint(1, params.NSEC)
    for section in range(params.NSEC):
        if shifts == "random":
            active.shifts[section] = rng.randint(max(0, params.F - 2), min(params.BACC - 1, params.F + 2))
        active.coeffs[section] = random_row(params, rng, shift=active.shifts[section])
    return active


def random_samples(params, rng, count):
    low, high = params.in_range()
    return [rng.randint(low, high) for _ in range(count)]


# ------------------------------------------------------------------ scoreboard
class Epoch(StreamEpoch):
    """Everything the ports showed between two resets, with the edge numbers of the handshakes,
    and the swaps the scoreboard has placed (sample index, set)."""

    REG_STATUS, STATUS_BUSY, REG_COMMIT, COMMIT_START = COMMIT_REGISTERS

    def __init__(self, params, start_edge):
        super().__init__(start_edge)
        self.params = params
        self.swaps = []      # (index of the first sample with the set, BqSet)
        self.sat_clears = []  # sample count when a SAT clear executed (stream idle)

    def replay(self, swaps=None, count=None):
        """Model outputs and per-sample saturation records for the epoch's samples."""
        outputs, results, _ = self.replay_state(swaps, count)
        return outputs, results

    def replay_state(self, swaps=None, count=None):
        """replay(), and the model cascade after the last sample (history and active set)."""
        swaps = self.swaps if swaps is None else swaps
        samples = self.samples if count is None else self.samples[:count]
        cascade = BqCascade(self.params)
        pending = sorted(swaps, key=lambda item: item[0])
        outputs, results = [], []
        position = 0
        for index, sample in enumerate(samples):
            while position < len(pending) and pending[position][0] == index:
                cascade.swap(pending[position][1])
                position += 1
            result = cascade.step(sample)
            outputs.append(result.output)
            results.append(result)
        while position < len(pending):
            cascade.swap(pending[position][1])
            position += 1
        return outputs, results, cascade

    def outputs(self):
        return [decode_output(self.params, word, index) for index, word in enumerate(self.words)]

    def expected_sat(self):
        """STATUS.SAT the model predicts now (the stream idle): a saturation since the last clear."""
        _, results = self.replay()
        start = self.sat_clears[-1] if self.sat_clears else 0
        return any(result.saturated for result in results[start:])


def decode_output(params, word, index):
    """The signed BOUT-bit output of one m_axis word; the pad bits must be its sign extension."""
    return dsptb.decode_output(word, params.BOUT, params.MW, index)


def check_epoch(epoch, complete=True, label="stream"):
    """Every output of the epoch equals the model replay; counts match if complete."""
    outputs = epoch.outputs()
    check_counts(len(outputs), len(epoch.samples), complete, label)
    expected, results = epoch.replay(count=len(outputs)) if outputs else ([], [])
    for index, value in enumerate(outputs):
        assert value == expected[index], (
            f"{label}: output {index} is {value}, model {expected[index]} "
            f"(input {epoch.samples[index]}, m_axis edge {epoch.m_edges[index]}, "
            f"sections {results[index].section_outputs})")
    for result in results:
        if any(point != "out" for point in result.sat_points):
            cover("section saturation")
        if "out" in result.sat_points:
            cover("output saturation")
    return outputs


def resolve_switch(epoch, new_set, low, high, label="switch"):
    """Place the swap of `new_set` at the one sample index in [low, high] that makes every output
    match the model; the specification's window bounds the search."""
    outputs = epoch.outputs()
    assert len(outputs) == len(epoch.samples), (
        f"{label}: {len(outputs)} outputs for {len(epoch.samples)} inputs")
    earliest = max(low, max((index for index, _ in epoch.swaps), default=0))
    matches = []
    for index in range(earliest, high + 1):
        expected, _ = epoch.replay(epoch.swaps + [(index, new_set)])
        if expected == outputs:
            matches.append(index)
    if not matches:
        before, _ = epoch.replay()
        first_bad = next((i for i, (a, b) in enumerate(zip(outputs, before)) if a != b), None)
        raise AssertionError(
            f"{label}: no switch index in [{earliest}, {high}] explains the outputs "
            f"(first difference from the old set at output {first_bad})")
    epoch.swaps.append((matches[0], new_set.copy()))
    return matches


class PortMonitor(dsptb.PortMonitor):
    """The shared port monitor, with the sequencer's advance, admission and issued slot and the
    commit check's swap strobe."""

    TRACK_COMMIT_STALL = True

    def __init__(self, tb):
        super().__init__(tb)
        self.stall_slots = {name: 0 for name in SLOT_NAMES}
        self.swap_count = 0
        self.admits = 0
        self.seq = self.dut.u_seq
        self.commit_check = self.dut.u_commit_check
        self.bank = self.dut.u_coeff_bank

    def make_epoch(self, start_edge):
        return Epoch(self.params, start_edge)

    def sample_points(self, sample):
        sample["advance"] = int(self.seq.seq_advance.value)
        sample["admit"] = int(self.seq.seq_admit.value)
        sample["valid_s1"] = int(self.seq.seq_valid_s1.value)
        sample["slot_s1"] = int(self.seq.seq_slot_s1.value)
        sample["swap"] = int(self.commit_check.cc_swap.value)

    def apply_points(self, sample, edge):
        params = self.params
        epoch = self.epoch
        if sample["admit"]:
            self.admits += 1
        if not sample["advance"]:
            assert not sample["admit"], f"edge {edge}: admission with advance low"
            if sample["valid_s1"] & 1:
                name = SLOT_NAMES[sample["slot_s1"] & 0x7]
                self.stall_slots[name] += 1
                cover(f"stall at slot {name}")
            else:
                cover("stall between frames")
            if params.L > 1 and sample["valid_s1"] >> 1:
                cover("stall in a later engine")
            self.track_commit_stall(sample)
        if sample["swap"]:
            assert sample["advance"], f"edge {edge}: swap with advance low"
            epoch.swap_edges.append(edge)
            self.swap_count += 1
            self.track_commit_swap()


class BqTb(DspTb):
    """One bq_top instance: the shared testbench with the cascade's register routines, a register
    model of the shadow and the active set the tests expect."""

    POWER_UP_IMMEDIATE = True
    READY_LOW_EDGES = READY_LOW_EDGES
    READY_HIGH_EDGE = READY_RISE_LIMIT
    READY_CHECK_EDGES = READY_RISE_LIMIT
    REG_STATUS, STATUS_BUSY, REG_COMMIT, COMMIT_START = COMMIT_REGISTERS
    STATUS_POLL_LIMIT = STATUS_POLL_LIMIT

    def __init__(self, dut, seed, watchdog_cycles, name, axil_master=True):
        params = params_from_env()
        super().__init__(dut, params, named_rng(seed, env_set_name()), watchdog_cycles, name,
                         params.BIN, params.SW, axil_master)
        self.regs = BqRegisters(params)
        self.active = reset_set(params)

    def make_monitor(self):
        return PortMonitor(self)

    def on_reset(self):
        """The register model and the active set return to reset."""
        self.regs = BqRegisters(self.params)
        self.active = reset_set(self.params)

    def advance_handle(self):
        return self.dut.u_seq.seq_advance

    def drain_latency(self):
        return self.params.latency(self.params.NSEC)

    def drain_limit(self):
        waiting = self.source.count() + self.monitor.in_flight() + 4
        return 3000 + 6 * self.params.frame(self.params.NSEC) * waiting

    # ------------------------------------------------------------------ registers
    async def write(self, addr, value, strb=0xF, busy=None):
        """A write with byte strobes `strb` (one span; holes and WSTRB = 0 go through RawAxiLite);
        returns the response. With `busy` given (True or False) the response is checked against
        the register model, which is updated, and (response, commit started) is returned."""
        data = to_unsigned(value, 32)
        resp = await DspTb.write(self, addr, data, strb)
        if busy is not None:
            expected, started = self.regs.write(addr, data, strb, busy)
            assert resp == expected, (
                f"write 0x{addr:03x} = 0x{data:08x} strb 0x{strb:x} (busy {busy}): resp {resp}, "
                f"model {expected}")
            return resp, started
        return resp

    async def write_ok(self, addr, value, strb=0xF):
        resp, started = await self.write(addr, value, strb, busy=False)
        assert resp == RESP_OKAY, f"write 0x{addr:03x} = 0x{to_unsigned(value, 32):x}: resp {resp}"
        return started

    async def program(self, new_set):
        """Write the shadow: SECTIONS, every SHIFT and every coefficient."""
        params = self.params
        await self.write_ok(REG_SECTIONS, new_set.sections)
        for section in range(params.NSEC):
            await self.write_ok(shift_addr(section), new_set.shifts[section])
            for coeff in range(NCOEF):
                await self.write_ok(coeff_addr(section, coeff), new_set.coeffs[section][coeff])

    async def program_changes(self, new_set):
        """Write only the shadow registers whose model value differs from `new_set`."""
        params = self.params
        shadow = self.regs.shadow
        if shadow.sections != new_set.sections:
            await self.write_ok(REG_SECTIONS, new_set.sections)
        for section in range(params.NSEC):
            if shadow.shifts[section] != new_set.shifts[section]:
                await self.write_ok(shift_addr(section), new_set.shifts[section])
            for coeff in range(NCOEF):
                if shadow.coeffs[section][coeff] != new_set.coeffs[section][coeff]:
                    await self.write_ok(coeff_addr(section, coeff), new_set.coeffs[section][coeff])

    async def commit(self):
        started = await self.write_ok(REG_COMMIT, COMMIT_START)
        assert started

    async def load(self, new_set, expect_accept=True, program=True):
        """Program, commit with the stream idle, wait; the swap lands at the current sample count."""
        if program:
            await self.program(new_set)
        assert self.stream_idle(), "load() needs an idle stream"
        swaps_before = self.monitor.swap_count
        history_kept = new_set.sections == self.active.sections
        await self.commit()
        status = await self.wait_not_busy()
        rejected = bool(status & STATUS_REJECTED)
        assert rejected != expect_accept, (
            f"commit of {new_set}: STATUS 0x{status:x}, expected {'accept' if expect_accept else 'reject'}")
        swaps = self.monitor.swap_count - swaps_before
        assert swaps == (1 if expect_accept else 0), f"{swaps} swaps seen for one commit"
        assert self.regs.verdict() == expect_accept, "the model's verdict disagrees with the test"
        if expect_accept:
            self.regs.swapped()
            self.active = new_set.copy()
            self.epoch.swaps.append((len(self.epoch.samples), new_set.copy()))
            cover("swap keeps history" if history_kept else "swap clears history")
        return status

    async def read_shadow(self):
        """(STATUS, SECTIONS, [SHIFT], [[COEFF image]]) as read over AXI4-Lite."""
        params = self.params
        status = await self.read_ok(REG_STATUS)
        sections = await self.read_ok(REG_SECTIONS)
        shifts = [await self.read_ok(shift_addr(s)) for s in range(params.NSEC)]
        images = [[await self.read_ok(coeff_addr(s, c)) for c in range(NCOEF)] for s in range(params.NSEC)]
        return status, sections, shifts, images

    async def check_shadow(self, status=None):
        """Every shadow register reads as the register model holds it."""
        params = self.params
        read_status, sections, shifts, images = await self.read_shadow()
        if status is not None:
            assert read_status == status, f"STATUS 0x{read_status:x}, expected 0x{status:x}"
        assert sections == self.regs.shadow.sections, f"SECTIONS {sections}, model {self.regs.shadow.sections}"
        assert shifts == self.regs.shadow.shifts, f"SHIFT {shifts}, model {self.regs.shadow.shifts}"
        for section in range(params.NSEC):
            for coeff in range(NCOEF):
                expected = to_unsigned(self.regs.shadow.coeffs[section][coeff], 32)
                assert images[section][coeff] == expected, (
                    f"COEFF[{section}][{coeff}] reads 0x{images[section][coeff]:08x}, expected 0x{expected:08x}")

    async def check_reset_registers(self):
        assert self.regs.shadow == reset_set(self.params)
        await self.check_shadow(status=0)

    async def check_status_idle(self):
        """With the stream idle: STATUS = REJECTED and SAT as the models predict, BUSY 0."""
        status = await self.read_ok(REG_STATUS)
        self.regs.sat = self.epoch.expected_sat()
        expected = self.regs.image(REG_STATUS)
        assert status == expected, f"STATUS 0x{status:x}, model 0x{expected:x}"
        return status

    async def clear_sat(self, strb=0x1):
        await self.write_ok(REG_STATUS, STATUS_SAT, strb)
        if strb & 1:
            self.epoch.sat_clears.append(len(self.epoch.samples))

    # ------------------------------------------------------------------ streams
    async def stream(self, samples, label):
        """Send, drain and check the whole epoch against the model."""
        self.send(samples)
        await self.drain()
        return check_epoch(self.epoch, label=label)

