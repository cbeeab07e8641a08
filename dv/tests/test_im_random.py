# =============================================================================
# test_im_random.py : random settings, commits, traffic and input patterns
# =============================================================================

import math

import cocotb
import numpy as np

import bba_im_stimulus as st
from bba_im_env import ImEnv

SIZES = {
    #              ci      heavy
    "samples":   (7000,   60000),
}

SEEDS = (101, 202, 303)
PROGRAM_START = 4

# Every mapped offset, and a few that are not
MAPPED = ([0x000, 0x004, 0x008, 0x00C, 0x010, 0x014, 0x018] + list(range(0x040, 0x06C, 4))
          + [0x080 + 16 * stage + offset for stage in range(4) for offset in (0, 4, 8)]
          + list(range(0x100, 0x138, 4))
          + [0x140 + 32 * stage + offset for stage in range(4) for offset in range(0, 20, 4)])
UNMAPPED = [0x01C, 0x03C, 0x06C, 0x08C, 0x0C0, 0x138, 0x154, 0x1C0, 0x3FC, 0x042]


# =============================================================================
# Random settings
# =============================================================================
def random_settings(rng: np.random.Generator) -> st.Settings:
    settings = st.Settings(
        blank_enable=int(rng.random() < 0.6), absolute=int(rng.random() < 0.3),
        floor_shift=int(rng.integers(4, 17)), run_limit=int(rng.integers(8, 17)), pre=int(rng.integers(0, 16)),
        factor=int(rng.integers(0x0400, 0x1800)), level=int(rng.integers(0, 1 << 22)),
        post=int(rng.integers(0, 1024 if rng.random() < 0.2 else 64)),
        agc_auto=int(rng.random() < 0.7), agc_window=int(rng.integers(6, 11)), agc_step=int(rng.integers(2, 11)),
        agc_level=int(rng.integers(1, 8)), target=int(rng.integers(0, 1 << 16)),
        gain=(int(rng.integers(0x8000, 0x10000)), int(rng.integers(0, 32))),
        gain_min=(int(rng.integers(0x8000, 0x10000)), int(rng.integers(16, 32))),
        gain_max=(int(rng.integers(0x8000, 0x10000)), int(rng.integers(0, 16))),
        mon_window=int(rng.integers(10, 13)))
    for stage in settings.stages:
        stage.mode = int(rng.integers(0, 3))
        stage.width = int(rng.integers(2, 9))
        stage.step = int(rng.integers(1, 16))
        stage.average = int(rng.integers(4, 12))
        stage.engage = int(rng.integers(0x0100, 0x0800))
        stage.release = int(rng.integers(0x0100, 0x0400))
        radius = math.sqrt(rng.random()) * 16383
        angle = rng.random() * 2 * math.pi
        stage.zero_real = int(radius * math.cos(angle))
        stage.zero_imag = int(radius * math.sin(angle))
    return settings


def invalid_word(rng: np.random.Generator):
    """A staging write that the range checks must refuse."""
    choices = [
        (st.REG_BLANK_CTRL, 3 << 8), (st.REG_BLANK_CTRL, 17 << 8 | 12 << 16), (st.REG_BLANK_CTRL, 10 << 8 | 7 << 16),
        (st.REG_BLANK_THRESHOLD, int(rng.integers(0, 0x0400))), (st.REG_AGC_CTRL, 5 << 8 | 5 << 16 | 4 << 24),
        (st.REG_AGC_CTRL, 10 << 8 | 11 << 16 | 4 << 24), (st.REG_AGC_CTRL, 10 << 8 | 5 << 16),
        (st.REG_GAIN, int(rng.integers(0, 0x8000))), (st.REG_GAIN_MIN, 0x7FFF), (st.REG_GAIN_MAX, 0x1F0000),
        (st.REG_MON_CTRL, 9), (st.REG_MON_CTRL, 25),
        (st.reg_notch_ctrl(int(rng.integers(0, 4))), 3 | 6 << 4 | 6 << 8 | 8 << 16),
        (st.reg_notch_ctrl(int(rng.integers(0, 4))), 1 | 9 << 4 | 6 << 8 | 8 << 16),
        (st.reg_notch_ctrl(int(rng.integers(0, 4))), 1 | 6 << 4 | 0 << 8 | 8 << 16),
        (st.reg_notch_ctrl(int(rng.integers(0, 4))), 1 | 6 << 4 | 6 << 8 | 17 << 16),
        (st.reg_notch_ratio(int(rng.integers(0, 4))), 0x00FF | 0x0200 << 16),
        (st.reg_notch_zero(int(rng.integers(0, 4))), 0x4000 | 0x0100 << 16),
    ]
    return choices[int(rng.integers(0, len(choices)))]


