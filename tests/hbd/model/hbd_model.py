"""Bit-true integer model of the polyphase half-band decimator hbd_top, from its specification.

API (integers only on the bit-true path):

  HbdParams(NT=23, BIN=16, BCOEFF=18, BACC=40, BOUT=16, L=3)
      .as_dict(), .illegal_reasons() (every broken rule's module name, in rule order),
      .illegal_reason() (the first one, or None), .legal
      derived: K, P, R, T, LAT_K (6 + T), latency (P + 6 + T), cycles_per_output (max(2, P)),
      centre (c = 2K - 1), centre_tap (2^(BCOEFF-2)), qout_reset, sum_bound (2^(BACC-BIN)),
      widths EW, OW, PW, QW, SW, MW, XW, PROD_W, array sizes in bits.
  round_saturate(params, acc, qout) -> (y, sat)          round half up by qout, saturate to BOUT
  commit_check(params, taps) -> CommitVerdict(s, bound, accepted)
  commit_accepts(params, taps) -> bool
  HbdDecimator(params, taps=None, qout=None)             even and odd history from reset
      .push(x) -> None for an odd sample, HbdOutput(y, sat, acc) for an even one
      .accumulate_even(x) -> exact accumulator of the output that the even sample x produces
      .set_bank(taps, qout)                              a swap; the history is kept
      .reset()                                           history zero, taps zero, Qout reset
      .phase                                             0: the next sample is even
  decimate(params, taps, qout, samples) -> (ys, sats)    whole array from reset
  HbdRegisters(params)                                   register map, reset values, errors
      .read(addr, busy=False) -> (data, resp); .write(addr, data, strb=0xF, busy=False)
      -> (resp, commit_started); .reset_values() -> {offset: value}
  expand_taps_int(params, taps) -> NT integers h[0..NT-1] in the tap format (centre 2^(BCOEFF-2))
  expand_taps_float(coeffs) -> NT floats (centre 0.5)
  unique_taps_float(h) -> the K unique taps h[0], h[2], ..., h[2K-2] of a full design
  force_halfband(h) -> h with every odd tap zero, the centre 0.5, the even taps symmetric
  quantize_taps(params, coeffs) -> K integers, round to nearest, clipped to BCOEFF signed bits
  quantize_halfband(params, h) -> K integers of a full float half-band design
  design_halfband_remez(NT, passband_edge) -> NT float taps (half-band by construction)
  lane_tap(params, p, j) -> unique tap index of lane j in pass p, or None (disabled)
  even_read_addrs(params, we, k) -> (port a slot, port b slot) of unique tap k
  tree_sum(params, sums) -> the final adder tree's result (groups of four as (a+b)+(c+d))
  to_signed, to_unsigned, signed_fits, clog2, ceil_div

Numbering: x(n) from reset, e(m) = x(2m), o(m) = x(2m+1); output m belongs to e(m):
  acc(m) = sum_k C_k (e(m-k) + e(m-2K+1+k)) + o(m-K) * 2^(BCOEFF-2)
with samples before x(0) zero; y(m) = sat_BOUT((acc + 2^(Qout-1)) >>> Qout).
"""

import math
from collections import namedtuple

# Register map (byte offsets) and fields.
REG_STATUS = 0x000
REG_COMMIT = 0x004
REG_QOUT = 0x008
REG_COEFF_BASE = 0x400
STATUS_BUSY = 0x1
STATUS_REJECTED = 0x2
STATUS_SAT = 0x4
COMMIT_START = 0x1
RESP_OKAY = 0
RESP_SLVERR = 2

TREE_GROUP = 4          # addends per adder-tree group: (a + b) + (c + d)
LAT_BASE = 6            # latency constant without the tree stages
ARRAY_LIMIT_BITS = 4096

