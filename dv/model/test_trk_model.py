# =============================================================================
# test_trk_model.py : self-checks of the tracking models
# =============================================================================

import math
import time
from fractions import Fraction

import numpy as np
import pytest

from . import bba_model as acq
from . import bba_trk_float_model as fl
from . import bba_trk_model as tm
from . import bba_trk_stimulus as st

RNG_SEED = 20261221
FS = st.SAMPLE_RATE_HZ
WORD = 1 << 32


# =============================================================================
# Helpers
# =============================================================================
def channel_base(channel: int) -> int:
    return tm.REG_CHANNEL + tm.CHANNEL_STRIDE * channel


def write_ok(model, addr, data, **options):
    refused = model.apb_write(addr, data, **options)
    assert not refused, f"write of {data:#x} to {addr:#06x} refused"


def program_slot(model, index: int, slot: tm.SlotCfg, **options):
    write_ok(model, tm.REG_SLOT_CFG + 8 * index, slot.cfg_word(), **options)
    write_ok(model, tm.REG_SLOT_SEC_CODE + 8 * index, slot.sec_code, **options)
    for word, value in enumerate(slot.code_words()):
        write_ok(model, tm.REG_CODE + 256 * index + 4 * word, value, **options)


def program_profile(model, index: int, coeffs, **options):
    for i, coeff in enumerate(coeffs):
        write_ok(model, tm.REG_PROFILE_STAGE + 4 * i, coeff.word(), **options)
    write_ok(model, tm.REG_PROFILE_COMMIT, index, **options)


def program_channel(model, channel: int, cfg: tm.ChanCfg, run: tm.RunCfg, **options):
    for offset, value in cfg.words() + run.words():
        write_ok(model, channel_base(channel) + offset, value, **options)


def start(model, channel: int, timed: bool = False, **options) -> bool:
    command = tm.COMMAND_START | (tm.COMMAND_TIMED if timed else 0)
    return model.apb_write(channel_base(channel), command, **options)


def dumps_of(records, channel=None):
    return [r for r in records if r["KIND"] == tm.KIND_DUMP and (channel is None or r["CHANNEL"] == channel)]


def zero_slot(length=127):
    return tm.SlotCfg(length=length, chips=np.zeros(length, dtype=np.uint8))


# =============================================================================
# Per-sample reference of the channel steps
# =============================================================================
_sine, _cosine = acq.sine_cosine(np.arange(256, dtype=np.int64) << 24)
SINE_BY_INDEX, COSINE_BY_INDEX = _sine.tolist(), _cosine.tolist()


def nearest_sixteenth(value, odd):
    low, rest = divmod(value, 16)
    return low + (rest > 8 or (rest == 8 and not odd))


class ReferenceChannel:
    """Steps 1 to 11 and the dump, one sample at a time.

    The mix uses the acquisition model's sine table and rounding. Loop words
    are handed in from outside, so that this checks channel processing alone.
    """

    def __init__(self, cfg: tm.ChanCfg, slot: tm.SlotCfg, n: int, if_word: int):
        self.cfg, self.slot, self.n, self.if_word = cfg, slot, n, if_word
        self.F = cfg.carrier * (1 << 24)
        self.R = cfg.rate
        self.phase = 0
        self.c, self.f, self.E, self.s = cfg.chip, cfg.frac, cfg.epoch, cfg.sec_index
        self.O = self.Wl = self.Vl = 0
        self.acc = [0] * 6
        self.sat = [False] * 3
        self.lost = False
        self.aid = None
        self.update = None

    def chip(self, k):
        return int(self.slot.chips[k % self.slot.length])

    def step(self, number, xi, xq, gap):
        if self.aid and tm.to_signed(number - self.aid[0], 32) >= 0:
            self.F, self.R, self.O = self.aid[1] * (1 << 24), self.aid[2], self.aid[3]
            self.aid = None
        if self.update and tm.to_signed(number - self.update[0], 32) >= 0:
            self.Wl, self.Vl = self.update[1], self.update[2]
            self.update = None
        w = tm.to_signed(self.F // (1 << 24) + self.Wl, 32)

        index = (self.phase % WORD) >> 24
        sine, cosine = SINE_BY_INDEX[index], COSINE_BY_INDEX[index]
        odd = number % 2
        yi = max(-32, min(31, nearest_sixteenth(xi * cosine + xq * sine, odd)))
        yq = max(-32, min(31, nearest_sixteenth(xq * cosine - xi * sine, odd)))

        d = tm.to_signed(w - self.if_word, 32)
        a = math.floor(Fraction(self.cfg.ratio * d, 1 << 24) + Fraction(1, 2))
        v = max(0, min(1 << 30, self.cfg.code_word + self.O + self.Vl + a))

        h = self.cfg.spacing
        sec = self.slot.sec_code >> self.s & 1
        chips = [self.chip(self.c + 1) if self.f + h >= WORD else self.chip(self.c), self.chip(self.c),
                 self.chip(self.c - 1) if self.f < h else self.chip(self.c)]
        for k, chip in enumerate(chips):
            r = -1 if chip ^ sec else 1
            for part, y in ((0, yi), (1, yq)):
                total = self.acc[2 * k + part] + y * r
                if total > tm.ACC_MAX or total < tm.ACC_MIN:
                    self.sat[k] = True
                self.acc[2 * k + part] = max(tm.ACC_MIN, min(tm.ACC_MAX, total))

        self.phase = (self.phase + w) % (1 << 64)
        self.F = tm.to_signed(self.F + self.R, 56)
        self.f += v
        epoch = False
        if self.f >= WORD:
            self.f -= WORD
            self.c += 1
            if self.c == self.slot.length:
                self.c = 0
                epoch = True
                self.E = (self.E + 1) % WORD
                self.s = (self.s + 1) % self.slot.sec_length
        self.lost = self.lost or gap

        if epoch and self.E % self.n == 0:
            dump = {"DUMP_SAMPLE": number, "EPOCH": self.E, "SEC_INDEX": self.s,
                    "IE": self.acc[0], "QE": self.acc[1], "IP": self.acc[2], "QP": self.acc[3],
                    "IL": self.acc[4], "QL": self.acc[5], "SAT_E": int(self.sat[0]),
                    "SAT_P": int(self.sat[1]), "SAT_L": int(self.sat[2]),
                    "SAMPLE_LOST": int(self.lost), "CARRIER_PHASE": self.phase % WORD,
                    "CARRIER_CYCLES": self.phase >> 32, "CODE_FRAC": self.f}
            self.acc, self.sat, self.lost = [0] * 6, [False] * 3, False
            return dump
        return None


# =============================================================================
# CORDIC, normalization and terms
# =============================================================================
CORDIC_GAIN = math.prod(math.sqrt(1.0 + 2.0 ** (-2 * i)) for i in range(16))


def random_pairs(rng, count, low, high):
    radius = rng.uniform(low, high, count)
    angle = rng.uniform(-math.pi, math.pi, count)
    x = np.clip(np.round(radius * np.cos(angle)), -32768, 32767).astype(np.int64)
    y = np.clip(np.round(radius * np.sin(angle)), -32768, 32767).astype(np.int64)
    return x, y


def angle_error(angle, reference_cycles):
    return (angle - reference_cycles * 65536.0 + 32768.0) % 65536.0 - 32768.0


@pytest.mark.parametrize("low, high", [(2 ** 14, 2 ** 15 * 1.414), (2 ** 8, 2 ** 14), (4, 256)])
def test_cordic_matches_atan2_and_hypot(low, high):
    rng = np.random.default_rng([RNG_SEED, int(low)])
    x, y = random_pairs(rng, 4000, low, high)
    radius = np.hypot(x, y)
    keep = radius > 0
    x, y, radius = x[keep], y[keep], radius[keep]

    # rounding of the output plus 8 input LSBs of tangential error over the rotations
    bound = 1.0 + 8.0 * 65536.0 / (2.0 * math.pi * radius)

    angle, magnitude = tm.cordic(x, y, True)
    error = angle_error(angle, np.arctan2(y, x) / (2 * math.pi))
    assert np.all(np.abs(error) <= bound)
    assert np.all(np.abs(magnitude - CORDIC_GAIN * radius) <= 16.0)
    if low >= 2 ** 14:
        assert np.mean(np.abs(error)) < 1.0

    # data mode folds the left half plane onto the right one
    angle, magnitude_data = tm.cordic(x, y, False)
    nonzero_x = x != 0
    folded = np.where(nonzero_x, np.arctan(y / np.where(nonzero_x, x, 1)), np.sign(y) * math.pi / 2)
    error = angle_error(angle, folded / (2 * math.pi))
    assert np.all(np.abs(error) <= bound)
    assert np.all(np.abs(angle) <= 16384 + bound)
    assert np.array_equal(magnitude_data, magnitude)


def test_cordic_scalar_equals_vector_and_special_inputs():
    rng = np.random.default_rng(RNG_SEED)
    x, y = random_pairs(rng, 200, 1, 40000)
    angle, magnitude = tm.cordic(x, y, True)
    for k in range(len(x)):
        assert tm.cordic(int(x[k]), int(y[k]), True) == (angle[k], magnitude[k])
    assert tm.cordic(0, 0, True) == (0, 0)
    assert tm.cordic(0, 0, False) == (0, 0)

    # negative real axis: half a cycle in pilot mode, zero in data mode
    angle, _ = tm.cordic(-20000, 0, True)
    assert abs(angle_error(angle, 0.5)) <= 2
    angle, _ = tm.cordic(-20000, 0, False)
    assert abs(angle) <= 2
    angle, _ = tm.cordic(-32768, -32768, True)
    assert abs(angle_error(angle, -0.375)) <= 2


def test_cordic_table():
    for i, entry in enumerate(tm.CORDIC_TABLE):
        exact = 2 ** 20 * math.atan(2.0 ** -i) / (2 * math.pi)
        assert abs(entry - exact) <= 0.5
    assert tm.CORDIC_TABLE[0] == 131072


def test_normalize_common_shift():
    rng = np.random.default_rng(RNG_SEED)
    for _ in range(2000):
        bits = int(rng.integers(0, 27))
        values = [int(v) for v in rng.integers(-(1 << bits), (1 << bits), size=8)] if bits else [0] * 8
        shifted, shift = tm.normalize(values)
        largest = max(abs(v) for v in values)
        assert shift == max(0, largest.bit_length() - 15)
        assert all(-32768 <= v <= 32767 for v in shifted)
        assert all(s == math.floor(v / 2 ** shift) for s, v in zip(shifted, values))
    assert tm.normalize([-(1 << 25), 5]) == ([-(1 << 14), 0], 11)
    assert tm.normalize([0, 0]) == ([0, 0], 0)


def test_term_is_exact_floor_of_product():
    rng = np.random.default_rng(RNG_SEED)
    for _ in range(3000):
        e = int(rng.integers(-32768, 32768))
        mantissa = int(rng.integers(0, 65536))
        shift = int(rng.integers(16, 64))
        exact = Fraction(e * mantissa, 1) * Fraction(2) ** (32 - shift)
        assert tm.term(e, mantissa, shift) == math.floor(exact)


# =============================================================================
# Mixer and aiding term
# =============================================================================
def test_mixer_matches_acquisition_model():
    rng = np.random.default_rng(RNG_SEED)
    count = 20000
    i = rng.integers(-8, 8, count)
    q = rng.integers(-8, 8, count)
    phase = rng.integers(0, WORD, count, dtype=np.int64)
    for first in (0, 1, WORD - 3):
        yi, yq = tm.mix(i, q, phase, (first + np.arange(count)) & (WORD - 1))
        ref_i, ref_q = acq.mix(i, q, phase, first_sample=first)
        assert np.array_equal(yi, ref_i) and np.array_equal(yq, ref_q)


def test_mixer_tie_rounding_by_sample_parity():
    # cos 40 at phase 0, so 7 x 40 / 16 = 17.5 is a tie
    yi, yq = tm.mix([7, 7, -7, -7], [0, 0, 0, 0], [0, 0, 0, 0], [10, 11, 10, 11])
    assert list(yi) == [18, 17, -17, -18]
    assert list(yq) == [0, 0, 0, 0]


def aided_code_fraction(cfg, if_word, count):
    """Exact code phase after count samples of a constant carrier word."""
    w = tm.to_signed(cfg.carrier, 32)
    d = tm.to_signed(w - if_word, 32)
    aiding = math.floor(Fraction(cfg.ratio * d, 1 << 24) + Fraction(1, 2))
    v = max(0, min(1 << 30, cfg.code_word + aiding))
    return cfg.frac + count * v, v


@pytest.mark.parametrize("ratio, doppler", [(0xFFFFFF, -2_000_000), (10894, 5000), (12345, -777)])
def test_aiding_term_against_rational_arithmetic(ratio, doppler):
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, zero_slot(127))
    if_word = st.carrier_word(st.IF_HZ)
    write_ok(model, tm.REG_IF_WORD, if_word & (WORD - 1))
    cfg = tm.ChanCfg(code_word=st.code_word(st.CHIP_RATE_HZ), ratio=ratio, carrier=if_word + doppler,
                     frac=123456789)
    program_channel(model, 0, cfg, tm.RunCfg(n=1, carrier_open=1, code_open=1))
    assert not start(model, 0)
    model.port_samples(0, np.zeros(6000, dtype=np.int64), np.zeros(6000, dtype=np.int64))
    dumps = dumps_of(model.records())
    assert dumps
    for record in dumps:
        count = record["DUMP_SAMPLE"] - 8 + 1
        total, v = aided_code_fraction(cfg, if_word, count)
        assert total % WORD == record["CODE_FRAC"]
        assert (total >> 32) // 127 == record["EPOCH"]


