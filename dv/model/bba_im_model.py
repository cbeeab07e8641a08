# =============================================================================
# bba_im_model.py : bit-exact model of the interference-mitigation front end
# =============================================================================
"""Bit-exact transaction-level model of ``bba_im_top``.

Cycle 0 is R0. Calls come in nondecreasing cycle order, with ``sample()``
before ``apb()`` in one cycle, and a new ``ImModel`` stands for a reset.

Introspection:

``records``  one ``Record`` per accepted sample, in order, once its output
             cycle is before the advanced cycle (fields on ``Record``)
``windows``  one dict per ended window: ``index``, ``published``, ``cycle``
             (output cycle of its last sample) and ``snapshot`` (register
             name to the value a publish writes, given for a missed window
             too)
``lost``     samples lost at the ingress since reset

A value that leaves a width stated for it raises ``ModelError``.
"""

from collections import deque

# =============================================================================
# Schedule
# =============================================================================
SWEEP_CYCLES = 24
FIFO_DEPTH = 4
DELAY_SWEEPS = 16
LATENCY_CYCLES = 416
LOCKOUT_CYCLES = 576
LIFETIME_CYCLES = 512
STAGE_COUNT = 4
LOST_MAX = 24

INPUT_MIN, INPUT_MAX = -2048, 2047
OUTPUT_MAX = 7

# =============================================================================
# Widths
# =============================================================================
POWER_BITS = 24
FLOOR_BITS = 40
STAGE_BITS = 18
ACC_BITS = 24
ZERO_BITS = 24
ZERO_FRAC = 22
SEED_SHIFT = 8
SHRINK_SHIFT = 16
AVG_BITS = 52
ACC_AVG_BITS = 64
AVG_FRAC = 16
WARM_MAX = 4 << 16
UNIT_CIRCLE = 1 << (2 * ZERO_FRAC)
IN_POWER_SUM_BITS = 48
RQ_POWER_SUM_BITS = 64
COUNT_BITS = 32
WORD = (1 << 32) - 1

# =============================================================================
# Register map
# =============================================================================
ID = 0x000
STATUS = 0x004
IRQ_STATUS = 0x008
IRQ_ENABLE = 0x00C
COMMIT = 0x010
SAMPLE_COUNT = 0x014
MISSED_COUNT = 0x018
BLANK_CTRL = 0x040
BLANK_THRESHOLD = 0x044
BLANK_ABSOLUTE = 0x048
BLANK_POST = 0x04C
AGC_CTRL = 0x050
AGC_TARGET = 0x054
GAIN = 0x058
GAIN_MIN = 0x05C
GAIN_MAX = 0x060
MON_CTRL = 0x064
RESTART = 0x068
NOTCH_BASE = 0x080
NOTCH_STRIDE = 0x010
MON_INDEX = 0x100
MON_IN_POWER_LO = 0x104
MON_IN_POWER_HI = 0x108
MON_RQ_POWER_LO = 0x10C
MON_RQ_POWER_HI = 0x110
MON_OUT_POWER = 0x114
MON_BLANKED = 0x118
MON_PULSES = 0x11C
MON_SUSPENSIONS = 0x120
MON_IN_CLIPS = 0x124
MON_OUT_CLIPS = 0x128
MON_LOST = 0x12C
MON_FLOOR = 0x130
MON_GAIN = 0x134
MON_STAGE_BASE = 0x140
MON_STAGE_STRIDE = 0x020


def notch_ctrl(k):
    return NOTCH_BASE + NOTCH_STRIDE * k


def notch_ratio(k):
    return NOTCH_BASE + NOTCH_STRIDE * k + 4


def notch_zero(k):
    return NOTCH_BASE + NOTCH_STRIDE * k + 8


def mon_zero_i(k):
    return MON_STAGE_BASE + MON_STAGE_STRIDE * k


def mon_zero_q(k):
    return MON_STAGE_BASE + MON_STAGE_STRIDE * k + 4


def mon_stage(k):
    return MON_STAGE_BASE + MON_STAGE_STRIDE * k + 8


def mon_avg_x(k):
    return MON_STAGE_BASE + MON_STAGE_STRIDE * k + 12


def mon_avg_y(k):
    return MON_STAGE_BASE + MON_STAGE_STRIDE * k + 16


ID_VALUE = (0xBBA2 << 16) | 0x10

# status and interrupt bits
STATUS_BANK = 1 << 0
STATUS_LOCKOUT = 1 << 1
STATUS_SUSPENDED = 1 << 2
STATUS_AGC_LIMIT = 1 << 3
STATUS_ENGAGED_SHIFT = 4

IRQ_WINDOW = 1 << 0
IRQ_MISSED = 1 << 1
IRQ_LOST = 1 << 2
IRQ_SUSPENSION = 1 << 3
IRQ_CHANGE_SHIFT = 4
IRQ_AGC_LIMIT = 1 << 8
IRQ_ALL = 0x1FF

