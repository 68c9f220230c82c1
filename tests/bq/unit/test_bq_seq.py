"""Unit test of bq_seq against a cycle model from the specification ("Schedule", "Flow control",
"Swap", "Units and their interfaces").

advance = !(out_res_valid_s7 && output buffer full). Engine 0 admits a sample at a frame boundary
with advance high and issues its G sections' slots b2 b1 a2 a1 b0 back to back; engine e+1 starts
its frame for the same sample on the cycle after engine e issues its last slot; an engine issues
only its own sections and an unused engine never starts. seq_swap_ok: advance with every engine
between frames and none about to start; while a swap is pending with more than one engine used,
engine 0 admits only on that edge. Nothing moves while advance is low.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from bqunit import (DRIVE_DELAY_PS, Watchdog, pack, power_up, run_unit, set_rng,  # noqa: E402
                    unit_params, unpack)
from bq_model import SLOT_B0, to_signed, to_unsigned  # noqa: E402

SEED_FULL_LOAD = 0xB100001
SEED_RANDOM = 0xB100002
PARAMETER_SETS = {
    "defaults": {},
    # Three engines, ragged groups, unused engines at small SECTIONS.
    "n8_l3": {"NSEC": 8, "L": 3, "BIN": 12},
}


def configuration(params, sections):
    """(used, last_sec, final) bank outputs for SECTIONS active."""
    owned = params.engine_sections(sections)
    used = [int(bool(group)) for group in owned]
    last = [len(group) - 1 if group else 0 for group in owned]
    final_engine = max(e for e in range(params.L) if owned[e])
    final = [int(e == final_engine) for e in range(params.L)]
    return used, last, final


class SeqModel:
    def __init__(self, params):
        self.params = params
        self.reset()
        self.set_sections(params.NSEC)

    def reset(self):
        count = self.params.L
        self.valid = [0] * count
        self.sec = [0] * count
        self.slot = [0] * count
        self.final = [0] * count
        self.next = [None] * count
        self.x_s1 = None

    def set_sections(self, sections):
        self.sections = sections
        self.used, self.last, self.final_engine = configuration(self.params, sections)

    def successor(self, engine, sec, slot):
        if slot < SLOT_B0:
            return sec, slot + 1
        if sec < self.last[engine]:
            return sec + 1, 0
        return None

    def issues_last(self, engine):
        return bool(self.valid[engine] and self.sec[engine] == self.last[engine] and self.slot[engine] == SLOT_B0
                    and self.next[engine] is None)

    def about_to_start(self, engine):
        return engine > 0 and self.used[engine] and self.issues_last(engine - 1)

    def swap_ok(self, advance):
        return bool(advance and all(n is None for n in self.next)
                    and not any(self.about_to_start(e) for e in range(1, self.params.L)))

    def admit(self, advance, inbuf_valid, pending):
        if not (advance and inbuf_valid and self.next[0] is None):
            return False
        if pending and sum(self.used) > 1:
            return self.swap_ok(advance)
        return True

    def clock(self, advance, admit, inbuf_data):
        """The edge: issue registers move on when advance is high."""
        if not advance:
            return
        params = self.params
        starts = [admit] + [self.about_to_start(e) for e in range(1, params.L)]
        new = []
        for engine in range(params.L):
            if starts[engine]:
                issued = (0, 0)
            else:
                issued = self.next[engine]
            new.append(issued)
        for engine, issued in enumerate(new):
            if issued is None:
                self.valid[engine] = 0
                continue
            sec, slot = issued
            self.valid[engine] = 1
            self.sec[engine] = sec
            self.slot[engine] = slot
            self.final[engine] = int(self.final_engine[engine] and sec == self.last[engine])
            self.next[engine] = self.successor(engine, sec, slot)
        if admit:
            self.x_s1 = to_signed(inbuf_data, params.BIN) << params.align


class SeqBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.model = SeqModel(params)
        self.queue = []
        self.cycle = 0
        self.pending = 0
        self.next_sections = params.NSEC
        self.admits = 0
        self.swaps = 0
        self.stalls_mid_frame = 0
        self.final_mismatch = []
        self.drive_bank()

    def drive_bank(self):
        params = self.params
        model = self.model
        self.dut.bank_eng_used.value = pack(model.used, 1)
        self.dut.bank_eng_last_sec.value = pack(model.last, params.GW)
        self.dut.bank_eng_final.value = pack(model.final_engine, 1)

    def check_outputs(self, advance, admit, swap_ok):
        dut = self.dut
        params = self.params
        model = self.model
        seen_advance = int(dut.seq_advance.value)
        assert seen_advance == int(advance), f"cycle {self.cycle}: seq_advance {seen_advance}, expected {int(advance)}"
        assert int(dut.seq_admit.value) == int(admit), (
            f"cycle {self.cycle}: seq_admit {int(dut.seq_admit.value)}, expected {int(admit)}")
        seen_swap = int(dut.seq_swap_ok.value)
        if seen_swap:
            assert swap_ok, f"cycle {self.cycle}: seq_swap_ok with an engine mid-frame or advance low"
        if self.pending:
            assert seen_swap == int(swap_ok), f"cycle {self.cycle}: seq_swap_ok {seen_swap} while pending, expected {int(swap_ok)}"
        valids = unpack(int(dut.seq_valid_s1.value), 1, params.L)
        secs = unpack(int(dut.seq_sec_s1.value), params.GW, params.L)
        slots = unpack(int(dut.seq_slot_s1.value), 3, params.L)
        finals = unpack(int(dut.seq_final_s1.value), 1, params.L)
        assert valids == model.valid, f"cycle {self.cycle}: seq_valid_s1 {valids}, model {model.valid}"
        for engine in range(params.L):
            if model.valid[engine]:
                # The engine uses the flag of the b0 slot (its result is the section output);
                # test_seq_final_every_slot holds the other slots to the specification's wording.
                on_b0 = model.slot[engine] == SLOT_B0
                got = (secs[engine], slots[engine], finals[engine] if on_b0 else None)
                want = (model.sec[engine], model.slot[engine], model.final[engine] if on_b0 else None)
                assert got == want, f"cycle {self.cycle}: engine {engine} (sec, slot, final) {got}, model {want}"
                if finals[engine] != model.final[engine]:
                    self.final_mismatch.append((self.cycle, engine, secs[engine], slots[engine], finals[engine]))
        if model.x_s1 is not None:
            seen = int(dut.seq_x_s1.value)
            assert seen == to_unsigned(model.x_s1, params.BDATA), (
                f"cycle {self.cycle}: seq_x_s1 0x{seen:x}, model 0x{to_unsigned(model.x_s1, params.BDATA):x}")

    async def step(self, arrival=0.5, stall=0.1, commit=0.0):
        """Drive one cycle, check every output, clock the model."""
        dut = self.dut
        params, rng = self.params, self.rng
        await Timer(DRIVE_DELAY_PS, unit="ps")
        if len(self.queue) < 2 and rng.random() < arrival:
            self.queue.append(rng.randint(-(1 << (params.BIN - 1)), (1 << (params.BIN - 1)) - 1))
        out_valid = int(rng.random() < 0.5)
        out_ready = int(rng.random() >= stall)
        advance = not (out_valid and not out_ready)
        if not self.pending and rng.random() < commit:
            self.pending = 1
            self.next_sections = rng.randint(1, params.NSEC)
        inbuf_valid = bool(self.queue)
        inbuf_data = to_unsigned(self.queue[0], params.BIN) if self.queue else rng.getrandbits(params.BIN)
        dut.inbuf_valid.value = int(inbuf_valid)
        dut.inbuf_data.value = inbuf_data
        dut.out_res_valid_s7.value = out_valid
        dut.outbuf_ready.value = out_ready
        dut.cc_pending.value = self.pending
        await ReadOnly()
        model = self.model
        admit = model.admit(advance, inbuf_valid, self.pending)
        swap_ok = model.swap_ok(advance)
        self.check_outputs(advance, admit, swap_ok)
        if not advance and any(n is not None for n in model.next):
            self.stalls_mid_frame += 1
        swap = self.pending and int(dut.seq_swap_ok.value)
        await RisingEdge(dut.clk)
        self.cycle += 1
        model.clock(advance, admit, inbuf_data)
        if admit:
            self.queue.pop(0)
            self.admits += 1
        if swap:
            self.pending = 0
            self.swaps += 1
            model.set_sections(self.next_sections)
            await Timer(1, unit="ps")
            self.drive_bank()

    async def reset(self):
        dut = self.dut
        await Timer(DRIVE_DELAY_PS, unit="ps")
        dut.rst_n.value = 0
        await RisingEdge(dut.clk)
        self.model.reset()
        self.queue = []
        self.pending = 0
        await Timer(DRIVE_DELAY_PS, unit="ps")
        dut.inbuf_valid.value = 0
        dut.cc_pending.value = 0
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)


async def start(dut):
    params = unit_params()
    used, last, final = configuration(params, params.NSEC)
    dut.bank_eng_used.value = Immediate(pack(used, 1))
    dut.bank_eng_last_sec.value = Immediate(pack(last, params.GW))
    dut.bank_eng_final.value = Immediate(pack(final, 1))
    await power_up(dut, [dut.inbuf_valid, dut.out_res_valid_s7, dut.cc_pending])
    await RisingEdge(dut.clk)
    return params


@cocotb.test()
async def test_seq_full_load(dut):
    """Full load at every SECTIONS: one admission every 5*ceil(S/L) cycles, the worked tables'
    slot order, engine chaining, no stall."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 40000, "test_seq_full_load")
    rng = set_rng(SEED_FULL_LOAD)
    bench = SeqBench(dut, params, rng)
    for sections in [params.NSEC] + list(range(1, params.NSEC)):
        bench.pending = 1
        bench.next_sections = sections
        for _ in range(10 * params.frame(params.NSEC) + 20):
            if not bench.pending:
                break
            await bench.step(arrival=1.0, stall=0.0)
        assert not bench.pending, f"no swap to SECTIONS {sections}"
        admits = []
        for cycle in range(12 * params.frame(sections)):
            before = bench.admits
            await bench.step(arrival=1.0, stall=0.0)
            if bench.admits > before:
                admits.append(cycle)
        spacing = {b - a for a, b in zip(admits[1:], admits[2:])}
        assert spacing == {params.frame(sections)}, (
            f"SECTIONS {sections}: admissions every {sorted(spacing)} cycles, expected {params.frame(sections)}")
    watchdog.cancel()