# =============================================================================
# Carrier and code NCOs in closed form
# =============================================================================
@pytest.mark.parametrize("carrier", [0x12345678, -0x0FEDCBA9, 7])
def test_carrier_phase_of_constant_word(carrier):
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, zero_slot(131))
    cfg = tm.ChanCfg(code_word=1 << 29, carrier=carrier)
    program_channel(model, 0, cfg, tm.RunCfg(n=1, carrier_open=1, code_open=1))
    assert not start(model, 0, count=0)
    model.port_samples(0, np.ones(8000, dtype=np.int64), np.zeros(8000, dtype=np.int64))
    dumps = dumps_of(model.records())
    assert len(dumps) == 7
    for record in dumps:
        count = record["DUMP_SAMPLE"] - 8 + 1
        wide = (count * carrier) % (1 << 64)
        assert record["CARRIER_PHASE"] == wide % WORD
        assert record["CARRIER_CYCLES"] == wide >> 32


def test_carrier_phase_with_rate():
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, zero_slot(131))
    carrier, rate = 0x0FFFFFF0, -0x7FFFFF
    cfg = tm.ChanCfg(code_word=1 << 29, carrier=carrier, rate=rate)
    program_channel(model, 0, cfg, tm.RunCfg(n=1, carrier_open=1, code_open=1))
    assert not start(model, 0)
    model.port_samples(0, np.ones(5000, dtype=np.int64), np.zeros(5000, dtype=np.int64))
    dumps = dumps_of(model.records())
    assert dumps
    for record in dumps:
        count = record["DUMP_SAMPLE"] - 8 + 1
        total = 0
        for j in range(count):
            frequency = (carrier << 24) + j * rate
            total += frequency >> 24
        total %= 1 << 64
        assert (record["CARRIER_CYCLES"] << 32 | record["CARRIER_PHASE"]) == total


@pytest.mark.parametrize("n, epoch, length, sec_length, sec_index", [(1, 0, 127, 1, 0), (3, 1, 200, 5, 4),
                                                                   (4, 6, 511, 32, 31)])
