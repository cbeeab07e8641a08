# =============================================================================
# test_im_stimulus.py : self-checks of the front end signal generator
# =============================================================================

import math

import numpy as np
import pytest

from . import bba_im_model
from . import bba_im_stimulus as st

FS = st.SAMPLE_RATE_HZ


# =============================================================================
# Signals
# =============================================================================
def test_codes_are_seeded_and_balanced():
    first = st.random_code(1023, 3)
    assert np.array_equal(first, st.random_code(1023, 3))
    assert not np.array_equal(first, st.random_code(1023, 4))
    assert set(np.unique(first)) == {-1, 1}
    assert abs(int(first.sum())) < 4 * math.sqrt(1023)
    for length in (126, 1024):
        with pytest.raises(ValueError):
            st.random_code(length, 0)


def test_scene_is_deterministic_and_pairs_share_noise():
    scene = st.Scene(count=4096, noise_sigma=6.0, signal=st.Bpsk(st.random_code(127, 1)),
                     tones=[st.Tone(30.0, 1.5e6)], pulses=[st.PulsePairs(2700.0, 30.0, seed=2)], seed=5)
    first, second = scene.render(), scene.render()
    assert np.array_equal(first.i, second.i) and np.array_equal(first.q, second.q)
    clean = scene.render(without=("tones", "pulses"))
    assert np.array_equal(clean.components["noise"], first.components["noise"])
    assert np.array_equal(clean.components["signal"], first.components["signal"])
    assert "tones" not in clean.components and "pulses" not in clean.components
    other = st.Scene(count=4096, noise_sigma=6.0, seed=6).render()
    assert not np.array_equal(other.i, clean.i)


def test_noise_level_and_steps():
    scene = st.Scene(count=200_000, noise_sigma=10.0, noise_steps=[st.LevelStep(100_000, 20.0)])
    noise = scene.components()["noise"]
    before, after = noise[:100_000], noise[100_000:]
    assert np.std(before.real) == pytest.approx(10.0, rel=0.01)
    assert np.std(before.imag) == pytest.approx(10.0, rel=0.01)
    assert np.mean(np.abs(after) ** 2) / np.mean(np.abs(before) ** 2) == pytest.approx(100.0, rel=0.02)


def test_power_step_scales_every_component():
    scene = st.Scene(count=1000, noise_sigma=4.0, tones=[st.Tone(20.0, 1e6)], power_steps=[st.LevelStep(500, -20.0)])
    plain = st.Scene(count=1000, noise_sigma=4.0, tones=[st.Tone(20.0, 1e6)])
    stepped, reference = scene.components(), plain.components()
    for name in ("noise", "tones"):
        assert np.allclose(stepped[name][:500], reference[name][:500])
        assert np.allclose(stepped[name][500:], reference[name][500:] * 0.1)


def test_tone_level_and_frequency():
    noise_sigma = 8.0
    tone = st.Tone(40.0, -3.25e6, phase=0.3)
    numbers = np.arange(8192)
    values = tone.render(numbers, noise_sigma)
    assert np.mean(np.abs(values) ** 2) == pytest.approx(2.0 * noise_sigma ** 2 * 1e4, rel=1e-9)
    estimate = st.tone_amplitude(values, numbers, tone.offset_hz)
    assert abs(estimate) == pytest.approx(st.level_amplitude(40.0, noise_sigma), rel=1e-9)
    assert np.angle(estimate) / (2 * np.pi) == pytest.approx(0.3, abs=1e-9)
    assert st.tone_residual_db(values, numbers, tone, noise_sigma) == pytest.approx(0.0, abs=1e-6)

    # a tone 10 kHz away projects to almost nothing over 8,192 samples
    far = st.Tone(40.0, -3.25e6 + 1e5)
    assert st.tone_residual_db(far.render(numbers, noise_sigma), numbers, tone, noise_sigma) < -30.0


def test_post_correlation_snr_follows_cn0():
    signal = st.Bpsk(st.random_code(1023, 7), cn0_dbhz=45.0, offset_hz=2500.0, code_phase=100.5)
    scene = st.Scene(count=20 * st.SAMPLES_PER_MS, noise_sigma=8.0, signal=signal, seed=3)
    values = scene.components()
    total = values["noise"] + values["signal"]
    numbers = np.arange(scene.count)
    measured = 10 * math.log10(st.post_correlation_snr(total, numbers, signal))
    assert measured == pytest.approx(10 * math.log10(st.theory_snr(signal)), abs=0.8)

    # the clean signal correlates to its amplitude times the block length, and
    # the shifted codes see it only at the sidelobe level of a random code
    true, noise = st.correlations(values["signal"], numbers, signal)
    assert np.allclose(np.abs(true), signal.amplitude(8.0) * st.SAMPLES_PER_MS, rtol=1e-9)
    assert np.mean(np.abs(noise) ** 2) < 3.0 / len(signal.code) * np.mean(np.abs(true) ** 2)


