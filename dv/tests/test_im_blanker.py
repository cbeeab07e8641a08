# =============================================================================
# test_im_blanker.py : blanker thresholds, floor, suspension and recovery
# =============================================================================

import math

import cocotb
import numpy as np

import bba_im_float_model as fl
import bba_im_stimulus as st
from bba_im_env import ImEnv

SIZES = {
    #                   ci      heavy
    "lowest":         (12288,  1 << 20),
    "absolute":       (4096,   16384),
    "step_before":    (2048,   16384),
    "step_after":     (8192,   1 << 18),
    "off":            (6144,   16384),
    "false":          (12288,  1 << 20),
}
FALSE_BOUND = 0.2

PROGRAM_START = 4
NOISE_SIGMA = 8.0


# =============================================================================
# Helpers
# =============================================================================
async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


def noise_case(scene: st.Scene, settings: st.Settings, enable_at: int, extra=()) -> st.Case:
    """Blanking off from the first sample and on from sample enable_at, so
    that the floor has settled before the first decision, or on from the
    first sample when enable_at is zero."""
    rendered = scene.render()
    enabled = settings.blank_enable
    settings.blank_enable = enabled if enable_at == 0 else 0
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    transfers.append(st.Transfer(transfers[-1].cycle + 2, True, st.REG_IRQ_ENABLE, st.IRQ_ALL))
    first = transfers[-1].cycle + 2
    cycles = st.regular_cycles(scene.count, start=first)
    settings.blank_enable = enabled
    if enable_at:
        transfers += st.update([st.word_of(settings, st.REG_BLANK_CTRL)], int(cycles[enable_at]))
    for sample, write, addr, data in extra:
        transfers.append(st.Transfer(int(cycles[sample]), write, addr, data))
    transfers.sort(key=lambda transfer: transfer.cycle)
    return st.Case(st.arrivals(cycles, rendered.i, rendered.q), transfers, scene, rendered)


def flags(records, name: str) -> np.ndarray:
    return np.array([bool(getattr(record, name)) for record in records])


def float_blanker(case: st.Case, settings: st.Settings, enable_at: int) -> fl.BlankerResult:
    """The float blanker on the same input, with blanking off before enable_at."""
    cfg = fl.BlankerSettings(enable=False, absolute=bool(settings.absolute), floor_shift=settings.floor_shift,
                             run_limit=settings.run_limit, pre=settings.pre, post=settings.post,
                             factor=settings.factor / 256.0, level=float(settings.level))
    floor_only = fl.blanker(case.rendered.i[:enable_at], case.rendered.q[:enable_at], cfg)
    cfg.enable = True
    # A constant-power lead-in settles the float floor where the block's is.
    # Its floor starts at zero, so the lead-in first runs into a suspension.
    lead_i, lead_q = nearest_parts(floor_only.floor[-1])
    lead_in = (1 << settings.run_limit) + (16 << settings.floor_shift)
    i = np.concatenate((np.full(lead_in, lead_i), case.rendered.i[enable_at:]))
    q = np.concatenate((np.full(lead_in, lead_q), case.rendered.q[enable_at:]))
    result = fl.blanker(i, q, cfg)
    return fl.BlankerResult(result.blank[lead_in:], result.exceeded[lead_in:], result.suspended[lead_in:],
                            result.floor[lead_in:])


def nearest_parts(power: float):
    """Integer parts whose power is nearest power."""
    best = (0, 0)
    for part_i in range(int(math.isqrt(int(power))) + 2):
        rest = power - part_i * part_i
        part_q = int(round(math.sqrt(rest))) if rest > 0 else 0
        if abs(part_i * part_i + part_q * part_q - power) < abs(best[0] ** 2 + best[1] ** 2 - power):
            best = (part_i, part_q)
    return best


def poisson_close(seen: int, expected: float, sigmas: float = 4.0) -> bool:
    return abs(seen - expected) <= sigmas * math.sqrt(max(expected, 1.0)) + 2


