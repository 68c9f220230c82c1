"""Gate-level checks of a release: the synthesised netlist of fir_top on Icarus with the ASAP7 cell models.

Icarus starts every net and flop at X. One test shows that every control output is 0 or 1 from the
moment aresetn falls and that the readies rise on the third edge after it rises; the other programs
a tap set over AXI4-Lite and streams random samples under random backpressure, bit for bit against
the model. Only ports are observed: a netlist has no internal observation points.
"""

import json
import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.simtime import get_sim_time
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

TESTS_DIR = Path(__file__).resolve().parents[1]
for folder in ("common", "model", "top", "gate"):
    sys.path.insert(0, str(TESTS_DIR / folder))
sys.path.insert(0, str(TESTS_DIR.parent / "lib"))

import firsim  # noqa: E402
from fir_model import to_signed, to_unsigned  # noqa: E402
from fir_tb import (  # noqa: E402
    CLOCK_PERIOD_NS, COMMIT_START, READY_RISE_EDGE, REG_COEFF_BASE, REG_COMMIT, REG_QOUT, REG_STATUS,
    RESP_OKAY, STATUS_BUSY, STATUS_POLL_LIMIT, Epoch, Watchdog, burst_pause, check_outputs,
    params_from_env, random_samples, random_taps)

NETLIST = firsim.REPO / "build" / "pnr" / "fir" / "results" / "asap7" / "fir_top" / "base" / "1_2_yosys.v"
BUILD_DIR = firsim.REPO / "build" / "gate"
STDCELL_SUBDIR = Path("platforms") / "asap7" / "verilog" / "stdcell"

SEED_RESET_FROM_X = 0x6A7E0001
SEED_PROGRAM_STREAM = 0x6A7E0002
SIM_SEED = 20261219
GATE_TESTS = ["test_reset_from_x", "test_program_and_stream"]

CONTROL_OUTPUTS = ("s_axis_tready", "m_axis_tvalid", "s_axil_awready", "s_axil_wready", "s_axil_bvalid",
                   "s_axil_bresp", "s_axil_arready", "s_axil_rvalid", "s_axil_rresp")
READY_OUTPUTS = ("s_axis_tready", "s_axil_awready", "s_axil_wready", "s_axil_arready")
VALID_OUTPUTS = ("m_axis_tvalid", "s_axil_bvalid", "s_axil_rvalid")
MANAGER_VALIDS = ("s_axis_tvalid", "s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid")
SUBORDINATE_READIES = ("m_axis_tready", "s_axil_bready", "s_axil_rready")

UNDRIVEN_NS = 3              # time from X before aresetn is driven low
RESET_HOLD_EDGES = 4         # edges with aresetn low
SETTLE_EDGES = 5             # idle edges checked after the readies rose
FIRST_STREAM_SAMPLES = 300
RESET_STREAM_SAMPLES = 100
RESET_AFTER_SAMPLES = 40     # samples of the second burst accepted before the mid-stream reset
SECOND_STREAM_SAMPLES = 200


def check_controls(dut, when, readies=None, valids=None):
    """Every control output 0/1; optionally every ready and every valid at the given level."""
    unknown = {name: str(getattr(dut, name).value) for name in CONTROL_OUTPUTS
               if not getattr(dut, name).value.is_resolvable}
    assert not unknown, f"{when}: control outputs not 0/1: {unknown}"
    for names, level in ((READY_OUTPUTS, readies), (VALID_OUTPUTS, valids)):
        if level is not None:
            seen = {name: int(getattr(dut, name).value) for name in names}
            assert all(value == level for value in seen.values()), f"{when}: {seen}, expected all {level}"


class ControlWatch:
    """Records every change of a control output to a value with an X or Z bit."""

    def __init__(self, dut):
        self.dut = dut
        self.violations = []

    def start(self):
        for name in CONTROL_OUTPUTS:
            cocotb.start_soon(self._watch(getattr(self.dut, name)))

    async def _watch(self, signal):
        while True:
            await signal.value_change
            if not signal.value.is_resolvable:
                self.violations.append(f"{signal._name} = {signal.value} at {get_sim_time('ns')} ns")

    def check(self):
        assert not self.violations, f"control outputs went X or Z: {self.violations[:10]}"