RESTART_AGC = 1 << 4
COMMIT_GO = 1

MODE_OFF, MODE_ON, MODE_AUTO = 0, 1, 2

# staging registers: reset value and writable bits
STAGING = {
    BLANK_CTRL:      (0x020C0A00, 0x0F1F1F03),
    BLANK_THRESHOLD: (0x00000800, 0x0000FFFF),
    BLANK_ABSOLUTE:  (0x00000000, 0x00FFFFFF),
    BLANK_POST:      (0x00000020, 0x000003FF),
    AGC_CTRL:        (0x04050A01, 0x070F1F01),
    AGC_TARGET:      (0x00003753, 0x0000FFFF),
    GAIN:            (0x000F8000, 0x001FFFFF),
    GAIN_MIN:        (0x001F8000, 0x001FFFFF),
    GAIN_MAX:        (0x00098000, 0x001FFFFF),
    MON_CTRL:        (0x00000010, 0x0000001F),
    RESTART:         (0x00000000, 0x0000001F),
}
for _k in range(STAGE_COUNT):
    STAGING[notch_ctrl(_k)] = (0x00080660, 0x001F0FF3)
    STAGING[notch_ratio(_k)] = (0x01400180, 0xFFFFFFFF)
    STAGING[notch_zero(_k)] = (0x00000000, 0xFFFFFFFF)

# read-only snapshot registers, by offset
MONITOR_NAMES = {
    MON_INDEX: "MON_INDEX",
    MON_IN_POWER_LO: "MON_IN_POWER_LO",
    MON_IN_POWER_HI: "MON_IN_POWER_HI",
    MON_RQ_POWER_LO: "MON_RQ_POWER_LO",
    MON_RQ_POWER_HI: "MON_RQ_POWER_HI",
    MON_OUT_POWER: "MON_OUT_POWER",
    MON_BLANKED: "MON_BLANKED",
    MON_PULSES: "MON_PULSES",
    MON_SUSPENSIONS: "MON_SUSPENSIONS",
    MON_IN_CLIPS: "MON_IN_CLIPS",
    MON_OUT_CLIPS: "MON_OUT_CLIPS",
    MON_LOST: "MON_LOST",
    MON_FLOOR: "MON_FLOOR",
    MON_GAIN: "MON_GAIN",
}
for _k in range(STAGE_COUNT):
    MONITOR_NAMES[mon_zero_i(_k)] = f"MON_ZERO_I[{_k}]"
    MONITOR_NAMES[mon_zero_q(_k)] = f"MON_ZERO_Q[{_k}]"
    MONITOR_NAMES[mon_stage(_k)] = f"MON_STAGE[{_k}]"
    MONITOR_NAMES[mon_avg_x(_k)] = f"MON_AVG_X[{_k}]"
    MONITOR_NAMES[mon_avg_y(_k)] = f"MON_AVG_Y[{_k}]"
MONITOR_OFFSETS = {name: offset for offset, name in MONITOR_NAMES.items()}

READ_ONLY = {ID, STATUS, SAMPLE_COUNT, MISSED_COUNT} | set(MONITOR_NAMES)
MAPPED = READ_ONLY | {IRQ_STATUS, IRQ_ENABLE, COMMIT} | set(STAGING)


class ModelError(AssertionError):
    """A value left the width that the specification gives it."""


def strobe_mask(strobe):
    return sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def gain_above(first, second):
    """True when gain (M, G) ``first`` is worth more than ``second``."""
    return first[0] << second[1] > second[0] << first[1]


def _signed_limits(width):
    return -(1 << (width - 1)), (1 << (width - 1)) - 1


STAGE_MIN, STAGE_MAX = _signed_limits(STAGE_BITS)
ACC_MIN, ACC_MAX = _signed_limits(ACC_BITS)
ZERO_MIN, ZERO_MAX = _signed_limits(ZERO_BITS)


def range_error(offset, value):
    """True when a merged staging value has a field outside its range."""
    if offset == BLANK_CTRL:
        return not (4 <= field(value, 8, 5) <= 16 and 8 <= field(value, 16, 5) <= 16)
    if offset == BLANK_THRESHOLD:
        return field(value, 0, 16) < 0x0400
    if offset == AGC_CTRL:
        return not (6 <= field(value, 8, 5) <= 16 and 2 <= field(value, 16, 4) <= 10
                    and field(value, 24, 3) != 0)
    if offset in (GAIN, GAIN_MIN, GAIN_MAX):
        return not value >> 15 & 1
    if offset == MON_CTRL:
        return not 10 <= field(value, 0, 5) <= 24
    if NOTCH_BASE <= offset < NOTCH_BASE + NOTCH_STRIDE * STAGE_COUNT:
        register = offset % NOTCH_STRIDE
        if register == 0:
            return (field(value, 0, 2) == 3 or not 2 <= field(value, 4, 4) <= 8
                    or field(value, 8, 4) == 0 or not 4 <= field(value, 16, 5) <= 16)
        if register == 4:
            return field(value, 0, 16) < 0x0100 or field(value, 16, 16) < 0x0100
        real, imag = to_signed(value, 16), to_signed(value >> 16, 16)
        return real * real + imag * imag > 1 << 28
    return False