def test_paired_loss_of_plain_quantization_is_small():
    signal = st.Bpsk(st.random_code(511, 2), cn0_dbhz=45.0)
    scene = st.Scene(count=8 * st.SAMPLES_PER_MS, noise_sigma=8.0, signal=signal, seed=9)
    rendered = scene.render()
    numbers = np.arange(scene.count)
    quantized = rendered.i + 1j * rendered.q
    loss = st.snr_loss_db(quantized, rendered.total, numbers, signal)
    assert abs(loss) < 0.1


# =============================================================================
# Pulses
# =============================================================================
def test_dme_pair_shape():
    noise_sigma = 5.0
    pairs = st.PulsePairs(rate_hz=2700.0, peak_db=40.0, offset_hz=0.0, seed=1)
    count = 40_000
    envelope = np.abs(pairs.render(count, noise_sigma))
    centre = pairs.starts(count)[0]
    peak = st.level_amplitude(40.0, noise_sigma)
    middle = int(round(centre))
    assert envelope[middle] == pytest.approx(peak, rel=1e-3)

    # half-amplitude width and spacing, interpolated between samples
    near = envelope[middle - 200:middle + 400]
    above = np.nonzero(near >= peak / 2)[0]
    first_run = above[above < 200 + 100]
    width = (first_run[-1] - first_run[0] + 1) / FS
    assert width == pytest.approx(st.DME_WIDTH_S, abs=1.5 / FS)
    second = middle + int(round(st.DME_SPACING_S * FS))
    assert envelope[second] == pytest.approx(peak, rel=2e-3)


def test_dme_pair_rate():
    pairs = st.PulsePairs(rate_hz=2700.0, peak_db=40.0, seed=4)
    count = int(10 * FS)
    starts = pairs.starts(count)
    assert len(starts) / 10.0 == pytest.approx(2700.0, rel=0.03)
    assert np.min(np.diff(starts)) > st.DME_SPACING_S * FS


def test_rect_pulse():
    pulse = st.RectPulse(start=100, length=50, peak_db=20.0)
    values = pulse.render(300, 2.0)
    assert np.count_nonzero(values) == 50
    assert np.allclose(np.abs(values[100:150]), st.level_amplitude(20.0, 2.0))
    assert st.blanked_energy_fraction(values, np.arange(300) < 125) == pytest.approx(0.5)


# =============================================================================
# Quantization
# =============================================================================
def test_quantization_rounds_and_clips():
    values = np.array([0.5, -0.5, 1.49, -1.5, 3000.0, -3000.0, 2046.6, -2048.4]) * (1 + 1j)
    i, q = st.quantize(values)
    assert list(i) == [1, 0, 1, -1, 2047, -2048, 2047, -2048]
    assert np.array_equal(i, q)
    quiet = st.Scene(count=100, noise_sigma=1000.0, tones=[st.Tone(0.0, 0.0)]).render(without=("noise",))
    assert quiet.clips == 0 and np.all(quiet.i == 1414)
    loud = st.Scene(count=100, noise_sigma=1000.0, seed=2).render()
    assert loud.clips == np.count_nonzero(np.abs(loud.i + 0.5) > 2047) + np.count_nonzero(np.abs(loud.q + 0.5) > 2047)
    assert loud.clips > 0


