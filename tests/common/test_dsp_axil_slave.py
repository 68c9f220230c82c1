"""Unit test of dsp_axil_slave: AXI4-Lite channel logic and its one-cycle register port.

A register-file model in the test answers the register port in the strobe cycle (a small map
with read-only, write-only, range-checked and unmapped words). A monitor rebuilds, edge by edge,
the slave of the shared cells' specification (dsp_axil_slave, "Register-port handshake" and
"Behaviour"): one-entry AW, W and AR holding registers, the strobe on the first edge at which a
request is complete and its response slot free, the readies from the free holding registers
(with OUTSTANDING = 1 also low while a request is in flight), BVALID/RVALID on the edge after a
strobe with the response from the strobe cycle's answer, responses held until READY. Every
output is sampled four times per cycle while the test moves the inputs between edges: no output
may change except at a clock edge.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "lib"))
from cellsim import run_cell  # noqa: E402
from dspbench import Watchdog, env_params, env_set_name, named_rng, start_clock  # noqa: E402

SEED_ORDERS = 0xA51A0001
SEED_THROUGHPUT = 0xA51A0002
SEED_MASTER = 0xA51A0003
SEED_RESET = 0xA51A0004
SEED_RANDOM = 0xA51A0005
WATCHDOG_CYCLES = 60000
RANDOM_WRITES = 300
RANDOM_READS = 300

OKAY = 0
SLVERR = 2
FULL_STRB = 0xF
DATA_MASK = 0xFFFFFFFF

# Times inside a cycle, in ns after the rising edge (period 10 ns): the drivers move inputs
# at DECOY (junk) and REAL (the values that count at the next edge), the register file
# answers at ANSWER and changes the unused answers at ANSWER_JUNK; outputs are sampled at
# SAMPLE_TIMES and, for the edge bookkeeping, in ReadOnly at the end of the cycle.
T_DECOY = 1
T_ANSWER = 3
T_REAL = 5
T_ANSWER_JUNK = 6
SAMPLE_TIMES = (2, 4, 7, 9)
T_RESET = 4
T_RELEASE = 5

OUTPUTS = ["s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_bresp", "s_axil_arready",
           "s_axil_rvalid", "s_axil_rdata", "s_axil_rresp", "reg_wr_en", "reg_wr_addr", "reg_wr_data",
           "reg_wr_strb", "reg_rd_en", "reg_rd_addr"]
INPUTS = ["s_axil_awvalid", "s_axil_awaddr", "s_axil_awprot", "s_axil_wvalid", "s_axil_wdata",
          "s_axil_wstrb", "s_axil_bready", "s_axil_arvalid", "s_axil_araddr", "s_axil_arprot",
          "s_axil_rready", "reg_wr_err", "reg_rd_data", "reg_rd_err"]
IDLE_IN_RESET = ["s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready",
                 "s_axil_rvalid", "reg_wr_en", "reg_rd_en"]

PARAMETER_SETS = {
    "a12_o2": {"ADDR_W": 12, "OUTSTANDING": 2},
    "a16_o1": {"ADDR_W": 16, "OUTSTANDING": 1},
}

COVER = {}


def cover(name):
    COVER[name] = COVER.get(name, 0) + 1


def required_covers(outstanding):
    names = ["aw before w", "w before aw", "aw and w together", "b held", "r held", "b slverr",
             "r slverr", "both strobes in one cycle", "read and write of one word in one cycle",
             "reset with b pending", "reset with r pending", "reset with a request held",
             "reset in a strobe cycle", "long gap between aw and w"]
    if outstanding == 2:
        names += ["write held behind a pending response", "read held behind a pending response"]
    return names


def merge_bytes(old, new, strb):
    merged = old
    for byte in range(4):
        if strb >> byte & 1:
            mask = 0xFF << (8 * byte)
            merged = (merged & ~mask) | (new & mask)
    return merged


class RegFile:
    """The test's register file: RW words 0..5 and the top word, a read-only ID at 6, a
    write-only word at 7 (reads SLVERR), a range-checked word at 8 (merged value above 0xFF:
    SLVERR), every other word unmapped (SLVERR both ways)."""

    RO_WORD = 6
    WO_WORD = 7
    RANGED_WORD = 8
    RANGED_MAX = 0xFF

    def __init__(self, addr_w):
        self.addr_w = addr_w
        self.words = 1 << (addr_w - 2)
        self.top = self.words - 1
        self.rw_words = list(range(6)) + [self.top]
        self.id_value = 0xC0DE0000 | addr_w
        self.reset()

    def reset(self):
        self.regs = {word: (0x9E3779B9 * (word + 1)) & DATA_MASK for word in self.rw_words}
        self.regs[self.RANGED_WORD] = 0x10
        self.wo_writes = 0

    def copy(self):
        other = RegFile(self.addr_w)
        other.regs = dict(self.regs)
        return other

    def mapped_words(self):
        return self.rw_words + [self.RO_WORD, self.WO_WORD, self.RANGED_WORD]

    def error_words(self):
        """Words at which some access fails: unmapped, plus RO (write) and WO (read)."""
        return [9, self.top - 1, self.words // 2, self.RO_WORD, self.WO_WORD]

    def write_answer(self, word, data, strb):
        """(err, new value or None) of a write; nothing is applied here."""
        if word in self.rw_words:
            return 0, merge_bytes(self.regs[word], data, strb)
        if word == self.RANGED_WORD:
            merged = merge_bytes(self.regs[word], data, strb)
            return (1, None) if merged > self.RANGED_MAX else (0, merged)
        if word == self.WO_WORD:
            return 0, None
        return 1, None

    def apply(self, word, value):
        if word == self.WO_WORD:
            self.wo_writes += 1
        elif value is not None:
            self.regs[word] = value

    def write(self, word, data, strb):
        """Decode and apply a write; returns the AXI response."""
        err, value = self.write_answer(word, data, strb)
        if not err:
            self.apply(word, value)
        return SLVERR if err else OKAY

    def read_answer(self, word):
        """(data, err) of a read: data 0 on error."""
        if word in self.regs:
            return self.regs[word], 0
        if word == self.RO_WORD:
            return self.id_value, 0
        return 0, 1


class Responder:
    """Answers the register port from the model in the strobe cycle, junk outside it; applies a
    write at the edge that ends its strobe cycle when the answer was no error."""

    def __init__(self, dut, regfile, rng):
        self.dut = dut
        self.regfile = regfile
        self.rng = rng

    def junk(self, wr=True, rd=True):
        dut = self.dut
        if wr:
            dut.reg_wr_err.value = self.rng.getrandbits(1)
        if rd:
            dut.reg_rd_data.value = self.rng.getrandbits(32)
            dut.reg_rd_err.value = self.rng.getrandbits(1)

    async def run(self):
        dut = self.dut
        pending = None
        while True:
            await RisingEdge(dut.clk)
            if pending is not None and int(dut.rst_n.value):
                self.regfile.apply(*pending)
            pending = None
            await Timer(T_DECOY, unit="ns")
            self.junk()
            await Timer(T_ANSWER - T_DECOY, unit="ns")
            wr_en = int(dut.reg_wr_en.value)
            rd_en = int(dut.reg_rd_en.value)
            write = None
            if wr_en:
                word = int(dut.reg_wr_addr.value)
                err, value = self.regfile.write_answer(word, int(dut.reg_wr_data.value),
                                                       int(dut.reg_wr_strb.value))
                dut.reg_wr_err.value = err
                write = None if err else (word, value)
            if rd_en:
                data, err = self.regfile.read_answer(int(dut.reg_rd_addr.value))
                dut.reg_rd_data.value = data
                dut.reg_rd_err.value = err
            await Timer(T_ANSWER_JUNK - T_ANSWER, unit="ns")
            self.junk(wr=not wr_en, rd=not rd_en)
            await Timer(SAMPLE_TIMES[-1] - T_ANSWER_JUNK, unit="ns")
            await ReadOnly()
            if write is not None and int(dut.reg_wr_en.value) and int(dut.rst_n.value):
                pending = write


class Monitor:
    """Samples every port four times a cycle and checks each edge against the specification's
    slave; records the handshakes and strobes with their edge numbers."""

    def __init__(self, dut, addr_w, outstanding):
        self.dut = dut
        self.addr_w = addr_w
        self.outstanding = outstanding
        self.word_mask = (1 << (addr_w - 2)) - 1
        self.handles = {name: getattr(dut, name) for name in OUTPUTS + INPUTS + ["rst_n"]}
        self.edge = 0
        self.checking = True
        self.clear()

    def clear(self):
        """Reset of the slave: every request and response in flight is dropped."""
        self.aw_reg = None
        self.w_reg = None
        self.ar_reg = None
        self.aw_first_edge = None
        self.w_first_edge = None
        self.wr_open = 0      # writes complete (held or strobed) whose B handshake is to come
        self.rd_open = 0
        self.b_owner = None   # the write whose response is on B
        self.r_owner = None
        self.aw_edges, self.w_edges, self.ar_edges = [], [], []
        self.complete_edges = []
        self.wr_strobes, self.rd_strobes = [], []
        self.b_beats, self.r_beats = [], []
        self.b_rise_edges, self.r_rise_edges = [], []

    def sample(self):
        return {name: int(handle.value) for name, handle in self.handles.items()}

    def fail(self, text):
        raise AssertionError(f"edge {self.edge}: {text}")

    async def run(self):
        dut = self.dut
        pre = None
        while True:
            await RisingEdge(dut.clk)
            self.edge += 1
            rst_at_edge = int(dut.rst_n.value)
            samples = []
            elapsed = 0
            for when in SAMPLE_TIMES:
                await Timer(when - elapsed, unit="ns")
                elapsed = when
                if when == SAMPLE_TIMES[-1]:
                    await ReadOnly()
                samples.append(self.sample())
            if not self.checking:
                pre = None
                continue
            first = samples[0]
            if rst_at_edge and first["rst_n"] and pre is not None:
                self.check_edge(pre, first)
            in_reset = [s for s in samples if not s["rst_n"]]
            for index, sample in enumerate(samples):
                if not sample["rst_n"]:
                    for name in IDLE_IN_RESET:
                        if sample[name]:
                            self.fail(f"{name} high {SAMPLE_TIMES[index]} ns after the edge with rst_n low")
            if in_reset:
                self.clear()
            else:
                for index, sample in enumerate(samples[1:], start=1):
                    for name in OUTPUTS:
                        if sample[name] != first[name]:
                            self.fail(f"{name} changed from {first[name]:#x} ({SAMPLE_TIMES[0]} ns) to "
                                      f"{sample[name]:#x} ({SAMPLE_TIMES[index]} ns) without a clock edge "
                                      "(outputs must come from flops)")
            pre = samples[-1] if samples[-1]["rst_n"] else None

    def check_edge(self, pre, post):
        """One edge: the handshakes in `pre` (end of the previous cycle) give `post`."""
        aw_hs = pre["s_axil_awvalid"] and pre["s_axil_awready"]
        w_hs = pre["s_axil_wvalid"] and pre["s_axil_wready"]
        b_hs = pre["s_axil_bvalid"] and pre["s_axil_bready"]
        ar_hs = pre["s_axil_arvalid"] and pre["s_axil_arready"]
        r_hs = pre["s_axil_rvalid"] and pre["s_axil_rready"]
        edge = self.edge

        # Write address and data into the holding registers.
        if aw_hs:
            if self.aw_reg is not None:
                self.fail("AW accepted with the AW holding register full")
            self.aw_reg = (pre["s_axil_awaddr"] >> 2) & self.word_mask
            self.aw_edges.append(edge)
            self.aw_first_edge = edge
        if w_hs:
            if self.w_reg is not None:
                self.fail("W accepted with the W holding register full")
            self.w_reg = (pre["s_axil_wdata"], pre["s_axil_wstrb"])
            self.w_edges.append(edge)
            self.w_first_edge = edge
        complete_now = self.aw_reg is not None and self.w_reg is not None and (aw_hs or w_hs)
        if complete_now:
            self.complete_edges.append(edge)
            self.wr_open += 1
            if aw_hs and w_hs:
                cover("aw and w together")
            elif aw_hs:
                cover("w before aw")
                if edge - self.w_edges[-1] >= 8:
                    cover("long gap between aw and w")
            else:
                cover("aw before w")
                if edge - self.aw_edges[-1] >= 8:
                    cover("long gap between aw and w")
        b_held = pre["s_axil_bvalid"] and not pre["s_axil_bready"]
        wr_free = not pre["reg_wr_en"] and not b_held
        wr_strobe = self.aw_reg is not None and self.w_reg is not None and wr_free
        if post["reg_wr_en"] != wr_strobe:
            self.fail(f"reg_wr_en {post['reg_wr_en']}, expected {int(wr_strobe)} (AW held "
                      f"{self.aw_reg is not None}, W held {self.w_reg is not None}, response slot free "
                      f"{wr_free})")
        if wr_strobe:
            data, strb = self.w_reg
            seen = (post["reg_wr_addr"], post["reg_wr_data"], post["reg_wr_strb"])
            if seen != (self.aw_reg, data, strb):
                self.fail(f"write strobe addr/data/strb {seen[0]:#x}/{seen[1]:#010x}/{seen[2]:#x}, "
                          f"expected {self.aw_reg:#x}/{data:#010x}/{strb:#x}")
            if not complete_now:
                cover("write held behind a pending response")
            self.wr_strobes.append({"edge": edge, "word": self.aw_reg, "data": data, "strb": strb})
            self.aw_reg = None
            self.w_reg = None

        # Write response: a new beat on the edge after a strobe, else held until BREADY.
        if b_held:
            cover("b held")
        if pre["reg_wr_en"]:
            if b_held:
                self.fail("a write strobe came while BVALID was held")
            expected_resp = SLVERR if pre["reg_wr_err"] else OKAY
            self.wr_strobes[-1]["err"] = pre["reg_wr_err"]
            if not post["s_axil_bvalid"] or post["s_axil_bresp"] != expected_resp:
                self.fail(f"after a write strobe answered err={pre['reg_wr_err']}: BVALID "
                          f"{post['s_axil_bvalid']} BRESP {post['s_axil_bresp']}, expected 1 and {expected_resp}")
            self.b_rise_edges.append(edge)
        elif b_held:
            if not post["s_axil_bvalid"] or post["s_axil_bresp"] != pre["s_axil_bresp"]:
                self.fail("BVALID/BRESP changed while BREADY was low")
        elif post["s_axil_bvalid"]:
            self.fail("BVALID high without a write strobe in the cycle before")
        if b_hs:
            self.b_beats.append({"edge": edge, "resp": pre["s_axil_bresp"]})
            if pre["s_axil_bresp"] == SLVERR:
                cover("b slverr")
            self.wr_open -= 1

        # Read address, strobe and response.
        if ar_hs:
            if self.ar_reg is not None:
                self.fail("AR accepted with the AR holding register full")
            self.ar_reg = (pre["s_axil_araddr"] >> 2) & self.word_mask
            self.ar_edges.append(edge)
            self.rd_open += 1
        r_held = pre["s_axil_rvalid"] and not pre["s_axil_rready"]
        rd_free = not pre["reg_rd_en"] and not r_held
        rd_strobe = self.ar_reg is not None and rd_free
        if post["reg_rd_en"] != rd_strobe:
            self.fail(f"reg_rd_en {post['reg_rd_en']}, expected {int(rd_strobe)} (AR held "
                      f"{self.ar_reg is not None}, response slot free {rd_free})")
        if rd_strobe:
            if post["reg_rd_addr"] != self.ar_reg:
                self.fail(f"read strobe address {post['reg_rd_addr']:#x}, expected {self.ar_reg:#x}")
            if not ar_hs:
                cover("read held behind a pending response")
            self.rd_strobes.append({"edge": edge, "word": self.ar_reg})
            self.ar_reg = None
            if post["reg_wr_en"]:
                cover("both strobes in one cycle")
                if post["reg_wr_addr"] == post["reg_rd_addr"]:
                    cover("read and write of one word in one cycle")
        if r_held:
            cover("r held")
        if pre["reg_rd_en"]:
            if r_held:
                self.fail("a read strobe came while RVALID was held")
            expected = (pre["reg_rd_data"], SLVERR if pre["reg_rd_err"] else OKAY)
            self.rd_strobes[-1]["data"], self.rd_strobes[-1]["err"] = pre["reg_rd_data"], pre["reg_rd_err"]
            seen = (post["s_axil_rdata"], post["s_axil_rresp"])
            if not post["s_axil_rvalid"] or seen != expected:
                self.fail(f"after a read strobe answered {expected[0]:#010x} err={pre['reg_rd_err']}: "
                          f"RVALID {post['s_axil_rvalid']} RDATA {seen[0]:#010x} RRESP {seen[1]}, "
                          f"expected 1, {expected[0]:#010x}, {expected[1]}")
            self.r_rise_edges.append(edge)
        elif r_held:
            if not post["s_axil_rvalid"] or (post["s_axil_rdata"], post["s_axil_rresp"]) != (
                    pre["s_axil_rdata"], pre["s_axil_rresp"]):
                self.fail("RVALID/RDATA/RRESP changed while RREADY was low")
        elif post["s_axil_rvalid"]:
            self.fail("RVALID high without a read strobe in the cycle before")
        if r_hs:
            self.r_beats.append({"edge": edge, "data": pre["s_axil_rdata"], "resp": pre["s_axil_rresp"]})
            if pre["s_axil_rresp"] == SLVERR:
                cover("r slverr")
            self.rd_open -= 1

        # Readies after the edge: free holding register (OUTSTANDING = 1: and nothing in flight).
        wr_blocked = self.outstanding == 1 and self.wr_open > 0
        rd_blocked = self.outstanding == 1 and self.rd_open > 0
        expected_ready = {
            "s_axil_awready": int(self.aw_reg is None and not wr_blocked),
            "s_axil_wready": int(self.w_reg is None and not wr_blocked),
            "s_axil_arready": int(self.ar_reg is None and not rd_blocked),
        }
        for name, value in expected_ready.items():
            if post[name] != value:
                self.fail(f"{name} {post[name]}, expected {value} (AW held {self.aw_reg is not None}, "
                          f"W held {self.w_reg is not None}, AR held {self.ar_reg is not None}, writes "
                          f"open {self.wr_open}, reads open {self.rd_open})")


class HandMaster:
    """AXI4-Lite driven by hand: per-transaction channel delays, responses held by READY low,
    junk on every master input early in each cycle and on idle payloads."""

    def __init__(self, dut, rng, word_bits):
        self.dut = dut
        self.rng = rng
        self.addr_bits = word_bits + 2

    def idle(self):
        dut = self.dut
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            getattr(dut, "s_axil_" + name).value = 0

    def junk(self):
        dut = self.dut
        rng = self.rng
        for name in ("awvalid", "wvalid", "bready", "arvalid", "rready"):
            getattr(dut, "s_axil_" + name).value = rng.getrandbits(1)
        dut.s_axil_awaddr.value = rng.getrandbits(self.addr_bits)
        dut.s_axil_araddr.value = rng.getrandbits(self.addr_bits)
        dut.s_axil_awprot.value = rng.getrandbits(3)
        dut.s_axil_arprot.value = rng.getrandbits(3)
        dut.s_axil_wdata.value = rng.getrandbits(32)
        dut.s_axil_wstrb.value = rng.getrandbits(4)

    async def run(self, writes=(), reads=()):
        """Write txns: addr, data, strb, optional aw_delay, w_delay (cycles after the previous
        handshake on that channel), b_delay (cycles BREADY stays low once BVALID is seen; -1:
        BREADY high throughout). Read txns: addr, optional ar_delay, r_delay. Returns the BRESPs
        and the (RDATA, RRESP) pairs in order."""
        dut = self.dut
        rng = self.rng
        writes = [dict(txn) for txn in writes]
        reads = [dict(txn) for txn in reads]
        for txn in writes + reads:
            txn.setdefault("prot", rng.getrandbits(3))
        n_w, n_r = len(writes), len(reads)
        aw_index = w_index = b_index = ar_index = r_index = 0
        aw_start = writes[0].get("aw_delay", 0) if writes else 0
        w_start = writes[0].get("w_delay", 0) if writes else 0
        ar_start = reads[0].get("ar_delay", 0) if reads else 0
        b_seen = r_seen = None
        bresps, rresults = [], []
        cycle = 0
        while b_index < n_w or r_index < n_r:
            await RisingEdge(dut.clk)
            await Timer(T_DECOY, unit="ns")
            self.junk()
            await Timer(T_REAL - T_DECOY, unit="ns")
            self.junk()
            aw_valid = aw_index < n_w and cycle >= aw_start
            w_valid = w_index < n_w and cycle >= w_start
            ar_valid = ar_index < n_r and cycle >= ar_start
            if aw_valid:
                dut.s_axil_awaddr.value = writes[aw_index]["addr"]
                dut.s_axil_awprot.value = writes[aw_index]["prot"]
            if w_valid:
                dut.s_axil_wdata.value = writes[w_index]["data"]
                dut.s_axil_wstrb.value = writes[w_index]["strb"]
            if ar_valid:
                dut.s_axil_araddr.value = reads[ar_index]["addr"]
                dut.s_axil_arprot.value = reads[ar_index]["prot"]
            dut.s_axil_awvalid.value = int(aw_valid)
            dut.s_axil_wvalid.value = int(w_valid)
            dut.s_axil_arvalid.value = int(ar_valid)
            b_valid = int(dut.s_axil_bvalid.value)
            r_valid = int(dut.s_axil_rvalid.value)
            if b_valid and b_seen is None:
                b_seen = cycle
            if r_valid and r_seen is None:
                r_seen = cycle
            b_delay = writes[b_index].get("b_delay", -1) if b_index < n_w else -1
            r_delay = reads[r_index].get("r_delay", -1) if r_index < n_r else -1
            b_ready = b_delay < 0 or (b_seen is not None and cycle - b_seen >= b_delay)
            r_ready = r_delay < 0 or (r_seen is not None and cycle - r_seen >= r_delay)
            dut.s_axil_bready.value = int(b_ready)
            dut.s_axil_rready.value = int(r_ready)
            aw_hs = aw_valid and int(dut.s_axil_awready.value)
            w_hs = w_valid and int(dut.s_axil_wready.value)
            ar_hs = ar_valid and int(dut.s_axil_arready.value)
            if b_valid and b_ready:
                assert b_index < n_w, "a B response beyond the writes issued"
                bresps.append(int(dut.s_axil_bresp.value))
                b_index += 1
                b_seen = None
            if r_valid and r_ready:
                assert r_index < n_r, "an R response beyond the reads issued"
                rresults.append((int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)))
                r_index += 1
                r_seen = None
            cycle += 1
            if aw_hs:
                aw_index += 1
                if aw_index < n_w:
                    aw_start = cycle + writes[aw_index].get("aw_delay", 0)
            if w_hs:
                w_index += 1
                if w_index < n_w:
                    w_start = cycle + writes[w_index].get("w_delay", 0)
            if ar_hs:
                ar_index += 1
                if ar_index < n_r:
                    ar_start = cycle + reads[ar_index].get("ar_delay", 0)
        await RisingEdge(dut.clk)
        await Timer(T_DECOY, unit="ns")
        self.idle()
        return bresps, rresults


class SlaveBench:
    def __init__(self, dut, seed, name):
        self.dut = dut
        self.name = name
        params = env_params()
        self.addr_w = params["ADDR_W"]
        self.outstanding = params["OUTSTANDING"]
        self.rng = named_rng(seed, env_set_name())
        self.regfile = RegFile(self.addr_w)
        self.responder = Responder(dut, self.regfile, self.rng)
        self.monitor = Monitor(dut, self.addr_w, self.outstanding)
        self.hand = HandMaster(dut, self.rng, self.addr_w - 2)
        self.word_mask = (1 << (self.addr_w - 2)) - 1

    async def start(self):
        """rst_n falls before the first clock edge (the falling edge clears the random power-up
        state), a few edges, release between edges."""
        dut = self.dut
        dut.rst_n.value = Immediate(1)
        dut.clk.value = Immediate(0)
        self.hand.idle()
        self.responder.junk()
        for name in ("awaddr", "araddr", "wdata", "wstrb", "awprot", "arprot"):
            getattr(dut, "s_axil_" + name).value = 0
        start_clock(dut.clk, start_high=False)
        Watchdog(dut.clk, WATCHDOG_CYCLES, self.name)
        cocotb.start_soon(self.responder.run())
        cocotb.start_soon(self.monitor.run())
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        await Timer(500, unit="ps")
        for name in IDLE_IN_RESET:
            assert int(getattr(dut, name).value) == 0, f"{name} high after rst_n fell before the first edge"
        await self.release(3)

    async def release(self, hold_edges):
        dut = self.dut
        for _ in range(hold_edges):
            await RisingEdge(dut.clk)
        await Timer(T_RELEASE, unit="ns")
        dut.rst_n.value = 1
        # Readies low until the first edge after the release, high from it.
        await Timer(1, unit="ns")
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready"):
            assert int(getattr(dut, name).value) == 0, f"{name} rose with the release, without an edge"
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in ("s_axil_awready", "s_axil_wready", "s_axil_arready"):
            assert int(getattr(dut, name).value) == 1, f"{name} low on the first edge after the release"
        await RisingEdge(dut.clk)

    async def reset(self, hold_edges=2):
        """Assert rst_n between edges: outputs idle at once, model state dropped. Returns what was
        in flight when the reset fell."""
        dut = self.dut
        await RisingEdge(dut.clk)
        await Timer(T_RESET, unit="ns")
        state = {name: int(getattr(dut, name).value) for name in OUTPUTS}
        if state["s_axil_bvalid"]:
            cover("reset with b pending")
        if state["s_axil_rvalid"]:
            cover("reset with r pending")
        if state["reg_wr_en"] or state["reg_rd_en"]:
            cover("reset in a strobe cycle")
        if not (state["s_axil_awready"] and state["s_axil_wready"] and state["s_axil_arready"]):
            cover("reset with a request held")
        dut.rst_n.value = 0
        self.regfile.reset()
        await Timer(500, unit="ps")
        for name in IDLE_IN_RESET:
            assert int(getattr(dut, name).value) == 0, f"{name} high 500 ps after rst_n fell (asynchronous reset)"
        self.hand.idle()
        await self.release(hold_edges)
        return state

    def word(self, addr):
        return (addr >> 2) & self.word_mask

    def addr_of(self, word):
        """A byte address of `word` with random bits 1:0 (ignored by the slave)."""
        return (word << 2) | self.rng.randrange(4)

    def random_word(self):
        rng = self.rng
        choice = rng.random()
        if choice < 0.7:
            return rng.choice(self.regfile.mapped_words())
        if choice < 0.9:
            return rng.choice(self.regfile.error_words())
        return rng.randrange(self.regfile.words)

    def random_data(self, word):
        if word == RegFile.RANGED_WORD and self.rng.random() < 0.5:
            return self.rng.randrange(0x100) | (self.rng.choice([0, 0, 1 << self.rng.randrange(8, 32)]))
        return self.rng.getrandbits(32)

    async def run_sequential(self, writes, reads, label):
        """Issue writes and reads together and check every response against a copy of the model
        applied in order (call only when reads and writes touch disjoint words, or writes only)."""
        expect = self.regfile.copy()
        exp_b = [expect.write(self.word(t["addr"]), t["data"], t["strb"]) for t in writes]
        exp_r = []
        for txn in reads:
            data, err = expect.read_answer(self.word(txn["addr"]))
            exp_r.append((data, SLVERR if err else OKAY))
        bresps, rresults = await self.hand.run(writes, reads)
        assert bresps == exp_b, f"{label}: BRESP {bresps}, expected {exp_b}"
        assert rresults == exp_r, f"{label}: R {rresults}, expected {exp_r}"
        return bresps, rresults

    def check_counts(self, label, n_writes, n_reads):
        """One strobe per request, one response per request, in order."""
        mon = self.monitor
        assert len(mon.wr_strobes) == n_writes and len(mon.b_beats) == n_writes, (
            f"{label}: {n_writes} writes, {len(mon.wr_strobes)} write strobes, {len(mon.b_beats)} B beats")
        assert len(mon.rd_strobes) == n_reads and len(mon.r_beats) == n_reads, (
            f"{label}: {n_reads} reads, {len(mon.rd_strobes)} read strobes, {len(mon.r_beats)} R beats")
        for strobe, beat in zip(mon.wr_strobes, mon.b_beats):
            assert beat["resp"] == (SLVERR if strobe["err"] else OKAY), f"{label}: B out of order"
        for strobe, beat in zip(mon.rd_strobes, mon.r_beats):
            assert (beat["data"], beat["resp"]) == (strobe["data"], SLVERR if strobe["err"] else OKAY), (
                f"{label}: R out of order")

    async def quiet(self, cycles=3):
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)


def strobes_of(monitor, start=0):
    return [(s["word"], s["data"], s["strb"]) for s in monitor.wr_strobes[start:]]


@cocotb.test()
async def test_orders_and_errors(dut):
    """AW first, W first, together, long gaps, BREADY/RREADY held low; the whole map, error
    words and every WSTRB; a read and a write of one word in one cycle sees the old value."""
    bench = SlaveBench(dut, SEED_ORDERS, "orders_and_errors")
    await bench.start()
    rng, regfile, mon = bench.rng, bench.regfile, bench.monitor
    n_w = n_r = 0
    orders = [(0, 0), (0, 1), (0, 4), (1, 0), (5, 0), (0, 17), (13, 0), (3, 3), (2, 9)]
    for aw_delay, w_delay in orders:
        for b_delay in (-1, 0, 4, 9):
            word = rng.choice(regfile.rw_words)
            txn = {"addr": bench.addr_of(word), "data": rng.getrandbits(32), "strb": FULL_STRB,
                   "aw_delay": aw_delay, "w_delay": w_delay, "b_delay": b_delay}
            first = len(mon.wr_strobes)
            await bench.run_sequential([txn], [], f"order aw+{aw_delay} w+{w_delay} b+{b_delay}")
            n_w += 1
            assert strobes_of(mon, first) == [(word, txn["data"], FULL_STRB)]
            complete, strobe = mon.complete_edges[-1], mon.wr_strobes[-1]["edge"]
            assert strobe == complete and mon.b_rise_edges[-1] == complete + 1, (
                f"idle slave: write complete on edge {complete}, strobe after edge {strobe}, BVALID "
                f"rose on edge {mon.b_rise_edges[-1]}; expected the strobe after edge {complete} and "
                f"BVALID on edge {complete + 1}")
            r_delay = rng.choice([-1, 0, 5, 11])
            await bench.run_sequential([], [{"addr": bench.addr_of(word), "ar_delay": rng.randrange(4),
                                             "r_delay": r_delay}], "read-back")
            n_r += 1
            ar_edge, rd_edge = mon.ar_edges[-1], mon.rd_strobes[-1]["edge"]
            assert rd_edge == ar_edge and mon.r_rise_edges[-1] == ar_edge + 1, (
                f"idle slave: AR on edge {ar_edge}, read strobe after edge {rd_edge}, RVALID on edge "
                f"{mon.r_rise_edges[-1]}")

    # Every word class, reads and writes, with responses held.
    for word in regfile.mapped_words() + regfile.error_words():
        for strb in (FULL_STRB, rng.randrange(16)):
            data = bench.random_data(word)
            await bench.run_sequential([{"addr": bench.addr_of(word), "data": data, "strb": strb,
                                         "b_delay": rng.choice([-1, 3])}], [], f"write word {word:#x}")
            await bench.run_sequential([], [{"addr": bench.addr_of(word), "r_delay": rng.choice([-1, 2])}],
                                       f"read word {word:#x}")
            n_w += 1
            n_r += 1
    # The range-checked word: in range, out of range, partial strobes on the merged value.
    for data, strb in ((0xFF, 0xF), (0x100, 0xF), (0x1234, 0x1), (0x1200, 0x2), (0x80, 0x1),
                       (0xFF000000, 0x8), (0x00000000, 0xE), (0xFFFFFFFF, 0x0)):
        await bench.run_sequential([{"addr": bench.addr_of(RegFile.RANGED_WORD), "data": data, "strb": strb}],
                                   [{"addr": bench.addr_of(RegFile.RANGED_WORD), "ar_delay": 6}],
                                   f"ranged {data:#x} strb {strb:#x}")
        n_w += 1
        n_r += 1
    # Every WSTRB value on a RW word, with the merged image read back.
    for strb in range(16):
        word = rng.choice(regfile.rw_words)
        await bench.run_sequential([{"addr": bench.addr_of(word), "data": DATA_MASK ^ regfile.regs[word],
                                     "strb": strb, "aw_delay": rng.randrange(3), "w_delay": rng.randrange(3)}],
                                   [], f"strb {strb:#x}")
        await bench.run_sequential([], [{"addr": bench.addr_of(word)}], f"strb {strb:#x} read-back")
        n_w += 1
        n_r += 1

    # A read and a write of one word strobed in the same cycle: the read sees the old value.
    for _ in range(6):
        word = rng.choice(regfile.rw_words)
        old = regfile.regs[word]
        new = rng.getrandbits(32)
        bresps, rresults = await bench.hand.run(
            [{"addr": bench.addr_of(word), "data": new, "strb": FULL_STRB}], [{"addr": bench.addr_of(word)}])
        n_w += 1
        n_r += 1
        assert mon.wr_strobes[-1]["edge"] == mon.rd_strobes[-1]["edge"], "strobes not in one cycle"
        assert bresps == [OKAY] and rresults == [(old, OKAY)], (
            f"same-cycle read and write of word {word:#x}: read {rresults}, expected the old value {old:#010x}")
        assert regfile.regs[word] == new, "the write was not applied"

    # Requests offered while the previous response is held (one held behind it with OUTSTANDING 2).
    txns = [{"addr": bench.addr_of(rng.choice(regfile.rw_words)), "data": rng.getrandbits(32),
             "strb": FULL_STRB, "aw_delay": 0, "w_delay": rng.randrange(2), "b_delay": rng.choice([2, 6])}
            for _ in range(6)]
    reads = [{"addr": bench.addr_of(RegFile.RO_WORD if index % 2 else 9), "ar_delay": 0,
              "r_delay": rng.choice([1, 5])} for index in range(6)]
    await bench.run_sequential(txns, reads, "requests behind held responses")
    n_w += len(txns)
    n_r += len(reads)
    await bench.quiet()
    bench.check_counts("orders_and_errors", n_w, n_r)
    assert regfile.wo_writes > 0, "the write-only word never took a write"


@cocotb.test()
async def test_throughput_latency(dut):
    """Ready masters: one write and one read every two cycles (OUTSTANDING = 1: every three)."""
    bench = SlaveBench(dut, SEED_THROUGHPUT, "throughput_latency")
    await bench.start()
    rng, regfile, mon = bench.rng, bench.regfile, bench.monitor
    period = 2 if bench.outstanding == 2 else 3
    count = 40
    writes = [{"addr": bench.addr_of(regfile.rw_words[index % 4]), "data": rng.getrandbits(32),
               "strb": FULL_STRB} for index in range(count)]
    reads = [{"addr": bench.addr_of(regfile.rw_words[4 + index % 2])} for index in range(count)]
    await bench.run_sequential(writes, reads, "back to back")
    await bench.quiet()
    bench.check_counts("throughput", count, count)
    for name, edges in (("write strobe", [s["edge"] for s in mon.wr_strobes]),
                        ("read strobe", [s["edge"] for s in mon.rd_strobes]),
                        ("B handshake", [b["edge"] for b in mon.b_beats]),
                        ("R handshake", [r["edge"] for r in mon.r_beats]),
                        ("AW handshake", mon.aw_edges), ("AR handshake", mon.ar_edges)):
        steady = edges[2:]
        gaps = sorted(set(b - a for a, b in zip(steady, steady[1:])))
        dut._log.info("%s gaps %s (expected %d)", name, gaps, period)
        assert gaps == [period], f"{name}: cycles between events {gaps}, expected {period} throughout"
    first_write, first_read = mon.wr_strobes[0]["edge"], mon.rd_strobes[0]["edge"]
    assert first_write == mon.complete_edges[0] and first_read == mon.ar_edges[0], "first strobe late"
    # A reset in the middle of back-to-back traffic, then the same figures again.
    task = cocotb.start_soon(bench.hand.run(writes, reads))
    for _ in range(15):
        await RisingEdge(dut.clk)
    task.cancel()
    await bench.reset(2)
    mon.clear()
    await bench.run_sequential(writes, reads, "back to back after a reset")
    await bench.quiet()
    bench.check_counts("throughput after reset", count, count)
    steady = mon.aw_edges[2:]
    gaps = sorted(set(b - a for a, b in zip(steady, steady[1:])))
    assert gaps == [period], f"AW handshake gaps after the reset {gaps}, expected {period}"


@cocotb.test()
async def test_axil_master_traffic(dut):
    """cocotbext-axi AxiLiteMaster: concurrent writes and reads against the model, a reset."""
    bench = SlaveBench(dut, SEED_MASTER, "axil_master_traffic")
    await bench.start()
    rng, regfile, mon = bench.rng, bench.regfile, bench.monitor
    master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n,
                           reset_active_level=False)
    write_words = [0, 1, 2, regfile.top, RegFile.RANGED_WORD, RegFile.WO_WORD, RegFile.RO_WORD, 9]
    read_words = [3, 4, 5, RegFile.RO_WORD, RegFile.WO_WORD, regfile.top - 1]
    expect = regfile.copy()

    async def writer(count):
        for index in range(count):
            word = rng.choice(write_words)
            first = rng.randrange(4)
            length = rng.randint(1, 4 - first) if rng.random() < 0.3 else 4 - first
            if length == 4 - first and rng.random() < 0.7:
                first, length = 0, 4
            data = bench.random_data(word)
            strb = ((1 << length) - 1) << first
            resp_expected = expect.write(word, data, strb)
            payload = (data >> (8 * first)).to_bytes(4, "little")[:length]
            result = await master.write((word << 2) + first, payload)
            assert int(result.resp) == resp_expected, (
                f"write {index} to word {word:#x}: BRESP {int(result.resp)}, expected {resp_expected}")

    async def reader(count):
        for index in range(count):
            word = rng.choice(read_words)
            data, err = regfile.read_answer(word)   # read words are never written: fixed answers
            result = await master.read(word << 2, 4)
            got = int.from_bytes(result.data, "little")
            assert (got, int(result.resp)) == (data, SLVERR if err else OKAY), (
                f"read {index} of word {word:#x}: {got:#010x}/{int(result.resp)}, expected "
                f"{data:#010x}/{SLVERR if err else OKAY}")

    write_task = cocotb.start_soon(writer(80))
    read_task = cocotb.start_soon(reader(80))
    await write_task
    await read_task
    await bench.quiet()
    bench.check_counts("master traffic", 80, 80)
    for word, value in expect.regs.items():
        assert regfile.regs[word] == value, f"word {word:#x}: {regfile.regs[word]:#010x}, expected {value:#010x}"
    # A reset with a write and a read in flight; the bus model drops them.
    in_flight = [cocotb.start_soon(master.write(0, b"\x11\x22\x33\x44")),
                 cocotb.start_soon(master.read(RegFile.RO_WORD << 2, 4))]
    await RisingEdge(dut.clk)
    await bench.reset(3)
    for task in in_flight:
        task.cancel()
    mon.clear()
    expect = regfile.copy()
    write_task = cocotb.start_soon(writer(30))
    read_task = cocotb.start_soon(reader(30))
    await write_task
    await read_task
    await bench.quiet()
    bench.check_counts("master traffic after reset", 30, 30)


@cocotb.test()
async def test_reset_in_operation(dut):
    """Resets with a request held, a response held on B or R, and in a strobe cycle."""
    bench = SlaveBench(dut, SEED_RESET, "reset_in_operation")
    await bench.start()
    rng, regfile, mon = bench.rng, bench.regfile, bench.monitor
    word = regfile.rw_words[1]

    async def reset_during(writes, reads, cycles, what):
        task = cocotb.start_soon(bench.hand.run(writes, reads))
        for _ in range(cycles):
            await RisingEdge(dut.clk)
        task.cancel()
        state = await bench.reset(rng.randint(1, 3))
        dut._log.info("reset %s: %s", what, {name: state[name] for name in IDLE_IN_RESET})
        mon.clear()
        # Nothing from before the reset comes out; the slave serves new requests normally.
        for _ in range(6):
            await RisingEdge(dut.clk)
            await ReadOnly()
            for name in ("s_axil_bvalid", "s_axil_rvalid", "reg_wr_en", "reg_rd_en"):
                assert int(getattr(dut, name).value) == 0, f"{name} high after a reset ({what})"
        await RisingEdge(dut.clk)
        assert regfile.regs[word] == RegFile(bench.addr_w).regs[word], "register file not reset"
        mon.clear()
        data = rng.getrandbits(32)
        await bench.run_sequential([{"addr": bench.addr_of(word), "data": data, "strb": FULL_STRB}], [],
                                   f"write after reset ({what})")
        await bench.run_sequential([], [{"addr": bench.addr_of(word)}], f"read after reset ({what})")
        await bench.quiet()
        bench.check_counts(f"after reset ({what})", 1, 1)

    long_b = [{"addr": bench.addr_of(word), "data": 1, "strb": FULL_STRB, "b_delay": 50}]
    long_r = [{"addr": bench.addr_of(word), "r_delay": 50}]
    await reset_during(long_b, [], 6, "B held")
    await reset_during([], long_r, 6, "R held")
    await reset_during(long_b * 2, long_r * 2, 6, "B and R held, requests behind them")
    await reset_during([{"addr": bench.addr_of(word), "data": 2, "strb": FULL_STRB, "w_delay": 40}], [], 5,
                       "AW held, W missing")
    await reset_during([{"addr": bench.addr_of(word), "data": 3, "strb": FULL_STRB, "aw_delay": 40}], [], 5,
                       "W held, AW missing")
    for cycles in range(1, 4):
        await reset_during([{"addr": bench.addr_of(word), "data": 4, "strb": FULL_STRB}],
                           [{"addr": bench.addr_of(word)}], cycles, f"strobe window +{cycles}")


@cocotb.test()
async def test_random_traffic(dut):
    """Random channel delays, held responses, words and strobes on a fixed seed; resets."""
    bench = SlaveBench(dut, SEED_RANDOM, "random_traffic")
    await bench.start()
    rng, regfile, mon = bench.rng, bench.regfile, bench.monitor
    for phase in range(3):
        writes, reads = [], []
        expect = regfile.copy()
        for _ in range(RANDOM_WRITES // 3):
            word = bench.random_word()
            txn = {"addr": bench.addr_of(word), "data": bench.random_data(word),
                   "strb": FULL_STRB if rng.random() < 0.6 else rng.randrange(16),
                   "aw_delay": rng.choice([0, 0, 0, 1, 2, rng.randrange(12)]),
                   "w_delay": rng.choice([0, 0, 0, 1, 3, rng.randrange(12)]),
                   "b_delay": rng.choice([-1, -1, 0, 1, rng.randrange(8)])}
            writes.append(txn)
        for _ in range(RANDOM_READS // 3):
            reads.append({"addr": bench.addr_of(bench.random_word()),
                          "ar_delay": rng.choice([0, 0, 1, rng.randrange(10)]),
                          "r_delay": rng.choice([-1, -1, 0, 2, rng.randrange(8)])})
        exp_b = [expect.write(bench.word(t["addr"]), t["data"], t["strb"]) for t in writes]
        first_w, first_r = len(mon.wr_strobes), len(mon.rd_strobes)
        bresps, rresults = await bench.hand.run(writes, reads)
        await bench.quiet()
        # Writes are ordered: their responses follow the model in request order.
        assert bresps == exp_b, f"phase {phase}: BRESP sequence differs from the model"
        assert strobes_of(mon, first_w) == [(bench.word(t["addr"]), t["data"], t["strb"]) for t in writes]
        # Reads interleave with writes: each answer is the model's in its strobe cycle.
        rd = mon.rd_strobes[first_r:]
        assert [s["word"] for s in rd] == [bench.word(t["addr"]) for t in reads], "read strobe words"
        assert rresults == [(s["data"], SLVERR if s["err"] else OKAY) for s in rd], "read results"
        assert expect.regs == regfile.regs, f"phase {phase}: register file differs from the in-order model"
        if phase < 2:
            task = cocotb.start_soon(bench.hand.run(writes[:20], reads[:20]))
            for _ in range(rng.randint(5, 40)):
                await RisingEdge(dut.clk)
            task.cancel()
            await bench.reset(rng.randint(1, 4))
            mon.clear()


@cocotb.test()
async def test_cover_summary(dut):
    """Every cover point of this parameter set was hit by the tests above."""
    params = env_params()
    start_clock(dut.clk)
    required = required_covers(params["OUTSTANDING"])
    for name in required:
        dut._log.info("cover %s: %d", name, COVER.get(name, 0))
    await RisingEdge(dut.clk)
    missed = [name for name in required if not COVER.get(name)]
    assert not missed, f"cover points not hit: {missed}"


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_dsp_axil_slave_sim(set_name):
    run_cell("dsp_axil_slave", "test_dsp_axil_slave", set_name, PARAMETER_SETS[set_name])
