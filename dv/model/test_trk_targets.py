# =============================================================================
# test_trk_targets.py : loop and measurement targets of the tracking model
# =============================================================================

import math
import os

import numpy as np
import pytest

from . import bba_trk_float_model as fl
from . import bba_trk_model as tm
from . import bba_trk_stimulus as st
from . import bba_trk_targets as tt
from .bba_trk_targets import (ACCELERATION_G, AID_PERIOD, AIDED_DUMPS, AIDED_PROFILE, CN0_DBHZ, HOLD_DUMPS,
                              JITTER_PROFILE, LOCK_PROFILE, LOCK_SETTINGS, MEASURE_PROFILE, PULL_LIMIT,
                              PULL_PROFILE, REPLAYED, SETTLE_DUMPS, STEP_SECONDS, wrapped)

# Each target runs at CI size by default. BBA_TRK_FULL=1 adds the full-size
# runs, which take several minutes each on eight cores.
FULL = os.environ.get("BBA_TRK_FULL", "0") == "1"
full_only = pytest.mark.skipif(not FULL, reason="full-size run, set BBA_TRK_FULL=1")

T = tt.T_DUMP
WORD = 1 << 32

# =============================================================================
# Sizes
# =============================================================================
SIZES = {
    #                  ci      full
    "loss_seeds":      (4,     8),
    "loss_dumps":      (5000,  20000),
    "jitter_seeds":    (8,     16),
    "jitter_dumps":    (2000,  6000),
    "pull_seeds":      (8,     20),
    "aiding_seeds":    (1,     6),
    "vector_dumps":    (400,   2000),
    "measure_seeds":   (1,     6),
}


def size(name: str, full: bool) -> int:
    return SIZES[name][1 if full else 0]


def report(name: str, text: str):
    print(f"\n{name}: {text}")


# =============================================================================
# Quantization loss
# =============================================================================
def loss_run(seed_and_dumps):
    seed, dumps = seed_and_dumps
    signal = tt.target_signal(seed, length=127)
    cfg = tt.handover(signal)
    run = tm.RunCfg(n=1, carrier_open=1, code_open=1)
    channel = tt.Run(signal, cfg, run, [tm.profile_coefficients(0, 0, 0, T)] * 4)
    records = channel.run_dumps(dumps, ideal=True)
    ideal = np.array(channel.ideal[:len(records)])
    prompt = np.array([r["IP"] + 1j * r["QP"] for r in records])
    return tt.snr(ideal), tt.snr(prompt), 127 * 8 / tt.FS


def check_quantization_loss(full: bool):
    derived = tt.quantization_loss_db()
    seeds = size("loss_seeds", full)
    results = tt.parallel_map(loss_run, [(seed, size("loss_dumps", full)) for seed in range(seeds)])
    ideal = np.array([r[0] for r in results])
    fixed = np.array([r[1] for r in results])
    dump_time = results[0][2]
    measured = 10 * math.log10(np.mean(ideal) / np.mean(fixed))
    report("quantization loss",
           f"derived {derived['total_db']:.3f} dB (input {derived['input_db']:.3f}, mix {derived['mix_db']:.3f}), "
           f"measured {measured:.3f} dB over {seeds} x {size('loss_dumps', full)} dumps, "
           f"ideal SNR {np.mean(ideal):.4f} against {dump_time * 10 ** (CN0_DBHZ / 10):.4f}")
    assert abs(np.mean(ideal) / (dump_time * 10 ** (CN0_DBHZ / 10)) - 1.0) < 0.05
    assert abs(measured - derived["total_db"]) < 0.05


def test_quantization_loss():
    check_quantization_loss(False)


@full_only
def test_quantization_loss_full():
    check_quantization_loss(True)


# =============================================================================
# PLL and DLL jitter
# =============================================================================
def jitter_run(seed_and_dumps):
    seed, dumps = seed_and_dumps
    signal = tt.target_signal(seed, aligned=True)
    cfg = tt.handover(signal)
    run = tm.RunCfg(n=tt.PERIODS, auto=0, force_stage=1, lock_profile=1)
    channel = tt.Run(signal, cfg, run, [JITTER_PROFILE] * 4)
    records = channel.run_dumps(dumps)
    carrier = channel.carrier_error(records)[SETTLE_DUMPS:]
    code = channel.code_error(records)[SETTLE_DUMPS:]
    return (np.sum((carrier - carrier.mean()) ** 2), np.sum((code - code.mean()) ** 2), carrier.size,
            float(np.ptp(carrier)))


