# =============================================================================
# test_im_agc.py : requantizer gain, AGC steps, limits and restarts
# =============================================================================

import math

import cocotb
import numpy as np

import bba_im_stimulus as st
from bba_im_env import ImEnv

SIZES = {
    #                   ci       heavy
    "step_before":    (4096,    32768),
    "step_after":     (98304,   1 << 18),
    "limits":         (3072,    16384),
    "manual":         (2048,    16384),
    "restart":        (4096,    16384),
}

PROGRAM_START = 4
SETTLE_BOUND = 1 << 18
LEVEL_BOUND_DB = 0.5
STEP_DB = 20.0
AGC_LIMIT_STATUS = st.STATUS_AGC_LIMIT


# =============================================================================
# Helpers
# =============================================================================
async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


def requantize(part: int, mantissa: int, shift: int) -> int:
    """Rounding half away from zero and symmetric saturation, from the formula."""
    product = part * mantissa
    if shift:
        magnitude = (abs(product) + (1 << (shift - 1))) >> shift
    else:
        magnitude = abs(product)
    return max(-7, min(7, magnitude if product >= 0 else -magnitude))


def gain_of(pair) -> float:
    return st.gain_value(*pair)


def noise_case(scene: st.Scene, settings: st.Settings, later=()) -> st.Case:
    """Settings before the first sample; later holds (sample, transfers builder)."""
    rendered = scene.render()
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    transfers.append(st.Transfer(transfers[-1].cycle + 2, True, st.REG_IRQ_ENABLE, st.IRQ_AGC_LIMIT))
    cycles = st.regular_cycles(scene.count, start=transfers[-1].cycle + 2)
    for sample, build in later:
        transfers += build(int(cycles[sample]))
    transfers.sort(key=lambda transfer: transfer.cycle)
    return st.Case(st.arrivals(cycles, rendered.i, rendered.q), transfers, scene, rendered)


def window_power(records, size: int) -> np.ndarray:
    """Output power per complex sample over consecutive windows of size samples."""
    power = np.array([record.out[0] ** 2 + record.out[1] ** 2 for record in records], dtype=float)
    count = len(power) // size
    return power[:count * size].reshape(count, size).mean(axis=1)


def reads(cycle: int, addresses) -> list:
    return [st.Transfer(cycle + 2 * index, False, addr) for index, addr in enumerate(addresses)]


