"""Unit test of fir_sample_buf against a list model of the N-entry sample history.

From doc/fir/spec.rst ("Units and their interfaces", "Reset"): the array is reset to zero
asynchronously, written only when ctl_buf_wr_en is high at a rising edge, and each of the L
read ports is a combinational multiplexer on its registered address.
"""

import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from unitbench import (  # noqa: E402
    clog2, edge_then_settle, env_params, run_unit, start_clock, watchdog, with_defaults,
)

WATCHDOG_CYCLES = 20000

PARAMETER_SETS = {
    "default": {},
    "n33_l4": {"N": 33, "L": 4},
    "n4_l4": {"N": 4, "L": 4},
}

# Named seeds of the random cases: (seed, write probability).
RANDOM_PROFILES = {
    "sparse_writes": (9101, 0.2),
    "dense_writes": (9102, 0.9),
}


class Bench:
    def __init__(self, dut, name, seed):
        self.dut = dut
        self.name = name
        params = env_params()
        self.n = params["N"]
        self.lanes = params["L"]
        self.bin_w = params["BIN"]
        self.aw = clog2(self.n)
        self.rng = random.Random(seed)
        self.mem = None  # unknown until the first reset
        self.cycle = 0
        self.writes = 0
        self.same_address_reads = 0
        self.read_addrs = [0] * self.lanes
        dut.rst_n.value = 0
        dut.ctl_buf_wr_en.value = 0
        dut.ctl_buf_wr_addr.value = 0
        dut.ctl_buf_wr_data.value = 0
        dut.ctl_buf_rd_addr_s1.value = 0
        start_clock(dut.clk)
        cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, name))

    def drive_reads(self, addrs):
        self.read_addrs = list(addrs)
        packed = 0
        for lane, addr in enumerate(addrs):
            packed |= addr << (lane * self.aw)
        self.dut.ctl_buf_rd_addr_s1.value = packed

    def check_reads(self, where):
        packed = int(self.dut.sbuf_rd_data_s1.value)
        mask = (1 << self.bin_w) - 1
        for lane, addr in enumerate(self.read_addrs):
            seen = (packed >> (lane * self.bin_w)) & mask
            expected = self.mem[addr]
            assert seen == expected, (
                f"{self.name}: cycle {self.cycle} ({where}): lane {lane} address {addr}: "
                f"expected {expected:#x} seen {seen:#x}")

    async def sweep_all(self, where):
        """Read every entry through the L ports, 500 ps per step, no clock edge needed."""
        self.dut.ctl_buf_wr_en.value = 0
        for base in range(0, self.n, self.lanes):
            self.drive_reads([(base + lane) % self.n for lane in range(self.lanes)])
            await Timer(500, unit="ps")
            self.check_reads(where)

    async def reset(self, cycles, write_during_reset):
        """Assert rst_n between edges: all entries read zero at once; writes in reset are ignored."""
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        self.mem = [0] * self.n
        await Timer(1, unit="ns")
        await self.sweep_all("just after an asynchronous reset assertion")
        for _ in range(cycles):
            if write_during_reset:
                self.dut.ctl_buf_wr_en.value = 1
                self.dut.ctl_buf_wr_addr.value = self.rng.randrange(self.n)
                self.dut.ctl_buf_wr_data.value = self.rng.getrandbits(self.bin_w) | 1
            await edge_then_settle(self.dut.clk)
            self.cycle += 1
        self.dut.ctl_buf_wr_en.value = 0
        await Timer(1, unit="ns")
        await self.sweep_all("in reset after write attempts")
        await edge_then_settle(self.dut.clk)
        self.cycle += 1
        self.dut.rst_n.value = 1

    async def run_cycle(self, wr_en, wr_addr, wr_data, read_addrs, mid_cycle_addrs=None):
        """One cycle from just after an edge: reads checked before the edge, write after."""
        self.dut.ctl_buf_wr_en.value = wr_en
        self.dut.ctl_buf_wr_addr.value = wr_addr
        self.dut.ctl_buf_wr_data.value = wr_data
        self.drive_reads(read_addrs)
        if mid_cycle_addrs is not None:
            await Timer(2, unit="ns")
            self.check_reads("first read addresses, mid cycle")
            self.drive_reads(mid_cycle_addrs)
        await ReadOnly()
        self.check_reads("before edge")
        if wr_en and wr_addr in self.read_addrs:
            self.same_address_reads += 1
        await edge_then_settle(self.dut.clk)
        self.cycle += 1
        if wr_en:
            self.mem[wr_addr] = wr_data
            self.writes += 1

    def random_addrs(self):
        return [self.rng.randrange(self.n) for _ in range(self.lanes)]

    async def start(self):
        await Timer(1, unit="ns")
        self.mem = [0] * self.n
        await self.sweep_all("rst_n low from time 0")
        for _ in range(2):
            await edge_then_settle(self.dut.clk)
            self.cycle += 1
        self.dut.rst_n.value = 1


