"""Unit test of fir_stream_ctl (with its dsp_skid_buf input buffer) against a cycle model.

The model is the sequencer of doc/fir/spec.rst ("Folded schedule", "Pipeline", "Latency",
"Reset"): a two-entry input buffer with a registered ready, admission of a sample when the
next pass is 0, the write pointer, per-lane read addresses (w - p*L - j) mod N, lane masks
(lanes 0..R-1 in the last pass), the issue/fetch/multiply/accumulate valid bits, the
first-pass flag, the sum-valid token with the Qout fetched with the taps, advance and
swap_ok. Every output is compared every cycle under random s_axis gaps, random advance stalls
(driven through fa_res_valid and outbuf_ready) and bank_qout changes at legal swap edges.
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

WATCHDOG_CYCLES = 40000
INBUF_DEPTH = 2

PARAMETER_SETS = {
    "default": {},
    "n33_l4": {"N": 33, "L": 4},
    "n4_l4": {"N": 4, "L": 4},
    "n8_l1": {"N": 8, "L": 1},
    "n5_l3": {"N": 5, "L": 3},
}

# Named seeds of the random cases:
# (seed, s_axis offer probability, stall start probability, longest stall, bank change probability)
RANDOM_PROFILES = {
    "full_rate_light_stalls": (5101, 0.95, 0.05, 3, 0.3),
    "gappy_heavy_stalls": (5102, 0.3, 0.25, 6, 0.5),
    "mixed": (5103, 0.6, 0.12, 10, 0.2),
}
SEED_SCHEDULE = 5104
SEED_BACK_TO_BACK = 5105
SEED_STALLS = 5106
SEED_IDLE = 5107

# The schedule tables of doc/fir/spec.rst, "Folded schedule", as printed there.
SPEC_SCHEDULE_TABLES = {
    (32, 4): """
   lane 0  b0     b4     b8     b12    b16    b20    b24    b28
   lane 1  b1     b5     b9     b13    b17    b21    b25    b29
   lane 2  b2     b6     b10    b14    b18    b22    b26    b30
   lane 3  b3     b7     b11    b15    b19    b23    b27    b31
""",
    (33, 4): """
   lane 0  b0   b4   b8   b12  b16  b20  b24  b28  b32
   lane 1  b1   b5   b9   b13  b17  b21  b25  b29  hold
   lane 2  b2   b6   b10  b14  b18  b22  b26  b30  hold
   lane 3  b3   b7   b11  b15  b19  b23  b27  b31  hold
