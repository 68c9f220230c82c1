"""Top-level testbench library for hbd_top.

The shared testbench routines (tests/lib/dsptb.py: clock and reset, the cocotbext-axi bus
models, the port monitor, register access and stream flow) with what is the half-band
decimator's own: its observation points (advance, phase, issued pass, admissions, swap), a
scoreboard that replays each reset epoch through the bit-true model with every swap at its
output index, the register model, the swap-point window, the lane-hold watch of the ragged
pass and the cover points.
"""

import math

import cocotb
import dsptb
from cocotb.triggers import ReadOnly, RisingEdge
from dspbench import ToggleCounter, Watchdog, collect_signals, env_params, env_set_name, named_rng  # noqa: F401
from dsptb import (COVER_COUNTS, RESP_OKAY, RESP_SLVERR, DspTb, StreamEpoch,  # noqa: F401  (re-exported)
                   burst_pause, cover, spaced_pause, stall_pause, switch_bounds)
from hbd_model import (COMMIT_START, REG_COEFF_BASE, REG_COMMIT, REG_QOUT, REG_STATUS,
                       STATUS_BUSY, STATUS_REJECTED, STATUS_SAT, HbdDecimator, HbdParams,
                       HbdRegisters, commit_check, to_unsigned)

STATUS_POLL_LIMIT = 2000     # STATUS reads before a commit that never finishes fails the test


def params_from_env():
    """The parameter set of this simulation (set by dspsim.run_param_set)."""
    return HbdParams(**env_params())


def coeff_addr(k):
    return REG_COEFF_BASE + 4 * k


def outputs_for(samples):
    """One output per even sample: ceil(samples / 2)."""
    return (samples + 1) // 2


# ------------------------------------------------------------------ parameter-set facts
def stall_reachable_passes(params):
    """Pass indices at which a stall can freeze the issue stage (specification, "Stall in the
    middle of an output"): 0..min(P-1, 3+T)."""
    return list(range(min(params.P, 4 + params.T)))


def largest_accepted_sum(params):
    """The largest sum of |C_k| the commit check accepts: S = 2^(BCOEFF-2) + 2*sum < bound."""
    return (params.sum_bound - 1 - params.centre_tap) // 2


def bound_reachable(params):
    """True if K positive taps can sum one LSB over the largest accepted sum."""
    return params.K * params.tap_max >= largest_accepted_sum(params) + 1


def required_cover_points(params):
    reachable = stall_reachable_passes(params)
    names = [f"stall at pass {index}" for index in reachable]
    if params.R < params.L and params.P - 1 in reachable:
        names.append("ragged pass stalled")
    if params.R < params.L:
        names.append("ragged lanes held")
    names += ["stall with an odd sample due", "stall with an even sample due",
              "gap with an odd sample due", "odd count before a stall", "odd count before a gap",
              "swap with an even sample waiting", "swap with no sample waiting",
              "swap while streaming", "swap while m_axis stalled", "reset while streaming",
              "output saturation high", "output saturation low", "SAT cleared"]
    if bound_reachable(params):
        names += ["accept at bound", "reject at bound+1"]
    else:
        names.append("largest set accepted")
    return names


# ------------------------------------------------------------------ stimulus
def random_samples(params, rng, count):
    return [rng.randint(params.in_min, params.in_max) for _ in range(count)]


def random_taps(params, rng, gain=None, fraction=0.9):
    """K random taps: the full filter's L1 gain sum|h| = 2 sum|C_k| / 2^(BCOEFF-1) + 1/2 is
    `gain` (random in 0.6..1.6 when not given), kept within `fraction` of the commit bound."""
    if gain is None:
        gain = rng.uniform(0.6, 1.6)
    scale = 1 << (params.BCOEFF - 1)
    target = max(1, int((gain - 0.5) / 2 * scale))
    target = min(target, int(fraction * largest_accepted_sum(params)))
    raw = [rng.uniform(-1.0, 1.0) for _ in range(params.K)]
    norm = sum(abs(value) for value in raw) or 1.0
    taps = [max(params.tap_min, min(params.tap_max, int(round(value / norm * target)))) for value in raw]
    assert commit_check(params, taps).accepted
    return taps


