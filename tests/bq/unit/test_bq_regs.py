"""Unit test of bq_regs (with dsp_axil_slave) against the register model and the specification's
"Register map", "Error responses" and "Shadow lock".

A scoreboard watches the AXI4-Lite channels edge by edge: each write executes on the edge at which
BVALID rises (the edge after the later of the AW and W handshakes, idle slave), with BUSY =
cc_busy | regs_commit_start of that cycle; its response, the shadow outputs afterwards and the
one-cycle regs_commit_start pulse come from the model. Each read is answered from the state of the
cycle after its AR handshake (RVALID on the next edge). SAT is set by any eng_sat or out_sat cycle
and cleared by a W1C write with byte 0 strobed, an event in the same cycle winning.
"""

import logging
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from bqunit import DRIVE_DELAY_PS, Watchdog, power_up, run_unit, set_rng, unit_params, unpack  # noqa: E402
from bq_model import (COMMIT_START, NCOEF, REG_COEFF_BASE, REG_COMMIT, REG_SECTIONS,  # noqa: E402
                      REG_SHIFT_BASE, REG_STATUS, RESP_OKAY, RESP_SLVERR, STATUS_BUSY,
                      STATUS_REJECTED, STATUS_SAT, BqRegisters, to_signed, to_unsigned)

SEED_MAP = 0xB130001
SEED_LOCK = 0xB130002
SEED_SAT = 0xB130003
PARAMETER_SETS = {
    # SHW = 5 with BACC = 30: SHIFT fields 30 and 31 are out of range; two engines' eng_sat.
    "narrow_l2": {"NSEC": 3, "L": 2, "BIN": 12, "BCOEFF": 12, "BDATA": 16, "BACC": 30, "BOUT": 10},
}


def coeff_addr(section, coeff):
    return REG_COEFF_BASE + 32 * section + 4 * coeff


def all_addresses(params):
    addrs = [REG_STATUS, REG_COMMIT, REG_SECTIONS]
    addrs += [REG_SHIFT_BASE + 4 * s for s in range(params.NSEC)]
    addrs += [coeff_addr(s, c) for s in range(params.NSEC) for c in range(NCOEF)]
    return addrs


def unmapped_addresses(params):
    return [0x00C, 0x03C, REG_SHIFT_BASE + 4 * params.NSEC, 0x0FC, coeff_addr(0, 5), coeff_addr(1, 7),
            REG_COEFF_BASE + 32 * params.NSEC, 0x7FC, 0xFFC]