""",
}

OUTPUTS = [
    "s_axis_tready", "ctl_advance", "ctl_swap_ok", "ctl_buf_wr_en", "ctl_buf_wr_addr",
    "ctl_buf_wr_data", "ctl_buf_rd_addr_s1", "ctl_next_pass_s0", "ctl_valid_s1", "ctl_pass_idx_s1",
    "ctl_fetch_en_s1", "ctl_mult_en_s2", "ctl_acc_en_s3", "ctl_acc_first_s3", "ctl_sum_valid_s4",
    "ctl_sum_qout_s4",
]
# Outputs that come from registers alone (no advance term): they must not move while idle.
IDLE_STABLE = [name for name in OUTPUTS if name not in ("ctl_advance", "ctl_swap_ok")]
# Outputs that are flops (spec "Units and their interfaces", "Sample-buffer addressing"):
# new input values inside a cycle must not move them.
FLOP_OUTPUTS = ["s_axis_tready", "ctl_buf_wr_addr", "ctl_buf_wr_data", "ctl_buf_rd_addr_s1",
                "ctl_next_pass_s0", "ctl_valid_s1", "ctl_pass_idx_s1", "ctl_sum_valid_s4",
                "ctl_sum_qout_s4"]


class Config:
    def __init__(self, params):
        self.n = params["N"]
        self.lanes = params["L"]
        self.bin_w = params["BIN"]
        self.passes = -(-self.n // self.lanes)
        self.ragged = self.n - (self.passes - 1) * self.lanes
        self.aw = clog2(self.n)
        self.qw = clog2(params["BACC"])
        self.sw = 8 * -(-self.bin_w // 8)

    def schedule(self):
        """table[p][j] = tap index of lane j in pass p, None where the lane holds."""
        text = SPEC_SCHEDULE_TABLES.get((self.n, self.lanes))
        if text is None:
            return [[p * self.lanes + j if p * self.lanes + j < self.n else None
                     for j in range(self.lanes)] for p in range(self.passes)]
        rows = [line.split()[2:] for line in text.strip().splitlines()]
        return [[None if rows[j][p] == "hold" else int(rows[j][p][1:]) for j in range(self.lanes)]
                for p in range(self.passes)]

    def lane_mask(self, pass_idx):
        lanes = self.ragged if pass_idx == self.passes - 1 else self.lanes
        return (1 << lanes) - 1


class IssuedPass:
    """One issued pass as it moves from the issue register through fetch, multiply, accumulate."""

    def __init__(self, pass_idx, output, slot):
        self.pass_idx = pass_idx
        self.output = output
        self.slot = slot
        self.qout = None


class StreamCtlModel:
    def __init__(self, cfg):
        self.cfg = cfg
        self.in_reset = True
        self.reset()

    def reset(self):
        self.inbuf = []
        self.ready = 0
        self.write_ptr = 0
        self.next_pass = 0
        self.s1 = None
        self.s2 = None
        self.s3 = None
        self.s4 = None
        self.admitted = 0
        self.fetch_qouts = {}

    @staticmethod
    def advance(inputs):
        return int(not (inputs["fa_res_valid"] and not inputs["outbuf_ready"]))

    def drained(self):
        return (not self.inbuf and self.next_pass == 0 and self.s1 is None and self.s2 is None
                and self.s3 is None and self.s4 is None)

    def admits(self, inputs):
        return bool(self.advance(inputs) and self.next_pass == 0 and self.inbuf)

    def expected(self, inputs):
        cfg = self.cfg
        adv = self.advance(inputs)
        admit = self.admits(inputs)
        rd_addrs = [None] * cfg.lanes
        if self.s1 is not None:
            mask = cfg.lane_mask(self.s1.pass_idx)
            for lane in range(cfg.lanes):
                if mask >> lane & 1:
                    rd_addrs[lane] = (self.s1.slot - self.s1.pass_idx * cfg.lanes - lane) % cfg.n

        def enables(stage):
            return cfg.lane_mask(stage.pass_idx) if adv and stage is not None else 0

        return {
            "s_axis_tready": self.ready,
            "ctl_advance": adv,
            "ctl_swap_ok": int(adv and self.next_pass == 0),
            "ctl_buf_wr_en": int(admit),
            "ctl_buf_wr_addr": self.write_ptr if admit else None,
            "ctl_buf_wr_data": self.inbuf[0] if admit else None,
            "ctl_buf_rd_addr_s1": rd_addrs,
            "ctl_next_pass_s0": self.next_pass,
            "ctl_valid_s1": int(self.s1 is not None),
            "ctl_pass_idx_s1": self.s1.pass_idx if self.s1 is not None else None,
            "ctl_fetch_en_s1": enables(self.s1),
            "ctl_mult_en_s2": enables(self.s2),
            "ctl_acc_en_s3": enables(self.s3),
            "ctl_acc_first_s3": int(self.s3.pass_idx == 0) if self.s3 is not None else None,
            "ctl_sum_valid_s4": int(self.s4 is not None),
            "ctl_sum_qout_s4": self.s4[1] if self.s4 is not None else None,
        }

    def step(self, inputs):
        """One rising edge. Returns whether s_axis handed a sample over."""
        if self.in_reset:
            self.reset()
            return False
        cfg = self.cfg
        adv = self.advance(inputs)
        admit = self.admits(inputs)
        handshake = bool(inputs["s_axis_tvalid"] and self.ready)
        issue = bool(adv and (self.next_pass != 0 or self.inbuf))
        if admit:
            self.inbuf.pop(0)
        if handshake:
            self.inbuf.append(inputs["s_axis_tdata"] & ((1 << cfg.bin_w) - 1))
        self.ready = int(len(self.inbuf) < INBUF_DEPTH)
        if adv:
            last = self.s3 is not None and self.s3.pass_idx == cfg.passes - 1
            self.s4 = (self.s3.output, self.s3.qout) if last else None
            self.s3 = self.s2
            self.s2 = self.s1
            if self.s2 is not None:
                self.s2.qout = inputs["bank_qout"]
                seen = self.fetch_qouts.setdefault(self.s2.output, set())
                seen.add(inputs["bank_qout"])
                assert len(seen) == 1, "testbench changed bank_qout inside one output's fetches"
            if issue:
                if self.next_pass == 0:
                    self.s1 = IssuedPass(0, self.admitted, self.write_ptr)
                    self.admitted += 1
                    self.write_ptr = (self.write_ptr + 1) % cfg.n
                else:
                    self.s1 = IssuedPass(self.next_pass, self.s1.output, self.s1.slot)
                self.next_pass = (self.next_pass + 1) % cfg.passes
            else:
                self.s1 = None
        return handshake


class StallPattern:
    """Random stall episodes of 1..max_len cycles starting with probability start_prob."""

    def __init__(self, rng, start_prob, max_len):
        self.rng = rng
        self.start_prob = start_prob
        self.max_len = max_len
        self.left = 0

    def next(self):
        if self.left == 0 and self.rng.random() < self.start_prob:
            self.left = self.rng.randint(1, self.max_len)
        if self.left:
            self.left -= 1
            return True
        return False


class Bench:
    def __init__(self, dut, name, seed):
        self.dut = dut
        self.name = name
        params = env_params()
        self.cfg = Config(params)
        self.model = StreamCtlModel(self.cfg)
        self.rng = random.Random(seed)
        self.cycle = 0
        self.cover = {}
        self.inputs = {"s_axis_tvalid": 0, "s_axis_tdata": 0, "fa_res_valid": 0, "outbuf_ready": 1,
                       "bank_qout": 0}
        self.pending_qout = None
        self.qout_changed = False
        self.prev = None
        self.history = []
        self.record = False
        self.last_expected = None
        self.handles = {signal: getattr(dut, signal) for signal in OUTPUTS}
        dut.rst_n.value = 0
        self.apply_inputs()
        start_clock(dut.clk)
        cocotb.start_soon(watchdog(dut.clk, WATCHDOG_CYCLES, name))

    def hit(self, point):
        self.cover[point] = self.cover.get(point, 0) + 1

    def require(self, points):
        missing = [p for p in points if not self.cover.get(p)]
        assert not missing, f"{self.name}: cover points not hit: {missing}; hit {self.cover}"

    def stall_points(self):
        return [f"stall_pass_{p}" for p in range(self.cfg.passes)]

    def apply_inputs(self):
        for name, value in self.inputs.items():
            getattr(self.dut, name).value = value

    def observe(self):
        seen = {name: int(handle.value) for name, handle in self.handles.items()}
        packed = seen["ctl_buf_rd_addr_s1"]
        mask = (1 << self.cfg.aw) - 1
        seen["ctl_buf_rd_addr_s1"] = [(packed >> (lane * self.cfg.aw)) & mask
                                      for lane in range(self.cfg.lanes)]
        return seen

    def compare(self, seen, expected, where):
        errors = []
        for name, value in expected.items():
            if name == "ctl_buf_rd_addr_s1":
                for lane, addr in enumerate(value):
                    if addr is not None and seen[name][lane] != addr:
                        errors.append(f"{name}[lane {lane}] expected {addr} seen {seen[name][lane]}")
            elif value is not None and seen[name] != value:
                errors.append(f"{name} expected {value} seen {seen[name]}")
        if errors:
            model = self.model
            state = (f"model: next_pass {model.next_pass} inbuf {model.inbuf} write_ptr "
                     f"{model.write_ptr} s1 {self.describe(model.s1)} s2 {self.describe(model.s2)} "
                     f"s3 {self.describe(model.s3)} s4 {model.s4}; inputs {self.inputs}")
            raise AssertionError(f"{self.name}: cycle {self.cycle} ({where}): " + "; ".join(errors)
                                 + "; " + state)

    @staticmethod
    def describe(stage):
        if stage is None:
            return None
        return f"(out {stage.output} pass {stage.pass_idx} slot {stage.slot} qout {stage.qout})"

    def choose_flow(self, stall):
        if stall:
            self.inputs["fa_res_valid"], self.inputs["outbuf_ready"] = 1, 0
        else:
            self.inputs["fa_res_valid"], self.inputs["outbuf_ready"] = self.rng.choice(
                [(0, 0), (0, 1), (1, 1)])

    async def run_cycle(self, offer_prob=0.0, stall=False, qout_prob=0.0):
        """One cycle, entered just after a rising edge: drive, check at ReadOnly, take the edge."""
        model = self.model
        self.qout_changed = self.pending_qout is not None
        if self.qout_changed:
            self.inputs["bank_qout"] = self.pending_qout
            self.pending_qout = None
            self.hit("bank_qout_change")
        if not self.inputs["s_axis_tvalid"] and self.rng.random() < offer_prob:
            self.inputs["s_axis_tvalid"] = 1
            self.inputs["s_axis_tdata"] = self.rng.getrandbits(self.cfg.sw)
        self.choose_flow(stall)
        before_inputs = self.observe()
        self.apply_inputs()
        await ReadOnly()
        seen = self.observe()
        expected = model.expected(self.inputs)
        self.compare(seen, expected, "before edge")
        moved = [f"{name} {before_inputs[name]} -> {seen[name]}" for name in FLOP_OUTPUTS
                 if before_inputs[name] != seen[name]]
        assert not moved, (f"{self.name}: cycle {self.cycle}: flop outputs changed with the inputs, "
                           f"no clock edge: {'; '.join(moved)}")
        self.check_idle(seen, expected)
        self.collect_cover(expected)
        self.last_expected = expected
        if self.record:
            self.history.append((self.cycle, seen))
        if expected["ctl_swap_ok"] and not model.in_reset and self.rng.random() < qout_prob:
            self.pending_qout = self.rng.getrandbits(self.cfg.qw)
        await edge_then_settle(self.dut.clk)
        self.cycle += 1
        handshake = model.step(self.inputs)
        if handshake:
            self.inputs["s_axis_tvalid"] = 0
        return handshake

    def check_idle(self, seen, expected):
        """Low-power contract: drained and s_axis idle, no register output moves."""
        drained = self.model.drained() and not self.model.in_reset
        if drained and self.prev is not None:
            prev_seen, prev_expected = self.prev
            moved = []
            for name in IDLE_STABLE:
                if prev_expected[name] != expected[name]:
                    continue
                if name == "ctl_sum_qout_s4" and self.qout_changed:
                    continue
                if seen[name] != prev_seen[name]:
                    moved.append(f"{name} {prev_seen[name]} -> {seen[name]}")
            if moved:
                raise AssertionError(f"{self.name}: cycle {self.cycle}: register outputs changed with "
                                     f"s_axis idle and the pipeline drained: {'; '.join(moved)}")
            self.hit("idle_cycle")
        self.prev = (seen, expected) if drained else None

    def collect_cover(self, expected):
        model = self.model
        if model.in_reset:
            return
        if not expected["ctl_advance"]:
            if model.s1 is not None:
                self.hit(f"stall_pass_{model.s1.pass_idx}")
            if len(model.inbuf) == INBUF_DEPTH:
                self.hit("inbuf_full_while_frozen")
            if model.s4 is not None:
                self.hit("sum_valid_held_in_stall")
        if expected["ctl_buf_wr_en"] and model.s1 is not None and model.s1.pass_idx == self.cfg.passes - 1:
            self.hit("back_to_back_admission")
        if model.s4 is not None and model.s4[1] != self.inputs["bank_qout"]:
            self.hit("qout_token_across_change")
        if len(model.inbuf) == INBUF_DEPTH:
            self.hit("inbuf_full_tready_low")

    async def start(self):
        """Reset from time 0 (random power-up state), released just after the third edge."""
        await Timer(1, unit="ns")
        self.compare(self.observe(), self.model.expected(self.inputs), "rst_n low from time 0")
        for _ in range(3):
            await self.run_cycle()
        self.release()

    def release(self):
        self.dut.rst_n.value = 1
        self.model.in_reset = False

    async def reset(self, cycles, offer_prob=0.5):
        """Asynchronous reset in the middle of operation, entered just after an edge."""
        await Timer(2, unit="ns")
        self.dut.rst_n.value = 0
        self.model.in_reset = True
        self.model.reset()
        self.pending_qout = None
        await Timer(1, unit="ns")
        self.compare(self.observe(), self.model.expected(self.inputs),
                     "1 ns after asynchronous reset assertion, no clock edge")
        self.hit("reset_mid_operation")
        for _ in range(cycles):
            await self.run_cycle(offer_prob, self.rng.random() < 0.5)
        self.release()

    async def drain(self, cycles=None):
        """Run without new samples: a fixed count, or until the held beat and the engine are done."""
        if cycles is not None:
            for _ in range(cycles):
                await self.run_cycle()
            return
        for _ in range(4 * self.cfg.passes + 20):
            await self.run_cycle()
            if self.model.drained() and not self.inputs["s_axis_tvalid"]:
                return
        raise AssertionError(f"{self.name}: cycle {self.cycle}: engine did not drain")


@cocotb.test()
async def test_schedule_table(dut):
    """Directed: isolated samples follow the spec's schedule table, addresses and latency."""
    bench = Bench(dut, "schedule_table", SEED_SCHEDULE)
    cfg = bench.cfg
    table = cfg.schedule()
    await bench.start()
    await bench.drain(4)
    gap = cfg.passes + 8
    for sample in range(cfg.n + 3):
        if sample == cfg.n // 2:
            await bench.reset(2, offer_prob=0.0)
            await bench.drain(4)
        slot = bench.model.write_ptr
        bench.history = []
        bench.record = True
        while not await bench.run_cycle(offer_prob=1.0):
            pass
        edge_a = bench.cycle
        for _ in range(gap):
            await bench.run_cycle()
        bench.record = False
        for cycle, seen in bench.history:
            where = f"sample {sample}, {cycle - edge_a} cycles after the s_axis handshake edge"
            assert seen["ctl_buf_wr_en"] == int(cycle == edge_a), f"{where}: wr_en {seen['ctl_buf_wr_en']}"
            offset = cycle - edge_a - 1
            issued = 0 <= offset < cfg.passes
            assert seen["ctl_valid_s1"] == int(issued), f"{where}: valid_s1 {seen['ctl_valid_s1']}"
            fetch_mask = mult_mask = acc_mask = 0
            if issued:
                assert seen["ctl_pass_idx_s1"] == offset, f"{where}: pass_idx_s1 {seen['ctl_pass_idx_s1']}"
                fetch_mask = sum(1 << j for j, tap in enumerate(table[offset]) if tap is not None)
                for lane, tap in enumerate(table[offset]):
                    if tap is not None:
                        assert seen["ctl_buf_rd_addr_s1"][lane] == (slot - tap) % cfg.n, (
                            f"{where}: lane {lane} (tap b{tap}) read address "
                            f"{seen['ctl_buf_rd_addr_s1'][lane]}, expected {(slot - tap) % cfg.n}")
            if 0 <= offset - 1 < cfg.passes:
                mult_mask = sum(1 << j for j, tap in enumerate(table[offset - 1]) if tap is not None)
            if 0 <= offset - 2 < cfg.passes:
                acc_mask = sum(1 << j for j, tap in enumerate(table[offset - 2]) if tap is not None)
                assert seen["ctl_acc_first_s3"] == int(offset == 2), f"{where}: acc_first_s3"
            assert seen["ctl_fetch_en_s1"] == fetch_mask, f"{where}: fetch_en {seen['ctl_fetch_en_s1']:#x}"
            assert seen["ctl_mult_en_s2"] == mult_mask, f"{where}: mult_en {seen['ctl_mult_en_s2']:#x}"
            assert seen["ctl_acc_en_s3"] == acc_mask, f"{where}: acc_en {seen['ctl_acc_en_s3']:#x}"
            # sum valid after edge a+P+3 (spec "Latency": accumulate complete at a+P+3)
            assert seen["ctl_sum_valid_s4"] == int(cycle == edge_a + cfg.passes + 3), (
                f"{where}: sum_valid_s4 {seen['ctl_sum_valid_s4']}")
        bench.hit("schedule_output_checked")
    bench.require(["schedule_output_checked", "reset_mid_operation", "idle_cycle"])