def test_code_epochs_and_dump_samples(n, epoch, length, sec_length, sec_index):
    model = tm.TrkModel(channel_count=2)
    slot = tm.SlotCfg(length=length, sec_length=sec_length, sec_code=0x5A5A5A5A,
                      chips=st.random_code(length, 3))
    program_slot(model, 5, slot)
    chip, frac, word = 17, 0x9ABCDEF0, 0x3FFF_0001
    cfg = tm.ChanCfg(slot=5, chip=chip, frac=frac, code_word=word, epoch=epoch, sec_index=sec_index,
                     start_time=100)
    program_channel(model, 1, cfg, tm.RunCfg(n=n, carrier_open=1, code_open=1))
    assert not start(model, 1, timed=True)
    total = 120000
    model.port_samples(0, np.zeros(total, dtype=np.int64), np.zeros(total, dtype=np.int64))
    dumps = dumps_of(model.records())

    # epoch k comes on the first sample j whose code phase reaches k periods
    expected = []
    k = 1
    while True:
        needed = ((k * length - chip) << 32) - frac
        j = -(-needed // word) - 1
        if 100 + j >= total:
            break
        if (epoch + k) % n == 0:
            expected.append((100 + j, epoch + k, (sec_index + k) % sec_length, (frac + (j + 1) * word) % WORD))
        k += 1
    assert len(expected) >= 5
    assert [(r["DUMP_SAMPLE"], r["EPOCH"], r["SEC_INDEX"], r["CODE_FRAC"]) for r in dumps] == expected
    assert all(r["N"] == n for r in dumps)


def test_correlation_of_known_code():
    length = 255
    code = st.random_code(length, 9)
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, tm.SlotCfg(length=length, chips=code))

    # carrier word 0 leaves the phase at 0, where cos is 40 and sin is 0
    cfg = tm.ChanCfg(code_word=1 << 29, spacing=1 << 30)
    program_channel(model, 0, cfg, tm.RunCfg(n=2, carrier_open=1, code_open=1))
    assert not start(model, 0, count=0)
    samples = 8 + 3 * 8 * length
    chip_of_sample = (np.arange(samples) - 8) // 8
    sign = 1 - 2 * code[chip_of_sample % length].astype(np.int64)
    i = 4 * sign
    q = -3 * sign
    i[:8], q[:8] = 0, 0
    model.port_samples(0, i, q)
    dumps = dumps_of(model.records())
    assert len(dumps) == 1
    record = dumps[0]
    span = 2 * 8 * length
    assert record["DUMP_SAMPLE"] == 8 + span - 1

    # yi = 4 x 40 / 16 = 10, yq = -3 x 40 / 16 = -7.5, rounded by parity
    assert record["IP"] == 10 * span
    assert record["QP"] == -7 * (span // 2) - 8 * (span // 2)

    # early and late move a quarter chip, so they miss two of eight samples at every transition
    transitions = int(np.sum(code != np.roll(code, 1)))
    assert record["IE"] == 10 * (span - 2 * 2 * 2 * transitions)
    assert record["IL"] == record["IE"]


# =============================================================================
# Vectorized processing against the per-sample reference
# =============================================================================
def test_channels_match_per_sample_reference():
    rng = np.random.default_rng(RNG_SEED)
    length = 127
    model = tm.TrkModel(channel_count=3)
    slots = [tm.SlotCfg(length=length, sec_length=5, sec_code=0b10110, chips=st.random_code(length, 1)),
             tm.SlotCfg(length=length, chips=st.random_code(length, 2))]
    for index, slot in enumerate(slots):
        program_slot(model, index, slot)
    if_word = st.carrier_word(st.IF_HZ)
    write_ok(model, tm.REG_IF_WORD, if_word)
    program_profile(model, 0, tm.profile_coefficients(0, 20, 2, 0.0005))
    program_profile(model, 1, tm.profile_coefficients(25, 5, 1, 0.0005))
    cfgs = [tm.ChanCfg(tag=11, slot=0, pilot=1, chip=5, frac=0x80000000, sec_index=3,
                       code_word=st.code_word(2.046e6 + 700), ratio=st.ratio_word(1 / 770),
                       spacing=st.spacing_word(0.3), epoch=1, carrier=if_word + 300000, rate=-50000),
            tm.ChanCfg(tag=12, slot=1, code_word=st.code_word(2.046e6), ratio=st.ratio_word(1 / 1540),
                       carrier=if_word - 123456, rate=80000, chip=100)]
    runs = [tm.RunCfg(n=2, pull_profile=0, lock_profile=1, promote=3, freq_level=2000, filter_shift=2),
            tm.RunCfg(n=1, pull_profile=1, lock_profile=1, filter_shift=1)]
    for channel in range(2):
        program_channel(model, channel, cfgs[channel], runs[channel])
    assert not start(model, 0)
    write_ok(model, channel_base(1) + tm.CH_START_TIME, 50)
    assert not start(model, 1, timed=True)

    # a strong noisy signal, an aiding commit, and two lost samples
    total = 40000
    i = rng.integers(-8, 8, total)
    q = rng.integers(-8, 8, total)
    lost = {9000, 9001, 21000}
    aid = (15000, if_word + 250000, -20000, 3000)
    references = [ReferenceChannel(cfgs[0], slots[0], 2, if_word), ReferenceChannel(cfgs[1], slots[1], 1, if_word)]
    starts = [8, 50]
    position = 0
    for stop in (12000, total):
        for number in range(position, stop):
            if number in lost:
                model.port_lost(number)
            else:
                model.port_sample(number, int(i[number]), int(q[number]))
        position = stop
        if stop == 12000:
            write_ok(model, tm.REG_AID_CARRIER, aid[1] & (WORD - 1), count=stop)
            write_ok(model, tm.REG_AID_RATE, aid[2] & 0xFFFFFF, count=stop)
            write_ok(model, tm.REG_AID_CODE, aid[3], count=stop)
            write_ok(model, tm.REG_AID_TIME, aid[0], count=stop)
            write_ok(model, channel_base(0), tm.COMMAND_AID, count=stop)
    records = model.records()

    for channel, reference in enumerate(references):
        model_dumps = dumps_of(records, channel)
        reference.aid = aid if channel == 0 else None
        by_sample = {r["DUMP_SAMPLE"]: r for r in model_dumps}
        expected = []
        gap = False
        for number in range(starts[channel], total):
            if number in lost:
                gap = True
                continue
            dump = reference.step(number, int(i[number]), int(q[number]), gap)
            gap = False
            if dump:
                expected.append(dump)
                record = by_sample.get(number)
                assert record is not None, f"channel {channel} has no dump at {number}"
                reference.update = ((number + 128) % WORD, record["CARRIER_LOOP"], record["CODE_LOOP"])
        assert len(expected) == len(model_dumps) >= 15
        for dump, record in zip(expected, model_dumps):
            assert {key: record[key] for key in dump} == dump
        assert any(r["SAMPLE_LOST"] for r in model_dumps)
        assert any(r["CARRIER_LOOP"] != 0 for r in model_dumps)
        assert any(r["CODE_LOOP"] != 0 for r in model_dumps)


def test_accumulator_saturation():
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, zero_slot(127))
    total = 1_750_000
    word = -(-(127 << 32) // (total - 100))
    cfg = tm.ChanCfg(code_word=word, spacing=0)
    program_channel(model, 0, cfg, tm.RunCfg(n=1, carrier_open=1, code_open=1))
    assert not start(model, 0)
    samples = np.full(total, -8, dtype=np.int64)
    model.port_samples(0, samples, np.zeros(total, dtype=np.int64))
    (record,) = dumps_of(model.records())
    count = record["DUMP_SAMPLE"] - 8 + 1
    assert count * 20 > 1 << 25
    assert record["IP"] == record["IE"] == record["IL"] == -(1 << 25)
    assert record["QP"] == 0
    assert (record["SAT_E"], record["SAT_P"], record["SAT_L"]) == (1, 1, 1)


# =============================================================================
# Loop update
# =============================================================================
def entry_of(sums, first=False, n=1, run=None, pilot=1, sample_lost=False):
    return tm.DumpEntry(channel=0, generation=1, first=first, pilot=pilot, sample_lost=sample_lost,
                        sample=0, epoch=0, sec_index=0, phase=0, cycles=0, frac=0,
                        run=run or tm.RunCfg(n=n), sums=tuple(sums), saturated=(0, 0, 0))


def test_loop_filter_with_constant_phase_error():
    coeffs = [tm.Coeff(40000, 20), tm.Coeff(30000, 26), tm.Coeff(50000, 33),
              tm.Coeff(0, 63), tm.Coeff(0, 63), tm.Coeff(1234, 24), tm.Coeff(4321, 40)]
    state = tm.LoopState()
    sums = (200000, 5000, 300000, 150000, 90000, 1000)
    outputs = [tm.loop_update(state, entry_of(sums, first=(k == 0)), coeffs) for k in range(50)]
    ep, ed = outputs[0]["pll"], outputs[0]["dll"]
    assert all(o["pll"] == ep and o["dll"] == ed and o["fll"] == 0 for o in outputs)
    assert ep > 0 and ed > 0

    t1, t2, t3 = (e * c.mantissa * Fraction(2) ** (32 - c.shift) for e, c in
                  ((ep, coeffs[0]), (ep, coeffs[1]), (ep, coeffs[2])))
    t3 = math.floor(t3)
    t1, t2 = int(t1), int(t2)
    d1 = ed * 1234 * 2 ** 8
    d2 = (ed * 4321) >> 8
    for k, output in enumerate(outputs, start=1):
        v = t3 * k * (k + 1) // 2 + t2 * k
        assert output["carrier_loop"] == (v + t1 + (1 << 31)) >> 32
        assert output["code_loop"] == (d2 * k + d1 + (1 << 31)) >> 32
    assert state.a == t3 * 50 and state.u == d2 * 50


def test_loop_filter_with_constant_frequency_error():
    coeffs = [tm.Coeff(0, 63)] * 3 + [tm.Coeff(60000, 22), tm.Coeff(20000, 30)] + [tm.Coeff(0, 63)] * 2
    state = tm.LoopState()
    rotation = 2 * math.pi * 0.01
    outputs = []
    for k in range(40):
        prompt = 1_000_000 * complex(math.cos(rotation * k), math.sin(rotation * k))
        sums = (0, 0, round(prompt.real), round(prompt.imag), 0, 0)
        outputs.append(tm.loop_update(state, entry_of(sums, first=(k == 0)), coeffs))
    assert outputs[0]["fll"] == 0 and not outputs[0]["fll_valid"]
    efs = [o["fll"] for o in outputs[1:]]
    assert all(abs(ef - 655) <= 2 for ef in efs)
    a = v = 0
    for ef, output in zip(efs, outputs[1:]):
        a += tm.term(ef, 20000, 30)
        v += a + tm.term(ef, 60000, 22)
        assert output["carrier_loop"] == (v + (1 << 31)) >> 32


def test_loop_filter_saturates():
    coeffs = [tm.Coeff(65535, 16)] * 7
    sums = (30_000_000, 0, 0, 30_000_000, 0, 0)
    state = tm.LoopState()
    output = tm.loop_update(state, entry_of(sums, first=True), coeffs)
    assert output["pll"] == 16384 and output["dll"] == 32767

    # integrators preset near the top of their range
    state.a, state.v, state.u = (1 << 62), (1 << 63) - 1000, (1 << 63) - 1000
    output = tm.loop_update(state, entry_of(sums), coeffs)
    assert state.v == (1 << 63) - 1 and state.u == (1 << 63) - 1
    assert output["carrier_loop"] == (1 << 31) - 1 and output["code_loop"] == (1 << 31) - 1

    # and at the bottom, with the errors reversed
    reversed_sums = (0, 0, 0, -30_000_000, 30_000_000, 0)
    state.a, state.v, state.u = -(1 << 63), -(1 << 63) + 5, -(1 << 63) + 5
    output = tm.loop_update(state, entry_of(reversed_sums), coeffs)
    assert output["pll"] == -16384 and output["dll"] == -32767
    assert state.a == state.v == state.u == -(1 << 63)
    assert output["carrier_loop"] == output["code_loop"] == -(1 << 31)


def test_open_loops_clear_words_and_integrators():
    coeffs = tm.profile_coefficients(15, 10, 2, 0.001)
    state = tm.LoopState()
    sums = (200000, 5000, 300000, 150000, 90000, 1000)
    tm.loop_update(state, entry_of(sums, first=True), coeffs)
    tm.loop_update(state, entry_of(sums), coeffs)
    assert state.v != 0 and state.u != 0
    output = tm.loop_update(state, entry_of(sums, run=tm.RunCfg(carrier_open=1, code_open=1)), coeffs)
    assert output["carrier_loop"] == output["code_loop"] == 0
    assert state.a == state.v == state.u == 0
    assert output["pll"] != 0 and output["dll"] != 0


def test_fll_invalid_cases():
    coeffs = tm.profile_coefficients(0, 10, 0, 0.001)
    state = tm.LoopState()
    prompt = (0, 0, 100000, 20000, 0, 0)
    turned = (0, 0, 90000, 50000, 0, 0)
    assert not tm.loop_update(state, entry_of(prompt, first=True), coeffs)["fll_valid"]
    assert tm.loop_update(state, entry_of(turned), coeffs)["fll_valid"]
    output = tm.loop_update(state, entry_of(prompt, n=2), coeffs)
    assert not output["fll_valid"] and output["fll"] == 0
    assert tm.loop_update(state, entry_of(turned, n=2), coeffs)["fll_valid"]
    assert not tm.loop_update(state, entry_of(prompt, n=2, sample_lost=True), coeffs)["fll_valid"]
    output = tm.loop_update(state, entry_of(turned, n=2, first=True), coeffs)
    assert not output["fll_valid"]


def test_dll_discriminator_against_magnitudes():
    rng = np.random.default_rng(RNG_SEED)
    state = tm.LoopState()
    coeffs = [tm.Coeff()] * 7
    for _ in range(500):
        early = complex(*rng.integers(-(1 << 24), 1 << 24, 2))
        late = early * rng.uniform(0.2, 1.5) * complex(math.cos(1.0), math.sin(1.0))
        sums = (int(early.real), int(early.imag), 1000, 0, int(late.real), int(late.imag))
        output = tm.loop_update(state, entry_of(sums, first=True), coeffs)
        expected = (abs(early) - abs(late)) / (abs(early) + abs(late)) * 32768
        assert abs(output["dll"] - expected) <= 20
    assert tm.loop_update(state, entry_of((0, 0, 5, 5, 0, 0), first=True), coeffs)["dll"] == 0
    assert tm.loop_update(state, entry_of((1 << 20, 0, 5, 5, 0, 0), first=True), coeffs)["dll"] == 32767


def test_lock_filters_with_zero_shift():
    state = tm.LoopState()
    coeffs = [tm.Coeff()] * 7
    run = tm.RunCfg(filter_shift=0, phase_fraction=128, freq_level=0x100, signal_level=1000)
    rotation = 2 * math.pi * 0.004
    for k in range(6):
        prompt = 3_000_000 * complex(math.cos(rotation * k + 0.3), math.sin(rotation * k + 0.3))
        ip, qp = round(prompt.real), round(prompt.imag)
        output = tm.loop_update(state, entry_of((0, 0, ip, qp, 0, 0), first=(k == 0), run=run), coeffs)
        pi, pq = ip >> 8, qp >> 8
        assert output["lock_diff"] == pi * pi - pq * pq
        assert output["lock_power"] == pi * pi + pq * pq
        assert output["lock_freq"] == (abs(output["fll"]) if k else 0)
        assert output["phase_lock"] == ((pi * pi - pq * pq) * 256 > 128 * (pi * pi + pq * pq))
        assert output["freq_lock"] == (k > 0 and output["lock_freq"] < 0x100)


def test_lock_filter_shift_recursion():
    state = tm.LoopState()
    run = tm.RunCfg(filter_shift=3)
    ld = lp = 0
    for k in range(30):
        ip, qp = 200_000 + 5000 * k, -70_000 * (k % 3)
        output = tm.loop_update(state, entry_of((0, 0, ip, qp, 0, 0), first=(k == 0), run=run), [tm.Coeff()] * 7)
        pi, pq = ip >> 8, qp >> 8
        ld += math.floor(Fraction(pi * pi - pq * pq - ld, 8))
        lp += math.floor(Fraction(pi * pi + pq * pq - lp, 8))
        assert (output["lock_diff"], output["lock_power"]) == (ld, lp)


def test_stage_machine():
    coeffs = [tm.Coeff()] * 7
    state = tm.LoopState()
    prompt = (0, 0, 1 << 20, 0, 0, 0)
    quadrature = (0, 0, 0, 1 << 20, 0, 0)

    # promotion after P updates with frequency lock, which needs a valid FLL,
    # so the first update of a run never counts
    run = tm.RunCfg(promote=4, demote=3, freq_level=0xFFFF, signal_level=0)
    stages = [tm.loop_update(state, entry_of(prompt, first=(k == 0), run=run), coeffs) for k in range(6)]
    assert [o["freq_lock"] for o in stages] == [False, True, True, True, True, True]
    assert [o["stage"] for o in stages] == [0, 0, 0, 0, 1, 1]
    assert [o["change"] for o in stages] == [False, False, False, False, True, False]

    # demotion after F updates with neither lock
    run = tm.RunCfg(promote=4, demote=3, freq_level=0, phase_fraction=255, signal_level=0)
    stages = [tm.loop_update(state, entry_of(quadrature, run=run), coeffs) for _ in range(4)]
    assert [o["stage"] for o in stages] == [1, 1, 0, 0]

    # signal loss after F updates without presence, and forced stage
    run = tm.RunCfg(demote=2, auto=0, force_stage=1, signal_level=0xFFFFFFFF)
    outputs = [tm.loop_update(state, entry_of(prompt, run=run), coeffs) for _ in range(3)]
    assert [o["signal_lost"] for o in outputs] == [False, True, True]
    assert [o["stage"] for o in outputs] == [1, 1, 1]
    assert [o["change"] for o in outputs] == [True, True, False]

    # P and F of zero act as one
    state = tm.LoopState()
    run = tm.RunCfg(promote=0, freq_level=1)
    assert tm.loop_update(state, entry_of(prompt, first=True, run=run), coeffs)["stage"] == 0
    assert tm.loop_update(state, entry_of(prompt, run=run), coeffs)["stage"] == 1


def test_profile_table_selects_by_stage():
    table = [[tm.Coeff(0, 63)] * 7 for _ in range(4)]
    table[2] = [tm.Coeff(65535, 16)] * 7
    prompt = (0, 0, 1 << 20, 1 << 19, 0, 0)
    for auto, force, expected in ((0, 1, True), (0, 0, False), (1, 0, False)):
        state = tm.LoopState()
        run = tm.RunCfg(auto=auto, force_stage=force, lock_profile=2, pull_profile=1)
        output = tm.loop_update(state, entry_of(prompt, first=True, run=run), table)
        assert (output["carrier_loop"] != 0) == expected


# =============================================================================
# Registers
# =============================================================================
def running_model(channel_count=4):
    model = tm.TrkModel(channel_count=channel_count)
    program_slot(model, 3, zero_slot(150))
    program_channel(model, 0, tm.ChanCfg(slot=3, code_word=1 << 29), tm.RunCfg())
    return model


def test_unmapped_and_misaligned_offsets():
    model = tm.TrkModel(channel_count=4)
    for addr in (0x0002, 0x0011, 0x0024, 0x002C, 0x0060, 0x007C, 0x009C, 0x00FC, 0x0200, 0x07FC,
                 channel_base(4), channel_base(4) + 0x30, channel_base(23) + 0x3C, 0x0E00, 0x1FFC):
        assert model.apb_write(addr, 0xFFFFFFFF), hex(addr)
        assert model.apb_read(addr) == (0, True), hex(addr)
    for addr in (0x0000, 0x0020, 0x0030, 0x005C, 0x0098, 0x00F8, 0x01FC, channel_base(3) + 0x3C,
                 0x2000, 0x3FFC):
        assert model.apb_read(addr)[1] is False, hex(addr)
    assert tm.TrkModel(channel_count=24).apb_read(channel_base(23) + 0x3C) == (0, False)


def test_read_only_registers_ignore_writes():
    model = tm.TrkModel(channel_count=5)
    assert model.apb_read(tm.REG_ID) == (0xBBA11005, False)
    for addr in (tm.REG_ID, tm.REG_SAMPLE_COUNT, tm.REG_RECORD_STATUS, tm.REG_ACTIVE, 0x0080 + 32 * 2 + 8,
                 channel_base(1) + tm.CH_STATUS):
        before = model.apb_read(addr)
        assert not model.apb_write(addr, 0x5A5A5A5A)
        assert model.apb_read(addr) == before
    assert model.apb_read(0x0080)[0] == 63 << 16
    assert model.apb_read(channel_base(2) + tm.CH_LOOP)[0] == 0x10001


def test_strobes_and_field_masks():
    model = tm.TrkModel(channel_count=1)
    write_ok(model, tm.REG_AID_CARRIER, 0x11223344)
    write_ok(model, tm.REG_AID_CARRIER, 0xAABBCCDD, strb=0b0101)
    assert model.apb_read(tm.REG_AID_CARRIER)[0] == 0x11BB33DD
    write_ok(model, tm.REG_AID_RATE, 0xFFFFFFFF)
    assert model.apb_read(tm.REG_AID_RATE)[0] == 0xFFFFFF
    write_ok(model, tm.REG_CODE + 256 * 31 + 4 * 63, 0xCAFEF00D, strb=0b1100)
    assert model.apb_read(tm.REG_CODE + 256 * 31 + 4 * 63)[0] == 0xCAFE0000
    write_ok(model, channel_base(0) + tm.CH_SETUP, 0xFFFFFFFF)
    assert model.apb_read(channel_base(0) + tm.CH_SETUP)[0] == 0x011FFFFF

    # N is checked after the strobes apply
    loop = channel_base(0) + tm.CH_LOOP
    assert not model.apb_write(loop, 0x00000000, strb=0b1110)
    assert model.apb_read(loop)[0] == 0x1
    assert not model.apb_write(loop, 0x00000014, strb=0b0001)
    for n in (0, 21, 31):
        assert model.apb_write(loop, n)
    assert model.apb_read(loop)[0] == 0x14


def test_start_field_and_slot_refusals():
    model = running_model()
    assert not start(model, 0)
    for offset in range(tm.CH_SETUP, tm.CH_START_TIME + 4, 4):
        before = model.apb_read(channel_base(0) + offset)[0]
        assert model.apb_write(channel_base(0) + offset, 0x1234), hex(offset)
        assert model.apb_read(channel_base(0) + offset)[0] == before
    for offset in (tm.CH_LOOP, tm.CH_LOCK, tm.CH_FREQ_LEVEL, tm.CH_SIGNAL_LEVEL):
        assert not model.apb_write(channel_base(0) + offset, 2)
    for offset in range(tm.CH_SETUP, tm.CH_START_TIME + 4, 4):
        assert not model.apb_write(channel_base(1) + offset, 0)

    # the slot of a channel that is not IDLE, and the IF word
    assert model.apb_write(tm.REG_SLOT_CFG + 8 * 3, 0x10080)
    assert model.apb_write(tm.REG_SLOT_SEC_CODE + 8 * 3, 1)
    assert model.apb_write(tm.REG_CODE + 256 * 3 + 4 * 10, 1)
    assert model.apb_write(tm.REG_IF_WORD, 1)
    assert model.apb_read(tm.REG_SLOT_CFG + 8 * 3)[0] == 0x10096
    assert model.apb_read(tm.REG_CODE + 256 * 3 + 4 * 10) == (0, False)
    assert not model.apb_write(tm.REG_SLOT_CFG + 8 * 4, 0x10080)
    assert not model.apb_write(tm.REG_CODE + 256 * 4, 1)

    # all allowed again once the channel is stopped
    assert not model.apb_write(channel_base(0), tm.COMMAND_STOP)
    assert not model.apb_write(tm.REG_IF_WORD, 1)
    assert not model.apb_write(tm.REG_CODE + 256 * 3 + 4 * 10, 1)
    assert not model.apb_write(channel_base(0) + tm.CH_SETUP, 3 << 16)


def test_command_refusals():
    model = running_model()
    base = channel_base(0)
    for command in (0, tm.COMMAND_TIMED, tm.COMMAND_START | tm.COMMAND_STOP, tm.COMMAND_START | tm.COMMAND_AID,
                    tm.COMMAND_STOP | tm.COMMAND_AID, 0xF, 0xF0):
        assert model.apb_write(base, command), hex(command)
    assert model.apb_read(tm.REG_ACTIVE)[0] == 0

    # stop and aiding of an IDLE channel
    assert model.apb_write(base, tm.COMMAND_STOP)
    write_ok(model, tm.REG_AID_TIME, 100)
    assert model.apb_write(base, tm.COMMAND_AID)

    # a command acts whatever the strobes, and bits above AID are ignored
    assert not model.apb_write(base, tm.COMMAND_START | 0xF0, strb=0)
    assert model.apb_read(tm.REG_ACTIVE)[0] == 1
    assert model.apb_write(base, tm.COMMAND_START)
    assert not model.apb_write(base, tm.COMMAND_STOP | tm.COMMAND_TIMED)
    assert model.apb_write(base, tm.COMMAND_STOP)


def test_start_refusals():
    model = tm.TrkModel(channel_count=2)
    base = channel_base(1)
    setup = base + tm.CH_SETUP

    # slots that are not programmed
    for cfg_word in (0, 126 | 1 << 16, 2047 | 1 << 16, 127, 127 | 33 << 16):
        write_ok(model, tm.REG_SLOT_CFG + 8 * 7, cfg_word)
        write_ok(model, setup, 7 << 16)
        assert start(model, 1), hex(cfg_word)
    write_ok(model, tm.REG_SLOT_CFG + 8 * 7, 2046 | 5 << 16)
    write_ok(model, base + tm.CH_CODE_START, 2046)
    assert start(model, 1)
    write_ok(model, base + tm.CH_CODE_START, 2045 | 5 << 16)
    assert start(model, 1)
    write_ok(model, tm.REG_SLOT_CFG + 8 * 7, 2046 | 32 << 16)
    write_ok(model, base + tm.CH_CODE_START, 2045 | 31 << 16)
    write_ok(model, base + tm.CH_SPACING, (1 << 31) + 1)
    assert start(model, 1)
    write_ok(model, base + tm.CH_SPACING, 1 << 31)
    assert model.apb_read(tm.REG_ACTIVE)[0] == 0

    # timed starts need a lead of 8 to 2^31 - 128
    model.port_samples(0, np.zeros(1000, dtype=np.int64), np.zeros(1000, dtype=np.int64))
    for lead in (7, 0, -1, -(1 << 31), (1 << 31) - 127, (1 << 31) - 8, (1 << 31) - 1):
        write_ok(model, base + tm.CH_START_TIME, (1000 + lead) & (WORD - 1))
        assert start(model, 1, timed=True), lead
    assert model.apb_read(tm.REG_ACTIVE)[0] == 0
    assert model.channels[1].generation == 0
    write_ok(model, base + tm.CH_START_TIME, 1000 + (1 << 31) - 128)
    assert not start(model, 1, timed=True)
    assert not model.apb_write(base, tm.COMMAND_STOP)
    write_ok(model, base + tm.CH_START_TIME, 1008)
    assert not start(model, 1, timed=True)
    assert model.apb_read(base + tm.CH_STATUS)[0] == 2 << 8 | tm.PENDING


def test_aiding_refusals():
    model = running_model()
    base = channel_base(0)
    assert not start(model, 0, count=0)
    for lead in (7, -1, (1 << 31) - 127, 1 << 31):
        write_ok(model, tm.REG_AID_TIME, lead & (WORD - 1))
        assert model.apb_write(base, tm.COMMAND_AID), lead
    write_ok(model, tm.REG_AID_TIME, 8)
    assert not model.apb_write(base, tm.COMMAND_AID)
    model.port_samples(0, np.zeros(100, dtype=np.int64), np.zeros(100, dtype=np.int64))
    assert model.apb_read(base + tm.CH_STATUS)[0] & 3 == tm.RUNNING
    write_ok(model, tm.REG_AID_TIME, 108)
    assert not model.apb_write(base, tm.COMMAND_AID)
    assert not model.apb_write(base, tm.COMMAND_STOP)
    assert model.apb_write(base, tm.COMMAND_AID)


def test_reset_keeps_code_store():
    model = running_model()
    assert not start(model, 0)
    model.port_samples(0, np.zeros(50, dtype=np.int64), np.zeros(50, dtype=np.int64))
    write_ok(model, tm.REG_CODE + 256 * 9, 0x12345678)
    model.reset()
    assert model.apb_read(tm.REG_CODE + 256 * 9)[0] == 0x12345678
    assert model.apb_read(tm.REG_SLOT_CFG + 8 * 3)[0] == 0
    assert model.apb_read(tm.REG_SAMPLE_COUNT)[0] == 0
    assert model.apb_read(tm.REG_ACTIVE)[0] == 0
    assert model.apb_read(channel_base(0) + tm.CH_STATUS)[0] == 0
    assert model.apb_read(tm.REG_PROFILE_STAGE)[0] == 63 << 16
    assert model.records() == []


# =============================================================================
# Records
# =============================================================================
def test_record_beats_follow_the_tables():
    model = tm.TrkModel(channel_count=8)
    program_slot(model, 0, tm.SlotCfg(length=127, chips=st.random_code(127, 5)))
    program_profile(model, 2, tm.profile_coefficients(10, 10, 1, 0.001))
    cfg = tm.ChanCfg(tag=0xBEEF, code_word=1 << 29, carrier=-1000)
    program_channel(model, 6, cfg, tm.RunCfg(n=2, pull_profile=2, code_open=1))
    assert not start(model, 6)
    rng = np.random.default_rng(RNG_SEED)
    model.port_samples(0, rng.integers(-8, 8, 6000), rng.integers(-8, 8, 6000))
    dumps = dumps_of(model.records())
    assert len(dumps) == 2
    for sequence, record in enumerate(dumps):
        beats = record["beats"]
        assert beats[0] == (0xBBA7 << 48 | 10 << 44 | 6 << 32 | sequence << 24 | 1 << 16 | 0xBEEF)
        assert beats[1] == record["EPOCH"] << 32 | record["DUMP_SAMPLE"]
        assert beats[3] == (record["QP"] & 0xFFFFFFFF) << 32 | (record["IP"] & 0xFFFFFFFF)
        assert beats[5] >> 59 == 2 and beats[5] >> 58 & 1 == 1 and beats[5] >> 57 & 1 == 0
        assert beats[5] & 0xFFFF == record["PLL"] & 0xFFFF
        assert beats[9] >> 32 == record["CARRIER_LOOP"] & 0xFFFFFFFF
        decoded = tm.record_from_beats(beats)
        assert decoded["reserved"] == 0
        assert {key: decoded[key] for key in record} == record
    flipped = list(dumps[0]["beats"])
    flipped[0] |= 1 << 38
    assert tm.record_from_beats(flipped)["reserved"] == 1 << 38


def test_stopped_record_and_sequence_numbers():
    model = tm.TrkModel(channel_count=3)
    program_slot(model, 1, tm.SlotCfg(length=127, chips=st.random_code(127, 6)))
    program_channel(model, 2, tm.ChanCfg(tag=0x0102, slot=1, code_word=1 << 29), tm.RunCfg(n=1))
    zeros = np.zeros(20000, dtype=np.int64)
    model.port_samples(0, zeros[:100], zeros[:100])
    assert not start(model, 2)
    model.port_samples(100, zeros[:5000], zeros[:5000])

    # the dump on the last sample below C comes before the STOPPED record
    last = dumps_of(model.records())[-1]["DUMP_SAMPLE"]
    model.port_samples(5100, zeros[:3000], zeros[:3000])
    stop_count = last + 1016 + 1
    assert not model.apb_write(channel_base(2), tm.COMMAND_STOP, count=stop_count)
    assert model.apb_read(tm.REG_ACTIVE, count=stop_count)[0] == 0
    records = model.records()
    dumps = dumps_of(records)
    assert [r["SEQUENCE"] for r in dumps] == list(range(len(dumps)))
    assert dumps[-1]["DUMP_SAMPLE"] == stop_count - 1
    stopped = records[-1]
    assert stopped["KIND"] == tm.KIND_STOPPED and stopped["BEATS"] == 2
    assert stopped["SEQUENCE"] == len(dumps) and stopped["STOP_SAMPLE"] == stop_count
    assert stopped["GENERATION"] == 1 and stopped["TAG"] == 0x0102 and stopped["CHANNEL"] == 2
    assert stopped["beats"] == [0xBBA7 << 48 | 2 << 44 | 1 << 40 | 2 << 32 | len(dumps) << 24 | 1 << 16 | 0x0102,
                                stop_count]
    assert tm.record_from_beats(stopped["beats"])["STOP_SAMPLE"] == stop_count

    # a restart counts from 0 in a new generation, and a stop while PENDING yields only STOPPED
    assert not start(model, 2)
    model.records(clear=True)
    model.port_samples(8100, zeros[:3000], zeros[:3000])
    records = model.records(clear=True)
    assert len(records) >= 2
    assert [(r["SEQUENCE"], r["GENERATION"]) for r in records] == [(k, 2) for k in range(len(records))]
    count = len(records)
    assert not model.apb_write(channel_base(2), tm.COMMAND_STOP)
    assert not start(model, 2)
    assert not model.apb_write(channel_base(2), tm.COMMAND_STOP)
    records = model.records()
    assert [(r["KIND"], r["SEQUENCE"], r["GENERATION"]) for r in records] == [(1, count, 2), (1, 0, 3)]


def test_partial_integration_dropped_at_stop():
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, zero_slot(127))
    program_channel(model, 0, tm.ChanCfg(code_word=1 << 29), tm.RunCfg(n=5))
    assert not start(model, 0)
    model.port_samples(0, np.ones(4000, dtype=np.int64), np.ones(4000, dtype=np.int64))
    assert not model.apb_write(channel_base(0), tm.COMMAND_STOP)
    records = model.records()
    assert [r["KIND"] for r in records] == [tm.KIND_STOPPED]
    assert records[0]["SEQUENCE"] == 0 and records[0]["STOP_SAMPLE"] == 4000


