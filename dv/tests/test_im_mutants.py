# =============================================================================
# test_im_mutants.py : front end cases added for surviving mutants
# =============================================================================

import math

import cocotb

import bba_im_model as model
import bba_im_stimulus as st
from bba_im_env import ImEnv

PROGRAM_START = 4
READ_DELAY = 480
STAGE_CHANGES = 0xF << st.IRQ_CHANGE_SHIFT
GAIN_FIELDS = 0x001FFFFF

# Silence
SILENT_SAMPLES = 256
SILENT_AVERAGE = 4

# Term clamp
CLAMP_SAMPLES = 400
CLAMP_OFFSET_HZ = -1.2e6
CLAMP_RADIUS = 0.999
FULL_SCALE = 2047
TERM_BITS = 27

# AGC on target
TARGET_WINDOW = 6
ABOVE_MAX = (0x8000, 7)
MONITOR_SAMPLES = 1024
RELOAD_AT = 1030


# =============================================================================
# Helpers
# =============================================================================
async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


def case_of(settings: st.Settings, parts, irq_enable: int, restart: int = 0) -> st.Case:
    """Settings, IRQ_ENABLE, then one sample per sweep from the cycle after."""
    transfers = st.program(settings, PROGRAM_START, restart=restart)
    transfers.append(st.Transfer(transfers[-1].cycle + 2, True, st.REG_IRQ_ENABLE, irq_enable))
    cycles = st.regular_cycles(len(parts), start=transfers[-1].cycle + 2)
    arrival_list = [(int(cycle), i, q) for cycle, (i, q) in zip(cycles, parts)]
    return st.Case(arrival_list, transfers)


def read_after(case: st.Case, sample: int, address: int) -> st.Transfer:
    """A read once the sample's output has left."""
    transfer = st.Transfer(case.arrivals[sample][0] + READ_DELAY, False, address)
    case.transfers.append(transfer)
    return transfer


def accesses_of(case: st.Case, accesses, wanted):
    """The harness access of each wanted transfer."""
    order = sorted(case.transfers, key=lambda transfer: transfer.cycle)
    return [accesses[order.index(transfer)] for transfer in wanted]


# =============================================================================
# Engagement on equal averages
# =============================================================================
async def silent_auto_stages(env: ImEnv):
    settings = st.Settings()
    for stage in settings.stages:
        stage.mode, stage.average, stage.engage = st.MODE_AUTO, SILENT_AVERAGE, 0x0100
    case = case_of(settings, [(0, 0)] * SILENT_SAMPLES, STAGE_CHANGES)
    warm = 4 << SILENT_AVERAGE
    reads = [read_after(case, sample, st.REG_STATUS)
             for sample in range(warm, SILENT_SAMPLES, 32)]
    reads.append(read_after(case, SILENT_SAMPLES - 1, st.REG_IRQ_STATUS))
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board

    # Both averages stay zero, and 0 > 0 is false
    board.expect(len(records) == SILENT_SAMPLES, f"silence: {len(records)} samples out")
    board.expect(not any(any(record.engaged) for record in records),
                 "silence: the model engaged a stage on equal averages")
    status, irq = accesses_of(case, accesses, reads[:-1]), accesses_of(case, accesses, reads[-1:])[0]
    engaged = [access.read_data >> st.STATUS_ENGAGED_SHIFT & 0xF for access in status]
    env.log.info(f"silence: engaged bits {engaged} after the warm count of {warm}")
    board.expect(not any(engaged), f"silence: STATUS shows engaged stages {engaged}")
    board.expect(not irq.read_data & STAGE_CHANGES,
                 f"silence: IRQ_STATUS 0x{irq.read_data:03x} has a stage change")
    board.expect(not env.model.irq_changes and not env.epochs[-1].irq_changes,
                 "silence: irq_o rose with no stage change")
    board.fail_if_any()


# =============================================================================
# Adaptation term clamp
# =============================================================================
def clamp_zero():
    angle = 2.0 * math.pi * CLAMP_OFFSET_HZ / st.SAMPLE_RATE_HZ
    scale = CLAMP_RADIUS * (1 << 14)
    return int(round(scale * math.cos(angle))), int(round(scale * math.sin(angle)))


