"""Unit test of hbd_stream_ctl (with its dsp_skid_buf input buffer) against a cycle model.

The model is the sequencer of the specification ("Folded schedule", "Even-buffer addressing",
"Odd-line addressing", "Phase handling", "Throughput", "Stall in the middle of an output",
"Pipeline", "Advance", "Latency", "Swap point", "Reset"), written here from it:

* a two-entry input buffer whose ready is a flop (fewer than two entries; low in reset, high on
  the first edge after release); the admitted sample is its head, low BIN bits of TDATA;
* advance = !(fa_res_valid && !outbuf_ready); ctl_phase toggles on every admission only;
* even admission: advance, a buffered sample, phase 0 and next pass 0; it writes the even
  buffer at we (+1 mod 2K) and issues pass 0; odd admission: advance, a buffered sample and
  phase 1, also between passes; it writes the odd line at wo (+1 mod K) and issues nothing;
* passes 1..P-1 issue on the following advance edges; lane j of pass p serves k = p*L + j,
  lanes with k >= K disabled (only 0..R-1 in the last pass); read addresses (we_m - k) and
  (we_m + 1 + k) mod 2K; fetch, multiply and accumulate enables are advance AND the stage's
  valid bit AND the lane mask, the centre enables the same for pass 0; ctl_acc_first_s3 marks
  pass 0; ctl_sum_valid_s4 rises after the last pass's accumulate edge and carries the Qout
  that bank_qout showed at the last pass's fetch;
* ctl_swap_ok = advance && next pass 0; everything holds while advance is low.

Every output and the observation points ctl_phase, ctl_next_pass_s0 and ctl_valid_s1 are
compared every cycle under random s_axis gaps, random stalls (driven through fa_res_valid and
outbuf_ready) and bank_qout changes on swap edges (as the active bank changes). Directed tests
check the latency table, the full-load rate max(2, P), the phase across stalls and gaps with an
odd count before them, stalls at every pass, the swap rule and the idle quietness.
"""

import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ReadOnly, Timer

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from hbdunit import (  # noqa: E402
    RAGGED, Watchdog, edge_then_settle, hold_reset_from_time_zero, named_rng, run_unit,
    start_clock, env_set_name, unit_params, unpack,
)

WATCHDOG_CYCLES = 60000
INBUF_DEPTH = 2

PARAMETER_SETS = {
    # K = 6, L = 3: P = 2, R = 3, one input sample per cycle at full load.
    "defaults": {},
    # K = 5, L = 2: P = 3, R = 1 (ragged last pass); BIN = 12 puts pad bits into TDATA.
    "nt19_l2_bin12": dict(RAGGED, BIN=12),
}

# Named seeds of the random cases:
# (seed, s_axis offer probability, stall start probability, longest stall, qout change probability)
RANDOM_PROFILES = {
    "full_rate_light_stalls": (0x5C7A0101, 0.95, 0.05, 3, 0.3),
    "gappy_heavy_stalls": (0x5C7A0102, 0.3, 0.25, 6, 0.5),
    "mixed": (0x5C7A0103, 0.6, 0.12, 10, 0.2),
}
SEED_SCHEDULE = 0x5C7A0001
SEED_FULL_LOAD = 0x5C7A0002
SEED_PHASE = 0x5C7A0003
SEED_STALLS = 0x5C7A0004
SEED_SWAP = 0x5C7A0005
SEED_IDLE = 0x5C7A0006