def check_jitter(full: bool):
    loss = tt.quantization_loss_db()["total_db"]
    cn0 = CN0_DBHZ - loss
    pll_bandwidth = fl.noise_bandwidth(JITTER_PROFILE, T, "pll")
    dll_bandwidth = fl.noise_bandwidth(JITTER_PROFILE, T, "dll", updates=int(40 / (2 * T)))
    pll_theory = tt.pll_jitter_cycles(pll_bandwidth, cn0, T)
    # early-minus-late power formula at one chip spacing (half spacing 0.5)
    dll_theory = tt.dll_jitter_chips(dll_bandwidth, cn0, T, spacing_chips=1.0)

    seeds = size("jitter_seeds", full)
    results = tt.parallel_map(jitter_run, [(seed, size("jitter_dumps", full)) for seed in range(seeds)])
    count = sum(r[2] for r in results)
    pll = math.sqrt(sum(r[0] for r in results) / count)
    dll = math.sqrt(sum(r[1] for r in results) / count)
    report("PLL jitter", f"{pll:.5f} cycles against {pll_theory:.5f} ({pll / pll_theory:.3f}), "
           f"Bn {pll_bandwidth:.2f} Hz, C/N0 {cn0:.2f} dB-Hz, {seeds} seeds x {count // seeds} dumps")
    report("DLL jitter", f"{dll:.5f} chips against {dll_theory:.5f} ({dll / dll_theory:.3f}), "
           f"Bn {dll_bandwidth:.2f} Hz, spacing 1 chip")
    assert all(r[3] < 0.25 for r in results)
    assert abs(pll / pll_theory - 1.0) <= 0.25
    assert abs(dll / dll_theory - 1.0) <= 0.25


def test_jitter():
    check_jitter(False)


@full_only
def test_jitter_full():
    check_jitter(True)


# =============================================================================
# FLL pull-in
# =============================================================================
def pull_run(seed: int):
    sign = 1 if seed % 2 == 0 else -1
    rng = np.random.default_rng([0xF11, seed])
    signal = tt.target_signal(seed)
    cfg = tt.handover(signal, code_error_chips=float(rng.uniform(-0.25, 0.25)), doppler_error_hz=sign * 0.2 / T)
    run = tm.RunCfg(n=tt.PERIODS, pull_profile=0, lock_profile=1, **LOCK_SETTINGS)
    channel = tt.Run(signal, cfg, run, [PULL_PROFILE, LOCK_PROFILE, PULL_PROFILE, PULL_PROFILE])

    def locked(records):
        return [index for index, r in enumerate(records) if r["STAGE"] and r["PHASE_LOCK"]]

    def settled(records):
        first = locked(records)
        return bool(first) and len(records) >= first[0] + HOLD_DUMPS

    records = channel.run_dumps(PULL_LIMIT + HOLD_DUMPS, until=settled)
    first = locked(records)
    if not first:
        return None, False
    held = all(r["STAGE"] for r in records[first[0]:first[0] + HOLD_DUMPS])
    return first[0] + 1, held


def check_pull_in(full: bool):
    seeds = size("pull_seeds", full)
    results = tt.parallel_map(pull_run, range(seeds))
    dumps = [r[0] for r in results]
    report("FLL pull-in", f"lock stage with phase lock after {dumps} dumps, "
           f"worst {max(d or 10 ** 9 for d in dumps)}, {seeds} seeds")
    assert all(d is not None and d <= PULL_LIMIT for d in dumps)
    assert all(r[1] for r in results)


def test_pull_in():
    check_pull_in(False)


@full_only
def test_pull_in_full():
    check_pull_in(True)


