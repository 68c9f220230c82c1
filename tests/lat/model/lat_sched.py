"""Cycle model of the lattice block's control, written from the specification's "Wavefront
schedule", "Equalization and full load", "Flow control" and "Commit and swap" sections.

It models the input and output buffers (two entries, ready from state), the admission rule, the
issue rule of every engine (registers _s0: the issue of this cycle, _s1: the issue of the cycle
before), the final-result flag of the last engine, lat_out's round and equalizing registers, the
global advance and the coefficient wave. Samples carry tags, so the model tells which sample
issues which stage in which cycle. An exhaustive search over all input patterns gives the
wavefront phases (engine, stage) at which a stall can freeze the engines.
"""

from collections import deque


class SkidModel:
    """dsp_skid_buf: up to two entries; in_ready and out_valid are state (ready one edge after
    reset)."""

    def __init__(self):
        self.entries = []
        self.out_of_reset = False

    @property
    def in_ready(self):
        return self.out_of_reset and len(self.entries) < 2

    @property
    def out_valid(self):
        return len(self.entries) > 0

    @property
    def head(self):
        return self.entries[0] if self.entries else None

    def clock(self, in_valid, in_data, out_ready):
        """One edge; returns (pushed, popped)."""
        pushed = in_valid and self.in_ready
        popped = self.out_valid and out_ready
        if popped:
            self.entries.pop(0)
        if pushed:
            self.entries.append(in_data)
        self.out_of_reset = True
        return pushed, popped

    def state(self):
        return (len(self.entries), self.out_of_reset)


class Issue:
    """One engine's issue register: valid, local stage index, waited flag, sample tag."""

    __slots__ = ("valid", "stage", "waited", "tag")

    def __init__(self, valid=False, stage=0, waited=False, tag=None):
        self.valid = valid
        self.stage = stage
        self.waited = waited
        self.tag = tag

    def copy(self):
        return Issue(self.valid, self.stage, self.waited, self.tag)

    def key(self):
        return (self.valid, self.stage if self.valid else 0, self.waited if self.valid else False)


class SeqModel:
    """lat_seq: admission, the issue rule, advance and the final-result flag."""

    def __init__(self, params):
        self.params = params
        self.eu = params.engines_used
        self.s0 = [Issue() for _ in range(self.eu)]
        self.s1 = [Issue() for _ in range(self.eu)]
        self.final_s2 = Issue()
        self.head_waited = False
        self.x_s0 = None
        self.x_tag = None

    def stages_of(self, engine):
        """S_e: S for every engine but the last, which has R stages."""
        return self.params.last_group if engine == self.eu - 1 else self.params.S

    def engine0_free(self):
        issue = self.s1[0]
        return not (issue.valid and issue.stage < self.stages_of(0) - 1)

    def outputs(self, inbuf_valid, out_push_valid, outbuf_ready):
        """The cycle's combinational outputs from registered state and the inputs."""
        advance = not (out_push_valid and not outbuf_ready)
        pop = advance and inbuf_valid and self.engine0_free()
        last = self.eu - 1
        return {
            "advance": advance,
            "pop": pop,
            "mul_en": [advance and issue.valid for issue in self.s0],
            "add_en": [advance and issue.valid for issue in self.s1],
            "out_en": advance and self.final_s2.valid,
            "out_waited": self.final_s2.waited,
            "out_tag": self.final_s2.tag,
            "valid_s0": [issue.valid for issue in self.s0],
            "stage_s0": [issue.stage for issue in self.s0],
            "issues": [(engine, issue.stage, issue.tag) for engine, issue in enumerate(self.s0)
                       if issue.valid],
            "last_engine": last,
        }

    def next_issue(self, engine, pop, head_tag):
        """The issue rule of the specification for the next cycle of `engine`."""
        before = self.s1[engine]
        if before.valid and before.stage < self.stages_of(engine) - 1:
            return Issue(True, before.stage + 1, before.waited, before.tag)
        if engine > 0:
            upstream = self.s1[engine - 1]
            if upstream.valid and upstream.stage == self.stages_of(engine - 1) - 1:
                return Issue(True, 0, upstream.waited, upstream.tag)
        if engine == 0 and pop:
            return Issue(True, 0, self.head_waited, head_tag)
        return Issue()

    def clock(self, inbuf_valid, inbuf_data, head_tag, out_push_valid, outbuf_ready):
        """One edge; returns the cycle's outputs."""
        out = self.outputs(inbuf_valid, out_push_valid, outbuf_ready)
        if not out["advance"]:
            return out
        for engine in range(self.eu):
            before = self.s1[engine]
            continuing = before.valid and before.stage < self.stages_of(engine) - 1
            entering = engine > 0 and self.s1[engine - 1].valid and \
                self.s1[engine - 1].stage == self.stages_of(engine - 1) - 1
            if engine == 0:
                entering = out["pop"]
            assert not (continuing and entering), f"engine {engine}: continue and enter together"
        new_s0 = [self.next_issue(engine, out["pop"], head_tag) for engine in range(self.eu)]
        last = self.eu - 1
        done = self.s1[last]
        final = done.valid and done.stage == self.stages_of(last) - 1
        self.final_s2 = Issue(final, 0, done.waited, done.tag) if final else Issue()
        self.s1 = [issue.copy() for issue in self.s0]
        self.s0 = new_s0
        if out["pop"]:
            self.x_s0 = inbuf_data
            self.x_tag = head_tag
            self.head_waited = False
        elif inbuf_valid:
            self.head_waited = True
        return out

    def state(self):
        return (tuple(issue.key() for issue in self.s0), tuple(issue.key() for issue in self.s1),
                self.final_s2.key(), self.head_waited)


