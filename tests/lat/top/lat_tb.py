"""Top-level testbench library for lat_top.

The shared testbench routines (tests/lib/dsptb.py: clock and reset, the cocotbext-axi bus
models, the port monitor, register access and stream flow) with what is the lattice filter's
own: the observation points (advance, admissions, the issue registers, the coefficient wave), a
scoreboard against the bit-true model, the switch-point search and the cover points.
"""

import dsptb
from dspbench import CLOCK_PERIOD_NS, ToggleCounter, Watchdog, collect_signals  # noqa: F401
from dspbench import named_rng
from dsptb import (COVER_COUNTS, DspTb, RawAxiLite, StreamEpoch, burst_pause,  # noqa: F401  (re-exported)
                   check_counts, cover, spaced_pause, stall_pause)
from lat_model import (COMMIT_START, REG_COMMIT, REG_K_BASE, REG_STATUS, STATUS_BUSY,
                       STATUS_SAT, LatFilter, k_image)
from lat_sched import all_phases, idle_latency, stall_phase_name
from latsim import set_name, sim_params

STATUS_POLL_LIMIT = 3000     # STATUS reads before a commit that never finishes fails the test
# The STATUS and COMMIT registers, as the shared epoch and testbench classes take them.
COMMIT_REGISTERS = (REG_STATUS, STATUS_BUSY, REG_COMMIT, COMMIT_START)


def required_cover_points(params):
    """Every wavefront phase (all are reachable, see the test plan), plus the scenario points."""
    names = [stall_phase_name(params, engine, stage) for engine, stage in all_phases(params)]
    if params.last_group < params.S:
        names.append("ragged engine stalled")
    names += ["swap while m_axis stalled", "swap while streaming", "reset while streaming",
              "sat set", "sat cleared"]
    return names


def random_k(params, rng, extremes=0.2):
    """A random set; some coefficients at the extremes -1, 1 - LSB, 0 and +-1 LSB."""
    values = []
    for _ in range(params.M):
        if rng.random() < extremes:
            values.append(rng.choice([params.k_min, params.k_max, 0, 1, -1]))
        else:
            values.append(rng.randint(params.k_min, params.k_max))
    return values


def random_samples(params, rng, count, full_scale=0.1):
    samples = []
    for _ in range(count):
        if rng.random() < full_scale:
            samples.append(rng.choice([params.x_min, params.x_max]))
        else:
            samples.append(rng.randint(params.x_min, params.x_max))
    return samples


class Epoch(StreamEpoch):
    """Everything the ports and observation points showed between two resets, with edges; the
    switch-point bound starts at the edge the COMMIT write's BVALID rose (bvalid_edge)."""

    REG_STATUS, STATUS_BUSY, REG_COMMIT, COMMIT_START = COMMIT_REGISTERS
    WINDOW_FROM = "bvalid_edge"
    WINDOW_FROM_INCLUSIVE = True

    def __init__(self, start_edge):
        super().__init__(start_edge)
        self.pop_edges = []  # admissions (seq_inbuf_pop) by edge
        self.waves = []      # dicts: loads [(edge, stage index, advancing count)], stalled, streaming

    def admitted_before(self, edge):
        return sum(1 for e in self.pop_edges if e < edge)