# =============================================================================
# Timing rules
# =============================================================================
def test_update_applies_128_samples_after_the_dump():
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, tm.SlotCfg(length=127, chips=st.random_code(127, 8)))
    program_profile(model, 0, tm.profile_coefficients(20, 0, 0, 0.0005))
    carrier = 0x01000000
    program_channel(model, 0, tm.ChanCfg(code_word=1 << 29, carrier=carrier), tm.RunCfg(n=1))
    assert not start(model, 0)
    rng = np.random.default_rng(RNG_SEED)
    model.port_samples(0, rng.integers(-8, 8, 8000), rng.integers(-8, 8, 8000))
    dumps = dumps_of(model.records())
    assert len(dumps) >= 6
    for previous, record in zip(dumps, dumps[1:]):
        span = record["DUMP_SAMPLE"] - previous["DUMP_SAMPLE"]
        wide_before = previous["CARRIER_CYCLES"] << 32 | previous["CARRIER_PHASE"]
        wide_after = record["CARRIER_CYCLES"] << 32 | record["CARRIER_PHASE"]
        old = carrier + (dumps[dumps.index(previous) - 1]["CARRIER_LOOP"] if dumps.index(previous) else 0)
        new = carrier + previous["CARRIER_LOOP"]
        assert (wide_after - wide_before) % (1 << 64) == (127 * old + (span - 127) * new) % (1 << 64)