class OutModel:
    """lat_out's control: the round register _s3 and the equalizing register _s4."""

    def __init__(self):
        self.valid_s3 = False
        self.waited_s3 = False
        self.tag_s3 = None
        self.valid_s4 = False
        self.tag_s4 = None

    @property
    def push_valid(self):
        return self.valid_s4 or (self.valid_s3 and self.waited_s3)

    @property
    def push_tag(self):
        return self.tag_s4 if self.valid_s4 else self.tag_s3

    def clock(self, advance, out_en, out_waited, out_tag):
        assert not (self.valid_s4 and self.valid_s3 and self.waited_s3), "s3 and s4 push together"
        if not advance:
            return
        self.valid_s4 = self.valid_s3 and not self.waited_s3
        self.tag_s4 = self.tag_s3 if self.valid_s4 else None
        self.valid_s3 = out_en
        self.waited_s3 = out_waited if out_en else False
        self.tag_s3 = out_tag if out_en else None

    def state(self):
        return (self.valid_s3, self.waited_s3 if self.valid_s3 else False, self.valid_s4)


class ControlModel:
    """The whole control path from s_axis to m_axis, one call per clock cycle.

    step(s_valid, m_ready) takes the port inputs of one cycle and clocks the edge that ends it.
    Cycle and edge numbers: the cycle after edge c is cycle c; the first cycle after the reset
    release is the one in which the buffers are still not ready.
    """

    def __init__(self, params):
        self.params = params
        self.inbuf = SkidModel()
        self.outbuf = SkidModel()
        self.seq = SeqModel(params)
        self.out = OutModel()
        self.cycle = 0
        self.next_tag = 0
        self.events = []

    def step(self, s_valid, m_ready):
        """Clock one cycle; returns a dict of the cycle's events (handshakes, issues, stall)."""
        inbuf, outbuf, seq, out = self.inbuf, self.outbuf, self.seq, self.out
        s_ready = inbuf.in_ready
        m_valid = outbuf.out_valid
        head_tag = inbuf.head
        seq_out = seq.outputs(inbuf.out_valid, out.push_valid, outbuf.in_ready)
        push = out.push_valid and outbuf.in_ready
        event = {
            "cycle": self.cycle,
            "s_handshake": s_valid and s_ready,
            "s_tag": self.next_tag if s_valid and s_ready else None,
            "m_handshake": m_valid and m_ready,
            "m_tag": outbuf.head if m_valid and m_ready else None,
            "advance": seq_out["advance"],
            "pop": seq_out["pop"],
            "pop_tag": head_tag if seq_out["pop"] else None,
            "issues": seq_out["issues"],
            "push": push,
            "push_tag": out.push_tag if push else None,
            "stall_phases": [] if seq_out["advance"] else
            [(engine, stage) for engine, stage, _ in seq_out["issues"]],
        }
        # Edge: every register at once.
        tag = self.next_tag if s_valid and s_ready else None
        if tag is not None:
            self.next_tag += 1
        push_tag = out.push_tag
        seq.clock(inbuf.out_valid, None, head_tag, out.push_valid, outbuf.in_ready)
        out.clock(seq_out["advance"], seq_out["out_en"], seq_out["out_waited"], seq_out["out_tag"])
        inbuf.clock(s_valid, tag, seq_out["pop"])
        outbuf.clock(push, push_tag, m_ready)
        self.cycle += 1
        self.events.append(event)
        return event

    def state(self):
        return (self.inbuf.state(), self.seq.state(), self.out.state(), self.outbuf.state())

    def clone(self):
        other = ControlModel.__new__(ControlModel)
        other.params = self.params
        other.inbuf = SkidModel()
        other.inbuf.entries = list(self.inbuf.entries)
        other.inbuf.out_of_reset = self.inbuf.out_of_reset
        other.outbuf = SkidModel()
        other.outbuf.entries = list(self.outbuf.entries)
        other.outbuf.out_of_reset = self.outbuf.out_of_reset
        seq = SeqModel(self.params)
        seq.s0 = [issue.copy() for issue in self.seq.s0]
        seq.s1 = [issue.copy() for issue in self.seq.s1]
        seq.final_s2 = self.seq.final_s2.copy()
        seq.head_waited = self.seq.head_waited
        other.seq = seq
        out = OutModel()
        out.valid_s3, out.waited_s3, out.valid_s4 = self.out.valid_s3, self.out.waited_s3, self.out.valid_s4
        other.out = out
        other.cycle = self.cycle
        other.next_tag = 0
        other.events = []
        return other