async def hold_and_release_reset(dut, rng, watch=None):
    """aresetn is low: hold it, release it between edges and check every edge up to the third.

    Control outputs are known throughout; readies and valids are low in reset; the readies rise on
    the third edge after aresetn rises (specification, "Reset") and the valids stay low. `watch`,
    if given, starts once the outputs have settled in reset.
    """
    await Timer(1, unit="ns")
    check_controls(dut, "1 ns after aresetn fell", readies=0, valids=0)
    if watch is not None:
        watch.start()
    for edge in range(1, RESET_HOLD_EDGES + 1):
        await RisingEdge(dut.aclk)
        await ReadOnly()
        check_controls(dut, f"edge {edge} with aresetn low", readies=0, valids=0)
    await FallingEdge(dut.aclk)
    await Timer(rng.randint(1, CLOCK_PERIOD_NS // 2 - 1), unit="ns")
    dut.aresetn.value = 1
    for edge in range(1, READY_RISE_EDGE + 1):
        await RisingEdge(dut.aclk)
        await ReadOnly()
        check_controls(dut, f"edge {edge} after aresetn rose", readies=int(edge == READY_RISE_EDGE), valids=0)


class StreamLog:
    """s_axis and m_axis handshakes seen at the ports, one Epoch per reset.

    A value pair seen after edge e is a handshake on edge e+1, unless a reset fell in between.
    """

    def __init__(self, dut, params):
        self.dut = dut
        self.params = params
        self.edge = 0
        self.generation = 0
        self.epoch = Epoch(0)

    def new_epoch(self):
        old = self.epoch
        self.generation += 1
        self.epoch = Epoch(self.edge)
        return old

    async def run(self):
        dut = self.dut
        pending = None
        while True:
            await RisingEdge(dut.aclk)
            self.edge += 1
            if pending is not None and pending[0] == self.generation and str(dut.aresetn.value) == "1":
                self._apply(pending[1], pending[2])
            pending = None
            await ReadOnly()
            if str(dut.aresetn.value) == "1":
                pending = (self.generation, *self._sample())

    def _sample(self):
        dut = self.dut
        s_data = m_data = None
        if int(dut.s_axis_tvalid.value) and int(dut.s_axis_tready.value):
            s_data = int(dut.s_axis_tdata.value)
        if int(dut.m_axis_tvalid.value) and int(dut.m_axis_tready.value):
            value = dut.m_axis_tdata.value
            assert value.is_resolvable, f"edge {self.edge + 1}: m_axis_tdata {value} on a handshake"
            m_data = int(value)
        return s_data, m_data

    def _apply(self, s_data, m_data):
        if s_data is not None:
            self.epoch.s_edges.append(self.edge)
            self.epoch.samples.append(to_signed(s_data, self.params.BIN))
        if m_data is not None:
            self.epoch.m_edges.append(self.edge)
            self.epoch.words.append(m_data)


class GateTb:
    """fir_top netlist with the cocotbext-axi bus models and a port-only stream log."""

    def __init__(self, dut, seed, watchdog_cycles, name):
        self.dut = dut
        self.params = params_from_env()
        self.rng = random.Random(seed)
        self.watchdog = Watchdog(dut.aclk, watchdog_cycles, name)
        self.master = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.aclk, dut.aresetn,
                                    reset_active_level=False)
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_axis"), dut.aclk, dut.aresetn,
                                      reset_active_level=False, byte_lanes=1)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_axis"), dut.aclk, dut.aresetn,
                                  reset_active_level=False, byte_lanes=1)
        self.log = StreamLog(dut, self.params)
        self.watch = ControlWatch(dut)

    async def power_up(self):
        """aresetn falls from X before the clock starts; hold, release and check the readies."""
        await Timer(UNDRIVEN_NS, unit="ns")
        self.dut.aresetn.value = 0
        cocotb.start_soon(self.log.run())
        Clock(self.dut.aclk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
        await hold_and_release_reset(self.dut, self.rng, self.watch)

    async def reset(self):
        """aresetn falls between two edges; returns the epoch it ended."""
        await RisingEdge(self.dut.aclk)
        await Timer(self.rng.randint(1, CLOCK_PERIOD_NS - 1), unit="ns")
        self.dut.aresetn.value = 0
        self.source.clear()
        old = self.log.new_epoch()
        await hold_and_release_reset(self.dut, self.rng)
        self.sink.clear()
        return old

    async def write_ok(self, addr, value):
        result = await self.master.write(addr, to_unsigned(value, 32).to_bytes(4, "little"))
        assert int(result.resp) == RESP_OKAY, f"write 0x{addr:03x}: resp {int(result.resp)}, expected OKAY"

    async def read_ok(self, addr):
        result = await self.master.read(addr, 4)
        assert int(result.resp) == RESP_OKAY, f"read 0x{addr:03x}: resp {int(result.resp)}, expected OKAY"
        return int.from_bytes(result.data, "little")

    async def check_registers(self, taps, qout):
        """STATUS 0, QOUT and every shadow tap (sign-extended to 32 bits) read back as expected."""
        status = await self.read_ok(REG_STATUS)
        assert status == 0, f"STATUS 0x{status:x}, expected 0"
        read_qout = await self.read_ok(REG_QOUT)
        assert read_qout == qout, f"QOUT {read_qout}, expected {qout}"
        for index, tap in enumerate(taps):
            image = await self.read_ok(REG_COEFF_BASE + 4 * index)
            assert image == to_unsigned(tap, 32), f"COEFF[{index}] reads 0x{image:08x}, expected {tap}"

    async def load_bank(self, taps, qout):
        """Program the shadow bank, read it back, commit and poll STATUS until the swap."""
        for index, tap in enumerate(taps):
            await self.write_ok(REG_COEFF_BASE + 4 * index, tap)
        await self.write_ok(REG_QOUT, qout)
        await self.check_registers(taps, qout)
        await self.write_ok(REG_COMMIT, COMMIT_START)
        for _ in range(STATUS_POLL_LIMIT):
            status = await self.read_ok(REG_STATUS)
            if not status & STATUS_BUSY:
                assert status == 0, f"STATUS 0x{status:x} after committing a set within the bound"
                return
        raise AssertionError(f"STATUS.BUSY still 1 after {STATUS_POLL_LIMIT} reads")

    def send(self, count):
        for sample in random_samples(self.params, self.rng, count):
            self.source.send_nowait(AxiStreamFrame(tdata=[to_unsigned(sample, self.params.BIN)]))

    def set_random_flow(self):
        self.source.set_pause_generator(burst_pause(self.rng, 0.3, 6))
        self.sink.set_pause_generator(burst_pause(self.rng, 0.3, 6))

    async def wait_accepted(self, count, limit_cycles):
        for _ in range(limit_cycles):
            if len(self.log.epoch.samples) >= count:
                return
            await RisingEdge(self.dut.aclk)
        raise AssertionError(f"{len(self.log.epoch.samples)} of {count} samples accepted in {limit_cycles} cycles")

    async def drain(self, limit_cycles):
        """Wait until the source is empty and every accepted sample has left on m_axis."""
        quiet_edges = 0
        for _ in range(limit_cycles):
            await RisingEdge(self.dut.aclk)
            epoch = self.log.epoch
            if self.source.empty() and self.source.idle() and len(epoch.words) == len(epoch.samples):
                quiet_edges += 1
                if quiet_edges > self.params.latency + 2:
                    return
            else:
                quiet_edges = 0
        raise AssertionError(f"drain: {len(self.log.epoch.words)} outputs for {len(self.log.epoch.samples)} "
                             f"inputs after {limit_cycles} cycles")


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_reset_from_x(dut):
    """From X: control outputs known in reset and after it, readies up on the third edge."""
    rng = random.Random(SEED_RESET_FROM_X)
    Watchdog(dut.aclk, RESET_HOLD_EDGES + READY_RISE_EDGE + SETTLE_EDGES + 10, "test_reset_from_x")
    await Timer(UNDRIVEN_NS, unit="ns")
    before = {name: str(getattr(dut, name).value) for name in CONTROL_OUTPUTS}
    dut._log.info(f"before reset, every input undriven: {before}")
    # Managers hold their valids low in reset (AXI); data, address and strobe inputs stay undriven.
    dut.aresetn.value = 0
    for name in MANAGER_VALIDS:
        getattr(dut, name).value = 0
    for name in SUBORDINATE_READIES:
        getattr(dut, name).value = 1
    Clock(dut.aclk, CLOCK_PERIOD_NS, unit="ns").start(start_high=False)
    watch = ControlWatch(dut)
    await hold_and_release_reset(dut, rng, watch)
    for edge in range(READY_RISE_EDGE + 1, READY_RISE_EDGE + SETTLE_EDGES + 1):
        await RisingEdge(dut.aclk)
        await ReadOnly()
        check_controls(dut, f"edge {edge} after aresetn rose, idle", readies=1, valids=0)
    watch.check()


# --------------------------------------------------------------------------------------------
@cocotb.test()
async def test_program_and_stream(dut):
    """Program, commit, stream with random backpressure, reset mid-stream, again: bit-exact outputs."""
    tb = GateTb(dut, SEED_PROGRAM_STREAM, 60000, "test_program_and_stream")
    params, rng = tb.params, tb.rng
    drain_limit = 1000 + 50 * params.latency
    await tb.power_up()
    await tb.check_registers([0] * params.N, params.qout_reset)

    taps = random_taps(params, rng)
    await tb.load_bank(taps, params.qout_reset)
    tb.set_random_flow()
    tb.send(FIRST_STREAM_SAMPLES)
    await tb.drain(FIRST_STREAM_SAMPLES * 4 * params.P + drain_limit)
    check_outputs(params, tb.log.epoch, taps, params.qout_reset, label="first stream")
    dut._log.info(f"first stream: {len(tb.log.epoch.words)} outputs match the model")

    first_count = len(tb.log.epoch.samples)
    tb.send(RESET_STREAM_SAMPLES)
    await tb.wait_accepted(first_count + RESET_AFTER_SAMPLES, RESET_STREAM_SAMPLES * 4 * params.P)
    old = await tb.reset()
    assert len(old.samples) > len(old.words), "no sample in flight at the mid-stream reset"
    check_outputs(params, old, taps, params.qout_reset, complete=False, label="before the reset")
    await tb.check_registers([0] * params.N, params.qout_reset)

    taps = random_taps(params, rng)
    qout = rng.randint(params.qout_reset - 4, params.qout_reset)
    await tb.load_bank(taps, qout)
    tb.send(SECOND_STREAM_SAMPLES)
    await tb.drain(SECOND_STREAM_SAMPLES * 4 * params.P + drain_limit)
    check_outputs(params, tb.log.epoch, taps, qout, label="after the reset")
    dut._log.info(f"after the reset: {len(tb.log.epoch.words)} outputs match the model (Qout {qout})")
    tb.watch.check()


# --------------------------------------------------------------------------------------------
def stdcell_models():
    """The platform's RVT cell models and its empty physical-only cells, read where they lie."""
    flow_home = os.environ.get("FLOW_HOME")
    assert flow_home, "FLOW_HOME is not set: the ASAP7 cell models are in the OpenROAD flow's platform folder"
    folder = Path(flow_home) / STDCELL_SUBDIR
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    missing = [str(model) for model in models if not model.is_file()]
    assert len(models) > 1 and not missing, f"ASAP7 cell models missing in {folder}: {missing}"
    return models


@pytest.mark.parametrize("testcase", GATE_TESTS)
def test_gate_sim(testcase):
    """Build the netlist and run one cocotb test in a simulation of its own, so each starts from X."""
    assert NETLIST.is_file(), f"no synthesised netlist at {NETLIST.relative_to(firsim.REPO)}: run make pnr first"
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    runner = get_runner("icarus")
    runner.build(
        sources=[str(NETLIST)] + [str(model) for model in stdcell_models()],
        hdl_toplevel="fir_top",
        timescale=("1ns", "1ps"),
        build_dir=str(BUILD_DIR),
        always=True,
        log_file=str(BUILD_DIR / "build.log"),
    )
    results_xml = BUILD_DIR / f"{testcase}.xml"
    if results_xml.exists():
        results_xml.unlink()
    runner.test(
        hdl_toplevel="fir_top",
        test_module="test_gate",
        testcase=testcase,
        build_dir=str(BUILD_DIR),
        test_dir=str(BUILD_DIR),
        seed=SIM_SEED,
        extra_env={"FIR_PARAMS": json.dumps(firsim.DEFAULT_PARAMS)},
        results_xml=str(results_xml),
        log_file=str(BUILD_DIR / f"{testcase}.log"),
    )
    num_tests, num_failed = get_results(results_xml)
    assert num_tests == 1, f"{testcase}: {num_tests} cocotb tests ran, expected 1"
    assert num_failed == 0, (f"{testcase} failed on the gate-level netlist "
                             f"(see {(BUILD_DIR / f'{testcase}.log').relative_to(firsim.REPO)})")
