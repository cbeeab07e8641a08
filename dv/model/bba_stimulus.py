# =============================================================================
# bba_stimulus.py : test codes, samples and register words
# =============================================================================

import math
from typing import Optional

import numpy as np
from scipy import stats

from .bba_model import Job, SlotConfig, position_from_half_chips

SAMPLE_RATE_HZ = 16.368e6
CHIP_RATE_HZ = 2.046e6


# =============================================================================
# Codes
# =============================================================================
def random_code(length: int, seed: int) -> np.ndarray:
    """Random primary code of 127 to 511 chips, one bit per chip (1 means -1)."""
    if not 127 <= length <= 511:
        raise ValueError("test codes have 127 to 511 chips")
    rng = np.random.default_rng([0xC0DE, length, seed])
    return rng.integers(0, 2, size=length, dtype=np.int64)


def random_secondary(length: int, seed: int) -> np.ndarray:
    """Random secondary code of 1 to 32 chips, with at least one transition."""
    if not 1 <= length <= 32:
        raise ValueError("secondary codes have 1 to 32 chips")
    rng = np.random.default_rng([0x5EC, length, seed])
    bits = rng.integers(0, 2, size=length, dtype=np.int64)
    if length > 1 and np.all(bits == bits[0]):
        bits[-1] ^= 1
    return bits


def bits_to_word(bits) -> int:
    return sum(int(bit & 1) << index for index, bit in enumerate(bits))


def replica_words(code) -> list:
    """The 64 REPLICA words of a slot, chip 32 w + i in bit i of word w."""
    padded = np.zeros(2048, dtype=np.int64)
    padded[:len(code)] = np.asarray(code) & 1
    return [bits_to_word(padded[32 * word:32 * word + 32]) for word in range(64)]


