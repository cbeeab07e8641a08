# =============================================================================
# bba_trk_stimulus.py : tracking test codes, signals and register words
# =============================================================================

import math
from dataclasses import dataclass, field
from typing import List, Optional, Sequence

import numpy as np

from .bba_trk_model import ChanCfg

SAMPLE_RATE_HZ = 16.368e6
CHIP_RATE_HZ = 2.046e6
IF_HZ = 4.092e6
GPS_L1_RATIO = 1.023e6 / 1575.42e6


# =============================================================================
# Codes
# =============================================================================
def random_code(length: int, seed: int) -> np.ndarray:
    """Random primary code of 127 to 511 chips, one bit per chip (1 means -1)."""
    if not 127 <= length <= 511:
        raise ValueError("test codes have 127 to 511 chips")
    rng = np.random.default_rng([0x7C0DE, length, seed])
    return rng.integers(0, 2, size=length).astype(np.uint8)


def random_secondary(length: int, seed: int) -> np.ndarray:
    """Random secondary code of 1 to 32 chips, with a transition when it can have one."""
    if not 1 <= length <= 32:
        raise ValueError("secondary codes have 1 to 32 chips")
    rng = np.random.default_rng([0x75EC, length, seed])
    bits = rng.integers(0, 2, size=length).astype(np.uint8)
    if length > 1 and np.all(bits == bits[0]):
        bits[-1] ^= 1
    return bits


def bits_to_word(bits) -> int:
    return sum(int(bit & 1) << index for index, bit in enumerate(bits))


# =============================================================================
# Register words
# =============================================================================
def carrier_word(hz: float, sample_rate_hz: float = SAMPLE_RATE_HZ) -> int:
    """Signed carrier or IF word, cycles per sample times 2^32."""
    return int(round(hz / sample_rate_hz * 2.0 ** 32))


def rate_word(hz_per_s: float, sample_rate_hz: float = SAMPLE_RATE_HZ) -> int:
    """Signed carrier rate word, added once per sample to the word times 2^24."""
    return int(round(hz_per_s / sample_rate_hz ** 2 * 2.0 ** 56))


def code_word(chips_per_s: float, sample_rate_hz: float = SAMPLE_RATE_HZ) -> int:
    """Code base word, chips per sample times 2^32."""
    return int(round(chips_per_s / sample_rate_hz * 2.0 ** 32))


def ratio_word(ratio: float) -> int:
    return int(round(ratio * 2.0 ** 24))


def spacing_word(half_chips: float) -> int:
    return int(round(half_chips * 2.0 ** 32))


def code_start(code_phase_chips: float, code_length: int):
    """(CHIP, FRAC) of a code phase in chips."""
    wrapped = code_phase_chips % code_length
    chip = int(math.floor(wrapped))
    frac = int(round((wrapped - chip) * 2.0 ** 32))
    if frac == 1 << 32:
        chip, frac = (chip + 1) % code_length, 0
    return chip, frac


# =============================================================================
# Signals
# =============================================================================
@dataclass
class Step:
    """A change at one sample: carrier phase (cycles), Doppler (Hz) or Doppler rate (Hz/s)."""
    sample: int
    phase: float = 0.0
    doppler: float = 0.0
    rate: float = 0.0