def replay_terms(records, cfg):
    """Stage 0 run again on the model's own step, with fdiv(2g, 2^s) before
    the clamp and whether z + rnd(g, s) saturated, per sample."""
    stage = model.Stage()
    stage.initial(cfg.zero_r, cfg.zero_i)
    terms = []
    for record in records:
        zr, zi, apr, api, aa = stage.zr, stage.zi, stage.ar, stage.ai, stage.aa
        yr, yi, _ = model.stage_step(stage, cfg, record.i, record.q, False)
        level = aa >> model.AVG_FRAC
        shift = max(cfg.step + (level.bit_length() - 1 if level else 0) - model.ZERO_FRAC, 0)
        term = (2 * (yr * apr + yi * api) >> shift, 2 * (yi * apr - yr * api) >> shift)
        rounded = [(part + 1) >> 1 for part in term]
        saturated = not all(model.ZERO_MIN <= z + part <= model.ZERO_MAX
                            for z, part in zip((zr, zi), rounded))
        terms.append((term, saturated, (stage.zr, stage.zi), (yr, yi)))
    return terms


async def term_clamp(env: ImEnv):
    real, imag = clamp_zero()
    settings = st.Settings()
    stage = settings.stages[0]
    stage.mode, stage.width, stage.step, stage.average = st.MODE_ON, 8, 1, 16
    stage.zero_real, stage.zero_imag = real, imag
    angle = 2.0 * math.pi * CLAMP_OFFSET_HZ / st.SAMPLE_RATE_HZ
    parts = [(round(FULL_SCALE * math.cos(angle * n)), round(FULL_SCALE * math.sin(angle * n)))
             for n in range(CLAMP_SAMPLES)]
    case = case_of(settings, parts, 0, restart=st.restart_word(stages=[0]))
    await st.run_case(env, case)
    records = env.model.records
    board = env.board
    board.expect(len(records) == CLAMP_SAMPLES, f"clamp: {len(records)} samples out")

    # The replay must follow the model before its counts mean anything
    terms = replay_terms(records, records[0].settings.stages[0])
    drift = [n for n, (record, (_, _, zero, out)) in enumerate(zip(records, terms))
             if zero != record.zero[0] or out != record.stage_out[0]]
    board.expect(not drift, f"clamp: replay of stage 0 leaves the model at samples {drift[:5]}")

    limit = 1 << (TERM_BITS - 1)
    upper = sum(part >= limit for term, _, _, _ in terms for part in term)
    lower = sum(part < -limit for term, _, _, _ in terms for part in term)
    saturated = sum(flag for _, flag, _, _ in terms)
    env.log.info(f"clamp: term above 27 bits {upper} times, below {lower} times, "
                 f"z candidate saturated on {saturated} samples, zero seed ({real}, {imag})")
    board.expect(upper > 0 and lower > 0, f"clamp: term clamped {upper} times up, {lower} down")
    board.expect(saturated > 0, "clamp: the z candidate never saturated")
    board.fail_if_any()


# =============================================================================
# AGC window end on target
# =============================================================================
def gain_word(gain) -> int:
    return gain[0] | gain[1] << 16


