"""Unit test of hbd_regs (with dsp_axil_slave) against a register model written from the
specification ("Register map", "Error responses", "Shadow lock", "Units and their interfaces").

A scoreboard watches the AXI4-Lite channels edge by edge. Each write executes on the edge at
which BVALID rises (the edge after the later of its AW and W handshakes, the slave idle), with
BUSY = cc_busy | regs_commit_start of the cycle that edge ends; its response, the shadow outputs
after it and the one-cycle regs_commit_start pulse (rising on that same edge) come from the model.
Each read is answered from the state of the cycle after its AR handshake (RVALID on the next
edge). SAT sets on an edge with fa_res_valid && fa_res_sat && ctl_advance, clears on a STATUS
write with byte 0 strobed and bit 2 set, and a saturation on the clearing edge wins.

cc_busy and cc_rejected come from an emulation of the commit check: BUSY from the edge after the
start pulse for K + 2 cycles (a rejection, REJECTED = 1 as BUSY falls) or longer (an accepted set
waiting for its swap, REJECTED = 0 as BUSY falls), ORed with a level the test may force.
Transactions go through cocotbext-axi's AxiLiteMaster; writes with strobe patterns the master
cannot form (WSTRB = 0, non-contiguous bytes) and W before AW go through its channel drivers.
"""

import logging
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from cocotbext.axi.axil_channels import AxiLiteAWTransaction, AxiLiteWTransaction

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from hbdunit import (  # noqa: E402
    DRIVE_DELAY_PS, Watchdog, power_up, run_unit, set_rng, to_signed, to_unsigned,
    unit_params, unpack,
)

SEED_MAP = 0x4E650001
SEED_LOCK = 0x4E650002
SEED_SAT = 0x4E650003
SEED_COMMIT = 0x4E650004
SEED_RANDOM = 0x4E650005
WATCHDOG_CYCLES = 80000

OKAY = 0
SLVERR = 2
REG_STATUS = 0x000
REG_COMMIT = 0x004
REG_QOUT = 0x008
REG_COEFF_BASE = 0x400
STATUS_BUSY = 1 << 0
STATUS_REJECTED = 1 << 1
STATUS_SAT = 1 << 2
COMMIT_START = 1 << 0

PARAMETER_SETS = {
    # K = 6 taps of 18 bits (three bytes, the top one partial); QW = 6, so QOUT 40..63 is out of
    # range; Qout reset 17.
    "defaults": {},
}


def coeff_addr(index):
    return REG_COEFF_BASE + 4 * index


def merge_bytes(old, new, strb):
    merged = old
    for byte in range(4):
        if strb >> byte & 1:
            mask = 0xFF << (8 * byte)
            merged = (merged & ~mask) | (new & mask)
    return merged & 0xFFFFFFFF


class RegModel:
    """The register map: the shadow bank and the response rules of "Error responses"."""

    def __init__(self, params):
        self.params = params
        self.reset()

    def reset(self):
        self.taps = [0] * self.params.K
        self.qout = self.params.QOUT_RST

    def snapshot(self):
        return tuple(self.taps), self.qout

    def decode(self, addr):
        offset = addr & 0xFFC
        if offset == REG_STATUS:
            return "status", None
        if offset == REG_COMMIT:
            return "commit", None
        if offset == REG_QOUT:
            return "qout", None
        if REG_COEFF_BASE <= offset < coeff_addr(self.params.K):
            return "coeff", (offset - REG_COEFF_BASE) // 4
        return "unmapped", None

    def read(self, addr, state):
        """(data, resp) of a read answered in a cycle with `state` (see RegsBench.log_state)."""
        name, index = self.decode(addr)
        taps, qout = state["shadow"]
        if name == "unmapped":
            return 0, SLVERR
        if name == "status":
            data = ((STATUS_BUSY if state["busy"] or state["start"] else 0)
                    | (STATUS_REJECTED if state["rejected"] else 0)
                    | (STATUS_SAT if state["sat"] else 0))
            return data, OKAY
        if name == "commit":
            return 0, OKAY
        if name == "qout":
            return qout, OKAY
        return to_unsigned(taps[index], 32), OKAY

    def write(self, addr, data, strb, busy):
        """Apply a write; returns (resp, commit started, SAT clear requested)."""
        p = self.params
        name, index = self.decode(addr)
        if name == "unmapped":
            return SLVERR, False, False
        if name == "status":
            return OKAY, False, bool(strb & 1 and data & STATUS_SAT)
        if busy:
            return SLVERR, False, False
        if name == "commit":
            return OKAY, bool(strb & 1 and data & COMMIT_START), False
        if name == "qout":
            field = merge_bytes(self.qout, data, strb) & ((1 << p.QW) - 1)
            if field > p.BACC - 1:
                return SLVERR, False, False
            self.qout = field
            return OKAY, False, False
        merged = merge_bytes(to_unsigned(self.taps[index], 32), data, strb)
        self.taps[index] = to_signed(merged, p.BCOEFF)
        return OKAY, False, False