def run_pattern(params, s_valid_pattern, m_ready_pattern, cycles):
    """Events of `cycles` cycles with per-cycle inputs from two callables of the cycle number."""
    model = ControlModel(params)
    for cycle in range(cycles):
        model.step(bool(s_valid_pattern(cycle)), bool(m_ready_pattern(cycle)))
    return model.events


def handshake_edges(events):
    """(s_axis handshake edges, m_axis handshake edges): the edge that ends cycle c is c+1."""
    s_edges = [event["cycle"] + 1 for event in events if event["s_handshake"]]
    m_edges = [event["cycle"] + 1 for event in events if event["m_handshake"]]
    return s_edges, m_edges


def idle_latency(params):
    """Edges from the s_axis handshake of x(n) to the m_axis handshake of y(n): 2M + 5."""
    return 2 * params.M + 5


def stall_phase_name(params, engine, stage):
    """Cover point name of a stall with engine `engine` due to issue its local stage `stage`."""
    return f"stall e{engine} j{stage} (stage {engine * params.S + stage + 1})"


def all_phases(params):
    """Every (engine, local stage) of the schedule."""
    model = SeqModel(params)
    return [(engine, stage) for engine in range(model.eu) for stage in range(model.stages_of(engine))]


def reachable_stall_phases(params, state_limit=2_000_000):
    """Phases at which a stall can freeze an engine, by exhaustive search over all inputs.

    From the reset release, every reachable control state is expanded with the four input
    combinations (s_axis_tvalid, m_axis_tready); a phase is reachable if some reachable cycle has
    advance low with that engine's issue due at that stage.
    """
    start = ControlModel(params)
    start.step(False, False)      # the cycle in which the buffers are not ready yet
    seen = {start.state()}
    frontier = deque([start])
    phases = set()
    while frontier:
        model = frontier.popleft()
        for s_valid in (False, True):
            for m_ready in (False, True):
                child = model.clone()
                event = child.step(s_valid, m_ready)
                phases.update(event["stall_phases"])
                key = child.state()
                if key not in seen:
                    seen.add(key)
                    assert len(seen) <= state_limit, "control state space larger than expected"
                    frontier.append(child)
    return sorted(phases), len(seen)


# ------------------------------------------------------------------------------ coefficient wave
class WaveModel:
    """lat_coeff_bank's wave: after a start pulse in cycle t+1 the wave state is live in cycle
    t+2; K[1] loads at the end of the first advancing cycle from t+2 on, K[m] at the end of the
    advancing cycle 2(m-1) later; busy from cycle t+2 until the edge that loads K[M]."""

    def __init__(self, params):
        self.params = params
        self.active = [0] * params.M
        self.busy = False
        self.position = 0            # stage index (0-based) to load next
        self.advancing_count = 0     # advancing cycles since the wave began

    def loads(self, advance):
        """Stage indices (0-based) loaded at the end of this cycle."""
        if not self.busy or not advance:
            return []
        if self.advancing_count == 2 * self.position:
            return [self.position]
        return []

    def clock(self, start, shadow, advance):
        loaded = self.loads(advance)
        for index in loaded:
            self.active[index] = shadow[index]
        if self.busy and advance:
            self.advancing_count += 1
            if loaded:
                self.position += 1
                if self.position == self.params.M:
                    self.busy = False
        if start:
            assert not self.busy, "start pulse while the wave runs"
            self.busy = True
            self.position = 0
            self.advancing_count = 0
        return loaded
