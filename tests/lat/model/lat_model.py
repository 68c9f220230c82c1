"""Bit-true integer model of the lattice FIR, written from its specification.

Every stage rounds both products half up to the internal width W = BIN + GUARD, keeps the rounded
product and the sum exact, then saturates the sum to W bits; the output is f_M at the input's
alignment, shifted or rounded half up to BOUT bits and saturated. Every saturation sets the
sticky SAT flag. The module also holds the float side of the check: the step-up recursion from
reflection coefficients to direct-form taps, a float lattice, and the error power predicted from
the rounding points.
"""

import math

import numpy as np

REG_STATUS = 0x000
REG_COMMIT = 0x004
REG_K_BASE = 0x100
STATUS_BUSY = 0x1
STATUS_REJECTED = 0x2
STATUS_SAT = 0x4
COMMIT_START = 0x1
RESP_OKAY = 0
RESP_SLVERR = 2
REG_WINDOW_BYTES = 0x1000
STATE_ARRAY_LIMIT_BITS = 4096


def to_signed(value, bits):
    """Two's complement interpretation of the low `bits` bits of `value`."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def to_unsigned(value, bits):
    """The low `bits` bits of `value` (for driving ports)."""
    return value & ((1 << bits) - 1)


def signed_fits(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


def saturate(value, bits):
    """(value clamped to `bits` signed bits, True if it was clamped)."""
    high = (1 << (bits - 1)) - 1
    low = -(1 << (bits - 1))
    if value > high:
        return high, True
    if value < low:
        return low, True
    return value, False


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)


class LatParams:
    """The six block parameters and the values the specification derives from them."""

    NAMES = ("M", "BIN", "BK", "GUARD", "BOUT", "E")

    def __init__(self, M=8, BIN=16, BK=16, GUARD=3, BOUT=16, E=1):
        self.M = M
        self.BIN = BIN
        self.BK = BK
        self.GUARD = GUARD
        self.BOUT = BOUT
        self.E = E

    def as_dict(self):
        return {name: getattr(self, name) for name in self.NAMES}

    def __repr__(self):
        return "LatParams(" + ", ".join(f"{n}={v}" for n, v in self.as_dict().items()) + ")"

    @property
    def W(self):
        """Internal width: BIN + GUARD, the input's alignment with GUARD integer bits more."""
        return self.BIN + self.GUARD

    @property
    def S(self):
        """Stages per engine, ceil(M/E): also the cycles per output at full load."""
        return ceil_div(self.M, self.E)

    @property
    def cycles_per_output(self):
        return self.S

    @property
    def engines_used(self):
        """Engines that own at least one stage: ceil(M/S) (E itself can leave some empty)."""
        return ceil_div(self.M, self.S)

    @property
    def last_group(self):
        """Stages of the last used engine (1..S): ragged when below S."""
        return self.M - (self.engines_used - 1) * self.S

    def engine_stages(self, engine):
        """Stage numbers m (1-based) that engine `engine` owns, in order."""
        first = engine * self.S + 1
        return list(range(first, min(self.M, first + self.S - 1) + 1))

    @property
    def s_width(self):
        return 8 * math.ceil(self.BIN / 8)

    @property
    def m_width(self):
        return 8 * math.ceil(self.BOUT / 8)

    @property
    def k_min(self):
        return -(1 << (self.BK - 1))

    @property
    def k_max(self):
        return (1 << (self.BK - 1)) - 1

    @property
    def x_min(self):
        return -(1 << (self.BIN - 1))

    @property
    def x_max(self):
        return (1 << (self.BIN - 1)) - 1

    @property
    def y_min(self):
        return -(1 << (self.BOUT - 1))

    @property
    def y_max(self):
        return (1 << (self.BOUT - 1)) - 1

    @property
    def state_bits(self):
        """The g(n-1) state array: M words of W bits."""
        return self.M * self.W

    @property
    def bank_bits(self):
        """One coefficient bank: M words of BK bits."""
        return self.M * self.BK

    @property
    def k_last_offset(self):
        return REG_K_BASE + 4 * (self.M - 1)

    def illegal_reasons(self):
        """Rules of the contract that this set breaks (names of the rules, not of modules)."""
        rules = [
            (not 1 <= self.M <= 32, "m_out_of_range"),
            (not 2 <= self.BIN <= 24, "bin_out_of_range"),
            (not 2 <= self.BK <= 24, "bk_out_of_range"),
            (not 0 <= self.GUARD <= 8, "guard_out_of_range"),
            (not 2 <= self.BOUT <= 32, "bout_out_of_range"),
            (self.E < 1, "e_out_of_range"),
            (self.E > self.M, "e_greater_than_m"),
            (self.state_bits > STATE_ARRAY_LIMIT_BITS or self.bank_bits > STATE_ARRAY_LIMIT_BITS,
             "array_over_4096_bits"),
        ]
        return [name for broken, name in rules if broken]


