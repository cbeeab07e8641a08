# =============================================================================
# test_model.py : self-checks of the reference models
# =============================================================================

import math

import numpy as np
import pytest
from scipy import stats

from . import bba_float_model as fl
from . import bba_model as fx
from . import bba_stimulus as st

RNG_SEED = 20261220


def natural_order(re, im, l):
    """FFT result by bin, from position order."""
    bins = fx.bitrev_table(l)
    spectrum = np.empty(re.shape, dtype=complex)
    spectrum[..., bins] = re + 1j * im
    return spectrum


# =============================================================================
# FFT
# =============================================================================
@pytest.mark.parametrize("l", [16, 32])
def test_fft_random_matches_numpy(l):
    rng = np.random.default_rng(RNG_SEED + l)
    x = rng.integers(-65536, 65536, size=(500, 2, l))
    re, im = fx.fft_block(x[:, 0], x[:, 1], l)
    assert re.dtype == np.int64 and re.shape == (500, l)
    reference = np.fft.fft(x[:, 0] + 1j * x[:, 1], axis=-1) / l
    error = np.abs(natural_order(re, im, l) - reference)
    # a rounding of at most half an LSB per stage and per twiddle
    assert error.max() < 4.0
    assert error.mean() < 1.5


@pytest.mark.parametrize("l", [16, 32])
def test_fft_batch_equals_single(l):
    rng = np.random.default_rng(RNG_SEED)
    x = rng.integers(-131072, 131072, size=(8, 2, l))
    re, im = fx.fft_block(x[:, 0], x[:, 1], l)
    for frame in range(8):
        single_re, single_im = fx.fft_block(list(x[frame, 0]), list(x[frame, 1]), l)
        assert np.array_equal(single_re, re[frame])
        assert np.array_equal(single_im, im[frame])


@pytest.mark.parametrize("l", [16, 32])
def test_fft_tone_lands_on_bitreversed_position(l):
    n = np.arange(l)
    for k in range(l):
        tone = 60000 * np.exp(2j * np.pi * k * n / l)
        re, im = fx.fft_block(np.round(tone.real).astype(int), np.round(tone.imag).astype(int), l)
        power = re * re + im * im
        position = int(np.argmax(power))
        assert fx.bitrev(position, l) == k
        assert abs(math.hypot(re[position], im[position]) - 60000) < 4
        assert np.sort(power)[-2] < 50


def test_bitrev_tables():
    assert list(fx.bitrev_table(16)[:6]) == [0, 8, 4, 12, 2, 10]
    assert list(fx.bitrev_table(32)[:6]) == [0, 16, 8, 24, 4, 20]
    for l in (16, 32):
        table = fx.bitrev_table(l)
        assert sorted(table) == list(range(l))
        assert all(table[table[t]] == t for t in range(l))


