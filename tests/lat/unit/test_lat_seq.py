"""Unit test of lat_seq: admission, the issue rule of every engine, advance, the add and output
enables, the waited flag and the admission register, cycle by cycle against the control model.

From the specification ("Wavefront schedule", "Equalization and full load", "Flow control"): the
unit sits between the input buffer and lat_out; the test closes the loop with models of the two
buffers and of lat_out, drives random source gaps and m_axis stalls, and compares every output
of every cycle with the model, with an asynchronous reset in the middle of the traffic.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
sys.path.insert(0, str(Path(__file__).resolve().parent))
from latsim import run_unit, with_defaults  # noqa: E402
from lat_model import to_unsigned  # noqa: E402
from lat_sched import OutModel, SeqModel, SkidModel  # noqa: E402
from latunit import Watchdog, pulse_reset, rng_for, settle, stage_index_width, start_unit, unpack  # noqa: E402

SEED_RANDOM = 0x1A7E1001
WATCHDOG_CYCLES = 20000
RANDOM_CYCLES = 3000

# One set (the suite's CPU budget): three engines of three stages, the last with one, so the
# continue, enter and hold slots all occur; a single engine runs in the top-level sets.
PARAMETER_SETS = {
    "m7_e3": {"M": 7, "E": 3},
}


def fresh_models(params):
    inbuf = SkidModel()
    inbuf.out_of_reset = True
    outbuf = SkidModel()
    outbuf.out_of_reset = True
    return SeqModel(params), OutModel(), inbuf, outbuf


@cocotb.test()
async def test_lat_seq_random(dut):
    """Random traffic and stalls: every cycle's pop, advance, issues and enables as modelled."""
    inputs = {"inbuf_valid": 0, "inbuf_data": 0, "out_push_valid": 0, "outbuf_ready": 1}
    params = await start_unit(dut, inputs)
    Watchdog(dut.clk, WATCHDOG_CYCLES, "test_lat_seq_random")
    rng = rng_for(SEED_RANDOM)
    jw = stage_index_width(params)
    seq, out, inbuf, outbuf = fresh_models(params)
    eu = seq.eu
    stats = {"pops": 0, "stalls": 0, "issues": 0, "waited": 0, "pushes": 0}
    next_sample = 0
    for cycle in range(RANDOM_CYCLES):
        if cycle == RANDOM_CYCLES // 2:
            await pulse_reset(dut, rng)
            seq, out, inbuf, outbuf = fresh_models(params)
        phase = (cycle // 300) % 4
        s_valid = rng.random() < (0.3, 0.8, 1.0, 0.5)[phase]
        m_ready = rng.random() < (0.9, 0.3, 1.0, 0.05)[phase]
        head = inbuf.head
        drive = {
            "inbuf_valid": int(inbuf.out_valid),
            "inbuf_data": to_unsigned(head[1], params.BIN) if head else rng.getrandbits(params.BIN),
            "out_push_valid": int(out.push_valid),
            "outbuf_ready": int(outbuf.in_ready),
        }
        for name, value in drive.items():
            getattr(dut, name).value = value
        await ReadOnly()
        expected = seq.outputs(inbuf.out_valid, out.push_valid, outbuf.in_ready)
        where = f"cycle {cycle}"
        advance = int(dut.seq_advance.value)
        assert advance == int(expected["advance"]), f"{where}: seq_advance {advance}, expected {int(expected['advance'])}"
        pop = int(dut.seq_inbuf_pop.value) & drive["inbuf_valid"]
        assert pop == int(expected["pop"]), f"{where}: admission {pop}, expected {int(expected['pop'])}"
        valid = [int(dut.seq_valid_s0.value) >> engine & 1 for engine in range(eu)]
        assert valid == [int(v) for v in expected["valid_s0"]], (
            f"{where}: seq_valid_s0 {valid}, expected {[int(v) for v in expected['valid_s0']]}")
        stages = unpack(dut.seq_stage_s0.value, jw, eu)
        for engine in range(eu):
            if valid[engine]:
                assert stages[engine] == expected["stage_s0"][engine], (
                    f"{where}: engine {engine} issues stage {stages[engine]}, expected {expected['stage_s0'][engine]}")
        mul = [int(dut.seq_mul_en_s0.value) >> engine & 1 for engine in range(eu)]
        add = [int(dut.seq_add_en_s1.value) >> engine & 1 for engine in range(eu)]
        assert mul == [int(v) for v in expected["mul_en"]], f"{where}: seq_mul_en_s0 {mul}"
        assert add == [int(v) for v in expected["add_en"]], f"{where}: seq_add_en_s1 {add}"
        out_en = int(dut.seq_out_en_s2.value)
        assert out_en == int(expected["out_en"]), f"{where}: seq_out_en_s2 {out_en}"
        if out_en:
            waited = int(dut.seq_out_waited_s2.value)
            assert waited == int(expected["out_waited"]), f"{where}: seq_out_waited_s2 {waited}"
            stats["waited"] += waited
        if seq.x_s0 is not None:
            x_value = int(dut.seq_x_s0.value)
            assert x_value == to_unsigned(seq.x_s0, params.BIN), (
                f"{where}: seq_x_s0 0x{x_value:x}, expected the admitted sample {seq.x_s0}")
        stats["pops"] += pop
        stats["stalls"] += 1 - advance
        stats["issues"] += sum(mul)
        push = out.push_valid and outbuf.in_ready
        stats["pushes"] += int(push)
        await RisingEdge(dut.clk)
        sample = None
        if s_valid and inbuf.in_ready:
            sample = (next_sample, rng.randint(params.x_min, params.x_max))
            next_sample += 1
        seq.clock(inbuf.out_valid, head[1] if head else None, head, out.push_valid, outbuf.in_ready)
        seq.x_s0 = head[1] if expected["pop"] else seq.x_s0
        out.clock(expected["advance"], expected["out_en"], expected["out_waited"], expected["out_tag"])
        inbuf.clock(s_valid, sample, expected["pop"])
        outbuf.clock(push, out.push_tag, m_ready)
        await settle()
    dut._log.info(f"lat_seq: {stats}")
    assert stats["stalls"] > 50 and stats["waited"] > 10 and stats["pushes"] > 50
    assert stats["issues"] >= params.M * (stats["pushes"] - 10)


@pytest.mark.parametrize("set_name", sorted(PARAMETER_SETS))
def test_lat_seq_sim(set_name):
    run_unit("lat_seq", "test_lat_seq", set_name, with_defaults(PARAMETER_SETS[set_name]))
