"""Unit test of cic_regs: the register map, error responses, sticky bits and the outputs.

Expected values come from the register model of the bit-true model (CicRegs), written from the
specification ("Register map", "Error responses"). A monitor applies every write at the edge on
which BVALID rises (the write's execution edge) and checks on every edge that regs_enable,
regs_rate and regs_shift equal the model, and that each BRESP is the predicted one. The test
drives frm_enabled, frm_frame_err and rnd_sat (one-cycle pulses), including a pulse in the very
cycle of a clearing write (the bit must stay set).
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
import cicsim  # noqa: E402
from cic_model import (  # noqa: E402
    REG_CTRL, REG_RATE, REG_SHIFT, REG_STATUS, RESP_OKAY, RESP_SLVERR, STATUS_ENABLED,
    STATUS_FRAME_ERR, STATUS_SAT, CicRegs, to_unsigned)
from cicunit import (  # noqa: E402
    Watchdog, env_params, hold_reset_from_time_zero, set_rng, settle_after_edge, start_clock, value)

SEED_MAP = 0xC1E10001
SEED_STICKY = 0xC1E10002
SEED_RANDOM = 0xC1E10003
WATCHDOG_CYCLES = 60000
RANDOM_OPS = 300

PARAMETER_SETS = {
    # RMAX = 100 (RATE field of 7 bits, values above RMAX representable), BREG = 36.
    "rmax100": {"ORDER": 3, "D": 1, "RMAX": 100, "BIN": 16, "BOUT": 16, "NCH": 1},
}


class RegsMonitor:
    """Edge-by-edge check of the outputs against the model; writes apply on BVALID's rise."""

    def __init__(self, dut, params):
        self.dut = dut
        self.params = params
        self.model = CicRegs(params)
        self.aw = []
        self.w = []
        self.bvalid = 0
        self.edge = 0
        self.pulse_sat = 0
        self.pulse_err = 0
        self.exec_edges = []
        self.responses = []

    def reset(self):
        self.model.reset()
        self.aw, self.w = [], []
        self.bvalid = 0

    async def run(self):
        dut = self.dut
        pending = {}
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            if not value(dut.rst_n):
                self.reset()
                pending = {}
                await ReadOnly()
                continue
            if "aw" in pending:
                self.aw.append(pending["aw"])
            if "w" in pending:
                self.w.append(pending["w"])
            # Sticky events sampled on this edge (driven in the cycle before it).
            if pending.get("sat"):
                self.model.sat = 1
            if pending.get("err"):
                self.model.frame_err = 1
            await ReadOnly()
            bvalid = value(dut.s_axil_bvalid)
            if bvalid and not self.bvalid:
                assert self.aw and self.w, f"edge {self.edge}: BVALID without AW and W"
                addr = self.aw.pop(0)
                data, strb = self.w.pop(0)
                sat_before, err_before = self.model.sat, self.model.frame_err
                predicted, _ = self.model.predict_write(addr, data, strb)
                resp = value(dut.s_axil_bresp)
                assert resp == predicted, (
                    f"edge {self.edge}: write 0x{addr:03x} = 0x{data:08x} strb 0x{strb:x}: BRESP "
                    f"{resp}, expected {predicted}")
                if resp == RESP_OKAY:
                    self.model.write(addr, data, strb)
                # An event in the same cycle as its clear keeps the bit set.
                if pending.get("sat"):
                    self.model.sat = 1
                if pending.get("err"):
                    self.model.frame_err = 1
                del sat_before, err_before
                self.exec_edges.append(self.edge)
                self.responses.append(resp)
            self.bvalid = bvalid
            if not value(dut.rst_n):
                continue
            model = self.model
            for name, expected in (("regs_enable", model.enable), ("regs_rate", model.rate),
                                   ("regs_shift", model.shift)):
                seen = value(getattr(dut, name))
                assert seen == expected, f"edge {self.edge}: {name} = {seen}, expected {expected}"
            pending = {"sat": value(dut.rnd_sat), "err": value(dut.frm_frame_err)}
            if value(dut.s_axil_awvalid) and value(dut.s_axil_awready):
                pending["aw"] = value(dut.s_axil_awaddr) & ~0x3
            if value(dut.s_axil_wvalid) and value(dut.s_axil_wready):
                pending["w"] = (value(dut.s_axil_wdata), value(dut.s_axil_wstrb))


class RegsBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.monitor = RegsMonitor(dut, params)
        cocotb.start_soon(self.monitor.run())
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                    reset_active_level=False)

    async def write(self, addr, data, strb=0xF):
        lanes = [lane for lane in range(4) if strb >> lane & 1]
        payload = to_unsigned(data, 32).to_bytes(4, "little")[lanes[0]:lanes[-1] + 1]
        result = await self.master.write(addr + lanes[0], payload)
        return int(result.resp)

    async def read(self, addr):
        result = await self.master.read(addr, 4)
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def read_check(self, addr):
        """A read checked against the model (frm_enabled and the pulses held still meanwhile)."""
        data, resp = await self.read(addr)
        model = self.monitor.model
        model.enabled = value(self.dut.frm_enabled)
        expected, expected_resp = model.read(addr)
        assert (data, resp) == (expected, expected_resp), (
            f"read 0x{addr:03x}: 0x{data:x} resp {resp}, expected 0x{expected:x} resp {expected_resp}")
        return data

    async def pulse(self, signal, cycles_before=0):
        """A one-cycle pulse, driven on the edge as the unit's source flops would."""
        for _ in range(cycles_before):
            await RisingEdge(self.dut.clk)
        await RisingEdge(self.dut.clk)
        signal.value = 1
        await RisingEdge(self.dut.clk)
        signal.value = 0


async def start(dut):
    params = env_params()
    hold_reset_from_time_zero(dut, [dut.frm_enabled, dut.frm_frame_err, dut.rnd_sat,
                                    dut.s_axil_awvalid, dut.s_axil_wvalid, dut.s_axil_arvalid,
                                    dut.s_axil_bready, dut.s_axil_rready])
    start_clock(dut.clk, start_high=False)
    await settle_after_edge(dut)
    await settle_after_edge(dut)
    dut.rst_n.value = 1
    for _ in range(3):
        await settle_after_edge(dut)
    return params


@cocotb.test()
async def test_regs_map(dut):
    """Reset values, every register's legal and illegal writes, unmapped offsets, STATUS."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_regs_map")
    bench = RegsBench(dut, params, set_rng(SEED_MAP))
    for addr in (REG_STATUS, REG_CTRL, REG_RATE, REG_SHIFT, 0x010, 0x014, 0xFFC):
        await bench.read_check(addr)
    for addr in (0x010, 0x0FC, 0x800, 0xFFC):
        assert await bench.write(addr, 0xFFFFFFFF) == RESP_SLVERR
    for rate in (0, 1, params.RMAX + 1, 127, 128, 0x100 | 5, 2, params.RMAX, 37):
        await bench.write(REG_RATE, rate)
        await bench.read_check(REG_RATE)
    for shift in (params.BREG, params.BREG - 1, 63, 64, 0, 0x80000000, params.shift_reset):
        await bench.write(REG_SHIFT, shift)
        await bench.read_check(REG_SHIFT)
    # Enable: RATE locked (any value, any strobe); CTRL bits 1..31 ignored.
    assert await bench.write(REG_CTRL, 0xFFFFFFFF) == RESP_OKAY
    dut.frm_enabled.value = 1
    await bench.read_check(REG_STATUS)
    await bench.read_check(REG_CTRL)
    for rate, strb in ((2, 0xF), (params.RMAX, 0xF), (5, 0x1), (0, 0x2)):
        assert await bench.write(REG_RATE, rate, strb) == RESP_SLVERR
    await bench.read_check(REG_RATE)
    assert await bench.write(REG_SHIFT, 3) == RESP_OKAY
    # STATUS: bit 0 read-only (SLVERR), other bits ignored.
    for data in (STATUS_ENABLED, 0xFFFFFFFF, 0xFFFFFFF8):
        await bench.write(REG_STATUS, data)
        await bench.read_check(REG_STATUS)
    # Disable (byte 0 strobed), RATE writable again; partial strobes merged.
    assert await bench.write(REG_CTRL, 0x100, strb=0x2) == RESP_OKAY
    assert value(dut.regs_enable) == 1, "CTRL write without byte 0 changed ENABLE"
    assert await bench.write(REG_CTRL, 0xFFFFFFFE) == RESP_OKAY
    dut.frm_enabled.value = 0
    for byte, lane in ((0x40, 0), (0x00, 1), (0x01, 1), (0x03, 0), (0xFF, 0), (0x01, 2)):
        await bench.write(REG_RATE, byte << (8 * lane), strb=1 << lane)
        await bench.read_check(REG_RATE)
    for byte, lane in ((0x01, 0), (0x00, 1), (0xFF, 0), (0x01, 3), (params.BREG - 1, 0)):
        await bench.write(REG_SHIFT, byte << (8 * lane), strb=1 << lane)
        await bench.read_check(REG_SHIFT)
    # Reset in operation (between edges): everything back to reset values.
    await Timer(2, unit="ns")
    dut.rst_n.value = 0
    await Timer(3, unit="ns")
    await ReadOnly()
    assert value(dut.regs_enable) == 0 and value(dut.regs_rate) == params.RMAX
    assert value(dut.regs_shift) == params.shift_reset
    await settle_after_edge(dut)
    await settle_after_edge(dut)
    dut.rst_n.value = 1
    for _ in range(3):
        await settle_after_edge(dut)
    for addr in (REG_STATUS, REG_CTRL, REG_RATE, REG_SHIFT):
        await bench.read_check(addr)
    watchdog.cancel()


@cocotb.test()
async def test_regs_sticky(dut):
    """SAT and FRAME_ERR: set by their pulses, W1C, untouched by a write of 0 or by a SLVERR
    write; a pulse in the cycle of the clearing write keeps the bit set."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_regs_sticky")
    bench = RegsBench(dut, params, set_rng(SEED_STICKY))
    await bench.read_check(REG_STATUS)
    await bench.pulse(dut.rnd_sat)
    await bench.pulse(dut.frm_frame_err, cycles_before=3)
    await settle_after_edge(dut)
    assert await bench.read_check(REG_STATUS) == STATUS_SAT | STATUS_FRAME_ERR
    await bench.write(REG_STATUS, 0)
    await bench.write(REG_STATUS, STATUS_SAT | STATUS_ENABLED)    # SLVERR: nothing cleared
    assert await bench.read_check(REG_STATUS) == STATUS_SAT | STATUS_FRAME_ERR
    await bench.write(REG_STATUS, STATUS_SAT)
    assert await bench.read_check(REG_STATUS) == STATUS_FRAME_ERR
    await bench.write(REG_STATUS, STATUS_FRAME_ERR)
    assert await bench.read_check(REG_STATUS) == 0
    # A pulse in the write's strobe cycle (the cycle after AW and W complete): stays set.
    for signal, bit in ((dut.rnd_sat, STATUS_SAT), (dut.frm_frame_err, STATUS_FRAME_ERR)):
        await bench.pulse(signal)
        await settle_after_edge(dut)
        assert await bench.read_check(REG_STATUS) == bit
        task = cocotb.start_soon(bench.write(REG_STATUS, bit))
        # Wait for the later of the AW and W handshakes, then pulse in the next cycle.
        aw_done = w_done = False
        for _ in range(50):
            await RisingEdge(dut.clk)
            await ReadOnly()
            aw_done |= bool(value(dut.s_axil_awvalid) and value(dut.s_axil_awready))
            w_done |= bool(value(dut.s_axil_wvalid) and value(dut.s_axil_wready))
            if aw_done and w_done:
                break
        # The later handshake is on the next edge t; the strobe cycle follows it.
        await RisingEdge(dut.clk)
        signal.value = 1
        await RisingEdge(dut.clk)
        signal.value = 0
        await ReadOnly()
        assert value(dut.s_axil_bvalid) == 1, "BVALID did not rise on the expected edge"
        await Timer(1, unit="ns")
        assert await task == RESP_OKAY
        assert await bench.read_check(REG_STATUS) == bit, "sticky bit cleared despite its event"
        await bench.write(REG_STATUS, bit)
        assert await bench.read_check(REG_STATUS) == 0
    watchdog.cancel()


