"""Bit-true model of the offset and gain correction block, written from its specification.

Integers only on the bit-true path: the correction (difference, full-precision product, round
half up, saturation, SAT events), BYPASS, the channel counter with its TLAST rules and frame
boundaries, the exact calibration mean and the register map (reset values, fields, partial
strobes, W1C bits, error responses, the lock while BUSY and the CAL_START refusal).
"""

from dataclasses import dataclass

OKAY = 0
SLVERR = 2

REG_STATUS = 0x000
REG_CTRL = 0x004
REG_COMMIT = 0x008
REG_OFFSET_BASE = 0x100
REG_GAIN_BASE = 0x200
REG_CAL_RESULT_BASE = 0x300
STATUS_BUSY = 1 << 0
STATUS_CAL_DONE = 1 << 1
STATUS_FRAME_ERR = 1 << 2
STATUS_SAT_LSB = 8
CTRL_BYPASS = 1 << 0
CTRL_CAL_START = 1 << 1
CTRL_CAL_LOG2_LSB = 8
CTRL_CAL_LOG2_MASK = 0x1F
CAL_LOG2_MAX = 16
COMMIT_START = 1 << 0

LATENCY = 4          # s_axis handshake edge to the edge m_axis_tvalid rises
MAX_IN_FLIGHT = 7    # input buffer 2 + three stages + output buffer 2
ARRAY_LIMIT_BITS = 4096

RANGES = {"NCH": (1, 8), "BIN": (2, 24), "BGAIN": (4, 24), "BOUT": (2, 32)}
ILLEGAL_MODULES = {
    "NCH": "ogc_illegal_nch_out_of_range",
    "BIN": "ogc_illegal_bin_out_of_range",
    "BGAIN": "ogc_illegal_bgain_out_of_range",
    "BOUT": "ogc_illegal_bout_out_of_range",
}
ARRAY_RULE_MODULE = "ogc_illegal_array_over_4096_bits"
DEFAULT_PARAMS = {"NCH": 4, "BIN": 16, "BGAIN": 18, "BOUT": 16}


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def to_unsigned(value, bits):
    return value & ((1 << bits) - 1)


def merge_bytes(old, new, strb):
    """The 32-bit image `old` with the bytes strobed in `strb` taken from `new`."""
    merged = old & 0xFFFFFFFF
    for byte in range(4):
        if strb >> byte & 1:
            mask = 0xFF << (8 * byte)
            merged = (merged & ~mask) | (new & mask)
    return merged