OUTPUTS = [
    "s_axis_tready", "ctl_advance", "ctl_swap_ok", "ctl_even_wr_en", "ctl_even_wr_addr",
    "ctl_odd_wr_en", "ctl_odd_ptr", "ctl_wr_data", "ctl_rd_addr_a_s1", "ctl_rd_addr_b_s1",
    "ctl_pass_idx_s1", "ctl_fetch_en_s1", "ctl_mult_en_s2", "ctl_acc_en_s3", "ctl_acc_first_s3",
    "ctl_centre_en_s1", "ctl_centre_en_s2", "ctl_centre_en_s3", "ctl_sum_valid_s4",
    "ctl_sum_qout_s4",
]
# Internal observation points named by the specification.
INTERNALS = ["ctl_phase", "ctl_next_pass_s0", "ctl_valid_s1"]
# Outputs that come from registers alone (no advance term): they must not move while idle.
IDLE_STABLE = [name for name in OUTPUTS + INTERNALS
               if name not in ("ctl_advance", "ctl_swap_ok")]
# Outputs that are flops (the input buffer's ready, the pointers, the read-address registers,
# the issued pass, the token): new input values inside a cycle must not move them.
FLOP_OUTPUTS = ["s_axis_tready", "ctl_even_wr_addr", "ctl_odd_ptr", "ctl_wr_data",
                "ctl_rd_addr_a_s1", "ctl_rd_addr_b_s1", "ctl_pass_idx_s1", "ctl_acc_first_s3",
                "ctl_sum_valid_s4", "ctl_sum_qout_s4"] + INTERNALS
ADDRESS_OUTPUTS = ("ctl_rd_addr_a_s1", "ctl_rd_addr_b_s1")


class IssuedPass:
    """One issued pass as it moves from the issue register through fetch, multiply, accumulate."""

    def __init__(self, pass_idx, output, slot):
        self.pass_idx = pass_idx
        self.output = output
        self.slot = slot
        self.qout = None


