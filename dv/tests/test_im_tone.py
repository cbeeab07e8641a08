# =============================================================================
# test_im_tone.py : one tone cancelled by one notch stage
# =============================================================================

import math

import cocotb
import numpy as np

import bba_im_stimulus as st
from bba_im_env import ImEnv
from bba_im_model import ImModel

SIZES = {
    #                ci      heavy
    "samples":     (8192,   16 * st.SAMPLES_PER_MS),
    "quiet":       (32768,  1 << 20),
}

NOISE_SIGMA = 8.0
LEVEL_DB = 40.0
ENGAGE_BOUND = 4096
SUPPRESSION_DB = -30.0
ZERO_BOUND_HZ = 10e3
LOSS_BOUND_DB = 2.0
OFF_LOSS_DB = 8.0
QUIET_LOSS_DB = 0.2
BLANK_ON_AT = 4096

# Reset notch settings
WIDTH = 6
STEP = 6

PROGRAM_START = 4


# =============================================================================
# Cases
# =============================================================================
def tone_scene(offset_hz: float, seed: int, count: int) -> st.Scene:
    signal = st.Bpsk(st.random_code(1023, seed), cn0_dbhz=45.0, offset_hz=1500.0, code_phase=17.25)
    return st.Scene(count=count, noise_sigma=NOISE_SIGMA, signal=signal,
                    tones=[st.Tone(LEVEL_DB, offset_hz, phase=0.1 * seed)], seed=seed)


def tone_settings(mode: int, zero=(0, 0)) -> st.Settings:
    settings = st.Settings(gain=st.gain_fields(2.83 / NOISE_SIGMA))
    stage = settings.stages[0]
    stage.mode, stage.width, stage.step = mode, WIDTH, STEP
    stage.zero_real, stage.zero_imag = zero
    return settings


def tone_case(scene: st.Scene, settings: st.Settings, without=()) -> st.Case:
    rendered = scene.render(without)
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    first = transfers[-1].cycle + 2
    arrival_list = st.arrivals(st.regular_cycles(scene.count, start=first), rendered.i, rendered.q)
    return st.Case(arrival_list, transfers, scene, rendered)


# =============================================================================
# Measurements
# =============================================================================
def stage_output(records, stage: int) -> np.ndarray:
    return np.array([complex(*record.stage_out[stage]) for record in records])


def first_engaged(records, stage: int):
    for number, record in enumerate(records):
        if record.engaged[stage]:
            return number
    return None


def residual_db(records, scene: st.Scene, stage: int, start: int) -> float:
    values = stage_output(records[start:], stage)
    return st.tone_residual_db(values, np.arange(start, len(records)), scene.tones[0], scene.noise_sigma)


def output_values(records) -> np.ndarray:
    return np.array([complex(*record.out) for record in records])


def paired_loss_db(records, reference_records, scene: st.Scene, start: int) -> float:
    """Post-correlation SNR loss of whole milliseconds from sample start on."""
    blocks = (len(records) - start) // st.SAMPLES_PER_MS
    stop = start + blocks * st.SAMPLES_PER_MS
    numbers = np.arange(start, stop)
    return st.snr_loss_db(output_values(records[start:stop]), output_values(reference_records[start:stop]),
                          numbers, scene.signal)


def check_tone(env: ImEnv, case: st.Case, label: str, expect_engaged_by: int):
    records = env.model.records
    board = env.board
    count = case.scene.count
    board.expect(len(records) == count, f"{label}: {len(records)} samples out of {count}")

    engaged = first_engaged(records, 0)
    env.log.info(f"{label}: stage 0 engaged after sample {engaged}")
    board.expect(engaged is not None and engaged < expect_engaged_by,
                 f"{label}: stage 0 engaged after sample {engaged}, bound {expect_engaged_by}")
    board.expect(all(record.engaged[0] for record in records[(engaged or 0) + 1:]),
                 f"{label}: stage 0 released after engaging")

    # tone at the stage output over the second half
    start = count // 2
    residual = residual_db(records, case.scene, 0, start)
    env.log.info(f"{label}: tone {residual:.1f} dB at the stage output")
    board.expect(residual <= SUPPRESSION_DB, f"{label}: tone {residual:.1f} dB at the stage output, "
                 f"bound {SUPPRESSION_DB} dB")

    # the same at the output port, in input units through the mean gain
    gain = np.mean([st.gain_value(*record.gain) for record in records[start:]])
    at_port = st.tone_residual_db(output_values(records[start:]), np.arange(start, count), case.scene.tones[0],
                                  case.scene.noise_sigma, 1.0 / gain)
    env.log.info(f"{label}: tone {at_port:.1f} dB at the output port")
    board.expect(at_port <= SUPPRESSION_DB, f"{label}: tone {at_port:.1f} dB at the output port, "
                 f"bound {SUPPRESSION_DB} dB")

    zero = records[-1].zero[0]
    error_hz = st.zero_offset_hz(*zero) - case.scene.tones[0].offset_hz
    env.log.info(f"{label}: zero {error_hz:+.0f} Hz from the tone, |z| {math.hypot(*zero) / 2 ** 22:.5f}")
    board.expect(abs(error_hz) <= ZERO_BOUND_HZ, f"{label}: zero {error_hz:+.0f} Hz from the tone")
    return records


