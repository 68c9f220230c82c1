"""Unit test of lat_regs: the register map behind dsp_axil_slave, error responses, partial
strobes, the commit start pulse, BUSY and the shadow lock, and the sticky SAT bit with its
write-one-to-clear, with exact edge timing.

From the specification ("Register map", "Error responses", "Commit and swap", "lat_regs"): a write
whose AW+W handshake is at edge t is strobed in cycle t and takes effect at edge t+1, where BVALID
rises; regs_commit_start is high in cycle t+1; STATUS.BUSY and the lock are
regs_commit_start | bank_busy; a read whose AR handshake is at edge t returns the state of cycle
t; SAT is set in the cycle after a saturation pulse and a pulse in the cycle of a clearing write
wins. The AXI4-Lite master is driven by hand so every handshake edge is known; bank_busy comes
from a model of the coefficient bank (busy from the cycle after the start pulse).
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from latsim import run_unit, with_defaults  # noqa: E402
from lat_model import (REG_COMMIT, REG_K_BASE, REG_STATUS, RESP_OKAY, RESP_SLVERR, STATUS_BUSY,  # noqa: E402
                       STATUS_SAT, k_after_write, k_image, to_unsigned)
from latunit import Watchdog, pulse_reset, rng_for, settle, start_unit, unpack  # noqa: E402

SEED_MAP = 0x1A7E6001
SEED_TIMING = 0x1A7E6002
WATCHDOG_CYCLES = 30000

PARAMETER_SETS = {
    # Two engines, so eng_sat_s2 has two bits; BK = 12 leaves two bytes above the field.
    "m5_e2_bk12": {"M": 5, "E": 2, "BK": 12},
}


class RegsBench:
    """Edge counter, hand-driven AXI4-Lite master, the bank model and the per-edge record."""

    def __init__(self, dut, params):
        self.dut = dut
        self.params = params
        self.edge = 0
        self.busy_extra = 0
        self.busy_left = 0
        self.hold_busy = False
        self.start_edges = []
        self.bvalid_edges = []
        self.shadow_changes = []
        self.in_reset = False
        self.sat_pulse_cycles = set()
        self.eu = params.engines_used
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        previous_shadow = None
        previous_bvalid = 0
        start_now = False
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            # The bank model: busy from the cycle after the start pulse for 2M (+ extra) cycles.
            if start_now:
                self.busy_left = 2 * self.params.M - 1 + self.busy_extra
            elif self.busy_left > 0:
                self.busy_left -= 1
            await settle()
            dut.bank_busy.value = int(self.hold_busy or self.busy_left > 0)
            pulse = self.edge in self.sat_pulse_cycles
            dut.eng_sat_s2.value = (1 << (self.edge % self.eu)) if pulse and self.edge % 3 else 0
            dut.out_sat_s3.value = int(pulse and self.edge % 3 == 0)
            await ReadOnly()
            if int(dut.rst_n.value) == 0:
                start_now = False
                self.busy_left = 0
                previous_bvalid = 0
                continue
            start_now = bool(int(dut.regs_commit_start.value))
            if start_now:
                self.start_edges.append(self.edge)
            bvalid = int(dut.s_axil_bvalid.value)
            if bvalid and not previous_bvalid:
                self.bvalid_edges.append(self.edge)
            previous_bvalid = bvalid
            shadow = int(dut.regs_shadow_k.value)
            if previous_shadow is not None and shadow != previous_shadow:
                self.shadow_changes.append(self.edge)
            previous_shadow = shadow

    def shadow(self):
        return [to_signed_bk(value, self.params.BK) for value in
                unpack(self.dut.regs_shadow_k.value, self.params.BK, self.params.M)]

    async def write(self, addr, data, strb=0xF):
        """One write, AW and W together from the next cycle; returns (resp, handshake edge,
        BVALID edge)."""
        dut = self.dut
        dut.s_axil_awaddr.value = addr
        dut.s_axil_wdata.value = to_unsigned(data, 32)
        dut.s_axil_wstrb.value = strb
        dut.s_axil_awvalid.value = 1
        dut.s_axil_wvalid.value = 1
        while True:
            await ReadOnly()
            ready = int(dut.s_axil_awready.value) and int(dut.s_axil_wready.value)
            await RisingEdge(dut.clk)
            await settle()
            if ready:
                break
        handshake = self.edge
        dut.s_axil_awvalid.value = 0
        dut.s_axil_wvalid.value = 0
        while True:
            await ReadOnly()
            if int(dut.s_axil_bvalid.value):
                resp = int(dut.s_axil_bresp.value)
                await RisingEdge(dut.clk)
                await settle()
                return resp, handshake, self.bvalid_edges[-1]
            await RisingEdge(dut.clk)
            await settle()

    async def read(self, addr):
        """One read from the next cycle; returns (data, resp, AR handshake edge)."""
        dut = self.dut
        dut.s_axil_araddr.value = addr
        dut.s_axil_arvalid.value = 1
        while True:
            await ReadOnly()
            ready = int(dut.s_axil_arready.value)
            await RisingEdge(dut.clk)
            await settle()
            if ready:
                break
        handshake = self.edge
        dut.s_axil_arvalid.value = 0
        while True:
            await ReadOnly()
            if int(dut.s_axil_rvalid.value):
                data, resp = int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)
                await RisingEdge(dut.clk)
                await settle()
                return data, resp, handshake
            await RisingEdge(dut.clk)
            await settle()

    async def idle(self, cycles):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
        await settle()

    async def wait_for_edge(self, edge):
        """Return at the drive point after `edge` (already passed: return at once)."""
        while self.edge < edge:
            await RisingEdge(self.dut.clk)
            await settle()


def to_signed_bk(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


async def start_regs(dut):
    inputs = {"s_axil_awvalid": 0, "s_axil_wvalid": 0, "s_axil_arvalid": 0, "s_axil_bready": 1,
              "s_axil_rready": 1, "s_axil_awaddr": 0, "s_axil_awprot": 0, "s_axil_wdata": 0,
              "s_axil_wstrb": 0, "s_axil_araddr": 0, "s_axil_arprot": 0, "bank_busy": 0,
              "eng_sat_s2": 0, "out_sat_s3": 0}
    params = await start_unit(dut, inputs)
    bench = RegsBench(dut, params)
    await bench.idle(3)
    return params, bench


@cocotb.test()
async def test_lat_regs_map_and_errors(dut):
    """Reset values, K field and sign extension, partial strobes, unmapped offsets, STATUS and
    COMMIT writes, the lock while BUSY, reset in operation."""
    params, bench = await start_regs(dut)
    Watchdog(dut.clk, WATCHDOG_CYCLES, "test_lat_regs_map_and_errors")
    rng = rng_for(SEED_MAP)
    shadow = [0] * params.M
    data, resp, _ = await bench.read(REG_STATUS)
    assert (data, resp) == (0, RESP_OKAY), f"STATUS after reset 0x{data:x} resp {resp}"
    for index in range(params.M):
        data, resp, _ = await bench.read(REG_K_BASE + 4 * index)
        assert (data, resp) == (0, RESP_OKAY), f"K[{index + 1}] after reset 0x{data:x}"
    data, resp, _ = await bench.read(REG_COMMIT)
    assert (data, resp) == (0, RESP_OKAY), f"COMMIT reads 0x{data:x} resp {resp}"

    for index in range(params.M):
        value = rng.getrandbits(32)
        before = bench.shadow()
        resp, _, bvalid_edge = await bench.write(REG_K_BASE + 4 * index + rng.randint(0, 3), value)
        assert resp == RESP_OKAY
        shadow[index] = to_signed_bk(value, params.BK)
        if shadow != before:
            assert bench.shadow_changes[-1] == bvalid_edge, (
                f"shadow changed at edge {bench.shadow_changes[-1]}, the write's BVALID edge is {bvalid_edge}")
        assert bench.shadow() == shadow, f"regs_shadow_k {bench.shadow()}, expected {shadow}"
        data, _, _ = await bench.read(REG_K_BASE + 4 * index)
        assert data == k_image(params, shadow[index]), f"K[{index + 1}] reads 0x{data:08x}"
    for strb in range(16):
        index = rng.randrange(params.M)
        value = rng.getrandbits(32)
        resp, _, _ = await bench.write(REG_K_BASE + 4 * index, value, strb)
        assert resp == RESP_OKAY, f"WSTRB 0x{strb:x}: resp {resp}"
        shadow[index] = k_after_write(params, shadow[index], value, strb)
        data, _, _ = await bench.read(REG_K_BASE + 4 * index)
        assert data == k_image(params, shadow[index]), (
            f"K[{index + 1}] after WSTRB 0x{strb:x} data 0x{value:08x}: 0x{data:08x}, "
            f"expected 0x{k_image(params, shadow[index]):08x}")
    assert bench.shadow() == shadow

    changes_before = len(bench.shadow_changes)
    for addr in (0x008, 0x00C, 0x0FC, REG_K_BASE + 4 * params.M, 0x7FC, 0xFFC):
        data, resp, _ = await bench.read(addr)
        assert (data, resp) == (0, RESP_SLVERR), f"read 0x{addr:03x}: 0x{data:x} resp {resp}"
        resp, _, _ = await bench.write(addr, 0xFFFFFFFF)
        assert resp == RESP_SLVERR, f"write 0x{addr:03x}: resp {resp}"
    resp, _, _ = await bench.write(REG_STATUS, 0xFFFFFFFF)
    assert resp == RESP_OKAY, f"STATUS write: resp {resp}, expected OKAY"
    data, _, _ = await bench.read(REG_STATUS)
    assert data == 0, f"STATUS 0x{data:x} after writing ones"
    for data_value, strb in ((0xFFFFFFFE, 0xF), (0xFFFFFFFF, 0xE), (0x1, 0x0)):
        resp, _, _ = await bench.write(REG_COMMIT, data_value, strb)
        assert resp == RESP_OKAY
    await bench.idle(3)
    assert not bench.start_edges, f"COMMIT without START or byte 0 pulsed start at {bench.start_edges}"
    assert len(bench.shadow_changes) == changes_before, "an error or STATUS write changed the shadow"

    # A commit: the pulse in the cycle after the strobe (the BVALID edge), then the lock.
    bench.busy_extra = 40
    resp, handshake, bvalid_edge = await bench.write(REG_COMMIT, 0x1)
    assert resp == RESP_OKAY
    assert bvalid_edge == handshake + 1, f"BVALID at edge {bvalid_edge}, write handshake at {handshake}"
    assert bench.start_edges == [bvalid_edge], (
        f"regs_commit_start high after edges {bench.start_edges}, expected only {bvalid_edge}")
    locked = list(shadow)
    for addr, value, strb in ((REG_K_BASE, 0x55, 0xF), (REG_K_BASE + 4 * (params.M - 1), -1, 0x1),
                              (REG_COMMIT, 1, 0xF), (REG_K_BASE, 0, 0x0)):
        resp, _, _ = await bench.write(addr, value, strb)
        assert resp == RESP_SLVERR, f"write 0x{addr:03x} strb 0x{strb:x} while BUSY: resp {resp}"
    resp, _, _ = await bench.write(REG_STATUS, 0x1)
    assert resp == RESP_OKAY, "STATUS write while BUSY not OKAY"
    data, resp, _ = await bench.read(REG_K_BASE)
    assert resp == RESP_OKAY and data == k_image(params, locked[0]), "read while BUSY"
    data, _, _ = await bench.read(REG_STATUS)
    assert data & STATUS_BUSY, f"STATUS 0x{data:x} while the bank is busy"
    assert bench.shadow() == locked and len(bench.start_edges) == 1
    while bench.busy_left > 0:
        await bench.idle(1)
    data, _, _ = await bench.read(REG_STATUS)
    assert not data & STATUS_BUSY, f"STATUS 0x{data:x} after the bank went idle"
    resp, _, _ = await bench.write(REG_K_BASE, 0x77)
    assert resp == RESP_OKAY
    shadow[0] = to_signed_bk(0x77, params.BK)
    assert bench.shadow() == shadow

    # Reset in operation: the shadow returns to zero.
    await pulse_reset(dut, rng)
    await bench.idle(4)
    assert bench.shadow() == [0] * params.M, "shadow not cleared by reset"
    data, _, _ = await bench.read(REG_K_BASE + 4 * (params.M - 1))
    assert data == 0


@cocotb.test()
async def test_lat_regs_timing(dut):
    """BUSY from the start pulse alone; SAT set in the cycle after a pulse from every source;
    a pulse in the cycle of the clearing write wins; W1C needs byte 0 and bit 2."""
    params, bench = await start_regs(dut)
    Watchdog(dut.clk, WATCHDOG_CYCLES, "test_lat_regs_timing")
    rng = rng_for(SEED_TIMING)
    # A read whose AR handshake is on the BVALID edge of the COMMIT write sees BUSY from the
    # start pulse, with the bank not busy yet; one edge earlier it does not.
    bench.busy_extra = 0
    for offset in (0, -1):
        write_task = cocotb.start_soon(bench.write(REG_COMMIT, 1))
        # The write handshakes on the next edge e0 + 1 and takes effect at e0 + 2.
        target = bench.edge + 2 + offset
        await bench.wait_for_edge(target - 1)
        data, _, ar_edge = await bench.read(REG_STATUS)
        resp, _, bvalid_edge = await write_task
        assert resp == RESP_OKAY
        assert ar_edge == target, f"AR handshake at edge {ar_edge}, intended {target}"
        expected_busy = ar_edge >= bvalid_edge
        assert bool(data & STATUS_BUSY) == expected_busy, (
            f"STATUS read with AR at edge {ar_edge}, COMMIT BVALID at {bvalid_edge}: 0x{data:x}")
        while bench.busy_left > 0 or int(dut.regs_commit_start.value):
            await bench.idle(1)
        await bench.idle(2)

    # SAT: a pulse in cycle p is visible to a read strobed in cycle p+1, not in cycle p.
    for trial in range(6):
        resp, _, _ = await bench.write(REG_STATUS, STATUS_SAT)
        assert resp == RESP_OKAY
        offset = trial % 2                      # 0: AR on edge p, 1: AR on edge p+1
        pulse_cycle = bench.edge + 3
        bench.sat_pulse_cycles = {pulse_cycle}
        await bench.wait_for_edge(pulse_cycle + offset - 1)
        data, _, ar_edge = await bench.read(REG_STATUS)
        assert ar_edge == pulse_cycle + offset
        assert bool(data & STATUS_SAT) == bool(offset), (
            f"trial {trial}: pulse in cycle {pulse_cycle}, AR at edge {ar_edge}: STATUS 0x{data:x}")
        await bench.idle(2)
        data, _, _ = await bench.read(REG_STATUS)
        assert data & STATUS_SAT, f"trial {trial}: SAT not sticky"
    bench.sat_pulse_cycles = set()

    # Writes that must not clear SAT: bit 2 clear, byte 0 not strobed.
    for value, strb in ((0xFFFFFFFB, 0xF), (0xFFFFFFFF, 0xE), (STATUS_SAT, 0x0)):
        resp, _, _ = await bench.write(REG_STATUS, value, strb)
        assert resp == RESP_OKAY
        data, _, _ = await bench.read(REG_STATUS)
        assert data & STATUS_SAT, f"STATUS write 0x{value:x} strb 0x{strb:x} cleared SAT"

    # Clearing write against a pulse: strobe in cycle t (handshake edge t).
    for pulse_offset, survives in ((0, True), (-1, False), (1, True)):
        handshake = bench.edge + 2
        bench.sat_pulse_cycles = {handshake + pulse_offset}
        await bench.wait_for_edge(handshake - 1)
        write_task = cocotb.start_soon(bench.write(REG_STATUS, STATUS_SAT))
        resp, seen_handshake, _ = await write_task
        assert resp == RESP_OKAY and seen_handshake == handshake
        await bench.idle(3)
        bench.sat_pulse_cycles = set()
        data, _, _ = await bench.read(REG_STATUS)
        assert bool(data & STATUS_SAT) == survives, (
            f"pulse in cycle {handshake + pulse_offset}, clearing write strobed in cycle "
            f"{handshake}: STATUS 0x{data:x}, SAT expected {int(survives)}")
        if not survives:
            continue
        resp, _, _ = await bench.write(REG_STATUS, STATUS_SAT)
        data, _, _ = await bench.read(REG_STATUS)
        assert not data & STATUS_SAT, f"SAT not cleared by W1C: 0x{data:x}"
        bench.sat_pulse_cycles = {bench.edge + 2}
        await bench.idle(4)
    # Reset clears SAT.
    data, _, _ = await bench.read(REG_STATUS)
    await pulse_reset(dut, rng)
    await bench.idle(4)
    data, _, _ = await bench.read(REG_STATUS)
    assert data == 0, f"STATUS 0x{data:x} after reset"


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_lat_regs_sim(set_name):
    run_unit("lat_regs", "test_lat_regs", set_name, with_defaults(PARAMETER_SETS[set_name]),
             cells=("dsp_axil_slave",))