class RegsBench:
    """Drives the commit-check and saturation inputs and scoreboards every AXI4-Lite access."""

    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.model = RegModel(params)
        self.edge = 0
        self.state_log = {}       # edge -> state of the cycle after it
        self.expected_start = set()
        self.start_edges = []
        self.bvalid_edges = []
        self.aw, self.w, self.ar = [], [], []
        self.bvalid_before = 0
        self.rvalid_before = 0
        self.sat = False
        self.cover = {}
        # commit-check emulation
        self.force_busy = 0
        self.busy_left = 0
        self.verdict = None
        self.rejected = 0
        self.reject_prob = 0.4
        # saturation events: "off", "random", "always", "combos"
        self.event_mode = "off"
        self.event_prob = 0.0
        self.driven_event = False
        self.writes_checked = 0
        self.reads_checked = 0
        self.slverr_writes = 0
        self.locked_writes = 0
        self.commits = 0
        logging.getLogger(f"cocotb.{dut._name}.s_axil").setLevel(logging.WARNING)
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                                    reset_active_level=False)

    def hit(self, point):
        self.cover[point] = self.cover.get(point, 0) + 1

    def require(self, points):
        missing = [point for point in points if not self.cover.get(point)]
        assert not missing, f"cover points not hit: {missing}; hit {self.cover}"

    def reset_model(self):
        self.model.reset()
        self.sat = False
        self.busy_left = 0
        self.verdict = None
        self.rejected = 0
        self.aw, self.w, self.ar = [], [], []
        self.expected_start = set()
        self.bvalid_before = 0
        self.rvalid_before = 0

    def sample(self):
        dut = self.dut

        def hs(valid, ready):
            return int(getattr(dut, valid).value) and int(getattr(dut, ready).value)

        return {
            "aw": int(dut.s_axil_awaddr.value) if hs("s_axil_awvalid", "s_axil_awready") else None,
            "w": (int(dut.s_axil_wdata.value), int(dut.s_axil_wstrb.value))
            if hs("s_axil_wvalid", "s_axil_wready") else None,
            "ar": int(dut.s_axil_araddr.value) if hs("s_axil_arvalid", "s_axil_arready") else None,
            "bvalid": int(dut.s_axil_bvalid.value), "bresp": int(dut.s_axil_bresp.value),
            "rvalid": int(dut.s_axil_rvalid.value), "rdata": int(dut.s_axil_rdata.value),
            "rresp": int(dut.s_axil_rresp.value), "start": int(dut.regs_commit_start.value),
        }

    async def run(self):
        """Per edge: the handshakes of the cycle that ended take effect, the write that executed
        on the edge is scored, SAT moves, the outputs are checked; then the next cycle's inputs
        are driven and its state logged."""
        dut = self.dut
        pending = None
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            edge = self.edge
            event = self.driven_event
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.reset_model()
                pending = None
                now = self.sample()
                assert (now["bvalid"], now["rvalid"], now["start"]) == (0, 0, 0), (
                    f"edge {edge}: BVALID, RVALID or commit start high in reset")
                self.check_shadow(edge)
                await Timer(DRIVE_DELAY_PS, unit="ps")
                self.drive_inputs(0, in_reset=True)
                self.log_state(edge, 0)
                continue
            if pending is not None:
                if pending["aw"] is not None:
                    self.aw.append((pending["aw"], edge))
                if pending["w"] is not None:
                    self.w.append((pending["w"], edge))
                if pending["ar"] is not None:
                    self.ar.append((pending["ar"], edge))
            now = self.sample()
            clear = self.check_bvalid_rise(now, edge)
            self.sat = (self.sat and not clear) or event
            if clear and event:
                self.hit("sat_set_wins_over_clear")
            assert now["start"] == int(edge in self.expected_start), (
                f"edge {edge}: regs_commit_start {now['start']}, expected "
                f"{int(edge in self.expected_start)} (COMMIT executed on edges {sorted(self.expected_start)[-3:]})")
            if now["start"]:
                self.start_edges.append(edge)
            self.check_shadow(edge)
            self.check_rvalid_rise(now, edge)
            self.bvalid_before, self.rvalid_before = now["bvalid"], now["rvalid"]
            pending = now
            await Timer(DRIVE_DELAY_PS, unit="ps")
            busy_driven = self.drive_inputs(now["start"])
            self.log_state(edge, now["start"], busy_driven)

    def log_state(self, edge, start, busy_driven=0):
        self.state_log[edge] = {"busy": busy_driven, "start": start, "rejected": self.rejected,
                                "sat": int(self.sat), "shadow": self.model.snapshot()}
        self.state_log.pop(edge - 64, None)

    def check_bvalid_rise(self, sample, edge):
        """BVALID rose on `edge`: the write executed on it. Returns the SAT clear request."""
        if not sample["bvalid"] or self.bvalid_before:
            return False
        assert self.aw and self.w, f"edge {edge}: BVALID without AW and W"
        (addr, aw_edge), ((data, strb), w_edge) = self.aw.pop(0), self.w.pop(0)
        assert edge == max(aw_edge, w_edge) + 1, (
            f"edge {edge}: BVALID rose, AW at {aw_edge}, W at {w_edge}: expected the edge after the later")
        state = self.state_log[edge - 1]
        busy = bool(state["busy"] or state["start"])
        resp, started, clear = self.model.write(addr, data, strb, busy)
        assert sample["bresp"] == resp, (
            f"edge {edge}: write 0x{addr:03x} = 0x{data:08x} strb 0x{strb:x} BUSY {int(busy)}: "
            f"BRESP {sample['bresp']}, expected {resp}")
        self.writes_checked += 1
        self.bvalid_edges.append(edge)
        if resp == SLVERR:
            self.slverr_writes += 1
            if busy and self.model.decode(addr)[0] in ("commit", "qout", "coeff"):
                self.locked_writes += 1
                self.hit(f"locked_{self.model.decode(addr)[0]}")
        if busy and self.model.decode(addr)[0] == "status":
            self.hit("status_write_while_busy")
        if strb not in (0x0, 0xF):
            self.hit("partial_strobe")
        if strb == 0:
            self.hit("zero_strobe")
        if started:
            self.expected_start.add(edge)
            self.commits += 1
        if clear:
            self.hit("sat_clear_write")
        return clear

    def check_rvalid_rise(self, sample, edge):
        if not sample["rvalid"] or self.rvalid_before:
            return
        assert self.ar, f"edge {edge}: RVALID without AR"
        addr, ar_edge = self.ar.pop(0)
        assert edge == ar_edge + 1, f"edge {edge}: RVALID rose, AR at {ar_edge}: expected the next edge"
        state = self.state_log[ar_edge]
        data, resp = self.model.read(addr, state)
        assert (sample["rdata"], sample["rresp"]) == (data, resp), (
            f"edge {edge}: read 0x{addr:03x} (state {state}): 0x{sample['rdata']:08x} resp "
            f"{sample['rresp']}, expected 0x{data:08x} resp {resp}")
        self.reads_checked += 1
        if self.model.decode(addr)[0] == "status":
            if state["start"] and not state["busy"]:
                self.hit("status_busy_from_pulse")
            if state["busy"]:
                self.hit("status_busy")
            if state["sat"]:
                self.hit("status_sat")
            if state["rejected"]:
                self.hit("status_rejected")

    def check_shadow(self, edge):
        p = self.params
        taps = unpack(int(self.dut.regs_shadow_taps.value), p.BCOEFF, p.K, signed=True)
        qout = int(self.dut.regs_shadow_qout.value)
        assert (taps, qout) == (self.model.taps, self.model.qout), (
            f"edge {edge}: shadow taps {taps} Qout {qout}, model {self.model.taps} {self.model.qout}")

    def drive_inputs(self, start, in_reset=False):
        """The commit check (BUSY from the edge after a start pulse, then a verdict) and the
        saturation inputs of the coming cycle. Returns the cc_busy driven."""
        dut = self.dut
        p, rng = self.params, self.rng
        busy = 0
        if in_reset:
            self.busy_left = 0
            self.verdict = None
            self.rejected = 0
        elif self.busy_left:
            self.busy_left -= 1
            busy = 1
        elif self.verdict is not None:
            self.rejected = self.verdict
            self.verdict = None
        if start and not in_reset:
            # The check starts on the edge after the pulse: BUSY from the next cycle on.
            reject = rng.random() < self.reject_prob
            self.busy_left = p.K + 2 + (0 if reject else rng.randint(1, 8))
            self.verdict = int(reject)
        dut.cc_busy.value = int(busy or self.force_busy)
        dut.cc_rejected.value = self.rejected
        if self.event_mode == "combos":
            valid, sat, adv = rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(1)
        elif self.event_mode == "always":
            valid, sat, adv = 1, 1, 1
        elif self.event_mode == "random" and rng.random() < self.event_prob:
            valid, sat, adv = 1, 1, 1
        else:
            valid, sat, adv = rng.getrandbits(1), 0, rng.getrandbits(1)
            if rng.random() < 0.5:
                valid, sat, adv = rng.choice([(1, 1, 0), (0, 1, 1), (1, 0, 1)])
        dut.fa_res_valid.value = valid
        dut.fa_res_sat.value = sat
        dut.ctl_advance.value = adv
        self.driven_event = bool(valid and sat and adv) and not in_reset
        if valid and sat and not adv:
            self.hit("saturated_result_held")
        return int(busy or self.force_busy)

    # ------------------------------------------------------------------ accesses
    async def write(self, addr, data, strb=0xF):
        """A write through AxiLiteMaster (contiguous strobes only); returns BRESP."""
        data = to_unsigned(data, 32)
        lanes = [lane for lane in range(4) if strb >> lane & 1]
        assert lanes and lanes == list(range(lanes[0], lanes[-1] + 1)), "contiguous strobes only"
        payload = data.to_bytes(4, "little")[lanes[0]:lanes[-1] + 1]
        result = await self.master.write((addr & 0xFFC) + lanes[0], payload)
        await RisingEdge(self.dut.clk)
        return int(result.resp)

    async def raw_write(self, addr, data, strb, w_first=0):
        """A write through the master's channel drivers, any WSTRB; W `w_first` cycles before AW
        (negative: AW first). Returns BRESP."""
        write_if = self.master.write_if
        aw = AxiLiteAWTransaction(awaddr=addr, awprot=0)
        w = AxiLiteWTransaction(wdata=to_unsigned(data, 32), wstrb=strb)
        first, second = (w, aw) if w_first >= 0 else (aw, w)
        channels = ((write_if.w_channel, write_if.aw_channel) if w_first >= 0
                    else (write_if.aw_channel, write_if.w_channel))
        await channels[0].send(first)
        for _ in range(abs(w_first)):
            await RisingEdge(self.dut.clk)
        await channels[1].send(second)
        response = await write_if.b_channel.recv()
        if w_first > 0:
            self.hit("w_before_aw")
        await RisingEdge(self.dut.clk)
        return int(response.bresp)

    async def read(self, addr):
        result = await self.master.read(addr & 0xFFC, 4)
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def wait_idle(self, limit=200):
        """Until BUSY (cc_busy | pulse) is low and no verdict is pending."""
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if (not int(self.dut.cc_busy.value) and not int(self.dut.regs_commit_start.value)
                    and self.verdict is None and not self.busy_left):
                await RisingEdge(self.dut.clk)
                await RisingEdge(self.dut.clk)
                return
        raise AssertionError("BUSY never cleared")

    async def reset(self, cycles=2):
        """rst_n low between two edges (asynchronous assert), then released between edges."""
        dut = self.dut
        await Timer(DRIVE_DELAY_PS, unit="ps")
        dut.rst_n.value = 0
        await Timer(1, unit="ns")
        await ReadOnly()
        p = self.params
        taps = unpack(int(dut.regs_shadow_taps.value), p.BCOEFF, p.K, signed=True)
        assert taps == [0] * p.K and int(dut.regs_shadow_qout.value) == p.QOUT_RST, (
            "shadow not at its reset values 1 ns after rst_n fell")
        assert int(dut.regs_commit_start.value) == 0 and int(dut.s_axil_bvalid.value) == 0, (
            "commit start or BVALID high 1 ns after rst_n fell")
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        await Timer(DRIVE_DELAY_PS, unit="ps")
        dut.rst_n.value = 1
        for _ in range(2):
            await RisingEdge(dut.clk)
        self.hit("reset_in_operation")