@cocotb.test()
async def test_back_to_back(dut):
    """Full rate: one admission every P cycles (every cycle at P = 1) with no idle cycle."""
    bench = Bench(dut, "back_to_back", SEED_BACK_TO_BACK)
    cfg = bench.cfg
    await bench.start()
    for phase in range(2):
        admissions = []
        for _ in range(12 * cfg.passes + 20):
            await bench.run_cycle(offer_prob=1.0)
            if bench.last_expected["ctl_buf_wr_en"]:
                admissions.append(bench.cycle)
        gaps = {b - a for a, b in zip(admissions, admissions[1:])}
        assert gaps == {cfg.passes}, f"phase {phase}: admission spacing {sorted(gaps)}, expected {cfg.passes}"
        assert len(admissions) >= 12, f"phase {phase}: only {len(admissions)} admissions"
        if phase == 0:
            await bench.reset(3, offer_prob=1.0)
    await bench.drain()
    bench.require(["back_to_back_admission", "reset_mid_operation"]
                  + (["inbuf_full_tready_low"] if cfg.passes > 1 else []))


@cocotb.test()
async def test_stall_every_pass(dut):
    """A stall at each pass index (the ragged one too) freezes the sequencer and resumes."""
    bench = Bench(dut, "stall_every_pass", SEED_STALLS)
    cfg = bench.cfg
    await bench.start()
    for round_index in range(3):
        for target in range(cfg.passes):
            # run until the target pass sits in the issue register, then hold advance low
            for _ in range(4 * cfg.passes + 10):
                if bench.model.s1 is not None and bench.model.s1.pass_idx == target:
                    break
                await bench.run_cycle(offer_prob=0.8)
            else:
                raise AssertionError(f"pass {target} never reached the issue register")
            for _ in range(1 + (target + round_index) % 4):
                await bench.run_cycle(offer_prob=1.0, stall=True)
        if round_index == 1:
            await bench.reset(2)
    await bench.drain()
    bench.require(bench.stall_points() + ["inbuf_full_while_frozen", "reset_mid_operation"])


