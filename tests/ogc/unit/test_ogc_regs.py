"""Unit test of ogc_regs: the register map on the common AXI4-Lite slave, its error responses,
partial strobes, W1C bits, the lock while BUSY, CAL_START and the strobes to the other units.

Expected values come from the register model written from the specification ("Register map",
"Error responses"). bank_busy is driven as ogc_coeff_bank does (high from the edge after each
regs_commit strobe until the test lets the swap happen); cal_busy, cal_done_set and cal_result as
ogc_cal does (busy from the edge after regs_cal_start until a posting the test triggers). A
monitor checks on every edge that regs_commit and regs_cal_start are one-cycle strobes in the
cycle a write executes (the cycle before BVALID rises), that the shadow ports and regs_bypass
change only at such edges and equal the model afterwards.
"""

import logging
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from ogcunit import hold_reset_from_time_zero, named_rng, run_unit, unit_params, with_defaults  # noqa: E402
from dspbench import Watchdog, start_clock  # noqa: E402
from ogc_model import (  # noqa: E402
    CTRL_BYPASS, CTRL_CAL_LOG2_LSB, CTRL_CAL_START, OKAY, REG_CAL_RESULT_BASE, REG_COMMIT, REG_CTRL,
    REG_GAIN_BASE, REG_OFFSET_BASE, REG_STATUS, SLVERR, STATUS_CAL_DONE, STATUS_FRAME_ERR,
    STATUS_SAT_LSB, RegModel, to_signed, to_unsigned)

SEED_MAP = 0x4E650001
SEED_EVENTS = 0x4E650002
SEED_RANDOM = 0x4E650003
WATCHDOG_CYCLES = 80000
RANDOM_OPS = 400

# One set: the widest (every channel index and field at its largest); the defaults run in the
# top-level tests.
PARAMETER_SETS = {
    "nch8_wide": {"NCH": 8, "BIN": 24, "BGAIN": 24, "BOUT": 32},
}