class PortMonitor(dsptb.PortMonitor):
    """The shared port monitor, with the sequencer's advance, admissions and issue registers and
    the coefficient bank's wave."""

    def __init__(self, tb):
        super().__init__(tb)
        self.advancing = 0
        self.stall_cycles = {}
        self.unreachable_stalls = []
        self.wave = None
        self.wave_count = 0
        self.seq = self.dut.u_seq
        self.bank = self.dut.u_coeff_bank
        self.stages = {}
        eu = self.params.engines_used
        for engine in range(eu):
            self.stages[engine] = self.params.last_group if engine == eu - 1 else self.params.S
        self.jw = max(1, (self.params.S - 1).bit_length())

    def make_epoch(self, start_edge):
        return Epoch(start_edge)

    def epoch_started(self):
        self.wave = None

    def on_write_executed(self, write):
        write["bvalid_edge"] = write["exec_edge"]

    def sample_points(self, sample):
        sample["advance"] = int(self.seq.seq_advance.value)
        # seq_inbuf_pop is the input buffer's out_ready: an admission needs its out_valid too.
        sample["pop"] = int(self.seq.seq_inbuf_pop.value) & int(self.seq.inbuf_valid.value)
        sample["valid_s0"] = int(self.seq.seq_valid_s0.value)
        sample["stage_s0"] = int(self.seq.seq_stage_s0.value)
        sample["busy"] = int(self.bank.bank_busy.value)
        sample["k_load"] = int(self.bank.bank_k_load.value)

    def apply_points(self, sample, edge):
        if sample["pop"]:
            self.epoch.pop_edges.append(edge)
        self._stall(sample, edge)
        self._wave(sample, edge)
        if sample["advance"]:
            self.advancing += 1

    def _stall(self, sample, edge):
        if sample["advance"]:
            return
        for engine in range(params_engines(self.params)):
            if not sample["valid_s0"] >> engine & 1:
                continue
            stage = sample["stage_s0"] >> (engine * self.jw) & ((1 << self.jw) - 1)
            if engine not in self.stages or stage >= self.stages[engine]:
                self.unreachable_stalls.append((edge, engine, stage))
                continue
            self.stall_cycles[(engine, stage)] = self.stall_cycles.get((engine, stage), 0) + 1
            cover(stall_phase_name(self.params, engine, stage))
            if engine == params_engines(self.params) - 1 and self.params.last_group < self.params.S:
                cover("ragged engine stalled")

    def _wave(self, sample, edge):
        """Record the wave: loads (the load enables seen in the cycle ending at `edge`)."""
        if sample["busy"] and self.wave is None:
            self.wave = {"loads": [], "stalled": False, "streaming": False, "start_edge": edge}
            self.epoch.waves.append(self.wave)
            self.wave_count += 1
        wave = self.wave
        if wave is None:
            if sample["k_load"]:
                self.epoch.waves.append({"loads": [(edge, sample["k_load"], self.advancing)],
                                         "stray": True, "stalled": False, "streaming": False})
            return
        if sample["k_load"]:
            wave["loads"].append((edge, sample["k_load"], self.advancing))
        if not sample["advance"] and sample["m_stalled"]:
            wave["stalled"] = True
        if sample["pop"]:
            wave["streaming"] = True
        if not sample["busy"]:
            if wave["stalled"]:
                cover("swap while m_axis stalled")
            if wave["streaming"]:
                cover("swap while streaming")
            self.wave = None


def params_engines(params):
    return params.engines_used


def check_wave(params, wave, label="wave"):
    """One wave: M single-stage loads in order 1..M, each two advancing cycles after the last."""
    assert not wave.get("stray"), f"{label}: a coefficient loaded outside a wave: {wave['loads']}"
    loads = wave["loads"]
    masks = [mask for _, mask, _ in loads]
    assert masks == [1 << index for index in range(params.M)], (
        f"{label}: load enables {[hex(mask) for mask in masks]}, expected K[1]..K[{params.M}] one at a time")
    steps = [b[2] - a[2] for a, b in zip(loads, loads[1:])]
    assert all(step == 2 for step in steps), f"{label}: advancing cycles between loads {steps}, expected 2"
    return loads[0][0]


def decode_output(params, word, index):
    """The signed BOUT-bit output of one m_axis word; the pad bits must be its sign extension."""
    return dsptb.decode_output(word, params.BOUT, params.m_width, index)


def model_outputs(params, k, samples):
    filt = LatFilter(params, k)
    outputs = filt.filter(samples)
    return outputs, filt.sat


def check_outputs(params, epoch, k, complete=True, label="stream"):
    """Every output of the epoch equals the model with one set; counts match if complete.

    Returns (outputs, the model's SAT flag over the accepted samples).
    """
    outputs = [decode_output(params, word, index) for index, word in enumerate(epoch.words)]
    check_counts(len(outputs), len(epoch.samples), complete, label)
    expected, sat = model_outputs(params, k, epoch.samples)
    for index, value in enumerate(outputs):
        assert value == expected[index], (
            f"{label}: output {index} is {value}, model {expected[index]} "
            f"(input {epoch.samples[index]}, m_axis edge {epoch.m_edges[index]})")
    return outputs, sat


def switched_run(params, k_old, k_new, samples, switch):
    filt = LatFilter(params, k_old)
    outputs = []
    for index, x in enumerate(samples):
        if index == switch:
            filt.set_bank(k_new)
        outputs.append(filt.step(x)[0])
    return outputs, filt.sat