def all_addresses(params):
    return [REG_STATUS, REG_COMMIT, REG_QOUT] + [coeff_addr(k) for k in range(params.K)]


def unmapped_addresses(params, rng):
    top = coeff_addr(params.K)
    offsets = [0x00C, 0x010, 0x100, 0x3FC, top, top + 4, 0x7FC, 0x800, 0xFFC]
    offsets += [rng.randrange(0x00C, 0x400) & 0xFFC for _ in range(3)]
    offsets += [rng.randrange(top, 0x1000) & 0xFFC for _ in range(3)]
    return offsets


def random_value(params, rng, addr):
    p = params
    if addr == REG_QOUT:
        return rng.choice([0, 1, p.BACC - 1, p.BACC, (1 << p.QW) - 1, p.QOUT_RST,
                           rng.randrange(1 << p.QW), rng.getrandbits(32), rng.getrandbits(32) & ~0xFF])
    if addr == REG_COMMIT:
        return rng.choice([COMMIT_START, 0, 0xFFFFFFFF, 0xFFFFFFFE, rng.getrandbits(32)])
    if addr == REG_STATUS:
        return rng.choice([STATUS_SAT, 0xFFFFFFFF, STATUS_BUSY | STATUS_REJECTED, 0, rng.getrandbits(32)])
    top = 1 << (p.BCOEFF - 1)
    return rng.choice([-top, top - 1, -1, 1, 0, rng.getrandbits(32), rng.getrandbits(32)])


