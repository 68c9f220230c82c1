"""Tests of the control cycle model against the specification's worked schedules, its latency
and full-load statements, the reachable stall phases and the coefficient wave."""

import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from lat_model import LatParams  # noqa: E402
from lat_sched import (ControlModel, WaveModel, all_phases, handshake_edges, idle_latency,  # noqa: E402
                       reachable_stall_phases)

SEED_SPACING = 0x1A7E0101
SEED_WAVE = 0x1A7E0102

TOP_SETS = {
    "defaults": LatParams(),
    "e_eq_m": LatParams(M=8, E=8),
    "ragged": LatParams(M=5, E=2),
    "m1": LatParams(M=1, E=1),
    "wide": LatParams(M=32, BIN=24, BK=24, GUARD=8, BOUT=32, E=4),
}


def run_accepts(params, accept_edges, cycles, m_ready=lambda cycle: True):
    """Offer one sample so that it is accepted on each spec edge in `accept_edges` (edge 0 is
    the first edge at which s_axis is ready); returns (model, spec-cycle offset)."""
    model = ControlModel(params)
    model.step(False, False)          # buffers not ready yet in this cycle
    offset = model.cycle + 1          # spec cycle c is model cycle c + offset
    wanted = {edge + offset - 1 for edge in accept_edges}
    for _ in range(cycles):
        model.step(model.cycle in wanted, m_ready(model.cycle - offset))
    return model, offset


def issue_table(model, offset):
    """{spec cycle: sorted (engine, global stage, sample)} and {spec cycle: pushed sample}."""
    params = model.params
    issues = {}
    pushes = {}
    admissions = {}
    for event in model.events:
        cycle = event["cycle"] - offset
        if event["issues"]:
            issues[cycle] = sorted((engine, engine * params.S + stage + 1, tag)
                                   for engine, stage, tag in event["issues"])
        if event["push"]:
            pushes[cycle] = event["push_tag"]
        if event["pop"]:
            admissions[cycle] = event["pop_tag"]
    return issues, pushes, admissions


def test_worked_schedule_m8_e1():
    params = LatParams()
    model, offset = run_accepts(params, [0, 8, 16, 24], 60)
    issues, pushes, admissions = issue_table(model, offset)
    expected = {
        1: [(0, 1, 0)], 3: [(0, 2, 0)], 5: [(0, 3, 0)], 7: [(0, 4, 0)], 9: [(0, 5, 0)],
        10: [(0, 1, 1)], 11: [(0, 6, 0)], 12: [(0, 2, 1)], 13: [(0, 7, 0)], 14: [(0, 3, 1)],
        15: [(0, 8, 0)], 16: [(0, 4, 1)], 17: [(0, 1, 2)], 18: [(0, 5, 1)], 19: [(0, 2, 2)],
        20: [(0, 6, 1)], 21: [(0, 3, 2)], 22: [(0, 7, 1)], 23: [(0, 4, 2)], 24: [(0, 8, 1)],
        25: [(0, 5, 2)], 26: [(0, 1, 3)], 27: [(0, 6, 2)],
    }
    for cycle, value in expected.items():
        assert issues.get(cycle) == value, f"cycle {cycle}: {issues.get(cycle)} != {value}"
    for cycle in (0, 2, 4, 6, 8):
        assert cycle not in issues
    assert admissions == {0: 0, 9: 1, 16: 2, 25: 3}
    assert pushes == {19: 0, 27: 1, 35: 2, 43: 3}


def test_worked_schedule_m5_e2():
    params = LatParams(M=5, E=2)
    model, offset = run_accepts(params, [0, 3, 6, 9, 12], 40)
    issues, pushes, admissions = issue_table(model, offset)
    expected = {
        1: [(0, 1, 0)], 3: [(0, 2, 0)], 4: [(0, 1, 1)], 5: [(0, 3, 0)], 6: [(0, 2, 1)],
        7: [(0, 1, 2), (1, 4, 0)], 8: [(0, 3, 1)], 9: [(0, 2, 2), (1, 5, 0)],
        10: [(0, 1, 3), (1, 4, 1)], 11: [(0, 3, 2)], 12: [(0, 2, 3), (1, 5, 1)],
        13: [(0, 1, 4), (1, 4, 2)], 14: [(0, 3, 3)], 15: [(0, 2, 4), (1, 5, 2)],
        16: [(1, 4, 3)], 17: [(0, 3, 4)], 18: [(1, 5, 3)], 19: [(1, 4, 4)], 21: [(1, 5, 4)],
    }
    for cycle, value in expected.items():
        assert issues.get(cycle) == value, f"cycle {cycle}: {issues.get(cycle)} != {value}"
    assert 20 not in issues and 2 not in issues
    assert admissions == {0: 0, 3: 1, 6: 2, 9: 3, 12: 4}
    assert pushes == {13: 0, 16: 1, 19: 2, 22: 3, 25: 4}