@cocotb.test()
async def test_reset_clears_all(dut):
    """Random power-up contents; reset reads zero everywhere, also after a fill and mid-cycle."""
    bench = Bench(dut, "reset_clears_all", 9100)
    await bench.start()
    for fill in range(3):
        for addr in range(bench.n):
            await bench.run_cycle(1, addr, bench.rng.getrandbits(bench.bin_w) | 1, bench.random_addrs())
        await bench.sweep_all(f"after fill {fill}")
        await bench.reset(2 + fill, write_during_reset=True)
        await bench.sweep_all(f"after reset {fill}")


@cocotb.test()
async def test_write_only_with_enable(dut):
    """Directed: wr_en low never writes whatever the address and data; each slot written once."""
    bench = Bench(dut, "write_only_with_enable", 9103)
    await bench.start()
    for _ in range(200):
        await bench.run_cycle(0, bench.rng.randrange(bench.n), bench.rng.getrandbits(bench.bin_w),
                              bench.random_addrs())
    await bench.sweep_all("after 200 cycles of wr_en low")
    for addr in range(bench.n):
        value = (addr * 37 + 5) & ((1 << bench.bin_w) - 1)
        await bench.run_cycle(1, addr, value, [addr] * bench.lanes)
        # read-during-write of the same slot: old value before the edge, new after it
        await bench.run_cycle(0, addr, 0, [addr] * bench.lanes)
    await bench.sweep_all("after writing every slot")
    await bench.reset(2, write_during_reset=False)
    for _ in range(50):
        await bench.run_cycle(0, bench.rng.randrange(bench.n), bench.rng.getrandbits(bench.bin_w),
                              bench.random_addrs())
    await bench.sweep_all("after reset and wr_en low")
    assert bench.same_address_reads >= bench.n, "read-during-write never exercised"


@cocotb.test()
async def test_random_access(dut):
    """Random writes and reads on named seeds against the list model, reset in the middle."""
    bench = None
    for profile, (seed, write_prob) in RANDOM_PROFILES.items():
        if bench is None:
            bench = Bench(dut, f"random_{profile}", seed)
            await bench.start()
        else:
            bench.name = f"random_{profile}"
            bench.rng = random.Random(seed)
        for cycle in range(1500):
            mid = bench.random_addrs() if bench.rng.random() < 0.1 else None
            await bench.run_cycle(int(bench.rng.random() < write_prob), bench.rng.randrange(bench.n),
                                  bench.rng.getrandbits(bench.bin_w), bench.random_addrs(), mid)
            if cycle == 750:
                await bench.reset(bench.rng.randint(1, 3), write_during_reset=True)
        await bench.sweep_all(f"end of {profile}")
    assert bench.writes > 1000 and bench.same_address_reads > 0, "random access coverage too low"


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_fir_sample_buf_sim(set_name):
    run_unit(["fir_sample_buf"], "fir_sample_buf", "test_fir_sample_buf", "ut1_fir_sample_buf", set_name,
             with_defaults(PARAMETER_SETS[set_name]), seed=9100)