class RegsBench:
    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        self.params = unit_params()
        self.rng = named_rng(seed)
        self.model = RegModel(self.params)
        self.cycle = 0
        self.bank_hold = False        # the emulated swap waits while True
        self.cal_busy = 0
        self.bank_busy = 0
        self.commit_pulses = 0
        self.expected_commits = 0
        self.cal_starts = []          # CAL_LOG2 of every regs_cal_start strobe seen
        self.expected_cal_starts = []
        self.events = {"sat": 0, "frame": 0, "done": 0}
        hold_reset_from_time_zero(dut)
        for name in ("bank_busy", "cal_busy", "cal_done_set", "cal_result", "frm_err_set", "dp_sat_set"):
            getattr(dut, name).value = 0
        start_clock(dut.clk, start_high=False)
        Watchdog(dut.clk, WATCHDOG_CYCLES, name)
        self.master = None

    # ------------------------------------------------------------------ environment
    async def start(self, with_master=True):
        dut = self.dut
        if with_master:
            self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                        reset_active_level=False)
            logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel(logging.WARNING)
        else:
            for name in ("awvalid", "wvalid", "bready", "arvalid", "rready", "awaddr", "wdata", "wstrb",
                         "araddr", "awprot", "arprot"):
                getattr(dut, "s_axil_" + name).value = 0
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        cocotb.start_soon(self.monitor())
        for _ in range(3):
            await RisingEdge(dut.clk)
        await Timer(5, unit="ns")
        dut.rst_n.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)

    async def monitor(self):
        """Every edge: strobes, shadow and bypass against the model; drives bank and cal busy."""
        dut = self.dut
        p = self.params
        prev = None
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if prev is not None and int(dut.rst_n.value):
                # Emulated units react to the strobes of the cycle that just ended.
                if prev["commit"]:
                    self.bank_busy = 1
                elif self.bank_busy and not self.bank_hold:
                    self.bank_busy = 0
                if prev["cal_start"]:
                    self.cal_busy = 1
                dut.bank_busy.value = self.bank_busy
                dut.cal_busy.value = self.cal_busy
            await ReadOnly()
            if not int(dut.rst_n.value):
                prev = None
                continue
            now = {"commit": int(dut.regs_commit.value), "cal_start": int(dut.regs_cal_start.value),
                   "log2": int(dut.regs_cal_log2.value), "bvalid": int(dut.s_axil_bvalid.value),
                   "offsets": int(dut.regs_shadow_offset.value), "gains": int(dut.regs_shadow_gain.value),
                   "bypass": int(dut.regs_bypass.value)}
            if prev is not None:
                for name in ("commit", "cal_start"):
                    if now[name] and prev[name]:
                        raise AssertionError(f"edge {self.cycle}: regs_{name} high two cycles in a row")
                    if prev[name] and not (now["bvalid"] and not prev["bvalid"]):
                        raise AssertionError(f"edge {self.cycle}: regs_{name} was high in a cycle that did not "
                                             "execute a write (BVALID did not rise at its edge)")
                changed = any(now[key] != prev[key] for key in ("offsets", "gains", "bypass"))
                if changed and not (now["bvalid"] and not prev["bvalid"]):
                    raise AssertionError(f"edge {self.cycle}: shadow or regs_bypass changed outside a write")
            if now["commit"]:
                self.commit_pulses += 1
                assert not self.bank_busy, f"edge {self.cycle}: regs_commit while bank_busy"
            if now["cal_start"]:
                self.cal_starts.append(now["log2"])
                assert not self.cal_busy, f"edge {self.cycle}: regs_cal_start while cal_busy"
            prev = now

    async def post_cal(self, results):
        """ogc_cal posts: cal_done_set one cycle with the results, busy falls at that edge."""
        dut = self.dut
        p = self.params
        packed = 0
        for chan, value in enumerate(results):
            packed |= to_unsigned(value, p.BIN) << (chan * p.BIN)
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.cal_done_set.value = 1
        dut.cal_result.value = packed
        await RisingEdge(dut.clk)
        self.cal_busy = 0
        dut.cal_busy.value = 0
        await Timer(1, unit="ns")
        dut.cal_done_set.value = 0
        self.model.post_cal(results)
        self.events["done"] += 1

    async def pulse(self, name, value):
        """One cycle of an event input, between bus operations."""
        dut = self.dut
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        getattr(dut, name).value = value
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        getattr(dut, name).value = 0
        if name == "dp_sat_set":
            self.model.set_sat([chan for chan in range(self.params.NCH) if value >> chan & 1])
            self.events["sat"] += 1
        elif name == "frm_err_set":
            self.model.set_frame_err()
            self.events["frame"] += 1

    async def release_bank(self):
        self.bank_hold = False
        for _ in range(3):
            await RisingEdge(self.dut.clk)

    # ------------------------------------------------------------------ bus with the model
    async def write(self, addr, data, strb=0xF, what=""):
        """A write through AxiLiteMaster, contiguous strobes; checked against the model."""
        data &= 0xFFFFFFFF
        first = (strb & -strb).bit_length() - 1
        length = bin(strb).count("1")
        assert strb == ((1 << length) - 1) << first
        expected, commit, cal = self.model.write(addr, data, strb, busy=bool(self.bank_busy),
                                                 cal_busy=bool(self.cal_busy))
        if commit:
            self.expected_commits += 1
            self.bank_hold = True
        if cal is not None:
            self.expected_cal_starts.append(cal)
        payload = (data >> (8 * first)).to_bytes(4, "little")[:length]
        result = await self.master.write((addr & 0xFFC) + first, payload)
        assert int(result.resp) == expected, (
            f"{self.name} {what}: write 0x{addr:03x} = 0x{data:08x} strb 0x{strb:x}: resp {int(result.resp)}, "
            f"expected {expected}")
        await RisingEdge(self.dut.clk)
        await self.check_ports(what)
        return expected

    async def read(self, addr, what=""):
        expected = self.model.read(addr, busy=bool(self.bank_busy))
        result = await self.master.read(addr & 0xFFC, 4)
        seen = (int.from_bytes(result.data, "little"), int(result.resp))
        assert seen == expected, (
            f"{self.name} {what}: read 0x{addr:03x}: 0x{seen[0]:08x}/{seen[1]}, expected 0x{expected[0]:08x}/{expected[1]}")
        return seen[0]

    async def check_ports(self, what=""):
        dut = self.dut
        p = self.params
        await ReadOnly()
        offsets = int(dut.regs_shadow_offset.value)
        gains = int(dut.regs_shadow_gain.value)
        seen_offsets = [to_signed(offsets >> (c * p.OW), p.OW) for c in range(p.NCH)]
        seen_gains = [to_signed(gains >> (c * p.BGAIN), p.BGAIN) for c in range(p.NCH)]
        assert seen_offsets == self.model.offsets and seen_gains == self.model.gains, (
            f"{self.name} {what}: shadow ports {seen_offsets} / {seen_gains}, expected {self.model.offsets} / "
            f"{self.model.gains}")
        assert int(dut.regs_bypass.value) == self.model.bypass, f"{self.name} {what}: regs_bypass"
        assert self.commit_pulses == self.expected_commits, (
            f"{self.name} {what}: {self.commit_pulses} regs_commit strobes, expected {self.expected_commits}")
        assert self.cal_starts == self.expected_cal_starts, (
            f"{self.name} {what}: regs_cal_start with CAL_LOG2 {self.cal_starts}, expected {self.expected_cal_starts}")
        await RisingEdge(dut.clk)

    async def reset(self):
        dut = self.dut
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        for name in ("cal_done_set", "frm_err_set", "dp_sat_set"):
            getattr(dut, name).value = 0
        self.model.reset()
        self.bank_busy = self.cal_busy = 0
        self.bank_hold = False
        dut.bank_busy.value = 0
        dut.cal_busy.value = 0
        dut.cal_result.value = 0
        await Timer(500, unit="ps")
        assert int(dut.regs_bypass.value) == 0, "regs_bypass not cleared by the asynchronous reset"
        for _ in range(2):
            await RisingEdge(dut.clk)
        await Timer(4, unit="ns")
        dut.rst_n.value = 1
        for _ in range(3):
            await RisingEdge(dut.clk)
        await self.check_ports("after reset")