class StreamCtlModel:
    def __init__(self, params):
        self.p = params
        self.in_reset = True
        self.reset()

    def reset(self):
        self.inbuf = []
        self.ready = 0
        self.phase = 0
        self.we = 0
        self.wo = 0
        self.next_pass = 0
        self.s1 = None
        self.s2 = None
        self.s3 = None
        self.s4 = None
        self.outputs = 0          # even admissions since reset
        self.odd_count = 0        # odd admissions since reset

    @staticmethod
    def advance(inputs):
        return int(not (inputs["fa_res_valid"] and not inputs["outbuf_ready"]))

    def drained(self):
        return (not self.inbuf and self.next_pass == 0 and self.s1 is None and self.s2 is None
                and self.s3 is None and self.s4 is None)

    def admission(self, inputs):
        """'even', 'odd' or None for the coming edge."""
        if self.in_reset or not self.advance(inputs) or not self.inbuf:
            return None
        if self.phase == 1:
            return "odd"
        return "even" if self.next_pass == 0 else None

    def enables(self, stage, adv):
        return self.p.lane_mask(stage.pass_idx) if adv and stage is not None else 0

    def expected(self, inputs):
        p = self.p
        adv = self.advance(inputs)
        admit = self.admission(inputs)
        addr_a = [None] * p.L
        addr_b = [None] * p.L
        if self.s1 is not None:
            for lane in range(p.L):
                k = p.tap(self.s1.pass_idx, lane)
                if k is not None:
                    addr_a[lane] = (self.s1.slot - k) % p.EVEN_N
                    addr_b[lane] = (self.s1.slot + 1 + k) % p.EVEN_N

        def pass0(stage):
            return int(bool(adv and stage is not None and stage.pass_idx == 0))

        return {
            "s_axis_tready": self.ready,
            "ctl_advance": adv,
            "ctl_swap_ok": int(bool(adv and self.next_pass == 0)),
            "ctl_even_wr_en": int(admit == "even"),
            "ctl_even_wr_addr": self.we,
            "ctl_odd_wr_en": int(admit == "odd"),
            "ctl_odd_ptr": self.wo,
            "ctl_wr_data": self.inbuf[0] if admit else None,
            "ctl_rd_addr_a_s1": addr_a,
            "ctl_rd_addr_b_s1": addr_b,
            "ctl_pass_idx_s1": self.s1.pass_idx if self.s1 is not None else None,
            "ctl_fetch_en_s1": self.enables(self.s1, adv),
            "ctl_mult_en_s2": self.enables(self.s2, adv),
            "ctl_acc_en_s3": self.enables(self.s3, adv),
            "ctl_acc_first_s3": int(self.s3.pass_idx == 0) if self.s3 is not None else None,
            "ctl_centre_en_s1": pass0(self.s1),
            "ctl_centre_en_s2": pass0(self.s2),
            "ctl_centre_en_s3": pass0(self.s3),
            "ctl_sum_valid_s4": int(self.s4 is not None),
            "ctl_sum_qout_s4": self.s4[1] if self.s4 is not None else None,
            "ctl_phase": self.phase,
            "ctl_next_pass_s0": self.next_pass,
            "ctl_valid_s1": int(self.s1 is not None),
        }

    def step(self, inputs):
        """One rising edge. Returns (s_axis handshake, admission kind)."""
        if self.in_reset:
            self.reset()
            return False, None
        p = self.p
        adv = self.advance(inputs)
        admit = self.admission(inputs)
        handshake = bool(inputs["s_axis_tvalid"] and self.ready)
        slot = self.we
        if admit:
            self.inbuf.pop(0)
            self.phase ^= 1
        if admit == "even":
            self.we = (self.we + 1) % p.EVEN_N
        elif admit == "odd":
            self.wo = (self.wo + 1) % p.K
            self.odd_count += 1
        if handshake:
            self.inbuf.append(inputs["s_axis_tdata"] & ((1 << p.BIN) - 1))
        self.ready = int(len(self.inbuf) < INBUF_DEPTH)
        if adv:
            last = self.s3 is not None and self.s3.pass_idx == p.P - 1
            self.s4 = (self.s3.output, self.s3.qout) if last else None
            self.s3 = self.s2
            self.s2 = self.s1
            if self.s2 is not None and self.s2.pass_idx == p.P - 1:
                self.s2.qout = inputs["bank_qout"]
            if self.next_pass != 0:
                self.s1 = IssuedPass(self.next_pass, self.s1.output, self.s1.slot)
                self.next_pass = (self.next_pass + 1) % p.P
            elif admit == "even":
                self.s1 = IssuedPass(0, self.outputs, slot)
                self.outputs += 1
                self.next_pass = 1 % p.P
            else:
                self.s1 = None
        return handshake, admit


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
        self.p = unit_params()
        self.model = StreamCtlModel(self.p)
        self.rng = named_rng(seed, env_set_name())
        self.cycle = 0
        self.cover = {}
        self.inputs = {"s_axis_tvalid": 0, "s_axis_tdata": 0, "fa_res_valid": 0, "outbuf_ready": 1,
                       "bank_qout": self.p.QOUT_RST}
        self.pending_qout = None
        self.qout_changed = False
        self.prev = None
        self.history = []
        self.record = False
        self.last_expected = None
        self.last_admit = None
        self.last_handshake = False
        self.admissions = []          # (edge, kind) since the last reset
        # The swap rule, kept apart from the model: the Qout after the latest swap edge at or
        # before each output's even admission is the Qout its token must carry.
        self.active_qout = self.inputs["bank_qout"]
        self.output_qout = {}
        self.handles = {name: getattr(dut, name) for name in OUTPUTS + INTERNALS}
        self.watchdog = Watchdog(dut.clk, WATCHDOG_CYCLES, name)

    def hit(self, point):
        self.cover[point] = self.cover.get(point, 0) + 1

    def require(self, points):
        missing = [point for point in points if not self.cover.get(point)]
        assert not missing, f"{self.name}: cover points not hit: {missing}; hit {self.cover}"

    def stall_points(self):
        return [f"stall_pass_{p}" for p in range(self.p.P)]

    def apply_inputs(self):
        for name, value in self.inputs.items():
            getattr(self.dut, name).value = value

    def observe(self):
        seen = {name: int(handle.value) for name, handle in self.handles.items()}
        for name in ADDRESS_OUTPUTS:
            seen[name] = unpack(seen[name], self.p.EW, self.p.L)
        return seen

    def compare(self, seen, expected, where):
        errors = []
        for name, value in expected.items():
            if name in ADDRESS_OUTPUTS:
                for lane, addr in enumerate(value):
                    if addr is not None and seen[name][lane] != addr:
                        errors.append(f"{name}[lane {lane}] expected {addr} seen {seen[name][lane]}")
            elif value is not None and seen[name] != value:
                errors.append(f"{name} expected {value} seen {seen[name]}")
        if errors:
            model = self.model
            state = (f"model: phase {model.phase} next_pass {model.next_pass} inbuf {model.inbuf} "
                     f"we {model.we} wo {model.wo} s1 {self.describe(model.s1)} "
                     f"s2 {self.describe(model.s2)} s3 {self.describe(model.s3)} s4 {model.s4}; "
                     f"inputs {self.inputs}")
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
        """One cycle, entered between edges: drive, check at ReadOnly, take the edge."""
        model = self.model
        self.qout_changed = self.pending_qout is not None
        if self.qout_changed:
            self.inputs["bank_qout"] = self.pending_qout
            self.pending_qout = None
            self.hit("bank_qout_change")
        if not self.inputs["s_axis_tvalid"] and self.rng.random() < offer_prob:
            self.inputs["s_axis_tvalid"] = 1
            self.inputs["s_axis_tdata"] = self.rng.getrandbits(self.p.SW)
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
        if not model.in_reset and model.s1 is not None and model.s1.pass_idx == 0:
            # The centre of output m is read at pass 0's fetch from slot wo = m mod K.
            assert seen["ctl_odd_ptr"] == model.s1.output % self.p.K, (
                f"{self.name}: cycle {self.cycle}: odd pointer {seen['ctl_odd_ptr']} at pass 0 of "
                f"output {model.s1.output}, expected m mod K = {model.s1.output % self.p.K}")
        self.check_idle(seen, expected)
        self.collect_cover(expected)
        self.last_expected = expected
        if self.record:
            self.history.append((self.cycle, seen))
        swap_now = False
        if expected["ctl_swap_ok"] and not model.in_reset and self.rng.random() < qout_prob:
            self.pending_qout = self.rng.randrange(self.p.BACC)
            swap_now = True
        await edge_then_settle(self.dut.clk)
        self.cycle += 1
        handshake, admit = model.step(self.inputs)
        self.last_handshake, self.last_admit = handshake, admit
        if swap_now:
            self.active_qout = self.pending_qout
        if admit is not None:
            self.admissions.append((self.cycle, admit))
        if admit == "even":
            self.output_qout[model.outputs - 1] = self.active_qout
        if model.s4 is not None:
            output, qout = model.s4
            assert qout == self.output_qout[output], (
                f"{self.name}: output {output}: the model's token Qout {qout} breaks the swap rule "
                f"(expected {self.output_qout[output]})")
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
                if seen[name] != prev_seen[name]:
                    moved.append(f"{name} {prev_seen[name]} -> {seen[name]}")
            if moved:
                raise AssertionError(f"{self.name}: cycle {self.cycle}: register outputs changed with "
                                     f"s_axis idle and the pipeline drained: {'; '.join(moved)}")
            self.hit("idle_cycle")
            if self.model.phase:
                self.hit("gap_with_phase_1")
        self.prev = (seen, expected) if drained else None

    def collect_cover(self, expected):
        model = self.model
        p = self.p
        if model.in_reset:
            return
        if not expected["ctl_advance"]:
            if model.s1 is not None:
                self.hit(f"stall_pass_{model.s1.pass_idx}")
            self.hit(f"stall_phase_{model.phase}")
            if len(model.inbuf) == INBUF_DEPTH:
                self.hit("inbuf_full_while_frozen")
            if model.s4 is not None:
                self.hit("sum_valid_held_in_stall")
        if expected["ctl_even_wr_en"] and model.s1 is not None and model.s1.pass_idx == p.P - 1:
            self.hit("back_to_back_admission")
        if expected["ctl_odd_wr_en"]:
            self.hit(f"odd_with_next_pass_{model.next_pass}")
        if (expected["ctl_advance"] and model.inbuf and model.phase == 0 and model.next_pass != 0):
            self.hit("even_waits_for_passes")
        if model.s4 is not None and model.s4[1] != self.inputs["bank_qout"]:
            self.hit("qout_token_across_change")
        if len(model.inbuf) == INBUF_DEPTH:
            self.hit("inbuf_full_tready_low")
        if expected["ctl_even_wr_en"] and model.we == p.EVEN_N - 1:
            self.hit("even_pointer_wrap")
        if expected["ctl_odd_wr_en"] and model.wo == p.K - 1:
            self.hit("odd_pointer_wrap")

    async def start(self):
        """Reset from time 0 (random power-up state), released after the third edge."""
        dut = self.dut
        hold_reset_from_time_zero(dut, [dut.s_axis_tvalid, dut.fa_res_valid])
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        self.apply_inputs()
        await Timer(1, unit="ns")
        start_clock(dut.clk, start_high=False)
        await ReadOnly()
        self.compare(self.observe(), self.model.expected(self.inputs), "rst_n low from time 0")
        await Timer(1, unit="ns")
        for _ in range(3):
            await self.run_cycle()
        self.release()

    def release(self):
        self.dut.rst_n.value = 1
        self.model.in_reset = False

    async def reset(self, cycles, offer_prob=0.5):
        """Asynchronous reset in the middle of operation, entered between edges."""
        await Timer(2, unit="ns")
        self.dut.rst_n.value = 0
        self.model.in_reset = True
        self.model.reset()
        self.pending_qout = None
        self.admissions = []
        self.output_qout = {}
        self.active_qout = self.inputs["bank_qout"]
        await Timer(1, unit="ns")
        await ReadOnly()
        self.compare(self.observe(), self.model.expected(self.inputs),
                     "1 ns after the asynchronous reset assertion, no clock edge")
        await Timer(1, unit="ns")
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
        for _ in range(4 * self.p.P + 20):
            await self.run_cycle()
            if self.model.drained() and not self.inputs["s_axis_tvalid"]:
                return
        raise AssertionError(f"{self.name}: cycle {self.cycle}: engine did not drain")

    async def send(self, count, stall_prob=0.0):
        """Offer `count` samples back to back (each held until taken)."""
        taken = 0
        for _ in range(40 * count + 40):
            if taken == count:
                return
            taken += await self.run_cycle(offer_prob=1.0, stall=self.rng.random() < stall_prob)
        raise AssertionError(f"{self.name}: only {taken} of {count} samples taken")

    def check_alternation(self, where):
        kinds = [kind for _, kind in self.admissions]
        expected = ["even" if index % 2 == 0 else "odd" for index in range(len(kinds))]
        assert kinds == expected, f"{self.name} ({where}): admissions {kinds} do not alternate from even"