@dataclass
class Signal:
    """One code-modulated carrier in noise, with its true phases."""
    code: np.ndarray
    first: int = 0
    cn0_dbhz: Optional[float] = 45.0
    amplitude: float = 3.0
    noise_sigma: float = 2.0
    code_phase: float = 0.0
    chip_rate_hz: float = CHIP_RATE_HZ
    if_hz: float = IF_HZ
    doppler_hz: float = 0.0
    doppler_rate_hz_s: float = 0.0
    ratio: float = GPS_L1_RATIO
    carrier_phase: float = 0.0
    steps: List[Step] = field(default_factory=list)
    data_bits: Optional[Sequence[int]] = None
    bit_periods: int = 20
    secondary: Optional[Sequence[int]] = None
    sample_rate_hz: float = SAMPLE_RATE_HZ
    seed: int = 0

    def __post_init__(self):
        self.code = np.asarray(self.code, dtype=np.uint8) & 1
        self.steps = sorted(self.steps, key=lambda step: step.sample)
        if self.cn0_dbhz is not None:
            # C/N0 = A^2 / (2 sigma^2 / fs) for a complex tone in complex noise
            self.amplitude = math.sqrt(2.0 * self.noise_sigma ** 2 * 10.0 ** (self.cn0_dbhz / 10.0)
                                       / self.sample_rate_hz)

    # -------------------------------------------------------------------------
    # True phases
    # -------------------------------------------------------------------------
    def _dynamics(self, numbers):
        """(Doppler phase in cycles, phase steps in cycles, Doppler in Hz) at sample numbers."""
        t_samples = np.asarray(numbers, dtype=np.float64) - self.first
        dt = 1.0 / self.sample_rate_hz
        doppler_phase = np.zeros(t_samples.shape)
        steps_phase = np.zeros(t_samples.shape)
        doppler = np.zeros(t_samples.shape)

        # piecewise constant rate, integrated exactly between steps
        start, f0, r0, p0, s0 = 0.0, self.doppler_hz, self.doppler_rate_hz_s, 0.0, self.carrier_phase
        boundaries = [step.sample - self.first for step in self.steps] + [math.inf]
        for index, end in enumerate(boundaries):
            inside = (t_samples >= start) & (t_samples < end)
            tau = (t_samples[inside] - start) * dt
            doppler_phase[inside] = p0 + f0 * tau + 0.5 * r0 * tau * tau
            steps_phase[inside] = s0
            doppler[inside] = f0 + r0 * tau
            if end == math.inf:
                break
            span = (end - start) * dt
            p0 += f0 * span + 0.5 * r0 * span * span
            f0 += r0 * span
            step = self.steps[index]
            f0 += step.doppler
            r0 += step.rate
            s0 += step.phase
            start = end
        return doppler_phase, steps_phase, doppler

    def true_carrier_phase(self, numbers):
        """Carrier phase in cycles at the given sample numbers, the IF included."""
        doppler_phase, steps_phase, _ = self._dynamics(numbers)
        t_samples = np.asarray(numbers, dtype=np.float64) - self.first
        return self.if_hz * t_samples / self.sample_rate_hz + doppler_phase + steps_phase

    def true_doppler(self, numbers):
        return self._dynamics(numbers)[2]

    def true_code_phase(self, numbers):
        """Code phase in chips, not wrapped, at the given sample numbers."""
        doppler_phase, _, _ = self._dynamics(numbers)
        t_samples = np.asarray(numbers, dtype=np.float64) - self.first
        return (self.code_phase + self.chip_rate_hz * t_samples / self.sample_rate_hz
                + self.ratio * doppler_phase)

    # -------------------------------------------------------------------------
    # Samples
    # -------------------------------------------------------------------------
    def complex_samples(self, count: int, offset: int = 0) -> np.ndarray:
        """Unquantized samples first + offset onward, noise included."""
        numbers = self.first + offset + np.arange(count)
        code_phase = self.true_code_phase(numbers)
        chip_count = np.floor(code_phase).astype(np.int64)
        length = len(self.code)
        chips = self.code[chip_count % length].astype(np.int64)
        period = chip_count // length
        if self.secondary is not None:
            secondary = np.asarray(self.secondary, dtype=np.int64) & 1
            chips ^= secondary[period % len(secondary)]
        if self.data_bits is not None:
            bits = np.asarray(self.data_bits, dtype=np.int64) & 1
            chips ^= bits[(period // self.bit_periods) % len(bits)]
        phase = self.true_carrier_phase(numbers)
        signal = self.amplitude * (1 - 2 * chips) * np.exp(2j * np.pi * np.mod(phase, 1.0))
        if self.noise_sigma > 0:
            rng = np.random.default_rng([0x5161, self.seed, offset])
            signal = signal + self.noise_sigma * (rng.standard_normal(count)
                                                  + 1j * rng.standard_normal(count))
        return signal

    def samples(self, count: int, offset: int = 0):
        """4-bit two's-complement (i, q) of samples first + offset onward."""
        signal = self.complex_samples(count, offset)
        i = np.clip(np.floor(signal.real + 0.5), -8, 7).astype(np.int64)
        q = np.clip(np.floor(signal.imag + 0.5), -8, 7).astype(np.int64)
        return i, q


def chan_cfg(signal: Signal, start: int, code_error_chips: float = 0.0, doppler_error_hz: float = 0.0,
             **fields) -> ChanCfg:
    """Start fields that hand the signal over at sample start, with chosen errors."""
    length = len(signal.code)
    chip, frac = code_start(signal.true_code_phase([start])[0] + code_error_chips, length)
    doppler = signal.true_doppler([start])[0]
    values = dict(chip=chip, frac=frac, code_word=code_word(signal.chip_rate_hz),
                  ratio=ratio_word(signal.ratio),
                  carrier=carrier_word(signal.if_hz + doppler + doppler_error_hz, signal.sample_rate_hz),
                  rate=rate_word(signal.doppler_rate_hz_s, signal.sample_rate_hz), start_time=start)
    values.update(fields)
    return ChanCfg(**values)