# =============================================================================
# Random input
# =============================================================================
def random_scene(rng: np.random.Generator, count: int, seed: int) -> st.Scene:
    noise_sigma = float(np.exp(rng.uniform(math.log(3.0), math.log(300.0))))
    headroom = 20.0 * math.log10(1800.0 / (math.sqrt(2.0) * noise_sigma))
    tones = [st.Tone(float(rng.uniform(5.0, max(headroom, 6.0))), float(rng.uniform(-7e6, 7e6)), float(rng.random()))
             for _ in range(int(rng.integers(0, 4)))]
    pulses = []
    if rng.random() < 0.6:
        pulses.append(st.PulsePairs(float(rng.uniform(2000.0, 12000.0)), float(rng.uniform(15.0, 50.0)),
                                    offset_hz=float(rng.uniform(-4e6, 4e6)), first=int(rng.integers(0, 2000)),
                                    seed=seed))
    for _ in range(int(rng.integers(0, 3))):
        pulses.append(st.RectPulse(int(rng.integers(0, count)), int(rng.integers(1, 300)),
                                   float(rng.uniform(10.0, 45.0)), float(rng.uniform(-5e6, 5e6))))
    steps = [st.LevelStep(int(rng.integers(count // 4, count)), float(rng.uniform(-20.0, 20.0)))] \
        if rng.random() < 0.4 else []
    return st.Scene(count=count, noise_sigma=noise_sigma, signal=st.Bpsk(st.random_code(127, seed), 50.0),
                    tones=tones, pulses=pulses, noise_steps=steps, seed=seed)


def random_cycles(rng: np.random.Generator, count: int, start: int) -> np.ndarray:
    """Segments of regular, jittered, bunched and stopped arrivals."""
    parts, made, cycle = [], 0, start
    while made < count:
        length = min(int(rng.integers(50, 800)), count - made)
        kind = int(rng.integers(0, 4))
        if kind == 0:
            part = st.regular_cycles(length, cycle)
        elif kind == 1:
            part = st.jittered_cycles(length, int(rng.integers(0, 1 << 30)), cycle)
        elif kind == 2:
            part = st.bunched_cycles(length, int(rng.integers(2, 7)), cycle)
        else:
            part = st.stopped_cycles(length, length // 2, int(rng.integers(100, 3000)), cycle)
        parts.append(part)
        made += length
        cycle = int(part[-1]) + int(rng.integers(1, 2 * st.SWEEP_CYCLES))
    return np.concatenate(parts)


# =============================================================================
# Random traffic
# =============================================================================
def random_traffic(rng: np.random.Generator, first: int, last: int) -> list:
    transfers, cycle = [], first
    while cycle < last:
        cycle += int(rng.integers(2, 400))
        roll = rng.random()
        if roll < 0.12:
            settings = random_settings(rng)
            words = settings.words()
            chosen = [words[index] for index in sorted(rng.choice(len(words), size=int(rng.integers(1, 6)),
                                                                  replace=False))]
            restart = int(rng.integers(0, 32)) if rng.random() < 0.3 else 0
            batch = st.update(chosen, cycle, restart=restart)
            transfers += batch
            cycle = batch[-1].cycle
        elif roll < 0.20:
            transfers.append(st.Transfer(cycle, True, st.REG_COMMIT, int(rng.integers(0, 4)),
                                         int(rng.integers(0, 16))))
        elif roll < 0.28:
            addr, data = invalid_word(rng)
            transfers.append(st.Transfer(cycle, True, addr, data, expect_error=True))
        elif roll < 0.36:
            addr, data = random_settings(rng).words()[int(rng.integers(0, 22))]
            transfers.append(st.Transfer(cycle, True, addr, int(rng.integers(0, 1 << 32)) if rng.random() < 0.5
                                         else data, int(rng.integers(0, 16))))
        elif roll < 0.46:
            transfers.append(st.Transfer(cycle, True, st.REG_IRQ_STATUS, int(rng.integers(0, 1 << 9))))
        elif roll < 0.50:
            transfers.append(st.Transfer(cycle, True, st.REG_IRQ_ENABLE, int(rng.integers(0, 1 << 9))))
        elif roll < 0.55:
            addr = UNMAPPED[int(rng.integers(0, len(UNMAPPED)))]
            transfers.append(st.Transfer(cycle, bool(rng.random() < 0.5), addr, 0, expect_error=True))
        elif roll < 0.60:
            addr = [0x000, 0x004, 0x014, 0x018, 0x100, 0x130, 0x148][int(rng.integers(0, 7))]
            transfers.append(st.Transfer(cycle, True, addr, int(rng.integers(0, 1 << 32)), 0xF, expect_error=True))
        else:
            addr = MAPPED[int(rng.integers(0, len(MAPPED)))]
            transfers.append(st.Transfer(cycle, False, addr))
    return transfers


def random_case(seed: int, count: int) -> st.Case:
    rng = np.random.default_rng([0xA11D, seed])
    scene = random_scene(rng, count, seed)
    rendered = scene.render()
    settings = random_settings(rng)
    transfers = st.program(settings, PROGRAM_START, restart=int(rng.integers(0, 32)))
    transfers.append(st.Transfer(transfers[-1].cycle + 2, True, st.REG_IRQ_ENABLE, int(rng.integers(0, 1 << 9))))
    cycles = random_cycles(rng, count, transfers[-1].cycle + 2)
    transfers += random_traffic(rng, transfers[-1].cycle, int(cycles[-1]) + st.LATENCY_CYCLES)
    return st.Case(st.arrivals(cycles, rendered.i, rendered.q), transfers, scene, rendered)


# =============================================================================
# Checks
# =============================================================================
async def random_run(env: ImEnv, seed: int):
    case = random_case(seed, st.size(SIZES, "samples"))
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board
    label = f"seed {seed}"

    # ingress and commit rules, each from its own short implementation
    cycles = [arrival[0] for arrival in case.arrivals]
    sweeps = st.expected_sweeps(cycles)
    board.expect([record.sweep for record in records] == [sweep for sweep in sweeps if sweep is not None],
                 f"{label}: sweeps differ from the FIFO rule")
    board.expect(env.model.lost == sweeps.count(None), f"{label}: {env.model.lost} lost, "
                 f"{sweeps.count(None)} by the FIFO rule")
    board.expect(all(record.output - record.sweep == st.LATENCY_CYCLES for record in records),
                 f"{label}: a latency other than {st.LATENCY_CYCLES} cycles")
    go = [access for access in accesses if access.write and access.address == st.REG_COMMIT
          and access.data & 1 and access.strobe & 1]
    allowed = st.accepted_commits([access.done_cycle for access in go])
    refused = [access for access, allow in zip(go, allowed) if access.error == allow]
    board.expect(not refused, f"{label}: commits at {[access.done_cycle for access in refused][:4]} "
                 f"against the lockout rule")
    commits = [access.done_cycle - env.r0 for access, allow in zip(go, allowed) if allow]
    wrong = st.bank_errors(records, commits)
    board.expect(not wrong, f"{label}: samples {wrong[:5]} carry the wrong bank")

    # blanked samples leave as zero
    bad = [number for number, record in enumerate(records) if record.blank and tuple(record.out) != (0, 0)]
    board.expect(not bad, f"{label}: blanked samples {bad[:5]} not zero")

    errors = sum(1 for access in accesses if access.error)
    published = sum(1 for window in env.model.windows if window["published"])
    env.log.info(f"{label}: {len(records)} samples out, {env.model.lost} lost, {len(accesses)} transfers with "
                 f"{errors} refused, {len(commits)} commits, {len(env.model.windows)} windows "
                 f"({published} published), {sum(record.blank for record in records)} blanked, "
                 f"{len(env.model.irq_changes)} irq changes")
    board.fail_if_any()


async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


@cocotb.test()
async def random_first_seed(dut):
    """Random settings, commits, APB traffic and arrival patterns, seed 101."""
    await random_run(await start(dut), SEEDS[0])


@cocotb.test()
async def random_second_seed(dut):
    """Random settings, commits, APB traffic and arrival patterns, seed 202."""
    await random_run(await start(dut), SEEDS[1])


@cocotb.test()
async def random_third_seed(dut):
    """Random settings, commits, APB traffic and arrival patterns, seed 303."""
    await random_run(await start(dut), SEEDS[2])