@cocotb.test()
async def test_latency_schedule(dut):
    """Isolated samples: admission one edge after the handshake, passes at a+1..a+P with the lane
    masks and read addresses of the schedule, centre enables with pass 0, sum valid at a+P+3."""
    bench = Bench(dut, "latency_schedule", SEED_SCHEDULE)
    p = bench.p
    await bench.start()
    await bench.drain(4)
    window = p.P + 8
    for sample in range(2 * p.EVEN_N + 3):
        if sample == p.EVEN_N + 1:
            await bench.reset(2, offer_prob=0.0)
            await bench.drain(4)
        even = bench.model.phase == 0
        slot, odd_slot, output = bench.model.we, bench.model.wo, bench.model.outputs
        bench.history = []
        bench.record = True
        while not await bench.run_cycle(offer_prob=1.0):
            pass
        edge_a = bench.cycle
        data = bench.model.inbuf[0]
        for _ in range(window):
            await bench.run_cycle()
        bench.record = False
        for cycle, seen in bench.history:
            # `cycle` is the cycle after edge `cycle`; offset = edges since the admission edge.
            where = f"sample {sample} ({'even' if even else 'odd'}), cycle after edge {cycle}, a = {edge_a}"
            admitting = cycle == edge_a
            assert seen["ctl_even_wr_en"] == int(admitting and even), f"{where}: even_wr_en"
            assert seen["ctl_odd_wr_en"] == int(admitting and not even), f"{where}: odd_wr_en"
            if admitting:
                assert seen["ctl_wr_data"] == data, f"{where}: wr_data {seen['ctl_wr_data']:#x}, expected {data:#x}"
                if even:
                    assert seen["ctl_even_wr_addr"] == slot, f"{where}: even_wr_addr {seen['ctl_even_wr_addr']}"
                else:
                    assert seen["ctl_odd_ptr"] == odd_slot, f"{where}: odd_ptr {seen['ctl_odd_ptr']}"
            offset = cycle - edge_a - 1
            masks = {"ctl_fetch_en_s1": 0, "ctl_mult_en_s2": 0, "ctl_acc_en_s3": 0}
            centre = {"ctl_centre_en_s1": 0, "ctl_centre_en_s2": 0, "ctl_centre_en_s3": 0}
            for stage, (mask_name, centre_name) in enumerate(zip(masks, centre)):
                pass_idx = offset - stage
                if even and 0 <= pass_idx < p.P:
                    masks[mask_name] = sum(1 << j for j in range(p.L) if p.tap(pass_idx, j) is not None)
                    centre[centre_name] = int(pass_idx == 0)
            for name, value in list(masks.items()) + list(centre.items()):
                assert seen[name] == value, f"{where}: {name} {seen[name]:#x}, expected {value:#x}"
            issued = even and 0 <= offset < p.P
            assert seen["ctl_valid_s1"] == int(issued), f"{where}: valid_s1 {seen['ctl_valid_s1']}"
            if issued:
                assert seen["ctl_pass_idx_s1"] == offset, f"{where}: pass_idx_s1 {seen['ctl_pass_idx_s1']}"
                for lane in range(p.L):
                    k = p.tap(offset, lane)
                    if k is None:
                        continue
                    got = (seen["ctl_rd_addr_a_s1"][lane], seen["ctl_rd_addr_b_s1"][lane])
                    want = ((slot - k) % p.EVEN_N, (slot + 1 + k) % p.EVEN_N)
                    assert got == want, f"{where}: lane {lane} (k = {k}) addresses {got}, expected {want}"
                if offset == 0:
                    assert seen["ctl_odd_ptr"] == output % p.K, f"{where}: odd_ptr at pass 0"
            if even and 0 <= offset - 2 < p.P:
                assert seen["ctl_acc_first_s3"] == int(offset == 2), f"{where}: acc_first_s3"
            sum_valid = even and cycle == edge_a + p.P + 3
            assert seen["ctl_sum_valid_s4"] == int(sum_valid), f"{where}: sum_valid_s4 {seen['ctl_sum_valid_s4']}"
            if sum_valid:
                assert seen["ctl_sum_qout_s4"] == bench.inputs["bank_qout"], f"{where}: sum_qout_s4"
        bench.hit("schedule_output_checked" if even else "odd_admission_checked")
    bench.require(["schedule_output_checked", "odd_admission_checked", "reset_mid_operation",
                   "idle_cycle", "gap_with_phase_1"])
    bench.watchdog.cancel()