def find_switch(params, outputs, samples, k_old, k_new, candidates):
    """The indices s among `candidates` for which the outputs are k_old before s and k_new
    from s on, and the length of the prefix that matches k_old alone."""
    old = LatFilter(params, k_old)
    snapshots = {}
    prefix = None
    for index, x in enumerate(samples[:len(outputs)]):
        if index in candidates:
            snapshots[index] = (list(old.state), old.sat)
        value = old.step(x)[0]
        if prefix is None and value != outputs[index]:
            prefix = index
    if prefix is None:
        prefix = len(outputs)
    if len(outputs) in candidates:
        snapshots[len(outputs)] = (list(old.state), old.sat)
    found = []
    for switch in sorted(candidates):
        if switch > prefix or switch not in snapshots:
            continue
        new = LatFilter(params, k_new)
        new.state, new.sat = list(snapshots[switch][0]), snapshots[switch][1]
        if new.filter(samples[switch:len(outputs)]) == outputs[switch:]:
            found.append(switch)
    return found, prefix


def check_switch(params, epoch, k_old, k_new, c_w, c_r, complete=True, label="switch",
                 defined=None):
    """Outputs use k_old, then k_new, from one switch index s with c_w - 2 <= s <= c_r.

    Candidates are the window and `defined` (the specification's switch index from the
    observation points, checked by the caller). Returns (s, matching indices, model SAT flag).
    """
    outputs = [decode_output(params, word, index) for index, word in enumerate(epoch.words)]
    check_counts(len(outputs), len(epoch.samples), complete, label)
    window = set(range(max(0, c_w - 2), c_r + 1))
    candidates = window | ({defined} if defined is not None else set())
    found, prefix = find_switch(params, outputs, epoch.samples, k_old, k_new, candidates)
    inside = [switch for switch in found if switch in window]
    assert inside, (
        f"{label}: no switch index in the window [c_w-2, c_r] = [{c_w - 2}, {c_r}] makes the "
        f"outputs one set then the other (old-set prefix ends at output {prefix}; matches {found})")
    switch = inside[-1]
    _, sat = switched_run(params, k_old, k_new, epoch.samples, switch)
    return switch, found, sat


class LatTb(DspTb):
    """One lat_top instance: the shared testbench with the lattice filter's register routines."""

    REG_STATUS, STATUS_BUSY, REG_COMMIT, COMMIT_START = COMMIT_REGISTERS
    STATUS_POLL_LIMIT = STATUS_POLL_LIMIT

    def __init__(self, dut, seed, watchdog_cycles, name, axil_master=True):
        params = sim_params()
        super().__init__(dut, params, named_rng(seed, set_name()), watchdog_cycles, name,
                         params.BIN, params.s_width, axil_master)

    def make_monitor(self):
        return PortMonitor(self)

    def advance_handle(self):
        return self.dut.u_seq.seq_advance

    def drain_latency(self):
        return idle_latency(self.params)

    def drain_limit(self):
        return 2000 + 50 * self.drain_latency()

    # ------------------------------------------------------------------ registers
    async def program(self, k):
        for index, value in enumerate(k):
            await self.write_ok(REG_K_BASE + 4 * index, value)

    async def load_set(self, k):
        """Program, commit and wait; one complete wave must have run."""
        await self.program(k)
        waves_before = self.monitor.wave_count
        await self.commit()
        status = await self.wait_not_busy()
        await self.cycles(1)
        assert self.monitor.wave_count == waves_before + 1, (
            f"{self.monitor.wave_count - waves_before} waves for one commit")
        check_wave(self.params, self.epoch.waves[-1], "load_set")
        return status

    async def read_k(self):
        return [await self.read_ok(REG_K_BASE + 4 * index) for index in range(self.params.M)]

    async def check_k(self, k):
        images = await self.read_k()
        for index, (image, value) in enumerate(zip(images, k)):
            assert image == k_image(self.params, value), (
                f"K[{index + 1}] reads 0x{image:08x}, expected {value} sign-extended "
                f"(0x{k_image(self.params, value):08x})")

    async def check_reset_registers(self):
        status = await self.read_ok(REG_STATUS)
        assert status == 0, f"STATUS 0x{status:x} after reset, expected 0"
        await self.check_k([0] * self.params.M)

    async def check_sat(self, expected, label):
        status = await self.read_ok(REG_STATUS)
        assert bool(status & STATUS_SAT) == expected, (
            f"{label}: STATUS 0x{status:x}, SAT expected {int(expected)} from the model")
        return status