CONTIGUOUS_STROBES = [0xF, 0xF, 0x1, 0x2, 0x4, 0x8, 0x3, 0x6, 0xC, 0x7, 0xE]
OTHER_STROBES = [0x0, 0x5, 0xA, 0x9, 0xB, 0xD]


async def start(dut, seed):
    params = unit_params()
    await power_up(dut, [dut.cc_busy, dut.cc_rejected, dut.fa_res_valid, dut.fa_res_sat,
                         dut.ctl_advance, dut.s_axil_awvalid, dut.s_axil_wvalid, dut.s_axil_arvalid])
    bench = RegsBench(dut, params, set_rng(seed))
    cocotb.start_soon(bench.run())
    for _ in range(3):
        await RisingEdge(dut.clk)
    return params, bench


@cocotb.test()
async def test_map_and_reset(dut):
    """Reset values, every register with full and partial strobes, sign extension, the QOUT range,
    unmapped offsets, WSTRB = 0 and non-contiguous strobes, W before AW, a reset in operation."""
    params, bench = await start(dut, SEED_MAP)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_map_and_reset")
    rng = bench.rng
    p = params
    for addr in all_addresses(p) + unmapped_addresses(p, rng):
        await bench.read(addr)
    data, _ = await bench.read(REG_QOUT)
    assert data == p.QOUT_RST, f"QOUT reset {data}, expected {p.QOUT_RST}"
    top = 1 << (p.BCOEFF - 1)
    for k, value in enumerate([-top, top - 1, -1, 1, 0x5A5A5A5A, 0xFFFF0000 | (top - 1)]):
        await bench.write(coeff_addr(k % p.K), value)
        data, _ = await bench.read(coeff_addr(k % p.K))
        assert to_signed(data, 32) == to_signed(value, p.BCOEFF), "COEFF read-back not sign-extended"
    for value in [0, p.BACC - 1, p.BACC, (1 << p.QW) - 1, 1, p.BACC + 1, 0xFFFFFF00 | 3,
                  0xFFFFFF00 | ((1 << p.QW) - 1), p.QOUT_RST]:
        resp = await bench.write(REG_QOUT, value)
        field = value & ((1 << p.QW) - 1)
        assert resp == (OKAY if field <= p.BACC - 1 else SLVERR), f"QOUT {value:#x}: BRESP {resp}"
        await bench.read(REG_QOUT)
    for round_index in range(2):
        for _ in range(120):
            addr = rng.choice(all_addresses(p) + unmapped_addresses(p, rng))
            if addr == REG_COMMIT and rng.random() < 0.7:
                addr = coeff_addr(rng.randrange(p.K))
            await bench.write(addr, random_value(p, rng, addr), rng.choice(CONTIGUOUS_STROBES))
            if rng.random() < 0.5:
                await bench.read(rng.choice(all_addresses(p)))
            if addr == REG_COMMIT:
                await bench.wait_idle()
        for _ in range(40):
            addr = rng.choice(all_addresses(p) + unmapped_addresses(p, rng)[:4])
            if addr == REG_COMMIT:
                addr = REG_QOUT
            await bench.raw_write(addr, random_value(p, rng, addr), rng.choice(OTHER_STROBES),
                                  w_first=rng.choice([-2, 0, 1, 3]))
            await bench.read(addr)
        for addr in all_addresses(p):
            await bench.read(addr)
        if round_index == 0:
            await bench.wait_idle()
            await bench.reset(2)
            for addr in all_addresses(p):
                await bench.read(addr)
            data, _ = await bench.read(REG_QOUT)
            assert data == p.QOUT_RST, "QOUT not back at its reset value after reset"
    assert bench.slverr_writes > 20, f"only {bench.slverr_writes} SLVERR writes"
    bench.require(["partial_strobe", "zero_strobe", "w_before_aw", "reset_in_operation"])
    watchdog.cancel()