@cocotb.test()
async def test_full_load(dut):
    """Input offered every cycle, no stall: one even admission every max(2, P) cycles, its odd
    sample on the next edge, one sum valid every max(2, P) cycles."""
    bench = Bench(dut, "full_load", SEED_FULL_LOAD)
    p = bench.p
    await bench.start()
    for phase in range(2):
        evens, odds, sums, handshakes = [], [], [], 0
        cycles = 12 * p.CYCLES_PER_OUTPUT + 20
        for _ in range(cycles):
            handshakes += await bench.run_cycle(offer_prob=1.0)
            if bench.last_admit == "even":
                evens.append(bench.cycle)
            elif bench.last_admit == "odd":
                odds.append(bench.cycle)
            if bench.last_expected["ctl_sum_valid_s4"]:
                sums.append(bench.cycle)
        gaps = {b - a for a, b in zip(evens, evens[1:])}
        assert gaps == {p.CYCLES_PER_OUTPUT}, (
            f"phase {phase}: even admission spacing {sorted(gaps)}, expected {p.CYCLES_PER_OUTPUT}")
        assert all(edge + 1 in odds for edge in evens[:-1]), (
            f"phase {phase}: odd admissions {odds} not one edge after the evens {evens}")
        sum_gaps = {b - a for a, b in zip(sums, sums[1:])}
        assert sum_gaps == {p.CYCLES_PER_OUTPUT}, f"phase {phase}: sum valid spacing {sorted(sum_gaps)}"
        rate = handshakes / cycles
        expected_rate = 2 / p.CYCLES_PER_OUTPUT
        assert abs(rate - expected_rate) < 0.1, f"phase {phase}: {rate:.2f} samples a cycle, expected {expected_rate:.2f}"
        dut._log.info("full load: %d samples in %d cycles, evens every %d cycles", handshakes, cycles,
                      p.CYCLES_PER_OUTPUT)
        bench.check_alternation(f"full load phase {phase}")
        if phase == 0:
            await bench.reset(3, offer_prob=1.0)
    await bench.drain()
    points = ["reset_mid_operation", "odd_with_next_pass_1" if p.P > 1 else "odd_with_next_pass_0"]
    if p.P > 1:
        points.append("back_to_back_admission")
    if p.P > 2:
        points += ["even_waits_for_passes", "inbuf_full_tready_low"]
    bench.require(points)
    bench.watchdog.cancel()


