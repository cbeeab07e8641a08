# =============================================================================
# test_im_tones.py : several tones on several notch stages
# =============================================================================

import cocotb
import numpy as np

import bba_im_float_model as fl
import bba_im_stimulus as st
from bba_im_env import ImEnv
from bba_im_model import ImModel

SIZES = {
    #                ci      heavy
    "two":         (12288,  16 * st.SAMPLES_PER_MS),
    "four":        (20480,  16 * st.SAMPLES_PER_MS),
}

ZERO_BOUND_HZ = 10e3
RESPONSE_MARGIN_DB = 1.0
RESPONSE_FLOOR_DB = -50.0
LOSS_BOUND_DB = 3.0
WIDTH = 6
STEP = 6
PROGRAM_START = 4

TWO_TONES = [st.Tone(35.0, -1.75e6, 0.2), st.Tone(35.0, 1.5e6, 0.7)]
FOUR_TONES = [st.Tone(38.0, -5.0e6, 0.1), st.Tone(35.0, -2.0e6, 0.4),
              st.Tone(32.0, 1.5e6, 0.6), st.Tone(29.0, 4.5e6, 0.9)]


# =============================================================================
# Cases
# =============================================================================
def tones_case(tones, stages: int, count: int, seed: int, noise_sigma: float, without=()) -> st.Case:
    signal = st.Bpsk(st.random_code(1023, seed), cn0_dbhz=45.0, offset_hz=-800.0, code_phase=311.5)
    scene = st.Scene(count=count, noise_sigma=noise_sigma, signal=signal, tones=list(tones), seed=seed)
    settings = st.Settings(gain=st.gain_fields(2.83 / noise_sigma))
    for stage in settings.stages[:stages]:
        stage.mode, stage.width, stage.step = st.MODE_AUTO, WIDTH, STEP
    rendered = scene.render(without)
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    first = transfers[-1].cycle + 2
    arrival_list = st.arrivals(st.regular_cycles(count, start=first), rendered.i, rendered.q)
    return st.Case(arrival_list, transfers, scene, rendered)


def match_zeros(zeros, tones):
    """Tone index nearest each zero and the distance in Hz."""
    matches = []
    for zero in zeros:
        frequency = st.zero_offset_hz(*zero)
        distances = [abs(frequency - tone.offset_hz) for tone in tones]
        nearest = int(np.argmin(distances))
        matches.append((nearest, frequency - tones[nearest].offset_hz))
    return matches