# =============================================================================
# A 20 dB step at the reset AGC settings
# =============================================================================
async def input_step(env: ImEnv):
    before = st.size(SIZES, "step_before")
    after = st.size(SIZES, "step_after")
    sigma = 160.0
    scene = st.Scene(count=before + after, noise_sigma=sigma, power_steps=[st.LevelStep(before, -STEP_DB)], seed=41)

    # the initial gain sits at the level before the step, so the AGC starts settled
    settings = st.Settings(gain=st.gain_fields(2.83 / sigma))
    case = noise_case(scene, settings)
    await st.run_case(env, case)
    records = env.model.records
    board = env.board
    window = 1 << settings.agc_window

    levels = 10.0 * np.log10(window_power(records, window))
    steady_before = float(np.mean(levels[1:before // window]))
    tail = max(8, len(levels) // 16)
    steady = float(np.mean(levels[-tail:]))
    first_after = before // window
    outside = [index for index in range(first_after, len(levels)) if abs(levels[index] - steady) > LEVEL_BOUND_DB]
    settled = (outside[-1] + 1 - first_after) * window if outside else 0
    expected = math.log(10.0 ** (STEP_DB / 20.0)) / math.log(1.0 + 2.0 ** -settings.agc_step) * window
    env.log.info(f"step: output {steady_before:.2f} dB before, {steady:.2f} dB steady after, within "
                 f"{LEVEL_BOUND_DB} dB after {settled} samples, {expected:.0f} by the step size")
    board.expect(settled <= SETTLE_BOUND, f"step: output settled after {settled} samples, bound {SETTLE_BOUND}")
    board.expect(settled < after - tail * window, f"step: the run of {after} samples ended before settling")
    board.expect(abs(steady - steady_before) <= LEVEL_BOUND_DB,
                 f"step: steady output {steady:.2f} dB after the step, {steady_before:.2f} dB before")

    # the target level of the reset settings: a deviation of 2.83 steps per part
    theory = 10.0 * math.log10(2 * (2.83 ** 2 + 1.0 / 12.0))
    env.log.info(f"step: steady output against {theory:.2f} dB for 2.83 steps per part")
    board.expect(abs(steady - theory) <= 1.0, f"step: steady output {steady:.2f} dB, {theory:.2f} dB expected")
    board.fail_if_any()


# =============================================================================
# Gain limits
# =============================================================================
async def gain_limits(env: ImEnv):
    count = st.size(SIZES, "limits")
    sigma = 8.0
    third = count // 3
    high = st.gain_fields(0.05)
    low = st.gain_fields(2.0)
    scene = st.Scene(count=count, noise_sigma=sigma, power_steps=[st.LevelStep(third, 30.0)], seed=42)

    # Windows of 64 samples. The gain runs into GAIN_MAX below the level, the
    # 30 dB step then drives it down into GAIN_MIN, and a GAIN_MIN raised
    # above GAIN_MAX finally takes over.
    settings = st.Settings(agc_window=6, agc_step=2, gain=st.gain_fields(0.02), gain_max=high,
                           gain_min=st.gain_fields(0.01))
    raised = st.Settings(agc_window=6, agc_step=2, gain=st.gain_fields(0.02), gain_max=high, gain_min=low)
    crossed = [st.word_of(raised, st.REG_GAIN_MIN)]
    later = [(third, lambda cycle: reads(cycle, (st.REG_STATUS, st.REG_IRQ_STATUS)) +
              [st.Transfer(cycle + 4, True, st.REG_IRQ_STATUS, st.IRQ_AGC_LIMIT)]),
             (2 * third, lambda cycle: st.update(crossed, cycle))]
    case = noise_case(scene, settings, later)
    end = case.arrivals[-1][0] + st.LATENCY_CYCLES + 100
    case.transfers += reads(end, (st.REG_STATUS, st.REG_IRQ_STATUS, st.REG_MON_GAIN))
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board

    gains = [gain_of(record.gain) for record in records]
    first = records[:third]
    env.log.info(f"limits: gain {min(gains):.4f} to {max(gains):.4f}, GAIN_MAX {gain_of(high):.4f}, "
                 f"GAIN_MIN {gain_of(low):.4f} after the last commit")
    board.expect(max(gain_of(record.gain) for record in first) == gain_of(high),
                 "limits: the gain never reached GAIN_MAX below the level")
    board.expect(all(gain_of(record.gain) <= gain_of(high) for record in records[:2 * third]),
                 "limits: gain above GAIN_MAX")
    board.expect(any(record.agc_limit for record in first), "limits: no AGC step held at GAIN_MAX")
    floor = st.gain_value(*settings.gain_min)
    board.expect(any(record.agc_limit and gain_of(record.gain) == floor for record in records[third:2 * third]),
                 "limits: no AGC step held at GAIN_MIN after the step")
    board.expect(all(gain_of(record.gain) >= floor for record in records[third:2 * third]),
                 "limits: gain under GAIN_MIN")

    # with GAIN_MIN above GAIN_MAX the later limit wins
    last = records[2 * third + 64:]
    board.expect(all(gain_of(record.gain) == gain_of(low) for record in last[64:]),
                 "limits: gain not at GAIN_MIN once it is above GAIN_MAX")
    status = [access for access in accesses if not access.write and access.address == st.REG_STATUS]
    irq = [access for access in accesses if not access.write and access.address == st.REG_IRQ_STATUS]
    board.expect(all(access.read_data & AGC_LIMIT_STATUS for access in status), "limits: STATUS.AGC_LIMIT clear")
    board.expect(all(access.read_data & st.IRQ_AGC_LIMIT for access in irq), "limits: IRQ_STATUS.AGC_LIMIT clear")
    rises = [cycle for cycle, level in env.model.irq_changes if level]
    board.expect(len(rises) >= 2, f"limits: irq_o rose {len(rises)} times, twice expected around the W1C")
    board.fail_if_any()


# =============================================================================
# Manual gain
# =============================================================================
async def manual_gain(env: ImEnv):
    count = st.size(SIZES, "manual")
    sigma = 30.0
    gains = [(0xA3D7, 22), (0xFFFF, 0), (0x8000, 31), (0xC001, 13)]
    scene = st.Scene(count=count, noise_sigma=sigma, tones=[st.Tone(10.0, 0.4e6)], seed=43)
    settings = st.Settings(agc_auto=0, gain=gains[0])
    quarter = count // 4
    later = []
    for index, gain in enumerate(gains[1:], start=1):
        words = [(st.REG_GAIN, gain[0] | gain[1] << 16)]
        later.append((index * quarter, lambda cycle, words=words: st.update(words, cycle)))
    case = noise_case(scene, settings, later)
    await st.run_case(env, case)
    records = env.model.records
    board = env.board

    wrong = []
    for number, record in enumerate(records):
        mantissa, shift = record.settings.gain
        expected = (requantize(record.v[0], mantissa, shift), requantize(record.v[1], mantissa, shift))
        if tuple(record.out) != expected or tuple(record.gain) != (mantissa, shift):
            wrong.append(number)
    used = sorted({tuple(record.settings.gain) for record in records})
    env.log.info(f"manual: gains used {used}, {len(wrong)} outputs off the formula")
    board.expect(not wrong, f"manual: outputs off the rounding formula at samples {wrong[:5]}")
    board.expect(len(used) == len(gains), f"manual: {len(used)} gains used of {len(gains)}")
    board.expect(not any(record.agc_limit for record in records), "manual: limit flag set")
    board.fail_if_any()


# =============================================================================
# AGC restart
# =============================================================================
async def agc_restart(env: ImEnv):
    count = st.size(SIZES, "restart")
    sigma = 20.0
    scene = st.Scene(count=count, noise_sigma=sigma, seed=44)
    settings = st.Settings(agc_window=6, agc_step=3, gain=st.gain_fields(1.0))
    reload = st.gain_fields(0.3)
    words = [(st.REG_GAIN, reload[0] | reload[1] << 16)]
    manual = [(st.REG_AGC_CTRL, dict(st.Settings(agc_auto=0, agc_window=6, agc_step=3).words())[st.REG_AGC_CTRL])]
    auto = [st.word_of(settings, st.REG_AGC_CTRL)]
    quarter = count // 4
    later = [(quarter + 7, lambda cycle: st.update(words, cycle, restart=st.restart_word(agc=True))),
             (2 * quarter, lambda cycle: st.update(manual, cycle)),
             (3 * quarter, lambda cycle: st.update(auto, cycle))]
    case = noise_case(scene, settings, later)
    await st.run_case(env, case)
    records = env.model.records
    board = env.board
    window = 1 << settings.agc_window

    restarted = [number for number, record in enumerate(records) if record.restart & 0x10]
    env.log.info(f"restart: AGC restarts at samples {restarted}")
    board.expect(restarted[1:] == [quarter + 8, 3 * quarter + 1] and restarted[:1] == [0],
                 f"restart: AGC restarts at {restarted}, expected at the first sample after each commit")
    for number in restarted:
        record = records[number]
        mantissa, shift = record.settings.gain
        expected = (requantize(record.v[0], mantissa, shift), requantize(record.v[1], mantissa, shift))
        board.expect(tuple(record.out) == expected, f"restart: sample {number} not at the loaded gain")

        # the first window after a restart ends 2^w samples later
        board.expect(tuple(record.gain) == (mantissa, shift), f"restart: gain after sample {number} is "
                     f"{record.gain}, GAIN {(mantissa, shift)}")
        held = all(records[index].gain == record.gain for index in range(number, number + window - 1))
        board.expect(held, f"restart: gain moved inside the first window after sample {number}")
    board.fail_if_any()


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def step_at_reset_settings(dut):
    """A 20 dB fall in input power with the reset AGC settings: the output
    returns within 0.5 dB of its steady level within 2^18 samples."""
    await input_step(await start(dut))


@cocotb.test()
async def gain_at_both_limits(dut):
    """The gain held at GAIN_MAX and then at GAIN_MIN, the AGC_LIMIT status,
    sticky bit and interrupt, and GAIN_MIN above GAIN_MAX."""
    await gain_limits(await start(dut))


@cocotb.test()
async def manual_mode(dut):
    """Manual gains at the corners of the mantissa and shift, each output
    against the rounding formula."""
    await manual_gain(await start(dut))


@cocotb.test()
async def restart_of_the_agc(dut):
    """RESTART.AGC with a new GAIN, and AUTO from 0 to 1, load the gain at the
    next sample and start a new window."""
    await agc_restart(await start(dut))
