# =============================================================================
# bba_trk_float_model.py : double-precision model of the tracking loops
# =============================================================================

import math
from dataclasses import dataclass, field
from typing import List, Optional

import numpy as np

from .bba_trk_model import (CODE_WORD_MAX, COEFF_COUNT, K1D, K1F, K1P, K2D, K2F, K2P, K3P,
                            UPDATE_DELAY, Coeff, RunCfg)

PHASE_UNIT = 2.0 ** 16
MIX_GAIN = 40.0 / 16.0
DLL_UNIT = 2.0 ** 15
WORD_UNIT = 2.0 ** 32
SEGMENT_MAX = 8192


def coefficient_values(profile) -> List[float]:
    """Float values of seven coefficients given as Coeff, (mantissa, shift) or floats."""
    values = []
    for coeff in profile:
        if isinstance(coeff, Coeff):
            values.append(coeff.value)
        elif isinstance(coeff, tuple):
            values.append(coeff[0] * 2.0 ** -coeff[1])
        else:
            values.append(float(coeff))
    if len(values) != COEFF_COUNT:
        raise ValueError("a profile holds seven coefficients")
    return values


# =============================================================================
# Discriminators
# =============================================================================
def pll_error(prompt: complex, pilot: bool) -> float:
    """Prompt phase in cycles, folded to a quarter cycle in data mode."""
    if prompt == 0:
        return 0.0
    if pilot:
        return math.atan2(prompt.imag, prompt.real) / (2.0 * math.pi)
    if prompt.real == 0:
        return 0.25 if prompt.imag > 0 else -0.25
    return math.atan(prompt.imag / prompt.real) / (2.0 * math.pi)


def fll_error(previous: complex, prompt: complex, pilot: bool) -> float:
    """Phase change between consecutive prompts in cycles."""
    return pll_error(np.conj(previous) * prompt, pilot)


def dll_error(early: complex, late: complex) -> float:
    """(|E| - |L|) / (|E| + |L|)."""
    total = abs(early) + abs(late)
    return 0.0 if total == 0 else (abs(early) - abs(late)) / total


# =============================================================================
# Loop filters and lock detectors
# =============================================================================
@dataclass
class FloatLoop:
    """Loop filters in the units of the fixed-point update, without rounding."""
    profiles: list
    pilot: bool = False
    a: float = 0.0
    v: float = 0.0
    u: float = 0.0
    ld: float = 0.0
    lp: float = 0.0
    lf: float = 0.0
    stage: int = 0
    cp: int = 0
    cd: int = 0
    cl: int = 0
    lost: bool = False
    previous: Optional[complex] = None
    previous_n: int = 0

    def __post_init__(self):
        self.profiles = [coefficient_values(profile) for profile in self.profiles]

    def update(self, early: complex, prompt: complex, late: complex, run: RunCfg,
               sample_lost: bool = False) -> dict:
        """One update from complex correlator sums: loop words and discriminators."""
        stage_used = self.stage if run.auto else run.force_stage
        k = self.profiles[run.lock_profile if stage_used else run.pull_profile]

        ep = pll_error(prompt, self.pilot)
        fll_valid = self.previous is not None and self.previous_n == run.n and not sample_lost
        ef = fll_error(self.previous, prompt, self.pilot) if fll_valid else 0.0
        ed = dll_error(early, late)

        # filters, in loop words (cycles or chips per sample times 2^32)
        e_p, e_f, e_d = ep * PHASE_UNIT, ef * PHASE_UNIT, ed * DLL_UNIT
        if run.carrier_open:
            self.a = self.v = 0.0
            carrier_loop = 0.0
        else:
            self.a += k[K3P] * e_p + k[K2F] * e_f
            self.v += self.a + k[K2P] * e_p + k[K1F] * e_f
            carrier_loop = self.v + k[K1P] * e_p
        if run.code_open:
            self.u = 0.0
            code_loop = 0.0
        else:
            self.u += k[K2D] * e_d
            code_loop = self.u + k[K1D] * e_d

        # lock detectors on the prompt in units of 2^8
        weight = 2.0 ** -run.filter_shift
        pi, pq = prompt.real / 256.0, prompt.imag / 256.0
        self.ld += (pi * pi - pq * pq - self.ld) * weight
        self.lp += (pi * pi + pq * pq - self.lp) * weight
        if fll_valid and self.lf == 0.0:
            self.lf = abs(e_f)
        elif fll_valid:
            self.lf += (abs(e_f) - self.lf) * weight
        phase_lock = self.ld * 256 > run.phase_fraction * self.lp
        freq_lock = bool(fll_valid) and self.lf < run.freq_level
        present = self.lp > run.signal_level

        # stage machine
        self.cp = min(self.cp + 1, 255) if freq_lock else 0
        self.cd = min(self.cd + 1, 255) if not (freq_lock or phase_lock) else 0
        self.cl = min(self.cl + 1, 255) if not present else 0
        self.lost = self.cl >= max(run.demote, 1)
        old_stage = self.stage
        if run.auto:
            if self.stage == 0 and self.cp >= max(run.promote, 1):
                self.stage = 1
            elif self.stage == 1 and self.cd >= max(run.demote, 1):
                self.stage = 0
            if self.stage != old_stage:
                self.cp = self.cd = 0
        else:
            self.stage = run.force_stage
            self.cp = self.cd = 0

        self.previous, self.previous_n = prompt, run.n
        return {"pll": ep, "fll": ef, "dll": ed, "fll_valid": fll_valid, "stage": self.stage,
                "phase_lock": phase_lock, "freq_lock": freq_lock, "signal_lost": self.lost,
                "carrier_loop": carrier_loop, "code_loop": code_loop}


