# =============================================================================
# test_im_events.py : commits and clears meeting windows, engagements, pulses
# =============================================================================

import cocotb
import numpy as np

import bba_im_stimulus as st
from bba_im_env import ImEnv

PROGRAM_START = 4
WINDOW = 10
LIFETIME_CYCLES = 512


# =============================================================================
# Helpers
# =============================================================================
async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


def check_banks(env: ImEnv, records, commits, label: str):
    wrong = st.bank_errors(records, commits)
    env.board.expect(not wrong, f"{label}: samples {wrong[:5]} carry the wrong bank")


def accepted(accesses, address: int):
    return [access for access in accesses if access.write and access.address == address and not access.error]


def expected_blank(records) -> np.ndarray:
    """Blank flags by the entry and window rules of each sample's own bank,
    for a run with no suspension."""
    count = len(records)
    sweeps = np.array([record.sweep // st.SWEEP_CYCLES for record in records])
    blank = np.zeros(count, dtype=bool)
    post_end = None
    for number, record in enumerate(records):
        bank = record.settings
        if not bank.enable:
            continue
        if record.exceeded or (post_end is not None and sweeps[number] <= post_end):
            blank[number] = True
        if record.exceeded:
            post_end = sweeps[number] + bank.post
            blank |= (sweeps >= sweeps[number] - bank.pre) & (sweeps < sweeps[number])
    return blank


# =============================================================================
# Lockout at its bound with a standing FIFO backlog (IM-3)
# =============================================================================
async def lockout_bound(env: ImEnv):
    count = 900
    scene = st.Scene(count=count, noise_sigma=40.0, seed=51)
    rendered = scene.render()

    # four samples in consecutive cycles, then one per sweep: three wait in the FIFO
    first = 60
    cycles = np.concatenate((first + np.arange(4), first + 3 + st.SWEEP_CYCLES * np.arange(1, count - 3)))
    sweeps = st.expected_sweeps(cycles)
    backlog = sum(1 for cycle, sweep in zip(cycles, sweeps) if sweep is not None and sweep - cycle > 60)
    env.board.expect(None not in sweeps and backlog > count // 2, "lockout: the arrivals give no backlog")

    # manual gains that differ per commit, so each bank shows at the output
    settings = st.Settings(agc_auto=0, gain=st.gain_fields(0.05))
    transfers = st.program(settings, PROGRAM_START)
    c1 = int(cycles[40])
    plan = [(c1, False), (c1 + 575, True), (c1 + 577, False),
            (c1 + 577 + 574, True), (c1 + 577 + 576, False), (c1 + 577 + 576 * 2, False)]
    commits = [st.Transfer(cycle, True, st.REG_COMMIT, 1, expect_error=refused) for cycle, refused in plan]
    busy = {transfer.cycle for transfer in commits}
    gain = 0.05
    for cycle, refused in plan:
        gain *= 1.3
        mantissa, shift = st.gain_fields(gain)
        optional = [st.Transfer(cycle - 4, True, st.REG_GAIN, mantissa | shift << 16),
                    st.Transfer(cycle - 2, False, st.REG_STATUS), st.Transfer(cycle + 2, False, st.REG_STATUS)]
        for transfer in optional:
            if all(abs(transfer.cycle - other) >= 2 for other in busy):
                transfers.append(transfer)
                busy.add(transfer.cycle)
    last = plan[-1][0]
    probes = [st.Transfer(last + st.LOCKOUT_CYCLES - 2, False, st.REG_STATUS),
              st.Transfer(last + st.LOCKOUT_CYCLES, False, st.REG_STATUS)]
    transfers = sorted(transfers + commits + probes, key=lambda transfer: transfer.cycle)
    case = st.Case(st.arrivals(cycles, rendered.i, rendered.q), transfers, scene, rendered)
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board

    commits = [access.cycle - env.r0 for access in accepted(accesses, st.REG_COMMIT)]
    wanted = [cycle for cycle, refused in plan if not refused]
    board.expect(commits[1:] == wanted, f"lockout: accepted commits at {commits[1:]}, {wanted} expected")
    check_banks(env, records, commits, "lockout")

    # LOCKOUT reads 1 after every accepted commit up to the bound, 0 from it on
    reads = {access.cycle - env.r0: access.read_data for access in accesses if not access.write}
    after = [reads[cycle + 2] & st.STATUS_LOCKOUT for cycle in wanted if cycle + 2 in reads]
    board.expect(len(after) == len(wanted) and all(after), "lockout: STATUS.LOCKOUT clear after an accepted commit")
    board.expect(reads.get(last + st.LOCKOUT_CYCLES - 2, 0) & st.STATUS_LOCKOUT,
                 "lockout: STATUS.LOCKOUT clear 574 cycles after the last commit")
    board.expect(not reads.get(last + st.LOCKOUT_CYCLES, st.STATUS_LOCKOUT) & st.STATUS_LOCKOUT,
                 "lockout: STATUS.LOCKOUT set 576 cycles after the last commit")
    board.expect(len(records) == count and env.model.lost == 0, "lockout: samples lost or missing")
    board.fail_if_any()


# =============================================================================
# Window ends meeting clears and commits
# =============================================================================
async def window_meetings(env: ImEnv):
    size = 1 << WINDOW
    count = 9 * size
    scene = st.Scene(count=count, noise_sigma=50.0, seed=52)
    rendered = scene.render()
    settings = st.Settings(mon_window=WINDOW)
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    transfers.append(st.Transfer(transfers[-1].cycle + 2, True, st.REG_IRQ_ENABLE, st.IRQ_WINDOW | st.IRQ_MISSED))
    cycles = st.regular_cycles(count, start=transfers[-1].cycle + 2)
    outputs = st.output_cycles(cycles)

    def end_of(window):
        return outputs[(window + 1) * size - 1]

    # 1: clear in the end cycle of a window while WINDOW is set, so it is missed
    # 2: published, and its WINDOW cleared in the same cycle stays set
    # 3: missed, and MISSED cleared in the same cycle stays set
    # 4: a commit to W = 11 in its end cycle, then W = 10 again mid-window
    transfers += [st.Transfer(end_of(1), True, st.REG_IRQ_STATUS, st.IRQ_WINDOW),
                  st.Transfer(end_of(2), True, st.REG_IRQ_STATUS, st.IRQ_WINDOW),
                  st.Transfer(end_of(2) + 2, False, st.REG_IRQ_STATUS),
                  st.Transfer(end_of(2) + 4, False, st.REG_MON_INDEX),
                  st.Transfer(end_of(3), True, st.REG_IRQ_STATUS, st.IRQ_MISSED),
                  st.Transfer(end_of(3) + 2, False, st.REG_IRQ_STATUS),
                  st.Transfer(end_of(3) + 4, False, st.REG_MISSED_COUNT),
                  st.Transfer(end_of(4) - 2, True, st.REG_MON_CTRL, WINDOW + 1),
                  st.Transfer(end_of(4), True, st.REG_COMMIT, 1)]
    lower = int(cycles[5 * size + size + size // 2])
    transfers += st.update([(st.REG_MON_CTRL, WINDOW)], lower)
    case = st.Case(st.arrivals(cycles, rendered.i, rendered.q), transfers, scene, rendered)
    accesses = await st.run_case(env, case)
    windows = env.model.windows
    board = env.board

    summary = [(window["index"], window["published"]) for window in windows]
    env.log.info(f"windows: {summary}")
    board.expect([window["published"] for window in windows[:4]] == [True, False, True, False],
                 f"windows: published flags {summary[:4]}, [True, False, True, False] expected")
    reads = {(access.address, access.cycle - env.r0): access.read_data for access in accesses if not access.write}
    irq_after_2 = reads.get((st.REG_IRQ_STATUS, end_of(2) + 2), 0)
    irq_after_3 = reads.get((st.REG_IRQ_STATUS, end_of(3) + 2), 0)
    board.expect(irq_after_2 & st.IRQ_WINDOW, "windows: WINDOW set and cleared in one cycle did not stay set")
    board.expect(reads.get((st.REG_MON_INDEX, end_of(2) + 4)) == 2, "windows: MON_INDEX is not 2 after window 2")
    board.expect(irq_after_3 & st.IRQ_MISSED, "windows: MISSED set and cleared in one cycle did not stay set")
    board.expect(reads.get((st.REG_MISSED_COUNT, end_of(3) + 4)) == 2, "windows: MISSED_COUNT is not 2")

    # window ends: every 2^10 samples, then 2^11 once the commit applies,
    # then at the first sample after W is lowered under the running count
    lasts = [number for number, record in enumerate(env.model.records) if record.window_last]
    commit_sample = next(number for number, cycle in enumerate(cycles) if cycle > end_of(4))
    lowered = next(number for number, cycle in enumerate(cycles) if cycle > lower + 2)
    expected = [(index + 1) * size - 1 for index in range(5)]
    expected += [number for number in range(lowered, count, size)]
    env.log.info(f"windows: last samples {lasts[:len(expected)]}, commit from sample {commit_sample}")
    board.expect(lasts[:len(expected)] == expected, f"windows: last samples {lasts[:len(expected)]}, "
                 f"{expected} expected")
    board.fail_if_any()


# =============================================================================
# A commit in the cycle a stage engages
# =============================================================================
async def commit_at_engagement(env: ImEnv):
    count = 4096
    noise_sigma = 8.0
    scene = st.Scene(count=count, noise_sigma=noise_sigma, tones=[st.Tone(40.0, -1.6e6)], seed=53)
    rendered = scene.render()
    settings = st.Settings(gain=st.gain_fields(2.83 / noise_sigma))
    settings.stages[0].mode = st.MODE_AUTO
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    transfers.append(st.Transfer(transfers[-1].cycle + 2, True, st.REG_IRQ_ENABLE, 0xF << st.IRQ_CHANGE_SHIFT))
    cycles = st.regular_cycles(count, start=transfers[-1].cycle + 2)
    outputs = st.output_cycles(cycles)

    # The first decision is at sample 4 x 2^t - 1. A commit restarting stage 0
    # lands in its output cycle, and CHANGE is cleared again in the output
    # cycle of the decision after the restart.
    decision = (4 << settings.stages[0].average) - 1
    transfers += st.update([], outputs[decision] - 2, restart=st.restart_word(stages=[0]))
    transfers.append(st.Transfer(outputs[decision] + 2, False, st.REG_IRQ_STATUS))
    transfers.append(st.Transfer(outputs[decision] + 4, False, st.REG_STATUS))
    transfers.append(st.Transfer(outputs[decision] + 100, True, st.REG_IRQ_STATUS, 1 << st.IRQ_CHANGE_SHIFT))
    restart_sample = next(number for number, cycle in enumerate(cycles) if cycle > outputs[decision])
    second = restart_sample + decision
    transfers.append(st.Transfer(outputs[second], True, st.REG_IRQ_STATUS, 1 << st.IRQ_CHANGE_SHIFT))
    transfers.append(st.Transfer(outputs[second] + 2, False, st.REG_IRQ_STATUS))
    case = st.Case(st.arrivals(cycles, rendered.i, rendered.q), transfers, scene, rendered)
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board

    engaged = [record.engaged[0] for record in records]
    changes = [number for number, record in enumerate(records) if record.change & 1]
    env.log.info(f"engagement: decisions changing stage 0 at samples {changes}, restart at {restart_sample}")
    board.expect(engaged[decision] and not engaged[decision - 1], f"engagement: stage 0 not engaged at {decision}")
    board.expect(records[restart_sample].restart & 1 and not engaged[restart_sample],
                 f"engagement: sample {restart_sample} did not restart stage 0")
    board.expect(changes == [decision, second], f"engagement: CHANGE from samples {changes}, "
                 f"{[decision, second]} expected")
    reads = [access for access in accesses if not access.write]
    board.expect(reads[0].read_data >> st.IRQ_CHANGE_SHIFT & 1, "engagement: CHANGE not set by the decision")
    board.expect(reads[1].read_data >> st.STATUS_ENGAGED_SHIFT & 1, "engagement: STATUS.ENGAGED clear")
    board.expect(reads[2].read_data >> st.IRQ_CHANGE_SHIFT & 1, "engagement: CHANGE cleared in its own cycle")
    board.fail_if_any()


# =============================================================================
# Commits where a pulse starts
# =============================================================================
async def commit_at_pulse(env: ImEnv):
    count = 4096
    noise_sigma = 8.0
    pulses = [st.RectPulse(600 + 400 * index, 12, 30.0) for index in range(8)]
    scene = st.Scene(count=count, noise_sigma=noise_sigma, pulses=pulses, seed=54)
    rendered = scene.render()
    level = 20000
    on = st.Settings(blank_enable=1, absolute=1, level=level, pre=6, post=40, mon_window=WINDOW)
    transfers = st.program(on, PROGRAM_START, restart=st.RESTART_AGC)
    cycles = st.regular_cycles(count, start=transfers[-1].cycle + 2)
    outputs = st.output_cycles(cycles)
    power = rendered.i.astype(np.int64) ** 2 + rendered.q.astype(np.int64) ** 2
    exceeding = [number for number in range(count) if power[number] > level]
    firsts = [number for number in exceeding if number - 1 not in exceeding]

    # off in the arrival cycle of a pulse's first sample, on again in the
    # output cycle of a later one, and a shorter post-window in the output
    # cycle where a pulse starts
    control = st.word_of(on, st.REG_BLANK_CTRL)
    quiet = (st.REG_BLANK_CTRL, control[1] & ~1)
    transfers += st.update([quiet], int(cycles[firsts[1]]) - 2)
    transfers += st.update([control], outputs[firsts[2]] - 2)
    transfers += st.update([(st.REG_BLANK_POST, 10)], outputs[firsts[4] - on.pre] - 2)
    case = st.Case(st.arrivals(cycles, rendered.i, rendered.q), transfers, scene, rendered)
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board

    commits = [access.cycle - env.r0 for access in accepted(accesses, st.REG_COMMIT)]
    board.expect(len(commits) == 4, f"pulses: {len(commits)} commits accepted of 4")
    starts = [number for number, record in enumerate(records) if record.pulse_start]
    board.expect(firsts[4] - on.pre in starts, f"pulses: no pulse starts at sample {firsts[4] - on.pre}")
    check_banks(env, records, commits, "pulses")
    board.expect(records[firsts[1]].arrival == commits[1] and records[firsts[1]].settings.enable,
                 "pulses: the sample arriving with the commit did not keep blanking on")
    blank = np.array([record.blank for record in records], dtype=bool)
    expected = expected_blank(records)
    wrong = np.nonzero(blank != expected)[0]
    env.log.info(f"pulses: pulse firsts {firsts[:6]}, commits at {commits}, {int(blank.sum())} blanked")
    board.expect(len(wrong) == 0, f"pulses: blank flags off the bank rules at samples {list(wrong[:6])}")
    board.fail_if_any()


# =============================================================================
# Bunched, stopped and restarted input (IM-2)
# =============================================================================
async def stream_patterns(env: ImEnv):
    scene = st.Scene(count=2400, noise_sigma=30.0, seed=55)
    rendered = scene.render()
    settings = st.Settings(mon_window=WINDOW)
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    transfers.append(st.Transfer(transfers[-1].cycle + 2, True, st.REG_IRQ_ENABLE, st.IRQ_LOST))
    start = transfers[-1].cycle + 10

    # regular, bursts of 4, 5 and 6, a long stop, jitter
    parts = [st.regular_cycles(300, start)]
    for burst in (4, 5, 6):
        parts.append(st.bunched_cycles(300, burst, int(parts[-1][-1]) + st.SWEEP_CYCLES * 2))
    stop_from = int(parts[-1][-1]) + 1
    parts.append(st.regular_cycles(600, stop_from + 3000))
    parts.append(st.jittered_cycles(600, 5, int(parts[-1][-1]) + st.SWEEP_CYCLES))
    cycles = np.concatenate(parts)

    # commits and reads during the stop
    transfers += st.update([(st.REG_BLANK_POST, 100)], stop_from + 700)
    transfers += [st.Transfer(stop_from + 1500, False, st.REG_SAMPLE_COUNT),
                  st.Transfer(stop_from + 1502, False, st.REG_IRQ_STATUS)]
    transfers += st.update([(st.REG_BLANK_POST, 32)], stop_from + 700 + st.LOCKOUT_CYCLES)
    case = st.Case(st.arrivals(cycles, rendered.i, rendered.q), transfers, scene, rendered)
    accesses = await st.run_case(env, case)
    records = env.model.records
    board = env.board

    sweeps = st.expected_sweeps(cycles)
    kept = [sweep for sweep in sweeps if sweep is not None]
    lost = sweeps.count(None)
    env.log.info(f"stream: {len(cycles)} arrivals, {lost} lost by the FIFO rule, model {env.model.lost}")
    board.expect([record.sweep for record in records] == kept, "stream: sweeps differ from the FIFO rule")
    board.expect(all(record.output - record.sweep == st.LATENCY_CYCLES for record in records),
                 "stream: latency other than 416 cycles")
    board.expect(env.model.lost == lost, f"stream: {env.model.lost} lost, {lost} by the FIFO rule")
    burst_four = st.expected_sweeps(parts[1] - parts[1][0])
    board.expect(None not in burst_four, "stream: bursts of four lose a sample")
    board.expect(lost > 0, "stream: bursts past the FIFO depth lost nothing")

    # every sample accepted before the stop is out during it
    before_stop = [record for record in records if record.arrival < stop_from]
    board.expect(max(record.output for record in before_stop) < stop_from + LIFETIME_CYCLES,
                 "stream: a sample stayed inside through the stop")
    reads = [access for access in accesses if not access.write]
    board.expect(reads[0].read_data == sum(1 for cycle in cycles if cycle < stop_from + 1500),
                 f"stream: SAMPLE_COUNT {reads[0].read_data} during the stop")
    board.expect(reads[1].read_data & st.IRQ_LOST, "stream: IRQ_STATUS.LOST clear after a loss")
    commits = accepted(accesses, st.REG_COMMIT)
    board.expect(len(commits) == 3, f"stream: {len(commits)} commits accepted of 3")
    board.fail_if_any()


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def lockout_at_its_bound(dut):
    """Commits 574, 575, 576 and 577 cycles after an accepted one with three
    samples waiting in the FIFO throughout (IM-3)."""
    await lockout_bound(await start(dut))


@cocotb.test()
async def window_end_meetings(dut):
    """A WINDOW clear, a MISSED clear and a commit of a new W in the output
    cycle of a window's last sample, and W lowered under a running count."""
    await window_meetings(await start(dut))


@cocotb.test()
async def commit_when_a_stage_engages(dut):
    """A commit restarting stage 0 in the output cycle of its engagement, and
    a CHANGE clear in the cycle of the next engagement."""
    await commit_at_engagement(await start(dut))


@cocotb.test()
async def commit_when_a_pulse_starts(dut):
    """Blanking turned off by a commit in the arrival cycle of a pulse's first
    sample, on again inside a later pulse, and a new post-window committed in
    the output cycle where a pulse starts."""
    await commit_at_pulse(await start(dut))


@cocotb.test()
async def stopped_and_bunched_input(dut):
    """Bursts of four, five and six samples, a stop with commits and reads,
    and jittered arrivals: FIFO losses, sweeps and latency (IM-2)."""
    await stream_patterns(await start(dut))