# ------------------------------------------------------------------------------ arithmetic
def round_product(params, k, value):
    """rnd(k * value): the exact W+BK-bit product rounded half up to W bits, kept exact.

    Add 2^(BK-2), then shift right arithmetically by BK-1 (the fraction bits of k); the result
    needs W+1 bits, since -1 times -2^(W-1) is +2^(W-1).
    """
    assert signed_fits(k, params.BK), f"k {k} outside {params.BK} signed bits"
    assert signed_fits(value, params.W), f"operand {value} outside W = {params.W} signed bits"
    product = k * value
    assert signed_fits(product, params.W + params.BK)
    rounded = (product + (1 << (params.BK - 2))) >> (params.BK - 1) if params.BK >= 2 else product
    assert signed_fits(rounded, params.W + 1)
    return rounded


def stage(params, k, f_prev, g_prev_delayed):
    """One lattice stage: (f_m, g_m, f saturated, g saturated)."""
    f_sum = f_prev + round_product(params, k, g_prev_delayed)
    g_sum = round_product(params, k, f_prev) + g_prev_delayed
    f_new, f_sat = saturate(f_sum, params.W)
    g_new, g_sat = saturate(g_sum, params.W)
    return f_new, g_new, f_sat, g_sat


def output_value(params, f_last):
    """y from f_M: shift up for BOUT >= BIN, else round half up by BIN-BOUT; then saturate."""
    assert signed_fits(f_last, params.W)
    if params.BOUT >= params.BIN:
        wide = f_last << (params.BOUT - params.BIN)
    else:
        drop = params.BIN - params.BOUT
        wide = (f_last + (1 << (drop - 1))) >> drop
    return saturate(wide, params.BOUT)


class LatFilter:
    """The datapath with one active coefficient set, the g(n-1) state and the sticky SAT flag.

    state[m-1] holds g_(m-1)(n-1) for stage m, m = 1..M (zero after reset). The counters record
    which rounding and saturation points were hit, for the corner-case tests.
    """

    def __init__(self, params, k=None):
        self.params = params
        self.state = [0] * params.M
        self.k = [0] * params.M
        self.sat = False
        self.sat_counts = {"f": 0, "g": 0, "g_last": 0, "out": 0}
        self.set_bank([0] * params.M if k is None else k)

    def reset(self):
        """After reset: state zero, active bank zero, SAT clear."""
        self.state = [0] * self.params.M
        self.k = [0] * self.params.M
        self.sat = False

    def set_bank(self, k):
        """A swap: the new set becomes active; the state is kept."""
        k = [int(value) for value in k]
        assert len(k) == self.params.M, f"{len(k)} coefficients, expected M = {self.params.M}"
        for index, value in enumerate(k):
            assert signed_fits(value, self.params.BK), f"k_{index + 1} = {value} outside BK bits"
        self.k = k

    def step_nodes(self, x):
        """Push one sample; return (y, saturated, [f_0..f_M], [g_0..g_M])."""
        params = self.params
        x = int(x)
        assert signed_fits(x, params.BIN), f"sample {x} outside {params.BIN} signed bits"
        f_nodes = [x]
        g_nodes = [x]
        saturated = False
        f_value = g_value = x
        for index in range(params.M):
            f_value, g_next, f_sat, g_sat = stage(params, self.k[index], f_value,
                                                  self.state[index])
            # stage m's input g_(m-1)(n) becomes its state for the next sample
            self.state[index] = g_value
            g_value = g_next
            f_nodes.append(f_value)
            g_nodes.append(g_value)
            if f_sat:
                self.sat_counts["f"] += 1
            if g_sat:
                self.sat_counts["g_last" if index == params.M - 1 else "g"] += 1
            saturated = saturated or f_sat or g_sat
        y, out_sat = output_value(params, f_value)
        if out_sat:
            self.sat_counts["out"] += 1
        saturated = saturated or out_sat
        self.sat = self.sat or saturated
        return y, saturated, f_nodes, g_nodes

    def step(self, x):
        y, saturated, _, _ = self.step_nodes(x)
        return y, saturated

    def filter(self, samples):
        return [self.step(x)[0] for x in samples]


