# =============================================================================
# test_im_limits.py : notch widths, zero limit and full-scale input
# =============================================================================

import math

import cocotb
import numpy as np

import bba_im_stimulus as st
from bba_im_env import ImEnv

SIZES = {
    #                  ci      heavy
    "full_scale":    (3072,   32768),
    "circle":        (3072,   32768),
    "extremes":      (6144,   65536),
}

PROGRAM_START = 4
UNIT_CIRCLE = 1 << 44
STAGE_MAX = (1 << 17) - 1
FULL_SCALE_TONE_HZ = 1.3e6


# =============================================================================
# Helpers
# =============================================================================
async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


def amplitude_db(amplitude: float, noise_sigma: float) -> float:
    return 10.0 * math.log10(amplitude ** 2 / (2.0 * noise_sigma ** 2))


def make_case(scene: st.Scene, settings: st.Settings, extra=()) -> st.Case:
    rendered = scene.render()
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    cycle = transfers[-1].cycle + 2
    for write, addr, data, error in extra:
        transfers.append(st.Transfer(cycle, write, addr, data, expect_error=error))
        cycle += 2
    transfers.append(st.Transfer(cycle, True, st.REG_IRQ_ENABLE, st.IRQ_ALL))
    arrival_list = st.arrivals(st.regular_cycles(scene.count, start=cycle + 2), rendered.i, rendered.q)
    return st.Case(arrival_list, transfers, scene, rendered)


def zero_power(zero) -> int:
    return zero[0] * zero[0] + zero[1] * zero[1]


def check_common(env: ImEnv, case: st.Case, label: str):
    """Zeros inside the circle, stage outputs inside 18 bits, outputs inside +-7."""
    records = env.model.records
    board = env.board
    board.expect(len(records) == case.scene.count, f"{label}: {len(records)} samples out of {case.scene.count}")
    outside = [number for number, record in enumerate(records)
               if any(zero_power(zero) > UNIT_CIRCLE for zero in record.zero)]
    board.expect(not outside, f"{label}: zero outside the unit circle after samples {outside[:5]}")
    largest = [max(max(abs(record.stage_out[stage][0]), abs(record.stage_out[stage][1])) for record in records)
               for stage in range(4)]
    board.expect(max(largest) <= STAGE_MAX, f"{label}: stage output parts up to {largest}")
    clips = sum(record.out_clips for record in records)
    in_clips = sum(record.in_clips for record in records)
    env.log.info(f"{label}: largest stage output parts {largest}, {in_clips} input and {clips} output clips")
    board.expect(all(abs(part) <= 7 for record in records for part in record.out), f"{label}: output beyond 7")
    return records


# =============================================================================
# Full-scale tone and noise at both widths
# =============================================================================
def full_scale_tone_case(width: int, count: int) -> st.Case:
    noise_sigma = 12.0
    tone = st.Tone(amplitude_db(2100.0, noise_sigma), FULL_SCALE_TONE_HZ, 0.3)
    scene = st.Scene(count=count, noise_sigma=noise_sigma, tones=[tone], seed=31 + width)

    # stage 0 seeded on the tone drives a to max|x| / (1 - beta); the others
    # sit on the image, on DC and on nothing
    settings = st.Settings()
    zeros = [st.zero_fields(FULL_SCALE_TONE_HZ), st.zero_fields(-FULL_SCALE_TONE_HZ), (16384, 0), (0, 0)]
    for stage, zero in zip(settings.stages, zeros):
        stage.mode, stage.width, stage.step = st.MODE_ON, width, 6
        stage.zero_real, stage.zero_imag = zero
    return make_case(scene, settings)


def full_scale_noise_case(count: int) -> st.Case:
    scene = st.Scene(count=count, noise_sigma=1400.0, seed=35)
    settings = st.Settings()
    for index, stage in enumerate(settings.stages):
        stage.mode = st.MODE_ON if index % 2 else st.MODE_AUTO
        stage.width = 2 if index < 2 else 8
        stage.step = 1 + 4 * index
    return make_case(scene, settings)