# Elaboration rules, in the contract's order, and the missing module that names each.
RULE_NT_RANGE = "hbd_illegal_nt_out_of_range"
RULE_NT_FORM = "hbd_illegal_nt_not_4k_minus_1"
RULE_BIN_RANGE = "hbd_illegal_bin_out_of_range"
RULE_BCOEFF_RANGE = "hbd_illegal_bcoeff_out_of_range"
RULE_BACC_MIN = "hbd_illegal_bacc_below_bin_plus_bcoeff_plus_1"
RULE_BACC_RANGE = "hbd_illegal_bacc_out_of_range"
RULE_BOUT_RANGE = "hbd_illegal_bout_out_of_range"
RULE_BOUT_OVER_BACC = "hbd_illegal_bout_greater_than_bacc"
RULE_L_RANGE = "hbd_illegal_l_out_of_range"
RULE_L_OVER_K = "hbd_illegal_l_greater_than_k"
RULE_MODULES = [RULE_NT_RANGE, RULE_NT_FORM, RULE_BIN_RANGE, RULE_BCOEFF_RANGE, RULE_BACC_MIN,
                RULE_BACC_RANGE, RULE_BOUT_RANGE, RULE_BOUT_OVER_BACC, RULE_L_RANGE, RULE_L_OVER_K]

DEFAULT_PARAMS = {"NT": 23, "BIN": 16, "BCOEFF": 18, "BACC": 40, "BOUT": 16, "L": 3}

HbdOutput = namedtuple("HbdOutput", ["y", "sat", "acc"])
CommitVerdict = namedtuple("CommitVerdict", ["s", "bound", "accepted"])


# -------------------------------------------------------------------- integer helpers
def clog2(value):
    """ceil(log2 value) for value >= 1 (clog2(1) = 0)."""
    assert value >= 1
    return (int(value) - 1).bit_length()


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)


def to_signed(value, bits):
    """Two's complement interpretation of the low `bits` bits of `value`."""
    value = int(value) & ((1 << bits) - 1)
    if value >> (bits - 1):
        value -= 1 << bits
    return value


def to_unsigned(value, bits):
    """Low `bits` bits of `value` (for driving ports)."""
    return int(value) & ((1 << bits) - 1)