def lattice_outputs(params, k, samples):
    """Outputs of a fresh filter (state zero) with one set, and the SAT flag it ends with."""
    filt = LatFilter(params, k)
    outputs = filt.filter(samples)
    return outputs, filt.sat


def switched_outputs(params, k_old, k_new, samples, switch_index):
    """Outputs with k_old for samples before `switch_index` and k_new from it on."""
    filt = LatFilter(params, k_old)
    outputs = []
    for index, x in enumerate(samples):
        if index == switch_index:
            filt.set_bank(k_new)
        outputs.append(filt.step(x)[0])
    if switch_index >= len(samples):
        filt.set_bank(k_new)
    return outputs, filt.sat


# ------------------------------------------------------------------------------ registers
def k_image(params, value):
    """K[m] as read: the BK-bit field sign-extended to 32 bits."""
    return to_unsigned(to_signed(value, params.BK), 32)


def merge_strobes(old_image, data, strb):
    """The image after a write: strobed bytes from `data`, the others from `old_image`."""
    merged = old_image
    for lane in range(4):
        if strb >> lane & 1:
            merged = (merged & ~(0xFF << (8 * lane))) | (data & (0xFF << (8 * lane)))
    return merged & 0xFFFFFFFF


def k_after_write(params, old_k, data, strb):
    """The shadow coefficient after a write with byte strobes (field = low BK bits)."""
    return to_signed(merge_strobes(k_image(params, old_k), data, strb), params.BK)


