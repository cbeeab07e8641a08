# =============================================================================
# bba_model.py : bit-exact fixed-point model of the engine
# =============================================================================

import math
from dataclasses import dataclass, field
from typing import Optional

import numpy as np

# =============================================================================
# Formats
# =============================================================================
HYP_COUNT = 384

PHASE_BITS = 32
FREQ_FRAC_BITS = 24
FREQ_TOTAL_BITS = 56
SINE_AMPLITUDE = 40
MIX_SHIFT = 4
MIX_MIN, MIX_MAX = -32, 31

DUMP_MAX = 2047
EXP_MAX = 11
FFT_IN_SHIFT = 5
FFT_MIN, FFT_MAX = -131072, 131071
TWIDDLE_FRAC = 16

POWER_MIN, POWER_MAX = -32768, 32767
CONTRIB_SHIFT = 13
CONTRIB_MAX = (1 << 18) - 1
CELL_BITS = 24
SUM_BITS = 38
THRESHOLD_FRAC = 16

STATUS_DONE = 0
STATUS_ABORTED = 1
STATUS_LATE = 2
STATUS_OVERRUN = 3

REPORT_START_CODE = 0xBBAC
REPORT_BEATS_FULL = 10
REPORT_BEATS_SHORT = 5


def sat(x, low, high):
    return np.clip(x, low, high)


def bitrev(position: int, l: int) -> int:
    bits = l.bit_length() - 1
    result = 0
    for index in range(bits):
        if position >> index & 1:
            result |= 1 << (bits - 1 - index)
    return result


def bitrev_table(l: int) -> np.ndarray:
    return np.array([bitrev(t, l) for t in range(l)], dtype=np.int64)


def dump_shift(m: int) -> int:
    if m > 256:
        return 3
    if m > 128:
        return 2
    if m > 64:
        return 1
    return 0


# =============================================================================
# FFT
# =============================================================================
def _twiddle(e: int, n: int):
    angle = 2.0 * np.pi * e / n
    w_re = int(np.floor(65536.0 * np.cos(angle) + 0.5))
    w_im = int(np.floor(-65536.0 * np.sin(angle) + 0.5))
    return w_re, w_im


def _bsum(a_re, a_im, b_re, b_im):
    return (a_re + b_re + 1) >> 1, (a_im + b_im + 1) >> 1


def _bdif(a_re, a_im, b_re, b_im):
    return (a_re - b_re + 1) >> 1, (a_im - b_im + 1) >> 1


def _mj(a_re, a_im):
    return a_im, np.minimum(-a_re, FFT_MAX)


def _tw(a_re, a_im, e: int, n: int):
    if e % n == 0:
        return a_re, a_im
    w_re, w_im = _twiddle(e, n)
    p_re = a_re * w_re - a_im * w_im
    p_im = a_re * w_im + a_im * w_re
    half = 1 << (TWIDDLE_FRAC - 1)
    return (sat((p_re + half) >> TWIDDLE_FRAC, FFT_MIN, FFT_MAX),
            sat((p_im + half) >> TWIDDLE_FRAC, FFT_MIN, FFT_MAX))


def _fft16(re, im, o0: int):
    # first radix-2^2 pair, stage A
    for j in range(8):
        a, b = o0 + j, o0 + j + 8
        s_re, s_im = _bsum(re[a], im[a], re[b], im[b])
        d_re, d_im = _bdif(re[a], im[a], re[b], im[b])
        if j >= 4:
            d_re, d_im = _mj(d_re, d_im)
        re[a], im[a], re[b], im[b] = s_re, s_im, d_re, d_im

    # stage B
    for o in (0, 8):
        for j in range(4):
            a, b = o0 + o + j, o0 + o + j + 4
            s_re, s_im = _bsum(re[a], im[a], re[b], im[b])
            d_re, d_im = _bdif(re[a], im[a], re[b], im[b])
            re[a], im[a], re[b], im[b] = s_re, s_im, d_re, d_im

    # twiddle between the pairs
    for u in range(2):
        for v in range(2):
            for w in range(4):
                t = o0 + 8 * u + 4 * v + w
                re[t], im[t] = _tw(re[t], im[t], w * (u + 2 * v), 16)

    # second pair, stage C then stage D
    for o in (0, 4, 8, 12):
        for j in range(2):
            a, b = o0 + o + j, o0 + o + j + 2
            s_re, s_im = _bsum(re[a], im[a], re[b], im[b])
            d_re, d_im = _bdif(re[a], im[a], re[b], im[b])
            if j == 1:
                d_re, d_im = _mj(d_re, d_im)
            re[a], im[a], re[b], im[b] = s_re, s_im, d_re, d_im
        for op in (o, o + 2):
            a, b = o0 + op, o0 + op + 1
            s_re, s_im = _bsum(re[a], im[a], re[b], im[b])
            d_re, d_im = _bdif(re[a], im[a], re[b], im[b])
            re[a], im[a], re[b], im[b] = s_re, s_im, d_re, d_im