class RegsBench:
    """Drives the commit-check and saturation inputs and scoreboards every AXI4-Lite access."""

    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.model = BqRegisters(params)
        self.edge = 0
        self.busy_log = {}        # edge -> BUSY in the cycle after it
        self.state_log = {}       # edge -> (busy, rejected, sat) in the cycle after it
        self.expected_start = set()
        self.aw = []
        self.w = []
        self.ar = []
        self.bvalid_before = 0
        self.rvalid_before = 0
        self.sat = False
        self.busy_left = 0
        self.rejected = 0
        self.event_probability = 0.0
        self.event_always = False
        self.pending_event = False
        self.driven_event = False
        self.next_rejected = None
        self.writes_checked = 0
        self.reads_checked = 0
        self.errors_seen = 0
        self.commits = 0
        for bus in ("s_axil",):
            logging.getLogger(f"cocotb.{dut._name}.{bus}").setLevel(logging.WARNING)
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                    reset_active_level=False)

    def reset_model(self):
        self.model = BqRegisters(self.params)
        self.sat = False
        self.busy_left = 0
        self.rejected = 0
        self.next_rejected = None
        self.aw, self.w, self.ar = [], [], []
        self.expected_start = set()

    async def run(self):
        """Per edge: the inputs this bench drove in the cycle that ended and the handshakes seen
        in it take effect; then the responses are checked and the next cycle's inputs driven."""
        dut = self.dut
        pending = None
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            edge = self.edge
            in_reset = not int(dut.rst_n.value)
            self.pending_event = self.driven_event
            if not in_reset:
                self.sat = self.sat or self.driven_event
                if pending is not None:
                    self.apply(pending, edge)
            await ReadOnly()
            if in_reset or not int(dut.rst_n.value):
                pending = None
                self.state_log[edge] = (0, 0, 0)
                self.busy_log[edge] = 0
                self.bvalid_before = 0
                self.rvalid_before = 0
                continue
            start = int(dut.regs_commit_start.value)
            pending = {
                "aw": int(dut.s_axil_awaddr.value) if int(dut.s_axil_awvalid.value) and int(dut.s_axil_awready.value) else None,
                "w": (int(dut.s_axil_wdata.value), int(dut.s_axil_wstrb.value))
                if int(dut.s_axil_wvalid.value) and int(dut.s_axil_wready.value) else None,
                "ar": int(dut.s_axil_araddr.value) if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value) else None,
                "bvalid": int(dut.s_axil_bvalid.value), "bresp": int(dut.s_axil_bresp.value),
                "rvalid": int(dut.s_axil_rvalid.value), "rdata": int(dut.s_axil_rdata.value),
                "rresp": int(dut.s_axil_rresp.value),
            }
            self.check_bvalid_rise(pending, edge)
            self.check_rvalid_rise(pending, edge)
            self.bvalid_before = pending["bvalid"]
            self.rvalid_before = pending["rvalid"]
            assert start == int(edge in self.expected_start), (
                f"edge {edge}: regs_commit_start {start}, expected {int(edge in self.expected_start)}")
            await Timer(DRIVE_DELAY_PS, unit="ps")
            busy_driven = self.drive_inputs(start)
            self.busy_log[edge] = busy_driven | start
            self.state_log[edge] = (busy_driven | start, self.rejected, int(self.sat))

    def apply(self, sample, edge):
        """The handshakes seen before this edge happen on it."""
        if sample["aw"] is not None:
            self.aw.append((sample["aw"], edge))
        if sample["w"] is not None:
            self.w.append((sample["w"], edge))
        if sample["ar"] is not None:
            self.ar.append((sample["ar"], edge))

    def check_bvalid_rise(self, sample, edge):
        """BVALID rose on `edge`: the write executed in the cycle that this edge ended."""
        if not sample["bvalid"] or self.bvalid_before:
            return
        assert self.aw and self.w, f"edge {edge}: BVALID without AW and W"
        (addr, aw_edge), ((data, strb), w_edge) = self.aw.pop(0), self.w.pop(0)
        assert edge == max(aw_edge, w_edge) + 1, (
            f"edge {edge}: BVALID rose, AW at {aw_edge}, W at {w_edge}: expected the edge after the later")
        busy = self.busy_log[edge - 1]
        sat_before = self.sat
        resp, started = self.model.write(addr & 0xFFC, data, strb, busy=bool(busy))
        self.model.sat = sat_before
        if (addr & 0xFFC) == REG_STATUS and strb & 1 and data & STATUS_SAT and not self.pending_event:
            self.sat = False
        assert sample["bresp"] == resp, (
            f"edge {edge}: write 0x{addr:03x} = 0x{data:08x} strb 0x{strb:x} busy {busy}: BRESP "
            f"{sample['bresp']}, expected {resp}")
        self.errors_seen += int(resp == RESP_SLVERR)
        if started:
            self.expected_start.add(edge)
            self.commits += 1
        self.writes_checked += 1

    def check_rvalid_rise(self, sample, edge):
        if not sample["rvalid"] or self.rvalid_before:
            return
        assert self.ar, f"edge {edge}: RVALID without AR"
        addr, ar_edge = self.ar.pop(0)
        assert edge == ar_edge + 1, f"edge {edge}: RVALID rose, AR at {ar_edge}: expected the next edge"
        busy, rejected, sat = self.state_log[ar_edge]
        self.model.rejected = bool(rejected)
        self.model.sat = bool(sat)
        data, resp = self.model.read(addr & 0xFFC, busy=bool(busy))
        assert (sample["rdata"], sample["rresp"]) == (data, resp), (
            f"edge {edge}: read 0x{addr:03x}: 0x{sample['rdata']:08x} resp {sample['rresp']}, "
            f"expected 0x{data:08x} resp {resp}")
        self.reads_checked += 1

    def compare_shadow(self):
        """The shadow ports carry the model's shadow once the write has executed."""
        dut = self.dut
        params = self.params
        shadow = self.model.shadow
        coeffs = unpack(int(dut.regs_shadow_coeff.value), params.BCOEFF, params.NSEC * NCOEF)
        flat = [to_signed(v, params.BCOEFF) for v in coeffs]
        expected = [v for row in shadow.coeffs for v in row]
        assert flat == expected, f"regs_shadow_coeff {flat}, model {expected}"
        shifts = unpack(int(dut.regs_shadow_shift.value), params.SHW, params.NSEC)
        assert shifts == shadow.shifts, f"regs_shadow_shift {shifts}, model {shadow.shifts}"
        assert int(dut.regs_shadow_sections.value) == shadow.sections

    def drive_inputs(self, start):
        """The commit check: BUSY for a random time after a start pulse, then a verdict; random
        saturation events. Returns the cc_busy driven for this cycle."""
        dut = self.dut
        params, rng = self.params, self.rng
        if start:
            self.busy_left = rng.randint(2, 14)
        busy = 0
        if self.busy_left:
            self.busy_left -= 1
            busy = 1
            if self.busy_left == 0:
                self.next_rejected = rng.getrandbits(1)
        elif self.next_rejected is not None:
            self.rejected = self.next_rejected
            self.next_rejected = None
        dut.cc_busy.value = busy
        dut.cc_rejected.value = self.rejected
        if self.event_always:
            eng, out = 1, 0
        else:
            eng = sum(1 << e for e in range(params.L) if rng.random() < self.event_probability)
            out = int(rng.random() < self.event_probability)
        dut.eng_sat.value = eng
        dut.out_sat.value = out
        self.driven_event = bool(eng or out)
        return busy

    # ------------------------------------------------------------ accesses
    async def write(self, addr, data, strb=0xF):
        data = to_unsigned(data, 32)
        if strb == 0xF:
            result = await self.master.write(addr, data.to_bytes(4, "little"))
        else:
            lanes = [lane for lane in range(4) if strb >> lane & 1]
            payload = data.to_bytes(4, "little")[lanes[0]:lanes[-1] + 1]
            result = await self.master.write(addr + lanes[0], payload)
        await RisingEdge(self.dut.clk)
        await ReadOnly()
        self.compare_shadow()
        return int(result.resp)

    async def read(self, addr):
        result = await self.master.read(addr, 4)
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def wait_idle(self, limit=100):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if not int(self.dut.cc_busy.value) and not int(self.dut.regs_commit_start.value):
                await RisingEdge(self.dut.clk)
                return
        raise AssertionError("BUSY never cleared")


