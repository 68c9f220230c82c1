"""Unit test of fir_axil_regs: AXI4-Lite protocol, register map, error responses and the lock.

Expected values come from a register model written from the specification ("Register map",
"Error responses", "Commit check and swap", "Units and their interfaces"). A monitor checks the
AXI4-Lite rules on every edge (VALID held until READY with a stable payload, B only after AW and
W, R only after AR, one write and one read outstanding, RESP only OKAY or SLVERR), that
regs_commit_start pulses for exactly one cycle, and that the shadow changes only inside a write
and never while cc_busy is high. cc_rejected is driven by the test; cc_busy by the test and by an
emulation of the commit check, dsp_commit_check (high from the edge after each commit start
pulse, for a few edges).
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from unitbench import (  # noqa: E402
    hold_reset_from_time_zero, named_rng, run_unit, start_clock, unit_params, watchdog,
    with_defaults,
)
# unitbench has put tests/fir/model on the path.
from fir_model import to_signed, to_unsigned  # noqa: E402

SEED_MAP = 0xA11E0001
SEED_HANDSHAKE = 0xA11E0002
SEED_RANDOM = 0xA11E0003
WATCHDOG_CYCLES = 40000
RANDOM_OPS = 400

OKAY = 0
SLVERR = 2
REG_STATUS = 0x000
REG_COMMIT = 0x004
REG_QOUT = 0x008
REG_COEFF_BASE = 0x400
STATUS_BUSY = 1
STATUS_REJECTED = 2
COMMIT_IDLE_CYCLES = 4
EMULATED_CHECK_CYCLES = 2

PARAMETER_SETS = {
    "defaults": {},
    "n33_l4": {"N": 33, "L": 4},
}


def coeff_addr(index):
    return REG_COEFF_BASE + 4 * index


def merge_bytes(old, new, strb):
    merged = old
    for byte in range(4):
        if strb >> byte & 1:
            mask = 0xFF << (8 * byte)
            merged = (merged & ~mask) | (new & mask)
    return merged


class RegModel:
    """The register map of the specification: the shadow bank and the response rules."""

    def __init__(self, params):
        self.params = params
        self.reset()

    def reset(self):
        self.taps = [0] * self.params.N
        self.qout = self.params.qout_reset

    def decode(self, addr):
        offset = addr & 0xFFC
        if offset == REG_STATUS:
            return "status", None
        if offset == REG_COMMIT:
            return "commit", None
        if offset == REG_QOUT:
            return "qout", None
        if REG_COEFF_BASE <= offset < coeff_addr(self.params.N):
            return "coeff", (offset - REG_COEFF_BASE) // 4
        return "unmapped", None

    def image(self, name, index):
        if name == "qout":
            return self.qout
        if name == "coeff":
            return to_unsigned(self.taps[index], 32)
        return 0

    def read(self, addr, busy, rejected):
        """(data, resp) of a read with STATUS.BUSY = `busy` and REJECTED = `rejected`."""
        name, index = self.decode(addr)
        if name == "unmapped":
            return 0, SLVERR
        if name == "status":
            return (STATUS_BUSY if busy else 0) | (STATUS_REJECTED if rejected else 0), OKAY
        return self.image(name, index), OKAY

    def write(self, addr, data, strb, locked):
        """Apply a write; returns (resp, commit_started)."""
        name, index = self.decode(addr)
        if name in ("unmapped", "status"):
            return SLVERR, False
        if locked:
            return SLVERR, False
        if strb == 0:
            return OKAY, False
        if name == "commit":
            return OKAY, bool(strb & 1 and data & 1)
        merged = merge_bytes(self.image(name, index), data, strb)
        if name == "qout":
            field = merged & ((1 << self.params.qout_width) - 1)
            if field > self.params.BACC - 1:
                return SLVERR, False
            self.qout = field
            return OKAY, False
        self.taps[index] = to_signed(merged, self.params.BCOEFF)
        return OKAY, False


class AxilMonitor:
    """Checks the AXI4-Lite rules and the unit's outputs on every edge; records events."""

    def __init__(self, dut, params):
        self.dut = dut
        self.params = params
        self.cycle = 0
        self.clear()

    def clear(self):
        self.counts = {"aw": 0, "w": 0, "b": 0, "ar": 0, "r": 0}
        self.accept_edges = []
        self.b_edges = []
        self.pulse_edges = []
        self.shadow_changes = 0

    def sample(self):
        dut = self.dut
        names = ["awvalid", "awready", "wvalid", "wready", "bvalid", "bready", "bresp",
                 "arvalid", "arready", "rvalid", "rready", "rdata", "rresp"]
        sample = {name: int(getattr(dut, "s_axil_" + name).value) for name in names}
        sample["start"] = int(dut.regs_commit_start.value)
        sample["taps"] = int(dut.regs_shadow_taps.value)
        sample["qout"] = int(dut.regs_shadow_qout.value)
        sample["busy"] = int(dut.cc_busy.value)
        sample["rst_n"] = int(dut.rst_n.value)
        return sample

    async def run(self):
        previous = None
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            await ReadOnly()
            now = self.sample()
            if not now["rst_n"]:
                assert (now["bvalid"], now["rvalid"], now["start"]) == (0, 0, 0), (
                    f"edge {self.cycle}: bvalid/rvalid/commit start high in reset")
                self.clear()
                previous = None
                continue
            if previous is not None:
                self.check_edge(previous, now)
            previous = now

    def check_edge(self, before, now):
        edge = self.cycle
        where = f"edge {edge}"
        if before["bvalid"] and not before["bready"]:
            assert now["bvalid"], f"{where}: BVALID dropped without BREADY"
            assert now["bresp"] == before["bresp"], f"{where}: BRESP changed while held"
        if before["rvalid"] and not before["rready"]:
            assert now["rvalid"], f"{where}: RVALID dropped without RREADY"
            assert (now["rdata"], now["rresp"]) == (before["rdata"], before["rresp"]), (
                f"{where}: RDATA/RRESP changed while held")
        counts = self.counts
        accepted_before = min(counts["aw"], counts["w"])
        open_before = max(counts["aw"], counts["w"]) > counts["b"]
        aw_hs = before["awvalid"] and before["awready"]
        w_hs = before["wvalid"] and before["wready"]
        counts["aw"] += aw_hs
        counts["w"] += w_hs
        counts["b"] += before["bvalid"] and before["bready"]
        counts["ar"] += before["arvalid"] and before["arready"]
        counts["r"] += before["rvalid"] and before["rready"]
        if min(counts["aw"], counts["w"]) > accepted_before:
            self.accept_edges.append(edge)
        if before["bvalid"] and before["bready"]:
            self.b_edges.append(edge)
        assert counts["aw"] - counts["b"] <= 1 and counts["w"] - counts["b"] <= 1, (
            f"{where}: more than one write outstanding {counts}")
        assert counts["ar"] - counts["r"] <= 1, f"{where}: more than one read outstanding {counts}"
        if now["bvalid"]:
            assert min(counts["aw"], counts["w"]) > counts["b"], f"{where}: BVALID before AW and W"
            assert now["bresp"] in (OKAY, SLVERR), f"{where}: BRESP {now['bresp']}"
        if now["rvalid"]:
            assert counts["ar"] > counts["r"], f"{where}: RVALID before AR"
            assert now["rresp"] in (OKAY, SLVERR), f"{where}: RRESP {now['rresp']}"
        if now["start"]:
            assert not before["start"], f"{where}: regs_commit_start high for more than one cycle"
            assert not before["busy"], f"{where}: regs_commit_start while cc_busy"
            self.pulse_edges.append(edge)
        if (now["taps"], now["qout"]) != (before["taps"], before["qout"]):
            self.shadow_changes += 1
            assert open_before or aw_hs or w_hs, f"{where}: shadow changed outside a write"
            assert not before["busy"], f"{where}: shadow changed while cc_busy"