def random_qout(params, rng, spread=2):
    low = max(0, params.qout_reset - spread)
    high = min(params.BACC - 1, params.qout_reset + spread)
    return rng.randint(low, high)


def positive_taps_with_sum(params, total, rng):
    """K taps in 0..tap_max whose sum is exactly `total` (largest first, shuffled)."""
    assert 0 <= total <= params.K * params.tap_max, f"sum {total} not reachable with K = {params.K}"
    taps = []
    remaining = total
    for _ in range(params.K):
        value = min(remaining, params.tap_max)
        taps.append(value)
        remaining -= value
    rng.shuffle(taps)
    assert sum(taps) == total
    return taps


def loud_taps(params):
    """All K taps at -M, M as large as the commit bound allows (at most 2^(BCOEFF-1))."""
    magnitude = min(1 << (params.BCOEFF - 1), largest_accepted_sum(params) // params.K)
    taps = [-magnitude] * params.K
    assert commit_check(params, taps).accepted
    return taps


# ------------------------------------------------------------------ scoreboard
class Epoch(StreamEpoch):
    """Everything the ports showed between two resets, the swaps the scoreboard has placed
    (output index, taps, Qout), the SAT clears (output count) and the swap records of the
    monitor (edge, samples admitted before it, waiting state)."""

    REG_COMMIT = REG_COMMIT
    COMMIT_START = COMMIT_START
    REG_STATUS = REG_STATUS
    STATUS_BUSY = STATUS_BUSY
    # The window starts at the edge at which BVALID rises for the COMMIT write (specification,
    # "Swap point"); the first STATUS read after it must begin strictly later.
    WINDOW_FROM = "exec_edge"
    WINDOW_FROM_INCLUSIVE = False

    def __init__(self, params, start_edge):
        super().__init__(start_edge)
        self.params = params
        self.swaps = []
        self.sat_clears = []
        self.swap_records = []

    def outputs(self):
        params = self.params
        return [dsptb.decode_output(word, params.BOUT, params.MW, index)
                for index, word in enumerate(self.words)]

    def replay(self, swaps=None, count=None):
        """Model results (HbdOutput) of the epoch's samples, each swap applied before the even
        sample of its output index; `count` limits the number of outputs."""
        swaps = sorted(self.swaps if swaps is None else swaps, key=lambda item: item[0])
        model = HbdDecimator(self.params)
        results = []
        position = 0
        for sample in self.samples:
            if count is not None and len(results) >= count:
                break
            if model.phase == 0:
                while position < len(swaps) and swaps[position][0] <= len(results):
                    model.set_bank(swaps[position][1], swaps[position][2])
                    position += 1
            result = model.push(sample)
            if result is not None:
                results.append(result)
        return results

    def expected_sat(self):
        """STATUS.SAT the model predicts with the stream idle: a saturation since the last clear."""
        results = self.replay()
        start = self.sat_clears[-1] if self.sat_clears else 0
        return any(result.sat for result in results[start:])

    def swap_after(self, edge):
        """The first swap record on an edge after `edge`."""
        for record in self.swap_records:
            if record["edge"] > edge:
                return record
        raise AssertionError(f"no swap after edge {edge}")


def check_counts(outputs, inputs, complete=True, label="stream"):
    """Outputs never outnumber ceil(inputs/2); with `complete`, exactly ceil(inputs/2)."""
    expected = outputs_for(inputs)
    assert outputs <= expected, (
        f"{label}: {outputs} outputs for {inputs} inputs, at most ceil({inputs}/2) = {expected} "
        "(duplicated output)")
    if complete:
        assert outputs == expected, (
            f"{label}: {outputs} outputs for {inputs} inputs, expected ceil({inputs}/2) = {expected} "
            "(dropped sample)")


def check_epoch(epoch, complete=True, label="stream"):
    """Every output of the epoch equals the model replay; counts match if complete."""
    params = epoch.params
    outputs = epoch.outputs()
    check_counts(len(outputs), len(epoch.samples), complete, label)
    results = epoch.replay(count=len(outputs)) if outputs else []
    for index, value in enumerate(outputs):
        expected = results[index]
        assert value == expected.y, (
            f"{label}: output {index} is {value}, model {expected.y} (accumulator {expected.acc}, "
            f"even sample x({2 * index}) = {epoch.samples[2 * index]}, m_axis edge {epoch.m_edges[index]})")
    for result in results:
        if result.sat:
            cover("output saturation high" if result.y == params.out_max else "output saturation low")
    return outputs


def resolve_switch(epoch, taps, qout, commit_write, label="switch"):
    """Place the swap of (taps, qout) committed by `commit_write` and check it.

    The outputs must match the old set up to one switch index and the new set from it on; that
    index must lie in the window the specification bounds from port events,
    ceil(c_w/2) - 1 <= s <= ceil(c_r/2), and equal ceil(A/2), A the samples admitted before the
    swap edge. Returns (s, window)."""
    outputs = epoch.outputs()
    check_counts(len(outputs), len(epoch.samples), True, label)
    start = max((item[0] for item in epoch.swaps), default=0)
    old = [result.y for result in epoch.replay()]
    new = [result.y for result in epoch.replay(epoch.swaps + [(start, taps, qout)])]
    prefix_old, suffix_new = switch_bounds(outputs, old, new, label, "set")
    c_w, c_r = epoch.commit_window(commit_write)
    port_low = max(0, math.ceil(c_w / 2) - 1)
    port_high = math.ceil(c_r / 2)
    low = max(suffix_new, port_low, start)
    high = min(prefix_old, port_high)
    assert low <= high, (
        f"{label}: outputs switch sets in [{suffix_new}, {prefix_old}], outside the window "
        f"[ceil(c_w/2)-1, ceil(c_r/2)] = [{port_low}, {port_high}] (c_w {c_w}, c_r {c_r})")
    record = epoch.swap_after(commit_write["exec_edge"])
    exact = math.ceil(record["admitted"] / 2)
    assert low <= exact <= high, (
        f"{label}: the swap on edge {record['edge']} followed {record['admitted']} admissions, so "
        f"output {exact} is the first with the new set; the outputs allow [{low}, {high}]")
    epoch.swaps.append((exact, list(taps), qout))
    return exact, {"c_w": c_w, "c_r": c_r, "s": exact, "outputs_allow": [low, high]}


# ------------------------------------------------------------------ monitor
class HbdMonitor(dsptb.PortMonitor):
    """The shared port monitor with the specification's observation points: advance, phase,
    issued pass, admissions and the swap strobe."""

    TRACK_COMMIT_STALL = True

    def __init__(self, tb):
        super().__init__(tb)
        params = self.params
        self.stall_cycles = [0] * params.P
        self.swap_count = 0
        self.admitted = 0
        self.stream_ctl = self.dut.u_stream_ctl
        self.swap_handle = self.dut.cc_swap

    def make_epoch(self, start_edge):
        return Epoch(self.params, start_edge)

    def epoch_started(self):
        self.admitted = 0

    def in_flight(self):
        return outputs_for(len(self.epoch.samples)) - len(self.epoch.words)

    def sample_points(self, sample):
        ctl = self.stream_ctl
        sample["advance"] = int(ctl.ctl_advance.value)
        sample["phase"] = int(ctl.ctl_phase.value)
        sample["valid_s1"] = int(ctl.ctl_valid_s1.value)
        sample["pass_s1"] = int(ctl.ctl_pass_idx_s1.value)
        sample["even_wr"] = int(ctl.ctl_even_wr_en.value)
        sample["odd_wr"] = int(ctl.ctl_odd_wr_en.value)
        sample["swap"] = int(self.swap_handle.value)

    def apply_points(self, sample, edge):
        """The sample was taken in the cycle before `edge`; its events happen on `edge`."""
        params = self.params
        epoch = self.epoch
        accepted_before = len(epoch.samples) - (1 if "s" in sample else 0)
        waiting = accepted_before - self.admitted
        admitting = sample["even_wr"] + sample["odd_wr"]
        assert sample["phase"] == self.admitted % 2, (
            f"edge {edge}: ctl_phase {sample['phase']} after {self.admitted} admissions")
        if admitting:
            assert sample["advance"], f"edge {edge}: admission with advance low"
            assert waiting > 0, f"edge {edge}: admission from an empty input buffer"
            assert admitting == 1, f"edge {edge}: even and odd admission at once"
            due = "odd" if sample["phase"] else "even"
            assert (sample["odd_wr"] == 1) == (due == "odd"), (
                f"edge {edge}: {'odd' if sample['odd_wr'] else 'even'} admission with phase {sample['phase']}")
        if sample["swap"]:
            assert sample["advance"], f"edge {edge}: swap with advance low"
            epoch.swap_edges.append(edge)
            epoch.swap_records.append({"edge": edge, "admitted": self.admitted, "waiting": waiting,
                                       "even_admitted": sample["even_wr"]})
            self.swap_count += 1
            if sample["even_wr"]:
                cover("swap with an even sample waiting")
            elif sample["odd_wr"]:
                cover("swap with an odd sample admitted")
            if waiting == 0:
                cover("swap with no sample waiting")
            if waiting > 0 or self.in_flight() > 0:
                cover("swap while streaming")
            self.track_commit_swap()
        if not sample["advance"]:
            if sample["valid_s1"]:
                pass_index = sample["pass_s1"]
                assert pass_index < params.P, f"edge {edge}: issued pass index {pass_index} >= P"
                self.stall_cycles[pass_index] += 1
                cover(f"stall at pass {pass_index}")
                if pass_index == params.P - 1 and params.R < params.L:
                    cover("ragged pass stalled")
            cover("stall with an odd sample due" if sample["phase"] else "stall with an even sample due")
            self.track_commit_stall(sample)
        elif sample["phase"] and waiting == 0 and not admitting:
            cover("gap with an odd sample due")
        self.admitted += admitting


# ------------------------------------------------------------------ lane-hold watch
class LaneHoldWatch:
    """Follows every pass through fetch, multiply and accumulate and records, for the edges
    that move the last pass into a stage, which lanes' registers of that stage changed.

    Lanes R..L-1 have no tap in the last pass: their lane_x_s2 and lane_c_s2 (fetch),
    lane_prod_s3 (multiply) and lane_acc_s4 (accumulate) must not change on those edges."""

    REGISTERS = (("lane_x_s2", 2), ("lane_c_s2", 2), ("lane_prod_s3", 3), ("lane_acc_s4", 4))

    def __init__(self, tb):
        self.tb = tb
        self.dut = tb.dut
        params = tb.params
        self.params = params
        self.handles = []
        for lane in range(params.L):
            unit = self.dut.g_lane[lane].u_lane
            for name, stage in self.REGISTERS:
                self.handles.append((lane, name, stage, getattr(unit, name)))
        self.held_changes = []        # (edge, lane, register): must stay empty
        self.busy_changes = 0         # changes of working lanes on the same edges
        self.last_pass_moves = 0      # stage moves of a last pass (three per output)
        self.running = False
        self.task = None

    def start(self):
        self.running = True
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        self.running = False
        if self.task is not None:
            self.task.cancel()
            self.task = None

    async def _run(self):
        dut = self.dut
        ctl = dut.u_stream_ctl
        last = self.params.P - 1
        ragged_from = self.params.R
        stages = {2: None, 3: None, 4: None}
        previous = None
        while self.running:
            await RisingEdge(dut.aclk)
            await ReadOnly()
            values = [int(handle.value) for _, _, _, handle in self.handles]
            now = (int(ctl.ctl_advance.value), int(ctl.ctl_valid_s1.value), int(ctl.ctl_pass_idx_s1.value))
            if previous is not None:
                (advance, valid_s1, pass_s1), old_values = previous
                if advance:
                    stages = {2: pass_s1 if valid_s1 else None, 3: stages[2], 4: stages[3]}
                    moved = [stage for stage, held in stages.items() if held == last]
                    self.last_pass_moves += len(moved)
                    for index, (lane, name, stage, _) in enumerate(self.handles):
                        if stage not in moved or values[index] == old_values[index]:
                            continue
                        if lane >= ragged_from:
                            self.held_changes.append((self.tb.edge, lane, name))
                        else:
                            self.busy_changes += 1
            previous = (now, values)


# ------------------------------------------------------------------ the testbench
class HbdTb(DspTb):
    """One hbd_top instance: the shared testbench with the half-band decimator's register
    model, scoreboard and commit routines."""

    POWER_UP_IMMEDIATE = True
    REG_STATUS = REG_STATUS
    STATUS_BUSY = STATUS_BUSY
    REG_COMMIT = REG_COMMIT
    COMMIT_START = COMMIT_START
    STATUS_POLL_LIMIT = STATUS_POLL_LIMIT

    def __init__(self, dut, seed, watchdog_cycles, name, axil_master=True):
        params = params_from_env()
        super().__init__(dut, params, named_rng(seed, env_set_name()), watchdog_cycles, name,
                         params.BIN, params.SW, axil_master)
        self.regs = HbdRegisters(params)
        self.active = ([0] * params.K, params.qout_reset)

    def make_monitor(self):
        return HbdMonitor(self)

    def advance_handle(self):
        return self.dut.u_stream_ctl.ctl_advance

    def on_reset(self):
        self.regs = HbdRegisters(self.params)
        self.active = ([0] * self.params.K, self.params.qout_reset)

    # -------------------------------------------------------------- streams
    def drain_limit(self):
        waiting = self.source.count() + 2 * self.monitor.in_flight() + 4
        return 2000 + 3 * self.params.cycles_per_output * waiting + 20 * self.params.latency

    async def stream(self, samples, label):
        """Send, drain and check the whole epoch against the model."""
        self.send(samples)
        await self.drain()
        return check_epoch(self.epoch, label=label)

    async def wait_admitted(self, count, limit_cycles):
        """Wait until `count` samples of this epoch have been admitted."""
        for _ in range(limit_cycles):
            if self.monitor.admitted >= count:
                return
            await RisingEdge(self.dut.aclk)
        raise AssertionError(f"only {self.monitor.admitted} of {count} samples admitted in {limit_cycles} cycles")

    # -------------------------------------------------------------- registers
    async def reg_write(self, addr, value, strb=0xF, busy=False):
        """A write whose response must match the register model (updated); strobes with holes
        need the raw bus. Returns (resp, commit_started)."""
        data = to_unsigned(value, 32)
        resp = await DspTb.write(self, addr, data, strb)
        expected, started = self.regs.write(addr, data, strb, busy)
        assert resp == expected, (
            f"write 0x{addr:03x} = 0x{data:08x} strb 0x{strb:x} (BUSY {int(busy)}): resp {resp}, "
            f"model {expected}")
        return resp, started

    async def reg_read(self, addr, busy=False):
        """A read whose data and response must match the register model (STATUS.SAT from the
        epoch's replay, so only with the stream idle)."""
        data, resp = await self.read(addr)
        if addr & 0xFFC == REG_STATUS:
            self.regs.sat = self.epoch.expected_sat()
        expected_data, expected_resp = self.regs.read(addr, busy)
        assert (data, resp) == (expected_data, expected_resp), (
            f"read 0x{addr:03x}: data 0x{data:08x} resp {resp}, model 0x{expected_data:08x} resp {expected_resp}")
        return data

    async def program(self, taps, qout):
        """Write the shadow bank: every unique tap, then QOUT."""
        for k, tap in enumerate(taps):
            resp, _ = await self.reg_write(coeff_addr(k), tap)
            assert resp == RESP_OKAY, f"COEFF[{k}] write: resp {resp}"
        resp, _ = await self.reg_write(REG_QOUT, qout)
        assert resp == RESP_OKAY, f"QOUT write: resp {resp}"

    async def commit(self):
        resp, started = await self.reg_write(REG_COMMIT, COMMIT_START)
        assert resp == RESP_OKAY and started, f"COMMIT write: resp {resp}"

    async def load_bank(self, taps, qout, expect_accept=True, program=True):
        """Program, commit with the stream idle and wait; the verdict, STATUS and the swap count
        must match the model, and an accepted set applies from the next output."""
        assert self.stream_idle(), "load_bank needs an idle stream"
        if program:
            await self.program(taps, qout)
        swaps_before = self.monitor.swap_count
        await self.commit()
        status = await self.wait_not_busy()
        verdict = self.regs.verdict()
        assert verdict.accepted == expect_accept, (
            f"the model's verdict (S = {verdict.s}, bound {verdict.bound}) is not what the test expects")
        self.regs.sat = self.epoch.expected_sat()
        expected = self.regs.image(REG_STATUS)
        if expect_accept:
            expected &= ~STATUS_REJECTED      # the swap clears it
        assert status == expected, (
            f"commit of S = {verdict.s} (bound {verdict.bound}): STATUS 0x{status:x}, expected 0x{expected:x}")
        swaps = self.monitor.swap_count - swaps_before
        assert swaps == (1 if expect_accept else 0), f"{swaps} swaps seen for one commit"
        if expect_accept:
            self.regs.swapped()
            self.active = (list(self.regs.shadow_taps), self.regs.shadow_qout)
            index = outputs_for(len(self.epoch.samples))
            record = self.epoch.swap_records[-1]
            assert math.ceil(record["admitted"] / 2) == index, (
                f"idle swap after {record['admitted']} admissions, {len(self.epoch.samples)} samples accepted")
            self.epoch.swaps.append((index, list(self.active[0]), self.active[1]))
        return status

    def commit_resolved(self, label):
        """After a commit while streaming and a drain: place its swap, update the model."""
        epoch = self.epoch
        commit_write = epoch.last_commit_write()
        taps, qout = list(self.regs.shadow_taps), self.regs.shadow_qout
        verdict = self.regs.verdict()
        assert verdict.accepted, "commit_resolved is for accepted sets"
        index, window = resolve_switch(epoch, taps, qout, commit_write, label)
        self.regs.swapped()
        self.active = (taps, qout)
        return window

    async def read_shadow(self):
        """(QOUT, [COEFF images]) as read over AXI4-Lite."""
        qout = await self.read_ok(REG_QOUT)
        images = [await self.read_ok(coeff_addr(k)) for k in range(self.params.K)]
        return qout, images

    async def check_shadow(self):
        """QOUT and every COEFF read as the register model holds them."""
        qout, images = await self.read_shadow()
        assert qout == self.regs.shadow_qout, f"QOUT reads {qout}, model {self.regs.shadow_qout}"
        for k, image in enumerate(images):
            expected = to_unsigned(self.regs.shadow_taps[k], 32)
            assert image == expected, f"COEFF[{k}] reads 0x{image:08x}, model 0x{expected:08x}"

    async def check_status_idle(self):
        """With the stream idle and no commit open: STATUS as the models predict."""
        return await self.reg_read(REG_STATUS)

    async def check_reset_registers(self):
        """Every mapped register at its reset value."""
        for addr, value in sorted(HbdRegisters(self.params).reset_values().items()):
            data = await self.read_ok(addr)
            assert data == value, f"register 0x{addr:03x} reads 0x{data:x} after reset, expected 0x{value:x}"

    async def clear_sat(self, strb=0x1):
        """A W1C write of SAT with strobes `strb` (stream idle)."""
        await self.reg_write(REG_STATUS, STATUS_SAT, strb)
        if strb & 1:
            self.epoch.sat_clears.append(len(self.epoch.words))
