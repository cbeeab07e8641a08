# =============================================================================
# bba_im_flow.py : stimulus and common steps of the front end tests
# =============================================================================

import math
import random

import bba_im_regs as regs
from bba_im_env import ImEnv

SWEEP = regs.SWEEP_CYCLES
LATENCY = regs.LATENCY_CYCLES
INPUT_MAX = 2047
INPUT_MIN = -2048


# =============================================================================
# Sample values
# =============================================================================
def clip(value: float) -> int:
    return max(INPUT_MIN, min(INPUT_MAX, int(round(value))))


def noise(count: int, sigma: float, seed: int):
    rng = random.Random(seed)
    return [(clip(rng.gauss(0, sigma)), clip(rng.gauss(0, sigma))) for _ in range(count)]


def tone(count: int, amplitude: float, cycles_per_sample: float, sigma: float, seed: int,
         phase: float = 0.0):
    """A complex tone in Gaussian noise."""
    rng = random.Random(seed)
    values = []
    for index in range(count):
        angle = 2 * math.pi * cycles_per_sample * index + phase
        values.append((clip(amplitude * math.cos(angle) + rng.gauss(0, sigma)),
                       clip(amplitude * math.sin(angle) + rng.gauss(0, sigma))))
    return values


def with_pulses(values, every: int, width: int, amplitude: float, first: int = 0):
    """Values with a strong rectangular pulse of width samples every every samples."""
    values = list(values)
    for start in range(first, len(values), every):
        for index in range(start, min(start + width, len(values))):
            i, q = values[index]
            values[index] = (clip(i + amplitude), clip(q - amplitude))
    return values


# =============================================================================
# Ingress reference
# =============================================================================
def ingress(r0: int, cycles):
    """Sweep cycle of each arrival, or None for a lost one, by the sweep and FIFO rules.

    A sweep starts every 24 cycles from R0 and takes the oldest waiting sample
    that arrived before it; it leaves the FIFO at the end of the cycle before.
    An arrival is lost when four samples wait at the start of its cycle.
    """
    sweeps = []
    waiting = []
    next_sweep = r0
    for index, cycle in enumerate(cycles):
        # Sweeps up to and including this cycle take what waits before them
        while next_sweep <= cycle:
            candidates = [entry for entry in waiting if entry[1] < next_sweep]
            if candidates:
                waiting.remove(candidates[0])
                sweeps.append((candidates[0][0], next_sweep))
            next_sweep += SWEEP
        if len(waiting) >= regs.FIFO_DEPTH:
            sweeps.append((index, None))
        else:
            waiting.append((index, cycle))
    while waiting:
        candidates = [entry for entry in waiting if entry[1] < next_sweep]
        if candidates:
            waiting.remove(candidates[0])
            sweeps.append((candidates[0][0], next_sweep))
        next_sweep += SWEEP
    result = [None] * len(cycles)
    for index, sweep in sweeps:
        result[index] = sweep
    return result


def output_cycles(r0: int, cycles):
    """Output cycle of every accepted arrival, in order."""
    return [sweep + LATENCY for sweep in ingress(r0, cycles) if sweep is not None]


def check_latency(env: ImEnv, cycles, label: str = "stream"):
    """Every captured output of the epoch in exactly the cycle the ingress rules give."""
    expected = output_cycles(env.r0, cycles)
    seen = [cycle for cycle, _, _ in env.outputs]
    env.board.expect(len(seen) == len(expected), f"{label}: {len(seen)} outputs, "
                     f"{len(expected)} accepted samples")
    wrong = [(index, got, want) for index, (got, want) in enumerate(zip(seen, expected))
             if got != want]
    for index, got, want in wrong[:8]:
        env.board.expect(False, f"{label}: output {index} in cycle {got}, {want} by the "
                         f"stated latency")
    return expected