# =============================================================================
# Lowest threshold and floor time constant (IM-4)
# =============================================================================
async def lowest_settings(env: ImEnv):
    count = st.size(SIZES, "lowest")
    enable_at = 512
    settings = st.Settings(blank_enable=1, factor=0x0400, floor_shift=4, pre=0, post=0)
    scene = st.Scene(count=count, noise_sigma=NOISE_SIGMA, seed=21)
    case = noise_case(scene, settings, enable_at)
    await st.run_case(env, case)
    records = env.model.records[enable_at + 16:]
    board = env.board

    board.expect(not flags(records, "suspended").any(), "T = 4, f = 4: the floor collapsed into a suspension")
    exceeded = int(flags(records, "exceeded").sum())
    blanked = int(flags(records, "blank").sum())
    reference = float_blanker(case, settings, enable_at)
    expected = float(reference.exceeded[16:].sum())
    env.log.info(f"T = 4, f = 4: {exceeded} of {len(records)} samples exceed ({exceeded / len(records):.4f}), "
                 f"float blanker {expected:.0f}, e^-T {math.exp(-4.0):.4f}")
    board.expect(poisson_close(exceeded, expected),
                 f"T = 4, f = 4: {exceeded} samples exceed, the float blanker {expected:.0f}")
    board.expect(blanked == exceeded, f"T = 4, f = 4: {blanked} blanked for {exceeded} exceeding with no window")

    # the floor stays near the mean power less the bias of skipping exceeding samples
    floor = np.mean([record.floor for record in records])
    env.log.info(f"T = 4, f = 4: mean floor {floor / 2 ** 16:.1f}, noise power {2 * NOISE_SIGMA ** 2:.0f}")
    board.expect(0.5 * 2 * NOISE_SIGMA ** 2 < floor / 2 ** 16 < 2 * NOISE_SIGMA ** 2,
                 f"T = 4, f = 4: mean floor {floor / 2 ** 16:.1f} outside half to one noise power")
    board.fail_if_any()


# =============================================================================
# False blanking at f = 8
# =============================================================================
async def false_blanking(env: ImEnv, factor: int):
    """Noise alone: the exceeding rate against the float blanker, and at the
    heavy size within 20% of e^-T."""
    label = f"T = {factor / 256:g}, f = 8"
    count = st.size(SIZES, "false")
    enable_at = 16 << 8
    settings = st.Settings(blank_enable=1, factor=factor, floor_shift=8)
    scene = st.Scene(count=count, noise_sigma=20.0, seed=25 + factor)
    case = noise_case(scene, settings, enable_at)
    await st.run_case(env, case)
    records = [record for record in env.model.records[enable_at + 1:] if not record.suspended]
    board = env.board

    exceeded = int(flags(records, "exceeded").sum())
    reference = float_blanker(case, settings, enable_at)
    expected = float(reference.exceeded[1:].sum())
    theory = math.exp(-factor / 256.0) * len(records)
    env.log.info(f"{label}: {exceeded} of {len(records)} samples exceed, {exceeded / theory:.3f} times e^-T, "
                 f"float blanker {expected:.0f}")
    board.expect(poisson_close(exceeded, expected),
                 f"{label}: {exceeded} samples exceed, float blanker {expected:.0f}")
    if st.heavy():
        board.expect(abs(exceeded / theory - 1.0) <= FALSE_BOUND,
                     f"{label}: exceeding rate {exceeded / theory:.3f} times e^-T")
    board.fail_if_any()


