"""Bit-true integer model of the FIR core, written from doc/fir/spec.rst.

The filter is equation 2 of "Behavioral IP Specification and Integration
Framework for High-Level Design Reuse", section 4.1, accumulated exactly in
BACC signed bits, rounded half up by Qout and saturated to BOUT bits, as the
specification's "Arithmetic" section states. The model also checks that no
partial sum the folded datapath holds (lane accumulators, adder-tree sums)
leaves BACC signed bits.
"""

import math

TREE_GROUP = 4  # sums combined per adder-tree stage (two levels of two-input adds)


def to_signed(value, bits):
    """Two's complement interpretation of the low `bits` bits of `value`."""
    mask = (1 << bits) - 1
    value &= mask
    if value >> (bits - 1):
        value -= 1 << bits
    return value


def to_unsigned(value, bits):
    """Low `bits` bits of `value` as an unsigned integer (for driving ports)."""
    return value & ((1 << bits) - 1)


def signed_fits(value, bits):
    """True if `value` is representable in `bits` two's complement bits."""
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


def tap_abs_sum(taps):
    """Sum of |b_i| over the taps, exact."""
    return sum(abs(int(tap)) for tap in taps)


class FirParams:
    """The six core parameters and the values the specification derives from them."""

    def __init__(self, N=32, BIN=8, BCOEFF=12, BACC=24, BOUT=12, L=4):
        self.N = N
        self.BIN = BIN
        self.BCOEFF = BCOEFF
        self.BACC = BACC
        self.BOUT = BOUT
        self.L = L

    def __repr__(self):
        fields = ", ".join(f"{name}={value}" for name, value in self.as_dict().items())
        return f"FirParams({fields})"

    def as_dict(self):
        return {
            "N": self.N,
            "BIN": self.BIN,
            "BCOEFF": self.BCOEFF,
            "BACC": self.BACC,
            "BOUT": self.BOUT,
            "L": self.L,
        }

    @property
    def P(self):
        """Passes per output, ceil(N/L)."""
        return -(-self.N // self.L)

    @property
    def R(self):
        """Lanes busy in the last pass, 1..L."""
        return self.N - (self.P - 1) * self.L

    @property
    def tree_stages(self):
        if self.L == 1:
            return 0
        if self.L <= TREE_GROUP:
            return 1
        return 2

    @property
    def K(self):
        return 6 + self.tree_stages

    @property
    def latency(self):
        """Edges from the s_axis handshake of x(n) to the m_axis handshake of y(n), idle engine."""
        return self.P + self.K

    @property
    def s_width(self):
        return 8 * math.ceil(self.BIN / 8)

    @property
    def m_width(self):
        return 8 * math.ceil(self.BOUT / 8)

    @property
    def qout_width(self):
        """ceil(log2 BACC): the QOUT field holds 0..BACC-1."""
        return (self.BACC - 1).bit_length()

    @property
    def qout_reset(self):
        """Qout that aligns the [-1, 1) input, tap and output formats."""
        return max(0, self.BIN + self.BCOEFF - 1 - self.BOUT)

    @property
    def sum_bound(self):
        """A tap set is accepted iff sum|b_i| < sum_bound."""
        return 1 << (self.BACC - self.BIN)

    def illegal_reasons(self):
        """Names of the missing modules that stop elaboration, one per broken rule."""
        rules = [
            (self.N < 2 or self.N > 256, "fir_illegal_n_out_of_range"),
            (self.L < 1 or self.L > 16, "fir_illegal_l_out_of_range"),
            (self.L > self.N, "fir_illegal_l_greater_than_n"),
            (self.BIN < 2 or self.BIN > 16, "fir_illegal_bin_out_of_range"),
            (self.BCOEFF < 2 or self.BCOEFF > 16, "fir_illegal_bcoeff_out_of_range"),
            (self.BACC < self.BIN + self.BCOEFF, "fir_illegal_bacc_below_bin_plus_bcoeff"),
            (self.BACC > 40, "fir_illegal_bacc_out_of_range"),
            (self.BOUT < 2 or self.BOUT > 32, "fir_illegal_bout_out_of_range"),
            (self.BOUT > self.BACC, "fir_illegal_bout_greater_than_bacc"),
        ]
        return [name for broken, name in rules if broken]


def commit_accepts(params, taps):
    """The commit check: 2^(BIN-1) * sum|b_i| <= 2^(BACC-1) - 1, i.e. sum|b_i| < 2^(BACC-BIN)."""
    return tap_abs_sum(taps) < params.sum_bound


def round_saturate(params, acc, qout):
    """Round half up by `qout` bits (none for qout = 0), then saturate to BOUT bits."""
    assert 0 <= qout <= params.BACC - 1, f"qout {qout} outside 0..{params.BACC - 1}"
    assert signed_fits(acc, params.BACC), f"accumulator {acc} outside {params.BACC} signed bits"
    if qout > 0:
        rounded_sum = acc + (1 << (qout - 1))
        assert signed_fits(rounded_sum, params.BACC + 1)
        shifted = rounded_sum >> qout  # arithmetic shift: a tie goes toward plus infinity
    else:
        shifted = acc
    out_max = (1 << (params.BOUT - 1)) - 1
    out_min = -(1 << (params.BOUT - 1))
    return max(out_min, min(out_max, shifted))


class FirFilter:
    """The datapath of one active tap set, bit-true, with the sample history."""

    def __init__(self, params, taps=None, qout=None):
        self.params = params
        self.history = [0] * params.N
        self.taps = [0] * params.N
        self.qout = params.qout_reset
        self.set_bank(self.taps if taps is None else taps, params.qout_reset if qout is None else qout)

    def reset(self):
        """The core after reset: history zero, taps zero, Qout at its reset value."""
        self.history = [0] * self.params.N
        self.set_bank([0] * self.params.N, self.params.qout_reset)

    def set_bank(self, taps, qout):
        """A swap: the new taps and Qout become active; the sample history is kept."""
        params = self.params
        taps = [int(tap) for tap in taps]
        assert len(taps) == params.N, f"{len(taps)} taps, expected N = {params.N}"
        for index, tap in enumerate(taps):
            assert signed_fits(tap, params.BCOEFF), f"tap b_{index} = {tap} outside {params.BCOEFF} signed bits"
        assert 0 <= qout <= params.BACC - 1, f"qout {qout} outside 0..{params.BACC - 1}"
        self.taps = taps
        self.qout = qout

    def accumulate(self, x):
        """Push sample x and return the exact accumulator; AssertionError if a held sum would wrap."""
        params = self.params
        x = int(x)
        assert signed_fits(x, params.BIN), f"sample {x} outside {params.BIN} signed bits"
        self.history = [x] + self.history[:-1]
        products = [tap * sample for tap, sample in zip(self.taps, self.history)]

        running = 0
        for index, product in enumerate(products):
            running += product
            self._check_fits(running, f"running sum over taps 0..{index}")

        lane_sums = []
        for lane in range(params.L):
            lane_sum = 0
            for tap_index in range(lane, params.N, params.L):
                lane_sum += products[tap_index]
                self._check_fits(lane_sum, f"lane {lane} after tap {tap_index}")
            lane_sums.append(lane_sum)

        acc = self._adder_tree(lane_sums)
        assert acc == running
        return acc

    def push(self, x):
        """Push sample x and return the output y (signed, BOUT bits)."""
        return round_saturate(self.params, self.accumulate(x), self.qout)

    def filter(self, samples):
        return [self.push(sample) for sample in samples]

    def _adder_tree(self, sums):
        """Groups of up to four sums per stage, each as two levels of two-input adds."""
        for stage in range(self.params.tree_stages):
            next_sums = []
            for start in range(0, len(sums), TREE_GROUP):
                group = sums[start:start + TREE_GROUP]
                pairs = [sum(group[pos:pos + 2]) for pos in range(0, len(group), 2)]
                for pair in pairs:
                    self._check_fits(pair, f"tree stage {stage} pair sum")
                group_sum = sum(pairs)
                self._check_fits(group_sum, f"tree stage {stage} group sum")
                next_sums.append(group_sum)
            sums = next_sums
        assert len(sums) == 1
        return sums[0]

    def _check_fits(self, value, where):
        assert signed_fits(value, self.params.BACC), (
            f"{where}: {value} leaves {self.params.BACC} signed accumulator bits"
        )
