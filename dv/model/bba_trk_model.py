# =============================================================================
# bba_trk_model.py : bit-exact model of the tracking channel bank
# =============================================================================

import math
from dataclasses import dataclass, field, fields
from typing import List, Optional

import numpy as np

# =============================================================================
# Formats
# =============================================================================
CHANNELS_MAX = 24
SLOT_COUNT = 32
PROFILE_COUNT = 4
COEFF_COUNT = 7

WORD_MASK = (1 << 32) - 1
FREQ_FRAC_BITS = 24
FREQ_BITS = 56
SINE_AMPLITUDE = 40
MIX_SHIFT = 4
MIX_MIN, MIX_MAX = -32, 31
ACC_MIN, ACC_MAX = -(1 << 25), (1 << 25) - 1
CODE_WORD_MAX = 1 << 30
HALF_MAX = 1 << 31

N_MAX = 20
START_LEAD = 8
UPDATE_DELAY = 128

CORDIC_STEPS = 16
CORDIC_BITS = 20
NORM_BITS = 15
DLL_MAX = 32767

ID_VALUE_BASE = (0xBBA1 << 16) | (0x10 << 8)
RECORD_START_CODE = 0xBBA7
DUMP_BEATS = 10
STOPPED_BEATS = 2
KIND_DUMP = 0
KIND_STOPPED = 1

# coefficient index of each loop term
K1P, K2P, K3P, K1F, K2F, K1D, K2D = range(COEFF_COUNT)

# channel states
IDLE, PENDING, RUNNING, STOPPING = range(4)

# status bits
STATUS_WATERMARK = 1 << 0
STATUS_CHANNEL_CHANGE = 1 << 1
STATUS_RECORD_DROPPED = 1 << 2
STATUS_SAMPLE_LOST = 1 << 3
STATUS_INTERNAL_ERROR = 1 << 4


def to_signed(value: int, width: int) -> int:
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def sat(x, low, high):
    return max(low, min(high, x))


def sat32(x):
    return sat(x, -(1 << 31), (1 << 31) - 1)


def sat64(x):
    return sat(x, -(1 << 63), (1 << 63) - 1)


def bit_length(value) -> int:
    return abs(int(value)).bit_length()


# =============================================================================
# Configuration
# =============================================================================
@dataclass
class SlotCfg:
    """Code slot: primary chips (1 means -1) and secondary code word."""
    length: int
    sec_length: int = 1
    sec_code: int = 0
    chips: np.ndarray = field(default_factory=lambda: np.zeros(0, dtype=np.uint8))

    def __post_init__(self):
        self.chips = np.asarray(self.chips, dtype=np.uint8) & 1
        if not isinstance(self.sec_code, (int, np.integer)):
            self.sec_code = sum(int(bit & 1) << index for index, bit in enumerate(self.sec_code))
        self.sec_code = int(self.sec_code) & WORD_MASK

    def cfg_word(self) -> int:
        return (self.sec_length & 0x3F) << 16 | (self.length & 0x7FF)

    def code_words(self) -> List[int]:
        """The 64 words of the slot's code store window."""
        padded = np.zeros(2048, dtype=np.int64)
        padded[:len(self.chips)] = self.chips
        return [int(sum(int(padded[32 * word + bit]) << bit for bit in range(32))) for word in range(64)]


@dataclass
class ChanCfg:
    """Start fields of one channel, with CH_CARRIER and CH_RATE signed."""
    tag: int = 0
    slot: int = 0
    pilot: int = 0
    chip: int = 0
    sec_index: int = 0
    frac: int = 0
    code_word: int = 0
    ratio: int = 0
    spacing: int = 1 << 31
    epoch: int = 0
    carrier: int = 0
    rate: int = 0
    start_time: int = 0

    def words(self) -> List[tuple]:
        """(offset in the channel block, value) of every start field."""
        return [
            (0x08, (self.pilot & 1) << 24 | (self.slot & 0x1F) << 16 | (self.tag & 0xFFFF)),
            (0x0C, (self.sec_index & 0x1F) << 16 | (self.chip & 0x7FF)),
            (0x10, self.frac & WORD_MASK),
            (0x14, self.code_word & WORD_MASK),
            (0x18, self.ratio & 0xFFFFFF),
            (0x1C, self.spacing & WORD_MASK),
            (0x20, self.epoch & WORD_MASK),
            (0x24, self.carrier & WORD_MASK),
            (0x28, self.rate & 0xFFFFFF),
            (0x2C, self.start_time & WORD_MASK),
        ]


@dataclass
class RunCfg:
    """Run-time fields of one channel, as latched at a start or dump."""
    n: int = 1
    pull_profile: int = 0
    lock_profile: int = 0
    auto: int = 1
    force_stage: int = 0
    carrier_open: int = 0
    code_open: int = 0
    filter_shift: int = 0
    phase_fraction: int = 0
    promote: int = 0
    demote: int = 0
    freq_level: int = 0
    signal_level: int = 0

    def words(self) -> List[tuple]:
        """(offset in the channel block, value) of every run-time field."""
        loop = ((self.filter_shift & 0xF) << 24 | (self.code_open & 1) << 19
                | (self.carrier_open & 1) << 18 | (self.force_stage & 1) << 17 | (self.auto & 1) << 16
                | (self.lock_profile & 3) << 12 | (self.pull_profile & 3) << 8 | (self.n & 0x1F))
        lock = (self.demote & 0xFF) << 16 | (self.promote & 0xFF) << 8 | (self.phase_fraction & 0xFF)
        return [(0x30, loop), (0x34, lock), (0x38, self.freq_level & 0xFFFF),
                (0x3C, self.signal_level & WORD_MASK)]

    @classmethod
    def from_words(cls, loop: int, lock: int, freq_level: int, signal_level: int) -> "RunCfg":
        return cls(n=loop & 0x1F, pull_profile=loop >> 8 & 3, lock_profile=loop >> 12 & 3,
                   auto=loop >> 16 & 1, force_stage=loop >> 17 & 1, carrier_open=loop >> 18 & 1,
                   code_open=loop >> 19 & 1, filter_shift=loop >> 24 & 0xF,
                   phase_fraction=lock & 0xFF, promote=lock >> 8 & 0xFF, demote=lock >> 16 & 0xFF,
                   freq_level=freq_level & 0xFFFF, signal_level=signal_level & WORD_MASK)


@dataclass
class Coeff:
    """Loop coefficient of value mantissa x 2^-shift."""
    mantissa: int = 0
    shift: int = 63

    def word(self) -> int:
        return (self.shift & 0x3F) << 16 | (self.mantissa & 0xFFFF)

    @classmethod
    def from_word(cls, word: int) -> "Coeff":
        return cls(mantissa=word & 0xFFFF, shift=word >> 16 & 0x3F)

    @property
    def value(self) -> float:
        return self.mantissa * 2.0 ** -self.shift


