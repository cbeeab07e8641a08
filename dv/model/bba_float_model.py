# =============================================================================
# bba_float_model.py : double-precision model of the search
# =============================================================================

from dataclasses import dataclass
from typing import Optional

import numpy as np

from .bba_model import (CONTRIB_SHIFT, FFT_IN_SHIFT, HYP_COUNT, SINE_AMPLITUDE, MIX_SHIFT, Job, Options,
                        SlotConfig, bitrev_table, carrier_phase, code_offsets, dump_shift,
                        replica_signs, secondary_bits)

MIX_GAIN = SINE_AMPLITUDE / 2 ** MIX_SHIFT


@dataclass
class FloatResult:
    """Power map by bin [384, L] and its peak, in the float scale."""
    power: np.ndarray
    dumps: np.ndarray
    peak_hyp: int
    peak_bin: int
    peak_value: float

    def by_position(self) -> np.ndarray:
        """The power map [384, L] in FFT position order, as the fixed-point model."""
        return self.power[:, bitrev_table(self.power.shape[1])]


def run_float_job(samples_i, samples_q, slot: SlotConfig, job: Job,
                  options: Optional[Options] = None) -> FloatResult:
    """Float search of a job on its M L K samples.

    The mix is exact (gain 2.5, the table amplitude over the mix shift), dumps
    are neither rounded nor saturated but divided by 2^sh(M), each frame is
    transformed by numpy.fft scaled by 1/L, and |X|^2 is summed over the K
    segments. The code window and carrier phase follow the fixed-point rules.
    """
    options = options or Options()
    job.check(slot)
    m, l, k = job.m, job.l, job.k
    n = job.samples
    x = (np.asarray(samples_i, dtype=np.float64)[:n] + 1j * np.asarray(samples_q, dtype=np.float64)[:n])
    if len(x) < n:
        raise ValueError(f"a job takes {n} samples")

    theta = carrier_phase(n, job.freq, job.rate, options.doppler_rate)
    y = MIX_GAIN * x * np.exp(-2j * np.pi * theta / 2 ** 32)

    offsets = code_offsets(n, job.code_rate)
    scale = 2.0 ** -dump_shift(m)
    power = np.zeros((HYP_COUNT, l))
    dumps = np.zeros((k, HYP_COUNT, l), dtype=complex)
    for segment in range(k):
        span = slice(segment * m * l, (segment + 1) * m * l)
        d = np.zeros((HYP_COUNT, l), dtype=complex)
        for low in range(0, HYP_COUNT, 96):
            hyps = np.arange(low, low + 96)
            replica = replica_signs(slot, job, offsets[span], hyps).astype(np.float64).reshape(96, l, m)
            d[low:low + 96] = (np.einsum("hlm,lm->hl", replica, y[span].real.reshape(l, m))
                               + 1j * np.einsum("hlm,lm->hl", replica, y[span].imag.reshape(l, m)))
        d *= scale
        if job.sec_wipe and options.secondary:
            d = np.where(secondary_bits(slot, job, offsets[span]) == 1, -d, d)
        dumps[segment] = d
        power += np.abs(np.fft.fft(d, axis=-1) / l) ** 2

    # scan order of the detector: hypothesis, then FFT position
    by_position = power[:, bitrev_table(l)]
    peak_hyp, peak_position = divmod(int(np.argmax(by_position)), l)
    peak_bin = int(bitrev_table(l)[peak_position])
    return FloatResult(power=power, dumps=dumps, peak_hyp=peak_hyp, peak_bin=peak_bin,
                       peak_value=float(power[peak_hyp, peak_bin]))


def fixed_to_float_power(value, dwell_scale: int):
    """Float power of a fixed-point cell value f at dwell scale D.

    A dump d enters the FFT as d 2^(e + 5), and the FFT scales by 1/L, so the
    output is X = 2^(e + 5) F(d) with F the numpy FFT over L. The power stage
    takes v = X / 4 and c = |v|^2 / 2^13 = 2^(2 e - 7) |F(d)|^2. Cells at row
    exponent r hold 2^(2 r - 7) |F(d)|^2, and the final value at the dwell
    scale holds 2^(2 D - 7) times the sum of |F(d)|^2 over the segments. With
    d = a / 2^sh(M), as in the float model, the float power is therefore
    f 2^(7 - 2 D).
    """
    exponent = CONTRIB_SHIFT + 4 - 2 * FFT_IN_SHIFT - 2 * int(dwell_scale)
    return np.asarray(value, dtype=np.float64) * 2.0 ** exponent


def peak_error_db(fixed_value: int, dwell_scale: int, float_value: float) -> float:
    """Fixed-point peak over float peak, in dB."""
    return float(10.0 * np.log10(fixed_to_float_power(fixed_value, dwell_scale) / float_value))