# =============================================================================
# Aiding through an acceleration step
# =============================================================================
def aided_run(arguments):
    seed, aided = arguments
    step_rate = ACCELERATION_G * tt.STANDARD_GRAVITY / tt.L1_WAVELENGTH
    if seed % 2:
        step_rate = -step_rate

    # the step lands just after a commit, so the aiding misses it for almost 20 ms
    first_commit = tt.START_SAMPLE + 4096
    step_sample = first_commit + round(STEP_SECONDS * tt.FS / AID_PERIOD) * AID_PERIOD + 1 + 997 * seed
    signal = tt.target_signal(seed, aligned=True, steps=[st.Step(sample=step_sample, rate=step_rate)])
    cfg = tt.handover(signal)
    forced = tm.RunCfg(n=tt.PERIODS, auto=0, force_stage=1, lock_profile=1, **LOCK_SETTINGS)
    automatic = tm.RunCfg(n=tt.PERIODS, auto=1, lock_profile=1, **LOCK_SETTINGS)
    events = [tt.Event(tt.START_SAMPLE + 20 * tt.SAMPLES_PER_DUMP, tt.loop_writes(automatic))]
    last = tt.START_SAMPLE + (AIDED_DUMPS + 2) * tt.SAMPLES_PER_DUMP
    if aided:
        events += tt.commit_events(tt.aiding_commits(signal, first_commit, last, AID_PERIOD))
    channel = tt.Run(signal, cfg, forced, [AIDED_PROFILE] * 4, events=events)
    records = channel.run_dumps(AIDED_DUMPS)

    error = channel.carrier_error(records)
    numbers = np.array([r["DUMP_SAMPLE"] for r in records])
    before = (numbers < step_sample) & (numbers > tt.START_SAMPLE + SETTLE_DUMPS * tt.SAMPLES_PER_DUMP)
    after = numbers >= step_sample
    excursion = float(np.max(np.abs(error[after] - error[before].mean())))
    stages = [r["STAGE"] for r in records[30:]]
    return all(stages), excursion


def check_aiding(full: bool):
    seeds = range(size("aiding_seeds", full))
    results = tt.parallel_map(aided_run, [(seed, aided) for seed in seeds for aided in (True, False)])
    aided, unaided = results[0::2], results[1::2]
    report("aiding", "aided (lock stage held, largest phase excursion in cycles) "
           f"{[(held, round(excursion, 3)) for held, excursion in aided]}, unaided "
           f"{[(held, round(excursion, 3)) for held, excursion in unaided]}")

    # a Costas slip moves the phase by half a cycle, so a quarter cycle marks one
    for held, excursion in aided:
        assert held and excursion < 0.25
    for held, excursion in unaided:
        assert not held or excursion >= 0.25


def test_aiding():
    check_aiding(False)


@full_only
def test_aiding_full():
    check_aiding(True)


# =============================================================================
# Vector mode
# =============================================================================
def check_vector_mode(full: bool):
    seed = 11
    dumps = size("vector_dumps", full)
    signal = tt.target_signal(seed, doppler_hz=-2345.6, doppler_rate_hz_s=35.0,
                            steps=[st.Step(sample=tt.START_SAMPLE + 150 * tt.SAMPLES_PER_DUMP + 77, rate=-60.0)])
    cfg = tt.handover(signal, code_error_chips=0.05, doppler_error_hz=3.0)
    run = tm.RunCfg(n=tt.PERIODS, auto=0, force_stage=1, lock_profile=1, carrier_open=1, code_open=1,
                    **LOCK_SETTINGS)
    last = tt.START_SAMPLE + (dumps + 2) * tt.SAMPLES_PER_DUMP
    rng = np.random.default_rng([0xAC, seed])
    offsets = rng.integers(-4000, 4000, size=1000)
    commits = tt.aiding_commits(signal, tt.START_SAMPLE + 3000, last, AID_PERIOD + 123,
                                code_offset=lambda k: int(offsets[k]))
    channel = tt.Run(signal, cfg, run, [LOCK_PROFILE] * 4, events=tt.commit_events(commits))
    records = channel.run_dumps(dumps)
    assert len(records) == dumps

    # NCO words: loop words zero, phases as the integer prediction
    phase, code = tt.predict_open_loop(cfg, channel.if_word, commits, records[-1]["DUMP_SAMPLE"])
    length = len(signal.code)
    mismatches = 0
    for r in records:
        index = r["DUMP_SAMPLE"] - cfg.start_time
        wide = int(phase[index]) % (1 << 64)
        periods = ((r["EPOCH"] - cfg.epoch) & (WORD - 1))
        total = periods * length * WORD + r["CODE_FRAC"]
        mismatches += (r["CARRIER_LOOP"] != 0 or r["CODE_LOOP"] != 0
                       or (r["CARRIER_CYCLES"], r["CARRIER_PHASE"]) != (wide >> 32, wide & (WORD - 1))
                       or int(code[index]) != total or int(code[index - 1]) >> 32 >= periods * length)

    # discriminators: replayed through the loop update, and against the float ones
    state = tm.LoopState()
    replay = 0
    outside = 0
    previous = None
    for index, r in enumerate(records):
        sums = (r["IE"], r["QE"], r["IP"], r["QP"], r["IL"], r["QL"])
        entry = tm.DumpEntry(channel=0, generation=1, first=(index == 0), pilot=cfg.pilot, sample_lost=False,
                             sample=r["DUMP_SAMPLE"], epoch=r["EPOCH"], sec_index=r["SEC_INDEX"],
                             phase=r["CARRIER_PHASE"], cycles=r["CARRIER_CYCLES"], frac=r["CODE_FRAC"],
                             run=run, sums=sums, saturated=(False,) * 3)
        update = tm.loop_update(state, entry, [LOCK_PROFILE] * 4)
        replay += any(int(r[key]) != int(update[key.lower()]) for key in REPLAYED)

        # Allow about 8 LSB of CORDIC truncation on the 16-bit inputs, because
        # small sums are not scaled up before the CORDIC.
        early, prompt, late = (complex(sums[k], sums[k + 1]) for k in (0, 2, 4))
        values = list(sums) + ([previous.real, previous.imag] if previous is not None else [])
        scale = 2.0 ** max(0, max(abs(int(v)).bit_length() for v in values) - 15)
        pll = fl.pll_error(prompt, bool(cfg.pilot)) * 65536
        period = 65536 if cfg.pilot else 32768
        outside += wrapped(r["PLL"] - pll, period) > 4 + 8 * 65536 / (2 * math.pi * abs(prompt) / scale + 1)
        dll = fl.dll_error(early, late) * 32768
        total = 1.6468 * (abs(early) + abs(late)) / scale
        outside += abs(r["DLL"] - dll) > 8 + 16 * (32768 + abs(dll)) / (total + 1)
        if previous is not None:
            fll = fl.fll_error(previous, prompt, bool(cfg.pilot)) * 65536
            product = abs(previous) * abs(prompt) / scale ** 2
            product /= 2.0 ** max(0, math.ceil(math.log2(product + 1)) - 15)
            outside += wrapped(r["FLL"] - fll, period) > 4 + 8 * 65536 / (2 * math.pi * product + 1)
        previous = prompt
    report("vector mode", f"{dumps} dumps, {mismatches} NCO mismatches, {replay} loop update mismatches, "
           f"{outside} discriminators outside the float bound")
    assert mismatches == 0
    assert replay == 0
    assert outside == 0