@dataclass
class DumpEntry:
    """What a dump hands to the loop update."""
    channel: int
    generation: int
    first: bool
    pilot: int
    sample_lost: bool
    sample: int
    epoch: int
    sec_index: int
    phase: int
    cycles: int
    frac: int
    run: RunCfg
    sums: tuple
    saturated: tuple


@dataclass
class LoopState:
    """Loop state of one channel."""
    a: int = 0
    v: int = 0
    u: int = 0
    ld: int = 0
    lp: int = 0
    lf: int = 0
    stage: int = 0
    cp: int = 0
    cd: int = 0
    cl: int = 0
    lost: bool = False
    prev_i: int = 0
    prev_q: int = 0
    prev_n: int = 0
    prev_valid: bool = False

    def clear(self):
        for item in fields(self):
            setattr(self, item.name, item.default)


# =============================================================================
# Mixer
# =============================================================================
SINE_TABLE = np.array(
    [math.floor(SINE_AMPLITUDE * math.sin(2.0 * math.pi * (k + 0.5) / 256.0) + 0.5) for k in range(64)],
    dtype=np.int64)


def _full_circle():
    k = np.arange(256)
    quadrant, index = k >> 6, k & 63
    direct, mirror = SINE_TABLE[index], SINE_TABLE[63 - index]
    sine = np.choose(quadrant, [direct, mirror, -direct, -mirror])
    cosine = np.choose(quadrant, [mirror, -direct, -mirror, direct])
    return sine, cosine


SINE_FULL, COSINE_FULL = _full_circle()


def mix(i, q, phase, number):
    """6-bit baseband (yi, yq) of 4-bit samples at carrier phase P and sample number n."""
    xi = np.asarray(i, dtype=np.int64)
    xq = np.asarray(q, dtype=np.int64)
    index = (np.asarray(phase, dtype=np.int64) & WORD_MASK) >> 24
    sine, cosine = SINE_FULL[index], COSINE_FULL[index]

    # round half up on even samples and half down on odd ones
    half = (1 << (MIX_SHIFT - 1)) - (np.asarray(number, dtype=np.int64) & 1)
    yi = np.clip((xi * cosine + xq * sine + half) >> MIX_SHIFT, MIX_MIN, MIX_MAX)
    yq = np.clip((xq * cosine - xi * sine + half) >> MIX_SHIFT, MIX_MIN, MIX_MAX)
    return yi, yq


# =============================================================================
# Discriminators
# =============================================================================
CORDIC_TABLE = [math.floor(2.0 ** CORDIC_BITS * math.atan(2.0 ** -i) / (2.0 * math.pi) + 0.5)
                for i in range(CORDIC_STEPS)]


def normalize(values):
    """Common shift of the values to 16 signed bits: (shifted values, shift)."""
    values = [int(value) for value in values]
    longest = max((bit_length(value) for value in values), default=0)
    shift = max(0, longest - NORM_BITS)
    return [value >> shift for value in values], shift


def _where(condition, when_true, when_false):
    if isinstance(condition, np.ndarray):
        return np.where(condition, when_true, when_false)
    return when_true if condition else when_false


def cordic(x, y, pilot):
    """Vectoring CORDIC: (angle in 2^-16 cycles, magnitude) of the pair (x, y).

    Takes Python integers or int64 arrays. Data mode folds the angle into a
    quarter cycle either side of zero.
    """
    if isinstance(x, np.ndarray) or isinstance(y, np.ndarray):
        x, y = np.broadcast_arrays(np.asarray(x, dtype=np.int64), np.asarray(y, dtype=np.int64))
    else:
        return _cordic_scalar(int(x), int(y), pilot)
    zero = (x == 0) & (y == 0)

    # fold the left half plane
    left = x < 0
    x = _where(left, -x, x)
    y = _where(left, -y, y)
    z = _where(left, (1 << (CORDIC_BITS - 1)) if pilot else 0, 0)

    # rotations
    for i in range(CORDIC_STEPS):
        direction = _where(y >= 0, 1, -1)
        x, y = x + direction * (y >> i), y - direction * (x >> i)
        z = z + direction * CORDIC_TABLE[i]

    # round to 16 bits
    z = z & ((1 << CORDIC_BITS) - 1)
    z = z - ((z >> (CORDIC_BITS - 1)) << CORDIC_BITS)
    angle = (z + 8) >> 4
    angle = (angle & 0xFFFF) - ((angle >> 15 & 1) << 16)
    return _where(zero, 0, angle), _where(zero, 0, x)


def _cordic_scalar(x: int, y: int, pilot):
    """cordic() of one pair, the same steps on Python integers."""
    if x == 0 and y == 0:
        return 0, 0

    # fold the left half plane
    z = 0
    if x < 0:
        x, y = -x, -y
        z = (1 << (CORDIC_BITS - 1)) if pilot else 0

    # rotations
    for i, step in enumerate(CORDIC_TABLE):
        if y >= 0:
            x, y = x + (y >> i), y - (x >> i)
            z += step
        else:
            x, y = x - (y >> i), y + (x >> i)
            z -= step

    # round to 16 bits
    z &= (1 << CORDIC_BITS) - 1
    z -= (z >> (CORDIC_BITS - 1)) << CORDIC_BITS
    angle = (z + 8) >> 4
    angle = (angle & 0xFFFF) - ((angle >> 15 & 1) << 16)
    return angle, x


def term(e: int, mantissa: int, shift: int) -> int:
    """Product of an error with a coefficient, in integrator units."""
    product = int(e) * int(mantissa)
    if shift <= 32:
        return product << (32 - shift)
    return product >> (shift - 32)


def _profile_for(profile, run: RunCfg, stage: int):
    """The seven coefficients of the update from one profile or the table of four."""
    profile = list(profile)
    if len(profile) == PROFILE_COUNT and not isinstance(profile[0], Coeff):
        profile = list(profile[run.lock_profile if stage else run.pull_profile])
    if len(profile) != COEFF_COUNT:
        raise ValueError("a profile holds seven coefficients")
    return [coeff if isinstance(coeff, Coeff) else Coeff(*coeff) for coeff in profile]