# =============================================================================
# Channel
# =============================================================================
@dataclass
class FloatChannel:
    """One channel with float NCOs and correlators, closed through FloatLoop.

    Words are in the units of the registers (cycles or chips per sample times
    2^32, the rate word as CH_RATE), so a channel can be set up from the same
    start fields as the fixed-point model.
    """
    code: np.ndarray
    profiles: list
    run: RunCfg = field(default_factory=RunCfg)
    pilot: bool = False
    secondary: Optional[np.ndarray] = None
    chip: int = 0
    frac: int = 0
    sec_index: int = 0
    epoch: int = 0
    code_word: int = 0
    ratio: int = 0
    spacing: int = 1 << 31
    carrier: int = 0
    rate: int = 0
    if_word: int = 0

    def __post_init__(self):
        self.code = np.asarray(self.code, dtype=np.int64) & 1
        self.length = len(self.code)
        self.secondary = (np.zeros(1, dtype=np.int64) if self.secondary is None
                          else np.asarray(self.secondary, dtype=np.int64) & 1)
        self.loop = FloatLoop(self.profiles, self.pilot)
        self.base = float(self.carrier)
        self.step = self.rate / 2.0 ** 24
        self.code_phase = self.chip + self.frac / WORD_UNIT
        self.carrier_phase = 0.0
        self.periods = 0
        self.carrier_loop = 0.0
        self.code_loop = 0.0
        self.pending = None
        self.aiding = None
        self.offset = 0.0
        self.sums = np.zeros(3, dtype=complex)
        self.dumps = []

    def aid(self, time: int, carrier: int, rate: int, code: int):
        """Aiding commit applied on the first sample numbered time or later."""
        self.aiding = (time, float(carrier), rate / 2.0 ** 24, float(code))

    def carrier_word(self) -> float:
        return self.base + self.carrier_loop

    def run_samples(self, i, q, first: int) -> List[dict]:
        """Process samples numbered first onward. Returns the dumps they complete."""
        x = np.asarray(i, dtype=np.float64) + 1j * np.asarray(q, dtype=np.float64)
        numbers = first + np.arange(x.size)
        produced = []
        pos = 0
        while pos < x.size:
            if self.aiding is not None and numbers[pos] >= self.aiding[0]:
                _, self.base, self.step, self.offset = self.aiding
                self.aiding = None
            if self.pending is not None and numbers[pos] >= self.pending[0]:
                _, self.carrier_loop, self.code_loop = self.pending
                self.pending = None
            end = min(x.size, pos + self._look_ahead())
            for event in (self.aiding, self.pending):
                if event is not None:
                    end = min(end, pos + max(1, int(event[0] - numbers[pos])))
            pos += self._segment(x, numbers, pos, end, produced)
        self.dumps.extend(produced)
        return produced

    def _look_ahead(self) -> int:
        """Samples to just past the next dump at the present code rate."""
        word = self.base + self.carrier_loop
        rate = min(max(self.code_word + self.offset + self.code_loop
                       + self.ratio / 2.0 ** 24 * (word - self.if_word), 0), CODE_WORD_MAX) / WORD_UNIT
        periods = (-(self.epoch + self.periods) - 1) % self.run.n + 1
        remaining = (self.periods + periods) * self.length - self.code_phase
        if rate <= 0:
            return SEGMENT_MAX
        return int(min(SEGMENT_MAX, remaining * 1.01 / rate + 16))

    def _segment(self, x, numbers, pos: int, end: int, produced) -> int:
        m = end - pos
        j = np.arange(m, dtype=np.float64)

        # carrier and code rates of each sample
        word = self.base + j * self.step + self.carrier_loop
        aiding = self.ratio / 2.0 ** 24 * (word - self.if_word)
        code_rate = np.clip(self.code_word + self.offset + self.code_loop + aiding, 0, CODE_WORD_MAX) / WORD_UNIT

        # code phase and the first dump
        after = self.code_phase + np.cumsum(code_rate)
        periods_after = np.floor(after / self.length).astype(np.int64)
        epochs = np.flatnonzero((periods_after > np.concatenate(([self.periods], periods_after[:-1])))
                                & ((self.epoch + periods_after) % self.run.n == 0))
        dump = epochs.size > 0
        if dump:
            m = int(epochs[0]) + 1
            j, word, after, periods_after = j[:m], word[:m], after[:m], periods_after[:m]

        # replica and correlation
        before = np.concatenate(([self.code_phase], after[:-1]))
        periods_before = np.floor(before / self.length).astype(np.int64)
        secondary = self.secondary[(self.sec_index + periods_before) % len(self.secondary)]
        half = self.spacing / WORD_UNIT
        phase_before = self.carrier_phase + np.concatenate(([0.0], np.cumsum(word[:-1]))) / WORD_UNIT
        baseband = MIX_GAIN * x[pos:pos + m] * np.exp(-2j * np.pi * np.mod(phase_before, 1.0))
        for index, offset in enumerate((half, 0.0, -half)):
            chips = self.code[np.floor(before + offset).astype(np.int64) % self.length] ^ secondary
            self.sums[index] += np.sum(baseband * (1 - 2 * chips))

        # state after the last sample
        self.carrier_phase = phase_before[-1] + word[-1] / WORD_UNIT
        self.base += m * self.step
        self.code_phase = after[-1]
        self.periods = int(periods_after[-1])

        if dump:
            early, prompt, late = self.sums
            update = self.loop.update(early, prompt, late, self.run)
            sample = int(numbers[pos + m - 1])
            update.update({"sample": sample, "early": early, "prompt": prompt, "late": late,
                           "carrier_word": float(word[-1]), "carrier_phase": self.carrier_phase,
                           "code_phase": self.code_phase, "n": self.run.n})
            produced.append(update)
            self.pending = (sample + UPDATE_DELAY, update["carrier_loop"], update["code_loop"])
            self.sums = np.zeros(3, dtype=complex)
        return m