# =============================================================================
# Arrivals
# =============================================================================
def test_arrival_patterns():
    regular = st.regular_cycles(100, start=3)
    assert np.all(np.diff(regular) == st.SWEEP_CYCLES) and regular[0] == 3

    bunched = st.bunched_cycles(20, burst=5)
    assert list(bunched[:6]) == [0, 1, 2, 3, 4, 5 * st.SWEEP_CYCLES]
    assert bunched[-1] < 20 * st.SWEEP_CYCLES

    stopped = st.stopped_cycles(10, stop_after=4, gap=1000)
    assert stopped[4] - stopped[3] == st.SWEEP_CYCLES + 1000

    jittered = st.jittered_cycles(1000, seed=1)
    assert np.all(np.diff(jittered) > 0)
    assert np.all(jittered // st.SWEEP_CYCLES == np.arange(1000))

    arrival_list = st.arrivals(bunched, range(20), range(20, 40))
    assert arrival_list[1] == (1, 1, 21)
    assert st.sample_index(arrival_list)[5 * st.SWEEP_CYCLES] == 5
    with pytest.raises(ValueError):
        st.arrivals([5, 5], [0, 0], [0, 0])


# =============================================================================
# Register words and playback
# =============================================================================
def test_gain_and_zero_words():
    for value in (1.0, 0.1413, 3.7, 2.0 ** -16, 1000.0):
        mantissa, shift = st.gain_fields(value)
        assert mantissa >> 15 == 1 and 0 <= shift <= 31
        assert st.gain_value(mantissa, shift) == pytest.approx(value, rel=2 ** -15)
    assert st.gain_fields(1.0) == (0x8000, 15)
    for offset in (-6e6, -1e6, 0.0, 1e6, 4.092e6, 6e6):
        real, imag = st.zero_fields(offset)
        assert real * real + imag * imag <= 1 << 28
        assert st.zero_offset_hz(real, imag) == pytest.approx(offset, abs=200.0)


def test_settings_words_hold_reset_values():
    words = dict(st.Settings().words())
    assert words[st.REG_BLANK_CTRL] == 0x020C0A00
    assert words[st.REG_BLANK_THRESHOLD] == 0x0800
    assert words[st.REG_BLANK_POST] == 32
    assert words[st.REG_AGC_CTRL] == 0x04050A01
    assert words[st.REG_AGC_TARGET] == 0x3753
    assert words[st.REG_GAIN] == 0x000F8000
    assert words[st.REG_GAIN_MIN] == 0x001F8000
    assert words[st.REG_GAIN_MAX] == 0x00098000
    assert words[st.REG_MON_CTRL] == 16
    for stage in range(4):
        assert words[st.reg_notch_ctrl(stage)] == 0x00080660
        assert words[st.reg_notch_ratio(stage)] == 0x01400180
        assert words[st.reg_notch_zero(stage)] == 0


class _Recorder:
    def __init__(self):
        self.calls = []

    def sample(self, cycle, part_i, part_q):
        self.calls.append(("sample", cycle))

    def apb(self, cycle, write, addr, data=0, strobe=0xF):
        self.calls.append(("apb", cycle))
        return 0, False

    def advance(self, cycle):
        self.calls.append(("advance", cycle))


def test_play_orders_samples_before_transfers():
    recorder = _Recorder()
    arrival_list = st.arrivals([0, 24, 48], [1, 2, 3], [0, 0, 0])
    transfers = [st.Transfer(24, True, st.REG_COMMIT, 1), st.Transfer(10, False, st.REG_STATUS)]
    answers = st.play(recorder, arrival_list, transfers, end=1000)
    assert recorder.calls == [("sample", 0), ("apb", 10), ("sample", 24), ("apb", 24), ("sample", 48),
                              ("advance", 1000)]
    assert answers[0][0] is transfers[0] and answers[1][1:] == (0, False)


# =============================================================================
# Ingress and lockout rules
# =============================================================================
def test_fifo_rule_by_hand():
    # four in a row wait, the fifth in the next cycle is lost
    assert st.expected_sweeps([1, 2, 3, 4, 5]) == [24, 48, 72, 96, None]
    # a sweep in the arrival cycle frees a place first
    assert st.expected_sweeps([21, 22, 23, 24, 25]) == [24, 48, 72, 96, 120]
    assert st.expected_sweeps([0]) == [24]
    assert st.output_cycles([0, 30]) == [24 + st.LATENCY_CYCLES, 48 + st.LATENCY_CYCLES]


def test_fifo_rule_matches_the_model():
    for seed in range(4):
        rng = np.random.default_rng(seed)
        cycles = np.cumsum(rng.choice([1, 1, 2, 24, 40, 90], size=400))
        model = bba_im_model.ImModel()
        st.play(model, st.arrivals(cycles, np.zeros(400), np.zeros(400)))
        sweeps = st.expected_sweeps(cycles)
        assert [record.sweep for record in model.records] == [sweep for sweep in sweeps if sweep is not None]
        assert model.lost == sweeps.count(None) > 0


def test_lockout_rule_and_banks():
    assert st.accepted_commits([10, 585, 586, 1161, 1162, 1800]) == [True, False, True, False, True, True]

    class Record:
        def __init__(self, arrival, bank):
            self.arrival, self.bank = arrival, bank

    records = [Record(5, 0), Record(10, 0), Record(11, 1), Record(30, 0)]
    assert st.bank_errors(records, [10, 20]) == []
    assert st.bank_errors(records, [9, 20]) == [1]