@cocotb.test()
async def test_phase_across_stalls_and_gaps(dut):
    """Bursts of 1 .. 2P+2 samples (odd and even counts), then a gap, a stall with s_axis
    offered, a stall without, or a gap then a stall; the phase and the pointers carry on."""
    bench = Bench(dut, "phase_across_stalls_and_gaps", SEED_PHASE)
    p = bench.p
    await bench.start()
    for burst in range(1, 2 * p.P + 3):
        for kind in ("gap", "stall_offered", "stall_idle", "gap_then_stall"):
            for length in (1, 2, 5):
                await bench.send(burst)
                if kind == "gap":
                    for _ in range(length):
                        await bench.run_cycle()
                elif kind == "stall_offered":
                    for _ in range(length):
                        await bench.run_cycle(offer_prob=1.0, stall=True)
                elif kind == "stall_idle":
                    for _ in range(length):
                        await bench.run_cycle(stall=True)
                else:
                    await bench.drain()
                    for _ in range(length):
                        await bench.run_cycle(stall=True)
                if burst % 2:
                    bench.hit("odd_count_before_" + kind)
        bench.check_alternation(f"after bursts of {burst}")
        if burst == p.P + 1:
            await bench.reset(2, offer_prob=0.5)
    await bench.drain()
    bench.check_alternation("end")
    bench.require(["odd_count_before_gap", "odd_count_before_stall_offered",
                   "odd_count_before_stall_idle", "stall_phase_0", "stall_phase_1",
                   "gap_with_phase_1", "inbuf_full_while_frozen", "reset_mid_operation"])
    bench.watchdog.cancel()