def discriminators(state: LoopState, entry: DumpEntry):
    """(ep, ef, ed, fll_valid) of a dump against the loop state before it."""
    ie, qe, ip, qp, il, ql = (int(value) for value in entry.sums)
    values = [ie, qe, ip, qp, il, ql]
    if state.prev_valid:
        values += [state.prev_i, state.prev_q]
    norm, _ = normalize(values)
    nie, nqe, nip, nqp, nil, nql = norm[:6]

    # PLL
    ep, _ = cordic(nip, nqp, entry.pilot)

    # FLL
    fll_valid = (not entry.first and state.prev_valid and state.prev_n == entry.run.n
                 and not entry.sample_lost)
    ef = 0
    if fll_valid:
        pip, pqp = norm[6], norm[7]
        dot = pip * nip + pqp * nqp
        cross = pip * nqp - pqp * nip
        shift = max(0, max(bit_length(dot), bit_length(cross)) - NORM_BITS)
        ef, _ = cordic(dot >> shift, cross >> shift, entry.pilot)

    # DLL
    _, me = cordic(nie, nqe, True)
    _, ml = cordic(nil, nql, True)
    num, den = me - ml, me + ml
    ed = 0
    if den:
        ed = min(abs(num) * (1 << 15) // den, DLL_MAX)
        ed = -ed if num < 0 else ed
    return int(ep), int(ef), int(ed), bool(fll_valid)


# =============================================================================
# Loop update
# =============================================================================
def loop_update(state: LoopState, entry: DumpEntry, profile) -> dict:
    """One loop update of a dump. Mutates the state and returns its record fields.

    ``profile`` is either the seven coefficients of the update or the table of
    the four profiles, from which the stage picks one.
    """
    run = entry.run
    if entry.first:
        state.clear()
    stage_used = state.stage if run.auto else run.force_stage
    coeffs = _profile_for(profile, run, stage_used)
    ep, ef, ed, fll_valid = discriminators(state, entry)

    def t(e, index):
        return term(e, coeffs[index].mantissa, coeffs[index].shift)

    # carrier filter
    if run.carrier_open:
        state.a = state.v = 0
        carrier_loop = 0
    else:
        state.a = sat64(state.a + t(ep, K3P) + t(ef, K2F))
        state.v = sat64(state.v + state.a + t(ep, K2P) + t(ef, K1F))
        carrier_loop = sat32((sat64(state.v + t(ep, K1P)) + (1 << 31)) >> 32)

    # code filter
    if run.code_open:
        state.u = 0
        code_loop = 0
    else:
        state.u = sat64(state.u + t(ed, K2D))
        code_loop = sat32((sat64(state.u + t(ed, K1D)) + (1 << 31)) >> 32)

    # lock detectors
    ip, qp = int(entry.sums[2]), int(entry.sums[3])
    pi = sat(ip >> 8, -32768, 32767)
    pq = sat(qp >> 8, -32768, 32767)
    k = run.filter_shift
    state.ld += (pi * pi - pq * pq - state.ld) >> k
    state.lp += (pi * pi + pq * pq - state.lp) >> k
    if fll_valid and state.lf == 0:
        state.lf = abs(ef) * 256
    elif fll_valid:
        state.lf += (abs(ef) * 256 - state.lf) >> k
    phase_lock = state.ld * 256 > run.phase_fraction * state.lp
    freq_lock = bool(fll_valid) and (state.lf >> 8) < run.freq_level
    present = state.lp > run.signal_level

    # stage machine
    promote = max(run.promote, 1)
    demote = max(run.demote, 1)
    state.cp = min(state.cp + 1, 255) if freq_lock else 0
    state.cd = min(state.cd + 1, 255) if not freq_lock and not phase_lock else 0
    state.cl = min(state.cl + 1, 255) if not present else 0
    old_stage, old_lost = state.stage, state.lost
    state.lost = state.cl >= demote
    if run.auto:
        if state.stage == 0 and state.cp >= promote:
            state.stage = 1
        elif state.stage == 1 and state.cd >= demote:
            state.stage = 0
        if state.stage != old_stage:
            state.cp = state.cd = 0
    else:
        state.stage = run.force_stage
        state.cp = state.cd = 0

    # previous prompt
    state.prev_i, state.prev_q = ip, qp
    state.prev_n = run.n
    state.prev_valid = True

    return {
        "pll": ep, "fll": ef, "dll": ed, "fll_valid": fll_valid,
        "stage": state.stage, "phase_lock": bool(phase_lock), "freq_lock": bool(freq_lock),
        "signal_lost": bool(state.lost), "lock_diff": state.ld, "lock_power": state.lp,
        "lock_freq": state.lf >> 8, "carrier_loop": carrier_loop, "code_loop": code_loop,
        "change": state.stage != old_stage or state.lost != old_lost,
    }


# =============================================================================
# Records
# =============================================================================
# (beat, field, low bit, width, signed)
DUMP_FIELDS = [
    (0, "START_CODE", 48, 16, False), (0, "BEATS", 44, 4, False), (0, "KIND", 40, 4, False),
    (0, "CHANNEL", 32, 5, False), (0, "SEQUENCE", 24, 8, False), (0, "GENERATION", 16, 8, False),
    (0, "TAG", 0, 16, False),
    (1, "DUMP_SAMPLE", 0, 32, False), (1, "EPOCH", 32, 32, False),
    (2, "IE", 0, 32, True), (2, "QE", 32, 32, True),
    (3, "IP", 0, 32, True), (3, "QP", 32, 32, True),
    (4, "IL", 0, 32, True), (4, "QL", 32, 32, True),
    (5, "PLL", 0, 16, True), (5, "FLL", 16, 16, True), (5, "DLL", 32, 16, True),
    (5, "SAT_E", 48, 1, False), (5, "SAT_P", 49, 1, False), (5, "SAT_L", 50, 1, False),
    (5, "SAMPLE_LOST", 51, 1, False), (5, "STAGE", 52, 1, False), (5, "PHASE_LOCK", 53, 1, False),
    (5, "FREQ_LOCK", 54, 1, False), (5, "SIGNAL_LOST", 55, 1, False), (5, "FLL_VALID", 56, 1, False),
    (5, "CARRIER_OPEN", 57, 1, False), (5, "CODE_OPEN", 58, 1, False), (5, "N", 59, 5, False),
    (6, "LOCK_DIFF", 0, 32, True), (6, "LOCK_POWER", 32, 32, False),
    (7, "LOCK_FREQ", 0, 16, False), (7, "DROPS", 16, 8, False), (7, "SEC_INDEX", 24, 5, False),
    (7, "CODE_LOOP", 32, 32, True),
    (8, "CARRIER_PHASE", 0, 32, False), (8, "CARRIER_CYCLES", 32, 32, False),
    (9, "CODE_FRAC", 0, 32, False), (9, "CARRIER_LOOP", 32, 32, True),
]

STOPPED_FIELDS = DUMP_FIELDS[:7] + [(1, "STOP_SAMPLE", 0, 32, False), (1, "DROPS", 32, 8, False)]


def _pack(table, values: dict, count: int) -> List[int]:
    beats = [0] * count
    for beat, name, low, width, _ in table:
        value = int(values[name])
        mask = (1 << width) - 1
        if not (-(1 << (width - 1)) <= value <= mask):
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        beats[beat] |= (value & mask) << low
    return beats


def record_from_beats(beats) -> dict:
    """Fields of a record from its beats, with every reserved bit required zero."""
    beats = [int(beat) for beat in beats]
    if len(beats) == DUMP_BEATS:
        table = DUMP_FIELDS
    elif len(beats) == STOPPED_BEATS:
        table = STOPPED_FIELDS
    else:
        raise ValueError(f"a record has 2 or 10 beats, not {len(beats)}")
    used = [0] * len(beats)
    record = {}
    for beat, name, low, width, signed in table:
        value = beats[beat] >> low & ((1 << width) - 1)
        record[name] = to_signed(value, width) if signed else value
        used[beat] |= ((1 << width) - 1) << low
    record["reserved"] = 0
    for beat, mask in zip(beats, used):
        record["reserved"] |= beat & ~mask & ((1 << 64) - 1)
    record["beats"] = beats
    return record


def dump_record(entry: DumpEntry, update: dict, sequence: int, tag: int) -> dict:
    ie, qe, ip, qp, il, ql = (int(value) for value in entry.sums)
    values = {
        "START_CODE": RECORD_START_CODE, "BEATS": DUMP_BEATS, "KIND": KIND_DUMP,
        "CHANNEL": entry.channel, "SEQUENCE": sequence & 0xFF, "GENERATION": entry.generation,
        "TAG": tag, "DUMP_SAMPLE": entry.sample, "EPOCH": entry.epoch,
        "IE": ie, "QE": qe, "IP": ip, "QP": qp, "IL": il, "QL": ql,
        "PLL": update["pll"], "FLL": update["fll"], "DLL": update["dll"],
        "SAT_E": int(entry.saturated[0]), "SAT_P": int(entry.saturated[1]),
        "SAT_L": int(entry.saturated[2]), "SAMPLE_LOST": int(entry.sample_lost),
        "STAGE": update["stage"], "PHASE_LOCK": int(update["phase_lock"]),
        "FREQ_LOCK": int(update["freq_lock"]), "SIGNAL_LOST": int(update["signal_lost"]),
        "FLL_VALID": int(update["fll_valid"]), "CARRIER_OPEN": entry.run.carrier_open,
        "CODE_OPEN": entry.run.code_open, "N": entry.run.n,
        "LOCK_DIFF": update["lock_diff"], "LOCK_POWER": update["lock_power"],
        "LOCK_FREQ": update["lock_freq"], "DROPS": 0, "SEC_INDEX": entry.sec_index,
        "CODE_LOOP": update["code_loop"], "CARRIER_PHASE": entry.phase,
        "CARRIER_CYCLES": entry.cycles, "CODE_FRAC": entry.frac,
        "CARRIER_LOOP": update["carrier_loop"], "reserved": 0,
    }
    values["beats"] = _pack(DUMP_FIELDS, values, DUMP_BEATS)
    return values


def stopped_record(channel: int, sequence: int, generation: int, tag: int, stop_sample: int) -> dict:
    values = {
        "START_CODE": RECORD_START_CODE, "BEATS": STOPPED_BEATS, "KIND": KIND_STOPPED,
        "CHANNEL": channel, "SEQUENCE": sequence & 0xFF, "GENERATION": generation, "TAG": tag,
        "STOP_SAMPLE": stop_sample & WORD_MASK, "DROPS": 0, "reserved": 0,
    }
    values["beats"] = _pack(STOPPED_FIELDS, values, STOPPED_BEATS)
    return values


# =============================================================================
# Loop profiles
# =============================================================================
SAMPLE_RATE_HZ = 16.368e6
MANTISSA_MAX = (1 << 16) - 1
SHIFT_MIN, SHIFT_MAX = 0, 63

# noise bandwidth over natural frequency, and damping constants
THIRD_ORDER_BN, THIRD_ORDER_A, THIRD_ORDER_B = 0.7845, 1.1, 2.4
SECOND_ORDER_BN, SECOND_ORDER_A = 0.53, 1.414


def loop_gains(pll_bw: float, fll_bw: float, dll_bw: float, t: float, half_spacing: float = 0.5,
               sample_rate_hz: float = SAMPLE_RATE_HZ) -> List[float]:
    """Values of the seven coefficients, before they are rounded to mantissa and shift.

    PLL and FLL errors are in 2^-16 cycles and the DLL error in 2^-15 of
    (1 - H) chips, so a coefficient carries the factor that turns an error
    into loop words (2^32 per cycle or chip per sample).
    """
    phase_scale = 2.0 ** 16 / sample_rate_hz
    code_scale = (1.0 - half_spacing) * 2.0 ** 17 / sample_rate_hz
    wp = pll_bw / THIRD_ORDER_BN
    wf = fll_bw / SECOND_ORDER_BN
    wd = dll_bw / SECOND_ORDER_BN
    return [
        THIRD_ORDER_B * wp * phase_scale,
        THIRD_ORDER_A * wp * wp * t * phase_scale,
        wp ** 3 * t * t * phase_scale,
        SECOND_ORDER_A * wf * phase_scale,
        wf * wf * t * phase_scale,
        SECOND_ORDER_A * wd * code_scale,
        wd * wd * t * code_scale,
    ]


def quantize_coefficient(value: float) -> Coeff:
    """Nearest mantissa and shift, with the shift as large as the mantissa allows."""
    if value < 0:
        raise ValueError("coefficients are not negative")
    if value == 0 or value * 2.0 ** SHIFT_MAX < 0.5:
        return Coeff(0, SHIFT_MAX)
    shift = min(SHIFT_MAX, math.floor(math.log2(MANTISSA_MAX / value)))
    mantissa = int(round(value * 2.0 ** shift))
    if mantissa > MANTISSA_MAX:
        shift -= 1
        mantissa = int(round(value * 2.0 ** shift))
    if shift < SHIFT_MIN:
        raise ValueError(f"coefficient {value} is too large for the profile format")
    return Coeff(mantissa, shift)


def profile_coefficients(pll_bw: float, fll_bw: float, dll_bw: float, t: float,
                         half_spacing: float = 0.5,
                         sample_rate_hz: float = SAMPLE_RATE_HZ) -> List[Coeff]:
    """Coefficients of a third-order PLL with second-order FLL assist and a
    second-order DLL, from noise bandwidths in Hz and the integration time t in
    seconds. A bandwidth of 0 leaves that loop's coefficients at zero."""
    gains = loop_gains(pll_bw, fll_bw, dll_bw, t, half_spacing, sample_rate_hz)
    return [quantize_coefficient(value) for value in gains]


# =============================================================================
# Register map
# =============================================================================
REG_ID = 0x0000
REG_STATUS = 0x0004
REG_IRQ_ENABLE = 0x0008
REG_SAMPLE_COUNT = 0x000C
REG_IF_WORD = 0x0010
REG_RECORD_STATUS = 0x0014
REG_WATERMARK = 0x0018
REG_CHANGE = 0x001C
REG_ACTIVE = 0x0020
REG_AID_CARRIER = 0x0030
REG_AID_RATE = 0x0034
REG_AID_CODE = 0x0038
REG_AID_TIME = 0x003C
REG_PROFILE_STAGE = 0x0040
REG_PROFILE_COMMIT = 0x005C
REG_PROFILE = 0x0080
REG_SLOT_CFG = 0x0100
REG_SLOT_SEC_CODE = 0x0104
REG_CHANNEL = 0x0800
REG_CODE = 0x2000

CHANNEL_STRIDE = 0x40
CH_COMMAND = 0x00
CH_STATUS = 0x04
CH_SETUP = 0x08
CH_CODE_START = 0x0C
CH_CODE_FRAC = 0x10
CH_CODE_WORD = 0x14
CH_RATIO = 0x18
CH_SPACING = 0x1C
CH_EPOCH = 0x20
CH_CARRIER = 0x24
CH_RATE = 0x28
CH_START_TIME = 0x2C
CH_LOOP = 0x30
CH_LOCK = 0x34
CH_FREQ_LEVEL = 0x38
CH_SIGNAL_LEVEL = 0x3C

COMMAND_START = 1 << 0
COMMAND_TIMED = 1 << 1
COMMAND_STOP = 1 << 2
COMMAND_AID = 1 << 3

# writable bits of each read-write register
GLOBAL_MASKS = {
    REG_IRQ_ENABLE: 0x1F, REG_IF_WORD: WORD_MASK, REG_WATERMARK: 0x1FF,
    REG_AID_CARRIER: WORD_MASK, REG_AID_RATE: 0xFFFFFF, REG_AID_CODE: WORD_MASK,
    REG_AID_TIME: WORD_MASK,
}
CHANNEL_MASKS = {
    CH_SETUP: 0x11FFFFF, CH_CODE_START: 0x1F07FF, CH_CODE_FRAC: WORD_MASK, CH_CODE_WORD: WORD_MASK,
    CH_RATIO: 0xFFFFFF, CH_SPACING: WORD_MASK, CH_EPOCH: WORD_MASK, CH_CARRIER: WORD_MASK,
    CH_RATE: 0xFFFFFF, CH_START_TIME: WORD_MASK, CH_LOOP: 0xF0F331F, CH_LOCK: 0xFFFFFF,
    CH_FREQ_LEVEL: 0xFFFF, CH_SIGNAL_LEVEL: WORD_MASK,
}
PROFILE_MASK = 0x3FFFFF
SLOT_CFG_MASK = 0x3F07FF
LOOP_RESET = 1 << 16 | 1
COEFF_RESET = 63 << 16


def strobe_mask(strb: int) -> int:
    return sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)


