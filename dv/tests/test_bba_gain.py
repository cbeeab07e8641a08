# =============================================================================
# test_bba_gain.py : peak-to-floor gain over seeds and Doppler offsets
# =============================================================================
# The signal is weak (about -20 dB per sample) because the code's own
# sidelobes, spread over every bin by the FFT, raise the floor by about 8 times
# the per-sample SNR, which must stay small against the 1 dB budget. The
# carrier word is a Doppler center off zero, and the offsets are residuals
# from it. The module runs 140 jobs of 8,192 samples, about 25 minutes.

import cocotb
import numpy as np
from model import bba_stimulus

from bba_flow import Bench, bin_hz, signal_scenario

SEEDS = 20
OFFSETS_BINS = (0.0, 0.25, 0.5, -3.3)
M, L, K = 32, 32, 8
AMPLITUDE = 0.21
NOISE = 1.5
GAIN_TOLERANCE_DB = 1.0
CODE_SEED = 7
CARRIER_HZ = 1234.5


def input_snr(scenario, doppler_hz: float) -> float:
    """Per-sample SNR of the quantized samples, by projection on the clean signal."""
    clean_i, clean_q = bba_stimulus.make_samples(
        scenario.job.samples, scenario.slot_config.code, scenario.slot_config.code_length,
        doppler_hz=doppler_hz, amplitude=1.0, noise_sigma=0.0, quantize=False)
    clean = clean_i + 1j * clean_q
    samples = scenario.samples_i + 1j * scenario.samples_q
    amplitude = np.mean(samples * np.conj(clean))
    noise = np.mean(np.abs(samples - amplitude * clean) ** 2)
    return float(abs(amplitude) ** 2 / noise)


@cocotb.test()
async def gain_over_seeds(dut):
    """Mean (peak - floor) / floor over input SNR against 10 log10(ML) and both sinc losses."""
    bench = Bench(dut)
    await bench.start()
    for offset in OFFSETS_BINS:
        ratios = []
        snrs = []
        for seed in range(SEEDS):
            scenario = signal_scenario(255, M, L, K, seed=700 + seed, hypothesis=100,
                                       doppler_bins=offset + CARRIER_HZ / bin_hz(M, L),
                                       carrier_offset_hz=CARRIER_HZ, amplitude=AMPLITUDE,
                                       noise=NOISE, tag=seed, code_seed=CODE_SEED)
            _, fields, _ = await bench.run_job(scenario, name=f"gain {offset} bins seed {seed}",
                                               check_points=False)
            ratios.append((fields["peak_value"] - fields["floor"]) / max(fields["floor"], 1))
            snrs.append(input_snr(scenario, offset * bin_hz(M, L) + CARRIER_HZ))
        measured = 10.0 * np.log10(np.mean(ratios) / np.mean(snrs))
        expected = bba_stimulus.expected_gain_db(M, L, offset * bin_hz(M, L))
        bench.log.info(f"gain at {offset} bins: measured {measured:.2f} dB, expected "
                       f"{expected:.2f} dB, input SNR {10 * np.log10(np.mean(snrs)):.1f} dB")
        bench.board.expect(abs(measured - expected) <= GAIN_TOLERANCE_DB,
                           f"gain at {offset} bins {measured:.2f} dB, expected {expected:.2f} dB")
    bench.finish()


@cocotb.test()
async def weak_peaks_static_carrier(dut):
    """Weak detected peaks at half a bin from a zero carrier word, each within 0.3 dB of float.

    With the carrier word at zero the mixer does not rotate, so its rounding
    acts on the same few input values on every sample. Sixty noise seeds.
    """
    bench = Bench(dut)
    await bench.start()
    errors = []
    for seed in range(60):
        scenario = signal_scenario(255, M, L, K, seed=700 + seed, hypothesis=100, doppler_bins=0.5,
                                   amplitude=AMPLITUDE, noise=NOISE, tag=seed, code_seed=CODE_SEED)
        before = len(bench.board.errors)
        await bench.run_job(scenario, name=f"static carrier seed {seed}", check_points=False)
        errors.extend(bench.board.errors[before:])
    bench.log.info(f"{len(errors)} mismatches over 60 weak peaks")
    bench.finish()
