"""Unit test of hbd_sample_buf: the even-phase circular buffer, the odd-phase line and their reads.

From the specification ("Schedule and addressing", "Units and interfaces", "Power"): the arrays
sbuf_even_mem (2K slots) and sbuf_odd_mem (K slots) reset to zero asynchronously and are written
only on an edge with ctl_even_wr_en (slot ctl_even_wr_addr) or ctl_odd_wr_en (slot ctl_odd_ptr),
with ctl_wr_data. The 2L read ports are multiplexers on the address inputs (registers of
hbd_stream_ctl): lane j's port a shows slot ctl_rd_addr_a_s1[j], port b slot ctl_rd_addr_b_s1[j],
and sbuf_centre_s1 the odd slot ctl_odd_ptr, each the value before any write on the coming edge.

The inputs are driven as hbd_stream_ctl drives them: admissions alternate, even first after
reset; e(m) goes to slot we (+1 mod 2K per even admission) and o(m) to slot wo, the odd pointer
(+1 mod K per odd admission). Read addresses are free. Expected values come from a slot model and,
in the streaming case, from the sample history itself: the addresses of the specification's
formulas (a = we_m - k, b = we_m + 1 + k, centre at the odd pointer in pass 0) must read e(m-k),
e(m-2K+1+k) and o(m-K), zero before x(0).
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from hbdunit import (  # noqa: E402
    DRIVE_DELAY_PS, RAGGED, Watchdog, pack, power_up, run_unit, set_rng, to_signed, to_unsigned,
    unit_params, unpack,
)

SEED_RANDOM = 0x5B0F0001
SEED_STREAM = 0x5B0F0002
SEED_RESET = 0x5B0F0003
WATCHDOG_CYCLES = 30000

PARAMETER_SETS = {
    "nt19_l2": dict(RAGGED),
}

# Named random profiles: (admission probability per cycle, probability that a read port
# names the even slot written on the coming edge).
RANDOM_PROFILES = {
    "sparse_admissions": (0.2, 0.3),
    "dense_admissions": (0.95, 0.5),
}


class SampleBufBench:
    def __init__(self, dut, params, rng):
        self.dut = dut
        self.params = params
        self.rng = rng
        self.cycle = 0
        self.cover = {}
        self.read_a = [0] * params.L
        self.read_b = [0] * params.L
        self.reset_model()

    def hit(self, point):
        self.cover[point] = self.cover.get(point, 0) + 1

    def reset_model(self):
        """Arrays zero, phase even, both pointers 0 (as after a reset of the sequencer)."""
        self.even = [0] * self.params.EVEN_N
        self.odd = [0] * self.params.K
        self.phase = 0
        self.we = 0
        self.wo = 0

    def drive_reads(self, addr_a, addr_b):
        p = self.params
        self.read_a, self.read_b = list(addr_a), list(addr_b)
        self.dut.ctl_rd_addr_a_s1.value = pack(addr_a, p.EW)
        self.dut.ctl_rd_addr_b_s1.value = pack(addr_b, p.EW)

    def random_reads(self):
        p = self.params
        self.drive_reads([self.rng.randrange(p.EVEN_N) for _ in range(p.L)],
                         [self.rng.randrange(p.EVEN_N) for _ in range(p.L)])

    def drive_admission(self, admit, data):
        """Drive the write ports for the coming edge: the next admission (even or odd as the
        phase says) when `admit`, else enables low with random address and data."""
        dut = self.dut
        p = self.params
        kind = ("odd" if self.phase else "even") if admit else None
        dut.ctl_even_wr_en.value = int(kind == "even")
        dut.ctl_odd_wr_en.value = int(kind == "odd")
        dut.ctl_even_wr_addr.value = self.we if kind == "even" else self.rng.randrange(p.EVEN_N)
        dut.ctl_odd_ptr.value = self.wo
        dut.ctl_wr_data.value = to_unsigned(data, p.BIN)
        return kind

    def check_reads(self, where):
        p = self.params
        seen_a = unpack(int(self.dut.sbuf_rd_a_s1.value), p.BIN, p.L)
        seen_b = unpack(int(self.dut.sbuf_rd_b_s1.value), p.BIN, p.L)
        centre = int(self.dut.sbuf_centre_s1.value)
        errors = []
        for lane in range(p.L):
            for port, addrs, seen in (("a", self.read_a, seen_a), ("b", self.read_b, seen_b)):
                expected = to_unsigned(self.even[addrs[lane]], p.BIN)
                if seen[lane] != expected:
                    errors.append(f"lane {lane} port {port} slot {addrs[lane]}: expected "
                                  f"{to_signed(expected, p.BIN)} seen {to_signed(seen[lane], p.BIN)}")
        expected = to_unsigned(self.odd[self.wo], p.BIN)
        if centre != expected:
            errors.append(f"centre (odd slot {self.wo}): expected {to_signed(expected, p.BIN)} "
                          f"seen {to_signed(centre, p.BIN)}")
        assert not errors, f"cycle {self.cycle} ({where}): " + "; ".join(errors)

    async def sweep(self, where):
        """Read every even slot through the 2L ports (and the centre slot), enables low; the
        addresses move between edges, 500 ps apart, and the reads follow without an edge."""
        p = self.params
        self.drive_admission(False, self.rng.getrandbits(p.BIN))
        ports = 2 * p.L
        for base in range(0, p.EVEN_N, ports):
            slots = [(base + i) % p.EVEN_N for i in range(ports)]
            self.drive_reads(slots[:p.L], slots[p.L:])
            await ReadOnly()
            self.check_reads(f"{where}: sweep from slot {base}")
            await Timer(500, unit="ps")

    async def cycle_step(self, admit, data, where, extra_check=None):
        """Drive the write ports for the coming edge (reads already driven), check the reads
        (and `extra_check`) before the edge, take the edge and update the model."""
        kind = self.drive_admission(admit, data)
        await ReadOnly()
        self.check_reads(where)
        if extra_check is not None:
            extra_check()
        in_reset = not int(self.dut.rst_n.value)
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        if kind is not None and not in_reset:
            p = self.params
            if kind == "even":
                self.even[self.we] = data
                self.we = (self.we + 1) % p.EVEN_N
            else:
                self.odd[self.wo] = data
                self.wo = (self.wo + 1) % p.K
            self.phase ^= 1
        await Timer(DRIVE_DELAY_PS, unit="ps")
        return kind


async def start(dut, seed):
    params = unit_params()
    await power_up(dut, [dut.ctl_even_wr_en, dut.ctl_odd_wr_en, dut.ctl_even_wr_addr, dut.ctl_odd_ptr,
                         dut.ctl_wr_data, dut.ctl_rd_addr_a_s1, dut.ctl_rd_addr_b_s1])
    return params, SampleBufBench(dut, params, set_rng(seed))


def random_sample(rng, params):
    if rng.random() < 0.2:
        return rng.choice([-(1 << (params.BIN - 1)), (1 << (params.BIN - 1)) - 1, -1, 1])
    return to_signed(rng.getrandbits(params.BIN), params.BIN)


async def reset_in_operation(dut, bench, where):
    """rst_n falls between edges: both arrays read zero 1 ns later, without an edge; two edges
    in reset with writes offered (ignored), release between edges."""
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    bench.reset_model()
    await bench.sweep(f"{where}: 1 ns after rst_n fell, no edge")
    for _ in range(2):
        bench.random_reads()
        bench.dut.ctl_even_wr_en.value = 1
        bench.dut.ctl_even_wr_addr.value = 0
        bench.dut.ctl_odd_wr_en.value = 0
        bench.dut.ctl_odd_ptr.value = 0
        bench.dut.ctl_wr_data.value = to_unsigned(random_sample(bench.rng, bench.params) | 1,
                                                  bench.params.BIN)
        await RisingEdge(dut.clk)
        await Timer(DRIVE_DELAY_PS, unit="ps")
    await bench.sweep(f"{where}: in reset after two edges with a write offered")
    dut.rst_n.value = 1
    bench.hit("reset_in_operation")


@cocotb.test()
async def test_random_admissions_and_reads(dut):
    """Reset values; admissions at random times, 2L random reads and the centre every cycle."""
    params, bench = await start(dut, SEED_RANDOM)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_random_admissions_and_reads")
    rng = bench.rng
    await bench.sweep("after reset")
    for name, (admit_prob, collide_prob) in RANDOM_PROFILES.items():
        for _ in range(1500):
            admit = rng.random() < admit_prob
            bench.random_reads()
            if admit and not bench.phase and rng.random() < collide_prob:
                read_a, read_b = list(bench.read_a), list(bench.read_b)
                read_a[rng.randrange(params.L)] = bench.we
                read_b[rng.randrange(params.L)] = bench.we
                bench.drive_reads(read_a, read_b)
                bench.hit("read_slot_being_written")
            if admit and bench.phase:
                bench.hit("centre_slot_being_written")
            if len(set(bench.read_a + bench.read_b)) < 2 * params.L:
                bench.hit("same_slot_on_two_ports")
            await bench.cycle_step(admit, random_sample(rng, params), name)
        await bench.sweep(f"after {name}")
    for point in ("read_slot_being_written", "centre_slot_being_written", "same_slot_on_two_ports"):
        assert bench.cover.get(point), f"cover point {point} not hit"
    watchdog.cancel()


@cocotb.test()
async def test_stream_addressing(dut):
    """The buffer driven as the sequencer drives it: every read is the sample the formulas name."""
    params, bench = await start(dut, SEED_STREAM)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_stream_addressing")
    rng = bench.rng
    p = params
    k_count, two_k = p.K, p.EVEN_N
    outputs = 3 * two_k + 5
    for run in range(2):
        even, odd = [], []          # e(m), o(m) in admission order
        for m in range(outputs):
            # Even admission of e(m) at slot we (the reads show the old contents on this edge).
            we_m = bench.we
            bench.random_reads()
            sample = random_sample(rng, p)
            assert await bench.cycle_step(True, sample, f"run {run}: admission of e({m})") == "even"
            even.append(sample)
            # Passes of output m: lane j of pass p serves k = p*L + j; o(m) is written at the
            # odd pointer on the edge that ends pass 0's fetch, where the centre is read.
            for pass_idx in range(p.P):
                read_a, read_b, wanted = [], [], []
                for lane in range(p.L):
                    k = pass_idx * p.L + lane      # a disabled lane (k >= K) reads any slot
                    read_a.append((we_m - k) % two_k)
                    read_b.append((we_m + 1 + k) % two_k)
                    wanted.append(k)
                bench.drive_reads(read_a, read_b)
                sample = random_sample(rng, p)

                def check_history(m=m, pass_idx=pass_idx, wanted=wanted):
                    seen_a = unpack(int(dut.sbuf_rd_a_s1.value), p.BIN, p.L, signed=True)
                    seen_b = unpack(int(dut.sbuf_rd_b_s1.value), p.BIN, p.L, signed=True)
                    for lane, k in enumerate(wanted):
                        if k >= k_count:
                            continue
                        e_a = even[m - k] if m - k >= 0 else 0
                        e_b = even[m - 2 * k_count + 1 + k] if m - 2 * k_count + 1 + k >= 0 else 0
                        assert (seen_a[lane], seen_b[lane]) == (e_a, e_b), (
                            f"run {run}: output {m} pass {pass_idx} lane {lane} (k = {k}): read "
                            f"({seen_a[lane]}, {seen_b[lane]}), expected e(m-k) = {e_a}, "
                            f"e(m-2K+1+k) = {e_b}")
                    if pass_idx == 0:
                        centre = to_signed(int(dut.sbuf_centre_s1.value), p.BIN)
                        expected = odd[m - k_count] if m - k_count >= 0 else 0
                        assert centre == expected, (
                            f"run {run}: output {m}: centre {centre}, expected o(m-K) = {expected}")
                        bench.hit("centre_checked")

                kind = await bench.cycle_step(pass_idx == 0, sample,
                                              f"run {run}: output {m} pass {pass_idx}",
                                              extra_check=check_history)
                if kind == "odd":
                    odd.append(sample)
            # Now and then a gap of a few idle cycles: the buffer holds.
            for _ in range(rng.choice([0, 0, 0, 1, 3])):
                bench.random_reads()
                await bench.cycle_step(False, random_sample(rng, p), f"run {run}: gap after {m}")
        await bench.sweep(f"run {run}: end")
        if run == 0:
            await reset_in_operation(dut, bench, "between runs")
            await RisingEdge(dut.clk)
            await Timer(DRIVE_DELAY_PS, unit="ps")
    assert bench.cover.get("centre_checked", 0) == 2 * outputs
    watchdog.cancel()


@cocotb.test()
async def test_reset_in_operation(dut):
    """rst_n clears both arrays without a clock edge; writes offered in reset are ignored."""
    params, bench = await start(dut, SEED_RESET)
    watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, "test_reset_in_operation")
    rng = bench.rng
    for round_index in range(3):
        for _ in range(3 * params.EVEN_N + round_index):
            bench.random_reads()
            await bench.cycle_step(rng.random() < 0.8, random_sample(rng, params),
                                   f"round {round_index}: fill")
        await bench.sweep(f"round {round_index}: filled")
        assert any(bench.even) and any(bench.odd)
        await reset_in_operation(dut, bench, f"round {round_index}")
        # After release the history restarts: the odd line reads zero until rewritten.
        for _ in range(2 * params.K + 2):
            bench.random_reads()
            await bench.cycle_step(True, random_sample(rng, params), f"round {round_index}: restart")
    assert bench.cover.get("reset_in_operation") == 3
    watchdog.cancel()


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_hbd_sample_buf_sim(set_name):
    run_unit("hbd_sample_buf", set_name, PARAMETER_SETS[set_name])