@cocotb.test()
async def test_lock_while_busy(dut):
    """From the COMMIT write until BUSY falls COEFF, QOUT and COMMIT writes get SLVERR and change
    nothing; STATUS writes and every read stay OKAY; BUSY reads 1 from the pulse on."""
    params, bench = await start(dut, SEED_LOCK)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_lock_while_busy")
    rng = bench.rng
    p = params
    for _ in range(30):
        await bench.write(REG_COMMIT, COMMIT_START)
        for _ in range(rng.randint(1, 3)):
            addr = rng.choice(all_addresses(p))
            await bench.write(addr, random_value(p, rng, addr), rng.choice([0xF, 0x1, 0x2, 0xC]))
            data, resp = await bench.read(REG_STATUS)
            assert resp == OKAY
        await bench.wait_idle()
    # A STATUS read strobed in the pulse cycle, where cc_busy is still low.
    for delay in (0, 1, 2, 3, 0, 1, 2, 3):
        write = cocotb.start_soon(bench.write(REG_COMMIT, COMMIT_START))
        for _ in range(delay):
            await RisingEdge(dut.clk)
        await Timer(DRIVE_DELAY_PS, unit="ps")
        await bench.read(REG_STATUS)
        await write
        await bench.wait_idle()
    # A forced BUSY level (a swap waiting behind a stalled output buffer).
    bench.force_busy = 1
    for _ in range(20):
        addr = rng.choice(all_addresses(p))
        await bench.write(addr, random_value(p, rng, addr), rng.choice(CONTIGUOUS_STROBES))
        await bench.read(rng.choice(all_addresses(p)))
    bench.force_busy = 0
    await bench.wait_idle()
    assert bench.locked_writes > 30, f"only {bench.locked_writes} writes landed while BUSY"
    bench.require(["locked_coeff", "locked_qout", "locked_commit", "status_write_while_busy",
                   "status_busy", "status_busy_from_pulse", "status_rejected"])
    watchdog.cancel()