def all_offsets(params):
    regs = []
    for base in (REG_OFFSET_BASE, REG_GAIN_BASE, REG_CAL_RESULT_BASE):
        regs += [base + 4 * chan for chan in range(params.NCH)]
    return [REG_STATUS, REG_CTRL, REG_COMMIT] + regs


@cocotb.test()
async def test_regs_map(dut):
    """Reset values, fields and sign extension, partial strobes, error responses, the lock."""
    bench = RegsBench(dut, SEED_MAP, "regs_map")
    await bench.start()
    p = bench.params
    rng = bench.rng
    for addr in all_offsets(p):
        await bench.read(addr, "reset value")
    # OFFSET and GAIN: field, sign extension, bits above ignored, byte strobes.
    for chan in range(p.NCH):
        for base, low, high in ((REG_OFFSET_BASE, p.offset_min, p.offset_max), (REG_GAIN_BASE, p.gain_min, p.gain_max)):
            for value in (low, high, -1, 0, rng.getrandbits(32)):
                await bench.write(base + 4 * chan, to_unsigned(value, 32), what="field")
                await bench.read(base + 4 * chan, "field read-back")
            for strb in (0x1, 0x2, 0x4, 0x8, 0x3, 0x6, 0xC, 0x7, 0xE):
                await bench.write(base + 4 * chan, rng.getrandbits(32), strb, what=f"strb 0x{strb:x}")
                await bench.read(base + 4 * chan, f"strb 0x{strb:x} read-back")
    # CTRL: BYPASS, CAL_LOG2 range, CAL_START reads 0, byte strobes.
    for value, strb in ((CTRL_BYPASS, 0xF), (16 << 8, 0x2), (17 << 8, 0x2), (31 << 8 | 1, 0xF), (0xFFFFE0FC, 0xF),
                        (5 << 8, 0xE), (0, 0x1), (0xFFFFFFFF & ~CTRL_CAL_START, 0x1), (0, 0xF)):
        await bench.write(REG_CTRL, value, strb, what=f"CTRL 0x{value:x}/0x{strb:x}")
        await bench.read(REG_CTRL, "CTRL read-back")
    # Unmapped, read-only and STATUS writes.
    for addr in bench.model.unmapped_offsets() + [rng.randrange(0x400, 0x1000) & 0xFFC]:
        await bench.write(addr, rng.getrandbits(32), what="unmapped")
        await bench.read(addr, "unmapped")
    for chan in range(p.NCH):
        await bench.write(REG_CAL_RESULT_BASE + 4 * chan, rng.getrandbits(32), what="CAL_RESULT write")
    await bench.write(REG_STATUS, 0xFFFFFFFF, what="STATUS write")
    await bench.read(REG_COMMIT, "COMMIT reads 0")
    # COMMIT: strobe only with byte 0 and START; then BUSY locks OFFSET, GAIN and COMMIT.
    await bench.write(REG_COMMIT, 0xFFFFFFFE, what="COMMIT without START")
    await bench.write(REG_COMMIT, 0xFFFFFFFF, 0x2, what="COMMIT without byte 0")
    await bench.write(REG_COMMIT, 1, what="COMMIT")
    await bench.read(REG_STATUS, "STATUS while BUSY")
    for chan in range(p.NCH):
        await bench.write(REG_OFFSET_BASE + 4 * chan, rng.getrandbits(32), what="locked OFFSET")
        await bench.write(REG_GAIN_BASE + 4 * chan, rng.getrandbits(32), 0x1, what="locked GAIN")
        await bench.read(REG_OFFSET_BASE + 4 * chan, "read while BUSY")
    await bench.write(REG_COMMIT, 1, what="locked COMMIT")
    await bench.write(REG_CTRL, CTRL_BYPASS, 0x1, what="CTRL while BUSY")
    await bench.write(REG_STATUS, 0, what="STATUS while BUSY")
    await bench.release_bank()
    await bench.read(REG_STATUS, "STATUS after the swap")
    await bench.write(REG_OFFSET_BASE, 0x1234, what="unlocked OFFSET")
    # Reset: everything back.
    await bench.write(REG_CTRL, CTRL_BYPASS | (7 << 8), what="CTRL before reset")
    await bench.reset()
    for addr in all_offsets(p):
        await bench.read(addr, "after reset")


