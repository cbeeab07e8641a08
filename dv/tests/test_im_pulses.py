# =============================================================================
# test_im_pulses.py : pulse blanking in front of an engaged notch
# =============================================================================

import cocotb
import numpy as np

import bba_im_float_model as fl
import bba_im_stimulus as st
from bba_im_env import ImEnv
from bba_im_model import ImModel

SIZES = {
    #                      ci      heavy
    "tone_samples":      (16384,  8 * st.SAMPLES_PER_MS),
    "pulse_samples":     (16384,  16 * st.SAMPLES_PER_MS),
}
# Pair rate of the CI size, raised so that a short run meets several pairs
CI_RATE_HZ = 8000.0
DME_RATE_HZ = 2700.0

PROGRAM_START = 4
SUPPRESSION_DB = -30.0
ZERO_BOUND_HZ = 10e3
ENERGY_BOUND = 0.99
LOSS_BOUND_DB = 1.0

# IM-1 case: a relative threshold would sit on the tone's power and let the
# Gaussian tails through, so an absolute level just above the tone's crest
# plus six noise deviations is used instead.
TONE_SIGMA = 4.0
TONE_DB = 40.0
TONE_HZ = 2.0e6
PULSE_DB = 50.0
TONE_LEVEL = int((st.level_amplitude(TONE_DB, TONE_SIGMA) + 6 * TONE_SIGMA) ** 2)
PULSE_FIRST = 2048
ENABLE_AT = 1536
AFTER_PULSE = 256


# =============================================================================
# Cases
# =============================================================================
def pulse_rate() -> float:
    return DME_RATE_HZ if st.heavy() else CI_RATE_HZ


def tone_pulse_case(count: int, pre: int, post: int, seed: int = 11) -> st.Case:
    scene = st.Scene(count=count, noise_sigma=TONE_SIGMA, tones=[st.Tone(TONE_DB, TONE_HZ, 0.25)],
                     pulses=[st.PulsePairs(pulse_rate(), PULSE_DB, offset_hz=-0.7e6, first=PULSE_FIRST,
                                           seed=seed)], seed=seed)
    settings = st.Settings(blank_enable=1, absolute=1, level=TONE_LEVEL, pre=pre, post=post,
                           gain=st.gain_fields(2.83 / TONE_SIGMA))
    stage = settings.stages[0]
    stage.mode = st.MODE_AUTO
    return make_case(scene, settings)


def dme_case(count: int, seed: int = 12, without=()) -> st.Case:
    signal = st.Bpsk(st.random_code(1023, seed), cn0_dbhz=45.0, offset_hz=600.0, code_phase=5.5)
    scene = st.Scene(count=count, noise_sigma=8.0, signal=signal,
                     pulses=[st.PulsePairs(pulse_rate(), 40.0, offset_hz=1.1e6, first=PULSE_FIRST, seed=seed)],
                     seed=seed)
    settings = st.Settings(blank_enable=1, pre=4, post=64, gain=st.gain_fields(2.83 / 8.0))
    return make_case(scene, settings, without)


def make_case(scene: st.Scene, settings: st.Settings, without=()) -> st.Case:
    """The settings with blanking off, then blanking on once the floor has settled.

    The floor starts at zero, so a blanker on from reset would blank every
    sample up to the run limit."""
    rendered = scene.render(without)
    enabled = settings.blank_enable
    settings.blank_enable = 0
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    first = transfers[-1].cycle + 2
    cycles = st.regular_cycles(scene.count, start=first)
    settings.blank_enable = enabled
    transfers += st.update([st.word_of(settings, st.REG_BLANK_CTRL)], int(cycles[ENABLE_AT]))
    arrival_list = st.arrivals(cycles, rendered.i, rendered.q)
    return st.Case(arrival_list, transfers, scene, rendered)