@cocotb.test()
async def test_sat_w1c(dut):
    """SAT sets only with fa_res_valid, fa_res_sat and ctl_advance together, is sticky, clears
    only with byte 0 strobed and bit 2 set, and a saturation on the clearing edge wins."""
    params, bench = await start(dut, SEED_SAT)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_sat_w1c")
    rng = bench.rng
    data, _ = await bench.read(REG_STATUS)
    assert not data & STATUS_SAT, "SAT set after reset"
    # Every combination of the three inputs, each cycle at random.
    bench.event_mode = "combos"
    for _ in range(40):
        await bench.read(REG_STATUS)
        await bench.raw_write(REG_STATUS, rng.choice([STATUS_SAT, 0xFFFFFFFF, STATUS_BUSY | STATUS_REJECTED]),
                              rng.choice([0x1, 0x2, 0xE, 0xF, 0x0, 0x5]))
    # Near-misses only (two of the three): SAT never sets.
    bench.event_mode = "off"
    await bench.write(REG_STATUS, STATUS_SAT)
    for _ in range(30):
        data, _ = await bench.read(REG_STATUS)
        assert not data & STATUS_SAT, "SAT set without fa_res_valid && fa_res_sat && ctl_advance"
    # Sticky across other writes and reads; cleared only by the W1C write with byte 0.
    bench.event_mode = "random"
    bench.event_prob = 0.05
    for _ in range(60):
        addr = rng.choice([REG_STATUS, REG_STATUS, REG_QOUT, coeff_addr(0)])
        await bench.write(addr, random_value(params, rng, addr), rng.choice(CONTIGUOUS_STROBES))
        await bench.read(REG_STATUS)
    # A saturation every cycle keeps SAT through the clearing write.
    bench.event_mode = "always"
    await bench.write(REG_STATUS, STATUS_SAT)
    data, _ = await bench.read(REG_STATUS)
    assert data & STATUS_SAT, "a clearing write beat a saturation on the same edge"
    bench.event_mode = "off"
    for _ in range(3):
        await RisingEdge(dut.clk)
    await bench.write(REG_STATUS, STATUS_SAT, 0x1)
    data, _ = await bench.read(REG_STATUS)
    assert not data & STATUS_SAT, "SAT not cleared by the W1C write"
    # Reset clears SAT.
    bench.event_mode = "always"
    for _ in range(3):
        await RisingEdge(dut.clk)
    bench.event_mode = "off"
    await bench.reset(2)
    data, _ = await bench.read(REG_STATUS)
    assert not data & STATUS_SAT, "SAT survived the reset"
    bench.require(["sat_set_wins_over_clear", "sat_clear_write", "status_sat", "saturated_result_held",
                   "reset_in_operation"])
    watchdog.cancel()