def register_kind(params, addr):
    """'status', 'commit', ('k', m) or None (unmapped) for a byte address; bits 1:0 ignored."""
    word = (addr % REG_WINDOW_BYTES) & ~0x3
    if word == REG_STATUS:
        return "status"
    if word == REG_COMMIT:
        return "commit"
    if REG_K_BASE <= word <= params.k_last_offset:
        return ("k", (word - REG_K_BASE) // 4 + 1)
    return None


# ------------------------------------------------------------------------------ float reference
def k_to_float(params, k):
    return np.asarray(k, dtype=float) / (1 << (params.BK - 1))


def step_up(k_float):
    """Direct-form taps a[0..M] of A_M(z) from reflection coefficients k_1..k_M.

    A_0 = 1; A_m(z) = A_(m-1)(z) + k_m z^-1 B_(m-1)(z) with B_(m-1) the reversed A_(m-1), so
    a_m[i] = a_(m-1)[i] + k_m a_(m-1)[m-i].
    """
    taps = np.array([1.0])
    for value in k_float:
        extended = np.concatenate([taps, [0.0]])
        taps = extended + value * extended[::-1]
    return taps


def step_down(taps):
    """Reflection coefficients from direct-form taps with a[0] = 1 (inverse of step_up)."""
    taps = np.asarray(taps, dtype=float)
    assert abs(taps[0] - 1.0) < 1e-12, "step-down needs a[0] = 1"
    k_values = []
    current = taps.copy()
    for order in range(len(taps) - 1, 0, -1):
        k_m = current[order]
        assert abs(k_m) < 1.0, f"|k_{order}| = {abs(k_m)} not below 1"
        k_values.append(k_m)
        current = (current[:order] - k_m * current[order:0:-1]) / (1.0 - k_m * k_m)
    return np.asarray(k_values[::-1])


def lattice_float(k_float, samples):
    """Float lattice (no rounding): (y, f nodes [M+1][n], g nodes [M+1][n])."""
    x = np.asarray(samples, dtype=float)
    f_nodes = [x]
    g_nodes = [x]
    f_value, g_value = x, x
    for value in k_float:
        g_delayed = np.concatenate([[0.0], g_value[:-1]])
        f_value, g_value = f_value + value * g_delayed, value * f_value + g_delayed
        f_nodes.append(f_value)
        g_nodes.append(g_value)
    return f_value, f_nodes, g_nodes


def lattice_tail(k_float, first_stage, f_in, g_in):
    """Float stages first_stage+1..M driven at the f_m / g_m nodes of stage `first_stage`."""
    f_value = np.asarray(f_in, dtype=float)
    g_value = np.asarray(g_in, dtype=float)
    for value in k_float[first_stage:]:
        g_delayed = np.concatenate([[0.0], g_value[:-1]])
        f_value, g_value = f_value + value * g_delayed, value * f_value + g_delayed
    return f_value


def trailing_zeros(value, bits):
    value = to_unsigned(value, bits)
    if value == 0:
        return bits
    return (value & -value).bit_length() - 1


def rounding_stats(dropped_bits, lsb):
    """(mean, variance) of half-up rounding that drops `dropped_bits` uniform bits."""
    if dropped_bits <= 0:
        return 0.0, 0.0
    mean = lsb * 2.0 ** -(dropped_bits + 1)
    variance = lsb * lsb / 12.0 * (1.0 - 2.0 ** (-2 * dropped_bits))
    return mean, variance


def predicted_error_power(params, k, input_quantized=True):
    """Expected mean square of (model output - float reference) in [-1, 1) units.

    Sources, each white, uniform and independent of the signal:
    * input quantization (round to nearest, LSB q = 2^-(BIN-1)) through A_M(z);
    * the two product roundings of stage m, each dropping D_m = BK-1-tz(k_m) bits (tz: trailing
      zero bits of k_m; none for k_m = 0 or -1), through the rest of the lattice from f_m and from
      g_m. While k_1..k_(m-1) are all zero, f_(m-1)(n) = x(n) and g_(m-1)(n-1) = x(n-m), so the f
      rounding is the g rounding m samples later: the two are summed as one source;
    * the output rounding of BIN-BOUT bits (BOUT < BIN) at gain one.
    The half-up means add coherently through the DC gains; the total is variance + mean^2.
    """
    k_float = k_to_float(params, k)
    taps = step_up(k_float)
    q_in = 2.0 ** -(params.BIN - 1)
    length = params.M + 2
    impulse = np.zeros(length)
    impulse[0] = 1.0
    zeros = np.zeros(length)
    variance = 0.0
    mean = 0.0
    if input_quantized:
        variance += q_in * q_in / 12.0 * float(np.sum(taps ** 2))
    for index in range(params.M):
        dropped = params.BK - 1 - trailing_zeros(k[index], params.BK)
        if k[index] == 0:
            dropped = 0
        stage_mean, stage_var = rounding_stats(dropped, q_in)
        if stage_var == 0.0 and stage_mean == 0.0:
            continue
        response_f = lattice_tail(k_float, index + 1, impulse, zeros)
        response_g = lattice_tail(k_float, index + 1, zeros, impulse)
        if all(value == 0 for value in k[:index]):
            shift = index + 1
            combined = response_g + np.concatenate([np.zeros(shift), response_f[:length - shift]])
            variance += stage_var * float(np.sum(combined ** 2))
        else:
            variance += stage_var * (float(np.sum(response_f ** 2)) + float(np.sum(response_g ** 2)))
        mean += stage_mean * (float(np.sum(response_f)) + float(np.sum(response_g)))
    if params.BOUT < params.BIN:
        out_mean, out_var = rounding_stats(params.BIN - params.BOUT, 2.0 ** -(params.BOUT - 1))
        variance += out_var
        mean += out_mean
    return variance + mean * mean


def quantize_input(params, x_float):
    """Round to nearest BIN-bit integers in [-1, 1) (x_float must lie inside the range)."""
    scale = 1 << (params.BIN - 1)
    values = np.round(np.asarray(x_float) * scale)
    assert values.min() >= -scale and values.max() <= scale - 1, "input outside [-1, 1)"
    return [int(value) for value in values]


def output_to_float(params, outputs):
    return np.asarray(outputs, dtype=float) / (1 << (params.BOUT - 1))