def test_aiding_applies_on_its_sample():
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, zero_slot(127))
    carrier, aid_carrier = 0x00100000, -0x00300000
    program_channel(model, 0, tm.ChanCfg(code_word=1 << 29, carrier=carrier),
                    tm.RunCfg(n=1, carrier_open=1, code_open=1))
    zeros = np.zeros(4000, dtype=np.int64)
    assert not start(model, 0, count=0)
    model.port_samples(0, zeros[:300], zeros[:300])
    write_ok(model, tm.REG_AID_CARRIER, aid_carrier & (WORD - 1))
    write_ok(model, tm.REG_AID_CODE, (1 << 28) & (WORD - 1))
    write_ok(model, tm.REG_AID_TIME, 500)
    write_ok(model, channel_base(0), tm.COMMAND_AID)
    model.port_samples(300, zeros, zeros)
    record = dumps_of(model.records())[0]
    count = record["DUMP_SAMPLE"] + 1
    assert (record["CARRIER_CYCLES"] << 32 | record["CARRIER_PHASE"]) == \
        (492 * carrier + (count - 500) * aid_carrier) % (1 << 64)

    # the code offset speeds the code by half: 492 samples at 1/8 chip, the rest at 3/16
    assert record["DUMP_SAMPLE"] == 500 + -(-((127 << 32) - 492 * (1 << 29)) // (3 << 28)) - 1


def test_aiding_due_at_start_applies_on_start_sample():
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, zero_slot(127))
    program_channel(model, 0, tm.ChanCfg(code_word=1 << 29, carrier=5, start_time=40),
                    tm.RunCfg(n=1, carrier_open=1, code_open=1))
    assert not start(model, 0, timed=True, count=0)
    write_ok(model, tm.REG_AID_CARRIER, 1000, count=0)
    write_ok(model, tm.REG_AID_TIME, 10, count=0)
    write_ok(model, channel_base(0), tm.COMMAND_AID, count=0)
    zeros = np.zeros(2000, dtype=np.int64)
    model.port_samples(0, zeros, zeros)
    record = dumps_of(model.records())[0]
    assert record["CARRIER_PHASE"] == 1000 * (record["DUMP_SAMPLE"] - 40 + 1)