def fft_block(re, im, l: int):
    """Fixed-point L-point FFT of 18-bit inputs, outputs in position order.

    ``re`` and ``im`` hold x_0 to x_(L-1) along their last axis, so a batch of
    frames [..., L] is transformed at once. Position t of the result holds bin
    bitrev(t), scaled by 1/L. Both results are int64 arrays of the input shape.
    """
    if l not in (16, 32):
        raise ValueError(f"L must be 16 or 32, not {l}")
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    if re.shape != im.shape or re.shape[-1] != l:
        raise ValueError("re and im must both end in an axis of length L")
    if np.any(re < FFT_MIN) or np.any(re > FFT_MAX) or np.any(im < FFT_MIN) or np.any(im > FFT_MAX):
        raise ValueError("FFT inputs must be 18-bit signed values")
    x_re = [re[..., t].copy() for t in range(l)]
    x_im = [im[..., t].copy() for t in range(l)]

    # leading radix-2 stage for 32 points
    if l == 32:
        for j in range(16):
            a, b = j, j + 16
            s_re, s_im = _bsum(x_re[a], x_im[a], x_re[b], x_im[b])
            d_re, d_im = _bdif(x_re[a], x_im[a], x_re[b], x_im[b])
            x_re[a], x_im[a] = s_re, s_im
            x_re[b], x_im[b] = _tw(d_re, d_im, j, 32)

    for o0 in range(0, l, 16):
        _fft16(x_re, x_im, o0)

    return (np.stack(x_re, axis=-1).astype(np.int64),
            np.stack(x_im, axis=-1).astype(np.int64))


# =============================================================================
# Power and accumulation
# =============================================================================
def power_round(x):
    return sat((np.asarray(x, dtype=np.int64) + 2) >> 2, POWER_MIN, POWER_MAX)


def contribution(x_re, x_im):
    """Contribution c of FFT outputs: min(P >> 13, 2^18 - 1)."""
    v_re = power_round(x_re)
    v_im = power_round(x_im)
    power = v_re * v_re + v_im * v_im
    return np.minimum(power >> CONTRIB_SHIFT, CONTRIB_MAX)


def bit_length(values):
    values = np.asarray(values, dtype=np.int64)
    result = np.zeros(values.shape, dtype=np.int64)
    remaining = values.copy()
    while np.any(remaining):
        nonzero = remaining != 0
        result += nonzero
        remaining >>= 1
    return result


def block_exponent(d_re, d_im):
    """Block exponent of each frame of dumps [..., L]."""
    peak = np.maximum(np.abs(d_re).max(axis=-1), np.abs(d_im).max(axis=-1))
    return EXP_MAX - bit_length(peak)


def nc_update(cells, rows, c, exponent):
    """Map rows [H, L] at row exponents [H] after a later segment's frame."""
    cells = np.asarray(cells, dtype=np.int64)
    rows = np.asarray(rows, dtype=np.int64)
    exponent = np.asarray(exponent, dtype=np.int64)
    new_rows = np.minimum(rows, exponent)
    updated = (cells >> (2 * (rows - new_rows))[..., None]) + (
        np.asarray(c, dtype=np.int64) >> (2 * (exponent - new_rows))[..., None])
    if np.any(updated >= 1 << CELL_BITS):
        raise AssertionError("a map cell left 24 bits")
    return updated, new_rows


def align_to_scale(cells, rows, dwell_scale: int):
    """Final values f = v >> 2 (r - D)."""
    rows = np.asarray(rows, dtype=np.int64)
    return np.asarray(cells, dtype=np.int64) >> (2 * (rows - dwell_scale))[..., None]