@cocotb.test()
async def test_commit_pulse(dut):
    """regs_commit_start rises with BVALID on the edge that executes a COMMIT write with byte 0
    strobed and bit 0 set, for one cycle; other COMMIT writes start nothing; COMMIT reads 0."""
    params, bench = await start(dut, SEED_COMMIT)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_commit_pulse")
    rng = bench.rng
    for strb in (0x1, 0xF, 0x3, 0x2, 0xE, 0x0, 0x5, 0xA, 0x9):
        for data in (COMMIT_START, 0xFFFFFFFE, 0xFFFFFFFF, 0x100):
            before = len(bench.start_edges)
            w_first = rng.choice([-1, 0, 2])
            resp = await bench.raw_write(REG_COMMIT | rng.randrange(4), data, strb, w_first=w_first)
            assert resp == OKAY
            for _ in range(2):
                await RisingEdge(dut.clk)
            started = bool(strb & 1 and data & COMMIT_START)
            pulses = bench.start_edges[before:]
            assert len(pulses) == int(started), (
                f"COMMIT 0x{data:08x} strb 0x{strb:x}: {len(pulses)} start pulses, expected {int(started)}")
            if started:
                assert pulses[0] == bench.bvalid_edges[-1], (
                    f"commit start rose on edge {pulses[0]}, BVALID on edge {bench.bvalid_edges[-1]}")
                bench.hit("pulse_with_bvalid")
                await bench.wait_idle()
            data_read, resp = await bench.read(REG_COMMIT)
            assert (data_read, resp) == (0, OKAY)
    # Strobes with byte 0 (0x1, 0xF, 0x3, 0x5, 0x9) times data with bit 0 set (two of four).
    assert bench.commits == 10, f"{bench.commits} commits started, expected 10"
    bench.require(["pulse_with_bvalid", "w_before_aw"])
    watchdog.cancel()