def test_run_time_fields_latch_at_dumps():
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, zero_slot(127))
    program_channel(model, 0, tm.ChanCfg(code_word=1 << 29), tm.RunCfg(n=1))
    assert not start(model, 0, count=0)
    zeros = np.zeros(20000, dtype=np.int64)
    model.port_samples(0, zeros, zeros)
    first = dumps_of(model.records())[0]["DUMP_SAMPLE"]

    # a write at C = d latches at d, and one after it at the next dump
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, zero_slot(127))
    program_channel(model, 0, tm.ChanCfg(code_word=1 << 29), tm.RunCfg(n=1))
    assert not start(model, 0, count=0)
    model.port_samples(0, zeros[:first], zeros[:first])
    write_ok(model, channel_base(0) + tm.CH_LOOP, tm.RunCfg(n=3).words()[0][1], count=first)
    model.port_samples(first, zeros[:2 * 1016 + 1], zeros[:2 * 1016 + 1])
    write_ok(model, channel_base(0) + tm.CH_LOOP, tm.RunCfg(n=2, carrier_open=1).words()[0][1],
             count=first + 2 * 1016 + 1)
    model.port_samples(first + 2 * 1016 + 1, zeros[:10000], zeros[:10000])
    dumps = dumps_of(model.records())
    assert [r["N"] for r in dumps[:4]] == [1, 3, 3, 2]
    assert [r["CARRIER_OPEN"] for r in dumps[:4]] == [0, 0, 0, 1]
    assert [r["EPOCH"] for r in dumps[:4]] == [1, 3, 6, 8]


def test_profile_commit_used_from_its_count():
    coeffs = tm.profile_coefficients(25, 0, 0, 0.0005)
    rng = np.random.default_rng(RNG_SEED)
    i, q = rng.integers(-8, 8, 12000), rng.integers(-8, 8, 12000)

    def run(commit_count):
        model = tm.TrkModel(channel_count=1)
        program_slot(model, 0, tm.SlotCfg(length=127, chips=st.random_code(127, 4)))
        program_channel(model, 0, tm.ChanCfg(code_word=1 << 29), tm.RunCfg(n=1))
        assert not start(model, 0, count=0)
        model.port_samples(0, i[:commit_count], q[:commit_count])
        program_profile(model, 0, coeffs, count=commit_count)
        model.port_samples(commit_count, i[commit_count:], q[commit_count:])
        return dumps_of(model.records())

    reference = run(0)
    dump = reference[3]["DUMP_SAMPLE"]
    late = run(dump + 1)
    on_time = run(dump)
    assert all(r["CARRIER_LOOP"] == 0 for r in late[:4]) and late[4]["CARRIER_LOOP"] != 0
    assert on_time[3]["CARRIER_LOOP"] != 0 and all(r["CARRIER_LOOP"] == 0 for r in on_time[:3])


def test_lost_sample_sets_flags_and_delays_channels():
    model = tm.TrkModel(channel_count=2)
    program_slot(model, 0, zero_slot(127))
    for channel in range(2):
        program_channel(model, channel, tm.ChanCfg(code_word=1 << 29), tm.RunCfg(n=1))
    assert not start(model, 0, count=0)
    zeros = np.zeros(5000, dtype=np.int64)
    model.port_samples(0, zeros[:1500], zeros[:1500])
    model.port_lost(1500)
    model.port_samples(1501, zeros[:3000], zeros[:3000])
    assert model.status & tm.STATUS_SAMPLE_LOST
    dumps = dumps_of(model.records())
    assert [r["DUMP_SAMPLE"] for r in dumps[:3]] == [1023, 1023 + 1017, 1023 + 1017 + 1016]
    assert [r["SAMPLE_LOST"] for r in dumps[:3]] == [0, 1, 0]
    assert [r["FLL_VALID"] for r in dumps[:3]] == [0, 0, 1]


def test_start_sample_lost():
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, zero_slot(127))
    program_channel(model, 0, tm.ChanCfg(code_word=1 << 29, start_time=20), tm.RunCfg(n=1))
    assert not start(model, 0, timed=True, count=0)
    zeros = np.zeros(3000, dtype=np.int64)
    model.port_samples(0, zeros[:20], zeros[:20])
    model.port_lost(20)
    model.port_samples(21, zeros, zeros)
    record = dumps_of(model.records())[0]
    assert record["DUMP_SAMPLE"] == 21 + 1016 - 1 and record["SAMPLE_LOST"] == 1