def signed_fits(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


# -------------------------------------------------------------------- parameters
class HbdParams:
    """The six parameters and every value the specification derives from them."""

    def __init__(self, NT=23, BIN=16, BCOEFF=18, BACC=40, BOUT=16, L=3):
        self.NT = int(NT)
        self.BIN = int(BIN)
        self.BCOEFF = int(BCOEFF)
        self.BACC = int(BACC)
        self.BOUT = int(BOUT)
        self.L = int(L)

    def __repr__(self):
        fields = ", ".join(f"{name}={value}" for name, value in self.as_dict().items())
        return f"HbdParams({fields})"

    def __eq__(self, other):
        return isinstance(other, HbdParams) and self.as_dict() == other.as_dict()

    def __hash__(self):
        return hash(tuple(self.as_dict().items()))

    def as_dict(self):
        return {"NT": self.NT, "BIN": self.BIN, "BCOEFF": self.BCOEFF, "BACC": self.BACC,
                "BOUT": self.BOUT, "L": self.L}

    # ---- legality
    def illegal_reasons(self):
        """Module names of every broken rule, in the contract's order (empty when legal)."""
        k = (self.NT + 1) // 4
        rules = [
            (self.NT < 7 or self.NT > 127, RULE_NT_RANGE),
            (self.NT % 4 != 3, RULE_NT_FORM),
            (self.BIN < 2 or self.BIN > 24, RULE_BIN_RANGE),
            (self.BCOEFF < 2 or self.BCOEFF > 24, RULE_BCOEFF_RANGE),
            (self.BACC < self.BIN + self.BCOEFF + 1, RULE_BACC_MIN),
            (self.BACC > 56, RULE_BACC_RANGE),
            (self.BOUT < 2 or self.BOUT > 32, RULE_BOUT_RANGE),
            (self.BOUT > self.BACC, RULE_BOUT_OVER_BACC),
            (self.L < 1 or self.L > 16, RULE_L_RANGE),
            (self.L > k, RULE_L_OVER_K),
        ]
        return [name for broken, name in rules if broken]

    def illegal_reason(self):
        """The first broken rule's module name, or None for a legal set."""
        reasons = self.illegal_reasons()
        return reasons[0] if reasons else None

    @property
    def legal(self):
        return not self.illegal_reasons()

    # ---- schedule
    @property
    def K(self):
        """Unique taps, (NT + 1) / 4."""
        return (self.NT + 1) // 4

    @property
    def P(self):
        """Passes per output, ceil(K / L)."""
        return ceil_div(self.K, self.L)

    @property
    def R(self):
        """Lanes busy in the last pass, 1..L."""
        return self.K - (self.P - 1) * self.L

    @property
    def NIN(self):
        """Addends of the final adder tree: the L lane sums and the centre term."""
        return self.L + 1

    @property
    def T(self):
        """Adder-tree stages over L + 1 addends: 0 for one addend, else ceil(log4(L + 1))."""
        return tree_stages(self.NIN)

    @property
    def LAT_K(self):
        return LAT_BASE + self.T

    @property
    def latency(self):
        """Edges from the s_axis handshake of x(2m) to the m_axis handshake of y(m), idle engine."""
        return self.P + LAT_BASE + self.T

    @property
    def cycles_per_output(self):
        return max(2, self.P)

    @property
    def centre(self):
        """Index c = 2K - 1 of the centre tap in the full set."""
        return 2 * self.K - 1

    @property
    def centre_tap(self):
        """The centre tap 1/2 in the tap format, 2^(BCOEFF-2)."""
        return 1 << (self.BCOEFF - 2)

    # ---- widths
    @property
    def EW(self):
        return max(1, clog2(2 * self.K))

    @property
    def OW(self):
        return max(1, clog2(self.K))

    @property
    def PW(self):
        return max(1, clog2(self.P))

    @property
    def QW(self):
        return clog2(self.BACC)

    @property
    def SW(self):
        return 8 * ceil_div(self.BIN, 8)

    @property
    def MW(self):
        return 8 * ceil_div(self.BOUT, 8)

    @property
    def XW(self):
        return self.BIN + 1

    @property
    def PROD_W(self):
        return self.BIN + 1 + self.BCOEFF

    # ---- register-visible values
    @property
    def qout_reset(self):
        return max(0, self.BIN + self.BCOEFF - 1 - self.BOUT)

    @property
    def sum_bound(self):
        """The commit check accepts iff S < 2^(BACC-BIN)."""
        return 1 << (self.BACC - self.BIN)

    @property
    def tap_min(self):
        return -(1 << (self.BCOEFF - 1))

    @property
    def tap_max(self):
        return (1 << (self.BCOEFF - 1)) - 1

    @property
    def in_min(self):
        return -(1 << (self.BIN - 1))

    @property
    def in_max(self):
        return (1 << (self.BIN - 1)) - 1

    @property
    def out_min(self):
        return -(1 << (self.BOUT - 1))

    @property
    def out_max(self):
        return (1 << (self.BOUT - 1)) - 1

    # ---- arrays (all in flops, each under the limit over the legal range)
    @property
    def even_buffer_bits(self):
        return 2 * self.K * self.BIN

    @property
    def odd_line_bits(self):
        return self.K * self.BIN

    @property
    def bank_bits(self):
        return self.K * self.BCOEFF


def tree_stages(nin):
    """ceil(log4 nin) stages, 0 for a single addend."""
    assert nin >= 1
    stages, span = 0, 1
    while span < nin:
        span *= TREE_GROUP
        stages += 1
    return stages


# -------------------------------------------------------------------- arithmetic
def round_saturate(params, acc, qout):
    """Round half up by `qout` (none for 0) in BACC + 1 bits, saturate to BOUT: (y, sat)."""
    assert 0 <= qout <= params.BACC - 1, f"qout {qout} outside 0..{params.BACC - 1}"
    assert signed_fits(acc, params.BACC), f"accumulator {acc} outside {params.BACC} signed bits"
    if qout > 0:
        rounded = acc + (1 << (qout - 1))
        assert signed_fits(rounded, params.BACC + 1)
        shifted = rounded >> qout           # arithmetic: a tie goes toward plus infinity
    else:
        shifted = acc
    if shifted > params.out_max:
        return params.out_max, True
    if shifted < params.out_min:
        return params.out_min, True
    return shifted, False


def tree_sum(params, sums, check=True):
    """The final adder tree: per stage, groups of four as (a + b) + (c + d), a short last group
    adding what it has; every partial sum checked against BACC signed bits."""
    sums = [int(value) for value in sums]
    for _stage in range(tree_stages(len(sums))):
        next_sums = []
        for start in range(0, len(sums), TREE_GROUP):
            group = sums[start:start + TREE_GROUP]
            pairs = [sum(group[pos:pos + 2]) for pos in range(0, len(group), 2)]
            total = sum(pairs)
            if check:
                for value in pairs + [total]:
                    assert signed_fits(value, params.BACC), f"tree sum {value} leaves {params.BACC} bits"
            next_sums.append(total)
        sums = next_sums
    assert len(sums) == 1
    return sums[0]


# -------------------------------------------------------------------- commit check
def commit_check(params, taps):
    """S = 2^(BCOEFF-2) + 2 * sum|C_k| over the K unique taps; accepted iff S < 2^(BACC-BIN)."""
    taps = [int(tap) for tap in taps]
    assert len(taps) == params.K, f"{len(taps)} taps, expected K = {params.K}"
    s = params.centre_tap + 2 * sum(abs(tap) for tap in taps)
    bound = params.sum_bound
    return CommitVerdict(s, bound, s < bound)


def commit_accepts(params, taps):
    return commit_check(params, taps).accepted


# -------------------------------------------------------------------- schedule helpers
def lane_tap(params, p, j):
    """Unique tap k = p*L + j served by lane j in pass p, None when the lane is disabled."""
    assert 0 <= p < params.P and 0 <= j < params.L
    k = p * params.L + j
    return k if k < params.K else None


def even_read_addrs(params, we, k):
    """Even-buffer slots of tap k for the output whose even sample went to slot `we`."""
    size = 2 * params.K
    return (we - k) % size, (we + 1 + k) % size


# -------------------------------------------------------------------- the decimator
class HbdDecimator:
    """The datapath of one active set, bit-true, with the even and odd history from reset."""

    def __init__(self, params, taps=None, qout=None):
        assert params.legal, f"illegal parameters {params}: {params.illegal_reasons()}"
        self.params = params
        self.even = [0] * (2 * params.K)    # even[i] = e(m - i) once e(m) is in
        self.odd = [0] * params.K           # odd[i] = o(m - 1 - i) before e(m) arrives
        self.phase = 0
        self.sat_sticky = False
        self.outputs = 0
        self.taps = [0] * params.K
        self.qout = params.qout_reset
        self.set_bank([0] * params.K if taps is None else taps,
                      params.qout_reset if qout is None else qout)

    def reset(self):
        params = self.params
        self.even = [0] * (2 * params.K)
        self.odd = [0] * params.K
        self.phase = 0
        self.sat_sticky = False
        self.outputs = 0
        self.set_bank([0] * params.K, params.qout_reset)

    def set_bank(self, taps, qout):
        """A swap: taps and Qout become active for the next even sample; history kept."""
        params = self.params
        taps = [int(tap) for tap in taps]
        assert len(taps) == params.K, f"{len(taps)} taps, expected K = {params.K}"
        for index, tap in enumerate(taps):
            assert signed_fits(tap, params.BCOEFF), f"tap C_{index} = {tap} outside {params.BCOEFF} bits"
        assert 0 <= qout <= params.BACC - 1, f"qout {qout} outside 0..{params.BACC - 1}"
        self.taps = taps
        self.qout = int(qout)

    def _check(self, value, where):
        assert signed_fits(value, self.params.BACC), (
            f"{where}: {value} leaves {self.params.BACC} signed accumulator bits")

    def accumulate_even(self, x):
        """Admit even sample x = e(m) and return acc(m) exactly (lanes, passes and tree checked)."""
        params = self.params
        x = int(x)
        assert signed_fits(x, params.BIN), f"sample {x} outside {params.BIN} signed bits"
        assert self.phase == 0, "accumulate_even with an odd sample due"
        self.even = [x] + self.even[:-1]
        k_count = params.K
        pre_added = [self.even[k] + self.even[2 * k_count - 1 - k] for k in range(k_count)]
        lanes = []
        for j in range(params.L):
            lane_acc = 0
            for p in range(params.P):
                k = lane_tap(params, p, j)
                if k is None:
                    continue
                assert signed_fits(pre_added[k], params.XW)
                product = self.taps[k] * pre_added[k]
                assert signed_fits(product, params.PROD_W)
                lane_acc += product
                self._check(lane_acc, f"lane {j} after pass {p}")
            lanes.append(lane_acc)
        centre_term = self.odd[k_count - 1] * params.centre_tap
        acc = tree_sum(params, lanes + [centre_term])
        direct = sum(tap * value for tap, value in zip(self.taps, pre_added)) + centre_term
        assert acc == direct
        self.phase = 1
        return acc

    def push(self, x):
        """One input sample: None for an odd one, HbdOutput(y, sat, acc) for an even one."""
        params = self.params
        x = int(x)
        assert signed_fits(x, params.BIN), f"sample {x} outside {params.BIN} signed bits"
        if self.phase == 1:
            self.odd = [x] + self.odd[:-1]
            self.phase = 0
            return None
        acc = self.accumulate_even(x)
        y, sat = round_saturate(params, acc, self.qout)
        self.sat_sticky |= sat
        self.outputs += 1
        return HbdOutput(y, sat, acc)

    def feed(self, samples):
        """Push every sample; return the outputs produced (HbdOutput each)."""
        results = []
        for sample in samples:
            result = self.push(sample)
            if result is not None:
                results.append(result)
        return results


def decimate(params, taps, qout, samples):
    """Whole array from reset: (list of y, list of sat flags), one per even sample."""
    results = HbdDecimator(params, taps, qout).feed(samples)
    return [r.y for r in results], [r.sat for r in results]


# -------------------------------------------------------------------- registers
class HbdRegisters:
    """Register-visible state: the shadow bank, STATUS bits, the error responses."""

    def __init__(self, params):
        self.params = params
        self.shadow_taps = [0] * params.K
        self.shadow_qout = params.qout_reset
        self.rejected = False
        self.sat = False

    def reset_values(self):
        """Read image of every mapped register after reset ({offset: value})."""
        values = {REG_STATUS: 0, REG_COMMIT: 0, REG_QOUT: self.params.qout_reset}
        for k in range(self.params.K):
            values[REG_COEFF_BASE + 4 * k] = 0
        return values

    def decode(self, addr):
        """(kind, index) of a byte address; kind None for an unmapped offset."""
        addr = int(addr) & 0xFFC
        if addr == REG_STATUS:
            return "status", None
        if addr == REG_COMMIT:
            return "commit", None
        if addr == REG_QOUT:
            return "qout", None
        if REG_COEFF_BASE <= addr < REG_COEFF_BASE + 4 * self.params.K:
            return "coeff", (addr - REG_COEFF_BASE) // 4
        return None, None

    def image(self, addr, busy=False):
        kind, index = self.decode(addr)
        if kind == "status":
            return (STATUS_BUSY * int(busy) | STATUS_REJECTED * int(self.rejected)
                    | STATUS_SAT * int(self.sat))
        if kind == "commit":
            return 0
        if kind == "qout":
            return self.shadow_qout
        if kind == "coeff":
            return to_unsigned(self.shadow_taps[index], 32)
        return None

    def read(self, addr, busy=False):
        data = self.image(addr, busy)
        if data is None:
            return 0, RESP_SLVERR
        return data, RESP_OKAY

    @staticmethod
    def merge(old_image, data, strb):
        merged = 0
        for lane in range(4):
            source = data if strb >> lane & 1 else old_image
            merged |= source & (0xFF << (8 * lane))
        return merged

    def write(self, addr, data, strb=0xF, busy=False):
        """Apply a write: (resp, commit_started)."""
        params = self.params
        kind, index = self.decode(addr)
        data = to_unsigned(data, 32)
        if kind is None:
            return RESP_SLVERR, False
        if kind == "status":
            if strb & 1 and data & STATUS_SAT:
                self.sat = False
            return RESP_OKAY, False
        if busy:
            return RESP_SLVERR, False
        if kind == "commit":
            return RESP_OKAY, bool(strb & 1 and data & COMMIT_START)
        merged = self.merge(self.image(addr), data, strb)
        if kind == "qout":
            value = merged & ((1 << params.QW) - 1)
            if value > params.BACC - 1:
                return RESP_SLVERR, False
            self.shadow_qout = value
        else:
            self.shadow_taps[index] = to_signed(merged, params.BCOEFF)
        return RESP_OKAY, False

    def verdict(self):
        """The commit check on the shadow taps; a rejection sets REJECTED."""
        result = commit_check(self.params, self.shadow_taps)
        if not result.accepted:
            self.rejected = True
        return result

    def swapped(self):
        self.rejected = False


# -------------------------------------------------------------------- taps and designs
def expand_taps_int(params, taps):
    """The NT taps h[0..NT-1] in the tap format: h[2k] = h[NT-1-2k] = C_k, centre 2^(BCOEFF-2)."""
    taps = [int(tap) for tap in taps]
    assert len(taps) == params.K
    full = [0] * params.NT
    for k, tap in enumerate(taps):
        full[2 * k] = tap
        full[params.NT - 1 - 2 * k] = tap
    full[params.centre] = params.centre_tap
    return full


def expand_taps_float(coeffs):
    """NT = 4K - 1 float taps from K unique float taps, centre 0.5."""
    coeffs = [float(value) for value in coeffs]
    k_count = len(coeffs)
    nt = 4 * k_count - 1
    full = [0.0] * nt
    for k, value in enumerate(coeffs):
        full[2 * k] = value
        full[nt - 1 - 2 * k] = value
    full[2 * k_count - 1] = 0.5
    return full


def unique_taps_float(h):
    """The K unique taps h[0], h[2], ..., h[2K-2] of a full NT-tap design."""
    h = [float(value) for value in h]
    assert len(h) % 4 == 3, f"{len(h)} taps is not 4K - 1"
    k_count = (len(h) + 1) // 4
    return [h[2 * k] for k in range(k_count)]


def force_halfband(h):
    """Every odd tap zero, the centre exactly 0.5, the even taps symmetric (mean of each pair)."""
    h = [float(value) for value in h]
    nt = len(h)
    assert nt % 4 == 3
    k_count = (nt + 1) // 4
    coeffs = [(h[2 * k] + h[nt - 1 - 2 * k]) / 2 for k in range(k_count)]
    return expand_taps_float(coeffs)


def quantize_taps(params, coeffs):
    """K float taps in [-1, 1) to BCOEFF-bit integers: round to nearest, clipped."""
    scale = 1 << (params.BCOEFF - 1)
    result = []
    for value in coeffs:
        q = int(math.floor(float(value) * scale + 0.5))
        result.append(max(params.tap_min, min(params.tap_max, q)))
    assert len(result) == params.K
    return result


def quantize_halfband(params, h):
    """A full float half-band design (NT taps) to the K unique integer taps."""
    assert len(h) == params.NT, f"{len(h)} taps, expected NT = {params.NT}"
    return quantize_taps(params, unique_taps_float(force_halfband(h)))


def design_halfband_remez(nt, passband_edge):
    """Equiripple half-band low-pass of NT = 4K - 1 taps, passband [0, passband_edge] (fs = 1).

    The half-band property is forced by construction: a 2K-tap remez design g on the doubled band
    [0, 2 * passband_edge] with a zero at Nyquist (type II), upsampled by two and halved, plus the
    centre tap 1/2, so every odd tap but the centre is exactly zero."""
    from scipy import signal

    assert nt % 4 == 3 and nt >= 3
    assert 0 < passband_edge < 0.25
    k_count = (nt + 1) // 4
    g = signal.remez(2 * k_count, [0.0, 2 * passband_edge, 0.5, 0.5], [1.0, 0.0], fs=1.0)
    return expand_taps_float([value / 2 for value in g[:k_count]])