# =============================================================================
# Absolute mode
# =============================================================================
async def absolute_mode(env: ImEnv):
    count = st.size(SIZES, "absolute")
    level = 40000
    pre, post = 3, 20
    pulses = [st.RectPulse(300 + 500 * index, 5 + 11 * index, 24.0 + 2 * index, offset_hz=3e5 * index)
              for index in range(count // 500 - 1)]
    scene = st.Scene(count=count, noise_sigma=NOISE_SIGMA, pulses=pulses, seed=22)
    settings = st.Settings(blank_enable=1, absolute=1, level=level, pre=pre, post=post, mon_window=10)

    # read the first window's counts once every sample is out
    case = noise_case(scene, settings, 0)
    last = case.arrivals[-1][0] + st.LATENCY_CYCLES + 200
    case.transfers += [st.Transfer(last, False, st.REG_MON_BLANKED), st.Transfer(last + 2, False, st.REG_MON_PULSES)]
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board

    # exceeding is P > A exactly, and the windows follow from it
    power = case.rendered.i.astype(np.int64) ** 2 + case.rendered.q.astype(np.int64) ** 2
    exceeded = flags(records, "exceeded")
    board.expect(all(record.settings.enable for record in records), "absolute: a sample with blanking off")
    wrong = np.nonzero(exceeded != (power > level))[0]
    board.expect(len(wrong) == 0, f"absolute: exceeding differs from P > {level} at samples {list(wrong[:5])}")
    sweeps = np.array([record.sweep // st.SWEEP_CYCLES for record in records])
    expected = exceeded.copy()
    for sweep in sweeps[exceeded]:
        expected |= (sweeps >= sweep - pre) & (sweeps <= sweep + post)
    blank = flags(records, "blank")
    wrong = np.nonzero(blank != expected)[0]
    board.expect(len(wrong) == 0, f"absolute: blank flags differ from the window rule at {list(wrong[:5])}")

    # counts of the first window, from the flags
    window = slice(0, 1 << settings.mon_window)
    runs = int(np.count_nonzero(np.diff(np.concatenate(([0], blank[window].astype(int)))) == 1))
    seen = {access.address: access.read_data for access in accesses if not access.write}
    env.log.info(f"absolute: first window {int(blank[window].sum())} blanked in {runs} runs, read "
                 f"{seen.get(st.REG_MON_BLANKED)} and {seen.get(st.REG_MON_PULSES)}")
    board.expect(seen.get(st.REG_MON_BLANKED) == int(blank[window].sum()), "absolute: MON_BLANKED")
    board.expect(seen.get(st.REG_MON_PULSES) == runs, "absolute: MON_PULSES")
    board.fail_if_any()


# =============================================================================
# Noise step through a suspension (IM-4, IM-5)
# =============================================================================
async def noise_step(env: ImEnv):
    before = st.size(SIZES, "step_before")
    after = st.size(SIZES, "step_after")
    count = before + after
    settings = st.Settings(blank_enable=1, factor=0x0600, floor_shift=6, run_limit=8, pre=2, post=32)
    scene = st.Scene(count=count, noise_sigma=NOISE_SIGMA, noise_steps=[st.LevelStep(before, 20.0)], seed=23)
    enable_at = 512
    case = noise_case(scene, settings, enable_at)
    await st.run_case(env, case)
    records = env.model.records
    board = env.board
    f, limit = settings.floor_shift, 1 << settings.run_limit

    # a run of 2^l samples blanked at entry starts the suspension
    entry = flags(records, "blank_entry")
    suspended = flags(records, "suspended")
    starts = [number for number, record in enumerate(records) if record.suspension_start]
    env.log.info(f"noise step: suspensions start at samples {starts}, step at {before}")
    board.expect(len(starts) >= 1, "noise step: no suspension")
    if not starts:
        board.fail_if_any()
    first = starts[0]
    board.expect(before < first <= before + limit + settings.post + 1,
                 f"noise step: suspension at sample {first}, step at {before}, run limit {limit}")
    board.expect(entry[first - limit:first].all() and not suspended[first - limit:first].any(),
                 f"noise step: the {limit} samples before the suspension are not all blanked at entry")

    # it lasts four time constants at least, then ends at a sample that does not exceed
    length = int(np.argmin(suspended[first:])) if not suspended[first:].all() else len(records) - first
    end = first + length
    env.log.info(f"noise step: suspension of {length} samples, 4 x 2^f = {4 << f}")
    board.expect(length >= 4 << f, f"noise step: suspension of {length} samples, under {4 << f}")
    board.expect(end < len(records) and not records[end].exceeded,
                 f"noise step: the suspension ended at sample {end}, which exceeds")

    # back at the false-blanking rate within the run limit plus 8 x 2^f
    recovered = before + limit + (8 << f)
    late = records[recovered:]
    late_exceeded = int(flags(late, "exceeded").sum())
    late_blanked = int(flags(late, "blank").sum())
    reference = float_blanker(case, settings, enable_at)
    offset = recovered - enable_at
    expected = float(reference.exceeded[offset:].sum())
    env.log.info(f"noise step: from sample {recovered}, {late_exceeded} exceed and {late_blanked} blanked of "
                 f"{len(late)}, float blanker {expected:.0f} exceed, e^-T gives {math.exp(-6.0) * len(late):.0f}")
    board.expect(not flags(late, "suspended").any(), "noise step: suspended again after recovery")
    board.expect(poisson_close(late_exceeded, expected),
                 f"noise step: {late_exceeded} samples exceed after recovery, float blanker {expected:.0f}")
    board.fail_if_any()


# =============================================================================
# Blanker off with the floor running
# =============================================================================
async def floor_while_off(env: ImEnv):
    count = st.size(SIZES, "off")
    window = 10
    enable_at = 4 << window
    settings = st.Settings(blank_enable=1, floor_shift=8, mon_window=window)
    scene = st.Scene(count=count, noise_sigma=NOISE_SIGMA, seed=24)

    # publish the window ending just before blanking goes on, and read its floor
    clear_at = enable_at - (1 << window) + 100
    case = noise_case(scene, settings, enable_at, [(clear_at, True, st.REG_IRQ_STATUS, st.IRQ_WINDOW)])
    read_cycle = case.arrivals[enable_at - 1][0] + st.LATENCY_CYCLES + 3 * st.SWEEP_CYCLES
    read_cycle = max(read_cycle, case.first_free_cycle())
    case.transfers.append(st.Transfer(read_cycle, False, st.REG_MON_FLOOR))
    case.transfers.append(st.Transfer(read_cycle + 2, False, st.REG_MON_INDEX))
    case.transfers.sort(key=lambda transfer: transfer.cycle)
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board

    off = records[:enable_at]
    board.expect(not flags(off, "blank").any(), "off: a sample was blanked with blanking off")
    floors = [record.floor >> 16 for record in off]
    seen = {access.address: access.read_data for access in accesses if not access.write}
    power = 2 * NOISE_SIGMA ** 2
    env.log.info(f"off: MON_FLOOR {seen.get(st.REG_MON_FLOOR)} of window {seen.get(st.REG_MON_INDEX)}, "
                 f"noise power {power:.0f}")
    board.expect(seen.get(st.REG_MON_INDEX) == 3, f"off: window {seen.get(st.REG_MON_INDEX)} published, 3 expected")
    board.expect(seen.get(st.REG_MON_FLOOR) == floors[enable_at - 1], "off: MON_FLOOR is not the floor after "
                 "the window's last sample")
    board.expect(abs(floors[enable_at - 1] - power) <= 0.2 * power,
                 f"off: floor {floors[enable_at - 1]} against a noise power of {power:.0f}")

    # switched on with a settled floor, blanking starts at its false rate
    on = records[enable_at:]
    exceeded = int(flags(on, "exceeded").sum())
    env.log.info(f"off: {exceeded} of {len(on)} samples exceed once on, e^-T gives {math.exp(-8.0) * len(on):.1f}")
    board.expect(exceeded <= 10 * math.exp(-8.0) * len(on) + 4, f"off: {exceeded} samples exceed once on")
    board.expect(not flags(on, "suspended").any(), "off: a suspension once on")
    board.fail_if_any()


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def lowest_threshold_and_floor(dut):
    """T = 4 and f = 4 on noise: the floor holds and the exceeding rate
    follows the float blanker (IM-4)."""
    await lowest_settings(await start(dut))


@cocotb.test()
async def false_blanking_lowest_factor(dut):
    """Noise alone at T = 6 and f = 8, the low end of the false-blanking target."""
    await false_blanking(await start(dut), 0x0600)


@cocotb.test()
async def false_blanking_highest_factor(dut):
    """Noise alone at T = 8 and f = 8, the high end of the false-blanking target."""
    await false_blanking(await start(dut), 0x0800)


@cocotb.test()
async def absolute_threshold(dut):
    """Absolute mode on rectangular pulses: exceeding is P > A, the windows
    follow, and the monitor counts the blanked samples and pulses."""
    await absolute_mode(await start(dut))


@cocotb.test()
async def noise_step_suspension(dut):
    """A 20 dB noise step: suspension at the run limit for 4 x 2^f samples at
    least, and the false rate back within the run limit plus 8 x 2^f (IM-4, IM-5)."""
    await noise_step(await start(dut))


@cocotb.test()
async def blanker_off_floor_running(dut):
    """Blanking off with the floor running: no sample blanked, MON_FLOOR at
    the noise power, and no burst when blanking is turned on."""
    await floor_while_off(await start(dut))