# =============================================================================
# Settings of one bank
# =============================================================================
class StageSettings:
    __slots__ = ("mode", "width", "step", "average", "engage", "release", "zero_r", "zero_i")

    def __init__(self, ctrl, ratio, zero):
        self.mode = field(ctrl, 0, 2)
        self.width = field(ctrl, 4, 4)
        self.step = field(ctrl, 8, 4)
        self.average = field(ctrl, 16, 5)
        self.engage = field(ratio, 0, 16)
        self.release = field(ratio, 16, 16)
        self.zero_r = to_signed(zero, 16) << SEED_SHIFT
        self.zero_i = to_signed(zero >> 16, 16) << SEED_SHIFT


class Bank:
    """Settings copied from the staging registers by a commit."""
    __slots__ = ("enable", "absolute", "floor_shift", "run_limit", "pre", "post", "factor",
                 "level", "agc_auto", "agc_window", "agc_step", "agc_level", "target", "gain",
                 "gain_min", "gain_max", "mon_window", "stages")

    def __init__(self, regs):
        ctrl = regs[BLANK_CTRL]
        self.enable = bool(ctrl & 1)
        self.absolute = bool(ctrl >> 1 & 1)
        self.floor_shift = field(ctrl, 8, 5)
        self.run_limit = field(ctrl, 16, 5)
        self.pre = field(ctrl, 24, 4)
        self.post = field(regs[BLANK_POST], 0, 10)
        self.factor = field(regs[BLANK_THRESHOLD], 0, 16)
        self.level = field(regs[BLANK_ABSOLUTE], 0, 24)

        agc = regs[AGC_CTRL]
        self.agc_auto = bool(agc & 1)
        self.agc_window = field(agc, 8, 5)
        self.agc_step = field(agc, 16, 4)
        self.agc_level = field(agc, 24, 3)
        self.target = field(regs[AGC_TARGET], 0, 16)
        self.gain = (field(regs[GAIN], 0, 16), field(regs[GAIN], 16, 5))
        self.gain_min = (field(regs[GAIN_MIN], 0, 16), field(regs[GAIN_MIN], 16, 5))
        self.gain_max = (field(regs[GAIN_MAX], 0, 16), field(regs[GAIN_MAX], 16, 5))

        self.mon_window = field(regs[MON_CTRL], 0, 5)
        self.stages = [StageSettings(regs[notch_ctrl(k)], regs[notch_ratio(k)], regs[notch_zero(k)])
                       for k in range(STAGE_COUNT)]


# =============================================================================
# Sample record and stage state
# =============================================================================
class Record:
    """One accepted sample.

    Tags: ``arrival``, ``sweep`` (S), ``output`` (O = S + 416), ``bank``,
    ``i``, ``q``, ``restart`` (stage bits 3:0, AGC bit 4), ``lost_count``,
    ``in_clips``, ``window_last``.
    Blanker: ``power``, ``exceeded``, ``blank_entry``, ``marked``, ``blank``,
    ``suspended`` (handled in a suspension), ``suspension_start``,
    ``pulse_start``, ``floor`` (16 fractional bits, after the sample).
    Notch: ``stage_out`` (four (re, im) stage outputs), ``zero`` (four (zr, zi)
    after the sample, 22 fractional bits), ``engaged`` (four bools after it),
    ``change`` (mask of stages that engaged or released).
    Requantizer: ``v`` (re, im), ``out`` (i, q), ``out_clips``, ``gain``
    ((M, G) after the sample), ``agc_limit``, ``agc_limit_event``.
    """
    __slots__ = ("arrival", "sweep", "output", "bank", "settings", "i", "q", "restart",
                 "lost_count", "in_clips", "window_last", "power", "exceeded", "blank_entry",
                 "marked", "markable", "blank", "suspended", "suspension_start", "pulse_start",
                 "floor", "stage_out", "zero", "engaged", "change", "v", "out", "out_clips",
                 "gain", "agc_limit", "agc_limit_event")

    def __init__(self, arrival, bank, settings, i, q, restart, lost_count, window_last):
        self.arrival = arrival
        self.sweep = None
        self.output = None
        self.bank = bank
        self.settings = settings
        self.i = i
        self.q = q
        self.restart = restart
        self.lost_count = lost_count
        self.in_clips = (i in (INPUT_MIN, INPUT_MAX)) + (q in (INPUT_MIN, INPUT_MAX))
        self.window_last = window_last
        self.marked = False
        self.markable = True
        self.suspended = False
        self.suspension_start = False

    def __repr__(self):
        return (f"Record(arrival={self.arrival}, sweep={self.sweep}, output={self.output}, "
                f"bank={self.bank}, blank={getattr(self, 'blank', None)}, "
                f"out={getattr(self, 'out', None)})")