@cocotb.test()
async def test_regs_random(dut):
    """Random reads and writes (legal, illegal, partial strobes), random enable handshakes and
    event pulses between them, every response and output checked against the model."""
    params = await start(dut)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES * 2, "test_regs_random")
    bench = RegsBench(dut, params, set_rng(SEED_RANDOM))
    rng = bench.rng
    addrs = [REG_STATUS, REG_CTRL, REG_RATE, REG_SHIFT, 0x010, 0xFFC]
    for _ in range(RANDOM_OPS):
        kind = rng.random()
        addr = rng.choice(addrs)
        if kind < 0.4:
            await bench.read_check(addr)
        elif kind < 0.8:
            data = rng.choice([rng.getrandbits(32), rng.randint(0, 130), 1, 0, STATUS_SAT,
                               STATUS_FRAME_ERR, rng.randint(0, params.BREG + 2)])
            first = rng.randrange(4)
            last = rng.randrange(first, 4)
            strb = sum(1 << lane for lane in range(first, last + 1))
            await bench.write(addr, data, strb)
        elif kind < 0.9:
            await bench.pulse(rng.choice([dut.rnd_sat, dut.frm_frame_err]), rng.randint(0, 2))
            await settle_after_edge(dut)
        else:
            dut.frm_enabled.value = value(dut.regs_enable)
    assert len(set(bench.monitor.responses)) == 2, "random writes never saw both responses"
    watchdog.cancel()


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_cic_regs_sim(set_name):
    cicsim.run_unit(["cic_regs"], "cic_regs", "test_cic_regs", set_name,
                    cicsim.with_defaults(PARAMETER_SETS[set_name]), common=["dsp_axil_slave"])