def sweep_after(r0: int, cycle: int) -> int:
    """The first sweep cycle after cycle."""
    return r0 + SWEEP * ((cycle - r0) // SWEEP + 1)


# =============================================================================
# Settings
# =============================================================================
def commit(env: ImEnv, writes, cycle: int = None, expect_error: bool = False):
    """Staging writes back to back, then COMMIT; returns the COMMIT access."""
    first = True
    for address, value in writes:
        env.write(address, value, cycle=cycle if first else None, expect_error=False)
        first = False
    return env.write(regs.COMMIT, regs.COMMIT_GO, cycle=None if writes else cycle,
                     expect_error=expect_error)


def random_stage(rng: random.Random, mode: int = None) -> int:
    return regs.notch_ctrl_word(mode=rng.choice([regs.MODE_ON, regs.MODE_AUTO])
                                if mode is None else mode,
                                width=rng.randint(2, 8), step=rng.randint(1, 15),
                                average=rng.randint(4, 8))


def random_zero(rng: random.Random):
    angle = rng.uniform(-math.pi, math.pi)
    radius = rng.uniform(0.0, 16383.0)
    return regs.zero(int(radius * math.cos(angle)), int(radius * math.sin(angle)))


def manual_gain(rng: random.Random):
    """A manual gain from 1 to just under 16."""
    return regs.gain(rng.randint(0x8000, 0xFFFF), rng.randint(12, 15))


def read_all(env: ImEnv, addresses, cycle: int = None):
    first = True
    accesses = []
    for address in addresses:
        accesses.append(env.read(address, cycle=cycle if first else None))
        first = False
    return accesses


# =============================================================================
# Random traffic
# =============================================================================
def random_cycles(rng: random.Random, first: int, count: int):
    """Arrivals at the nominal rate with jitter, bursts that can overflow the
    FIFO, and stops of up to a few thousand cycles."""
    cycles = []
    cycle = first
    while len(cycles) < count:
        choice = rng.random()
        if choice < 0.02:
            burst = rng.randint(2, 7)
            cycles += [cycle + index for index in range(burst)]
            cycle += burst * SWEEP + rng.randrange(SWEEP)
        elif choice < 0.025:
            cycle += rng.randint(100, 3000)
        else:
            cycles.append(cycle + rng.randrange(SWEEP))
            cycle += SWEEP
    return sorted(set(cycles))[:count]


def random_settings(rng: random.Random):
    """Staging writes of a few random fields, every one in range."""
    choices = [
        lambda: (regs.BLANK_CTRL, regs.blank_ctrl(rng.randint(0, 1), rng.randint(0, 1),
                                                  rng.randint(4, 10), rng.randint(8, 10),
                                                  rng.randint(0, 15))),
        lambda: (regs.BLANK_THRESHOLD, rng.randint(0x0400, 0x2000)),
        lambda: (regs.BLANK_ABSOLUTE, rng.randint(0, 1 << 22)),
        lambda: (regs.BLANK_POST, rng.randint(0, 64)),
        lambda: (regs.AGC_CTRL, regs.agc_ctrl(rng.randint(0, 1), rng.randint(6, 9),
                                              rng.randint(2, 10), rng.randint(1, 7))),
        lambda: (regs.AGC_TARGET, rng.randint(0x1000, 0x8000)),
        lambda: (regs.GAIN, regs.gain(rng.randint(0x8000, 0xFFFF), rng.randint(12, 17))),
        lambda: (regs.GAIN_MIN, regs.gain(0x8000, rng.randint(16, 31))),
        lambda: (regs.GAIN_MAX, regs.gain(rng.randint(0x8000, 0xFFFF), rng.randint(9, 15))),
        lambda: (regs.MON_CTRL, rng.randint(10, 11)),
        lambda: (regs.RESTART, rng.randrange(32)),
    ]
    for stage in range(regs.STAGE_COUNT):
        choices += [
            lambda stage=stage: (regs.notch_ctrl(stage), random_stage(rng, rng.randint(0, 2))),
            lambda stage=stage: (regs.notch_ratio(stage), regs.ratios(
                rng.randint(0x0100, 0x0400), rng.randint(0x0100, 0x0200))),
            lambda stage=stage: (regs.notch_zero(stage), random_zero(rng)),
        ]
    return [rng.choice(choices)() for _ in range(rng.randint(1, 5))]


def random_values(rng: random.Random, count: int, seed: int):
    """Noise, a tone or two and pulses at random levels."""
    values = tone(count, rng.uniform(0, 1200), rng.uniform(-0.5, 0.5), rng.uniform(20, 400),
                  seed=seed)
    second = tone(count, rng.uniform(0, 600), rng.uniform(-0.5, 0.5), 0, seed=seed + 1)
    values = [(clip(i + j), clip(q + k)) for (i, q), (j, k) in zip(values, second)]
    return with_pulses(values, every=rng.randint(100, 900), width=rng.randint(1, 40),
                       amplitude=rng.uniform(500, 3000), first=rng.randrange(100))