class Stage:
    """State of one notch stage."""
    __slots__ = ("zr", "zi", "ar", "ai", "ax", "ay", "aa", "warm", "engaged")

    def __init__(self):
        self.initial(0, 0)

    def initial(self, zr, zi):
        self.zr = zr
        self.zi = zi
        self.ar = 0
        self.ai = 0
        self.ax = 0
        self.ay = 0
        self.aa = 0
        self.warm = 0
        self.engaged = False


def _check(value, low, high, name):
    if not low <= value <= high:
        raise ModelError(f"{name} = {value} outside {low}..{high}")


# =============================================================================
# Notch stage
# =============================================================================
class Filtered:
    """Values of steps 1 to 3 of a stage that its steps 4 to 9 read."""
    __slots__ = ("xr", "xi", "ar", "ai", "yr", "yi", "engaged")

    def __init__(self, xr, xi, ar, ai, yr, yi, engaged):
        self.xr, self.xi, self.ar, self.ai, self.yr, self.yi = xr, xi, ar, ai, yr, yi
        self.engaged = engaged


def stage_filter(stage, cfg, xr, xi, blank):
    """Steps 1 to 3 of a stage in ON or AUTO; returns (output re, output im, filtered),
    with filtered None for a blanked sample, which ends there."""
    zr, zi, apr, api = stage.zr, stage.zi, stage.ar, stage.ai
    half = 1 << (ZERO_FRAC - 1)
    pr = (zr * apr - zi * api + half) >> ZERO_FRAC
    pi = (zr * api + zi * apr + half) >> ZERO_FRAC

    # blanked: hold on the prediction
    if blank:
        if not (ACC_MIN <= pr <= ACC_MAX and ACC_MIN <= pi <= ACC_MAX):
            raise ModelError(f"held a = ({pr}, {pi}) leaves signed {ACC_BITS} bits")
        stage.ar, stage.ai = pr, pi
        return 0, 0, None

    # filter
    b = cfg.width
    half = 1 << (b - 1)
    dr, di = (pr + half) >> b, (pi + half) >> b
    ar, ai = xr + pr - dr, xi + pi - di
    yr, yi = xr - dr, xi - di
    if not (ACC_MIN <= ar <= ACC_MAX and ACC_MIN <= ai <= ACC_MAX):
        raise ModelError(f"a = ({ar}, {ai}) leaves signed {ACC_BITS} bits")
    if not (STAGE_MIN <= yr <= STAGE_MAX and STAGE_MIN <= yi <= STAGE_MAX):
        raise ModelError(f"y = ({yr}, {yi}) leaves signed {STAGE_BITS} bits")
    filtered = Filtered(xr, xi, ar, ai, yr, yi, stage.engaged)
    if cfg.mode == MODE_ON or stage.engaged:
        return yr, yi, filtered
    return xr, xi, filtered


def stage_adapt(stage, cfg, filtered, vr, vi):
    """Steps 4 to 9 of a stage with the bank output v; returns the change."""
    zr, zi, apr, api = stage.zr, stage.zi, stage.ar, stage.ai
    xr, xi, ar, ai, yr, yi = filtered.xr, filtered.xi, filtered.ar, filtered.ai, filtered.yr, filtered.yi

    # adaptation, on the bank output once engaged
    ur, ui = (vr, vi) if filtered.engaged else (yr, yi)
    if not (STAGE_MIN <= ur <= STAGE_MAX and STAGE_MIN <= ui <= STAGE_MAX):
        raise ModelError(f"u = ({ur}, {ui}) leaves signed {STAGE_BITS} bits")
    gr = ur * apr + ui * api
    gi = ui * apr - ur * api
    level = stage.aa >> AVG_FRAC
    e = level.bit_length() - 1 if level else 0
    s = cfg.step + e - ZERO_FRAC
    if s > 0:
        rounding = 1 << (s - 1)
        gr = (gr + rounding) >> s
        gi = (gi + rounding) >> s
    zcr = min(max(zr + gr, ZERO_MIN), ZERO_MAX)
    zci = min(max(zi + gi, ZERO_MIN), ZERO_MAX)
    if zcr * zcr + zci * zci <= UNIT_CIRCLE:
        stage.zr, stage.zi = zcr, zci
    else:
        stage.zr = zr - (zr >> SHRINK_SHIFT)
        stage.zi = zi - (zi >> SHRINK_SHIFT)

    # power averages
    t = cfg.average
    ax = stage.ax + ((((xr * xr + xi * xi) << AVG_FRAC) - stage.ax) >> t)
    ay = stage.ay + ((((yr * yr + yi * yi) << AVG_FRAC) - stage.ay) >> t)
    aa = stage.aa + ((((ar * ar + ai * ai) << AVG_FRAC) - stage.aa) >> t)
    if ax >> AVG_BITS or ay >> AVG_BITS or aa >> ACC_AVG_BITS or min(ax, ay, aa) < 0:
        raise ModelError(f"stage averages ({ax}, {ay}, {aa}) leave their widths")
    stage.ax, stage.ay, stage.aa = ax, ay, aa

    # engagement
    engaged = stage.engaged
    warm = stage.warm + 1
    if warm > WARM_MAX:
        warm = WARM_MAX
    stage.warm = warm
    if warm >= 4 << t:
        if not engaged:
            stage.engaged = (ax << 8) > cfg.engage * ay
        else:
            stage.engaged = not (ax << 8) < cfg.release * ay

    stage.ar, stage.ai = ar, ai
    return stage.engaged != engaged