# =============================================================================
# Samples
# =============================================================================
def make_samples(n: int, code, code_length: int, chip_rate_hz: float = CHIP_RATE_HZ,
                 sample_rate_hz: float = SAMPLE_RATE_HZ, code_phase_chips: float = 0.0,
                 doppler_hz: float = 0.0, amplitude: float = 2.0, noise_sigma: float = 1.0,
                 secondary=None, S: Optional[int] = None, seed: int = 0,
                 carrier_phase_rad: float = 0.0, doppler_rate_hz_s: float = 0.0,
                 quantize: bool = True):
    """Complex samples of one code signal in Gaussian noise.

    Sample j carries chip floor(tau_j) of the code, with tau_j =
    code_phase_chips + j chip_rate_hz / sample_rate_hz, and the carrier
    amplitude exp(j (2 pi (f j / fs + rate j^2 / 2 fs^2) + carrier_phase_rad)).
    With a secondary code, chip floor(tau_j) // S of it multiplies the signal,
    so tau counts chips from the start of a secondary period.

    Sample 0 is meant to be the first sample of a job. Hypothesis n of a job
    whose window start is 2 tau_0 + n half-chips then sees the signal aligned,
    so position_from_half_chips(round(2 * code_phase_chips) + n, ...) gives the
    window fields that place the true phase at hypothesis n.

    Noise has standard deviation noise_sigma per component. With quantize the
    values are rounded and clipped to 4-bit two's complement (-8 to 7) and
    returned as int64, otherwise as float64.
    """
    rng = np.random.default_rng(seed)
    j = np.arange(n, dtype=np.float64)
    tau = code_phase_chips + j * (chip_rate_hz / sample_rate_hz)
    chip_count = np.floor(tau).astype(np.int64)
    bits = np.asarray(code, dtype=np.int64)[:code_length] & 1
    value = 1.0 - 2.0 * bits[chip_count % code_length]
    if secondary is not None:
        if S is None:
            raise ValueError("a secondary code needs S")
        sec_bits = np.asarray(secondary, dtype=np.int64) & 1
        value = value * (1.0 - 2.0 * sec_bits[(chip_count // S) % len(sec_bits)])

    cycles = doppler_hz * j / sample_rate_hz + 0.5 * doppler_rate_hz_s * (j / sample_rate_hz) ** 2
    carrier = np.exp(1j * (2.0 * np.pi * cycles + carrier_phase_rad))
    signal = amplitude * value * carrier
    noisy_i = signal.real + noise_sigma * rng.standard_normal(n)
    noisy_q = signal.imag + noise_sigma * rng.standard_normal(n)
    if not quantize:
        return noisy_i, noisy_q
    return (np.clip(np.round(noisy_i), -8, 7).astype(np.int64),
            np.clip(np.round(noisy_q), -8, 7).astype(np.int64))


def window_for_hypothesis(code_phase_chips: float, hypothesis: int, code_length: int,
                          sec_chip_length: int = 2046, sec_length: int = 1):
    """Window fields (chip, half, sec_pos, sec_index) placing the signal at a hypothesis."""
    return position_from_half_chips(int(round(2 * code_phase_chips)) + hypothesis, code_length,
                                    sec_chip_length, sec_length)


# =============================================================================
# Register words
# =============================================================================
def freq_word(hz: float, sample_rate_hz: float = SAMPLE_RATE_HZ) -> int:
    """Signed FREQ value, cycles per sample times 2^32."""
    word = int(round(hz / sample_rate_hz * 2 ** 32))
    return ((word + 2 ** 31) % 2 ** 32) - 2 ** 31


def doppler_rate_word(hz_per_s: float, sample_rate_hz: float = SAMPLE_RATE_HZ) -> int:
    """Signed RATE value, 2^-24 frequency units per sample."""
    word = int(round(hz_per_s * 2 ** 56 / sample_rate_hz ** 2))
    if not -2 ** 23 <= word < 2 ** 23:
        raise ValueError("Doppler rate outside the 24-bit field")
    return word


def code_rate_word(chip_rate_hz: float = CHIP_RATE_HZ, sample_rate_hz: float = SAMPLE_RATE_HZ) -> int:
    """Code rate word, half-chips per sample times 2^32."""
    word = int(round(2.0 * chip_rate_hz / sample_rate_hz * 2 ** 32))
    if not 0 <= word < 2 ** 32:
        raise ValueError("code rate outside the 32-bit word")
    return word


def threshold_factor(pfa: float, k: int) -> float:
    """Cell threshold over the cell mean for a false-alarm rate on noise.

    One segment: the cell amplitude is Rayleigh, so P(cell > T mean) = exp(-T).
    K segments: the cell over its mean is chi-square with 2 K degrees of
    freedom divided by 2 K.
    """
    if not 0.0 < pfa < 1.0 or not 1 <= k <= 64:
        raise ValueError("pfa in (0, 1) and K 1 to 64")
    if k == 1:
        return float(stats.rayleigh.isf(pfa) ** 2 / 2.0)
    return float(stats.chi2.isf(pfa, 2 * k) / (2 * k))


def threshold_word(pfa: float, k: int) -> int:
    """MULT in the 8.16 format for a false-alarm rate on noise."""
    return min(int(round(threshold_factor(pfa, k) * 2 ** 16)), 2 ** 24 - 1)


def false_alarm_rate(mult: int, k: int) -> float:
    """Expected fraction of noise cells over the threshold MULT."""
    factor = mult / 2 ** 16
    if k == 1:
        return float(stats.rayleigh.sf(math.sqrt(2.0 * factor)))
    return float(stats.chi2.sf(factor * 2 * k, 2 * k))


def detection_probability(mult: int, k: int, snr: float) -> float:
    """Probability that a signal cell crosses MULT, snr the cell's signal to noise power.

    One segment uses the Rice distribution of the amplitude, K segments the
    noncentral chi-square with 2 K degrees of freedom. The floor is taken as
    the noise mean.
    """
    factor = mult / 2 ** 16
    if k == 1:
        return float(stats.rice.sf(math.sqrt(2.0 * factor), math.sqrt(2.0 * snr)))
    return float(stats.ncx2.sf(factor * 2 * k, 2 * k, 2 * k * snr))


def job_register_words(job: Job) -> list:
    """(offset, value) writes of the staging registers for a job, JOB_SUBMIT excluded."""
    window = (job.sec_index << 23) | (job.sec_pos << 12) | (job.half << 11) | job.chip
    return [
        (0x020, job.tag & 0xFFFF),
        (0x024, (int(job.sec_wipe) << 9) | (int(job.immediate) << 8) | (job.slot & 7)),
        (0x028, (int(job.l == 32) << 24) | (job.k << 16) | job.m),
        (0x02C, window),
        (0x030, job.freq & 0xFFFFFFFF),
        (0x034, job.rate & 0xFFFFFF),
        (0x038, job.code_rate & 0xFFFFFFFF),
        (0x03C, job.threshold & 0xFFFFFF),
        (0x040, job.start & 0xFFFFFFFF),
    ]


def slot_register_words(slot_index: int, slot: SlotConfig) -> list:
    """(offset, value) writes that program a code slot and its replica chips."""
    base = 0x100 + 16 * slot_index
    writes = [
        (base, slot.code_length),
        (base + 4, slot.sec_code),
        (base + 8, (slot.sec_chip_length << 16) | slot.sec_length),
    ]
    replica = replica_words(slot.code[:slot.code_length])
    writes += [(0x800 + 256 * slot_index + 4 * word, value) for word, value in enumerate(replica)]
    return writes


# =============================================================================
# Expected gain
# =============================================================================
def expected_gain_db(m: int, l: int, doppler_hz: float, sample_rate_hz: float = SAMPLE_RATE_HZ) -> float:
    """Peak-to-noise SNR gain of the search at a residual carrier of doppler_hz.

    10 log10(M L) plus the coherent downsampling loss 20 log10 sinc(f M Ts)
    and the FFT scalloping loss 20 log10 sinc(M L Ts (f - kk / (M L Ts))),
    kk = round(M L Ts f), from Parallel Frequency Acquisition Algorithm for
    BeiDou Software Receiver Based on Coherent Downsampling, section 5
    (equations 28, 32 and 35).
    """
    ts = 1.0 / sample_rate_hz
    downsampling = np.sinc(doppler_hz * m * ts)
    nearest = round(m * l * ts * doppler_hz)
    scalloping = np.sinc(m * l * ts * (doppler_hz - nearest / (m * l * ts)))
    return float(10.0 * math.log10(m * l) + 20.0 * math.log10(abs(downsampling))
                 + 20.0 * math.log10(abs(scalloping)))


def input_snr(amplitude: float, noise_sigma: float) -> float:
    """Signal to noise power of one complex input sample."""
    return amplitude ** 2 / (2.0 * noise_sigma ** 2)


def measured_gain_db(peak_value: float, floor_value: float, amplitude: float, noise_sigma: float) -> float:
    """Peak-to-floor SNR gain of a report, (peak - floor) / floor over the input SNR.

    The floor is the mean of every cell, so it holds the signal's own
    sidelobes as well as the noise. With a random code they raise the floor
    by about 8 times the input SNR, so an input SNR of 1/300 costs about
    0.1 dB of gain.
    """
    return float(10.0 * math.log10((peak_value - floor_value) / floor_value
                                   / input_snr(amplitude, noise_sigma)))