@cocotb.test()
async def test_random_traffic(dut):
    """Random register traffic, reads concurrent with writes, commits with random verdicts and
    saturation events, a reset in the middle."""
    params, bench = await start(dut, SEED_RANDOM)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_random_traffic")
    rng = bench.rng
    p = params
    bench.event_mode = "random"
    bench.event_prob = 0.02
    for op in range(300):
        if op == 150:
            await bench.wait_idle()
            await bench.reset(rng.randint(1, 3))
        if op % 20 == 10:
            # A commit now and then (SLVERR if the previous one still holds BUSY).
            await bench.write(REG_COMMIT, COMMIT_START, rng.choice([0xF, 0x1]))
        addr = rng.choice(all_addresses(p) + all_addresses(p) + unmapped_addresses(p, rng)[:3])
        value = random_value(p, rng, addr)
        if rng.random() < 0.3:
            # A read launched with the write, 0..2 cycles later.
            write = cocotb.start_soon(bench.write(addr, value, rng.choice(CONTIGUOUS_STROBES)))
            for _ in range(rng.randrange(3)):
                await RisingEdge(dut.clk)
            await Timer(DRIVE_DELAY_PS, unit="ps")
            await bench.read(rng.choice(all_addresses(p)))
            await write
        elif rng.random() < 0.5:
            await bench.write(addr, value, rng.choice(CONTIGUOUS_STROBES))
        else:
            await bench.read(addr)
    await bench.wait_idle()
    dut._log.info("%d writes and %d reads checked, %d commits, %d SLVERR writes (%d locked), cover %s",
                  bench.writes_checked, bench.reads_checked, bench.commits, bench.slverr_writes,
                  bench.locked_writes, dict(sorted(bench.cover.items())))
    assert bench.writes_checked > 150 and bench.reads_checked > 150 and bench.commits > 5
    watchdog.cancel()


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_hbd_regs_sim(set_name):
    run_unit("hbd_regs", set_name, PARAMETER_SETS[set_name], common=("dsp_axil_slave",))
