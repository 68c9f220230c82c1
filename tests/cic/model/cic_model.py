"""Bit-true integer model of the CIC decimator, written from its specification.

Hogenauer structure: ORDER integrators at the input rate that wrap in BREG bits, decimation by
R (RATE), ORDER combs with differential delay D at the output rate, then round half up by SHIFT
and saturation to BOUT bits. Each of the NCH time-interleaved channels has its own state. The
model also holds the register-visible behaviour (reset values, legal ranges, error responses)
and the independent exact reference: convolution with ORDER boxcars of length R*D, sampled at
input indices R-1, 2R-1, ...
"""

import math

import numpy as np

# Register map (byte offsets) and fields.
REG_STATUS = 0x000
REG_CTRL = 0x004
REG_RATE = 0x008
REG_SHIFT = 0x00C
STATUS_ENABLED = 0x1
STATUS_SAT = 0x2
STATUS_FRAME_ERR = 0x4
STATUS_W1C = STATUS_SAT | STATUS_FRAME_ERR
CTRL_ENABLE = 0x1
RESP_OKAY = 0
RESP_SLVERR = 2
ARRAY_BITS_MAX = 4096


def clog2(value):
    return max(0, (value - 1).bit_length())


def to_signed(value, bits):
    """Two's complement interpretation of the low `bits` bits of `value`."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def to_unsigned(value, bits):
    return value & ((1 << bits) - 1)


def signed_fits(value, bits):
    return -(1 << (bits - 1)) <= value < (1 << (bits - 1))


def merge_bytes(old, new, strb):
    """A 32-bit register image after a write of `new` with byte strobes `strb`."""
    merged = old
    for lane in range(4):
        if strb >> lane & 1:
            mask = 0xFF << (8 * lane)
            merged = (merged & ~mask) | (new & mask)
    return merged


class CicParams:
    """The six parameters and the values the specification derives from them."""

    NAMES = ("ORDER", "D", "RMAX", "BIN", "BOUT", "NCH")

    def __init__(self, ORDER=5, D=1, RMAX=64, BIN=4, BOUT=24, NCH=1):
        self.ORDER = ORDER
        self.D = D
        self.RMAX = RMAX
        self.BIN = BIN
        self.BOUT = BOUT
        self.NCH = NCH

    def as_dict(self):
        return {name: getattr(self, name) for name in self.NAMES}

    def __repr__(self):
        return "CicParams(" + ", ".join(f"{k}={v}" for k, v in self.as_dict().items()) + ")"

    @property
    def bin_eff(self):
        """BIN': the integrator input width; a one-bit stream is the two-bit word -1 or +1."""
        return 2 if self.BIN == 1 else self.BIN

    @property
    def growth_bits(self):
        """ceil(ORDER * log2(RMAX * D)), exactly: the least g with 2^g >= (RMAX*D)^ORDER."""
        return ((self.RMAX * self.D) ** self.ORDER - 1).bit_length()

    @property
    def BREG(self):
        return self.bin_eff + self.growth_bits

    @property
    def s_width(self):
        return 8 * math.ceil(self.BIN / 8)

    @property
    def m_width(self):
        return 8 * math.ceil(self.BOUT / 8)

    @property
    def rate_width(self):
        return clog2(self.RMAX + 1)

    @property
    def shift_width(self):
        return clog2(self.BREG)

    @property
    def rate_reset(self):
        return self.RMAX

    @property
    def shift_reset(self):
        return max(0, self.BREG - self.BOUT)

    @property
    def chan_width(self):
        """Channel counter width: clog2(NCH), at least one bit."""
        return max(1, clog2(self.NCH))

    @property
    def latency(self):
        """Edges from the s_axis handshake of the last sample of a decimating frame to the edge
        on which m_axis_tvalid rises with channel 0 of its output frame (m_axis ready)."""
        return 2 * self.ORDER + 6

    @property
    def drain_cycles(self):
        """Advancing cycles after the last admission until the pipeline is empty."""
        return 2 * self.ORDER + self.NCH + 4

    ENABLE_EDGES = 2   # edges from the CTRL write's execution to ENABLED (drained pipeline)

    def state_array_bits(self):
        """Bits of the largest state array, a comb's delay set (D x NCH words of BREG bits)."""
        return self.D * self.NCH * self.BREG

    def illegal_reasons(self):
        """Names of the missing modules that stop elaboration, one per broken rule."""
        rules = [
            (not 1 <= self.ORDER <= 6, "cic_illegal_order_out_of_range"),
            (not 1 <= self.D <= 2, "cic_illegal_d_out_of_range"),
            (not 2 <= self.RMAX <= 4096, "cic_illegal_rmax_out_of_range"),
            (not 1 <= self.BIN <= 16, "cic_illegal_bin_out_of_range"),
            (not 2 <= self.BOUT <= 32, "cic_illegal_bout_out_of_range"),
            (not 1 <= self.NCH <= 8, "cic_illegal_nch_out_of_range"),
        ]
        reasons = [name for broken, name in rules if broken]
        if not reasons:
            if self.BOUT > self.BREG:
                reasons.append("cic_illegal_bout_greater_than_breg")
            if self.state_array_bits() > ARRAY_BITS_MAX:
                reasons.append("cic_illegal_state_array_over_4096_bits")
        return reasons

    def rate_legal(self, rate):
        return 2 <= rate <= self.RMAX

    def shift_legal(self, shift):
        return 0 <= shift <= self.BREG - 1