class HandMaster:
    """Hand-driven AXI4-Lite sequences: VALIDs never wait for READY, delays per channel."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng

    def idle(self):
        dut = self.dut
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            getattr(dut, "s_axil_" + name).value = 0

    async def writes(self, txns):
        """Write transactions; txn keys addr, data, strb and optional aw_delay, w_delay (cycles
        after the previous transaction's handshake on that channel) and b_delay (cycles BREADY
        stays low after BVALID; -1 keeps BREADY high). Call between edges; returns the BRESPs."""
        dut = self.dut
        count = len(txns)
        aw_index = w_index = b_index = 0
        aw_start = txns[0].get("aw_delay", 0)
        w_start = txns[0].get("w_delay", 0)
        b_seen = None
        cycle = 0
        responses = []
        while b_index < count:
            aw_valid = aw_index < count and cycle >= aw_start
            w_valid = w_index < count and cycle >= w_start
            if aw_valid:
                dut.s_axil_awaddr.value = txns[aw_index]["addr"]
                dut.s_axil_awprot.value = txns[aw_index].setdefault("prot", self.rng.randrange(8))
            if w_valid:
                dut.s_axil_wdata.value = txns[w_index]["data"]
                dut.s_axil_wstrb.value = txns[w_index]["strb"]
            dut.s_axil_awvalid.value = int(aw_valid)
            dut.s_axil_wvalid.value = int(w_valid)
            b_delay = txns[b_index].get("b_delay", -1)
            b_ready = b_delay < 0 or (b_seen is not None and cycle - b_seen >= b_delay)
            dut.s_axil_bready.value = int(b_ready)
            await ReadOnly()
            aw_hs = aw_valid and int(dut.s_axil_awready.value)
            w_hs = w_valid and int(dut.s_axil_wready.value)
            b_valid = int(dut.s_axil_bvalid.value)
            b_resp = int(dut.s_axil_bresp.value)
            if b_valid and b_seen is None:
                b_seen = cycle
            await RisingEdge(dut.clk)
            cycle += 1
            if aw_hs:
                aw_index += 1
                if aw_index < count:
                    aw_start = cycle + txns[aw_index].get("aw_delay", 0)
            if w_hs:
                w_index += 1
                if w_index < count:
                    w_start = cycle + txns[w_index].get("w_delay", 0)
            if b_valid and b_ready:
                responses.append(b_resp)
                b_index += 1
                b_seen = None
        self.idle()
        return responses

    async def write_and_hold(self, addr, data, strb, hold_cycles):
        """Offer one write with BREADY low; return once BVALID has been held `hold_cycles`."""
        dut = self.dut
        aw_pending = w_pending = True
        held = 0
        dut.s_axil_awaddr.value = addr
        dut.s_axil_wdata.value = data
        dut.s_axil_wstrb.value = strb
        dut.s_axil_bready.value = 0
        while held < hold_cycles:
            dut.s_axil_awvalid.value = int(aw_pending)
            dut.s_axil_wvalid.value = int(w_pending)
            await ReadOnly()
            aw_hs = aw_pending and int(dut.s_axil_awready.value)
            w_hs = w_pending and int(dut.s_axil_wready.value)
            held += int(dut.s_axil_bvalid.value)
            await RisingEdge(dut.clk)
            aw_pending = aw_pending and not aw_hs
            w_pending = w_pending and not w_hs
        self.idle()

    async def read_and_hold(self, addr, hold_cycles):
        """Offer one read with RREADY low; return once RVALID has been held `hold_cycles`."""
        dut = self.dut
        ar_pending = True
        held = 0
        dut.s_axil_araddr.value = addr
        dut.s_axil_rready.value = 0
        while held < hold_cycles:
            dut.s_axil_arvalid.value = int(ar_pending)
            await ReadOnly()
            ar_hs = ar_pending and int(dut.s_axil_arready.value)
            held += int(dut.s_axil_rvalid.value)
            await RisingEdge(dut.clk)
            ar_pending = ar_pending and not ar_hs
        self.idle()

    async def reads(self, txns):
        """Read transactions; txn keys addr and optional ar_delay, r_delay (as for writes).
        Call between edges; returns a list of (rdata, rresp)."""
        dut = self.dut
        count = len(txns)
        ar_index = r_index = 0
        ar_start = txns[0].get("ar_delay", 0)
        r_seen = None
        cycle = 0
        results = []
        while r_index < count:
            ar_valid = ar_index < count and cycle >= ar_start
            if ar_valid:
                dut.s_axil_araddr.value = txns[ar_index]["addr"]
                dut.s_axil_arprot.value = txns[ar_index].setdefault("prot", self.rng.randrange(8))
            dut.s_axil_arvalid.value = int(ar_valid)
            r_delay = txns[r_index].get("r_delay", -1)
            r_ready = r_delay < 0 or (r_seen is not None and cycle - r_seen >= r_delay)
            dut.s_axil_rready.value = int(r_ready)
            await ReadOnly()
            ar_hs = ar_valid and int(dut.s_axil_arready.value)
            r_valid = int(dut.s_axil_rvalid.value)
            r_result = (int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value))
            if r_valid and r_seen is None:
                r_seen = cycle
            await RisingEdge(dut.clk)
            cycle += 1
            if ar_hs:
                ar_index += 1
                if ar_index < count:
                    ar_start = cycle + txns[ar_index].get("ar_delay", 0)
            if r_valid and r_ready:
                results.append(r_result)
                r_index += 1
                r_seen = None
        self.idle()
        return results


class RegsBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.model = RegModel(params)
        self.monitor = AxilMonitor(dut, params)
        self.hand = HandMaster(dut, rng)
        self.busy = 0
        self.rejected = 0
        self.expected_pulses = 0
        self.monitor_running = False
        self.check_cycles = EMULATED_CHECK_CYCLES

    async def drive_cc_busy(self):
        """cc_busy as the commit check (dsp_commit_check) drives it, high from the edge after each
        commit start pulse for `check_cycles` edges (0: off), ORed with the level the test sets."""
        dut = self.dut
        countdown = 0
        pulse_seen = False
        while True:
            await RisingEdge(dut.clk)
            if pulse_seen:
                countdown = self.check_cycles
            elif countdown:
                countdown -= 1
            dut.cc_busy.value = int(self.busy or countdown > 0)
            await ReadOnly()
            pulse_seen = bool(int(dut.regs_commit_start.value))
            if not int(dut.rst_n.value):
                countdown = 0
                pulse_seen = False

    def shadow_ports(self):
        p = self.params
        raw = int(self.dut.regs_shadow_taps.value)
        taps = [to_signed(raw >> (i * p.BCOEFF), p.BCOEFF) for i in range(p.N)]
        return taps, int(self.dut.regs_shadow_qout.value)

    async def check_shadow(self, what):
        """At a quiet point: shadow ports equal the model, pulse count as expected."""
        await ReadOnly()
        taps, qout = self.shadow_ports()
        assert taps == self.model.taps, f"{what}: shadow taps {taps} expected {self.model.taps}"
        assert qout == self.model.qout, f"{what}: shadow Qout {qout} expected {self.model.qout}"
        pulses = len(self.monitor.pulse_edges)
        assert pulses == self.expected_pulses, (
            f"{what}: {pulses} commit start pulses, expected {self.expected_pulses}")
        await RisingEdge(self.dut.clk)

    async def set_status_inputs(self, busy, rejected):
        self.busy, self.rejected = int(busy), int(rejected)
        self.dut.cc_busy.value = self.busy
        self.dut.cc_rejected.value = self.rejected
        await RisingEdge(self.dut.clk)

    def expect_write(self, addr, data, strb):
        resp, started = self.model.write(addr, data, strb, self.busy)
        self.expected_pulses += int(started)
        return resp, started

    async def hand_write(self, addr, data, strb, what, **delays):
        expected, started = self.expect_write(addr, data, strb)
        txn = {"addr": addr, "data": data, "strb": strb}
        txn.update(delays)
        (resp,) = await self.hand.writes([txn])
        assert resp == expected, (
            f"{what}: write {addr:#05x} data {data:#010x} strb {strb:#x}: BRESP {resp}, expected {expected}")
        if started:
            for _ in range(COMMIT_IDLE_CYCLES):
                await RisingEdge(self.dut.clk)
        await self.check_shadow(what)

    async def hand_read(self, addr, what, **delays):
        expected = self.model.read(addr, self.busy, self.rejected)
        txn = {"addr": addr}
        txn.update(delays)
        ((data, resp),) = await self.hand.reads([txn])
        assert (data, resp) == expected, (
            f"{what}: read {addr:#05x}: data {data:#010x} resp {resp}, expected "
            f"data {expected[0]:#010x} resp {expected[1]}")
        return data

    async def reset(self, cycles, check_now=True):
        """Assert rst_n between edges; the outputs and the shadow clear without an edge."""
        dut = self.dut
        await Timer(2, unit="ns")
        dut.rst_n.value = 0
        self.model.reset()
        await ReadOnly()
        if check_now:
            taps, qout = self.shadow_ports()
            assert taps == self.model.taps and qout == self.model.qout, (
                f"asynchronous reset: shadow taps {taps} Qout {qout}")
            assert int(dut.s_axil_bvalid.value) == 0 and int(dut.s_axil_rvalid.value) == 0, (
                "asynchronous reset: BVALID/RVALID not cleared")
            assert int(dut.regs_commit_start.value) == 0, "asynchronous reset: commit start high"
        if not self.monitor_running:
            cocotb.start_soon(self.monitor.run())
            cocotb.start_soon(self.drive_cc_busy())
            self.monitor_running = True
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        self.hand.idle()
        self.expected_pulses = 0
        await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)


async def start_regs(dut, seed, with_master):
    hold_reset_from_time_zero(dut)
    params = unit_params()
    rng = named_rng(seed)
    bench = RegsBench(dut, params, rng)
    dut.cc_busy.value = 0
    dut.cc_rejected.value = 0
    master = None
    if with_master:
        master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                               reset_active_level=False)
    else:
        bench.hand.idle()
        dut.s_axil_awaddr.value = rng.randrange(1 << 12)
        dut.s_axil_wdata.value = rng.randrange(1 << 32)
        dut.s_axil_wstrb.value = rng.randrange(16)
        dut.s_axil_araddr.value = rng.randrange(1 << 12)
        dut.s_axil_awprot.value = 0
        dut.s_axil_arprot.value = 0
    start_clock(dut.clk, start_high=False)
    await RisingEdge(dut.clk)
    await bench.reset(3, check_now=True)
    return params, rng, bench, master


async def master_write(bench, master, addr, data, strb_bytes=None, what=""):
    """Write through AxiLiteMaster; `strb_bytes` (first byte, count) selects a partial write."""
    first, length = strb_bytes if strb_bytes else (0, 4)
    strb = ((1 << length) - 1) << first
    expected, started = bench.expect_write(addr, data, strb)
    payload = (data >> (8 * first)).to_bytes(4, "little")[:length]
    result = await master.write((addr & 0xFFC) + first, payload)
    assert int(result.resp) == expected, (
        f"{what}: write {addr:#05x} data {data:#010x} strb {strb:#x}: BRESP {int(result.resp)}, "
        f"expected {expected}")
    if started:
        for _ in range(COMMIT_IDLE_CYCLES):
            await RisingEdge(bench.dut.clk)


async def master_read(bench, master, addr, what=""):
    expected = bench.model.read(addr, bench.busy, bench.rejected)
    result = await master.read(addr & 0xFFC, 4)
    data = int.from_bytes(result.data, "little")
    assert (data, int(result.resp)) == expected, (
        f"{what}: read {addr:#05x}: data {data:#010x} resp {int(result.resp)}, expected "
        f"data {expected[0]:#010x} resp {expected[1]}")
    return data


def unmapped_offsets(params, rng):
    top = coeff_addr(params.N)
    offsets = [0x00C, 0x010, 0x3FC, top, top + 4, 0xFFC]
    offsets += [rng.randrange(0x00C, 0x400) & 0xFFC for _ in range(3)]
    if top < 0x1000:
        offsets += [rng.randrange(top, 0x1000) & 0xFFC for _ in range(3)]
    return [offset for offset in offsets if offset < 0x1000]


@cocotb.test()
async def test_fir_axil_regs_map(dut):
    """Reset values, sign extension, QOUT range, unmapped and STATUS errors, the lock, reset."""
    params, rng, bench, master = await start_regs(dut, SEED_MAP, with_master=True)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, "test_fir_axil_regs_map"))
    p = params
    top = 1 << (p.BCOEFF - 1)

    # Reset values through the bus and at the ports.
    await bench.check_shadow("after reset")
    await master_read(bench, master, REG_STATUS, "reset STATUS")
    await master_read(bench, master, REG_COMMIT, "reset COMMIT")
    qout = await master_read(bench, master, REG_QOUT, "reset QOUT")
    assert qout == p.qout_reset
    for index in range(p.N):
        await master_read(bench, master, coeff_addr(index), f"reset COEFF[{index}]")

    # COEFF: the field is BCOEFF bits, reads sign-extended, upper written bits ignored.
    for index, value in enumerate([-top, top - 1, -1, 1, 0, 0x5A5A5A5A, 0xFFFF0000 | (top - 1)]):
        tap = index % p.N
        await master_write(bench, master, coeff_addr(tap), to_unsigned(value, 32), what="COEFF")
        data = await master_read(bench, master, coeff_addr(tap), "COEFF read-back")
        assert to_signed(data, 32) == to_signed(value, p.BCOEFF), "COEFF read-back not sign-extended"
    for index in range(p.N):
        await master_write(bench, master, coeff_addr(index), rng.randrange(1 << 32), what="COEFF fill")
    await bench.check_shadow("COEFF fill")
    for index in range(p.N):
        await master_read(bench, master, coeff_addr(index), f"COEFF[{index}]")

    # QOUT: 0 .. BACC-1 accepted, above that SLVERR and unchanged; unused bits ignored.
    field_max = (1 << p.qout_width) - 1
    for value in [0, p.BACC - 1, p.BACC, field_max, 1, p.BACC + 1, 0xFFFFFF00 | 3,
                  0xFFFFFF00 | field_max, p.qout_reset]:
        await master_write(bench, master, REG_QOUT, value, what=f"QOUT {value:#x}")
        await master_read(bench, master, REG_QOUT, "QOUT read-back")
    await bench.check_shadow("QOUT")

    # Unmapped offsets: SLVERR, read data 0, nothing changes. STATUS writes: SLVERR.
    for offset in unmapped_offsets(p, rng):
        await master_write(bench, master, offset, rng.randrange(1 << 32), what="unmapped write")
        await master_read(bench, master, offset, "unmapped read")
    for value in (0xFFFFFFFF, 0, 1, 2):
        await master_write(bench, master, REG_STATUS, value, what="STATUS write")
    await master_write(bench, master, REG_COMMIT, 0xFFFFFFFE, what="COMMIT without START")
    await bench.check_shadow("errors")

    # STATUS reflects cc_busy and cc_rejected.
    for busy, rejected in ((0, 1), (1, 0), (1, 1), (0, 0)):
        await bench.set_status_inputs(busy, rejected)
        await master_read(bench, master, REG_STATUS, f"STATUS busy={busy} rejected={rejected}")

    # Lock while cc_busy: COEFF, QOUT, COMMIT writes get SLVERR and change nothing; reads work.
    await bench.set_status_inputs(1, rng.randrange(2))
    for index in rng.sample(range(p.N), min(p.N, 6)):
        await master_write(bench, master, coeff_addr(index), rng.randrange(1 << 32), what="locked COEFF")
    await master_write(bench, master, REG_QOUT, 1, what="locked QOUT")
    await master_write(bench, master, REG_COMMIT, 1, what="locked COMMIT")
    await master_write(bench, master, coeff_addr(0), 0x7, strb_bytes=(0, 1), what="locked partial")
    await master_read(bench, master, REG_STATUS, "locked STATUS")
    await master_read(bench, master, REG_QOUT, "locked QOUT read")
    for index in range(p.N):
        await master_read(bench, master, coeff_addr(index), "locked COEFF read")
    await bench.check_shadow("locked")
    await bench.set_status_inputs(0, 0)
    await master_write(bench, master, coeff_addr(p.N - 1), 0x123, what="unlocked COEFF")
    await master_write(bench, master, REG_COMMIT, 1, what="COMMIT")
    await bench.check_shadow("unlocked")

    # Reset in the middle of traffic: a write in flight, then everything back to reset values.
    for index in range(p.N):
        await master_write(bench, master, coeff_addr(index), rng.randrange(1 << 32), what="refill")
    await master_write(bench, master, REG_QOUT, 2, what="QOUT before reset")
    in_flight = cocotb.start_soon(master.write(coeff_addr(1), b"\x11\x22\x33\x44"))
    await RisingEdge(dut.clk)
    await bench.reset(3)
    await in_flight
    await bench.check_shadow("after reset in operation")
    await master_read(bench, master, REG_QOUT, "QOUT after reset")
    for index in range(p.N):
        await master_read(bench, master, coeff_addr(index), "COEFF after reset")
    await master_read(bench, master, REG_STATUS, "STATUS after reset")


@cocotb.test()
async def test_fir_axil_regs_handshakes(dut):
    """Channel orders, BREADY/RREADY low, one outstanding, WSTRB, commit pulse and BUSY timing."""
    params, rng, bench, _ = await start_regs(dut, SEED_HANDSHAKE, with_master=False)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, "test_fir_axil_regs_handshakes"))
    p = params
    monitor = bench.monitor

    # AW before W, W before AW, both together; BREADY and RREADY held low for a while.
    for aw_delay, w_delay in ((0, 0), (0, 1), (0, 3), (1, 0), (3, 0), (2, 2)):
        for b_delay in (-1, 0, 3):
            index = rng.randrange(p.N)
            await bench.hand_write(coeff_addr(index) | rng.randrange(4), rng.randrange(1 << 32), 0xF,
                                   f"order aw+{aw_delay} w+{w_delay} bready+{b_delay}",
                                   aw_delay=aw_delay, w_delay=w_delay, b_delay=b_delay)
            await bench.hand_read(coeff_addr(index) | rng.randrange(4), "read-back",
                                  ar_delay=rng.randrange(3), r_delay=rng.choice([-1, 0, 4]))
    await bench.hand_read(REG_QOUT, "QOUT with RREADY low", r_delay=6)
    await bench.hand_read(0x00C, "unmapped with RREADY low", r_delay=5)
    await bench.hand_write(0x00C, 0x1234, 0xF, "unmapped with BREADY low", b_delay=5)

    # One write outstanding: the next AW and W are offered while the response is held.
    txns = []
    for _ in range(4):
        addr = coeff_addr(rng.randrange(p.N))
        txns.append({"addr": addr, "data": rng.randrange(1 << 32), "strb": 0xF,
                     "aw_delay": 0, "w_delay": rng.randrange(2), "b_delay": rng.choice([2, 5])})
    expected = [bench.expect_write(t["addr"], t["data"], t["strb"])[0] for t in txns]
    responses = await bench.hand.writes(txns)
    assert responses == expected, f"overlapped writes: BRESP {responses}, expected {expected}"
    await bench.check_shadow("overlapped writes")
    reads = [{"addr": coeff_addr(rng.randrange(p.N)), "ar_delay": 0, "r_delay": rng.choice([1, 4])}
             for _ in range(4)]
    results = await bench.hand.reads(reads)
    for txn, result in zip(reads, results):
        assert result == bench.model.read(txn["addr"], 0, 0), f"overlapped reads: {result}"

    # WSTRB byte by byte on COEFF, QOUT and COMMIT; WSTRB = 0 is OKAY and changes nothing.
    for strb in range(16):
        tap = rng.randrange(p.N)
        await bench.hand_write(coeff_addr(tap), to_unsigned(-1, 32), 0xF, "COEFF preset")
        await bench.hand_write(coeff_addr(tap), rng.randrange(1 << 32), strb, f"COEFF strb {strb:#x}")
        await bench.hand_read(coeff_addr(tap), f"COEFF strb {strb:#x} read-back")
        await bench.hand_write(REG_QOUT, p.qout_reset, 0xF, "QOUT preset")
        for value in (rng.randrange(p.BACC), p.BACC + rng.randrange((1 << p.qout_width) - p.BACC)):
            await bench.hand_write(REG_QOUT, (rng.randrange(1 << 24) << 8) | value, strb,
                                   f"QOUT {value} strb {strb:#x}")
        await bench.hand_read(REG_QOUT, f"QOUT strb {strb:#x} read-back")
        await bench.hand_write(REG_COMMIT, rng.randrange(1 << 32) | 1, strb, f"COMMIT strb {strb:#x}")
        await bench.hand_write(REG_COMMIT, rng.randrange(1 << 32) & ~1, strb, f"COMMIT bit0=0 strb {strb:#x}")

    # Commit pulse timing: one cycle, on the edge after the edge that accepts the write.
    for aw_delay, w_delay in ((0, 0), (2, 0), (0, 2)):
        await bench.hand_write(REG_COMMIT | rng.randrange(4), 1, 0x1, "COMMIT timing",
                               aw_delay=aw_delay, w_delay=w_delay)
        accept, pulse = monitor.accept_edges[-1], monitor.pulse_edges[-1]
        dut._log.info("COMMIT accepted on edge %d, B handshake on edge %d, pulse rose on edge %d",
                      accept, monitor.b_edges[-1], pulse)
        assert pulse == accept + 1, (
            f"regs_commit_start rose on edge {pulse}; expected the edge after the accepting edge "
            f"{accept}, i.e. {accept + 1}")

    # With cc_busy driven as the commit check does (from the edge after the pulse), the shadow is
    # locked from the COMMIT write on: the next write, right after the response, gets SLVERR.
    bench.check_cycles = 12
    bench.expect_write(REG_COMMIT, 1, 0xF)
    (resp,) = await bench.hand.writes([{"addr": REG_COMMIT, "data": 1, "strb": 0xF}])
    assert resp == OKAY
    ((status, _),) = await bench.hand.reads([{"addr": REG_STATUS}])
    assert status & STATUS_BUSY, (
        f"STATUS read in the cycle after the COMMIT response, commit check emulated: {status:#x}")
    (resp,) = await bench.hand.writes([{"addr": coeff_addr(0), "data": 0x55, "strb": 0xF}])
    assert resp == SLVERR, f"COEFF write right after a COMMIT response: BRESP {resp}, expected SLVERR"
    ((status, _),) = await bench.hand.reads([{"addr": REG_STATUS}])
    assert status & STATUS_BUSY, f"STATUS during the emulated check: {status:#x}"
    (resp,) = await bench.hand.writes([{"addr": REG_QOUT, "data": 1, "strb": 0xF}])
    assert resp == SLVERR, f"QOUT write during the emulated check: BRESP {resp}"
    for _ in range(bench.check_cycles + 2):
        await RisingEdge(dut.clk)
    bench.check_cycles = EMULATED_CHECK_CYCLES
    await bench.check_shadow("emulated commit check")

    # Reset with a response held (BREADY low) and with read data held (RREADY low).
    await bench.hand.write_and_hold(coeff_addr(2), 0x3, 0xF, hold_cycles=3)
    await bench.reset(2)
    await bench.check_shadow("reset with BVALID held")
    await bench.hand_write(coeff_addr(3), 0x7, 0xF, "write before read reset")
    await bench.hand.read_and_hold(coeff_addr(3), hold_cycles=3)
    await bench.reset(2)
    await bench.check_shadow("reset with RVALID held")
    await bench.hand_read(coeff_addr(3), "after reset")


@cocotb.test()
async def test_fir_axil_regs_random(dut):
    """Random register traffic through AxiLiteMaster against the model, a reset in the middle."""
    params, rng, bench, master = await start_regs(dut, SEED_RANDOM, with_master=True)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, "test_fir_axil_regs_random"))
    p = params
    for op_index in range(RANDOM_OPS):
        if op_index == RANDOM_OPS // 2:
            await bench.reset(rng.randint(1, 4))
            await bench.set_status_inputs(0, 0)
        choice = rng.random()
        tap = rng.randrange(p.N)
        what = f"op {op_index}"
        if choice < 0.30:
            await master_write(bench, master, coeff_addr(tap), rng.randrange(1 << 32), what=what)
        elif choice < 0.42:
            first = rng.randrange(4)
            length = rng.randint(1, 4 - first)
            await master_write(bench, master, coeff_addr(tap), rng.randrange(1 << 32),
                               strb_bytes=(first, length), what=what)
        elif choice < 0.52:
            value = rng.randrange(1 << p.qout_width)
            if rng.random() < 0.3:
                value |= rng.randrange(1 << 24) << 8
            strb_bytes = (0, 4) if rng.random() < 0.7 else (0, 1)
            await master_write(bench, master, REG_QOUT, value, strb_bytes=strb_bytes, what=what)
        elif choice < 0.78:
            addr = rng.choice([REG_STATUS, REG_COMMIT, REG_QOUT, coeff_addr(tap), coeff_addr(tap),
                               rng.choice(unmapped_offsets(p, rng))])
            await master_read(bench, master, addr, what)
        elif choice < 0.83:
            addr = rng.choice([REG_STATUS, rng.choice(unmapped_offsets(p, rng))])
            await master_write(bench, master, addr, rng.randrange(1 << 32), what=what)
        elif choice < 0.90:
            strb_bytes = rng.choice([(0, 4), (0, 1), (1, 1), (1, 3)])
            data = rng.randrange(1 << 32) | (1 if rng.random() < 0.7 else 0)
            await master_write(bench, master, REG_COMMIT, data, strb_bytes=strb_bytes, what=what)
        else:
            await bench.set_status_inputs(rng.random() < 0.25, rng.random() < 0.5)
        if op_index % 25 == 0:
            await bench.check_shadow(what)
    await bench.set_status_inputs(0, 0)
    await bench.check_shadow("end of random traffic")
    dut._log.info("%d commit start pulses, %d shadow changes", bench.expected_pulses,
                  bench.monitor.shadow_changes)


@cocotb.test()
async def test_fir_axil_regs_status_busy_sources(dut):
    """STATUS.BUSY is cc_busy | regs_commit_start, nothing more (spec, fir_axil_regs).

    With cc_busy held low, BUSY can only come from the one-cycle start pulse, which has
    ended before any read issued after the COMMIT response captures its data; the read
    therefore sees BUSY = 0. At system level the commit check raises cc_busy on the edge
    after the pulse, which the emulated-commit-check tests and the top-level tests cover.
    """
    params, rng, bench, _ = await start_regs(dut, SEED_HANDSHAKE, with_master=False)
    cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, "test_fir_axil_regs_status_busy_sources"))
    monitor = bench.monitor
    # The commit check is not emulated: cc_busy stays low.
    bench.check_cycles = 0
    for aw_delay, w_delay in ((0, 0), (1, 0), (0, 1)):
        bench.expect_write(REG_COMMIT, 1, 0xF)
        (resp,) = await bench.hand.writes([{"addr": REG_COMMIT, "data": 1, "strb": 0xF,
                                            "aw_delay": aw_delay, "w_delay": w_delay}])
        assert resp == OKAY
        assert monitor.pulse_edges, "no commit start pulse after an accepted COMMIT write"
        ((status, status_resp),) = await bench.hand.reads([{"addr": REG_STATUS}])
        dut._log.info("COMMIT accepted on edge %d, pulse on edge %d, B handshake on edge %d; "
                      "STATUS read right after: %#x", monitor.accept_edges[-1], monitor.pulse_edges[-1],
                      monitor.b_edges[-1], status)
        assert status_resp == OKAY and not status & STATUS_BUSY, (
            f"STATUS read after the COMMIT response with cc_busy low: BUSY=1 (data {status:#x}); "
            f"the pulse (edge {monitor.pulse_edges[-1]}) has ended, so BUSY must be 0")
        for _ in range(COMMIT_IDLE_CYCLES):
            await RisingEdge(dut.clk)
        await bench.check_shadow("STATUS after COMMIT")


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_fir_axil_regs_sim(set_name):
    run_unit(["fir_axil_regs"], "fir_axil_regs", "test_fir_axil_regs", "ut2_fir_axil_regs", set_name,
             with_defaults(PARAMETER_SETS[set_name]))