async def start(dut):
    params = unit_params()
    await power_up(dut, [dut.cc_busy, dut.cc_rejected, dut.eng_sat, dut.out_sat, dut.s_axil_awvalid,
                         dut.s_axil_wvalid, dut.s_axil_arvalid])
    return params


def random_field(params, rng, addr):
    if addr == REG_SECTIONS:
        return rng.choice([0, 1, params.NSEC, params.NSEC + 1, 15, rng.getrandbits(32)])
    if REG_SHIFT_BASE <= addr < REG_COEFF_BASE:
        return rng.choice([0, params.BACC - 1, params.BACC, (1 << params.SHW) - 1, rng.getrandbits(32)])
    return rng.getrandbits(32)


@cocotb.test()
async def test_regs_map(dut):
    """Reset values, every register written and read with full and partial strobes, unmapped
    offsets, range checks, commits with random BUSY times, a reset in operation."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 60000, "test_regs_map")
    rng = set_rng(SEED_MAP)
    bench = RegsBench(dut, params, rng)
    cocotb.start_soon(bench.run())
    await RisingEdge(dut.clk)
    for addr in all_addresses(params) + unmapped_addresses(params):
        await bench.read(addr)
    strobes = [0xF, 0xF, 0x1, 0x2, 0x4, 0x8, 0x3, 0x6, 0xC, 0x7, 0xE]
    for round_index in range(2):
        for index in range(150):
            if index % 25 == 0:
                await bench.wait_idle()
                await bench.write(REG_COMMIT, COMMIT_START)
            addr = rng.choice(all_addresses(params) + unmapped_addresses(params))
            await bench.write(addr, random_field(params, rng, addr), rng.choice(strobes))
            if rng.random() < 0.4:
                await bench.read(rng.choice(all_addresses(params)))
        for addr in all_addresses(params):
            await bench.read(addr)
        if round_index == 0:
            await bench.wait_idle()
            await Timer(DRIVE_DELAY_PS, unit="ps")
            dut.rst_n.value = 0
            await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            bench.reset_model()
            await Timer(DRIVE_DELAY_PS, unit="ps")
            dut.rst_n.value = 1
            for _ in range(3):
                await RisingEdge(dut.clk)
            for addr in all_addresses(params):
                await bench.read(addr)
    assert bench.commits > 3 and bench.errors_seen > 20, f"{bench.commits} commits, {bench.errors_seen} SLVERR"
    watchdog.cancel()


@cocotb.test()
async def test_regs_lock(dut):
    """Writes during BUSY get SLVERR and change nothing; STATUS writes and every read stay OKAY."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 60000, "test_regs_lock")
    rng = set_rng(SEED_LOCK)
    bench = RegsBench(dut, params, rng)
    cocotb.start_soon(bench.run())
    await RisingEdge(dut.clk)
    locked = 0
    for _ in range(40):
        await bench.write(REG_COMMIT, COMMIT_START)
        for _ in range(rng.randint(1, 3)):
            addr = rng.choice(all_addresses(params))
            resp = await bench.write(addr, random_field(params, rng, addr), rng.choice([0xF, 0x1, 0x2]))
            locked += int(resp == RESP_SLVERR and addr != REG_STATUS)
            data, resp = await bench.read(REG_STATUS)
            assert resp == RESP_OKAY
        await bench.wait_idle()
    assert locked > 20, f"only {locked} writes landed while BUSY"
    watchdog.cancel()