@dataclass(frozen=True)
class OgcParams:
    NCH: int = 4
    BIN: int = 16
    BGAIN: int = 18
    BOUT: int = 16

    # Derived values of the specification's "Parameters" table.
    @property
    def SW(self):
        return 8 * ((self.BIN + 7) // 8)

    @property
    def MW(self):
        return 8 * ((self.BOUT + 7) // 8)

    @property
    def OW(self):
        return self.BIN + 1

    @property
    def DW(self):
        return self.BIN + 2

    @property
    def PW(self):
        return self.BIN + 2 + self.BGAIN

    @property
    def SH(self):
        return self.BIN + self.BGAIN - 2 - self.BOUT

    @property
    def RW(self):
        return self.BOUT + 4

    @property
    def UNITY(self):
        return 1 << (self.BGAIN - 2)

    @property
    def CAL_W(self):
        return self.BIN + 16

    @property
    def latency(self):
        return LATENCY

    @property
    def array_bits(self):
        """The largest state array: the calibration accumulators."""
        return self.NCH * self.CAL_W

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
    def offset_min(self):
        return -(1 << self.BIN)

    @property
    def offset_max(self):
        return (1 << self.BIN) - 1

    @property
    def gain_min(self):
        return -(1 << (self.BGAIN - 1))

    @property
    def gain_max(self):
        return (1 << (self.BGAIN - 1)) - 1

    def as_dict(self):
        return {"NCH": self.NCH, "BIN": self.BIN, "BGAIN": self.BGAIN, "BOUT": self.BOUT}

    def broken_rules(self):
        """Missing-module names that an illegal set must stop elaboration with (empty: legal)."""
        broken = [ILLEGAL_MODULES[name] for name, (low, high) in RANGES.items()
                  if not low <= getattr(self, name) <= high]
        if self.array_bits > ARRAY_LIMIT_BITS:
            broken.append(ARRAY_RULE_MODULE)
        return broken


# ---------------------------------------------------------------------------------------------
# Arithmetic
# ---------------------------------------------------------------------------------------------
def align(product, params):
    """Step 3: round half up by SH bits (SH > 0), or shift left exactly (SH < 0)."""
    sh = params.SH
    if sh > 0:
        return (product + (1 << (sh - 1))) >> sh
    return product << (-sh)


def saturate(value, params):
    """Step 4: (y, clamped)."""
    if value > params.y_max:
        return params.y_max, True
    if value < params.y_min:
        return params.y_min, True
    return value, False


def correct(x, offset, gain, params):
    """y = sat(round((x - offset) * gain)); returns (y, sat)."""
    assert params.x_min <= x <= params.x_max, f"x {x} outside BIN = {params.BIN} bits"
    assert params.offset_min <= offset <= params.offset_max, f"offset {offset} outside {params.OW} bits"
    assert params.gain_min <= gain <= params.gain_max, f"gain {gain} outside {params.BGAIN} bits"
    difference = x - offset
    product = difference * gain
    rounded = align(product, params)
    assert -(1 << (params.RW - 1)) <= rounded < (1 << (params.RW - 1)), "r outside RW bits"
    return saturate(rounded, params)


def bypass(x, params):
    """BYPASS: the sample processed with OFFSET 0 and GAIN UNITY."""
    return correct(x, 0, params.UNITY, params)


def bypass_contract(x, params):
    """The contract's pass-through, written independently: shift left, or round and saturate."""
    if params.BOUT >= params.BIN:
        return x << (params.BOUT - params.BIN), False
    shift = params.BIN - params.BOUT
    return saturate((x + (1 << (shift - 1))) >> shift, params)


# ---------------------------------------------------------------------------------------------
# Channels and framing
# ---------------------------------------------------------------------------------------------
class FrameCounter:
    """The channel counter of "Channels and framing", one admitted beat at a time."""

    def __init__(self, nch):
        self.nch = nch
        self.reset()

    def reset(self):
        self.chan = 0
        self.open = False

    def admit(self, tlast):
        """Returns (channel, frame_err) of the beat and updates the counter."""
        chan = self.chan
        last_channel = chan == self.nch - 1
        err = bool(tlast) != last_channel
        if tlast:
            self.chan = 0
            self.open = False
        else:
            self.chan = chan if last_channel else chan + 1
            self.open = True
        return chan, err


def frame_channels(tlasts, nch):
    """(channels, errors, frame starts) of a beat sequence. A frame start is an index whose
    beat begins a frame: 0 and every index after a TLAST beat (and the length if the stream
    ends at a boundary)."""
    counter = FrameCounter(nch)
    channels, errors, starts = [], [], [0]
    for index, tlast in enumerate(tlasts):
        chan, err = counter.admit(tlast)
        channels.append(chan)
        errors.append(err)
        if tlast:
            starts.append(index + 1)
    return channels, errors, starts


def process(xs, tlasts, sets, params, bypass_flags=None):
    """Bit-true outputs of a beat sequence. `sets[i]` is the (offsets, gains) list pair sample i
    uses; `bypass_flags[i]` its BYPASS. Returns (ys, out_lasts, sat_channels, frame_err)."""
    channels, errors, _ = frame_channels(tlasts, params.NCH)
    ys, lasts, sat_channels = [], [], set()
    for index, x in enumerate(xs):
        chan = channels[index]
        offsets, gains = sets[index]
        if bypass_flags is not None and bypass_flags[index]:
            y, sat = bypass(x, params)
        else:
            y, sat = correct(x, offsets[chan], gains[chan], params)
        ys.append(y)
        lasts.append(int(chan == params.NCH - 1))
        if sat:
            sat_channels.add(chan)
    return ys, lasts, sat_channels, any(errors)


def unity_set(params):
    return [0] * params.NCH, [params.UNITY] * params.NCH


# ---------------------------------------------------------------------------------------------
# Calibration
# ---------------------------------------------------------------------------------------------
def cal_mean(samples, log2):
    """floor(sum / 2^k), the sum followed by an arithmetic shift."""
    assert len(samples) == 1 << log2
    return sum(samples) >> log2


def cal_results(xs, channels, start, log2, nch):
    """CAL_RESULT of a calibration whose first counted sample is index `start`: the first 2^k
    samples of each channel from there; None if some channel never completes its count."""
    count = 1 << log2
    per_channel = [[] for _ in range(nch)]
    for index in range(start, len(xs)):
        chan = channels[index]
        if len(per_channel[chan]) < count:
            per_channel[chan].append(xs[index])
    if any(len(samples) < count for samples in per_channel):
        return None
    return [cal_mean(samples, log2) for samples in per_channel]


def cal_accumulator(samples, log2, params):
    """The accumulator as the specification builds it: each sample shifted left by 16-k and
    added into BIN+16 bits; its top BIN bits are the result (checks the exactness claim)."""
    acc = 0
    for x in samples:
        acc += x << (16 - log2)
        assert -(1 << (params.CAL_W - 1)) <= acc < (1 << (params.CAL_W - 1)), "accumulator wraps"
    return acc >> 16


# ---------------------------------------------------------------------------------------------
# Register map
# ---------------------------------------------------------------------------------------------
class RegModel:
    """The register file: shadow bank, CTRL, sticky status bits and the response rules.

    `busy` (a commit pending) and `cal_busy` (a calibration armed or summing) are inputs of
    each access, as the register file sees them from the bank and the calibration unit."""

    def __init__(self, params):
        self.params = params
        self.reset()

    def reset(self):
        p = self.params
        self.offsets = [0] * p.NCH
        self.gains = [p.UNITY] * p.NCH
        self.bypass = 0
        self.cal_log2 = 0
        self.cal_done = 0
        self.frame_err = 0
        self.sat = 0
        self.cal_result = [0] * p.NCH

    def decode(self, addr):
        p = self.params
        offset = addr & 0xFFC
        if offset == REG_STATUS:
            return "status", None
        if offset == REG_CTRL:
            return "ctrl", None
        if offset == REG_COMMIT:
            return "commit", None
        for name, base in (("offset", REG_OFFSET_BASE), ("gain", REG_GAIN_BASE),
                           ("cal_result", REG_CAL_RESULT_BASE)):
            if base <= offset < base + 4 * p.NCH:
                return name, (offset - base) // 4
        return "unmapped", None

    def unmapped_offsets(self):
        """Representative unmapped offsets: every gap of the map and its edges."""
        p = self.params
        offsets = [0x00C, 0x010, 0x0FC]
        for base in (REG_OFFSET_BASE, REG_GAIN_BASE, REG_CAL_RESULT_BASE):
            offsets += [base + 4 * p.NCH, base + 0xFC]
        offsets += [0x400, 0x800, 0xFFC]
        return sorted(set(offsets))

    def ctrl_image(self):
        return self.bypass | (self.cal_log2 << CTRL_CAL_LOG2_LSB)

    def status_image(self, busy):
        return (STATUS_BUSY if busy else 0) | (STATUS_CAL_DONE if self.cal_done else 0) | \
            (STATUS_FRAME_ERR if self.frame_err else 0) | (self.sat << STATUS_SAT_LSB)

    def read(self, addr, busy=False):
        """(data, resp) of a read."""
        p = self.params
        name, index = self.decode(addr)
        if name == "unmapped":
            return 0, SLVERR
        if name == "status":
            return self.status_image(busy), OKAY
        if name == "ctrl":
            return self.ctrl_image(), OKAY
        if name == "commit":
            return 0, OKAY
        if name == "offset":
            return to_unsigned(self.offsets[index], 32), OKAY
        if name == "gain":
            return to_unsigned(self.gains[index], 32), OKAY
        return to_unsigned(self.cal_result[index], 32), OKAY

    def write(self, addr, data, strb, busy=False, cal_busy=False):
        """Apply a write. Returns (resp, commit started, CAL_LOG2 of a started calibration or
        None)."""
        p = self.params
        name, index = self.decode(addr)
        data &= 0xFFFFFFFF
        if name in ("unmapped", "cal_result"):
            return SLVERR, False, None
        if name == "status":
            if strb & 0x1:
                if data & STATUS_CAL_DONE:
                    self.cal_done = 0
                if data & STATUS_FRAME_ERR:
                    self.frame_err = 0
            if strb & 0x2:
                self.sat &= ~(data >> STATUS_SAT_LSB) & ((1 << p.NCH) - 1)
            return OKAY, False, None
        if name == "ctrl":
            merged = merge_bytes(self.ctrl_image(), data, strb)
            log2 = (merged >> CTRL_CAL_LOG2_LSB) & CTRL_CAL_LOG2_MASK
            start = bool(strb & 0x1 and merged & CTRL_CAL_START)
            if strb & 0x2 and log2 > CAL_LOG2_MAX:
                return SLVERR, False, None
            if start and cal_busy:
                return SLVERR, False, None
            self.bypass = merged & CTRL_BYPASS
            self.cal_log2 = log2
            if start:
                self.cal_done = 0
                return OKAY, False, log2
            return OKAY, False, None
        if busy:
            return SLVERR, False, None
        if name == "commit":
            return OKAY, bool(strb & 0x1 and data & COMMIT_START), None
        if name == "offset":
            merged = merge_bytes(to_unsigned(self.offsets[index], 32), data, strb)
            self.offsets[index] = to_signed(merged, p.OW)
        else:
            merged = merge_bytes(to_unsigned(self.gains[index], 32), data, strb)
            self.gains[index] = to_signed(merged, p.BGAIN)
        return OKAY, False, None

    # Events from the rest of the block.
    def set_sat(self, channels):
        for chan in channels:
            self.sat |= 1 << chan

    def set_frame_err(self):
        self.frame_err = 1

    def post_cal(self, results):
        self.cal_result = list(results)
        self.cal_done = 1