# =============================================================================
# Detector
# =============================================================================
def neighborhood_cells(peak_hyp: int, peak_bin: int, l: int):
    """The nine (hypothesis, bin) pairs, hypothesis-major, peak at index 4."""
    cells = []
    for dh in (-1, 0, 1):
        for db in (-1, 0, 1):
            cells.append((peak_hyp + dh, (peak_bin + db) % l))
    return cells


def detect(final, l: int, threshold: int) -> dict:
    """Detector result of the final values [384, L] indexed (hypothesis, position)."""
    final = np.asarray(final, dtype=np.int64)
    if final.shape != (HYP_COUNT, l):
        raise ValueError(f"final must have shape ({HYP_COUNT}, {l})")
    bins = bitrev_table(l)
    cell_count = HYP_COUNT * l

    # peak, first in scan order
    flat = final.reshape(-1)
    peak_index = int(np.argmax(flat))
    peak_hyp, peak_position = divmod(peak_index, l)
    peak_bin = int(bins[peak_position])
    peak_value = int(flat[peak_index])

    # sum, floor and crossings
    total = int(final.sum(dtype=np.int64))
    floor = total // cell_count
    threshold_product = int(threshold) * total
    crossing = final * (cell_count << THRESHOLD_FRAC) > threshold_product
    crossings = int(crossing.sum())
    peak_detect = bool(crossing.reshape(-1)[peak_index])

    # second peak outside the neighborhood
    hyp_index = np.arange(HYP_COUNT)[:, None]
    bin_index = bins[None, :]
    bin_distance = (bin_index - peak_bin) % l
    inside = (np.abs(hyp_index - peak_hyp) <= 1) & (
        (bin_distance == 0) | (bin_distance == 1) | (bin_distance == l - 1))
    outside = np.where(inside, -1, final).reshape(-1)
    second_index = int(np.argmax(outside))
    second_hyp, second_position = divmod(second_index, l)
    second_value = int(final.reshape(-1)[second_index])
    second_bin = int(bins[second_position])

    # neighborhood
    position_of_bin = np.argsort(bins)
    neighbor = []
    for hyp, bin_number in neighborhood_cells(peak_hyp, peak_bin, l):
        if 0 <= hyp < HYP_COUNT:
            neighbor.append(int(final[hyp, position_of_bin[bin_number]]))
        else:
            neighbor.append(0)

    return {
        "peak_hyp": peak_hyp,
        "peak_bin": peak_bin,
        "peak_value": peak_value,
        "second_hyp": second_hyp,
        "second_bin": second_bin,
        "second_value": second_value,
        "sum": total,
        "floor": floor,
        "crossings": crossings,
        "detect": peak_detect,
        "neighbor": neighbor,
    }


# =============================================================================
# Job description
# =============================================================================
def to_signed(value: int, width: int) -> int:
    """Signed value of a register field, accepting either form."""
    value = int(value)
    if value < 0:
        if value < -(1 << (width - 1)):
            raise ValueError(f"{value} does not fit {width} signed bits")
        return value
    if value >= 1 << width:
        raise ValueError(f"{value} does not fit {width} bits")
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class SlotConfig:
    """Code slot: replica chips (0 means +1, 1 means -1) and secondary code."""
    code: np.ndarray
    code_length: int
    sec_code: int = 0
    sec_length: int = 1
    sec_chip_length: int = 2046

    def __post_init__(self):
        self.code = np.asarray(self.code, dtype=np.int64) & 1
        if not 127 <= self.code_length <= 2046 or len(self.code) < self.code_length:
            raise ValueError("code length must be 127 to 2046 and covered by the chips")
        if not 1 <= self.sec_length <= 32 or not 1 <= self.sec_chip_length <= 2046:
            raise ValueError("secondary length 1 to 32 and S 1 to 2046")
        if not isinstance(self.sec_code, (int, np.integer)):
            self.sec_code = sum(int(bit & 1) << index for index, bit in enumerate(self.sec_code))
        self.sec_code = int(self.sec_code) & 0xFFFFFFFF