@pytest.mark.parametrize("name", sorted(TOP_SETS))
def test_every_stage_issues_once_two_cycles_apart(name):
    params = TOP_SETS[name]
    rng = random.Random(SEED_SPACING)
    model = ControlModel(params)
    for _ in range(3000):
        model.step(rng.random() < 0.5, rng.random() < 0.7)
    issue_cycles = {}
    advancing = 0
    for event in model.events:
        for engine, stage, tag in event["issues"]:
            if event["advance"]:
                issue_cycles.setdefault(tag, []).append((advancing, engine * params.S + stage + 1))
        advancing += event["advance"]
    complete = [tag for tag, cycles in issue_cycles.items() if len(cycles) == params.M]
    assert len(complete) > 100
    for tag in complete:
        cycles = issue_cycles[tag]
        assert [stage for _, stage in cycles] == list(range(1, params.M + 1))
        assert all(b[0] - a[0] == 2 for a, b in zip(cycles, cycles[1:]))


@pytest.mark.parametrize("name", sorted(TOP_SETS))
def test_constant_latency_when_spaced(name):
    """Samples at least S cycles apart, m_axis ready: every output 2M + 5 edges after its input."""
    params = TOP_SETS[name]
    rng = random.Random(SEED_SPACING + 1)
    edges = []
    edge = 0
    for _ in range(200):
        edges.append(edge)
        edge += params.S + rng.choice([0, 0, 1, 2, 3, 7])
    model, _ = run_accepts(params, edges, edge + 4 * params.M + 20)
    s_edges, m_edges = handshake_edges(model.events)
    assert len(s_edges) == len(m_edges) == 200
    assert all(m - s == idle_latency(params) for s, m in zip(s_edges, m_edges))


@pytest.mark.parametrize("name", sorted(TOP_SETS))
def test_full_load_rate(name):
    """s_axis_tvalid and m_axis_tready held high: one output every S cycles over every pair."""
    params = TOP_SETS[name]
    model = ControlModel(params)
    for _ in range(40 * params.S + 4 * params.M + 40):
        model.step(True, True)
    s_edges, m_edges = handshake_edges(model.events)
    steady = m_edges[4:]
    assert len(steady) > 20
    assert all(b - a == 2 * params.S for a, b in zip(steady, steady[2:]))
    gaps = {b - a for a, b in zip(steady, steady[1:])}
    assert gaps <= ({1} if params.S == 1 else {1, 2, 2 * params.S - 2, 2 * params.S - 1})
    assert len(s_edges) - len(m_edges) <= 2 * params.engines_used + 6


@pytest.mark.parametrize("params", [LatParams(), LatParams(M=5, E=2), LatParams(M=1),
                                    LatParams(M=3, E=1), LatParams(M=4, E=2)], ids=repr)
def test_every_phase_reachable_by_search(params):
    phases, states = reachable_stall_phases(params)
    assert phases == all_phases(params)
    assert states > 10


def test_wave_timing():
    """Start pulse in cycle t+1; K[m] loads 2(m-1) advancing cycles after the first one from
    t+2; busy for 2M cycles without stalls, longer by every stalled cycle."""
    params = LatParams(M=4)
    shadow = [11, 22, 33, 44]
    wave = WaveModel(params)
    loads = {}
    for cycle in range(20):
        loaded = wave.clock(start=(cycle == 1), shadow=shadow, advance=True)
        for index in loaded:
            loads[index] = cycle
        if cycle >= 2 and not wave.busy and len(loads) == params.M:
            busy_end = cycle
            break
    assert loads == {0: 2, 1: 4, 2: 6, 3: 8}
    assert wave.active == shadow and busy_end == 8
    rng = random.Random(SEED_WAVE)
    wave = WaveModel(params)
    advancing = []
    loads = {}
    for cycle in range(60):
        advance = cycle < 2 or rng.random() < 0.5
        loaded = wave.clock(start=(cycle == 1), shadow=shadow, advance=advance)
        if cycle >= 2 and advance:
            advancing.append(cycle)
        for index in loaded:
            loads[index] = cycle
    assert [loads[index] for index in range(4)] == [advancing[0], advancing[2], advancing[4],
                                                    advancing[6]]