@cocotb.test()
async def test_seq_random(dut):
    """Random arrivals, stalls and pending swaps that change SECTIONS; resets in operation."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 60000, "test_seq_random")
    rng = set_rng(SEED_RANDOM)
    bench = SeqBench(dut, params, rng)
    for phase in range(6):
        arrival, stall = [(1.0, 0.1), (0.3, 0.05), (0.8, 0.4), (1.0, 0.0), (0.1, 0.2), (0.6, 0.2)][phase]
        for _ in range(1500):
            await bench.step(arrival=arrival, stall=stall, commit=0.01)
        if phase in (1, 3):
            await bench.reset()
    assert bench.swaps > 10 and bench.admits > 300 and bench.stalls_mid_frame > 50, (
        f"{bench.swaps} swaps, {bench.admits} admissions, {bench.stalls_mid_frame} stalls mid-frame")
    watchdog.cancel()


@cocotb.test()
async def test_seq_final_every_slot(dut):
    """seq_final_s1 on every slot of the cascade's last section ("the slot belongs to the
    cascade's last section"), not only on its b0 slot."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 20000, "test_seq_final_every_slot")
    bench = SeqBench(dut, params, set_rng(SEED_FULL_LOAD))
    for _ in range(6 * params.frame(params.NSEC)):
        await bench.step(arrival=1.0, stall=0.0)
    assert not bench.final_mismatch, (
        f"{len(bench.final_mismatch)} slots with seq_final_s1 off the specification, first "
        f"(cycle, engine, sec, slot, final) {bench.final_mismatch[:5]}")
    watchdog.cancel()


MAIN_TESTS = ["test_seq_full_load", "test_seq_random"]


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_bq_seq_sim(set_name):
    run_unit("bq_seq", set_name, PARAMETER_SETS[set_name], testcase=MAIN_TESTS)


def test_bq_seq_final_flag_sim():
    run_unit("bq_seq", "defaults", PARAMETER_SETS["defaults"], testcase=["test_seq_final_every_slot"],
             build_prefix="unit_bq_seq_final")