# =============================================================================
# Checks
# =============================================================================
def expected_blank(records, pre: int, post: int) -> np.ndarray:
    """Blank flags from the exceeding samples of banks with blanking on, by the
    window rule with no suspension: blanked when such a sample lies at most
    pre sweeps after it or post sweeps before it."""
    sweeps = np.array([record.sweep // st.SWEEP_CYCLES for record in records])
    exceeded = np.array([record.exceeded and record.settings.enable for record in records], dtype=bool)
    blank = exceeded.copy()
    for sweep in sweeps[exceeded]:
        blank |= (sweeps >= sweep - pre) & (sweeps <= sweep + post)
    return blank


def check_blanked_zero(env: ImEnv, records, label: str):
    bad = [number for number, record in enumerate(records) if record.blank
           and (tuple(record.out) != (0, 0) or tuple(record.v) != (0, 0)
                or any(tuple(value) != (0, 0) for value in record.stage_out))]
    env.board.expect(not bad, f"{label}: blanked samples {bad[:5]} not zero at the stages and the output")


def check_windows(env: ImEnv, records, pre: int, post: int, label: str):
    board = env.board
    board.expect(not any(record.suspended for record in records), f"{label}: a suspension started")
    blank = np.array([record.blank for record in records], dtype=bool)
    expected = expected_blank(records, pre, post)
    wrong = np.nonzero(blank != expected)[0]
    board.expect(len(wrong) == 0, f"{label}: blank flags differ from the window rule at samples "
                 f"{list(wrong[:5])}")
    starts = sum(record.pulse_start for record in records)
    runs = int(np.count_nonzero(np.diff(np.concatenate(([0], blank.astype(int)))) == 1))
    board.expect(starts == runs, f"{label}: {starts} pulse starts for {runs} blanking runs")
    return blank


def blank_runs(blank: np.ndarray):
    edges = np.diff(np.concatenate(([0], blank.astype(int), [0])))
    return list(zip(np.nonzero(edges == 1)[0], np.nonzero(edges == -1)[0]))


def float_outputs(case: st.Case, blank: np.ndarray, zero_fed: bool) -> np.ndarray:
    """Stage 0 in the float model on the same input and blank flags, holding
    the prediction as specified or, with zero_fed, fed zeros and frozen as
    the design was before review."""
    cfg = fl.StageSettings(mode=fl.MODE_AUTO, width=6, step=6, average=8, engage=1.5, release=1.25)
    stage = fl.Stage(cfg)
    values = case.rendered.i + 1j * case.rendered.q
    out = np.zeros(len(values), dtype=complex)
    for number, value in enumerate(values):
        if zero_fed and blank[number]:
            kept = (stage.z, stage.ax, stage.ay, stage.aa, stage.warm, stage.engaged)
            stage.step(0j)
            stage.z, stage.ax, stage.ay, stage.aa, stage.warm, stage.engaged = kept
        else:
            out[number] = stage.step(complex(value), bool(blank[number]))
    return out


def worst_after_runs(values: np.ndarray, blank: np.ndarray, tone: st.Tone, noise_sigma: float) -> float:
    worst = -200.0
    for _, end in blank_runs(blank):
        after = [number for number in range(end, min(end + AFTER_PULSE, len(values))) if not blank[number]]
        if len(after) >= AFTER_PULSE // 2:
            worst = max(worst, st.tone_residual_db(values[after], np.array(after), tone, noise_sigma))
    return worst


def check_tone_held(env: ImEnv, case: st.Case, blank: np.ndarray, label: str):
    """The tone stays down at the stage output just after every blanking run."""
    records = env.model.records
    board = env.board
    tone = case.scene.tones[0]
    runs = blank_runs(blank)
    board.expect(len(runs) >= 2, f"{label}: {len(runs)} blanking runs, the pulses were missed")
    engaged = next((number for number, record in enumerate(records) if record.engaged[0]), None)
    board.expect(engaged is not None and engaged < PULSE_FIRST,
                 f"{label}: stage 0 engaged after sample {engaged}, before the first pulse expected")

    worst = -200.0
    for first, end in runs:
        after = [number for number in range(end, min(end + AFTER_PULSE, len(records))) if not blank[number]]
        if len(after) < AFTER_PULSE // 2:
            continue
        values = np.array([complex(*records[number].stage_out[0]) for number in after])
        residual = st.tone_residual_db(values, np.array(after), tone, case.scene.noise_sigma)
        port = np.array([complex(*records[number].out) for number in after])
        gain = np.mean([st.gain_value(*records[number].gain) for number in after])
        at_port = st.tone_residual_db(port, np.array(after), tone, case.scene.noise_sigma, 1.0 / gain)
        worst = max(worst, residual, at_port)
        board.expect(max(residual, at_port) <= SUPPRESSION_DB, f"{label}: tone {residual:.1f} dB at the stage "
                     f"output and {at_port:.1f} dB at the port after the run at samples {first} to {end - 1}")
        board.expect(all(records[number].engaged[0] for number in range(first, end)),
                     f"{label}: stage 0 released during the run at samples {first} to {end - 1}")
    env.log.info(f"{label}: {len(runs)} blanking runs, tone at most {worst:.1f} dB at the stage output "
                 f"or the port in the {AFTER_PULSE} samples after each")

    drift = max(abs(st.zero_offset_hz(*records[end - 1].zero[0]) - tone.offset_hz) for _, end in runs)
    board.expect(drift <= ZERO_BOUND_HZ, f"{label}: zero {drift:.0f} Hz from the tone after a run")

    # the float stage agrees, and a stage fed zeros would not hold the tone
    held = worst_after_runs(float_outputs(case, blank, False), blank, tone, case.scene.noise_sigma)
    fed = worst_after_runs(float_outputs(case, blank, True), blank, tone, case.scene.noise_sigma)
    env.log.info(f"{label}: float stage {held:.1f} dB after the worst run, {fed:.1f} dB if fed zeros")
    board.expect(held <= SUPPRESSION_DB, f"{label}: float stage leaves the tone at {held:.1f} dB after a run")
    board.expect(fed > SUPPRESSION_DB, f"{label}: the pulses are too sparse to show a stage fed zeros")


# =============================================================================
# Tests
# =============================================================================
async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


async def tone_and_pulses(env: ImEnv, pre: int, post: int):
    label = f"pre {pre}, post {post}"
    case = tone_pulse_case(st.size(SIZES, "tone_samples"), pre, post)
    await st.run_case(env, case)
    records = env.model.records
    env.board.expect(len(records) == case.scene.count, f"{label}: {len(records)} samples out")
    check_blanked_zero(env, records, label)
    blank = check_windows(env, records, pre, post, label)
    check_tone_held(env, case, blank, label)
    energy = st.blanked_energy_fraction(case.rendered.components["pulses"], blank)
    env.log.info(f"{label}: {100 * energy:.2f}% of the pulse energy blanked, "
                 f"{100 * np.mean(blank):.2f}% of the samples")
    env.board.fail_if_any()


async def dme_pulses(env: ImEnv):
    label = "DME pairs"
    case = dme_case(st.size(SIZES, "pulse_samples"))
    await st.run_case(env, case)
    records = env.model.records
    check_blanked_zero(env, records, label)
    blank = check_windows(env, records, 4, 64, label)
    energy = st.blanked_energy_fraction(case.rendered.components["pulses"], blank)
    env.log.info(f"{label}: {100 * energy:.3f}% of the pulse energy blanked, "
                 f"{100 * np.mean(blank):.2f}% of the samples")
    env.board.expect(energy >= ENERGY_BOUND, f"{label}: {100 * energy:.3f}% of the pulse energy blanked")

    # paired SNR loss against the same signal and noise with no pulses
    count = case.scene.count
    blocks = (count - PULSE_FIRST) // st.SAMPLES_PER_MS
    if blocks >= 4:
        reference, _ = st.dry_run(dme_case(count, without=("pulses",)), ImModel)
        stop = PULSE_FIRST + blocks * st.SAMPLES_PER_MS
        values = np.array([complex(*record.out) for record in records[PULSE_FIRST:stop]])
        plain = np.array([complex(*record.out) for record in reference.records[PULSE_FIRST:stop]])
        loss = st.snr_loss_db(values, plain, np.arange(PULSE_FIRST, stop), case.scene.signal)
        env.log.info(f"{label}: post-correlation SNR loss {loss:.2f} dB")
        env.board.expect(loss <= LOSS_BOUND_DB, f"{label}: SNR loss {loss:.2f} dB, bound {LOSS_BOUND_DB} dB")
    else:
        env.log.info(f"{label}: SNR loss at the heavy size only")
    env.board.fail_if_any()


@cocotb.test()
async def pulses_over_engaged_notch(dut):
    """A tone held by stage 0 in AUTO across DME pairs, pre 15 and post 400:
    IM-1, blanked samples leave as zero and the tone stays down after each."""
    await tone_and_pulses(await start(dut), 15, 400)


@cocotb.test()
async def pulses_short_windows(dut):
    """The same with no pre-window and a post-window shorter than the pair
    spacing, so each pair gives two runs."""
    await tone_and_pulses(await start(dut), 0, 40)


@cocotb.test()
async def dme_pairs_in_noise(dut):
    """DME pairs 40 dB above the noise at the reset blanker settings but pre 4
    and post 64: at least 99% of the pulse energy blanked."""
    await dme_pulses(await start(dut))