@cocotb.test()
async def test_regs_status_and_cal(dut):
    """Sticky SAT[c], FRAME_ERR and CAL_DONE: set by events, W1C by byte, CAL_DONE cleared by
    CAL_START; CAL_START refused while a calibration runs; CAL_RESULT read sign-extended."""
    bench = RegsBench(dut, SEED_EVENTS, "regs_status_and_cal")
    await bench.start()
    p = bench.params
    rng = bench.rng
    for chan in range(p.NCH):
        await bench.pulse("dp_sat_set", 1 << chan)
        await bench.read(REG_STATUS, f"SAT[{chan}] set")
    await bench.pulse("frm_err_set", 1)
    await bench.read(REG_STATUS, "FRAME_ERR set")
    await bench.write(REG_STATUS, 0xFFFFFFFF, 0x1, what="clear byte 0")
    await bench.read(REG_STATUS, "after clearing byte 0")
    for chan in rng.sample(range(p.NCH), p.NCH):
        await bench.write(REG_STATUS, 1 << (STATUS_SAT_LSB + chan), 0x2, what=f"clear SAT[{chan}]")
        await bench.read(REG_STATUS, f"after clearing SAT[{chan}]")
    # Calibration: start, refused while busy, posting, CAL_DONE W1C and cleared by CAL_START.
    for round_index, log2 in enumerate((0, 16, 5)):
        await bench.write(REG_CTRL, CTRL_CAL_START | (log2 << CTRL_CAL_LOG2_LSB), 0x3, what=f"CAL_START {log2}")
        await bench.read(REG_STATUS, "CAL_DONE cleared by CAL_START")
        await bench.write(REG_CTRL, CTRL_CAL_START | CTRL_BYPASS | (3 << CTRL_CAL_LOG2_LSB), 0x3,
                          what="CAL_START while running")
        await bench.read(REG_CTRL, "CTRL unchanged by a refused CAL_START")
        await bench.write(REG_CTRL, CTRL_BYPASS | (9 << CTRL_CAL_LOG2_LSB), 0x3, what="CTRL without CAL_START")
        results = [rng.choice([p.x_min, p.x_max, rng.randint(p.x_min, p.x_max)]) for _ in range(p.NCH)]
        await bench.post_cal(results)
        await bench.read(REG_STATUS, "CAL_DONE set")
        for chan in range(p.NCH):
            await bench.read(REG_CAL_RESULT_BASE + 4 * chan, f"CAL_RESULT[{chan}]")
        if round_index == 1:
            await bench.write(REG_STATUS, STATUS_CAL_DONE, 0x1, what="CAL_DONE W1C")
            await bench.read(REG_STATUS, "CAL_DONE cleared")
    await bench.write(REG_CTRL, 17 << CTRL_CAL_LOG2_LSB | CTRL_CAL_START, 0x3, what="CAL_LOG2 17 with CAL_START")
    assert bench.cal_starts == bench.expected_cal_starts
    # A reset with events pending and a calibration running.
    await bench.write(REG_CTRL, CTRL_CAL_START | (2 << CTRL_CAL_LOG2_LSB), 0x3, what="CAL_START before reset")
    await bench.pulse("dp_sat_set", (1 << p.NCH) - 1)
    await bench.reset()
    bench.cal_starts, bench.expected_cal_starts = [], []
    for addr in all_offsets(p):
        await bench.read(addr, "after reset")