# ------------------------------------------------------------------------------ input and output
def decode_input(params, word):
    """The integrator input of one s_axis word: pad bits ignored; BIN = 1 maps bit 0 to -1/+1."""
    if params.BIN == 1:
        return 1 if word & 1 else -1
    return to_signed(word, params.BIN)


def encode_input(params, sample, pad=0):
    """The s_axis word for `sample` (for BIN = 1: -1 or +1), with `pad` in the bits above BIN."""
    if params.BIN == 1:
        assert sample in (-1, 1), f"one-bit stream sample {sample} is not -1 or +1"
        low = 1 if sample > 0 else 0
    else:
        assert signed_fits(sample, params.BIN), f"sample {sample} outside {params.BIN} signed bits"
        low = to_unsigned(sample, params.BIN)
    pad_bits = params.s_width - params.BIN
    return low | (to_unsigned(pad, pad_bits) << params.BIN if pad_bits else 0)


def input_range(params):
    """(lowest, highest) integrator input word."""
    if params.BIN == 1:
        return -1, 1
    return -(1 << (params.BIN - 1)), (1 << (params.BIN - 1)) - 1


def round_saturate(params, value, shift):
    """(y, saturated): round half up by `shift` (computed one bit wider), saturate to BOUT."""
    assert params.shift_legal(shift), f"SHIFT {shift} outside 0..{params.BREG - 1}"
    assert signed_fits(value, params.BREG), f"comb output {value} outside {params.BREG} bits"
    if shift > 0:
        rounded = value + (1 << (shift - 1))
        assert signed_fits(rounded, params.BREG + 1)
        shifted = rounded >> shift   # arithmetic: a tie goes toward plus infinity
    else:
        shifted = value
    high = (1 << (params.BOUT - 1)) - 1
    low = -(1 << (params.BOUT - 1))
    result = max(low, min(high, shifted))
    return result, result != shifted


def decode_output(params, word):
    """The signed BOUT-bit value of one m_axis word, or None if the pad is not its sign extension."""
    value = to_signed(word, params.BOUT)
    if to_unsigned(value, params.m_width) != word:
        return None
    return value


# ------------------------------------------------------------------------------ datapath
class OutputFrame:
    """One output frame: the NCH last-comb values v (channel order) of one decimating frame.

    first_input and last_input index the accepted samples (of this enabled run) that began and
    ended the decimating input frame.
    """

    __slots__ = ("index", "values", "first_input", "last_input")

    def __init__(self, index, values, first_input, last_input):
        self.index = index
        self.values = values
        self.first_input = first_input
        self.last_input = last_input

    def __repr__(self):
        return (f"OutputFrame({self.index}, v={self.values}, inputs {self.first_input}.."
                f"{self.last_input})")