def stage_step(stage, cfg, xr, xi, blank):
    """One sample through a stage in ON or AUTO that is the bank's only
    stage, so that its output is the bank output; returns (out re, out im, change)."""
    outr, outi, filtered = stage_filter(stage, cfg, xr, xi, blank)
    if filtered is None:
        return outr, outi, False
    return outr, outi, stage_adapt(stage, cfg, filtered, outr, outi)


# =============================================================================
# Requantizer
# =============================================================================
def requantize(v, mantissa, shift):
    """One part: returns (output part, clipped)."""
    r = v * mantissa
    if shift:
        half = 1 << (shift - 1)
        q = (r + half) >> shift if r >= 0 else -((-r + half) >> shift)
    else:
        q = r
    if q > OUTPUT_MAX:
        return OUTPUT_MAX, True
    if q < -OUTPUT_MAX:
        return -OUTPUT_MAX, True
    return q, False


def agc_step(gain, down, k):
    """Gain after one up or down step of 2^-k, before the limits."""
    mantissa, shift = gain
    if down:
        mantissa -= mantissa >> k
        if mantissa < 1 << 15:
            if shift == 31:
                return 0x8000, 31
            return mantissa << 1, shift + 1
        return mantissa, shift
    mantissa += mantissa >> k
    if mantissa >= 1 << 16:
        if shift == 0:
            return 0xFFFF, 0
        return mantissa >> 1, shift - 1
    return mantissa, shift