def check_loss(env: ImEnv, case: st.Case, settings: st.Settings, label: str):
    """Paired SNR loss against the same noise and signal with no tone, at the heavy size."""
    count = case.scene.count
    if count < 2 * st.SAMPLES_PER_MS:
        env.log.info(f"{label}: SNR loss needs whole milliseconds after engagement, heavy size only")
        return
    reference, _ = st.dry_run(tone_case(case.scene, settings, without=("tones",)), ImModel)
    loss = paired_loss_db(env.model.records, reference.records, case.scene, st.SAMPLES_PER_MS)
    env.log.info(f"{label}: post-correlation SNR loss {loss:.2f} dB")
    env.board.expect(loss <= LOSS_BOUND_DB, f"{label}: SNR loss {loss:.2f} dB, bound {LOSS_BOUND_DB} dB")

    off, _ = st.dry_run(tone_case(case.scene, tone_settings(st.MODE_OFF)), ImModel)
    off_loss = paired_loss_db(off.records, reference.records, case.scene, st.SAMPLES_PER_MS)
    shown = f"{off_loss:.2f} dB" if off_loss < 60.0 else "over 60 dB, no correlation peak left"
    env.log.info(f"{label}: SNR loss {shown} with the stages OFF")
    env.board.expect(off_loss > OFF_LOSS_DB, f"{label}: SNR loss {off_loss:.2f} dB with the stages OFF, "
                     f"{OFF_LOSS_DB} dB or more expected")


# =============================================================================
# No interference
# =============================================================================
async def no_interference(env: ImEnv):
    """Every function on, stages in AUTO: no stage engages, and at the heavy
    size the loss against the unquantized input stays within its bound."""
    count = st.size(SIZES, "quiet")
    scene = tone_scene(0.0, 4, count)
    scene.tones = []
    rendered = scene.render()
    settings = st.Settings(gain=st.gain_fields(2.83 / NOISE_SIGMA))
    for stage in settings.stages:
        stage.mode = st.MODE_AUTO
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    cycles = st.regular_cycles(count, start=transfers[-1].cycle + 2)

    # blanking goes on once the floor has settled
    settings.blank_enable = 1
    transfers += st.update([st.word_of(settings, st.REG_BLANK_CTRL)], int(cycles[BLANK_ON_AT]))
    case = st.Case(st.arrivals(cycles, rendered.i, rendered.q), transfers, scene, rendered)
    await st.run_case(env, case)
    records = env.model.records
    board = env.board

    engaged = [number for number, record in enumerate(records) if any(record.engaged)]
    blanked = sum(record.blank for record in records[BLANK_ON_AT:])
    env.log.info(f"no interference: {len(engaged)} samples with a stage engaged, {blanked} of "
                 f"{count - BLANK_ON_AT} blanked once blanking is on")
    board.expect(not engaged, f"no interference: a stage engaged from sample {engaged[:1]}")
    board.expect(all(record.settings.enable for record in records[BLANK_ON_AT + 1:]),
                 "no interference: blanking not on")

    start = st.SAMPLES_PER_MS
    blocks = (count - start) // st.SAMPLES_PER_MS
    stop = start + blocks * st.SAMPLES_PER_MS
    loss = st.snr_loss_db(output_values(records[start:stop]), rendered.total[start:stop],
                          np.arange(start, stop), scene.signal)
    env.log.info(f"no interference: SNR loss {loss:.2f} dB against the unquantized input over {blocks} ms")
    # Over a few milliseconds the estimate scatters by more than the bound,
    # so the bound is held at the heavy size only.
    if blocks >= 32:
        board.expect(loss <= QUIET_LOSS_DB, f"no interference: SNR loss {loss:.2f} dB, bound {QUIET_LOSS_DB} dB")
    env.board.fail_if_any()


# =============================================================================
# Tests
# =============================================================================
async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


async def auto_tone(env: ImEnv, offset_hz: float, seed: int):
    count = st.size(SIZES, "samples")
    settings = tone_settings(st.MODE_AUTO)
    case = tone_case(tone_scene(offset_hz, seed, count), settings)
    await st.run_case(env, case)
    label = f"AUTO at {offset_hz / 1e6:+.2f} MHz"
    check_tone(env, case, label, ENGAGE_BOUND)
    check_loss(env, case, settings, label)
    env.board.fail_if_any()


@cocotb.test()
async def tone_above_carrier(dut):
    """A tone 40 dB above the noise at +2.5 MHz, stage 0 in AUTO from z = 0."""
    await auto_tone(await start(dut), 2.5e6, seed=1)


@cocotb.test()
async def tone_below_carrier(dut):
    """A tone 40 dB above the noise at -4.75 MHz, stage 0 in AUTO from z = 0."""
    await auto_tone(await start(dut), -4.75e6, seed=2)


async def seeded_tone(env: ImEnv):
    count = st.size(SIZES, "samples")
    offset = 1.2e6
    settings = tone_settings(st.MODE_ON, st.zero_fields(offset))
    case = tone_case(tone_scene(offset, 3, count), settings)
    await st.run_case(env, case)

    # ON outputs y from the first sample, so the tone is down before any
    # decision once the pole has charged, beta^n falling below -50 dB by then
    records = env.model.records
    settle = 6 << settings.stages[0].width
    first_decision = 4 << settings.stages[0].average
    early = residual_db(records[:first_decision], case.scene, 0, settle)
    env.log.info(f"ON: tone {early:.1f} dB at the stage output over samples {settle} to {first_decision - 1}")
    env.board.expect(early <= SUPPRESSION_DB, f"ON: tone {early:.1f} dB before the first engagement "
                     f"decision, bound {SUPPRESSION_DB} dB")
    check_tone(env, case, "ON", first_decision)
    env.board.fail_if_any()


@cocotb.test()
async def tone_on_from_seeded_zero(dut):
    """Stage 0 ON from a zero seeded at a tone at +1.2 MHz: the tone is down
    from the first samples, and the engagement follows at its first decision."""
    await seeded_tone(await start(dut))


@cocotb.test()
async def no_tone_no_engagement(dut):
    """Noise and signal alone with the blanker on and all four stages in AUTO."""
    await no_interference(await start(dut))