class CicDecimator:
    """The datapath of one enabled run: every integrator, comb and counter is zero at enable.

    push() takes one admitted sample (the integrator input word and its TLAST) and returns the
    OutputFrame that the end of a decimating frame produces, or None. The sample goes into the
    state of the channel that the channel counter gives it; a frame ends at channel NCH-1 or at
    an earlier TLAST; at the end of a decimating frame (count R-1) the last integrator's word of
    every channel is decimated and runs through that channel's combs. Integrators and combs
    wrap in BREG bits; the model also keeps the exact unwrapped integrator values to count the
    wraps.
    """

    def __init__(self, params, rate):
        assert params.rate_legal(rate), f"RATE {rate} outside 2..{params.RMAX}"
        self.params = params
        self.rate = rate
        self.frame_err = False
        self.frame_err_events = 0
        self.enable()

    def enable(self):
        params = self.params
        self.integ = [[0] * params.ORDER for _ in range(params.NCH)]
        self.exact = [[0] * params.ORDER for _ in range(params.NCH)]
        self.wraps = [0] * params.ORDER
        self.delay = [[[0] * params.D for _ in range(params.ORDER)] for _ in range(params.NCH)]
        self.channel = 0
        self.phase = 0          # completed input frames modulo R
        self.out_frames = 0
        self.inputs = 0
        self.frame_start = 0    # input index of the first sample of the current frame

    def push(self, sample, tlast):
        params = self.params
        bits = params.BREG
        channel = self.channel
        last_channel = channel == params.NCH - 1
        if bool(tlast) != last_channel:
            self.frame_err = True
            self.frame_err_events += 1
        if channel == 0:
            self.frame_start = self.inputs
        state = self.integ[channel]
        exact = self.exact[channel]
        half = 1 << (bits - 1)
        stage_in = sample
        for stage in range(params.ORDER):
            state[stage] = to_signed(state[stage] + stage_in, bits)
            before = (exact[stage] + half) >> bits
            exact[stage] += exact[stage - 1] if stage else sample
            self.wraps[stage] += abs(((exact[stage] + half) >> bits) - before)
            assert to_signed(exact[stage], bits) == state[stage]
            stage_in = state[stage]
        index = self.inputs
        self.inputs += 1
        if not (tlast or last_channel):
            self.channel = channel + 1
            return None
        self.channel = 0
        decimating = self.phase == self.rate - 1
        self.phase = (self.phase + 1) % self.rate
        if not decimating:
            return None
        values = [self._comb(chan, self.integ[chan][params.ORDER - 1])
                  for chan in range(params.NCH)]
        frame = OutputFrame(self.out_frames, values, self.frame_start, index)
        self.out_frames += 1
        return frame

    def _comb(self, channel, value):
        bits = self.params.BREG
        for line in self.delay[channel]:
            out = to_signed(value - line[-1], bits)
            line.insert(0, value)
            line.pop()
            value = out
        return value

    def run(self, beats):
        """Push (sample, tlast) pairs; return the list of OutputFrames."""
        frames = []
        for sample, tlast in beats:
            frame = self.push(sample, tlast)
            if frame is not None:
                frames.append(frame)
        return frames


def frames_to_beats(frames):
    """(sample, tlast) pairs of a list of input frames: TLAST on the last sample of each."""
    beats = []
    for frame in frames:
        for index, sample in enumerate(frame):
            beats.append((sample, index == len(frame) - 1))
    return beats


def channel_outputs(frames, channel):
    """The v values of one channel over a list of OutputFrames."""
    return [frame.values[channel] for frame in frames]


def rounded_frame(params, frame, shift):
    """(y values, any saturation) of one OutputFrame rounded with one SHIFT."""
    values = []
    saturated = False
    for value in frame.values:
        rounded, sat = round_saturate(params, value, shift)
        values.append(rounded)
        saturated |= sat
    return values, saturated