@dataclass
class Job:
    """Register fields of one job. FREQ and RATE take signed or raw field values."""
    m: int
    l: int
    k: int
    chip: int = 0
    half: int = 0
    sec_pos: int = 0
    sec_index: int = 0
    freq: int = 0
    rate: int = 0
    code_rate: int = 1 << 30
    sec_wipe: bool = False
    threshold: int = 0
    tag: int = 0
    start: int = 0
    immediate: bool = True
    slot: int = 0

    def check(self, slot: SlotConfig):
        if not 32 <= self.m <= 511 or self.l not in (16, 32) or not 1 <= self.k <= 64:
            raise ValueError("M 32 to 511, L 16 or 32, K 1 to 64")
        if self.m * self.l > 16368:
            raise ValueError("M x L above 16,368")
        if not (0 <= self.chip < slot.code_length and 0 <= self.sec_pos < slot.sec_chip_length
                and 0 <= self.sec_index < slot.sec_length and self.half in (0, 1)):
            raise ValueError("window start outside the slot")
        if not 0 <= self.code_rate < 1 << 32 or not 0 <= self.threshold < 1 << 24:
            raise ValueError("code rate or threshold out of range")

    @property
    def samples(self) -> int:
        return self.m * self.l * self.k


@dataclass
class Options:
    """Build options of the block, each True in the default build."""
    secondary: bool = True
    doppler_rate: bool = True
    neighborhood: bool = True


# =============================================================================
# Ingress and mix
# =============================================================================
SINE_TABLE = np.array(
    [math.floor(SINE_AMPLITUDE * math.sin(2.0 * math.pi * (k + 0.5) / 256.0) + 0.5) for k in range(64)],
    dtype=np.int64)


def carrier_phase(n: int, freq: int, rate: int, doppler_rate: bool = True) -> np.ndarray:
    """Carrier NCO phase theta_j (32 bits) of the first n job samples."""
    f0 = to_signed(freq, 32) << FREQ_FRAC_BITS
    step = to_signed(rate, 24) if doppler_rate else 0
    j = np.arange(n, dtype=np.int64)
    wide = f0 + j * step
    half_range = 1 << (FREQ_TOTAL_BITS - 1)
    frequency = ((wide + half_range) & ((1 << FREQ_TOTAL_BITS) - 1)) - half_range
    increment = frequency >> FREQ_FRAC_BITS
    theta = np.zeros(n, dtype=np.int64)
    if n > 1:
        theta[1:] = np.cumsum(increment[:-1])
    return theta & ((1 << PHASE_BITS) - 1)


def sine_cosine(theta):
    theta = np.asarray(theta, dtype=np.int64)
    quadrant = (theta >> 30) & 3
    index = (theta >> 24) & 63
    direct = SINE_TABLE[index]
    mirror = SINE_TABLE[63 - index]
    sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [direct, mirror, -direct], -mirror)
    cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [mirror, -direct, -mirror], direct)
    return sine, cosine


def round_alternating(value, shift, odd):
    """value / 2^shift rounded to the nearest integer, ties up where odd is 0
    and down where odd is 1."""
    value = np.asarray(value, dtype=np.int64)
    low = value >> shift
    rest = value & ((1 << shift) - 1)
    half = 1 << (shift - 1)
    return low + ((rest > half) | ((rest == half) & (np.asarray(odd) == 0)))


def mix(samples_i, samples_q, theta, first_sample=0):
    """6-bit baseband samples from 4-bit inputs and the NCO phase."""
    xi = np.asarray(samples_i, dtype=np.int64)
    xq = np.asarray(samples_q, dtype=np.int64)
    if np.any(xi < -8) or np.any(xi > 7) or np.any(xq < -8) or np.any(xq > 7):
        raise ValueError("samples must be 4-bit two's-complement values -8 to 7")
    sine, cosine = sine_cosine(theta)
    odd = (first_sample + np.arange(xi.shape[-1])) & 1
    yi = sat(round_alternating(xi * cosine + xq * sine, MIX_SHIFT, odd), MIX_MIN, MIX_MAX)
    yq = sat(round_alternating(xq * cosine - xi * sine, MIX_SHIFT, odd), MIX_MIN, MIX_MAX)
    return yi, yq


# =============================================================================
# Code position and window
# =============================================================================
def step_forward(position, slot: SlotConfig):
    """One half-chip forward from (chip, half, sec_pos, sec_index), as specified."""
    chip, half, sec_pos, sec_index = position
    if half == 0:
        return chip, 1, sec_pos, sec_index
    chip = 0 if chip == slot.code_length - 1 else chip + 1
    sec_pos += 1
    if sec_pos == slot.sec_chip_length:
        sec_pos = 0
        sec_index = 0 if sec_index == slot.sec_length - 1 else sec_index + 1
    return chip, 0, sec_pos, sec_index