@cocotb.test()
async def test_regs_event_wins_over_clear(dut):
    """An event in the same cycle as the clearing write wins: the bit stays set."""
    bench = RegsBench(dut, SEED_EVENTS ^ 0x77, "regs_event_wins")
    await bench.start(with_master=False)
    p = bench.params
    dut = bench.dut
    for name, value, clear, strb in (("dp_sat_set", 1, 1 << STATUS_SAT_LSB, 0x2),
                                     ("frm_err_set", 1, STATUS_FRAME_ERR, 0x1),
                                     ("cal_done_set", 1, STATUS_CAL_DONE, 0x1)):
        # Set the bit first, then clear it with an event in the write's execute cycle.
        await bench.pulse(name, value) if name != "cal_done_set" else await bench.post_cal([0] * p.NCH)
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.s_axil_awaddr.value = REG_STATUS
        dut.s_axil_wdata.value = clear
        dut.s_axil_wstrb.value = strb
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        dut.s_axil_bready.value = 1
        await ReadOnly()
        assert int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value), "slave not ready"
        await RisingEdge(dut.clk)             # AW and W handshake: the write executes next cycle
        await Timer(1, unit="ns")
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        getattr(dut, name).value = value
        await RisingEdge(dut.clk)             # execute edge: clear and event together
        await Timer(1, unit="ns")
        getattr(dut, name).value = 0
        await ReadOnly()
        assert int(dut.s_axil_bvalid.value), "BVALID did not rise on the execute edge"
        for _ in range(3):
            await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.s_axil_bready.value = 0
        dut.s_axil_araddr.value = REG_STATUS
        dut.s_axil_arvalid.value = 1
        dut.s_axil_rready.value = 1
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.s_axil_arvalid.value = 0
        for _ in range(4):
            await ReadOnly()
            if int(dut.s_axil_rvalid.value):
                break
            await RisingEdge(dut.clk)
        status = int(dut.s_axil_rdata.value)
        await RisingEdge(dut.clk)
        await Timer(1, unit="ns")
        dut.s_axil_rready.value = 0
        assert status & clear, f"{name} in the clearing write's execute cycle lost: STATUS 0x{status:x}"


@cocotb.test()
async def test_regs_random(dut):
    """Random traffic against the model on a fixed seed, events and busy changes, a reset."""
    bench = RegsBench(dut, SEED_RANDOM, "regs_random")
    await bench.start()
    p = bench.params
    rng = bench.rng
    addrs = all_offsets(p) + bench.model.unmapped_offsets()
    for op in range(RANDOM_OPS):
        if op == RANDOM_OPS // 2:
            await bench.reset()
            bench.cal_starts, bench.expected_cal_starts = [], []
            bench.commit_pulses = bench.expected_commits = 0
        choice = rng.random()
        addr = rng.choice(addrs)
        if choice < 0.35:
            first = rng.randrange(4)
            length = rng.randint(1, 4 - first)
            strb = 0xF if rng.random() < 0.5 else ((1 << length) - 1) << first
            data = rng.getrandbits(32)
            if addr == REG_CTRL:
                data = (data & ~(0x1F << 8)) | (rng.choice([0, 3, 16, 17, 31]) << 8)
            await bench.write(addr, data, strb, what=f"op {op}")
        elif choice < 0.7:
            await bench.read(addr, f"op {op}")
        elif choice < 0.8:
            if rng.random() < 0.5:
                await bench.pulse("dp_sat_set", rng.randrange(1, 1 << p.NCH))
            else:
                await bench.pulse("frm_err_set", 1)
        elif choice < 0.88:
            if bench.cal_busy:
                await bench.post_cal([rng.randint(p.x_min, p.x_max) for _ in range(p.NCH)])
        elif bench.bank_hold:
            await bench.release_bank()
    await bench.release_bank()
    await bench.check_ports("end")


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_ogc_regs_sim(set_name):
    run_unit(["ogc_regs"], "ogc_regs", "test_ogc_regs", set_name, with_defaults(PARAMETER_SETS[set_name]),
             common_cells=["dsp_axil_slave"])