# ------------------------------------------------------------------------------ exact reference
def boxcar_kernel(order, length, taps=None):
    """Impulse response of ORDER cascaded boxcars of `length` ones (its first `taps` values),
    exact, from the closed form of ((1 - z^-L) / (1 - z^-1))^ORDER:
    h(k) = sum_j (-1)^j C(ORDER, j) C(k - j L + ORDER - 1, ORDER - 1)."""
    full = order * (length - 1) + 1
    count = full if taps is None else min(taps, full)
    kernel = np.zeros(count, dtype=object)
    for k in range(count):
        total = 0
        for j in range(order + 1):
            m = k - j * length
            if m < 0:
                break
            total += (-1) ** j * math.comb(order, j) * math.comb(m + order - 1, order - 1)
        kernel[k] = total
    return kernel


def boxcar_kernel_by_convolution(order, length):
    """The same impulse response by ORDER numpy convolutions of boxcars (int64: small sizes)."""
    assert length ** order < 1 << 62, "int64 would overflow"
    kernel = np.ones(1, dtype=np.int64)
    box = np.ones(length, dtype=np.int64)
    for _ in range(order):
        kernel = np.convolve(kernel, box)
    return kernel


def exact_reference(samples, order, rate, delay, outputs=None):
    """Convolution of one channel's input with ORDER boxcars of length R*D, sampled at input
    indices R-1, 2R-1, ... (all state zero before the first sample); exact integers."""
    x = np.asarray([int(s) for s in samples], dtype=object)
    count = len(x) // rate if outputs is None else outputs
    kernel = boxcar_kernel(order, rate * delay, taps=count * rate)
    result = []
    for index in range(count):
        n = (index + 1) * rate - 1
        taps = min(len(kernel), n + 1)
        window = x[n - taps + 1:n + 1][::-1]
        result.append(int(np.dot(kernel[:taps], window)) if taps else 0)
    return result


def dc_gain(order, rate, delay):
    return (rate * delay) ** order


def sinc_response(freqs, order, rate, delay):
    """|H(f)| / H(0) = |sin(pi f R D) / (R D sin(pi f))|^ORDER, f in cycles per input sample."""
    freqs = np.asarray(freqs, dtype=float)
    length = rate * delay
    numerator = np.sin(np.pi * freqs * length)
    denominator = length * np.sin(np.pi * freqs)
    ratio = np.ones_like(freqs)
    nonzero = np.abs(denominator) > 1e-300
    ratio[nonzero] = numerator[nonzero] / denominator[nonzero]
    return np.abs(ratio) ** order


