"""Unit test of bq_engine: the issued slot stream of one engine, as the sequencer and the bank
give it, against a sample-level model of the engine's sections and the specification's timing.

From "Schedule", "Loop timing", "Pipeline" and "Units and their interfaces": a section is the
slots b2 b1 a2 a1 b0 of its place j in the engine's group; the b0 slot of place 0 takes the
engine input chain_x in its issue cycle, later places take the previous place's output; y_j(n)
reaches eng_y_s6 five advancing edges after its b0 slot issues, with eng_final_s6 for the
cascade's last section and one eng_sat cycle when it saturated; with G = 1 the next sample issues
with no bubble (the forward path); every stage holds while seq_advance is low; bank_hist_clear
(a swap that changes SECTIONS, between frames) clears the history and the tails in flight no
longer write it; reset clears the history.
"""

import math
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from bqunit import DRIVE_DELAY_PS, Watchdog, power_up, run_unit, set_rng, unit_params  # noqa: E402
from bq_model import (C_A1, C_A2, C_B0, C_B1, C_B2, SLOT_B0, round_shift, saturate,  # noqa: E402
                      to_signed, to_unsigned)

SEED_FULL_LOAD = 0xB120001
SEED_RANDOM = 0xB120002
SLOT_COEFF = [C_B2, C_B1, C_A2, C_A1, C_B0]
PIPE_DEPTH = 5           # s2 .. s6
PARAMETER_SETS = {
    "defaults": {},
    # One place per engine (G = 1 always, the forward path), the widest arithmetic.
    "wide_g1": {"NSEC": 2, "L": 2, "BIN": 16, "BCOEFF": 24, "BDATA": 32, "BACC": 64, "BOUT": 16},
}


class EngineModel:
    """The sections of one engine at sample level: history per place, exact arithmetic."""

    def __init__(self, params):
        self.params = params
        self.clear()

    def clear(self):
        places = self.params.GMAX
        self.x1 = [0] * places
        self.x2 = [0] * places
        self.y1 = [0] * places
        self.y2 = [0] * places

    def frame(self, x_in, rows, shifts, places):
        """y of every place for one sample; the history moves on."""
        params = self.params
        outputs = []
        for place in range(places):
            b0, b1, b2, a1, a2 = (rows[place][c] for c in (C_B0, C_B1, C_B2, C_A1, C_A2))
            acc = b0 * x_in + b1 * self.x1[place] + b2 * self.x2[place] - a1 * self.y1[place] - a2 * self.y2[place]
            bound = 1 << (params.BACC - 1)
            assert -bound <= acc < bound, f"acc {acc} outside BACC"
            y_value, clipped = saturate(round_shift(acc, shifts[place]), params.BDATA)
            self.x2[place], self.x1[place] = self.x1[place], x_in
            self.y2[place], self.y1[place] = self.y1[place], y_value
            outputs.append((y_value, clipped))
            x_in = y_value
        return outputs


class Frame:
    def __init__(self, x_in, rows, shifts, places, group, final, results, clear_before):
        self.clear_before = clear_before
        self.x_in = x_in
        self.rows = rows
        self.shifts = shifts
        self.places = places
        self.group = group
        self.final = final
        self.results = results


class EngineBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.model = EngineModel(params)
        self.cycle = 0
        self.stream = []          # per-cycle items: (frame, place, slot) or None
        self.s1 = None            # item in the issue register this cycle
        self.pipe = [None] * PIPE_DEPTH
        self.y_s6 = None
        self.final_s6 = 0
        self.sat_s6 = None        # (result id, saturated) in s6
        self.result_id = 0
        self.saturated = set()
        self.pulsed = {}
        self.excused = set()
        self.results_seen = 0
        self.clear_at_boundary = False
        self.g1 = 0
        self.clears = 0

    # ------------------------------------------------------------ stimulus
    def random_rows(self, places, loud=False):
        params, rng = self.params, self.rng
        scale = 1 << params.F
        low, high = -(1 << (params.BCOEFF - 1)), (1 << (params.BCOEFF - 1)) - 1
        rows = []
        for _ in range(self.params.GMAX):
            radius = rng.uniform(0.0, 0.95)
            angle = rng.uniform(0.0, math.pi)
            row = [0] * 5
            gain = (1 - radius) ** 2
            for coeff in (C_B0, C_B1, C_B2):
                row[coeff] = int(rng.uniform(-1.0, 1.0) * gain * scale)
            row[C_A1] = int(round(-2 * radius * math.cos(angle) * scale))
            row[C_A2] = int(round(radius * radius * scale))
            if loud:
                row = [rng.choice([low, high, rng.randint(low, high)]) for _ in range(5)]
            rows.append(row)
        return rows

    def random_shifts(self):
        params, rng = self.params, self.rng
        return [rng.choice([params.F, params.F, params.F - 1, params.F + 1, 0, params.BACC - 1,
                            rng.randint(0, params.BACC - 1)]) for _ in range(params.GMAX)]

    def random_x(self):
        params, rng = self.params, self.rng
        low, high = -(1 << (params.BDATA - 1)), (1 << (params.BDATA - 1)) - 1
        return rng.choice([low, high, 0, rng.randint(low, high), rng.randint(low, high)])

    def add_frame(self, x_in, rows, shifts, places, group, final, gap, clear_before=False):
        """Queue one frame: its slots, the idle rest of a ragged frame, then `gap` idle cycles.
        With clear_before, bank_hist_clear pulses on the edge that issues its first slot (the
        swap edge is also the admission edge), while the previous frame's tail is in flight."""
        if clear_before:
            self.model.clear()
        results = self.model.frame(x_in, rows, shifts, places)
        frame = Frame(x_in, rows, shifts, places, group, final, results, clear_before)
        for place in range(places):
            for slot in range(5):
                self.stream.append((frame, place, slot))
        self.stream += [None] * (5 * (group - places) + gap)
        return frame

    # ------------------------------------------------------------ one cycle
    def drive(self, item, advance, clear):
        dut = self.dut
        params, rng = self.params, self.rng
        if item is not None:
            self.g1 = int(item[0].group == 1)   # the active G of the slot in the issue register
        dut.seq_advance.value = advance
        dut.bank_hist_clear.value = clear
        dut.bank_g1.value = self.g1
        if item is None:
            dut.seq_valid_s1.value = 0
            dut.seq_final_s1.value = 0
            dut.chain_x.value = rng.getrandbits(params.BDATA)
            return
        frame, place, slot = item
        dut.seq_valid_s1.value = 1
        dut.seq_sec_s1.value = place
        dut.seq_slot_s1.value = slot
        dut.seq_final_s1.value = int(frame.final and place == frame.places - 1)
        dut.bank_coeff_s1.value = to_unsigned(frame.rows[place][SLOT_COEFF[slot]], params.BCOEFF)
        dut.bank_shift_s1.value = frame.shifts[place]
        if place == 0 and slot == SLOT_B0:
            dut.chain_x.value = to_unsigned(frame.x_in, params.BDATA)
        else:
            dut.chain_x.value = rng.getrandbits(params.BDATA)

    def check_registers(self):
        dut = self.dut
        params = self.params
        final = int(dut.eng_final_s6.value)
        assert final == self.final_s6, f"cycle {self.cycle}: eng_final_s6 {final}, expected {self.final_s6}"
        if self.y_s6 is not None:
            seen = to_signed(int(dut.eng_y_s6.value), params.BDATA)
            assert seen == self.y_s6, f"cycle {self.cycle}: eng_y_s6 {seen}, expected {self.y_s6}"

    def check_sat(self):
        if int(self.dut.eng_sat.value):
            assert self.sat_s6 is not None and self.sat_s6[1], (
                f"cycle {self.cycle}: eng_sat without a saturated result in s6")
            self.pulsed[self.sat_s6[0]] = self.pulsed.get(self.sat_s6[0], 0) + 1

    def clock(self, advance):
        if not advance:
            return
        self.pipe = [self.s1] + self.pipe[:-1]
        landed = self.pipe[-1]
        if landed is not None and landed[2] == SLOT_B0:
            frame, place, _ = landed
            y_value, clipped = frame.results[place]
            self.y_s6 = y_value
            self.final_s6 = int(frame.final and place == frame.places - 1)
            self.sat_s6 = (self.result_id, clipped)
            if clipped:
                self.saturated.add(self.result_id)
            self.result_id += 1
            self.results_seen += 1
        else:
            self.final_s6 = 0

    async def run_cycle(self, advance_probability):
        """s1 takes the next stream item after an advancing edge, else holds."""
        dut = self.dut
        rng = self.rng
        await Timer(DRIVE_DELAY_PS, unit="ps")
        advance = int(rng.random() < advance_probability)
        upcoming = self.stream[0] if self.stream else None
        clear = int(bool(advance and upcoming is not None and upcoming[0].clear_before
                         and upcoming[1:] == (0, 0) and self.boundary_ok()))
        self.drive(self.s1, advance, clear)
        await ReadOnly()
        self.check_sat()
        await RisingEdge(dut.clk)
        self.cycle += 1
        self.clock(advance)
        if clear:
            self.clears += 1
        if advance:
            self.s1 = self.stream.pop(0) if self.stream else None
        await ReadOnly()
        self.check_registers()

    def boundary_ok(self):
        """Between frames: s1 idle or the frame's last slot, and nothing more of it queued."""
        if self.s1 is not None:
            frame, place, slot = self.s1
            if not (place == frame.places - 1 and slot == SLOT_B0):
                return False
        return not self.stream or self.stream[0] is None or self.stream[0][1:] == (0, 0)

    def final_check(self):
        for result_id in self.saturated - self.excused:
            assert self.pulsed.get(result_id, 0) == 1, (
                f"saturated result {result_id}: eng_sat high for {self.pulsed.get(result_id, 0)} cycles")
        for result_id, count in self.pulsed.items():
            assert count == 1, f"result {result_id}: eng_sat high for {count} cycles"

    async def drain(self):
        while self.stream or self.s1 is not None or any(self.pipe):
            await self.run_cycle(1.0)
        for _ in range(2):
            await self.run_cycle(1.0)