@pytest.mark.parametrize("l", [16, 32])
def test_fft_hand_worked_impulse_and_dc(l):
    impulse = np.zeros(l, dtype=np.int64)
    impulse[0] = 65536
    re, im = fx.fft_block(impulse, np.zeros(l, dtype=np.int64), l)
    assert np.all(re == 65536 // l) and np.all(im == 0)

    # constant input: every difference is zero, every sum is exact
    re, im = fx.fft_block(np.full(l, 1000), np.full(l, -3000), l)
    assert re[0] == 1000 and im[0] == -3000
    assert np.all(re[1:] == 0) and np.all(im[1:] == 0)

    # bsum rounds half up: 3 + 0 -> 2, then 2 -> 1, 1 -> 1 ...
    small = np.zeros(l, dtype=np.int64)
    small[0] = 3
    re, _ = fx.fft_block(small, np.zeros(l, dtype=np.int64), l)
    assert re[0] == 1


def test_fft_operations_hand_worked():
    assert fx._bsum(3, -3, 0, 0) == (2, -1)
    assert fx._bdif(-5, 5, 2, 0) == (-3, 3)
    assert fx._mj(7, -9) == (-9, -7)
    # negation of the most negative value saturates
    assert fx._mj(-131072, 5)[1] == 131071
    assert fx._twiddle(0, 16) == (65536, 0)
    assert fx._twiddle(2, 16) == (46341, -46341)
    assert fx._twiddle(4, 16) == (0, -65536)
    assert fx._twiddle(1, 32) == (64277, -12785)
    # product rounding: 1 x W16^2 = 46341/65536 -> 1, im -46341/65536 -> -1
    assert fx._tw(np.int64(1), np.int64(0), 2, 16) == (1, -1)
    # -j rotation of 100: exactly (0, -100)
    assert fx._tw(np.int64(100), np.int64(0), 4, 16) == (0, -100)
    assert fx._tw(np.int64(131071), np.int64(131071), 2, 16) == (131071, 0)


@pytest.mark.parametrize("l", [16, 32])
def test_fft_linearity_within_rounding(l):
    rng = np.random.default_rng(RNG_SEED + 7)
    a = rng.integers(-30000, 30000, size=(200, 2, l))
    b = rng.integers(-30000, 30000, size=(200, 2, l))
    sum_re, sum_im = fx.fft_block(a[:, 0] + b[:, 0], a[:, 1] + b[:, 1], l)
    a_re, a_im = fx.fft_block(a[:, 0], a[:, 1], l)
    b_re, b_im = fx.fft_block(b[:, 0], b[:, 1], l)
    assert np.abs(sum_re - a_re - b_re).max() <= 6
    assert np.abs(sum_im - a_im - b_im).max() <= 6


@pytest.mark.parametrize("l, step", [(16, 2), (16, 4), (32, 2), (32, 4), (32, 8)])
def test_fft_saturates_instead_of_wrapping(l, step):
    quadrant = np.arange(l) // step
    value = 131071 * (1 + 1j) * (1j) ** quadrant
    x_re = np.clip(np.round(value.real), -131072, 131071).astype(np.int64)
    x_im = np.clip(np.round(value.imag), -131072, 131071).astype(np.int64)
    re, im = fx.fft_block(x_re, x_im, l)
    reference = np.fft.fft(x_re + 1j * x_im) / l
    spectrum = natural_order(re, im, l)
    peak = int(np.argmax(np.abs(reference)))
    assert abs(reference[peak].real) > 131071
    # a wrapped result would change sign
    assert spectrum[peak].real == 131071 * np.sign(reference[peak].real)
    assert np.all(np.abs(re) <= 131072) and np.all(np.abs(im) <= 131072)


def test_fft_guard_bit_case_from_scaled_dumps():
    # dumps of 2047 (1 + j) j^q stepping every 8 dumps, scaled by 2^5: no saturation
    l = 32
    quadrant = np.arange(l) // 8
    value = 2047 * 32 * (1 + 1j) * (1j) ** quadrant
    re, im = fx.fft_block(np.round(value.real).astype(int), np.round(value.imag).astype(int), l)
    reference = np.fft.fft(value) / l
    assert np.abs(natural_order(re, im, l) - reference).max() < 4
    assert np.abs(reference.real).max() > 80000


def test_fft_rejects_bad_input():
    with pytest.raises(ValueError):
        fx.fft_block(np.zeros(8), np.zeros(8), 8)
    with pytest.raises(ValueError):
        fx.fft_block(np.full(16, 131072), np.zeros(16), 16)


# =============================================================================
# Power
# =============================================================================
def test_contribution_hand_worked():
    # v = (x + 2) >> 2, P = v.re^2 + v.im^2, c = P >> 13
    assert fx.contribution(np.array([4 * 100]), np.array([0]))[0] == 10000 >> 13
    assert fx.contribution(np.array([131071]), np.array([131071]))[0] == (2 * 32767 ** 2) >> 13
    assert fx.contribution(np.array([-131072]), np.array([-131072]))[0] == fx.CONTRIB_MAX
    assert fx.contribution(np.array([-6]), np.array([5]))[0] == 0
    assert fx.power_round(np.array([-6, -7, 5, 6]))[0] == -1
    assert list(fx.power_round(np.array([-6, -7, 5, 6]))) == [-1, -2, 1, 2]


def test_block_exponent_hand_worked():
    d_re = np.array([[0, 0], [1, -1], [2047, 0], [0, -1024], [-1023, 3], [0, 0]])
    d_im = np.array([[0, 0], [0, 0], [0, 5], [0, 0], [0, 0], [-2, 1]])
    assert list(fx.block_exponent(d_re, d_im)) == [11, 10, 0, 0, 1, 9]


# =============================================================================
# Detector
# =============================================================================
def position_of(bin_number, l):
    return int(np.argsort(fx.bitrev_table(l))[bin_number])


@pytest.mark.parametrize("l", [16, 32])
def test_detect_hand_worked(l):
    final = np.full((384, l), 10, dtype=np.int64)
    final[100, position_of(0, l)] = 5000
    # inside the neighborhood through the bin wrap
    final[101, position_of(l - 1, l)] = 4000
    # two equal candidates for the second peak: the first in scan order wins
    final[200, position_of(5, l)] = 3000
    final[200, position_of(3, l)] = 3000
    result = fx.detect(final, l, threshold=int(round(2.0 * 65536)))
    assert (result["peak_hyp"], result["peak_bin"], result["peak_value"]) == (100, 0, 5000)
    first_position = min(position_of(5, l), position_of(3, l))
    assert result["second_hyp"] == 200
    assert result["second_bin"] == fx.bitrev(first_position, l)
    assert result["second_value"] == 3000
    total = 10 * (384 * l - 4) + 5000 + 4000 + 3000 + 3000
    assert result["sum"] == total
    assert result["floor"] == total // (384 * l)
    # 2 x mean is just above 10, so the four raised cells cross
    assert result["crossings"] == 4 and result["detect"] is True
    assert result["neighbor"][4] == 5000
    assert result["neighbor"][6] == 4000
    assert result["neighbor"][0] == 10


def test_detect_edges_and_ties():
    l = 16
    final = np.zeros((384, l), dtype=np.int64)
    final[0, 3] = 7
    final[0, 5] = 7
    final[383, position_of(0, l)] = 6
    result = fx.detect(final, l, threshold=0)
    assert result["peak_hyp"] == 0 and result["peak_bin"] == fx.bitrev(3, l)
    # position 5 is bin 10, two bins from the peak's bin 12, and comes before hypothesis 383
    assert (fx.bitrev(3, l), fx.bitrev(5, l)) == (12, 10)
    assert (result["second_hyp"], result["second_bin"], result["second_value"]) == (0, 10, 7)
    final[0, 5] = 0
    result = fx.detect(final, l, threshold=0)
    # hypotheses do not wrap: 383 is outside the neighborhood of hypothesis 0
    assert (result["second_hyp"], result["second_bin"], result["second_value"]) == (383, 0, 6)
    assert result["neighbor"][:3] == [0, 0, 0]
    # threshold 0: every nonzero cell crosses
    assert result["crossings"] == 2 and result["detect"]


def test_detect_threshold_boundary():
    l = 16
    cells = 384 * l
    final = np.full((384, l), 2, dtype=np.int64)
    final[10, 3] = 4
    final[11, 3] = 0
    # SUM = 4 x cells / 2, so the peak sits exactly on a multiplier of 2
    assert final.sum() * 2 == 4 * cells
    result = fx.detect(final, l, threshold=2 * 65536)
    assert not result["detect"] and result["crossings"] == 0
    result = fx.detect(final, l, threshold=2 * 65536 - 1)
    assert result["detect"] and result["crossings"] == 1
    result = fx.detect(final, l, threshold=65536 - 1)
    assert result["crossings"] == cells - 1
    assert result["floor"] == 2 and result["sum"] == 2 * cells


def test_detect_all_zero():
    result = fx.detect(np.zeros((384, 32), dtype=np.int64), 32, threshold=1 << 20)
    assert result["peak_hyp"] == 0 and result["peak_bin"] == 0 and result["peak_value"] == 0
    assert result["sum"] == 0 and result["floor"] == 0 and result["crossings"] == 0
    assert result["detect"] is False
    assert result["second_hyp"] == 0 and result["second_bin"] == 16


# =============================================================================
# Code position
# =============================================================================
def small_slot(length=127, sec_chip_length=5, sec_length=3, sec_code=0b101, seed=4):
    rng = np.random.default_rng(seed)
    return fx.SlotConfig(code=rng.integers(0, 2, size=length), code_length=length, sec_code=sec_code,
                         sec_length=sec_length, sec_chip_length=sec_chip_length)


def test_step_rules_hand_worked():
    slot = small_slot()
    # end of the code, of the secondary chip and of the secondary code at once
    assert fx.step_forward((126, 1, 4, 2), slot) == (0, 0, 0, 0)
    assert fx.step_back((0, 0, 0, 0), slot) == (126, 1, 4, 2)
    assert fx.step_forward((5, 0, 3, 1), slot) == (5, 1, 3, 1)
    assert fx.step_forward((5, 1, 3, 1), slot) == (6, 0, 4, 1)
    assert fx.step_forward((6, 1, 4, 1), slot) == (7, 0, 0, 2)
    # chip and secondary position wrap independently
    assert fx.step_forward((126, 1, 2, 1), slot) == (0, 0, 3, 1)
    assert fx.step_forward((40, 1, 4, 0), slot) == (41, 0, 0, 1)
    assert fx.step_back((41, 0, 0, 1), slot) == (40, 1, 4, 0)


@pytest.mark.parametrize("start", [(0, 0, 0, 0), (126, 1, 4, 2), (3, 1, 2, 0), (64, 0, 0, 1)])
def test_positions_closed_form_matches_stepping(start):
    slot = small_slot()
    job = fx.Job(m=32, l=16, k=1, chip=start[0], half=start[1], sec_pos=start[2], sec_index=start[3])
    forward = [start]
    for _ in range(800):
        forward.append(fx.step_forward(forward[-1], slot))
    back = [start]
    for _ in range(800):
        back.append(fx.step_back(back[-1], slot))
    steps = np.arange(-800, 801)
    chip, half, sec_pos, sec_index = fx.positions(slot, job, steps)
    expected = back[::-1] + forward[1:]
    got = list(zip(chip.tolist(), half.tolist(), sec_pos.tolist(), sec_index.tolist()))
    assert got == expected


def test_code_nco_offsets():
    # 2^30: one step every fourth sample, the first after sample 3
    assert list(fx.code_offsets(9, 1 << 30)) == [0, 0, 0, 0, 1, 1, 1, 1, 2]
    rate = (1 << 30) + 123457
    accumulator, steps, expected = 0, 0, []
    for _ in range(5000):
        expected.append(steps)
        accumulator += rate
        if accumulator >> 32:
            steps += 1
            accumulator &= 0xFFFFFFFF
    assert list(fx.code_offsets(5000, rate)) == expected
    assert list(fx.code_offsets(4, 0xFFFFFFFF)) == [0, 0, 1, 2]


def test_position_from_half_chips():
    assert fx.position_from_half_chips(2 * 255 + 1, 255, 2046, 4) == (0, 1, 255, 0)
    assert fx.position_from_half_chips(2 * 2046 * 3 + 4, 511, 2046, 4) == (2046 * 3 % 511 + 2, 0, 2, 3)


# =============================================================================
# Ingress
# =============================================================================
def test_sine_table_and_quadrants():
    table = fx.SINE_TABLE
    assert table[0] == 0 and table[63] == 40 and table[31] == 28 and table[32] == 29
    assert np.all(np.diff(table) >= 0)
    for quadrant in range(4):
        for index in (0, 17, 63):
            theta = (quadrant << 30) | (index << 24) | 0x123456
            sine, cosine = fx.sine_cosine(np.array([theta]))
            angle = 2 * np.pi * (64 * quadrant + index + 0.5) / 256
            assert abs(sine[0] - 40 * np.sin(angle)) <= 0.5 + 1e-9
            assert abs(cosine[0] - 40 * np.cos(angle)) <= 0.5 + 1e-9


def literal_phases(n, freq, rate):
    theta, frequency, out = 0, fx.to_signed(freq, 32) << 24, []
    for _ in range(n):
        out.append(theta)
        theta = (theta + (frequency >> 24)) % (1 << 32)
        frequency += fx.to_signed(rate, 24)
        frequency = ((frequency + (1 << 55)) % (1 << 56)) - (1 << 55)
    return out


@pytest.mark.parametrize("freq, rate", [(0x12345678, 0), (-0x0ABCDEF1, 0x7FFFFF), (0x7FFFFFFF, 0x7FFFFF),
                                        (0x80000000, 0x800000), (1 << 28, 0xFFFFFF)])
def test_carrier_phase_matches_literal_nco(freq, rate):
    n = 3000
    assert list(fx.carrier_phase(n, freq, rate)) == literal_phases(n, freq, rate)
    assert list(fx.carrier_phase(n, freq, rate, doppler_rate=False)) == literal_phases(n, freq, 0)


def literal_round(value, sample):
    quotient, remainder = divmod(value, 16)
    return quotient + (1 if remainder > 8 or (remainder == 8 and sample % 2 == 0) else 0)


def test_mix_hand_worked():
    theta = np.zeros(4, dtype=np.int64)
    yi, yq = fx.mix(np.array([7, -8, 1, 0]), np.array([0, 3, -1, 0]), theta)
    # phase 0: cos 40, sin 0
    # ties go up on even job samples and down on odd ones: 17.5, 7.5, 2.5, -2.5
    assert list(yi) == [18, -20, 3, 0]
    assert list(yq) == [0, 7, -2, 0]
    # a quarter turn: cos -T[0] = 0, sin T[63] = 40, y = x times -j
    yi, yq = fx.mix(np.array([7]), np.array([-3]), np.array([1 << 30]))
    assert (yi[0], yq[0]) == (-7, -17)
    with pytest.raises(ValueError):
        fx.mix(np.array([8]), np.array([0]), np.array([0]))


def test_round_dump_hand_worked():
    assert list(fx.round_dump(np.array([2047, 2048, -2048, -5, 5]), 64)) == [2047, 2047, -2047, -5, 5]
    assert list(fx.round_dump(np.array([1, -1, 3, -3, -2]), 65)) == [1, 0, 2, -1, -1]
    assert list(fx.round_dump(np.array([4, -4, -5, 11, -12]), 511)) == [1, 0, -1, 1, -1]
    assert list(fx.round_dump(np.array([20000, -20000]), 300)) == [2047, -2047]
    assert [fx.dump_shift(m) for m in (32, 64, 65, 128, 129, 256, 257, 511)] == [0, 0, 1, 1, 2, 2, 3, 3]


def test_nc_update_hand_worked():
    cells = np.array([[100, 7]])
    cells_out, rows_out = fx.nc_update(cells, np.array([3]), np.array([[50, 9]]), np.array([2]))
    # row 3 -> 2: old cells shift by 2, the new frame is already at 2
    assert rows_out.tolist() == [2] and cells_out.tolist() == [[25 + 50, 1 + 9]]
    cells_out, rows_out = fx.nc_update(cells, np.array([1]), np.array([[1000, 63]]), np.array([4]))
    assert rows_out.tolist() == [1] and cells_out.tolist() == [[100 + 15, 7 + 0]]
    assert fx.align_to_scale(np.array([[1000, 17]]), np.array([2]), 0).tolist() == [[62, 1]]


# =============================================================================
# Whole job against a literal sample-by-sample evaluation
# =============================================================================
def literal_job(samples_i, samples_q, slot, job, options):
    """The specification read sample by sample, with Python integers."""
    n = job.samples
    thetas = literal_phases(n, job.freq, job.rate if options.doppler_rate else 0)
    window = [(job.chip, job.half, job.sec_pos, job.sec_index)]
    for _ in range(383):
        window.append(fx.step_back(window[-1], slot))
    shift = fx.dump_shift(job.m)
    accumulator = 0
    sums = [[0, 0] for _ in range(384)]
    dumps = np.zeros((job.k, 384, job.l, 2), dtype=np.int64)
    for j in range(n):
        theta = thetas[j]
        quadrant, index = theta >> 30, (theta >> 24) & 63
        direct, mirror = int(fx.SINE_TABLE[index]), int(fx.SINE_TABLE[63 - index])
        sine, cosine = [(direct, mirror), (mirror, -direct), (-direct, -mirror), (-mirror, direct)][quadrant]
        xi, xq = int(samples_i[j]), int(samples_q[j])
        yi = min(max(literal_round(xi * cosine + xq * sine, j), -32), 31)
        yq = min(max(literal_round(xq * cosine - xi * sine, j), -32), 31)
        for hyp in range(384):
            sign = -1 if slot.code[window[hyp][0]] else 1
            sums[hyp][0] += sign * yi
            sums[hyp][1] += sign * yq
        if j % job.m == job.m - 1:
            segment, dump = divmod(j // job.m, job.l)
            for hyp in range(384):
                for part in range(2):
                    a = sums[hyp][part]
                    d = (a + (1 << (shift - 1))) >> shift if shift else a
                    d = min(max(d, -2047), 2047)
                    if job.sec_wipe and options.secondary and (slot.sec_code >> window[hyp][3]) & 1:
                        d = -d
                    dumps[segment, hyp, dump, part] = d
                sums[hyp] = [0, 0]
        accumulator += job.code_rate
        if accumulator >> 32:
            accumulator &= 0xFFFFFFFF
            window = [fx.step_forward(position, slot) for position in window]
    return dumps


@pytest.mark.parametrize("case", ["wrap", "secondary", "stripped"])
def test_run_job_matches_literal_evaluation(case):
    rng = np.random.default_rng(RNG_SEED + 11)
    slot = small_slot(length=131, sec_chip_length=7, sec_length=5, sec_code=0b10110)
    options = fx.Options()
    job = fx.Job(m=33, l=16, k=2, chip=60, half=1, sec_pos=6, sec_index=4, freq=0x0456789A,
                 rate=0x7FF123, code_rate=(1 << 30) + 987654, sec_wipe=True, threshold=300000)
    if case == "wrap":
        job.chip, job.sec_wipe = 2, False
    if case == "stripped":
        options = fx.Options(secondary=False, doppler_rate=False, neighborhood=False)
    samples_i = rng.integers(-8, 8, size=job.samples)
    samples_q = rng.integers(-8, 8, size=job.samples)
    result = fx.run_job(samples_i, samples_q, slot, job, options)
    literal = literal_job(samples_i, samples_q, slot, job, options)
    assert np.array_equal(result.dumps_re, literal[..., 0])
    assert np.array_equal(result.dumps_im, literal[..., 1])
    if case == "secondary":
        job.sec_wipe = False
        plain = fx.run_job(samples_i, samples_q, slot, job, options)
        negated = (plain.dumps_re == -result.dumps_re) & (plain.dumps_re != 0)
        kept = (plain.dumps_re == result.dumps_re) & (plain.dumps_re != 0)
        assert negated.sum() > 1000 and kept.sum() > 1000
    if case == "wrap":
        # a 131-chip code repeats every 262 hypotheses
        assert np.array_equal(result.dumps_re[:, :122], result.dumps_re[:, 262:])
        assert not np.array_equal(result.dumps_re[:, :122], result.dumps_re[:, 261:383])


def test_job_back_end_by_hand_loops():
    rng = np.random.default_rng(RNG_SEED + 12)
    slot = small_slot(length=255)
    job = fx.Job(m=32, l=32, k=3, chip=100, freq=0x01000000, threshold=5 << 16)
    samples_i = rng.integers(-3, 4, size=job.samples)
    samples_q = rng.integers(-3, 4, size=job.samples)
    result = fx.run_job(samples_i, samples_q, slot, job)
    cells = [[0] * 32 for _ in range(384)]
    rows = [0] * 384
    for segment in range(3):
        for hyp in range(384):
            d_re = [int(v) for v in result.dumps_re[segment, hyp]]
            d_im = [int(v) for v in result.dumps_im[segment, hyp]]
            peak = max(abs(v) for v in d_re + d_im)
            exponent = 11 - peak.bit_length()
            assert exponent == result.exponents[segment, hyp]
            x_re, x_im = fx.fft_block([v << (exponent + 5) for v in d_re],
                                      [v << (exponent + 5) for v in d_im], 32)
            for t in range(32):
                v_re = min(max((int(x_re[t]) + 2) >> 2, -32768), 32767)
                v_im = min(max((int(x_im[t]) + 2) >> 2, -32768), 32767)
                c = min((v_re * v_re + v_im * v_im) >> 13, (1 << 18) - 1)
                assert c == result.contributions[segment, hyp, t]
                if segment == 0:
                    cells[hyp][t] = c
                else:
                    low = min(rows[hyp], exponent)
                    cells[hyp][t] = (cells[hyp][t] >> 2 * (rows[hyp] - low)) + (c >> 2 * (exponent - low))
            rows[hyp] = exponent if segment == 0 else min(rows[hyp], exponent)
    scale = int(result.exponents.min())
    assert scale == result.dwell_scale
    final = [[cells[h][t] >> 2 * (rows[h] - scale) for t in range(32)] for h in range(384)]
    assert result.final.tolist() == final


# =============================================================================
# Reports
# =============================================================================
def test_report_beats_hand_worked():
    beats = fx.report_beats(None, tag=0x1234, status=fx.STATUS_LATE, start=0xDEADBEEF, sequence=263)
    assert len(beats) == 10
    assert beats[0] == 0xBBAC_0A07_1234_8000
    assert beats[1] == 0xDEADBEEF
    assert beats[2:] == [0] * 8
    short = fx.report_beats(None, tag=1, status=fx.STATUS_ABORTED, start=0, sequence=0, neighborhood=False)
    assert short == [0xBBAC_0500_0001_4000, 0, 0, 0, 0]
    with pytest.raises(ValueError):
        fx.report_beats(None, tag=1, status=fx.STATUS_DONE, start=0, sequence=0)


def test_report_round_trip():
    class Done:
        dwell_scale = 9
        detector = {"peak_hyp": 383, "peak_bin": 31, "peak_value": (1 << 24) - 1, "second_hyp": 1,
                    "second_bin": 17, "second_value": 12345, "sum": (1 << 38) - 1, "floor": 0xABCDEF,
                    "crossings": 12288, "detect": True, "neighbor": [1, 2, 3, 4, 5, 6, 7, 8, (1 << 24) - 9]}
    beats = fx.report_beats(Done(), tag=0xFFFF, status=fx.STATUS_DONE, start=77, sequence=255)
    assert beats[0] == 0xBBAC_0AFF_FFFF_2000
    assert beats[1] == (12288 << 36) | (9 << 32) | 77
    assert beats[2] == (383 << 32) | (31 << 24) | ((1 << 24) - 1)
    assert beats[4] == (0xABCDEF << 40) | ((1 << 38) - 1)
    assert beats[5] == (2 << 32) | 1 and beats[9] == (1 << 24) - 9
    fields = fx.parse_report(beats)
    assert fields["reserved"] == 0 and fields["beats"] == 10 and fields["sequence"] == 255
    for name, value in Done.detector.items():
        assert fields[name] == value, name
    assert fields["dwell_scale"] == 9 and fields["start"] == 77 and fields["start_code"] == 0xBBAC
    beats[3] |= 1 << 63
    assert fx.parse_report(beats)["reserved"] == 1 << 63
    short = fx.parse_report(fx.report_beats(Done(), 3, fx.STATUS_DONE, 5, 1, neighborhood=False))
    assert short["neighbor"] == [] and short["peak_value"] == (1 << 24) - 1 and short["beats"] == 5


# =============================================================================
# Statistics and stimulus
# =============================================================================
def test_threshold_words():
    assert st.threshold_word(1e-2, 1) == round(-math.log(1e-2) * 65536)
    assert st.threshold_word(0.5, 1) == round(math.log(2) * 65536)
    for pfa in (1e-1, 1e-2, 1e-4):
        # the chi-square form reduces to the Rayleigh form at K = 1
        assert abs(stats.chi2.isf(pfa, 2) / 2 - st.threshold_factor(pfa, 1)) < 1e-9
        for k in (1, 2, 8, 64):
            assert abs(st.false_alarm_rate(st.threshold_word(pfa, k), k) / pfa - 1) < 0.01


@pytest.mark.parametrize("k", [1, 4, 16])
def test_threshold_against_simulated_noise_cells(k):
    rng = np.random.default_rng(RNG_SEED + k)
    noise = rng.standard_normal((200000, k, 2))
    cells = (noise ** 2).sum(axis=-1).sum(axis=-1)
    mult = st.threshold_word(1e-2, k)
    rate = np.mean(cells * 65536 > mult * cells.mean())
    assert abs(rate / 1e-2 - 1) < 0.08


@pytest.mark.parametrize("k", [1, 3])
def test_detection_probability_against_simulation(k):
    rng = np.random.default_rng(RNG_SEED + 50 + k)
    snr = 4.0
    mult = st.threshold_word(1e-3, k)
    noise = (rng.standard_normal((100000, k)) + 1j * rng.standard_normal((100000, k))) / math.sqrt(2)
    cells = (np.abs(math.sqrt(snr) + noise) ** 2).mean(axis=-1)
    simulated = np.mean(cells * 65536 > mult)
    assert abs(st.detection_probability(mult, k, snr) - simulated) < 0.01
    if k == 1:
        noncentral = stats.ncx2.sf(mult / 65536 * 2, 2, 2 * snr)
        assert abs(noncentral - st.detection_probability(mult, 1, snr)) < 1e-9


def test_register_words():
    assert st.code_rate_word(2.046e6) == 1 << 30
    assert st.freq_word(16.368e6 / 4) == 1 << 30
    assert st.freq_word(-16.368e6 / 8) == -(1 << 29)
    assert st.doppler_rate_word(0.0) == 0
    assert abs(st.doppler_rate_word(1000.0) * 16.368e6 ** 2 / 2 ** 56 - 1000.0) < 0.01
    words = st.replica_words([1, 0, 1] + [0] * 29 + [1])
    assert words[0] == 0b101 and words[1] == 1 and len(words) == 64


def test_register_encoding_hand_worked():
    job = fx.Job(m=511, l=32, k=64, chip=2045, half=1, sec_pos=2045, sec_index=31, freq=-2, rate=-1,
                 code_rate=0xFFFFFFFF, sec_wipe=True, threshold=0xABCDEF, tag=0xBEEF, start=7,
                 immediate=False, slot=5)
    writes = dict(st.job_register_words(job))
    assert writes == {0x020: 0xBEEF, 0x024: 0x205, 0x028: 0x014001FF, 0x02C: 0x0FFFDFFD,
                      0x030: 0xFFFFFFFE, 0x034: 0xFFFFFF, 0x038: 0xFFFFFFFF, 0x03C: 0xABCDEF, 0x040: 7}
    job = fx.Job(m=32, l=16, k=1, immediate=True)
    assert dict(st.job_register_words(job))[0x028] == (1 << 16) | 32
    assert dict(st.job_register_words(job))[0x024] == 1 << 8
    slot = fx.SlotConfig(code=np.ones(130, dtype=np.int64), code_length=130, sec_code=[1, 0, 1],
                         sec_length=3, sec_chip_length=2046)
    writes = st.slot_register_words(7, slot)
    assert writes[:3] == [(0x170, 130), (0x174, 0b101), (0x178, (2046 << 16) | 3)]
    replica = dict(writes[3:])
    assert len(replica) == 64 and min(replica) == 0xF00 and max(replica) == 0xFFC
    assert replica[0xF00] == 0xFFFFFFFF and replica[0xF10] == 0b11 and replica[0xF14] == 0


def test_codes():
    code = st.random_code(511, 3)
    assert len(code) == 511 and set(np.unique(code)) == {0, 1}
    assert np.array_equal(code, st.random_code(511, 3))
    assert not np.array_equal(code[:127], st.random_code(127, 3))
    assert abs(code.mean() - 0.5) < 0.1
    secondary = st.random_secondary(5, 1)
    assert len(secondary) == 5 and 0 < secondary.sum() < 5
    with pytest.raises(ValueError):
        st.random_code(126, 0)


def test_expected_gain_hand_worked():
    assert abs(st.expected_gain_db(32, 16, 0.0) - 10 * math.log10(512)) < 1e-9
    half_bin = 16.368e6 / (32 * 16) / 2
    # sinc(1/2) = 2 / pi, and sinc(M Ts f) = sinc(1/32)
    expected = 10 * math.log10(512) + 20 * math.log10(2 / math.pi) + 20 * math.log10(np.sinc(1 / 32))
    assert abs(st.expected_gain_db(32, 16, half_bin) - expected) < 1e-9
    assert abs(st.expected_gain_db(32, 16, 3 * 2 * half_bin) - 10 * math.log10(512)
               - 20 * math.log10(np.sinc(3 / 16))) < 1e-9


def make_job(code_length, m, l, k, hypothesis, tau, carrier_hz, **fields):
    chip, half, sec_pos, sec_index = st.window_for_hypothesis(
        tau, hypothesis, code_length, fields.pop("sec_chip_length", 2046), fields.pop("sec_length", 1))
    return fx.Job(m=m, l=l, k=k, chip=chip, half=half, sec_pos=sec_pos, sec_index=sec_index,
                  freq=st.freq_word(carrier_hz), code_rate=st.code_rate_word(), **fields)


@pytest.mark.parametrize("m, l, bins", [(32, 16, 0.0), (32, 16, 0.25), (32, 16, 0.5), (32, 16, -3.5),
                                        (511, 32, 0.5), (511, 32, -15.0), (200, 16, 7.0)])
def test_float_model_gain_follows_expected_gain(m, l, bins):
    # signal and noise are run apart, so the gain carries no signal-noise cross term
    code = st.random_code(511, 3)
    slot = fx.SlotConfig(code=code, code_length=511)
    job = make_job(511, m, l, 1, 40, 100.0, -1e3)
    amplitude, sigma = 0.5, 2.0
    offset = bins * 16.368e6 / (m * l)
    noise = st.make_samples(job.samples, code, 511, amplitude=0.0, noise_sigma=sigma, seed=1, quantize=False)
    noise_power = fl.run_float_job(*noise, slot, job).power.mean()
    signal = st.make_samples(job.samples, code, 511, code_phase_chips=100.0, doppler_hz=-1e3 + offset,
                             amplitude=amplitude, noise_sigma=0.0, quantize=False)
    result = fl.run_float_job(*signal, slot, job)
    # at exactly half a bin the two bins are equal up to the carrier word's rounding
    assert result.peak_hyp == 40
    assert result.peak_bin in (int(np.floor(bins)) % l, int(np.ceil(bins)) % l)
    gain = 10 * math.log10(result.peak_value / noise_power / st.input_snr(amplitude, sigma))
    assert abs(gain - st.expected_gain_db(m, l, offset)) < 0.2


def test_stimulus_places_peak_on_hypothesis_and_bin():
    code = st.random_code(255, 9)
    slot = fx.SlotConfig(code=code, code_length=255)
    for tau, hypothesis, bins in [(12.5, 0, 5), (200.0, 383, -2), (3.0, 191, 0), (250.5, 7, -1)]:
        job = make_job(255, 32, 16, 1, hypothesis, tau, 3e3)
        samples = st.make_samples(job.samples, code, 255, code_phase_chips=tau,
                                  doppler_hz=3e3 + bins * 16.368e6 / 512, amplitude=3.0, noise_sigma=0.0)
        result = fx.run_job(*samples, slot, job)
        assert result.detector["peak_hyp"] == hypothesis
        assert result.detector["peak_bin"] == bins % 16
        # half-chip neighbors hold about half the amplitude, the rest depends on the chips
        column = result.final[hypothesis].argmax()
        neighbors = [result.final[h, column] for h in (hypothesis - 1, hypothesis + 1) if 0 <= h < 384]
        peak = result.detector["peak_value"]
        assert all(0.1 < value / peak < 0.5 for value in neighbors)


def test_secondary_wipe_recovers_gain():
    code = st.random_code(511, 5)
    secondary = np.array([0, 1, 1, 0])
    slot = fx.SlotConfig(code=code, code_length=511, sec_code=secondary, sec_length=4, sec_chip_length=2046)
    # 2,020 chips into a 2,046-chip secondary chip: a transition 26 chips (208 samples) into the job
    tau = 2020.0
    m, l = 32, 16
    samples = st.make_samples(m * l, code, 511, code_phase_chips=tau, amplitude=2.0, noise_sigma=0.0,
                              secondary=secondary, S=2046)
    gains = {}
    for wipe in (False, True):
        job = make_job(511, m, l, 1, 10, tau, 0.0, sec_chip_length=2046, sec_length=4, sec_wipe=wipe)
        assert (job.sec_pos, job.sec_index) == (2025, 0)
        fixed = fx.run_job(*samples, slot, job)
        floating = fl.run_float_job(*samples, slot, job)
        gains[wipe] = floating.peak_value
        assert fixed.detector["peak_hyp"] == 10
        error = fl.peak_error_db(fixed.detector["peak_value"], fixed.dwell_scale, floating.peak_value)
        assert abs(error) < 0.3
    # without the wipe the sign change inside dump 6 spreads the power over the bins
    assert 10 * math.log10(gains[True] / gains[False]) > 3.0


# =============================================================================
# Fixed point against float
# =============================================================================
@pytest.mark.parametrize("m, l, k, amplitude, sigma, bins",
                         [(32, 16, 1, 1.0, 2.0, 0.0), (64, 32, 3, 0.7, 2.0, 0.5),
                          (100, 16, 2, 1.0, 2.5, -4.25), (300, 32, 1, 0.3, 2.0, 9.0)])
def test_fixed_peak_within_budget_of_float(m, l, k, amplitude, sigma, bins):
    code = st.random_code(383, 11)
    slot = fx.SlotConfig(code=code, code_length=383)
    errors = []
    for seed in range(4):
        tau = 30.0 + 17 * seed
        job = make_job(383, m, l, k, 100 + seed, tau, 5e3, threshold=st.threshold_word(1e-2, k))
        samples = st.make_samples(job.samples, code, 383, code_phase_chips=tau,
                                  doppler_hz=5e3 + bins * 16.368e6 / (m * l), amplitude=amplitude,
                                  noise_sigma=sigma, seed=seed)
        fixed = fx.run_job(*samples, slot, job)
        floating = fl.run_float_job(*samples, slot, job)
        assert fixed.detector["detect"]
        assert fixed.detector["peak_hyp"] == 100 + seed
        errors.append(fl.peak_error_db(fixed.detector["peak_value"], fixed.dwell_scale, floating.peak_value))
        # cells well above the floor agree in scale as well
        strong = fixed.final > 20 * max(fixed.detector["floor"], 1)
        converted = fl.fixed_to_float_power(fixed.final[strong], fixed.dwell_scale)
        ratio = converted / floating.by_position()[strong]
        assert np.all(np.abs(10 * np.log10(ratio)) < 0.5)
    assert max(abs(error) for error in errors) < 0.3


def test_strong_signal_uses_block_exponent():
    code = st.random_code(255, 2)
    slot = fx.SlotConfig(code=code, code_length=255)
    job = make_job(255, 511, 32, 2, 50, 60.0, 0.0)
    samples = st.make_samples(job.samples, code, 255, code_phase_chips=60.0, doppler_hz=16.368e6 / 16352 * 3,
                              amplitude=12.0, noise_sigma=0.5, seed=4)
    fixed = fx.run_job(*samples, slot, job)
    floating = fl.run_float_job(*samples, slot, job)
    assert fixed.exponents[:, 50].max() == 0 and fixed.dwell_scale == 0
    assert fixed.exponents.max() >= 3
    assert fixed.detector["peak_hyp"] == 50 and fixed.detector["peak_bin"] == 3
    assert abs(fl.peak_error_db(fixed.detector["peak_value"], fixed.dwell_scale, floating.peak_value)) < 0.5
    assert int(fixed.final.max()) < 1 << 24


def test_noise_false_alarm_rate_of_fixed_point_model():
    crossings = cells = 0
    for seed in range(3):
        code = st.random_code(255, seed)
        slot = fx.SlotConfig(code=code, code_length=255)
        job = fx.Job(m=32, l=16, k=1, chip=200, freq=st.freq_word(3e3), threshold=st.threshold_word(1e-2, 1))
        samples = st.make_samples(job.samples, code, 255, amplitude=0.0, noise_sigma=2.0, seed=100 + seed)
        result = fx.run_job(*samples, slot, job)
        crossings += result.detector["crossings"]
        cells += 384 * 16
    assert cells >= 10000
    assert abs(crossings / cells / 1e-2 - 1) < 0.2


def test_report_of_a_job():
    code = st.random_code(127, 1)
    slot = fx.SlotConfig(code=code, code_length=127)
    job = make_job(127, 32, 16, 1, 20, 5.0, 0.0, tag=0x55, start=1000, threshold=st.threshold_word(1e-3, 1))
    samples = st.make_samples(job.samples, code, 127, code_phase_chips=5.0, amplitude=1.0, noise_sigma=1.0,
                              seed=2)
    result = fx.run_job(*samples, slot, job, fx.Options(neighborhood=False))
    fields = fx.parse_report(result.report_beats(sequence=4))
    assert fields["beats"] == 5 and fields["tag"] == 0x55 and fields["start"] == 1000
    assert fields["peak_hyp"] == 20 and fields["detect"]
    # a 127-chip code repeats 254 hypotheses later, so the second peak is the alias
    assert fields["second_hyp"] == 20 + 254 and fields["second_bin"] == fields["peak_bin"]
    assert len(list(result.power_cells())) == 384 * 16 and len(list(result.final_cells())) == 384 * 16


def test_make_samples_hand_worked():
    code = np.zeros(127, dtype=np.int64)
    code[[0, 125, 126]] = 1
    secondary = np.array([0, 1, 0])
    # tau starts half a chip before a secondary chip boundary at 2 x 2046 chips
    i, q = st.make_samples(12, code, 127, code_phase_chips=4091.5, amplitude=3.0, noise_sigma=0.0,
                           secondary=secondary, S=2046)
    assert 4091 % 127 == 27 and 4092 % 127 == 28
    assert list(q) == [0] * 12
    # samples 0 to 3 in chip 4091 (secondary chip 1), then chip 4092 (secondary chip 2)
    assert list(i) == [-3] * 4 + [3] * 8
    i, _ = st.make_samples(16, code, 127, code_phase_chips=125.0, amplitude=2.0, noise_sigma=0.0)
    # chips 125 and 126, 8 samples each, are both -1
    assert list(i) == [-2] * 16
    # chip 126, then the wrap to chip 0 (-1) and chips 1 and 2 (+1)
    i, _ = st.make_samples(32, code, 127, code_phase_chips=126.0, amplitude=2.0, noise_sigma=0.0)
    assert list(i) == [-2] * 16 + [2] * 16
    # a quarter of the sample rate turns the carrier by 90 degrees per sample
    i, q = st.make_samples(4, np.zeros(127), 127, doppler_hz=16.368e6 / 4, amplitude=5.0, noise_sigma=0.0)
    assert list(i) == [5, 0, -5, 0] and list(q) == [0, 5, 0, -5]
    # clipping to 4 bits
    i, _ = st.make_samples(8, np.zeros(127), 127, amplitude=20.0, noise_sigma=0.0)
    assert list(i) == [7] * 8
    i, _ = st.make_samples(8, np.ones(127, dtype=np.int64), 127, amplitude=20.0, noise_sigma=0.0)
    assert list(i) == [-8] * 8


def test_doppler_rate_word_tracks_a_chirp():
    n = 250000
    rate_hz_s = -30000.0
    i, q = st.make_samples(n, np.zeros(127), 127, doppler_hz=1500.0, doppler_rate_hz_s=rate_hz_s,
                           amplitude=1.0, noise_sigma=0.0, carrier_phase_rad=0.3, quantize=False)
    theta = fx.carrier_phase(n, st.freq_word(1500.0), st.doppler_rate_word(rate_hz_s))
    residual = np.unwrap(np.angle((i + 1j * q) * np.exp(-2j * np.pi * theta / 2 ** 32)))
    # the NCO word rounding leaves a small frequency and rate error only
    assert np.abs(residual - 0.3).max() < 2 * np.pi * 0.05
    theta = fx.carrier_phase(n, st.freq_word(1500.0), st.doppler_rate_word(rate_hz_s), doppler_rate=False)
    residual = np.unwrap(np.angle((i + 1j * q) * np.exp(-2j * np.pi * theta / 2 ** 32)))
    drift_cycles = 0.5 * rate_hz_s * (n / 16.368e6) ** 2
    assert abs((residual[-1] - residual[0]) / (2 * np.pi) - drift_cycles) < 0.05