@cocotb.test()
async def test_stall_every_pass(dut):
    """A stall at each pass index (the ragged one too) freezes the sequencer and resumes."""
    bench = Bench(dut, "stall_every_pass", SEED_STALLS)
    p = bench.p
    await bench.start()
    for round_index in range(3):
        for target in range(p.P):
            for _ in range(4 * p.P + 10):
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
    bench.watchdog.cancel()


@cocotb.test()
async def test_swap_point_qout(dut):
    """bank_qout changes on swap edges (swap_ok high) at full load and with stalls: each token
    carries the Qout of the set active when its even sample was admitted."""
    bench = Bench(dut, "swap_point_qout", SEED_SWAP)
    p = bench.p
    await bench.start()
    stalls = StallPattern(bench.rng, 0.1, 4)
    swap_cycles = 0
    for cycle in range(60 * p.CYCLES_PER_OUTPUT):
        await bench.run_cycle(offer_prob=1.0 if cycle < 30 * p.CYCLES_PER_OUTPUT else 0.6,
                              stall=stalls.next(), qout_prob=0.5)
        swap_cycles += bench.last_expected["ctl_swap_ok"]
    await bench.drain()
    assert swap_cycles > 20
    bench.require(["bank_qout_change", "qout_token_across_change"])
    bench.watchdog.cancel()