def impulse_response_stimulus(params, rate, gap_outputs=None, amplitude=None):
    """Impulses at every decimation phase, separated by silence longer than the filter.

    Returns (samples, baseline, amplitude, starts): for BIN = 1 the silence is -1 and the
    impulse +1 (a step of 2 above the baseline); otherwise the silence is 0 and the impulse
    `amplitude` (full scale by default).
    """
    length = params.ORDER * (rate * params.D - 1) + 1
    if gap_outputs is None:
        gap_outputs = -(-length // rate) + 1
    block = gap_outputs * rate
    if params.BIN == 1:
        baseline, amplitude = -1, 2
    else:
        baseline = 0
        if amplitude is None:
            amplitude = (1 << (params.BIN - 1)) - 1
    # A lead-in of the baseline fills the filter, so every impulse sees a steady state.
    samples = [baseline] * block if baseline else []
    starts = []
    for phase in range(rate):
        start = len(samples) + phase
        starts.append(start)
        block_samples = [baseline] * block
        block_samples[phase] = baseline + amplitude
        samples += block_samples
    return samples, baseline, amplitude, starts


def impulse_response_from_outputs(params, rate, outputs, baseline, amplitude, starts):
    """The input-rate impulse response h(k) rebuilt from decimated outputs at every phase.

    outputs[m] is the comb output after input index m*R + R - 1; impulse at `start` gives
    h(m*R + R - 1 - start) for every m with that index >= start.
    """
    length = params.ORDER * (rate * params.D - 1) + 1
    gain = dc_gain(params.ORDER, rate, params.D)
    response = [None] * length
    for start in starts:
        for index, value in enumerate(outputs):
            lag = index * rate + rate - 1 - start
            if 0 <= lag < length:
                offset = value - baseline * gain
                assert offset % amplitude == 0, f"output {value} is not baseline + k * amplitude"
                tap = offset // amplitude
                assert response[lag] is None or response[lag] == tap
                response[lag] = tap
    assert all(tap is not None for tap in response), "impulse response not covered at every lag"
    return response


def measured_magnitude(response, freqs):
    """|DTFT of `response`| at `freqs` (cycles per input sample), normalised to the DC value."""
    h = np.asarray([float(t) for t in response])
    n = np.arange(len(h))
    spectrum = np.array([np.sum(h * np.exp(-2j * np.pi * f * n)) for f in freqs])
    return np.abs(spectrum) / np.sum(h)


# ------------------------------------------------------------------------------ registers
class CicRegs:
    """The register map: reset values, legality checks and error responses.

    `enable` is CTRL.ENABLE (the request); `enabled` (STATUS.ENABLED) follows it once the block
    has started, which the caller sets. write() returns (resp, event) with event None,
    "enable" (ENABLE 0 -> 1: a start request), "disable" (1 -> 0) or "shift" (a new value).
    """

    def __init__(self, params):
        self.params = params
        self.reset()

    def reset(self):
        self.enable = 0
        self.enabled = 0
        self.rate = self.params.rate_reset
        self.shift = self.params.shift_reset
        self.sat = 0
        self.frame_err = 0

    def status(self):
        return (STATUS_ENABLED if self.enabled else 0) | (STATUS_SAT if self.sat else 0) | \
            (STATUS_FRAME_ERR if self.frame_err else 0)

    def image(self, offset):
        if offset == REG_STATUS:
            return self.status()
        if offset == REG_CTRL:
            return self.enable
        if offset == REG_RATE:
            return self.rate
        if offset == REG_SHIFT:
            return self.shift
        return None

    def read(self, addr):
        image = self.image(addr & 0xFFC)
        if image is None:
            return 0, RESP_SLVERR
        return image, RESP_OKAY

    def predict_write(self, addr, data, strb=0xF):
        """(resp, changes) of a write, without applying it; changes maps field -> new value."""
        params = self.params
        offset = addr & 0xFFC
        data &= 0xFFFFFFFF
        if offset == REG_STATUS:
            if strb & 1 and data & STATUS_ENABLED:
                return RESP_SLVERR, {}
            clear = data & STATUS_W1C if strb & 1 else 0
            changes = {}
            if clear & STATUS_SAT:
                changes["sat"] = 0
            if clear & STATUS_FRAME_ERR:
                changes["frame_err"] = 0
            return RESP_OKAY, changes
        if offset == REG_CTRL:
            if not strb & 1:
                return RESP_OKAY, {}
            return RESP_OKAY, {"enable": data & CTRL_ENABLE}
        if offset == REG_RATE:
            if self.enable:
                return RESP_SLVERR, {}
            merged = merge_bytes(self.rate, data, strb)
            if not params.rate_legal(merged):
                return RESP_SLVERR, {}
            return RESP_OKAY, {"rate": merged}
        if offset == REG_SHIFT:
            merged = merge_bytes(self.shift, data, strb)
            if not params.shift_legal(merged):
                return RESP_SLVERR, {}
            return RESP_OKAY, {"shift": merged}
        return RESP_SLVERR, {}

    def write(self, addr, data, strb=0xF):
        resp, changes = self.predict_write(addr, data, strb)
        event = None
        if "enable" in changes:
            if changes["enable"] and not self.enable:
                event = "enable"
            elif not changes["enable"] and self.enable:
                event = "disable"
        if "shift" in changes and changes["shift"] != self.shift:
            event = "shift"
        for name, value in changes.items():
            setattr(self, name, value)
        return resp, event
