# =============================================================================
# bba_im_float_model.py : float model of the pulse blanker and notch stages
# =============================================================================
"""Double-precision model of the front end's blanker and notch stages.

The equations are those of the bit-exact model with no rounding and no
width. Samples are taken as one per sweep with no gap, so the pre- and
post-blanking windows count samples. The step normalization keeps the
power of two of the fixed-point design unless ``exact_step`` is set.
"""

import math
from dataclasses import dataclass
from typing import List, Optional

import numpy as np

MODE_OFF, MODE_ON, MODE_AUTO = 0, 1, 2
DELAY_SAMPLES = 16
SHRINK_SHIFT = 16
ZERO_FRAC = 22


# =============================================================================
# Settings
# =============================================================================
@dataclass
class BlankerSettings:
    enable: bool = True
    absolute: bool = False
    floor_shift: int = 10
    run_limit: int = 12
    pre: int = 2
    post: int = 32
    factor: float = 8.0
    level: float = 0.0


@dataclass
class StageSettings:
    mode: int = MODE_OFF
    width: int = 6
    step: int = 6
    average: int = 8
    engage: float = 1.5
    release: float = 1.25
    zero: complex = 0j


# =============================================================================
# Pulse blanker
# =============================================================================
@dataclass
class BlankerResult:
    blank: np.ndarray
    exceeded: np.ndarray
    suspended: np.ndarray
    floor: np.ndarray


def blanker(i, q, cfg: BlankerSettings) -> BlankerResult:
    """Blank flags of a gapless stream, with the floor after each sample."""
    power = np.asarray(i, dtype=float) ** 2 + np.asarray(q, dtype=float) ** 2
    count = len(power)
    blank = np.zeros(count, dtype=bool)
    exceeded = np.zeros(count, dtype=bool)
    suspended = np.zeros(count, dtype=bool)
    markable = np.ones(count, dtype=bool)
    floors = np.zeros(count)

    floor = 0.0
    state_suspended = False
    suspension_count = 0
    run = 0
    post_end = None
    alpha = 2.0 ** -cfg.floor_shift
    for n in range(count):
        p = power[n]
        exceed = p > cfg.level if cfg.absolute else p > floor * cfg.factor
        exceeded[n] = exceed
        entry = False
        if state_suspended:
            if suspension_count >= 4 << cfg.floor_shift and not exceed:
                state_suspended = False
                run = 0
            else:
                suspended[n] = True
                markable[n] = False
                suspension_count += 1
        else:
            if cfg.enable:
                entry = exceed or (post_end is not None and n <= post_end)
                if exceed:
                    post_end = n + cfg.post
                    first = max(n - cfg.pre, 0)
                    blank[first:n] |= markable[first:n]
            if entry:
                run += 1
                if run >= 1 << cfg.run_limit:
                    run = 0
                    post_end = None
                    state_suspended = True
                    suspension_count = 0
            else:
                run = 0
        if not entry:
            floor += (p - floor) * alpha
        blank[n] |= entry
        floors[n] = floor
    return BlankerResult(blank, exceeded, suspended, floors)