def step_back(position, slot: SlotConfig):
    """One half-chip back, the exact inverse of step_forward."""
    chip, half, sec_pos, sec_index = position
    if half == 1:
        return chip, 0, sec_pos, sec_index
    chip = slot.code_length - 1 if chip == 0 else chip - 1
    if sec_pos == 0:
        sec_pos = slot.sec_chip_length - 1
        sec_index = slot.sec_length - 1 if sec_index == 0 else sec_index - 1
    else:
        sec_pos -= 1
    return chip, 1, sec_pos, sec_index


def code_offsets(n: int, code_rate: int) -> np.ndarray:
    """Window steps taken before each of the first n job samples."""
    j = np.arange(n, dtype=np.int64)
    return (j * int(code_rate)) >> 32


def positions(slot: SlotConfig, job: Job, steps):
    """Code position of a signed number of steps from the window start.

    Returns (chip, half, sec_pos, sec_index) arrays of the shape of ``steps``.
    Hypothesis n on job sample j is at steps = code_offsets(j) - n.
    """
    steps = np.asarray(steps, dtype=np.int64)
    half_count = job.half + steps
    chip_steps = half_count >> 1
    chip = (job.chip + chip_steps) % slot.code_length
    secondary = job.sec_pos + chip_steps
    sec_pos = secondary % slot.sec_chip_length
    sec_index = (job.sec_index + secondary // slot.sec_chip_length) % slot.sec_length
    return chip, half_count & 1, sec_pos, sec_index


def position_from_half_chips(half_chips: int, code_length: int, sec_chip_length: int = 2046,
                             sec_length: int = 1):
    """Window fields of a code phase counted in half-chips from the secondary epoch.

    Half-chip count H is chip (H // 2) mod length, half H mod 2, secondary
    position (H // 2) mod S and secondary index (H // 2) // S mod the secondary
    length, the convention of the stimulus generator.
    """
    chip_count = int(half_chips) >> 1
    return (chip_count % code_length, int(half_chips) & 1, chip_count % sec_chip_length,
            (chip_count // sec_chip_length) % sec_length)


# =============================================================================
# Correlation and dump
# =============================================================================
def round_dump(acc, m: int):
    shift = dump_shift(m)
    acc = np.asarray(acc, dtype=np.int64)
    if shift:
        acc = (acc + (1 << (shift - 1))) >> shift
    return sat(acc, -DUMP_MAX, DUMP_MAX)


def replica_signs(slot: SlotConfig, job: Job, offsets, hyps) -> np.ndarray:
    """Replica +1 or -1 of hypotheses ``hyps`` on samples with window ``offsets``."""
    chip_steps = (job.half + offsets[None, :] - np.asarray(hyps, dtype=np.int64)[:, None]) >> 1
    chip = (job.chip + chip_steps) % slot.code_length
    return (1 - 2 * slot.code[chip]).astype(np.float32)


def correlate(yi, yq, slot: SlotConfig, job: Job, offsets, block: int = 96):
    """Sums of y times the replica over each dump of a segment, two [384, L].

    The sums run in float32, which is exact here because every partial sum is
    an integer below 2^24, and in blocks of hypotheses to bound the memory.
    """
    m, l = job.m, job.l
    parts = [np.asarray(y, dtype=np.float32).reshape(l, m) for y in (yi, yq)]
    sums = [np.zeros((HYP_COUNT, l), dtype=np.float64) for _ in parts]
    for low in range(0, HYP_COUNT, block):
        hyps = np.arange(low, min(low + block, HYP_COUNT))
        replica = replica_signs(slot, job, offsets, hyps).reshape(len(hyps), l, m)
        for part, total in zip(parts, sums):
            total[low:low + len(hyps)] = np.einsum("hlm,lm->hl", replica, part)
    return sums


def secondary_bits(slot: SlotConfig, job: Job, offsets) -> np.ndarray:
    """Secondary chip [384, L] of each hypothesis on each dump's last sample."""
    last = offsets.reshape(job.l, job.m)[:, -1]
    hyp = np.arange(HYP_COUNT, dtype=np.int64)[:, None]
    _, _, _, sec_index = positions(slot, job, last[None, :] - hyp)
    return (slot.sec_code >> sec_index) & 1


def segment_dumps(yi, yq, slot: SlotConfig, job: Job, options: Options, segment: int):
    """Dumps d [384, L] (re, im) of one segment, after rounding and wipe-off."""
    m, l = job.m, job.l
    first = segment * m * l
    span = slice(first, first + m * l)
    offsets = code_offsets(first + m * l, job.code_rate)[first:]
    acc_re, acc_im = (np.rint(total).astype(np.int64)
                      for total in correlate(yi[span], yq[span], slot, job, offsets))
    d_re = round_dump(acc_re, m)
    d_im = round_dump(acc_im, m)

    if job.sec_wipe and options.secondary:
        flip = secondary_bits(slot, job, offsets)
        d_re = np.where(flip == 1, -d_re, d_re)
        d_im = np.where(flip == 1, -d_im, d_im)
    return d_re, d_im


# =============================================================================
# Job
# =============================================================================
@dataclass
class JobResult:
    """Every intermediate of one DONE job, arrays indexed by FFT position."""
    job: Job
    mixed_i: np.ndarray
    mixed_q: np.ndarray
    dumps_re: np.ndarray
    dumps_im: np.ndarray
    exponents: np.ndarray
    fft_re: np.ndarray
    fft_im: np.ndarray
    contributions: np.ndarray
    row_exponents: np.ndarray
    final: np.ndarray
    dwell_scale: int
    detector: dict
    options: Options = field(default_factory=Options)

    def report_beats(self, sequence: int, status: int = STATUS_DONE, start: Optional[int] = None):
        return report_beats(self if status == STATUS_DONE else None, self.job.tag, status,
                            self.job.start if start is None else start, sequence,
                            self.options.neighborhood)

    def power_cells(self):
        """Expected power check stream: (segment, hyp, position, exponent, c) in order."""
        k, hyps, l = self.contributions.shape
        for segment in range(k):
            for hyp in range(hyps):
                for position in range(l):
                    yield (segment, hyp, position, int(self.exponents[segment, hyp]),
                           int(self.contributions[segment, hyp, position]))

    def final_cells(self):
        """Expected final check stream: (hyp, position, f) in scan order."""
        for hyp in range(HYP_COUNT):
            for position in range(self.job.l):
                yield hyp, position, int(self.final[hyp, position])


def run_job(samples_i, samples_q, slot: SlotConfig, job: Job, options: Optional[Options] = None) -> JobResult:
    """Fixed-point result of a job from its M L K input samples (4-bit signed)."""
    options = options or Options()
    job.check(slot)
    m, l, k = job.m, job.l, job.k
    n = job.samples
    samples_i = np.asarray(samples_i, dtype=np.int64)[:n]
    samples_q = np.asarray(samples_q, dtype=np.int64)[:n]
    if len(samples_i) < n or len(samples_q) < n:
        raise ValueError(f"a job takes {n} samples")

    theta = carrier_phase(n, job.freq, job.rate, options.doppler_rate)
    yi, yq = mix(samples_i, samples_q, theta)

    dumps_re = np.zeros((k, HYP_COUNT, l), dtype=np.int64)
    dumps_im = np.zeros((k, HYP_COUNT, l), dtype=np.int64)
    exponents = np.zeros((k, HYP_COUNT), dtype=np.int64)
    fft_re = np.zeros((k, HYP_COUNT, l), dtype=np.int64)
    fft_im = np.zeros((k, HYP_COUNT, l), dtype=np.int64)
    contributions = np.zeros((k, HYP_COUNT, l), dtype=np.int64)
    row_exponents = np.zeros((k, HYP_COUNT), dtype=np.int64)

    cells = None
    rows = None
    for segment in range(k):
        d_re, d_im = segment_dumps(yi, yq, slot, job, options, segment)
        exponent = block_exponent(d_re, d_im)
        scale = (exponent + FFT_IN_SHIFT)[:, None]
        x_re, x_im = fft_block(d_re << scale, d_im << scale, l)
        c = contribution(x_re, x_im)

        if segment == 0:
            cells, rows = c.copy(), exponent.copy()
        else:
            cells, rows = nc_update(cells, rows, c, exponent)

        dumps_re[segment], dumps_im[segment] = d_re, d_im
        exponents[segment] = exponent
        fft_re[segment], fft_im[segment] = x_re, x_im
        contributions[segment] = c
        row_exponents[segment] = rows

    dwell_scale = int(exponents.min())
    final = align_to_scale(cells, rows, dwell_scale)
    detector = detect(final, l, job.threshold)
    return JobResult(job=job, mixed_i=yi, mixed_q=yq, dumps_re=dumps_re, dumps_im=dumps_im,
                     exponents=exponents, fft_re=fft_re, fft_im=fft_im, contributions=contributions,
                     row_exponents=row_exponents, final=final, dwell_scale=dwell_scale,
                     detector=detector, options=options)


# =============================================================================
# Report
# =============================================================================
def _field(value: int, low: int, width: int) -> int:
    value = int(value)
    if not 0 <= value < 1 << width:
        raise ValueError(f"{value} does not fit {width} bits")
    return value << low


def report_beats(result, tag: int, status: int, start: int, sequence: int,
                 neighborhood: bool = True) -> list:
    """64-bit beats of one report. Result fields are zero unless status is DONE.

    ``result`` is a JobResult or None. ``start`` is the index of the first
    sample, or the programmed timestamp of a job that never started.
    """
    beat_count = REPORT_BEATS_FULL if neighborhood else REPORT_BEATS_SHORT
    done = status == STATUS_DONE
    if done and result is None:
        raise ValueError("a DONE report needs a result")
    if done:
        detector = result.detector
        dwell_scale = result.dwell_scale
    else:
        detector = {"peak_hyp": 0, "peak_bin": 0, "peak_value": 0, "second_hyp": 0, "second_bin": 0,
                    "second_value": 0, "sum": 0, "floor": 0, "crossings": 0, "detect": False,
                    "neighbor": [0] * 9}
        dwell_scale = 0

    beats = [
        _field(REPORT_START_CODE, 48, 16) | _field(beat_count, 40, 8) | _field(sequence % 256, 32, 8)
        | _field(tag, 16, 16) | _field(status, 14, 2) | _field(int(detector["detect"]), 13, 1),
        _field(start & 0xFFFFFFFF, 0, 32) | _field(dwell_scale, 32, 4)
        | _field(detector["crossings"], 36, 14),
        _field(detector["peak_value"], 0, 24) | _field(detector["peak_bin"], 24, 5)
        | _field(detector["peak_hyp"], 32, 9),
        _field(detector["second_value"], 0, 24) | _field(detector["second_bin"], 24, 5)
        | _field(detector["second_hyp"], 32, 9),
        _field(detector["sum"], 0, SUM_BITS) | _field(detector["floor"], 40, 24),
    ]
    if neighborhood:
        neighbor = detector["neighbor"]
        for j in range(5):
            beat = _field(neighbor[2 * j], 0, 24)
            if 2 * j + 1 < 9:
                beat |= _field(neighbor[2 * j + 1], 32, 24)
            beats.append(beat)
    return beats


_REPORT_FIELDS = [
    (0, "start_code", 48, 16), (0, "beats", 40, 8), (0, "sequence", 32, 8), (0, "tag", 16, 16),
    (0, "status", 14, 2), (0, "detect", 13, 1),
    (1, "start", 0, 32), (1, "dwell_scale", 32, 4), (1, "crossings", 36, 14),
    (2, "peak_value", 0, 24), (2, "peak_bin", 24, 5), (2, "peak_hyp", 32, 9),
    (3, "second_value", 0, 24), (3, "second_bin", 24, 5), (3, "second_hyp", 32, 9),
    (4, "sum", 0, SUM_BITS), (4, "floor", 40, 24),
]


def parse_report(beats) -> dict:
    """Fields of a report, with ``reserved`` the OR of every bit that must be zero."""
    beats = [int(beat) for beat in beats]
    if len(beats) not in (REPORT_BEATS_SHORT, REPORT_BEATS_FULL):
        raise ValueError(f"a report has 5 or 10 beats, not {len(beats)}")
    used = [0] * len(beats)
    fields = {}
    for beat, name, low, width in _REPORT_FIELDS:
        mask = ((1 << width) - 1) << low
        fields[name] = (beats[beat] & mask) >> low
        used[beat] |= mask
    neighbor = []
    if len(beats) == REPORT_BEATS_FULL:
        for index in range(9):
            beat = 5 + index // 2
            low = 0 if index % 2 == 0 else 32
            mask = ((1 << 24) - 1) << low
            neighbor.append((beats[beat] & mask) >> low)
            used[beat] |= mask
    fields["neighbor"] = neighbor
    fields["detect"] = bool(fields["detect"])
    reserved = 0
    for beat, mask in zip(beats, used):
        reserved |= beat & ~mask & ((1 << 64) - 1)
    fields["reserved"] = reserved
    return fields
