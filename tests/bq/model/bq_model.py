"""Bit-true model of the biquad IIR cascade bq_top, written from its specification.

Integers only on the bit-true path: the section accumulate, the per-section round and saturate
to BDATA, the output round and saturate to BOUT, the sticky SAT, the commit check (stability
triangle in exact integers at each section's SHIFT), the swap with its history rule, the
register map with its error responses, and the derived values (widths, frame length, latency).
"""

from dataclasses import dataclass, field

# Register map (byte offsets).
REG_STATUS = 0x000
REG_COMMIT = 0x004
REG_SECTIONS = 0x008
REG_SHIFT_BASE = 0x040
REG_COEFF_BASE = 0x100
COEFF_STRIDE = 32
STATUS_BUSY = 0x1
STATUS_REJECTED = 0x2
STATUS_SAT = 0x4
COMMIT_START = 0x1
RESP_OKAY = 0
RESP_SLVERR = 2

# Coefficients in register order, COEFF[s][c].
C_B0, C_B1, C_B2, C_A1, C_A2 = range(5)
NCOEF = 5
# Slots in issue order.
SLOT_B2, SLOT_B1, SLOT_A2, SLOT_A1, SLOT_B0 = range(5)
SLOT_NAMES = ("b2", "b1", "a2", "a1", "b0")
SLOTS_PER_SECTION = 5
ARRAY_LIMIT_BITS = 4096
COUNT_BITS = 4
LATENCY_EXTRA = 8

# Elaboration rules and the missing module that names each.
RULE_NSEC_RANGE = "bq_illegal_nsec_out_of_range"
RULE_L_RANGE = "bq_illegal_l_out_of_range"
RULE_L_OVER_NSEC = "bq_illegal_l_greater_than_nsec"
RULE_BDATA_RANGE = "bq_illegal_bdata_out_of_range"
RULE_BIN_RANGE = "bq_illegal_bin_out_of_range"
RULE_BCOEFF_RANGE = "bq_illegal_bcoeff_out_of_range"
RULE_BACC_MIN = "bq_illegal_bacc_below_bdata_plus_bcoeff_plus_2"
RULE_BACC_RANGE = "bq_illegal_bacc_out_of_range"
RULE_BOUT_RANGE = "bq_illegal_bout_out_of_range"
RULE_ARRAY = "bq_illegal_state_array_over_4096_bits"
RULE_MODULES = [RULE_NSEC_RANGE, RULE_L_RANGE, RULE_L_OVER_NSEC, RULE_BDATA_RANGE, RULE_BIN_RANGE,
                RULE_BCOEFF_RANGE, RULE_BACC_MIN, RULE_BACC_RANGE, RULE_BOUT_RANGE, RULE_ARRAY]

DEFAULT_PARAMS = {"NSEC": 4, "BIN": 16, "BCOEFF": 18, "BDATA": 24, "BACC": 48, "BOUT": 16, "L": 1}


def clog2(value):
    return max(0, (value - 1).bit_length())


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def to_unsigned(value, bits):
    return value & ((1 << bits) - 1)


def saturate(value, bits):
    """(value clamped to the signed `bits`-bit range, True if it was clamped)."""
    high = (1 << (bits - 1)) - 1
    low = -(1 << (bits - 1))
    if value > high:
        return high, True
    if value < low:
        return low, True
    return value, False