@cocotb.test()
async def test_idle_quiet(dut):
    """With s_axis idle and the pipeline drained no register output changes, whatever advance does."""
    bench = Bench(dut, "idle_quiet", SEED_IDLE)
    await bench.start()
    for phase in range(3):
        for _ in range(80):
            await bench.run_cycle(stall=bench.rng.random() < 0.3)
        for _ in range(5 * bench.cfg.passes):
            await bench.run_cycle(offer_prob=0.5, stall=bench.rng.random() < 0.2, qout_prob=0.5)
        await bench.drain()
        if phase == 1:
            await bench.reset(2, offer_prob=0.0)
    assert bench.cover.get("idle_cycle", 0) >= 200, f"only {bench.cover.get('idle_cycle', 0)} idle cycles"
    bench.require(["reset_mid_operation", "bank_qout_change"])


@cocotb.test()
async def test_random(dut):
    """Random s_axis gaps, advance stalls and bank_qout changes on named seeds, reset mid-way."""
    bench = None
    for profile, (seed, offer_prob, stall_prob, stall_len, qout_prob) in RANDOM_PROFILES.items():
        if bench is None:
            bench = Bench(dut, f"random_{profile}", seed)
            await bench.start()
        else:
            bench.name = f"random_{profile}"
            bench.rng = random.Random(seed)
        stalls = StallPattern(bench.rng, stall_prob, stall_len)
        for cycle in range(1800):
            await bench.run_cycle(offer_prob, stalls.next(), qout_prob)
            if cycle == 900:
                await bench.reset(bench.rng.randint(1, 3))
        await bench.drain()
        dut._log.info("after %s: cover %s", profile, dict(sorted(bench.cover.items())))
    bench.require(bench.stall_points() + [
        "inbuf_full_while_frozen", "sum_valid_held_in_stall", "back_to_back_admission",
        "bank_qout_change", "qout_token_across_change", "inbuf_full_tready_low", "idle_cycle",
        "reset_mid_operation"])


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_fir_stream_ctl_sim(set_name):
    run_unit(["fir_stream_ctl"], "fir_stream_ctl", "test_fir_stream_ctl",
             "ut1_fir_stream_ctl", set_name, with_defaults(PARAMETER_SETS[set_name]), seed=5100)