@cocotb.test()
async def test_regs_sat(dut):
    """SAT rises on any saturation event, is sticky, clears only with byte 0 strobed and bit 2
    set; an event in every cycle keeps it set through the clearing write."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, 60000, "test_regs_sat")
    rng = set_rng(SEED_SAT)
    bench = RegsBench(dut, params, rng)
    cocotb.start_soon(bench.run())
    await RisingEdge(dut.clk)
    data, _ = await bench.read(REG_STATUS)
    assert not data & STATUS_SAT
    bench.event_probability = 0.05
    for _ in range(60):
        strb = rng.choice([0x1, 0x2, 0xF, 0xE])
        await bench.write(REG_STATUS, rng.choice([STATUS_SAT, 0xFFFFFFFF, STATUS_BUSY | STATUS_REJECTED]), strb)
        await bench.read(REG_STATUS)
    bench.event_probability = 0.0
    bench.event_always = True
    await bench.write(REG_STATUS, STATUS_SAT)
    data, _ = await bench.read(REG_STATUS)
    assert data & STATUS_SAT, "a clearing write beat a saturation event in the same cycle"
    bench.event_always = False
    for _ in range(3):
        await RisingEdge(dut.clk)
    await bench.write(REG_STATUS, STATUS_SAT)
    data, _ = await bench.read(REG_STATUS)
    assert not data & STATUS_SAT, "SAT not cleared"
    assert bench.reads_checked > 60
    watchdog.cancel()


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_bq_regs_sim(set_name):
    run_unit("bq_regs", set_name, PARAMETER_SETS[set_name], common=("dsp_axil_slave",))