@cocotb.test()
async def test_idle_quiet(dut):
    """With s_axis idle and the pipeline drained no register output changes, whatever advance does."""
    bench = Bench(dut, "idle_quiet", SEED_IDLE)
    await bench.start()
    for phase in range(3):
        for _ in range(80):
            await bench.run_cycle(stall=bench.rng.random() < 0.3)
        for _ in range(5 * bench.p.P + 1 + phase):
            await bench.run_cycle(offer_prob=0.5, stall=bench.rng.random() < 0.2, qout_prob=0.5)
        await bench.drain()
        if phase == 1:
            await bench.reset(2, offer_prob=0.0)
    assert bench.cover.get("idle_cycle", 0) >= 200, f"only {bench.cover.get('idle_cycle', 0)} idle cycles"
    bench.require(["reset_mid_operation", "bank_qout_change"])
    bench.watchdog.cancel()


@cocotb.test()
async def test_random(dut):
    """Random s_axis gaps, stalls and bank_qout changes on named seeds, a reset in each profile."""
    bench = None
    for profile, (seed, offer_prob, stall_prob, stall_len, qout_prob) in RANDOM_PROFILES.items():
        if bench is None:
            bench = Bench(dut, f"random_{profile}", seed)
            await bench.start()
        else:
            bench.name = f"random_{profile}"
            bench.rng = named_rng(seed, env_set_name())
        stalls = StallPattern(bench.rng, stall_prob, stall_len)
        for cycle in range(1500):
            await bench.run_cycle(offer_prob, stalls.next(), qout_prob)
            if cycle == 750:
                await bench.reset(bench.rng.randint(1, 3))
        await bench.drain()
        dut._log.info("after %s: cover %s", profile, dict(sorted(bench.cover.items())))
    p = bench.p
    points = bench.stall_points() + [
        "inbuf_full_while_frozen", "sum_valid_held_in_stall", "bank_qout_change",
        "qout_token_across_change", "inbuf_full_tready_low", "idle_cycle", "reset_mid_operation",
        "stall_phase_0", "stall_phase_1", "gap_with_phase_1", "even_pointer_wrap", "odd_pointer_wrap"]
    points += [f"odd_with_next_pass_{n}" for n in range(p.P)]
    if p.P > 1:
        points.append("back_to_back_admission")
    if p.P > 2:
        points.append("even_waits_for_passes")
    bench.require(points)
    bench.watchdog.cancel()


@pytest.mark.parametrize("set_name", list(PARAMETER_SETS))
def test_hbd_stream_ctl_sim(set_name):
    run_unit("hbd_stream_ctl", set_name, PARAMETER_SETS[set_name], common=("dsp_skid_buf",))