async def agc_on_target(env: ImEnv):
    settings = st.Settings(agc_window=TARGET_WINDOW, target=0, mon_window=10)
    window = 1 << TARGET_WINDOW
    count = 2 * MONITOR_SAMPLES
    case = case_of(settings, [(0, 0)] * count, st.IRQ_AGC_LIMIT, restart=st.RESTART_AGC)

    # GAIN above GAIN_MAX, loaded by an AGC restart
    reload = st.update([(st.REG_GAIN, gain_word(ABOVE_MAX))], case.arrivals[RELOAD_AT][0] - 8,
                       restart=st.RESTART_AGC)
    case.transfers += reload
    first_end = RELOAD_AT + window
    monitors = [read_after(case, MONITOR_SAMPLES - 1, st.REG_MON_GAIN),
                read_after(case, count - 1, st.REG_MON_GAIN)]

    # Clear IRQ_STATUS.WINDOW so that the second window is published
    case.transfers.append(st.Transfer(monitors[0].cycle + 2, True, st.REG_IRQ_STATUS, st.IRQ_WINDOW))
    quiet = read_after(case, RELOAD_AT - 1, st.REG_STATUS)
    limited = [read_after(case, first_end, st.REG_STATUS),
               read_after(case, first_end + 2, st.REG_IRQ_STATUS)]
    cleared = read_after(case, first_end + window, st.REG_STATUS)
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board
    board.expect(len(records) == count, f"on target: {len(records)} samples out of {count}")

    # Level phase: every window ends with C = F = 0 and the gain as it was
    reset_gain = settings.gain
    level = records[:RELOAD_AT]
    board.expect(all(tuple(record.gain) == reset_gain and not record.agc_limit for record in level),
                 "on target: the gain moved or limited with the count on target")
    first, second, quiet_access = accesses_of(case, accesses, monitors + [quiet])
    board.expect(first.read_data & GAIN_FIELDS == gain_word(reset_gain),
                 f"on target: MON_GAIN 0x{first.read_data:08x} after "
                 f"{MONITOR_SAMPLES // window} windows on target")
    board.expect(not quiet_access.read_data & st.STATUS_AGC_LIMIT,
                 "on target: STATUS.AGC_LIMIT set inside the range")

    # Reload: the gain stays put by the step, then the GAIN_MAX limit applies
    loaded = next(n for n, record in enumerate(records) if n > 0 and record.restart & st.RESTART_AGC)
    board.expect(all(tuple(record.gain) == ABOVE_MAX for record in records[loaded:loaded + window - 1]),
                 "on target: reloaded gain not held through its first window")
    ended = records[loaded + window - 1]
    board.expect(tuple(ended.gain) == settings.gain_max and ended.agc_limit_event,
                 f"on target: gain {ended.gain} after the first window, GAIN_MAX expected with a limit")
    status, irq = accesses_of(case, accesses, limited)
    after = accesses_of(case, accesses, [cleared])[0]
    board.expect(bool(status.read_data & st.STATUS_AGC_LIMIT), "on target: STATUS.AGC_LIMIT clear at GAIN_MAX")
    board.expect(bool(irq.read_data & st.IRQ_AGC_LIMIT), "on target: IRQ_STATUS.AGC_LIMIT clear")
    board.expect(not after.read_data & st.STATUS_AGC_LIMIT,
                 "on target: STATUS.AGC_LIMIT still set once the gain is inside the range")
    board.expect(any(level for _, level in env.model.irq_changes), "on target: irq_o never rose")

    # At GAIN_MAX the later windows end on target with no limit
    board.expect(all(tuple(record.gain) == settings.gain_max and not record.agc_limit
                     for record in records[loaded + 2 * window - 1:]),
                 "on target: gain left GAIN_MAX or limited again on target")
    board.expect(second.read_data & GAIN_FIELDS == gain_word(settings.gain_max),
                 f"on target: MON_GAIN 0x{second.read_data:08x} at the second window, GAIN_MAX expected")
    board.fail_if_any()


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def auto_stages_on_silence(dut):
    """Four stages in AUTO at the lowest engage ratio on all-zero input: the
    averages stay equal past the warm count and no stage engages."""
    await silent_auto_stages(await start(dut))


@cocotb.test()
async def adaptation_term_clamp(dut):
    """Stage 0 ON with its zero seeded at 0.999 of the unit circle on a
    full-scale tone at -1.2 MHz: the adaptation term leaves 27 bits both ways
    and the z candidate saturates."""
    await term_clamp(await start(dut))


@cocotb.test()
async def agc_window_on_target(dut):
    """AGC_TARGET 0 on all-zero input: every window ends on target with the
    gain unchanged, and a reloaded gain above GAIN_MAX is still limited."""
    await agc_on_target(await start(dut))