async def start(dut):
    params = unit_params()
    await power_up(dut, [dut.seq_advance, dut.seq_valid_s1, dut.bank_hist_clear, dut.seq_final_s1])
    return params


async def run_phase(bench, frames, group, places, final, advance_probability, gap_range, loud=False,
                    clear_first=False):
    """Queue `frames` samples with one configuration (history kept unless clear_first)."""
    rng = bench.rng
    rows = bench.random_rows(places, loud=loud)
    shifts = bench.random_shifts() if loud else [bench.params.F] * bench.params.GMAX
    for index in range(frames):
        bench.add_frame(bench.random_x(), rows, shifts, places, group, final, rng.randint(*gap_range),
                        clear_before=clear_first and index == 0)
        while len(bench.stream) > 12:
            await bench.run_cycle(advance_probability)


@cocotb.test()
async def test_engine_full_load(dut):
    """Back-to-back frames for every G and ragged place count, no stall: every result on time."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 60000, "test_engine_full_load")
    rng = set_rng(SEED_FULL_LOAD)
    bench = EngineBench(dut, params, rng)
    for group in range(1, params.GMAX + 1):
        for places in sorted({group, max(1, group - 1)}):
            await run_phase(bench, 30, group, places, final=rng.random() < 0.5,
                            advance_probability=1.0, gap_range=(0, 0), clear_first=True)
            await run_phase(bench, 10, group, places, final=True, advance_probability=1.0,
                            gap_range=(0, 7))
    await bench.drain()
    assert bench.results_seen >= 40 * params.GMAX and bench.clears >= params.GMAX
    bench.final_check()
    watchdog.cancel()


@cocotb.test()
async def test_engine_random(dut):
    """Random stalls, gaps, set changes with and without a history clear, loud sets that
    saturate, and a reset in operation."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 120000, "test_engine_random")
    rng = set_rng(SEED_RANDOM)
    bench = EngineBench(dut, params, rng)
    for phase in range(24):
        group = rng.randint(1, params.GMAX)
        places = rng.randint(1, group)
        await run_phase(bench, rng.randint(5, 25), group, places, final=rng.random() < 0.6,
                        advance_probability=rng.choice([1.0, 0.85, 0.5]),
                        gap_range=rng.choice([(0, 0), (0, 3), (0, 12)]),
                        loud=rng.random() < 0.3, clear_first=True)
        await run_phase(bench, rng.randint(3, 10), group, places, final=rng.random() < 0.6,
                        advance_probability=0.8, gap_range=(0, 2))
        if phase == 12:
            await bench.drain()
            await Timer(DRIVE_DELAY_PS, unit="ps")
            dut.rst_n.value = 0
            await RisingEdge(dut.clk)
            await Timer(DRIVE_DELAY_PS, unit="ps")
            dut.rst_n.value = 1
            bench.model.clear()
            bench.final_s6 = 0
            bench.y_s6 = None       # a datapath register: no reset value to expect
            await RisingEdge(dut.clk)
            await ReadOnly()
            bench.check_registers()
    await bench.drain()
    assert bench.saturated, "no result saturated"
    bench.final_check()
    watchdog.cancel()


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_bq_engine_sim(set_name):
    run_unit("bq_engine", set_name, PARAMETER_SETS[set_name])