# =============================================================================
# Linear loops
# =============================================================================
def linear_response(coefficients, t: float, loop: str, updates: int = 4000,
                    sample_rate_hz: float = 16.368e6, half_spacing: float = 0.5) -> np.ndarray:
    """Impulse response of a loop with ideal discriminators, one value per update.

    ``loop`` is "pll", "fll" or "dll". The input is a unit phase, frequency or
    code impulse and the output the NCO's phase, frequency or code phase, so
    the one-sided noise bandwidth is the sum of squares over 2 t.
    """
    k = coefficient_values(coefficients)
    samples = t * sample_rate_hz
    a = v = u = 0.0
    nco = 0.0
    response = np.zeros(updates)
    for index in range(updates):
        if loop == "pll":
            error = (1.0 if index == 0 else 0.0) - nco
            a += k[K3P] * error * PHASE_UNIT
            v += a + k[K2P] * error * PHASE_UNIT
            word = v + k[K1P] * error * PHASE_UNIT
            nco += word / WORD_UNIT * samples
            response[index] = nco
        elif loop == "fll":
            # phase error change over one update is the frequency error times t
            error = (1.0 if index == 0 else 0.0) - nco
            a += k[K2F] * error * t * PHASE_UNIT
            v += a + k[K1F] * error * t * PHASE_UNIT
            nco = v / WORD_UNIT * sample_rate_hz
            response[index] = nco
        elif loop == "dll":
            error = (1.0 if index == 0 else 0.0) - nco
            e_d = error / (1.0 - half_spacing) * DLL_UNIT
            u += k[K2D] * e_d
            word = u + k[K1D] * e_d
            nco += word / WORD_UNIT * samples
            response[index] = nco
        else:
            raise ValueError("loop is pll, fll or dll")
    return response


def noise_bandwidth(coefficients, t: float, loop: str, **options) -> float:
    """One-sided noise bandwidth in Hz of the linear loop."""
    response = linear_response(coefficients, t, loop, **options)
    return float(np.sum(response ** 2) / (2.0 * t))