# =============================================================================
# Checks
# =============================================================================
def check_tones(env: ImEnv, case: st.Case, stages: int, label: str):
    records = env.model.records
    board = env.board
    tones = case.scene.tones
    count = case.scene.count
    board.expect(len(records) == count, f"{label}: {len(records)} samples out of {count}")

    # every stage engaged and holding
    for stage in range(stages):
        engaged = next((number for number, record in enumerate(records) if record.engaged[stage]), None)
        env.log.info(f"{label}: stage {stage} engaged after sample {engaged}")
        board.expect(engaged is not None, f"{label}: stage {stage} never engaged")
        board.expect(records[-1].engaged[stage], f"{label}: stage {stage} not engaged at the end")

    # one zero on each tone
    matches = match_zeros(records[-1].zero[:stages], tones)
    for stage, (tone, error_hz) in enumerate(matches):
        env.log.info(f"{label}: stage {stage} on the tone at {tones[tone].offset_hz / 1e6:+.2f} MHz, "
                     f"{error_hz:+.0f} Hz off")
        board.expect(abs(error_hz) <= ZERO_BOUND_HZ, f"{label}: stage {stage} zero {error_hz:+.0f} Hz "
                     f"from the nearest tone")
    board.expect(sorted(tone for tone, _ in matches) == list(range(len(tones))),
                 f"{label}: the zeros do not cover every tone, {matches}")

    # tones left at the last stage, against the cascade of first-order notches
    # at each sample's zeros, averaged as the projection averages
    start = 3 * count // 4
    last = np.array([complex(*record.stage_out[stages - 1]) for record in records[start:]])
    zeros = np.array([[complex(*record.zero[stage]) / 2 ** 22 for stage in range(stages)]
                      for record in records[start - 1:count - 1]])
    # The 4-bit output compresses several strong residuals, so at the port a
    # tone is only held to be no stronger than at the last stage.
    gain = np.mean([st.gain_value(*record.gain) for record in records[start:]])
    port = np.array([complex(*record.out) for record in records[start:]])
    for tone in tones:
        residual = st.tone_residual_db(last, np.arange(start, count), tone, case.scene.noise_sigma)
        at_port = st.tone_residual_db(port, np.arange(start, count), tone, case.scene.noise_sigma, 1.0 / gain)
        board.expect(at_port <= max(residual, RESPONSE_FLOOR_DB) + RESPONSE_MARGIN_DB,
                     f"{label}: tone at {tone.offset_hz / 1e6:+.2f} MHz {at_port:.1f} dB at the output port, "
                     f"{residual:.1f} dB at stage {stages - 1}")
        response = np.prod(fl.notch_response(zeros, WIDTH, tone.offset_hz / st.SAMPLE_RATE_HZ), axis=1)
        predicted = 20.0 * np.log10(abs(np.mean(response)))
        env.log.info(f"{label}: tone at {tone.offset_hz / 1e6:+.2f} MHz {residual:.1f} dB at stage "
                     f"{stages - 1} and {at_port:.1f} dB at the output port, {predicted:.1f} dB by the notch "
                     f"responses")
        board.expect(abs(max(residual, RESPONSE_FLOOR_DB) - max(predicted, RESPONSE_FLOOR_DB)) <= RESPONSE_MARGIN_DB,
                     f"{label}: tone at {tone.offset_hz / 1e6:+.2f} MHz {residual:.1f} dB, "
                     f"{predicted:.1f} dB by the notch responses")


def check_loss(env: ImEnv, case: st.Case, stages: int, label: str):
    """Paired SNR loss against the same noise and signal with no tone, heavy size only."""
    count = case.scene.count
    if count < 4 * st.SAMPLES_PER_MS:
        env.log.info(f"{label}: SNR loss at the heavy size only")
        return
    reference, _ = st.dry_run(tones_case(case.scene.tones, stages, count, case.scene.seed,
                                         case.scene.noise_sigma, without=("tones",)), ImModel)
    start = 2 * st.SAMPLES_PER_MS
    stop = start + (count - start) // st.SAMPLES_PER_MS * st.SAMPLES_PER_MS
    values = np.array([complex(*record.out) for record in env.model.records[start:stop]])
    plain = np.array([complex(*record.out) for record in reference.records[start:stop]])
    loss = st.snr_loss_db(values, plain, np.arange(start, stop), case.scene.signal)
    env.log.info(f"{label}: post-correlation SNR loss {loss:.2f} dB")
    env.board.expect(loss <= LOSS_BOUND_DB, f"{label}: SNR loss {loss:.2f} dB, bound {LOSS_BOUND_DB} dB")


# =============================================================================
# Tests
# =============================================================================
async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


async def two_tones(env: ImEnv):
    case = tones_case(TWO_TONES, 2, st.size(SIZES, "two"), seed=5, noise_sigma=8.0)
    await st.run_case(env, case)
    check_tones(env, case, 2, "two tones")
    check_loss(env, case, 2, "two tones")
    env.board.fail_if_any()


async def four_tones(env: ImEnv):
    case = tones_case(FOUR_TONES, 4, st.size(SIZES, "four"), seed=6, noise_sigma=6.0)
    await st.run_case(env, case)
    check_tones(env, case, 4, "four tones")
    env.board.fail_if_any()


@cocotb.test()
async def two_tones_two_stages(dut):
    """Two tones 35 dB above the noise, 3.25 MHz apart, on stages 0 and 1 in AUTO."""
    await two_tones(await start(dut))


@cocotb.test()
async def four_tones_four_stages(dut):
    """Four tones from 38 to 29 dB above the noise on all four stages in AUTO."""
    await four_tones(await start(dut))