def test_vector_mode():
    check_vector_mode(False)


@full_only
def test_vector_mode_full():
    check_vector_mode(True)


# =============================================================================
# Measurements on a noiseless signal
# =============================================================================
MEASURE_DUMPS = 1000
MEASURE_FROM = 800


def measure_run(seed: int):
    rng = np.random.default_rng([0x3EA5, seed])
    signal = tt.target_signal(seed, cn0_dbhz=None, doppler_hz=float(rng.uniform(-4000, 4000)),
                            doppler_rate_hz_s=float(rng.uniform(-50, 50)))
    cfg = tt.handover(signal, code_error_chips=float(rng.uniform(-0.1, 0.1)),
                      doppler_error_hz=float(rng.uniform(-10, 10)), pilot=1)
    run = tm.RunCfg(n=tt.PERIODS, pull_profile=0, lock_profile=1, **LOCK_SETTINGS)
    channel = tt.Run(signal, cfg, run, [PULL_PROFILE, MEASURE_PROFILE, PULL_PROFILE, PULL_PROFILE])
    records = channel.run_dumps(MEASURE_DUMPS)[MEASURE_FROM:]
    carrier = channel.carrier_error(records)
    code = channel.code_error(records)
    cycles = np.round(carrier)
    return (all(r["STAGE"] and r["PHASE_LOCK"] for r in records), float(np.max(np.abs(carrier - cycles))),
            bool(np.all(cycles == cycles[0])), float(np.max(np.abs(code))))


def check_measurements(full: bool):
    seeds = size("measure_seeds", full)
    results = tt.parallel_map(measure_run, range(seeds))
    report("measurements", f"largest carrier phase error {max(r[1] for r in results):.5f} cycles, "
           f"largest code phase error {max(r[3] for r in results):.5f} chips, "
           f"{seeds} seeds x {MEASURE_DUMPS - MEASURE_FROM} dumps in lock")
    for locked, carrier, same_cycle, code in results:
        assert locked and same_cycle
        assert carrier <= 0.02
        assert code <= 0.01


def test_measurements():
    check_measurements(False)


@full_only
def test_measurements_full():
    check_measurements(True)