def round_shift(value, shift):
    """Arithmetic shift right by `shift` with round half up (ties toward plus infinity)."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def illegal_rules(params):
    """Missing-module names of every elaboration rule that a parameter dictionary breaks."""
    p = dict(DEFAULT_PARAMS)
    p.update(params)
    nsec, l_eng, bin_w, bcoeff, bdata, bacc, bout = (p["NSEC"], p["L"], p["BIN"], p["BCOEFF"],
                                                     p["BDATA"], p["BACC"], p["BOUT"])
    broken = []
    if not 1 <= nsec <= 8:
        broken.append(RULE_NSEC_RANGE)
    if l_eng < 1:
        broken.append(RULE_L_RANGE)
    if l_eng > nsec:
        broken.append(RULE_L_OVER_NSEC)
    if not 8 <= bdata <= 32:
        broken.append(RULE_BDATA_RANGE)
    if not 2 <= bin_w <= bdata:
        broken.append(RULE_BIN_RANGE)
    if not 4 <= bcoeff <= 24:
        broken.append(RULE_BCOEFF_RANGE)
    if bacc < bdata + bcoeff + 2:
        broken.append(RULE_BACC_MIN)
    if bacc > 64:
        broken.append(RULE_BACC_RANGE)
    if not 2 <= bout <= bdata:
        broken.append(RULE_BOUT_RANGE)
    if nsec >= 1 and l_eng >= 1:
        gmax = ceil_div(nsec, l_eng)
        arrays = [nsec * NCOEF * bcoeff, l_eng * gmax * NCOEF * bcoeff, 2 * (gmax + 1) * bdata]
        if max(arrays) > ARRAY_LIMIT_BITS:
            broken.append(RULE_ARRAY)
    return broken


@dataclass(frozen=True)
class BqParams:
    NSEC: int = 4
    BIN: int = 16
    BCOEFF: int = 18
    BDATA: int = 24
    BACC: int = 48
    BOUT: int = 16
    L: int = 1

    def __post_init__(self):
        broken = illegal_rules(self.as_dict())
        if broken:
            raise ValueError(f"illegal parameter set {self.as_dict()}: {broken}")

    def as_dict(self):
        return {"NSEC": self.NSEC, "BIN": self.BIN, "BCOEFF": self.BCOEFF, "BDATA": self.BDATA,
                "BACC": self.BACC, "BOUT": self.BOUT, "L": self.L}

    # ---------------------------------------------------------------- derived values
    @property
    def GMAX(self):
        return ceil_div(self.NSEC, self.L)

    @property
    def GW(self):
        return max(1, clog2(self.GMAX))

    @property
    def SW(self):
        return 8 * ceil_div(self.BIN, 8)

    @property
    def MW(self):
        return 8 * ceil_div(self.BOUT, 8)

    @property
    def SHW(self):
        return clog2(self.BACC)

    @property
    def F(self):
        return self.BCOEFF - 2

    @property
    def shift_reset(self):
        return self.BCOEFF - 2

    @property
    def align(self):
        return self.BDATA - self.BIN

    @property
    def out_drop(self):
        return self.BDATA - self.BOUT

    @property
    def shadow_bits(self):
        return self.NSEC * NCOEF * self.BCOEFF

    @property
    def active_bits(self):
        return self.L * self.GMAX * NCOEF * self.BCOEFF

    @property
    def history_bits(self):
        return 2 * (self.GMAX + 1) * self.BDATA

    def group(self, sections):
        """G = ceil(SECTIONS/L): active sections per engine."""
        return ceil_div(sections, self.L)

    def frame(self, sections):
        """Cycles per output at full load: 5 * ceil(SECTIONS/L)."""
        return SLOTS_PER_SECTION * self.group(sections)

    def latency(self, sections):
        """s_axis handshake to m_axis handshake, idle engine, m_axis ready: 5*SECTIONS + 8."""
        return SLOTS_PER_SECTION * sections + LATENCY_EXTRA

    def engines_used(self, sections):
        return ceil_div(sections, self.group(sections))

    def engine_sections(self, sections):
        """Per engine, the list of cascade sections it owns for SECTIONS active."""
        group = self.group(sections)
        return [list(range(e * group, min(sections, (e + 1) * group))) for e in range(self.L)]

    def coeff_range(self):
        return -(1 << (self.BCOEFF - 1)), (1 << (self.BCOEFF - 1)) - 1

    def in_range(self):
        return -(1 << (self.BIN - 1)), (1 << (self.BIN - 1)) - 1

    def out_range(self):
        return -(1 << (self.BOUT - 1)), (1 << (self.BOUT - 1)) - 1


# -------------------------------------------------------------------- commit check
def section_stable(a1, a2, frac_bits):
    """The stability triangle |a2| < 1, |a1| < 1 + a2 on the integer fields at the scale
    2^frac_bits (the section's SHIFT), exactly: |A2| < 2^frac_bits and |A1| < 2^frac_bits + A2."""
    one = 1 << frac_bits
    return abs(a2) < one and abs(a1) < one + a2


def commit_verdict(params, coeffs, sections, shifts):
    """True if the shadow set is accepted: every section below SECTIONS is stable at the scale of
    its own SHIFT (a1 = A1 / 2^SHIFT[s], a2 = A2 / 2^SHIFT[s]). The scale is taken at full width,
    with no clamp."""
    return all(section_stable(coeffs[s][C_A1], coeffs[s][C_A2], shifts[s]) for s in range(sections))


def last_stable_a1(params, a2, shift=None):
    """The largest A1 that the triangle accepts for a given A2 at a section SHIFT (F unless
    given), None if A2 itself is rejected. Not clipped to the BCOEFF-bit field."""
    one = 1 << (params.F if shift is None else shift)
    if abs(a2) >= one:
        return None
    return one + a2 - 1


def corner_shifts(params):
    """The SHIFT values of the commit-check corners: 0, below, at and above F = BCOEFF-2, and
    the clamp of the scale (BCOEFF, BCOEFF+1, BACC-1)."""
    return sorted({0, params.F - 1, params.F, params.F + 1, params.BCOEFF, params.BCOEFF + 1,
                   params.BACC - 1})


def triangle_corners(params, shift):
    """(name, A1, A2) just inside and just outside the stability triangle at SHIFT `shift`
    (one LSB either side of each edge) and at the field's corners, where they fit the
    BCOEFF-bit field; duplicates dropped. The expected verdict comes from the model."""
    one = 1 << shift
    low, high = params.coeff_range()
    candidates = [
        ("a2 last stable", 0, one - 1), ("a2 first unstable", 0, one),
        ("a2 negative last stable", 0, -(one - 1)), ("a2 negative first unstable", 0, -one),
        ("a1 last stable", 2 * one - 2, one - 1), ("a1 first unstable", 2 * one - 1, one - 1),
        ("a1 negative last stable", -(one - 1), 0), ("a1 negative first unstable", -one, 0),
        ("a1 first unstable at the lowest a2", 1, -(one - 1)),
        ("field corner", low, low), ("field corner plus one", low + 1, low),
        ("field corner high", high, high),
    ]
    corners = []
    seen = set()
    for name, a1, a2 in candidates:
        if low <= a1 <= high and low <= a2 <= high and (a1, a2) not in seen:
            seen.add((a1, a2))
            corners.append((name, a1, a2))
    return corners


def check_busy_cycles(sections, accepted):
    """Cycles BUSY stays set after the COMMIT write executes: SECTIONS + 3 on a rejection, at
    least one more for an accepted set (it then waits for the swap)."""
    return sections + 3 if not accepted else sections + 4


# -------------------------------------------------------------------- datapath
@dataclass
class BqSet:
    """One coefficient set: COEFF[s][c] in register order, SHIFT[s] and SECTIONS."""
    coeffs: list
    shifts: list
    sections: int

    def copy(self):
        return BqSet([list(row) for row in self.coeffs], list(self.shifts), self.sections)


def reset_set(params):
    return BqSet([[0] * NCOEF for _ in range(params.NSEC)], [params.shift_reset] * params.NSEC,
                 params.NSEC)


@dataclass
class SectionState:
    x1: int = 0
    x2: int = 0
    y1: int = 0
    y2: int = 0


@dataclass
class StepResult:
    output: int
    section_outputs: list
    section_acc: list
    saturated: bool
    sat_points: list = field(default_factory=list)


class BqCascade:
    """The active bank and the history of every section; one call of step() per sample."""

    def __init__(self, params, active=None):
        self.params = params
        self.active = (active or reset_set(params)).copy()
        self.history = [SectionState() for _ in range(params.NSEC)]
        self.sat = False

    def clear_history(self):
        self.history = [SectionState() for _ in range(self.params.NSEC)]

    def swap(self, new_set):
        """The swap: a SECTIONS change clears every history word, otherwise all are kept."""
        if new_set.sections != self.active.sections:
            self.clear_history()
        self.active = new_set.copy()

    def section_acc(self, section, x_in):
        coeffs = self.active.coeffs[section]
        state = self.history[section]
        return (coeffs[C_B0] * x_in + coeffs[C_B1] * state.x1 + coeffs[C_B2] * state.x2
                - coeffs[C_A1] * state.y1 - coeffs[C_A2] * state.y2)

    def step(self, sample):
        """One input sample (signed BIN-bit integer) through the active sections."""
        params = self.params
        x_in = sample << params.align
        outputs, accs, sat_points = [], [], []
        for section in range(self.active.sections):
            acc = self.section_acc(section, x_in)
            bound = 1 << (params.BACC - 1)
            assert -bound <= acc < bound, f"section {section}: acc {acc} wraps BACC = {params.BACC}"
            y_value, clipped = saturate(round_shift(acc, self.active.shifts[section]), params.BDATA)
            if clipped:
                sat_points.append(section)
            state = self.history[section]
            state.x2, state.x1 = state.x1, x_in
            state.y2, state.y1 = state.y1, y_value
            outputs.append(y_value)
            accs.append(acc)
            x_in = y_value
        out_value, clipped = saturate(round_shift(x_in, params.out_drop), params.BOUT)
        if clipped:
            sat_points.append("out")
        saturated = bool(sat_points)
        self.sat = self.sat or saturated
        return StepResult(out_value, outputs, accs, saturated, sat_points)

    def filter(self, samples):
        return [self.step(sample).output for sample in samples]


def filter_with_switch(params, samples, old_set, new_set, switch_index, start_state=None):
    """Outputs when the first `switch_index` samples use old_set and the rest new_set."""
    cascade = start_state or BqCascade(params, old_set)
    outputs = [cascade.step(x).output for x in samples[:switch_index]]
    cascade.swap(new_set)
    outputs += [cascade.step(x).output for x in samples[switch_index:]]
    return outputs


# -------------------------------------------------------------------- registers
class BqRegisters:
    """Register-visible state: the shadow bank, STATUS bits and the error responses."""

    def __init__(self, params):
        self.params = params
        self.shadow = reset_set(params)
        self.rejected = False
        self.sat = False

    def decode(self, addr):
        """(kind, section, coefficient) of a byte address; kind None for an unmapped offset."""
        params = self.params
        addr &= 0xFFC
        if addr == REG_STATUS:
            return "status", None, None
        if addr == REG_COMMIT:
            return "commit", None, None
        if addr == REG_SECTIONS:
            return "sections", None, None
        if REG_SHIFT_BASE <= addr < REG_SHIFT_BASE + 4 * params.NSEC:
            return "shift", (addr - REG_SHIFT_BASE) // 4, None
        if REG_COEFF_BASE <= addr < REG_COEFF_BASE + COEFF_STRIDE * params.NSEC:
            offset = addr - REG_COEFF_BASE
            coeff = (offset % COEFF_STRIDE) // 4
            if coeff < NCOEF:
                return "coeff", offset // COEFF_STRIDE, coeff
        return None, None, None

    def image(self, addr, busy=False):
        """The 32-bit read image of a mapped register (None for unmapped)."""
        params = self.params
        kind, section, coeff = self.decode(addr)
        if kind == "status":
            return int(busy) * STATUS_BUSY | int(self.rejected) * STATUS_REJECTED | int(self.sat) * STATUS_SAT
        if kind == "commit":
            return 0
        if kind == "sections":
            return self.shadow.sections
        if kind == "shift":
            return self.shadow.shifts[section]
        if kind == "coeff":
            return to_unsigned(self.shadow.coeffs[section][coeff], 32)
        return None

    def read(self, addr, busy=False):
        """(data, resp) of a read."""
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
        """Apply a write; returns (resp, commit_started)."""
        params = self.params
        kind, section, coeff = self.decode(addr)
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
        if kind == "sections":
            value = merged & ((1 << COUNT_BITS) - 1)
            if not 1 <= value <= params.NSEC:
                return RESP_SLVERR, False
            self.shadow.sections = value
        elif kind == "shift":
            value = merged & ((1 << params.SHW) - 1)
            if value > params.BACC - 1:
                return RESP_SLVERR, False
            self.shadow.shifts[section] = value
        else:
            self.shadow.coeffs[section][coeff] = to_signed(merged, params.BCOEFF)
        return RESP_OKAY, False

    def verdict(self):
        """The commit check on the current shadow: True if accepted; sets REJECTED on failure."""
        accepted = commit_verdict(self.params, self.shadow.coeffs, self.shadow.sections,
                                  self.shadow.shifts)
        if not accepted:
            self.rejected = True
        return accepted

    def swapped(self):
        self.rejected = False


# -------------------------------------------------------------------- float helpers
def quantize_coeff(value, params):
    """A float coefficient to the nearest BCOEFF-bit integer field (1.0 = 2^F), clamped."""
    low, high = params.coeff_range()
    return max(low, min(high, int(round(value * (1 << params.F)))))


def quantize_sos(sos, params):
    """scipy sos rows [b0 b1 b2 1 a1 a2] to COEFF rows in register order [b0 b1 b2 a1 a2]."""
    rows = []
    for row in sos:
        assert abs(row[3] - 1.0) < 1e-12, f"sos row {row} is not normalized (a0 != 1)"
        rows.append([quantize_coeff(row[index], params) for index in (0, 1, 2, 4, 5)])
    return rows


def coeff_rows_to_sos(rows, params):
    """COEFF rows back to float sos rows (the quantized coefficients as scipy takes them)."""
    scale = float(1 << params.F)
    return [[row[C_B0] / scale, row[C_B1] / scale, row[C_B2] / scale, 1.0,
             row[C_A1] / scale, row[C_A2] / scale] for row in rows]