def decode(addr: int, channel_count: int = CHANNELS_MAX):
    """(kind, index, offset) of a register address, or None where it is not mapped."""
    if addr & 3 or not 0 <= addr < 1 << 14:
        return None
    if addr <= REG_ACTIVE or REG_AID_CARRIER <= addr <= REG_PROFILE_COMMIT:
        return ("global", 0, addr)
    if REG_PROFILE <= addr < REG_SLOT_CFG:
        profile, index = divmod(addr - REG_PROFILE, 32)
        return ("profile", profile, index // 4) if index < 4 * COEFF_COUNT else None
    if REG_SLOT_CFG <= addr < REG_SLOT_CFG + 8 * SLOT_COUNT:
        slot, offset = divmod(addr - REG_SLOT_CFG, 8)
        return ("slot", slot, offset)
    if REG_CHANNEL <= addr < REG_CHANNEL + CHANNEL_STRIDE * CHANNELS_MAX:
        channel, offset = divmod(addr - REG_CHANNEL, CHANNEL_STRIDE)
        return ("channel", channel, offset) if channel < channel_count else None
    if REG_CODE <= addr:
        slot, offset = divmod(addr - REG_CODE, 256)
        return ("code", slot, offset // 4)
    return None


# =============================================================================
# Channel
# =============================================================================
SEGMENT_MAX = 8192


def _wrap56(x):
    return ((x + (1 << (FREQ_BITS - 1))) & ((1 << FREQ_BITS) - 1)) - (1 << (FREQ_BITS - 1))


def _signed32(x):
    return ((x + (1 << 31)) & WORD_MASK) - (1 << 31)


def _lead(time: int, count: int) -> int:
    return to_signed(time - count, 32)


def _lead_legal(time: int, count: int) -> bool:
    """A timestamp's lead on the count lies between 8 and 2^31 - 128."""
    return START_LEAD <= (time - count) % (1 << 32) <= (1 << 31) - 128


def _accumulate(start, values: np.ndarray):
    """Saturating running sums of the rows of values: (end values, clipped per row)."""
    sums = np.cumsum(values, axis=1)
    sums += np.asarray(start, dtype=np.int64)[:, None]
    if sums.max() <= ACC_MAX and sums.min() >= ACC_MIN:
        return sums[:, -1].tolist(), [False] * len(start)
    ends, clips = [], []
    for acc, row in zip(start, values.tolist()):
        clipped = False
        for value in row:
            acc += value
            if acc > ACC_MAX:
                acc, clipped = ACC_MAX, True
            elif acc < ACC_MIN:
                acc, clipped = ACC_MIN, True
        ends.append(acc)
        clips.append(clipped)
    return ends, clips


@dataclass
class _Channel:
    index: int
    regs: dict = field(default_factory=dict)
    state: int = IDLE
    generation: int = 0
    sequence: int = 0
    first: bool = True
    start_time: int = 0
    cfg: Optional[ChanCfg] = None
    slot: Optional[SlotCfg] = None
    chips: Optional[np.ndarray] = None
    run: RunCfg = field(default_factory=RunCfg)
    loop: LoopState = field(default_factory=LoopState)
    aid: Optional[tuple] = None
    update: Optional[tuple] = None
    flags: dict = field(default_factory=lambda: {"stage": 0, "phase_lock": 0, "freq_lock": 0,
                                                 "signal_lost": 0})

    # numerically controlled oscillators
    F: int = 0
    R: int = 0
    P: int = 0
    Y: int = 0
    c: int = 0
    f: int = 0
    E: int = 0
    s: int = 0
    O: int = 0
    Wl: int = 0
    Vl: int = 0
    sums: list = field(default_factory=lambda: [0] * 6)
    saturated: list = field(default_factory=lambda: [False] * 3)
    lost: bool = False

    def __post_init__(self):
        if not self.regs:
            self.regs = {offset: 0 for offset in CHANNEL_MASKS}
            self.regs[CH_LOOP] = LOOP_RESET

    def shadow(self) -> RunCfg:
        return RunCfg.from_words(self.regs[CH_LOOP], self.regs[CH_LOCK], self.regs[CH_FREQ_LEVEL],
                                 self.regs[CH_SIGNAL_LEVEL])

    def start_cfg(self) -> ChanCfg:
        regs = self.regs
        return ChanCfg(tag=regs[CH_SETUP] & 0xFFFF, slot=regs[CH_SETUP] >> 16 & 0x1F,
                       pilot=regs[CH_SETUP] >> 24 & 1, chip=regs[CH_CODE_START] & 0x7FF,
                       sec_index=regs[CH_CODE_START] >> 16 & 0x1F, frac=regs[CH_CODE_FRAC],
                       code_word=regs[CH_CODE_WORD], ratio=regs[CH_RATIO], spacing=regs[CH_SPACING],
                       epoch=regs[CH_EPOCH], carrier=to_signed(regs[CH_CARRIER], 32),
                       rate=to_signed(regs[CH_RATE], 24), start_time=regs[CH_START_TIME])

    def begin(self):
        cfg = self.cfg
        self.state = RUNNING
        self.F = cfg.carrier << FREQ_FRAC_BITS
        self.R = cfg.rate
        self.P = self.Y = 0
        self.c, self.f, self.E, self.s = cfg.chip, cfg.frac, cfg.epoch, cfg.sec_index
        self.O = self.Wl = self.Vl = 0
        self.clear_integration()

    def clear_integration(self):
        self.sums = [0] * 6
        self.saturated = [False] * 3
        self.lost = False


# =============================================================================
# Block
# =============================================================================
class TrkModel:
    """Register-level model of the tracking channel bank."""

    def __init__(self, channel_count: int = CHANNELS_MAX):
        if not 1 <= channel_count <= CHANNELS_MAX:
            raise ValueError("1 to 24 channels")
        self.channel_count = channel_count
        self.code = np.zeros((SLOT_COUNT, 64), dtype=np.int64)
        self.reset()

    def reset(self):
        """Block reset. The code store keeps its contents."""
        self.globals = {offset: 0 for offset in GLOBAL_MASKS}
        self.status = 0
        self.change = 0
        self.profile_stage = [COEFF_RESET] * COEFF_COUNT
        self.profiles = [[COEFF_RESET] * COEFF_COUNT for _ in range(PROFILE_COUNT)]
        self.slot_cfg = [0] * SLOT_COUNT
        self.slot_sec = [0] * SLOT_COUNT
        self.channels = [_Channel(index) for index in range(self.channel_count)]
        self.count = 0
        self.processed = 0
        self.gap = False
        self._numbers, self._i, self._q, self._gaps = [], [], [], []
        self._records = []

    # -------------------------------------------------------------------------
    # Sample port
    # -------------------------------------------------------------------------
    def _take(self, number: int):
        if number & WORD_MASK != self.count:
            raise ValueError(f"sample {number & WORD_MASK} given where {self.count} is next")
        self.count = (self.count + 1) & WORD_MASK

    def port_sample(self, number: int, i: int, q: int):
        """A sample taken at the port and kept in the input FIFO."""
        self._take(number)
        if not (-8 <= i <= 7 and -8 <= q <= 7):
            raise ValueError("samples are 4-bit two's-complement values")
        self._numbers.append(number & WORD_MASK)
        self._i.append(i)
        self._q.append(q)
        self._gaps.append(self.gap)
        self.gap = False

    def port_lost(self, number: int):
        """A sample taken at the port and lost at a full input FIFO."""
        self._take(number)
        self.gap = True
        self.status |= STATUS_SAMPLE_LOST

    def port_samples(self, first: int, i, q):
        """A run of kept samples numbered from first, as NumPy arrays."""
        i = np.asarray(i, dtype=np.int64)
        q = np.asarray(q, dtype=np.int64)
        if i.shape != q.shape or i.ndim != 1:
            raise ValueError("i and q must be 1-D arrays of one length")
        if i.size == 0:
            return
        if i.min() < -8 or i.max() > 7 or q.min() < -8 or q.max() > 7:
            raise ValueError("samples are 4-bit two's-complement values")
        if first & WORD_MASK != self.count:
            raise ValueError(f"sample {first & WORD_MASK} given where {self.count} is next")
        numbers = (first + np.arange(i.size, dtype=np.int64)) & WORD_MASK
        self._numbers.extend(numbers.tolist())
        self._i.extend(i.tolist())
        self._q.extend(q.tolist())
        self._gaps.extend([self.gap] + [False] * (i.size - 1))
        self.gap = False
        self.count = (first + i.size) & WORD_MASK

    def records(self, clear: bool = False, count: Optional[int] = None) -> List[dict]:
        """Records produced by the samples given, or by those numbered below count.

        A later APB access must not have a count below the samples processed
        here, so a testbench that gives samples ahead of its APB accesses
        passes the present SAMPLE_COUNT.
        """
        self._flush(self.count if count is None else int(count) & WORD_MASK)
        records = self._records
        if clear:
            self._records = []
        return records

    # -------------------------------------------------------------------------
    # Processing
    # -------------------------------------------------------------------------
    def _flush(self, limit: int):
        """Process every buffered sample numbered below limit.

        Samples wait here until an access or a records() call needs them, so
        that a sample numbered C can be given before the access at count C.
        """
        if _lead(limit, self.count) > 0:
            raise ValueError(f"count {limit} is ahead of the samples given ({self.count})")
        if _lead(limit, self.processed) < 0:
            raise ValueError(f"count {limit} is behind samples already processed ({self.processed})")
        self.processed = limit & WORD_MASK
        if not self._numbers:
            return
        numbers = np.array(self._numbers, dtype=np.int64)
        relative = (numbers - numbers[0]) & WORD_MASK
        take = int(np.searchsorted(relative, _lead(limit, int(numbers[0])), side="left"))
        if take == 0:
            return
        batch = (numbers[:take], np.array(self._i[:take], dtype=np.int64),
                 np.array(self._q[:take], dtype=np.int64), np.array(self._gaps[:take], dtype=bool),
                 relative[:take])
        del self._numbers[:take], self._i[:take], self._q[:take], self._gaps[:take]

        produced = []
        for channel in self.channels:
            if channel.state in (PENDING, RUNNING):
                self._run(channel, batch, produced)
        produced.sort(key=lambda item: (item[0], item[1]))
        self._records.extend(record for _, _, record in produced)

    @staticmethod
    def _due_index(batch, time: int, start: int) -> int:
        numbers, relative = batch[0], batch[4]
        offset = _lead(time, int(numbers[0]))
        if offset <= 0:
            return start
        return max(start, int(np.searchsorted(relative, offset, side="left")))

    def _run(self, ch: _Channel, batch, produced):
        numbers = batch[0]
        total = len(numbers)
        pos = 0
        if ch.state == PENDING:
            pos = self._due_index(batch, ch.start_time, 0)
            if pos >= total:
                return
            ch.begin()

        while pos < total:
            number = int(numbers[pos])

            # aiding commit and loop update due on this sample
            if ch.aid is not None and _lead(number, ch.aid[0]) >= 0:
                _, carrier, rate, offset = ch.aid
                ch.F = carrier << FREQ_FRAC_BITS
                ch.R = rate
                ch.O = offset
                ch.aid = None
            if ch.update is not None and _lead(number, ch.update[0]) >= 0:
                _, ch.Wl, ch.Vl = ch.update
                ch.update = None

            end = min(total, pos + self._look_ahead(ch))
            if ch.aid is not None:
                end = min(end, self._due_index(batch, ch.aid[0], pos + 1))
            if ch.update is not None:
                end = min(end, self._due_index(batch, ch.update[0], pos + 1))
            pos += self._segment(ch, batch, pos, end, produced)

    def _look_ahead(self, ch: _Channel) -> int:
        """Samples to just past the next dump at the present code word."""
        carrier_word = _signed32((ch.F >> FREQ_FRAC_BITS) + ch.Wl)
        aiding = (ch.cfg.ratio * _signed32(carrier_word - self.if_word) + (1 << 23)) >> 24
        code_word = sat(ch.cfg.code_word + ch.O + ch.Vl + aiding, 0, CODE_WORD_MAX)
        if code_word == 0:
            return SEGMENT_MAX
        periods = (-ch.E - 1) % ch.run.n + 1
        remaining = ((periods * ch.slot.length - ch.c) << 32) - ch.f
        return int(min(SEGMENT_MAX, remaining * 1.01 / code_word + 16))

    def _segment(self, ch: _Channel, batch, pos: int, end: int, produced) -> int:
        """Samples pos to end - 1 with constant words, up to the first dump. Returns the count."""
        numbers, xi, xq, gaps, relative = batch
        cfg, slot = ch.cfg, ch.slot
        length = slot.length
        m = end - pos
        j = np.arange(m, dtype=np.int64)

        # carrier and code words
        freq = _wrap56(ch.F + j * ch.R)
        carrier_word = _signed32((freq >> FREQ_FRAC_BITS) + ch.Wl)
        difference = _signed32(carrier_word - self.if_word)
        aiding = (cfg.ratio * difference + (1 << 23)) >> 24
        code_word = np.clip(cfg.code_word + ch.O + ch.Vl + aiding, 0, CODE_WORD_MAX)

        # code phase after each sample, and the first dump
        code_after = ch.f + np.cumsum(code_word)
        chips_after = ch.c + (code_after >> 32)
        periods_after = chips_after // length
        periods_before = np.concatenate(([0], periods_after[:-1]))
        epoch = periods_after > periods_before
        dump = epoch & (((ch.E + periods_after) & WORD_MASK) % ch.run.n == 0)
        dumps = np.flatnonzero(dump)
        if dumps.size:
            m = int(dumps[0]) + 1
            carrier_word, code_word = carrier_word[:m], code_word[:m]
            code_after, chips_after, periods_before = code_after[:m], chips_after[:m], periods_before[:m]

        # replica chips
        code_before = np.concatenate(([ch.f], code_after[:-1]))
        frac = code_before & WORD_MASK
        prompt = (ch.c + (code_before >> 32)) % length + 1
        half = cfg.spacing
        early = prompt + (frac + half >= 1 << 32)
        late = prompt - (frac < half)
        chips = ch.chips
        replica = np.stack([chips[early], chips[prompt], chips[late]])
        if slot.sec_length > 1 or slot.sec_code & 1:
            replica ^= (slot.sec_code >> ((ch.s + periods_before) % slot.sec_length)) & 1
        replica = 1 - 2 * replica

        # mix and accumulate
        phase_sum = np.cumsum(carrier_word)
        phase = (ch.P + np.concatenate(([0], phase_sum[:-1]))) & WORD_MASK
        span = slice(pos, pos + m)
        yi, yq = mix(xi[span], xq[span], phase, numbers[span])
        products = np.empty((6, m), dtype=np.int64)
        np.multiply(yi, replica, out=products[0::2])
        np.multiply(yq, replica, out=products[1::2])
        ch.sums, clips = _accumulate(ch.sums, products)
        for k in range(3):
            ch.saturated[k] = ch.saturated[k] or clips[2 * k] or clips[2 * k + 1]
        ch.lost = ch.lost or bool(gaps[span].any())

        # state after the last sample
        wide = ((ch.Y << 32 | ch.P) + int(phase_sum[-1])) & ((1 << 64) - 1)
        ch.Y, ch.P = wide >> 32, wide & WORD_MASK
        ch.F = int(_wrap56(ch.F + m * ch.R))
        ch.f = int(code_after[-1]) & WORD_MASK
        ch.c = int(chips_after[-1]) % length
        periods = int(chips_after[-1]) // length
        ch.E = (ch.E + periods) & WORD_MASK
        ch.s = (ch.s + periods) % slot.sec_length

        if dumps.size:
            self._dump(ch, int(numbers[pos + m - 1]), produced, int(relative[pos + m - 1]))
        return m

    def _dump(self, ch: _Channel, sample: int, produced, order: int):
        entry = DumpEntry(channel=ch.index, generation=ch.generation, first=ch.first, pilot=ch.cfg.pilot,
                          sample_lost=ch.lost, sample=sample, epoch=ch.E, sec_index=ch.s, phase=ch.P,
                          cycles=ch.Y, frac=ch.f, run=ch.run, sums=tuple(ch.sums),
                          saturated=tuple(ch.saturated))
        update = loop_update(ch.loop, entry, self.profile_table())
        record = dump_record(entry, update, ch.sequence, ch.cfg.tag)
        produced.append((order, ch.index, record))
        ch.sequence = (ch.sequence + 1) & 0xFF
        ch.first = False
        ch.update = ((sample + UPDATE_DELAY) & WORD_MASK, update["carrier_loop"], update["code_loop"])
        for name in ch.flags:
            ch.flags[name] = int(update[name])
        if update["change"]:
            self.change |= 1 << ch.index
            self.status |= STATUS_CHANNEL_CHANGE
        ch.clear_integration()
        ch.run = ch.shadow()

    # -------------------------------------------------------------------------
    # Derived values
    # -------------------------------------------------------------------------
    @property
    def if_word(self) -> int:
        return to_signed(self.globals[REG_IF_WORD], 32)

    def profile_table(self) -> List[List[Coeff]]:
        return [[Coeff.from_word(word) for word in profile] for profile in self.profiles]

    def slot(self, index: int) -> SlotCfg:
        cfg = self.slot_cfg[index]
        length = cfg & 0x7FF
        chips = np.array([(int(self.code[index, k // 32]) >> (k % 32)) & 1 for k in range(2048)],
                         dtype=np.uint8)
        return SlotCfg(length=length, sec_length=cfg >> 16 & 0x3F, sec_code=self.slot_sec[index],
                       chips=chips[:length])

    def _programmed(self, index: int) -> bool:
        cfg = self.slot_cfg[index]
        return 127 <= (cfg & 0x7FF) <= 2046 and 1 <= (cfg >> 16 & 0x3F) <= 32

    def _slot_in_use(self, index: int) -> bool:
        return any(ch.state != IDLE and (ch.regs[CH_SETUP] >> 16 & 0x1F) == index for ch in self.channels)

    def active(self) -> int:
        return sum(1 << ch.index for ch in self.channels if ch.state != IDLE)

    def _count(self, count) -> int:
        count = self.count if count is None else int(count) & WORD_MASK
        self._flush(count)
        return count

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------
    def apb_write(self, addr: int, data: int, strb: int = 0xF, count: Optional[int] = None) -> bool:
        """One APB write in an access phase at sample count C. True when refused."""
        count = self._count(count)
        data &= WORD_MASK
        mask = strobe_mask(strb)
        where = decode(addr, self.channel_count)
        if where is None:
            return True
        kind, index, offset = where

        if kind == "global":
            return self._write_global(offset, data, mask, count)
        if kind == "profile":
            return False
        if kind == "slot":
            if self._slot_in_use(index):
                return True
            if offset == 0:
                self.slot_cfg[index] = (self.slot_cfg[index] & ~mask | data & mask) & SLOT_CFG_MASK
            else:
                self.slot_sec[index] = self.slot_sec[index] & ~mask | data & mask
            return False
        if kind == "code":
            if self._slot_in_use(index):
                return True
            self.code[index, offset] = int(self.code[index, offset]) & ~mask | data & mask
            return False
        return self._write_channel(self.channels[index], offset, data, mask, count)

    def _write_global(self, offset: int, data: int, mask: int, count: int) -> bool:
        if offset == REG_STATUS:
            self.status &= ~(data & mask)
        elif offset == REG_CHANGE:
            self.change &= ~(data & mask)
        elif offset == REG_IF_WORD and self.active():
            return True
        elif offset in GLOBAL_MASKS:
            self.globals[offset] = (self.globals[offset] & ~mask | data & mask) & GLOBAL_MASKS[offset]
        elif REG_PROFILE_STAGE <= offset < REG_PROFILE_COMMIT:
            index = (offset - REG_PROFILE_STAGE) // 4
            self.profile_stage[index] = (self.profile_stage[index] & ~mask | data & mask) & PROFILE_MASK
        elif offset == REG_PROFILE_COMMIT:
            self.profiles[data & 3] = list(self.profile_stage)
        return False

    def _write_channel(self, ch: _Channel, offset: int, data: int, mask: int, count: int) -> bool:
        if offset == CH_COMMAND:
            return self._command(ch, data, count)
        if offset == CH_STATUS:
            return False
        value = (ch.regs[offset] & ~mask | data & mask) & CHANNEL_MASKS[offset]
        if CH_SETUP <= offset <= CH_START_TIME and ch.state != IDLE:
            return True
        if offset == CH_LOOP and not 1 <= (value & 0x1F) <= N_MAX:
            return True
        ch.regs[offset] = value
        return False

    def _command(self, ch: _Channel, data: int, count: int) -> bool:
        actions = [bit for bit in (COMMAND_START, COMMAND_STOP, COMMAND_AID) if data & bit]
        if len(actions) != 1:
            return True
        if actions[0] == COMMAND_START:
            return self._start(ch, bool(data & COMMAND_TIMED), count)
        if actions[0] == COMMAND_STOP:
            return self._stop(ch, count)
        return self._aid(ch, count)

    def _start(self, ch: _Channel, timed: bool, count: int) -> bool:
        cfg = ch.start_cfg()
        if ch.state != IDLE or not self._programmed(cfg.slot):
            return True
        slot = self.slot(cfg.slot)
        if cfg.chip >= slot.length or cfg.sec_index >= slot.sec_length or cfg.spacing > HALF_MAX:
            return True
        time = cfg.start_time if timed else (count + START_LEAD) & WORD_MASK
        if timed and not _lead_legal(time, count):
            return True

        ch.cfg, ch.slot = cfg, slot
        # chips -1 to L, so that early and late index without a modulo
        ch.chips = np.concatenate((slot.chips[-1:], slot.chips, slot.chips[:1])).astype(np.int64)
        ch.start_time = time
        ch.generation = (ch.generation + 1) & 0xFF
        ch.sequence = 0
        ch.first = True
        ch.run = ch.shadow()
        ch.aid = ch.update = None
        ch.state = PENDING
        return False

    def _stop(self, ch: _Channel, count: int) -> bool:
        if ch.state not in (PENDING, RUNNING):
            return True

        # The channel goes straight to IDLE here, since every sample below C
        # is already processed. The block stays STOPPING until its STOPPED
        # record is written, so a restart must wait for that record.
        self._records.append(stopped_record(ch.index, ch.sequence, ch.generation, ch.cfg.tag, count))
        ch.sequence = (ch.sequence + 1) & 0xFF
        ch.aid = ch.update = None
        ch.state = IDLE
        return False

    def _aid(self, ch: _Channel, count: int) -> bool:
        time = self.globals[REG_AID_TIME]
        if ch.state not in (PENDING, RUNNING) or not _lead_legal(time, count):
            return True
        ch.aid = (time, to_signed(self.globals[REG_AID_CARRIER], 32),
                  to_signed(self.globals[REG_AID_RATE], 24), to_signed(self.globals[REG_AID_CODE], 32))
        return False

    def apb_read(self, addr: int, count: Optional[int] = None):
        """(value, error) of one APB read. The value is None where it depends on stream timing."""
        count = self._count(count)
        where = decode(addr, self.channel_count)
        if where is None:
            return 0, True
        kind, index, offset = where

        if kind == "profile":
            return self.profiles[index][offset], False
        if kind == "slot":
            return (self.slot_cfg[index] if offset == 0 else self.slot_sec[index]), False
        if kind == "code":
            return int(self.code[index, offset]), False
        if kind == "channel":
            ch = self.channels[index]
            if offset == CH_COMMAND:
                return 0, False
            if offset == CH_STATUS:
                flags = ch.flags
                value = (ch.generation << 8 | flags["signal_lost"] << 5 | flags["freq_lock"] << 4
                         | flags["phase_lock"] << 3 | flags["stage"] << 2 | ch.state)
                return value, False
            return ch.regs[offset], False

        if offset == REG_ID:
            return ID_VALUE_BASE | self.channel_count, False
        if offset in (REG_STATUS, REG_RECORD_STATUS):
            return None, False
        if offset == REG_SAMPLE_COUNT:
            return count, False
        if offset == REG_CHANGE:
            return self.change, False
        if offset == REG_ACTIVE:
            return self.active(), False
        if offset in GLOBAL_MASKS:
            return self.globals[offset], False
        if REG_PROFILE_STAGE <= offset < REG_PROFILE_COMMIT:
            return self.profile_stage[(offset - REG_PROFILE_STAGE) // 4], False
        return 0, False