# =============================================================================
# Notch stages
# =============================================================================
class Stage:
    def __init__(self, cfg: StageSettings, exact_step: bool = False, shrink_shift: int = SHRINK_SHIFT):
        self.cfg = cfg
        self.exact_step = exact_step
        self.shrink = 1.0 - 2.0 ** -shrink_shift
        self.adapt = True
        self.initial()

    def initial(self):
        self.z = complex(self.cfg.zero)
        self.a_last = 0j
        self.ax = 0.0
        self.ay = 0.0
        self.aa = 0.0
        self.warm = 0
        self.engaged = False

    def filter(self, x: complex, blank: bool = False):
        """Steps 1 to 3; returns the output and the values that update() reads,
        None for a blanked sample or a stage in OFF."""
        cfg = self.cfg
        if cfg.mode == MODE_OFF:
            self.initial()
            return (0j if blank else x), None

        p = self.z * self.a_last
        if blank:
            self.a_last = p
            return 0j, None

        beta = 1.0 - 2.0 ** -cfg.width
        a = x + beta * p
        y = x - (1.0 - beta) * p
        out = y if cfg.mode == MODE_ON or self.engaged else x
        return out, (x, a, y, self.engaged)

    def update(self, filtered, v: complex):
        """Steps 4 to 9 with the bank output v."""
        cfg = self.cfg
        x, a, y, engaged = filtered

        # adaptation, on the bank output once engaged
        u = v if engaged else y
        g = u * self.a_last.conjugate()
        if self.exact_step:
            mu = 2.0 ** -cfg.step / self.aa if self.aa > 0 else 2.0 ** -ZERO_FRAC
        else:
            level = math.floor(self.aa)
            e = level.bit_length() - 1 if level else 0
            mu = 2.0 ** -max(cfg.step + e, ZERO_FRAC)
        if self.adapt:
            zc = self.z + mu * g
            self.z = zc if abs(zc) <= 1.0 else self.z * self.shrink

        # averages and engagement
        alpha = 2.0 ** -cfg.average
        self.ax += (abs(x) ** 2 - self.ax) * alpha
        self.ay += (abs(y) ** 2 - self.ay) * alpha
        self.aa += (abs(a) ** 2 - self.aa) * alpha
        self.warm = min(self.warm + 1, 4 << 16)
        if self.warm >= 4 << cfg.average:
            if not engaged:
                self.engaged = self.ax > cfg.engage * self.ay
            else:
                self.engaged = not self.ax < cfg.release * self.ay
        self.a_last = a

    def step(self, x: complex, blank: bool = False) -> complex:
        """One sample through a stage that is the bank's only stage."""
        out, filtered = self.filter(x, blank)
        if filtered is not None:
            self.update(filtered, out)
        return out


def cascade(x, settings: List[StageSettings], blank=None, exact_step: bool = False,
            shrink_shift: int = SHRINK_SHIFT):
    """Runs the stages over x; returns the outputs of every stage and the zeros."""
    stages = [Stage(cfg, exact_step, shrink_shift) for cfg in settings]
    count = len(x)
    outputs = np.zeros((len(stages), count), dtype=complex)
    zeros = np.zeros((len(stages), count), dtype=complex)
    flags = np.zeros(count, dtype=bool) if blank is None else np.asarray(blank, dtype=bool)
    for n in range(count):
        value = complex(x[n])
        filtered = []
        for k, stage in enumerate(stages):
            value, values = stage.filter(value, bool(flags[n]))
            filtered.append(values)
            outputs[k, n] = value
        for k, stage in enumerate(stages):
            if filtered[k] is not None:
                stage.update(filtered[k], value)
            zeros[k, n] = stage.z
    return outputs, zeros


# =============================================================================
# Helpers
# =============================================================================
def notch_response(zero: complex, width: int, frequency):
    """H at ``frequency`` in cycles per sample for zero z and beta = 1 - 2^-b."""
    beta = 1.0 - 2.0 ** -width
    rotation = np.exp(-2j * np.pi * np.asarray(frequency, dtype=float))
    return (1.0 - zero * rotation) / (1.0 - beta * zero * rotation)


def tone_power(signal, frequency: float, start: int = 0) -> float:
    """Power of the tone at ``frequency`` (cycles per sample) in a signal."""
    values = np.asarray(signal, dtype=complex)[start:]
    n = np.arange(start, start + len(values))
    return float(abs(np.mean(values * np.exp(-2j * np.pi * frequency * n))) ** 2)


def tone(count: int, frequency: float, amplitude: float, phase: float = 0.0):
    n = np.arange(count)
    return amplitude * np.exp(1j * (2 * np.pi * frequency * n + phase))


def quantize_input(signal, rng: Optional[np.random.Generator] = None, sigma: float = 0.0):
    """Adds complex Gaussian noise of ``sigma`` per part and rounds to 12 bits."""
    values = np.asarray(signal, dtype=complex)
    if rng is not None and sigma > 0:
        values = values + sigma * (rng.standard_normal(len(values)) + 1j * rng.standard_normal(len(values)))
    i = np.clip(np.round(values.real), -2048, 2047).astype(np.int64)
    q = np.clip(np.round(values.imag), -2048, 2047).astype(np.int64)
    return i, q