async def full_scale_tone(env: ImEnv, width: int):
    label = f"full-scale tone, b = {width}"
    case = full_scale_tone_case(width, st.size(SIZES, "full_scale"))
    await st.run_case(env, case)
    records = check_common(env, case, label)

    # the tone is cancelled by stage 0 once the pole has charged
    start = min(8 << width, case.scene.count // 2)
    values = np.array([complex(*record.stage_out[0]) for record in records[start:]])
    residual = st.tone_residual_db(values, np.arange(start, len(records)), case.scene.tones[0],
                                   case.scene.noise_sigma)
    env.log.info(f"{label}: tone {residual:.1f} dB at stage 0 from sample {start}")
    env.board.expect(residual <= -30.0, f"{label}: tone {residual:.1f} dB at stage 0")
    env.board.fail_if_any()


async def full_scale_noise(env: ImEnv):
    label = "full-scale noise"
    case = full_scale_noise_case(st.size(SIZES, "full_scale"))
    await st.run_case(env, case)
    check_common(env, case, label)
    env.board.expect(case.rendered.clips > 0, f"{label}: the input never reached full scale")
    env.board.fail_if_any()


# =============================================================================
# Zero on the unit circle
# =============================================================================
async def zero_on_circle(env: ImEnv):
    """Zeros seeded on the circle with a tone on each: the candidates leave
    the circle and z moves inward by fdiv(z, 2^16)."""
    label = "zero on the circle"
    count = st.size(SIZES, "circle")
    noise_sigma = 6.0
    tones = [st.Tone(amplitude_db(600.0, noise_sigma), 0.0, 0.1),
             st.Tone(amplitude_db(300.0, noise_sigma), st.zero_offset_hz(11585, 11585), 0.5)]
    scene = st.Scene(count=count, noise_sigma=noise_sigma, tones=tones, seed=36)
    settings = st.Settings()
    seeds = [(16384, 0), (11585, 11585), (0, -16384), (-16384, 0)]
    for stage, zero in zip(settings.stages, seeds):
        stage.mode, stage.width, stage.step = st.MODE_ON, 8, 1
        stage.zero_real, stage.zero_imag = zero

    # range checks at the circle: 2^28 is inside, one more is not
    extra = [(True, st.reg_notch_zero(0), (1 & 0xFFFF) << 16 | 16384, True),
             (True, st.reg_notch_zero(1), (11586 & 0xFFFF) << 16 | 11585, True),
             (True, st.reg_notch_zero(1), (11585 & 0xFFFF) << 16 | 11585, False),
             (True, st.reg_notch_zero(2), (-16384 & 0xFFFF) << 16, False),
             (False, st.reg_notch_zero(0), 0, False)]
    case = make_case(scene, settings, extra)
    accesses = await st.run_case(env, case)
    records = check_common(env, case, label)
    board = env.board

    seen = [access for access in accesses if access.address == st.reg_notch_zero(0) and not access.write]
    board.expect(bool(seen) and seen[0].read_data == 16384, "zero on the circle: refused NOTCH_ZERO write changed it")

    # inward moves: z - fdiv(z, 2^16) per part, from the previous sample's z
    moves = [0] * 4
    for previous, record in zip(records, records[1:]):
        for stage in range(4):
            old, new = previous.zero[stage], record.zero[stage]
            if new != old and new == (old[0] - (old[0] >> 16), old[1] - (old[1] >> 16)):
                moves[stage] += 1
    env.log.info(f"{label}: inward moves per stage {moves}, |z| at the end "
                 f"{[round(math.sqrt(zero_power(zero)) / 2 ** 22, 6) for zero in records[-1].zero]}")
    board.expect(moves[0] > 0 and moves[1] > 0, f"{label}: no inward move on the stages holding a tone, {moves}")
    board.fail_if_any()


# =============================================================================
# Steps, averages and ratios at their bounds
# =============================================================================
async def extremes(env: ImEnv):
    label = "bounds"
    count = st.size(SIZES, "extremes")
    noise_sigma = 10.0
    tones = [st.Tone(35.0, -3.1e6, 0.2), st.Tone(25.0, 2.2e6, 0.6)]
    scene = st.Scene(count=count, noise_sigma=noise_sigma, tones=tones,
                     pulses=[st.RectPulse(count // 2, 64, 45.0)], seed=37)
    settings = st.Settings(gain=st.gain_fields(2.83 / noise_sigma))
    shapes = [(st.MODE_AUTO, 2, 1, 4, 0x0100, 0x0100),
              (st.MODE_AUTO, 8, 15, 16, 0xFFFF, 0xFFFF),
              (st.MODE_AUTO, 2, 15, 4, 0xFFFF, 0x0100),
              (st.MODE_ON, 8, 1, 16, 0x0100, 0xFFFF)]
    for stage, (mode, width, step, average, engage, release) in zip(settings.stages, shapes):
        stage.mode, stage.width, stage.step, stage.average = mode, width, step, average
        stage.engage, stage.release = engage, release
    case = make_case(scene, settings)
    await st.run_case(env, case)
    records = check_common(env, case, label)
    board = env.board

    # t = 4 decides from sample 63 on, t = 16 never within the run
    engaged = [next((number for number, record in enumerate(records) if record.engaged[stage]), None)
               for stage in range(4)]
    env.log.info(f"{label}: first engagement per stage {engaged}")
    board.expect(engaged[0] is None or engaged[0] >= (4 << 4) - 1,
                 f"{label}: stage 0 engaged at sample {engaged[0]}, before its first decision")
    if count < 4 << 16:
        board.expect(engaged[1] is None and engaged[3] is None,
                     f"{label}: a stage with t = 16 engaged before its first decision, {engaged}")
    board.expect(engaged[0] is not None, f"{label}: stage 0 with a ratio of 1 never engaged")
    board.fail_if_any()


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def full_scale_tone_narrow(dut):
    """A tone at full scale through four ON stages at b = 8, stage 0 seeded on it."""
    await full_scale_tone(await start(dut), 8)


@cocotb.test()
async def full_scale_tone_wide(dut):
    """A tone at full scale through four ON stages at b = 2, stage 0 seeded on it."""
    await full_scale_tone(await start(dut), 2)


@cocotb.test()
async def full_scale_noise_both_widths(dut):
    """Noise clipping at full scale through stages at b = 2 and b = 8, ON and AUTO."""
    await full_scale_noise(await start(dut))


@cocotb.test()
async def zero_limit_inward_move(dut):
    """Zeros seeded on the unit circle under tones, with the NOTCH_ZERO range
    check at the circle."""
    await zero_on_circle(await start(dut))


@cocotb.test()
async def settings_at_bounds(dut):
    """Steps 1 and 15, averages 4 and 16, ratios 0x0100 and 0xFFFF, and a
    pulse through the stages with blanking off."""
    await extremes(await start(dut))