# =============================================================================
# Block
# =============================================================================
class ImModel:
    def __init__(self):
        self.outputs = []
        self.irq_changes = []
        self.records = []
        self.windows = []
        self.lost = 0

        # registers and banks
        self._staging = {offset: reset for offset, (reset, _) in STAGING.items()}
        reset_bank = Bank(self._staging)
        self._banks = [reset_bank, Bank(self._staging)]
        self._current = 0
        self._last_commit = None
        self._pending_restart = 0
        self._irq_status = 0
        self._irq_enable = 0
        self._irq_level = False
        self._count = 0
        self._missed = 0
        self._live = 0
        self._snapshot = {name: 0 for name in MONITOR_OFFSETS}

        # ingress
        self._fifo = deque()
        self._last_sweep = -SWEEP_CYCLES
        self._lost_since = 0
        self._window_count = 0

        # blanker
        self._floor = 0
        self._suspended = False
        self._suspension_count = 0
        self._run = 0
        self._post_end = None
        self._delay = deque()
        self._last_blank = False

        # notch stages and AGC
        self._stages = [Stage() for _ in range(STAGE_COUNT)]
        self._gain = reset_bank.gain
        self._agc_samples = 0
        self._agc_levels = 0
        self._agc_limit = False

        # monitor sums: in, rq, out powers, blanked, pulses, suspensions,
        # in clips, out clips, lost
        self._sums = [0] * 9
        self._window_index = 0

        # port calls of the current cycle, applied at its end
        self._now = 0
        self._arrival_cycle = None
        self._arrival_lost = False
        self._apb_cycle = None
        self._pending_write = None

    # -------------------------------------------------------------------------
    # Port calls
    # -------------------------------------------------------------------------
    def sample(self, cycle, i, q):
        cycle, i, q = int(cycle), int(i), int(q)
        _check(i, INPUT_MIN, INPUT_MAX, "input I")
        _check(q, INPUT_MIN, INPUT_MAX, "input Q")
        if self._arrival_cycle is not None and cycle <= self._arrival_cycle:
            raise ValueError(f"second sample at or before cycle {self._arrival_cycle}")
        if self._apb_cycle is not None and cycle <= self._apb_cycle:
            raise ValueError(f"sample at cycle {cycle} after an APB transfer of that cycle")
        self._run_to(cycle)
        self._take(cycle)
        self._arrival_cycle = cycle

        # lost when four wait at the start of the cycle
        if len(self._fifo) >= FIFO_DEPTH:
            self._arrival_lost = True
            self.lost += 1
            self._lost_since += 1
            return

        bank = self._banks[self._current]
        self._window_count += 1
        window_last = self._window_count >= 1 << bank.mon_window
        if window_last:
            self._window_count = 0
        if self._lost_since > LOST_MAX:
            raise ModelError(f"lost count {self._lost_since} above {LOST_MAX}")
        record = Record(cycle, self._current, bank, i, q, self._pending_restart,
                        self._lost_since, window_last)
        self._pending_restart = 0
        self._lost_since = 0
        self._fifo.append(record)

    def apb(self, cycle, write, addr, data=0, strobe=0xF):
        cycle, addr, data, strobe = int(cycle), int(addr), int(data), int(strobe)
        if self._apb_cycle is not None and cycle <= self._apb_cycle:
            raise ValueError(f"second APB transfer at or before cycle {self._apb_cycle}")
        _check(addr, 0, 0x3FF, "paddr")
        _check(data, 0, WORD, "pwdata")
        _check(strobe, 0, 0xF, "pstrb")
        self._run_to(cycle)
        self._apb_cycle = cycle

        if addr & 3 or addr not in MAPPED:
            return 0, True
        if not write:
            return self._read(addr, cycle), False

        mask = strobe_mask(strobe)
        if not mask:
            return 0, False
        if addr in READ_ONLY:
            return 0, True
        if addr == IRQ_STATUS:
            self._pending_write = (IRQ_STATUS, data & mask & IRQ_ALL)
        elif addr == IRQ_ENABLE:
            merged = (self._irq_enable & ~mask | data & mask) & IRQ_ALL
            self._pending_write = (IRQ_ENABLE, merged)
        elif addr == COMMIT:
            if data & mask & COMMIT_GO:
                if self._lockout(cycle):
                    return 0, True
                self._pending_write = (COMMIT, cycle)
        else:
            merged = (self._staging[addr] & ~mask | data & mask) & STAGING[addr][1]
            if range_error(addr, merged):
                return 0, True
            self._pending_write = (addr, merged)
        return 0, False

    def advance(self, cycle):
        self._run_to(int(cycle))

    # -------------------------------------------------------------------------
    # Registers
    # -------------------------------------------------------------------------
    def _lockout(self, cycle):
        return self._last_commit is not None and cycle - self._last_commit < LOCKOUT_CYCLES

    def _read(self, addr, cycle):
        if addr == ID:
            return ID_VALUE
        if addr == STATUS:
            return self._current | (STATUS_LOCKOUT if self._lockout(cycle) else 0) | self._live
        if addr == IRQ_STATUS:
            return self._irq_status
        if addr == IRQ_ENABLE:
            return self._irq_enable
        if addr == COMMIT:
            return 0
        if addr == SAMPLE_COUNT:
            return self._count
        if addr == MISSED_COUNT:
            return self._missed
        if addr in STAGING:
            return self._staging[addr]
        return self._snapshot[MONITOR_NAMES[addr]]

    def _commit(self):
        old = self._banks[self._current]
        new = Bank(self._staging)
        restart = self._staging[RESTART]
        for k in range(STAGE_COUNT):
            if old.stages[k].mode == MODE_OFF and new.stages[k].mode != MODE_OFF:
                restart |= 1 << k
        if new.agc_auto and not old.agc_auto:
            restart |= RESTART_AGC
        self._current ^= 1
        self._banks[self._current] = new
        self._pending_restart |= restart
        self._staging[RESTART] = 0

    def _end_of_cycle(self, sets):
        """Port effects of the current cycle, after its output sample."""
        if self._pending_write is not None:
            target, value = self._pending_write
            self._pending_write = None
            if target == IRQ_STATUS:
                self._irq_status &= ~(value & ~sets)
            elif target == IRQ_ENABLE:
                self._irq_enable = value
            elif target == COMMIT:
                self._last_commit = value
                self._commit()
            else:
                self._staging[target] = value
        if self._arrival_cycle == self._now:
            self._count = (self._count + 1) & WORD
            if self._arrival_lost:
                self._irq_status |= IRQ_LOST
                self._arrival_lost = False

    def _irq_update(self, cycle):
        level = bool(self._irq_status & self._irq_enable)
        if level != self._irq_level:
            self._irq_level = level
            self.irq_changes.append((cycle + 1, level))

    # -------------------------------------------------------------------------
    # Event loop
    # -------------------------------------------------------------------------
    def _run_to(self, cycle):
        now = self._now
        if cycle < now:
            raise ValueError(f"cycle {cycle} before the model's cycle {now}")
        if cycle == now:
            return
        self._take(cycle)
        delay = self._delay
        sets = 0
        if delay and delay[0].output == now:
            sets = self._finish(delay.popleft())
        self._end_of_cycle(sets)
        self._irq_update(now)
        while delay and delay[0].output < cycle:
            record = delay.popleft()
            self._finish(record)
            self._irq_update(record.output)
        self._now = cycle

    def _take(self, limit):
        """Sweeps starting at or before ``limit`` take their samples."""
        fifo = self._fifo
        while fifo:
            record = fifo[0]
            sweep = (record.arrival // SWEEP_CYCLES + 1) * SWEEP_CYCLES
            if sweep <= self._last_sweep:
                sweep = self._last_sweep + SWEEP_CYCLES
            if sweep > limit:
                return
            fifo.popleft()
            self._last_sweep = sweep
            record.sweep = sweep
            record.output = sweep + LATENCY_CYCLES
            if record.output - record.arrival > LIFETIME_CYCLES:
                raise ModelError(f"sample at {record.arrival} leaves at {record.output}")
            self._enter(record)
            self._delay.append(record)

    # -------------------------------------------------------------------------
    # Blanker entry
    # -------------------------------------------------------------------------
    def _enter(self, record):
        bank = record.settings
        power = record.i * record.i + record.q * record.q
        record.power = power
        floor = self._floor
        if bank.absolute:
            exceeded = power > bank.level
        else:
            exceeded = power << 24 > floor * bank.factor
        record.exceeded = exceeded
        blank = False
        update = True
        f = bank.floor_shift

        if self._suspended:
            if self._suspension_count >= 4 << f and not exceeded:
                self._suspended = False
                self._run = 0
            else:
                record.suspended = True
                record.markable = False
                record.suspension_start = self._suspension_count == 0
                self._suspension_count += 1
        else:
            sweep = record.sweep // SWEEP_CYCLES
            if bank.enable:
                post_end = self._post_end
                blank = exceeded or (post_end is not None and sweep <= post_end)
                if exceeded:
                    self._post_end = sweep + bank.post
                    first = sweep - bank.pre
                    for earlier in reversed(self._delay):
                        if earlier.sweep // SWEEP_CYCLES < first:
                            break
                        if earlier.markable:
                            earlier.marked = True
            if blank:
                update = False
                self._run += 1
                if self._run >= 1 << bank.run_limit:
                    self._run = 0
                    self._post_end = None
                    self._suspended = True
                    self._suspension_count = 0
            else:
                self._run = 0

        if update:
            floor += ((power << 16) - floor) >> f
            if not 0 <= floor < 1 << FLOOR_BITS:
                raise ModelError(f"floor {floor} leaves unsigned {FLOOR_BITS} bits")
            self._floor = floor
        record.blank_entry = blank
        record.floor = floor

    # -------------------------------------------------------------------------
    # Delay line exit, notch stages, requantizer and monitor
    # -------------------------------------------------------------------------
    def _finish(self, record):
        """Processes a sample in its output cycle; returns the IRQ bits set."""
        bank = record.settings
        if self._banks[record.bank] is not bank:
            raise ModelError(f"bank {record.bank} replaced while sample at {record.arrival} inside")
        blank = record.blank_entry or record.marked
        record.blank = blank
        record.pulse_start = blank and not self._last_blank
        self._last_blank = blank

        # notch stages: every filter first, since the adaptation reads the
        # bank output
        restart = record.restart
        xr, xi = (0, 0) if blank else (record.i, record.q)
        stage_out = []
        filtered = []
        for k in range(STAGE_COUNT):
            stage = self._stages[k]
            cfg = bank.stages[k]
            if restart >> k & 1:
                stage.initial(cfg.zero_r, cfg.zero_i)
            values = None
            if cfg.mode == MODE_OFF:
                stage.initial(cfg.zero_r, cfg.zero_i)
            else:
                xr, xi, values = stage_filter(stage, cfg, xr, xi, blank)
            filtered.append(values)
            stage_out.append((xr, xi))
        change_mask = 0
        for k in range(STAGE_COUNT):
            if filtered[k] is not None and stage_adapt(self._stages[k], bank.stages[k], filtered[k], xr, xi):
                change_mask |= 1 << k
        record.stage_out = tuple(stage_out)
        record.zero = tuple((stage.zr, stage.zi) for stage in self._stages)
        record.engaged = tuple(stage.engaged for stage in self._stages)
        record.change = change_mask
        record.v = (xr, xi)

        # requantizer
        if restart & RESTART_AGC:
            self._gain = bank.gain
            self._agc_samples = 0
            self._agc_levels = 0
            self._agc_limit = False
        gain = self._gain if bank.agc_auto else bank.gain
        out_i, clip_i = requantize(xr, gain[0], gain[1])
        out_q, clip_q = requantize(xi, gain[0], gain[1])
        out_clips = clip_i + clip_q
        record.out = (out_i, out_q)
        record.out_clips = out_clips

        # AGC
        limit_event = False
        if not bank.agc_auto:
            self._gain = bank.gain
            self._agc_samples = 0
            self._agc_levels = 0
            self._agc_limit = False
        elif not blank:
            level = bank.agc_level
            self._agc_levels += (abs(out_i) >= level) + (abs(out_q) >= level)
            self._agc_samples += 1
            window = bank.agc_window
            if self._agc_samples >= 1 << window:
                count = self._agc_levels << 16
                target = bank.target << (window + 1)
                new = self._gain
                if count != target:
                    new = agc_step(new, count > target, bank.agc_step)
                limited = False
                if gain_above(new, bank.gain_max):
                    new = bank.gain_max
                    limited = True
                if gain_above(bank.gain_min, new):
                    new = bank.gain_min
                    limited = True
                self._gain = new
                self._agc_limit = limited
                limit_event = limited
                self._agc_samples = 0
                self._agc_levels = 0
        record.gain = self._gain
        record.agc_limit = self._agc_limit
        record.agc_limit_event = limit_event

        # monitor sums
        sums = self._sums
        sums[0] += record.power
        if not blank:
            sums[1] += xr * xr + xi * xi
        sums[2] += out_i * out_i + out_q * out_q
        sums[3] += blank
        sums[4] += record.pulse_start
        sums[5] += record.suspension_start
        sums[6] += record.in_clips
        sums[7] += out_clips
        sums[8] += record.lost_count

        # events of the output cycle
        sets = change_mask << IRQ_CHANGE_SHIFT
        if record.suspension_start:
            sets |= IRQ_SUSPENSION
        if limit_event:
            sets |= IRQ_AGC_LIMIT
        if record.window_last:
            sets |= self._end_window(record)
        self._irq_status |= sets

        # live status
        engaged = 0
        for k in range(STAGE_COUNT):
            if bank.stages[k].mode != MODE_OFF and self._stages[k].engaged:
                engaged |= 1 << k
        self._live = ((STATUS_SUSPENDED if record.suspended else 0)
                      | (STATUS_AGC_LIMIT if self._agc_limit else 0)
                      | engaged << STATUS_ENGAGED_SHIFT)

        self.outputs.append((record.output, out_i, out_q))
        self.records.append(record)
        return sets

    def _end_window(self, record):
        sums = self._sums
        if sums[0] >> IN_POWER_SUM_BITS or sums[1] >> RQ_POWER_SUM_BITS:
            raise ModelError("power sum leaves its width")
        if any(value >> COUNT_BITS for value in sums[2:]):
            raise ModelError(f"window count leaves {COUNT_BITS} bits: {sums}")
        snapshot = {
            "MON_INDEX": self._window_index,
            "MON_IN_POWER_LO": sums[0] & WORD,
            "MON_IN_POWER_HI": sums[0] >> 32,
            "MON_RQ_POWER_LO": sums[1] & WORD,
            "MON_RQ_POWER_HI": sums[1] >> 32,
            "MON_OUT_POWER": sums[2],
            "MON_BLANKED": sums[3],
            "MON_PULSES": sums[4],
            "MON_SUSPENSIONS": sums[5],
            "MON_IN_CLIPS": sums[6],
            "MON_OUT_CLIPS": sums[7],
            "MON_LOST": sums[8],
            "MON_FLOOR": record.floor >> 16,
            "MON_GAIN": self._gain[0] | self._gain[1] << 16,
        }
        for k, stage in enumerate(self._stages):
            snapshot[f"MON_ZERO_I[{k}]"] = stage.zr & WORD
            snapshot[f"MON_ZERO_Q[{k}]"] = stage.zi & WORD
            snapshot[f"MON_STAGE[{k}]"] = record.settings.stages[k].mode | stage.engaged << 4
            snapshot[f"MON_AVG_X[{k}]"] = min(stage.ax >> AVG_FRAC, WORD)
            snapshot[f"MON_AVG_Y[{k}]"] = min(stage.ay >> AVG_FRAC, WORD)

        published = not self._irq_status & IRQ_WINDOW
        if published:
            self._snapshot = snapshot
            sets = IRQ_WINDOW
        else:
            self._missed = (self._missed + 1) & WORD
            sets = IRQ_MISSED
        self.windows.append({"index": self._window_index, "published": published,
                             "cycle": record.output, "snapshot": snapshot})
        self._window_index = (self._window_index + 1) & WORD
        self._sums = [0] * 9
        return sets