def test_timestamps_across_counter_wrap():
    model = tm.TrkModel(channel_count=2)
    program_slot(model, 0, zero_slot(127))
    program_profile(model, 0, tm.profile_coefficients(10, 0, 1, 0.0005))

    # counter preset near the wrap, as after 2^32 - 3000 samples
    model.count = model.processed = WORD - 3000
    base = WORD - 3000
    start_time = (base + 2990 + 30) % WORD
    program_channel(model, 0, tm.ChanCfg(code_word=1 << 29, start_time=start_time, carrier=77), tm.RunCfg(n=1))
    assert not start(model, 0, timed=True)
    write_ok(model, channel_base(1) + tm.CH_START_TIME, base - 5)
    assert start(model, 1, timed=True)
    assert model.apb_read(tm.REG_SAMPLE_COUNT)[0] == base

    rng = np.random.default_rng(RNG_SEED)
    i, q = rng.integers(-8, 8, 9000), rng.integers(-8, 8, 9000)
    model.port_samples(base, i[:2000], q[:2000])
    write_ok(model, tm.REG_AID_CARRIER, 99)
    write_ok(model, tm.REG_AID_TIME, (base + 1990) % WORD)
    assert model.apb_write(channel_base(0), tm.COMMAND_AID)
    write_ok(model, tm.REG_AID_TIME, (base + 2000 + 2000) % WORD)
    assert not model.apb_write(channel_base(0), tm.COMMAND_AID)
    model.port_samples(base + 2000, i[2000:], q[2000:])
    assert model.count == 6000
    dumps = dumps_of(model.records())
    assert dumps and dumps[0]["DUMP_SAMPLE"] == (start_time + 1016 - 1) % WORD
    assert dumps[0]["CARRIER_PHASE"] == 77 * (1000 - 20) + 99 * (1016 - 980)
    record = dumps[1]
    count = (record["DUMP_SAMPLE"] - start_time + 1) % WORD
    assert count == 2032
    aid_sample = 1000
    before = (aid_sample - start_time) % WORD
    assert before < count
    assert dumps[0]["CARRIER_LOOP"] != 0

    # a reference on the same samples, starting at the same count and unwrapped, agrees
    reference = ReferenceChannel(tm.ChanCfg(code_word=1 << 29, carrier=77), zero_slot(127), 1, 0)
    reference.aid = (aid_sample, 99, 0, 0)
    expected = []
    for k in range(9000):
        number = (base + k) % WORD
        if tm.to_signed(number - start_time, 32) < 0:
            continue
        dump = reference.step(number, int(i[k]), int(q[k]), False)
        if dump:
            record = dumps[len(expected)]
            expected.append(dump)
            reference.update = ((number + 128) % WORD, record["CARRIER_LOOP"], record["CODE_LOOP"])
            assert {key: record[key] for key in dump} == dump
    assert len(expected) == len(dumps) >= 4


# =============================================================================
# Loops end to end
# =============================================================================
def pull_in_setup(doppler_error_hz, seed=0, cn0=None, length=511, n=4, pilot=1):
    code = st.random_code(length, 12)
    t = n * length / 2.046e6
    if_word = st.carrier_word(st.IF_HZ)
    doppler = 1500.0
    signal = st.Signal(code=code, cn0_dbhz=cn0, amplitude=4.0, noise_sigma=0.0 if cn0 is None else 2.0,
                       doppler_hz=doppler, carrier_phase=0.125, code_phase=40.3, ratio=1 / 1540, seed=seed)
    pull = tm.profile_coefficients(0, 20, 1, t)
    lock = tm.profile_coefficients(18, 2, 0.5, t)
    run = tm.RunCfg(n=n, pull_profile=0, lock_profile=1, promote=20, demote=20, filter_shift=2,
                    phase_fraction=128, freq_level=130, signal_level=4)
    start_sample = 1000
    chip, frac = st.code_start(signal.true_code_phase([start_sample])[0], length)
    cfg = tm.ChanCfg(slot=0, pilot=pilot, chip=chip, frac=frac, code_word=st.code_word(2.046e6),
                     ratio=st.ratio_word(1 / 1540), carrier=st.carrier_word(st.IF_HZ + doppler + doppler_error_hz),
                     start_time=start_sample)
    return code, signal, [pull, lock], run, cfg, if_word, t


def test_noiseless_pull_in_and_lock_float_agrees():
    code, signal, profiles, run, cfg, if_word, t = pull_in_setup(doppler_error_hz=30.0)
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, tm.SlotCfg(length=len(code), chips=code))
    program_profile(model, 0, profiles[0])
    program_profile(model, 1, profiles[1])
    write_ok(model, tm.REG_IF_WORD, if_word)
    program_channel(model, 0, cfg, run)
    assert not start(model, 0, timed=True)
    updates = 250
    total = 1000 + updates * run.n * 8 * len(code)
    i, q = signal.samples(total)
    model.port_samples(0, i, q)
    dumps = dumps_of(model.records())
    assert len(dumps) == updates

    floating = fl.FloatChannel(code=code, profiles=[profiles[0], profiles[1], profiles[0], profiles[0]],
                               run=run, pilot=True, chip=cfg.chip, frac=cfg.frac, code_word=cfg.code_word,
                               ratio=cfg.ratio, spacing=cfg.spacing, carrier=cfg.carrier, if_word=if_word)
    float_dumps = floating.run_samples(i[1000:], q[1000:], 1000)
    assert len(float_dumps) == updates

    # both reach the lock stage and hold phase lock
    stage = [r["STAGE"] for r in dumps]
    locked = stage.index(1)
    assert locked < 200 and all(stage[locked:])
    assert all(r["PHASE_LOCK"] for r in dumps[-30:])
    assert all(d["stage"] == 1 and d["phase_lock"] for d in float_dumps[-30:])

    # carrier frequency against the truth, and the float model against the fixed-point one
    true_hz = signal.true_doppler([dumps[-1]["DUMP_SAMPLE"]])[0] + st.IF_HZ
    fixed_hz = np.array([(cfg.carrier + r["CARRIER_LOOP"]) * FS / WORD for r in dumps[-30:]])
    float_hz = np.array([d["carrier_word"] * FS / WORD for d in float_dumps[-30:]])
    assert np.all(np.abs(fixed_hz - true_hz) < 0.5)
    assert np.all(np.abs(float_hz - fixed_hz) < 0.1)

    # the prompt angle is the carrier phase left between the signal and the NCO
    record = dumps[-1]
    number = record["DUMP_SAMPLE"] + 1
    nco_cycles = record["CARRIER_CYCLES"] + record["CARRIER_PHASE"] / WORD
    residual = signal.true_carrier_phase([number])[0] - nco_cycles - record["PLL"] / 65536
    assert abs((residual + 0.5) % 1.0 - 0.5) < 0.01

    # code phase against the truth
    code_phase = (record["EPOCH"] - cfg.epoch) * len(code) + record["CODE_FRAC"] / WORD
    true_code = signal.true_code_phase([number])[0] - (signal.true_code_phase([1000])[0] - cfg.chip
                                                        - cfg.frac / WORD)
    assert abs(code_phase - true_code) < 0.01


def piece_sums(start_phase, word, count, step):
    """Prompt, early and late of ideal correlators over samples of one NCO word."""
    rate = word / WORD
    if word:
        ratio = np.exp(-2j * np.pi * rate)
        prompt = np.exp(2j * np.pi * (step - start_phase)) * (1 - ratio ** count) / (1 - ratio)
    else:
        prompt = count * np.exp(2j * np.pi * (step - start_phase))

    # code errors stay inside the linear part of the triangle, where E = 1/2 + error
    errors = step - start_phase - rate * count * (count - 1) / (2 * count)
    assert abs(step - start_phase) < 0.5 and abs(step - start_phase - rate * count) < 0.5
    return prompt, count * (0.5 + errors), count * (0.5 - errors)


def plant_response(coeffs, t, loop, updates, delay=128):
    """Step response of the fixed-point update closed around ideal correlators.

    The NCO runs at the previous loop word for the first 128 samples of each
    integration and at the new one for the rest, as the loop words apply.
    """
    samples = round(t * FS)
    state = tm.LoopState()
    run = tm.RunCfg(n=1, auto=0, force_stage=0)
    amplitude, step = 20.0, 0.05
    nco, previous, word = 0.0, 0, 0
    outputs = []
    for k in range(updates):
        prompt = early = late = 0.0
        for piece_word, count in ((previous, delay), (word, samples - delay)):
            p, e, l = piece_sums(nco, piece_word, count, step)
            prompt, early, late = prompt + p, early + e, late + l
            nco += piece_word / WORD * count
        previous = word
        if loop == "pll":
            sums = (0, 0, round(amplitude * prompt.real), round(amplitude * prompt.imag), 0, 0)
        else:
            sums = (round(amplitude * early), 0, round(amplitude * samples), 0, round(amplitude * late), 0)
        output = tm.loop_update(state, entry_of(sums, first=(k == 0), run=run), coeffs)
        word = output["carrier_loop"] if loop == "pll" else output["code_loop"]
        outputs.append(nco)
    return np.array(outputs) / step


@pytest.mark.parametrize("loop, bandwidth", [("pll", 10.0), ("pll", 18.0), ("dll", 1.0), ("dll", 2.0)])
def test_profile_bandwidth_of_fixed_point_loop(loop, bandwidth):
    t = 0.001
    if loop == "pll":
        coeffs = tm.profile_coefficients(bandwidth, 0, 0, t)
    else:
        coeffs = tm.profile_coefficients(0, 0, bandwidth, t)
    # the slow pair of the third-order loop needs about 40 / Bn to settle
    settle = 40.0 if loop == "pll" else 10.0
    response = plant_response(coeffs, t, loop, updates=int(settle / (bandwidth * t)))
    assert abs(response[-1] - 1.0) < 0.02
    impulse = np.diff(np.concatenate(([0.0], response)))
    measured = np.sum(impulse ** 2) / (2 * t)
    assert abs(measured / bandwidth - 1.0) < 0.2


@pytest.mark.parametrize("pll, fll, dll, t", [(15, 10, 1, 0.001), (5, 2, 0.2, 0.004), (2, 1, 0.05, 0.02)])
def test_profile_bandwidth_of_float_loop(pll, fll, dll, t):
    coeffs = tm.profile_coefficients(pll, fll, dll, t)
    assert abs(fl.noise_bandwidth(coeffs, t, "pll") / pll - 1.0) < 0.2
    only_fll = tm.profile_coefficients(0, fll, 0, t)
    assert abs(fl.noise_bandwidth(only_fll, t, "fll") / fll - 1.0) < 0.2
    assert abs(fl.noise_bandwidth(coeffs, t, "dll", updates=int(40 / (dll * t))) / dll - 1.0) < 0.2


def test_profile_format_limits():
    for t in (0.001, 0.02):
        for coeff in tm.profile_coefficients(30, 20, 5, t) + tm.profile_coefficients(1, 1, 0.05, t):
            assert 0 < coeff.mantissa <= 0xFFFF and 16 <= coeff.shift <= 63
            assert coeff.mantissa >= 0x8000 or coeff.shift == 63
    assert tm.profile_coefficients(0, 0, 0, 0.001) == [tm.Coeff(0, 63)] * 7


# =============================================================================
# Speed
# =============================================================================
def test_24_channels_over_100000_samples_in_seconds():
    model = tm.TrkModel()
    length = 255
    program_slot(model, 0, tm.SlotCfg(length=length, chips=st.random_code(length, 1)))
    program_profile(model, 0, tm.profile_coefficients(10, 5, 1, 0.000997))
    for channel in range(24):
        cfg = tm.ChanCfg(tag=channel, chip=channel, code_word=1 << 29, carrier=1000 * channel)
        program_channel(model, channel, cfg, tm.RunCfg(n=1))
        assert not start(model, channel)
    rng = np.random.default_rng(RNG_SEED)
    i, q = rng.integers(-8, 8, 100000), rng.integers(-8, 8, 100000)
    # Processor time of this process, so that a loaded machine does not count
    begin = time.process_time()
    model.port_samples(0, i, q)
    records = model.records()
    elapsed = time.process_time() - begin
    assert len(records) >= 24 * 48
    assert elapsed < 10.0


# =============================================================================
# Float model and stimulus
# =============================================================================
def test_float_loop_on_the_same_sums():
    rng = np.random.default_rng(RNG_SEED)
    coeffs = tm.profile_coefficients(15, 10, 2, 0.001)
    run = tm.RunCfg(n=1, filter_shift=2, freq_level=600, promote=3)
    fixed = tm.LoopState()
    floating = fl.FloatLoop([coeffs] * 4, pilot=True)
    prompt = 2_000_000 * complex(math.cos(0.4), math.sin(0.4))
    for k in range(200):
        prompt *= complex(math.cos(0.05), math.sin(0.05)) * rng.uniform(0.95, 1.05)
        early = prompt * rng.uniform(0.4, 0.6)
        late = prompt * rng.uniform(0.4, 0.6)
        sums = tuple(round(value) for z in (early, prompt, late) for value in (z.real, z.imag))
        out = tm.loop_update(fixed, entry_of(sums, first=(k == 0), run=run), coeffs)
        ref = floating.update(complex(*sums[0:2]), complex(*sums[2:4]), complex(*sums[4:6]), run)
        assert abs(out["pll"] - ref["pll"] * 65536) <= 3
        assert abs(out["fll"] - ref["fll"] * 65536) <= 3
        assert abs(out["dll"] - ref["dll"] * 32768) <= 20
        assert out["stage"] == ref["stage"]
        assert abs(out["carrier_loop"] - ref["carrier_loop"]) <= 2 + 2e-3 * abs(ref["carrier_loop"])
        assert abs(out["code_loop"] - ref["code_loop"]) <= 2 + 2e-2 * abs(ref["code_loop"])
    assert fixed.stage == 1


def test_float_channel_nco_matches_fixed_point():
    length = 255
    code = st.random_code(length, 21)
    if_word = st.carrier_word(st.IF_HZ)
    cfg = tm.ChanCfg(chip=30, frac=0x40000000, code_word=st.code_word(2.046e6 + 300), ratio=st.ratio_word(1 / 1540),
                     carrier=if_word + 123456, rate=st.rate_word(-400.0), start_time=16)
    run = tm.RunCfg(n=2, carrier_open=1, code_open=1)
    model = tm.TrkModel(channel_count=1)
    program_slot(model, 0, tm.SlotCfg(length=length, chips=code))
    write_ok(model, tm.REG_IF_WORD, if_word)
    program_channel(model, 0, cfg, run)
    assert not start(model, 0, timed=True)
    aid = (9000, if_word - 50000, st.rate_word(250.0), 4000)
    for value, register in zip(aid, (tm.REG_AID_TIME, tm.REG_AID_CARRIER, tm.REG_AID_RATE, tm.REG_AID_CODE)):
        write_ok(model, register, value & (0xFFFFFF if register == tm.REG_AID_RATE else WORD - 1))
    write_ok(model, channel_base(0), tm.COMMAND_AID)
    rng = np.random.default_rng(RNG_SEED)
    i, q = rng.integers(-8, 8, 40000), rng.integers(-8, 8, 40000)
    model.port_samples(0, i, q)
    dumps = dumps_of(model.records())

    floating = fl.FloatChannel(code=code, profiles=[[tm.Coeff()] * 7] * 4, run=run, chip=cfg.chip, frac=cfg.frac,
                               code_word=cfg.code_word, ratio=cfg.ratio, spacing=cfg.spacing, carrier=cfg.carrier,
                               rate=cfg.rate, if_word=if_word)
    floating.aid(*aid)
    float_dumps = floating.run_samples(i[16:], q[16:], 16)
    assert len(dumps) == len(float_dumps) >= 8
    for record, dump in zip(dumps, float_dumps):
        assert record["DUMP_SAMPLE"] == dump["sample"]
        assert abs(record["CARRIER_CYCLES"] + record["CARRIER_PHASE"] / WORD - dump["carrier_phase"]) < 1e-4
        assert abs(record["EPOCH"] * length + record["CODE_FRAC"] / WORD - (dump["code_phase"] - cfg.chip + 30)) < 1e-4
        assert abs(record["IP"] - dump["prompt"].real) < 0.03 * abs(dump["prompt"]) + 200


def test_stimulus_true_phases_with_steps():
    signal = st.Signal(code=st.random_code(127, 1), cn0_dbhz=None, noise_sigma=0.0, doppler_hz=1000.0,
                       doppler_rate_hz_s=50.0, carrier_phase=0.1, first=500, ratio=0.001,
                       steps=[st.Step(sample=500 + 16368, phase=0.25, doppler=-20.0, rate=-50.0)])
    t1 = 16368 / FS
    numbers = np.array([500, 500 + 8184, 500 + 16368, 500 + 32736])
    phase = signal.true_carrier_phase(numbers) - st.IF_HZ * (numbers - 500) / FS
    doppler_cycles_1 = 1000.0 * t1 + 25.0 * t1 * t1
    expected = [0.1, 0.1 + 1000.0 * t1 / 2 + 25.0 * (t1 / 2) ** 2, 0.35 + doppler_cycles_1,
                0.35 + doppler_cycles_1 + (1000.0 + 50.0 * t1 - 20.0) * t1]
    assert np.allclose(phase, expected, atol=1e-9)
    assert np.allclose(signal.true_doppler(numbers), [1000.0, 1000.0 + 25.0 * t1, 980.0 + 50.0 * t1,
                                                      980.0 + 50.0 * t1])
    code = signal.true_code_phase(numbers) - 2.046e6 * (numbers - 500) / FS
    assert np.allclose(code, 0.001 * (np.array(expected) - np.array([0.1, 0.1, 0.35, 0.35])), atol=1e-12)


def test_stimulus_cn0_and_quantization():
    signal = st.Signal(code=st.random_code(255, 2), cn0_dbhz=70.0, noise_sigma=2.0, seed=4)
    x = signal.complex_samples(200000)
    power = np.mean(np.abs(x) ** 2)
    assert abs(power - (signal.amplitude ** 2 + 8.0)) < 0.1
    assert abs(10 * math.log10(signal.amplitude ** 2 / (8.0 / FS)) - 70.0) < 1e-9
    i, q = signal.samples(1000)
    assert i.min() >= -8 and i.max() <= 7 and q.min() >= -8 and q.max() <= 7
    again_i, _ = signal.samples(1000)
    assert np.array_equal(i, again_i)


def test_stimulus_codes():
    assert np.array_equal(st.random_code(300, 5), st.random_code(300, 5))
    assert not np.array_equal(st.random_code(300, 5), st.random_code(300, 6))
    for bad in (126, 512):
        with pytest.raises(ValueError):
            st.random_code(bad, 0)
    secondary = st.random_secondary(4, 1)
    assert len(secondary) == 4 and 0 < secondary.sum() < 4
    assert st.code_start(254.9999999999, 255) == (0, 0)
    assert st.code_start(-0.5, 255) == (254, 1 << 31)


def test_samples_given_ahead_of_accesses():
    rng = np.random.default_rng(RNG_SEED)
    i, q = rng.integers(-8, 8, 9000), rng.integers(-8, 8, 9000)
    results = []
    for ahead in (False, True):
        model = tm.TrkModel(channel_count=1)
        program_slot(model, 0, tm.SlotCfg(length=127, chips=st.random_code(127, 3)))
        program_channel(model, 0, tm.ChanCfg(code_word=1 << 29), tm.RunCfg(n=1))
        assert not start(model, 0)
        given = 4600 if ahead else 4500
        model.port_samples(0, i[:given], q[:given])
        assert len(model.records(count=4500)) == 4
        assert not model.apb_write(channel_base(0) + tm.CH_LOOP, 2, count=4500)
        assert not model.apb_write(channel_base(0), tm.COMMAND_STOP, count=4500)
        model.port_samples(given, i[given:], q[given:])
        results.append(model.records())
        with pytest.raises(ValueError):
            model.apb_write(tm.REG_IRQ_ENABLE, 1, count=4000)
        with pytest.raises(ValueError):
            model.apb_write(tm.REG_IRQ_ENABLE, 1, count=9001)
    assert results[0] == results[1]
    assert results[0][-1]["KIND"] == tm.KIND_STOPPED and results[0][-1]["STOP_SAMPLE"] == 4500
