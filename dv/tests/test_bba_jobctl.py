# =============================================================================
# test_bba_jobctl.py : abort, overrun, start rule and reset at job boundaries
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge
from model import bba_model

import bba_regs as regs
from bba_flow import PRELOAD_WAIT_CYCLES, Bench, signal_scenario
from bba_jobctl import (SAMPLE_RANGE, check_done, check_empty, check_order, clear_status,
                        play_at, preset_sample_counter, queue_state, status_bits,
                        wait_cycle, wait_samples_started, write_at)
from bba_scoreboard import split_by_record

CODE_LENGTH = 255
CODE_SEED = 500
SAMPLE_PERIOD = 24
DONE, ABORTED, LATE, OVERRUN = (bba_model.STATUS_DONE, bba_model.STATUS_ABORTED,
                                bba_model.STATUS_LATE, bba_model.STATUS_OVERRUN)

# Abort writes this many cycles or more ahead of the edge that takes a job's
# last sample find the job still taking samples, whatever the path from the
# APB write to the ingress adds.
ABORT_PATH_ALLOWANCE = 6


def scenario(m: int, l: int, k: int, seed: int, tag: int, hypothesis: int = 60,
             doppler_bins: float = 1.0, slot: int = 0, code_seed: int = CODE_SEED):
    return signal_scenario(CODE_LENGTH, m, l, k, seed=seed, hypothesis=hypothesis,
                           doppler_bins=doppler_bins, amplitude=1.5, noise=1.2, tag=tag,
                           slot=slot, code_seed=code_seed)


def stream(*parts, tail: int = 0):
    """Concatenated (i, q) of scenarios and filler counts, plus a zero tail."""
    samples_i, samples_q = [], []
    for part in list(parts) + [tail]:
        if isinstance(part, int):
            samples_i.append(np.zeros(part, dtype=np.int64))
            samples_q.append(np.zeros(part, dtype=np.int64))
        else:
            samples_i.append(part.samples_i[:part.job.samples])
            samples_q.append(part.samples_q[:part.job.samples])
    return np.concatenate(samples_i), np.concatenate(samples_q)


def monotone(outcomes) -> bool:
    """True when no early outcome follows a late one in the list of booleans."""
    seen_late = False
    for late in outcomes:
        if seen_late and not late:
            return False
        seen_late = seen_late or late
    return True


# =============================================================================
# Abort at a job boundary
# =============================================================================
@cocotb.test()
async def abort_sweep_job_boundary(dut):
    """Abort of job A swept over the 24 cycles around A's last sample and the 24 before.

    Job B is timed for the sample after A's last one. Each abort either ends A
    before the next sample that leaves the input FIFO (ABORTED, no
    ABORT_MISSED) or finds A past its last sample (A reports DONE and
    ABORT_MISSED is set). B must be DONE and bit-exact every time, since the
    abort names A's tag. Offsets count from the edge that takes A's last
    sample. A write at least ABORT_PATH_ALLOWANCE cycles ahead of it finds A
    still taking samples, so it must abort A, and the outcome may change only
    once across the sweep.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    offsets = list(range(-36, 12))
    outcomes = {}
    for index, offset in enumerate(offsets):
        first = scenario(32, 16, 1, seed=600 + index, tag=0x100 + index, hypothesis=30 + index)
        second = scenario(32, 16, 1, seed=700 + index, tag=0x200 + index,
                          hypothesis=200 + index, doppler_bins=-2.0)
        await bench.ensure_slot(0, first.slot_config)
        await clear_status(env)
        count = await env.sample_count()
        second.job.immediate = False
        second.job.start = count + first.job.samples
        await env.submit_ok(first.job)
        await env.submit_ok(second.job)
        await env.cycles(PRELOAD_WAIT_CYCLES)

        samples_i, samples_q = stream(first, second, tail=4)
        env.load_samples(samples_i, samples_q)
        base = await env.play()
        board.expect(base == count, f"offset {offset}: player base {base}, SAMPLE_COUNT {count}")
        await wait_samples_started(env)
        last = first.job.samples - 1
        abort_cycle = env.sample_accept_cycle(0) + SAMPLE_PERIOD * last + offset
        error = await write_at(env, abort_cycle, regs.ABORT, first.job.tag)
        board.expect(not error, f"offset {offset}: ABORT write refused")

        reports = await bench.take_reports(2, timeout=len(samples_i) * 40 + 40000)
        await env.wait_played()
        board.expect(env.sample_accept_cycle(last) == abort_cycle - offset,
                     f"offset {offset}: A's last sample taken at {env.sample_accept_cycle(last)}")
        check_order(bench, reports, [first.job.tag, second.job.tag], f"offset {offset}")
        status = await status_bits(env)
        missed = bool(status & regs.STATUS_ABORT_MISSED)
        state = reports[0]["fields"]["status"]
        if state == ABORTED:
            check_empty(bench, reports[0], first.job.tag, ABORTED, base, f"offset {offset} A")
            board.expect(not missed, f"offset {offset}: A ABORTED and ABORT_MISSED set")
        else:
            board.expect(state == DONE, f"offset {offset}: A status {state}")
            check_done(bench, reports[0], first, base, f"offset {offset} A")
            board.expect(missed, f"offset {offset}: A DONE without ABORT_MISSED")
        outcomes[offset] = state == DONE
        board.expect(reports[1]["fields"]["status"] == DONE,
                     f"offset {offset}: B status {reports[1]['fields']['status']}")
        check_done(bench, reports[1], second, second.job.start, f"offset {offset} B")
        bench.log.info(f"abort at offset {offset:+d}: A {'missed' if state == DONE else 'ABORTED'}")

    board.expect(monotone([outcomes[offset] for offset in offsets]),
                 f"abort outcome changes more than once: {outcomes}")
    for offset in offsets:
        if offset <= -ABORT_PATH_ALLOWANCE:
            board.expect(not outcomes[offset], f"abort {-offset} cycles ahead of A's last sample "
                         f"was missed")
    bench.finish()


@cocotb.test()
async def abort_head_job_window(dut):
    """Abort of the head job swept around the sample that would start it.

    The head leaves at once but is ended about 10 cycles later, so a start
    decided on it in the meantime still wins and the job is then stopped as a
    job taking samples. Either way it reports ABORTED, with START 0 (immediate,
    never started) or the index of its first sample, and ABORT_MISSED stays
    clear. Its slot stays in use until it is ended, so a slot write two cycles
    after the abort is refused and one 60 cycles after is taken. The next job,
    timed 40 samples on, must be DONE and bit-exact each time.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    head_slot = bba_model.SlotConfig(code=np.arange(200) % 3 == 0, code_length=200)
    await bench.load_slot(1, head_slot)
    sec_code_address = regs.slot_register(1, regs.SLOT_SEC_CODE)
    offsets = list(range(-12, 12))
    started = {}
    for index, offset in enumerate(offsets):
        head = bba_model.Job(m=40, l=16, k=1, slot=1, tag=0x300 + index)
        after = scenario(32, 16, 1, seed=800 + index, tag=0x380 + index, hypothesis=100 + index)
        await bench.ensure_slot(0, after.slot_config)
        await clear_status(env)
        count = await env.sample_count()
        after.job.immediate = False
        after.job.start = count + 40
        await env.submit_ok(head)
        await env.submit_ok(after.job)
        await env.cycles(PRELOAD_WAIT_CYCLES)

        samples_i, samples_q = stream(40, after, tail=4)
        samples_i[:40] = 3
        env.load_samples(samples_i, samples_q)
        await env.cycles(2)
        first_take = env.cycle() + 24
        abort_cycle = first_take + offset
        player = cocotb.start_soon(play_at(env, first_take))
        error = await write_at(env, abort_cycle, regs.ABORT, head.tag)
        board.expect(not error, f"offset {offset}: ABORT write refused")
        error = await write_at(env, abort_cycle + 2, sec_code_address, 0x5A5A5A5A)
        board.expect(error, f"offset {offset}: slot write 2 cycles after the abort taken")
        base = await player
        error = await write_at(env, abort_cycle + 60, sec_code_address, 0x12345678)
        board.expect(not error, f"offset {offset}: slot write 60 cycles after the abort refused")
        value = await env.read_ok(sec_code_address)
        board.expect(value == 0x12345678, f"offset {offset}: SLOT_SEC_CODE 0x{value:08x}")
        await env.write_ok(sec_code_address, head_slot.sec_code)

        reports = await bench.take_reports(2, timeout=len(samples_i) * 40 + 40000)
        await env.wait_played()
        board.expect(env.sample_accept_cycle(0) == first_take,
                     f"offset {offset}: first sample taken at {env.sample_accept_cycle(0)}, "
                     f"expected {first_take}")
        check_order(bench, reports, [head.tag, after.job.tag], f"offset {offset}")
        fields = reports[0]["fields"]
        board.expect(fields["status"] == ABORTED, f"offset {offset}: head status "
                     f"{fields['status']}")
        board.expect(fields["start"] in (0, base), f"offset {offset}: head START "
                     f"{fields['start']}, expected 0 or {base}")
        started[offset] = fields["start"] == base and base != 0
        check_empty(bench, reports[0], head.tag, ABORTED, fields["start"] if fields["start"] in
                    (0, base) else 0, f"offset {offset} head")
        status = await status_bits(env)
        board.expect(not status & regs.STATUS_ABORT_MISSED,
                     f"offset {offset}: ABORT_MISSED set by an abort of the head job")
        check_done(bench, reports[1], after, after.job.start, f"offset {offset} next")
        bench.log.info(f"head abort at offset {offset:+d}: "
                       f"{'started, then stopped' if started[offset] else 'never started'}")

    board.expect(monotone([started[offset] for offset in offsets]),
                 f"head abort outcome changes more than once: {started}")
    for offset in offsets:
        if offset <= -4:
            board.expect(not started[offset], f"head aborted {-offset} cycles before its first "
                         f"sample arrived still started")
    bench.finish()


# =============================================================================
# Aborts that must miss, and aborts beside a draining job
# =============================================================================
async def wait_final_sweep(env, before: int, cells: int, timeout: int = 40000):
    """Wait until the final pass has shown every cell, so the sweep runs."""
    waited = 0
    while int(env.dut.final_count.value) < before + cells:
        await ClockCycles(env.clk, 1)
        waited += 1
        if waited > timeout:
            raise AssertionError("final pass did not finish")


@cocotb.test()
async def abort_during_final_sweep(dut):
    """Abort by tag, then abort-all, during a job's final sweep: both miss.

    The last sample was taken, so the job reports DONE and bit-exact and
    ABORT_MISSED is set. A further job then runs normally.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    for index, command in enumerate(("tag", "all")):
        job = scenario(32, 16, 1, seed=900 + index, tag=0x400 + index, hypothesis=150)
        await bench.ensure_slot(0, job.slot_config)
        await clear_status(env)
        await env.submit_ok(job.job)
        await env.cycles(PRELOAD_WAIT_CYCLES)
        before = int(dut.final_count.value)
        env.load_samples(job.samples_i, job.samples_q)
        base = await env.play()
        await wait_final_sweep(env, before, bba_model.HYP_COUNT * 16)
        beats_before = env.beats_taken() - env.beats_read
        await env.write_ok(regs.ABORT, regs.ABORT_ALL if command == "all" else job.job.tag)
        board.expect(beats_before == 0, f"abort {command}: report left before the sweep ended")
        reports = await bench.take_reports(1, timeout=20000)
        await env.wait_played()
        board.expect(reports[0]["fields"]["status"] == DONE,
                     f"abort {command} in the sweep: status {reports[0]['fields']['status']}")
        check_done(bench, reports[0], job, base, f"abort {command} in the sweep")
        status = await status_bits(env)
        board.expect(status & regs.STATUS_ABORT_MISSED,
                     f"abort {command} in the sweep: ABORT_MISSED clear, STATUS 0x{status:x}")

    await clear_status(env)
    after = scenario(32, 16, 1, seed=910, tag=0x40F, hypothesis=151, doppler_bins=-1.0)
    await bench.run_job(after, name="after aborts in the sweep")
    bench.finish()


async def run_abort_beside_drain(bench, abort_all: bool):
    """A done and draining, B running and aborted, and for abort-all C and D queued."""
    env, board = bench.env, bench.board
    tag = 0x500 if abort_all else 0x480
    first = scenario(32, 16, 1, seed=920 + tag, tag=tag, hypothesis=70)
    running = scenario(32, 16, 2, seed=921 + tag, tag=tag + 1, hypothesis=71)
    await bench.ensure_slot(0, first.slot_config)
    await clear_status(env)
    await env.drop_checks()
    count = await env.sample_count()
    queued = []
    if abort_all:
        queued = [bba_model.Job(m=32, l=16, k=1, tag=tag + 2, immediate=False,
                                start=(count + (1 << 30)) % SAMPLE_RANGE),
                  bba_model.Job(m=32, l=16, k=1, tag=tag + 3)]
    for job in [first.job, running.job] + queued:
        await env.submit_ok(job)
    await env.cycles(PRELOAD_WAIT_CYCLES)

    samples_i, samples_q = stream(first, running)
    env.load_samples(samples_i, samples_q)
    base = await env.play()
    await wait_samples_started(env)

    # 100 samples into B, A's frames are still leaving the FFT
    abort_cycle = env.sample_accept_cycle(0) + SAMPLE_PERIOD * (first.job.samples + 100) + 5
    await write_at(env, abort_cycle, regs.ABORT, regs.ABORT_ALL if abort_all else running.job.tag)
    reports = await bench.take_reports(2 + len(queued), timeout=60000)
    env.dut.player_enable.value = 0
    name = "abort-all" if abort_all else "abort"
    check_order(bench, reports, [first.job.tag, running.job.tag] + [job.tag for job in queued],
                name)
    result = check_done(bench, reports[0], first, base, f"{name}: draining job")
    check_empty(bench, reports[1], running.job.tag, ABORTED, base + first.job.samples,
                f"{name}: running job")
    for report, job in zip(reports[2:], queued):
        check_empty(bench, report, job.tag, ABORTED, job.start if not job.immediate else 0,
                    f"{name}: queued 0x{job.tag:x}")
    power = split_by_record(await env.power_entries())
    board.expect(len(power) >= 1, f"{name}: no power check entries")
    if power:
        board.check_power(power[0][1], result)
    board.expect(len(power) == 1, f"{name}: power_check carried {len(power)} records, only the "
                 f"draining job's expected")
    status = await status_bits(env)
    board.expect(not status & regs.STATUS_ABORT_MISSED, f"{name}: ABORT_MISSED set")
    await env.cycles(2000)
    state = await queue_state(env)
    board.expect(state == (0, 0, 0), f"{name}: QUEUE_STATUS fields {state} after the reports")


@cocotb.test()
async def abort_running_beside_drain(dut):
    """Abort by tag of the running job while the FFT drains the previous job's buffer."""
    bench = Bench(dut)
    await bench.start()
    await run_abort_beside_drain(bench, abort_all=False)
    after = scenario(32, 16, 1, seed=930, tag=0x4FF, hypothesis=72, doppler_bins=2.0)
    await bench.run_job(after, name="after abort beside a drain")
    bench.finish()


@cocotb.test()
async def abort_all_beside_drain(dut):
    """Abort-all with a job running, one draining, and a timed and an immediate job queued."""
    bench = Bench(dut)
    await bench.start()
    await run_abort_beside_drain(bench, abort_all=True)
    after = scenario(32, 16, 1, seed=931, tag=0x5FF, hypothesis=73, doppler_bins=-2.0)
    await bench.run_job(after, name="after abort-all beside a drain")
    bench.finish()


# =============================================================================
# Start rule
# =============================================================================
@cocotb.test()
async def timestamp_across_counter_wrap(dut):
    """Timed starts across the 32-bit sample counter wrap.

    The counter is preset to 2^32 - 20 through a hierarchical deposit into the
    ingress counter flop. This is a backdoor: the interface cannot set the
    counter, and 2^32 samples cannot be simulated. A job timed at 2^32 - 25 has
    passed and is LATE, a job timed at 5 (after the wrap) starts exactly there,
    and a job timed at 2^32 - 3 submitted after the wrap is LATE by the signed
    difference instead of waiting for the next wrap.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    await bench.ensure_slot(0, scenario(32, 16, 1, seed=940, tag=0).slot_config)
    preset = SAMPLE_RANGE - 20
    preset_sample_counter(dut, preset)
    await env.cycles(2)
    count = await env.sample_count()
    board.expect(count == preset, f"SAMPLE_COUNT 0x{count:08x} after the preset")

    passed = bba_model.Job(m=32, l=16, k=1, tag=0x601, immediate=False, start=SAMPLE_RANGE - 25)
    wrapped = scenario(32, 16, 1, seed=941, tag=0x602, hypothesis=90)
    wrapped.job.immediate = False
    wrapped.job.start = 5
    await env.submit_ok(passed)
    await env.submit_ok(wrapped.job)
    await env.cycles(PRELOAD_WAIT_CYCLES)
    samples_i, samples_q = stream(25, wrapped, tail=8)
    env.load_samples(samples_i, samples_q)
    await env.play()
    reports = await bench.take_reports(2, timeout=len(samples_i) * 40 + 40000)
    await env.wait_played()
    check_order(bench, reports, [passed.tag, wrapped.job.tag], "before the wrap")
    check_empty(bench, reports[0], passed.tag, LATE, passed.start, "timestamp passed before wrap")
    board.expect(reports[1]["fields"]["start"] == 5,
                 f"job timed at 5: START {reports[1]['fields']['start']}")
    check_done(bench, reports[1], wrapped, 5, "timed after the wrap")
    count = await env.sample_count()
    expected = (preset + len(samples_i)) % SAMPLE_RANGE
    board.expect(count == expected, f"SAMPLE_COUNT {count} after the wrap, expected {expected}")

    across = bba_model.Job(m=32, l=16, k=1, tag=0x603, immediate=False, start=SAMPLE_RANGE - 3)
    later = scenario(32, 16, 1, seed=942, tag=0x604, hypothesis=91, doppler_bins=-1.0)
    later.job.immediate = False
    later.job.start = count + 30
    await env.submit_ok(across)
    await env.submit_ok(later.job)
    await env.cycles(PRELOAD_WAIT_CYCLES)
    samples_i, samples_q = stream(30, later, tail=8)
    env.load_samples(samples_i, samples_q)
    await env.play()
    reports = await bench.take_reports(2, timeout=len(samples_i) * 40 + 40000)
    await env.wait_played()
    check_order(bench, reports, [across.tag, later.job.tag], "after the wrap")
    check_empty(bench, reports[0], across.tag, LATE, across.start, "timestamp passed across wrap")
    check_done(bench, reports[1], later, later.job.start, "timed after a LATE job")
    bench.finish()


@cocotb.test()
async def late_inside_dwell_then_back_to_back(dut):
    """An L = 32 job, a job timed inside it (LATE), and an L = 16 job timed right after it.

    The third job must start on the sample after the first job's last one,
    and the three reports come in submission order.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    first = scenario(33, 32, 1, seed=950, tag=0x701, hypothesis=10, doppler_bins=3.0)
    third = scenario(34, 16, 2, seed=951, tag=0x703, hypothesis=380, doppler_bins=-4.0)
    await bench.ensure_slot(0, first.slot_config)
    count = await env.sample_count()
    late = bba_model.Job(m=32, l=16, k=1, tag=0x702, immediate=False, start=count + 700)
    third.job.immediate = False
    third.job.start = count + first.job.samples
    for job in (first.job, late, third.job):
        await env.submit_ok(job)
    await env.cycles(PRELOAD_WAIT_CYCLES)
    samples_i, samples_q = stream(first, third, tail=4)
    env.load_samples(samples_i, samples_q)
    base = await env.play()
    board.expect(base == count, f"player base {base}, SAMPLE_COUNT {count}")
    reports = await bench.take_reports(3, timeout=len(samples_i) * 40 + 40000)
    await env.wait_played()
    check_order(bench, reports, [first.job.tag, late.tag, third.job.tag], "LATE inside a dwell")
    check_done(bench, reports[0], first, base, "running job")
    check_empty(bench, reports[1], late.tag, LATE, late.start, "timed inside the dwell")
    board.expect(reports[2]["fields"]["start"] == third.job.start,
                 f"back-to-back job START {reports[2]['fields']['start']}, "
                 f"expected {third.job.start}")
    check_done(bench, reports[2], third, third.job.start, "timed for the next sample")
    bench.finish()


# =============================================================================
# Latency at a map hold and with a full input FIFO
# =============================================================================
@cocotb.test()
async def map_hold_latency(dut):
    """L = 32 then K = 1, L = 16 jobs at M = 32, 33 and 34, each report within the bound."""
    bench = Bench(dut)
    await bench.start()
    chain = [scenario(32, 32, 1, seed=960, tag=0x801, hypothesis=5, doppler_bins=-6.0)]
    for index, m in enumerate((32, 33, 34)):
        chain.append(scenario(m, 16, 1, seed=961 + index, tag=0x802 + index,
                              hypothesis=300 + index, doppler_bins=2.0))
    await bench.run_chain(chain)
    for name, latency in bench.latencies:
        bench.log.info(f"map hold chain, {name}: {latency} cycles")
    bench.board.expect(len(bench.latencies) == 4, f"{len(bench.latencies)} latencies measured")
    bench.finish()


@cocotb.test()
async def full_fifo_at_dwell_end(dut):
    """Four samples in four cycles fill the input FIFO as an L = 32 dwell ends.

    The sample before them arrives half a period early, so the four wait
    behind a sweep and the dwell's last sample leaves the FIFO last.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    gaps = [SAMPLE_PERIOD] * 256
    gaps[251] = 12
    gaps[252:255] = [1, 1, 1]
    gaps[255] = SAMPLE_PERIOD * 5 - 12 - 3
    job = scenario(32, 32, 1, seed=970, tag=0x901, hypothesis=222, doppler_bins=5.0)
    _, _, latency = await bench.run_job(job, gaps=gaps, tail=8, name="full FIFO at dwell end")
    last = job.job.samples - 1
    spacing = [env.sample_accept_cycle(last - index) - env.sample_accept_cycle(last - index - 1)
               for index in range(4)]
    board.expect(spacing == [1, 1, 1, 12], f"spacing before the last sample {spacing[::-1]}")
    status = await status_bits(env)
    board.expect(not status & regs.STATUS_INPUT_OVERFLOW, "INPUT_OVERFLOW set by legal jitter")
    bench.log.info(f"latency with a full input FIFO at the dwell end: {latency} cycles")
    bench.finish()


# =============================================================================
# Input overflow
# =============================================================================
def burst_gaps(before: int) -> list:
    """Gap pattern: `before` samples a period apart, then six on consecutive cycles."""
    return [SAMPLE_PERIOD] * before + [1] * 5 + [SAMPLE_PERIOD * 10]


@cocotb.test()
async def input_overflow_ends_job(dut):
    """A sample lost to a full input FIFO ends the job it falls in, with status OVERRUN.

    Six samples on consecutive cycles overflow the four-entry FIFO. First a
    job timed on the second of the six, which is still in the FIFO when a
    later one is lost, so its samples would span the gap: OVERRUN. A job
    timed after the burst then runs DONE and bit-exact. Then an immediate job
    with the burst at its sample 200: OVERRUN, followed by a timed job that
    is DONE and bit-exact. Lost samples are still counted.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    await bench.ensure_slot(0, scenario(32, 16, 1, seed=1010, tag=0).slot_config)

    # Overflow while the timed job's first sample waits in the FIFO
    count = await env.sample_count()
    spanning = bba_model.Job(m=32, l=16, k=1, tag=0xC01, immediate=False, start=count + 21)
    after = scenario(32, 16, 1, seed=1011, tag=0xC02, hypothesis=250, doppler_bins=3.0)
    after.job.immediate = False
    after.job.start = count + 26
    await env.submit_ok(spanning)
    await env.submit_ok(after.job)
    await env.cycles(PRELOAD_WAIT_CYCLES)
    env.load_samples(np.full(26, 2), np.full(26, -1), gaps=burst_gaps(20))
    base = await env.play()
    board.expect(base == count, f"player base {base}, SAMPLE_COUNT {count}")
    await env.wait_played()
    await env.cycles(600)
    samples_i, samples_q = stream(after, tail=4)
    env.load_samples(samples_i, samples_q)
    await env.play()
    reports = await bench.take_reports(2, timeout=len(samples_i) * 40 + 40000)
    await env.wait_played()
    check_order(bench, reports, [spanning.tag, after.job.tag], "overflow before a start")
    check_empty(bench, reports[0], spanning.tag, OVERRUN, spanning.start,
                "job starting on a sample queued before the loss")
    check_done(bench, reports[1], after, after.job.start, "job timed after the burst")
    status = await status_bits(env)
    board.expect(status & regs.STATUS_INPUT_OVERFLOW, f"STATUS 0x{status:x} without "
                 f"INPUT_OVERFLOW")
    count = await env.sample_count()
    board.expect(count == base + 26 + len(samples_i), f"SAMPLE_COUNT {count}, "
                 f"{base + 26 + len(samples_i)} samples sent")
    await clear_status(env)

    # Overflow in the middle of a running job's segment
    count = await env.sample_count()
    running = scenario(32, 16, 1, seed=1012, tag=0xC03, hypothesis=251)
    next_job = scenario(32, 16, 1, seed=1013, tag=0xC04, hypothesis=252, doppler_bins=-3.0)
    next_job.job.immediate = False
    next_job.job.start = count + 206 + 100
    await env.submit_ok(running.job)
    await env.submit_ok(next_job.job)
    await env.cycles(PRELOAD_WAIT_CYCLES)
    env.load_samples(running.samples_i[:206], running.samples_q[:206], gaps=burst_gaps(200))
    base = await env.play()
    await env.wait_played()
    await env.cycles(600)
    samples_i, samples_q = stream(100, next_job, tail=4)
    env.load_samples(samples_i, samples_q)
    await env.play()
    reports = await bench.take_reports(2, timeout=len(samples_i) * 40 + 40000)
    await env.wait_played()
    check_order(bench, reports, [running.job.tag, next_job.job.tag], "overflow mid-segment")
    check_empty(bench, reports[0], running.job.tag, OVERRUN, base, "job with a lost sample")
    check_done(bench, reports[1], next_job, next_job.job.start, "job after the overflow")
    status = await status_bits(env)
    board.expect(status & regs.STATUS_INPUT_OVERFLOW, f"STATUS 0x{status:x} without "
                 f"INPUT_OVERFLOW")
    await env.cycles(2000)
    state = await queue_state(env)
    board.expect(state == (0, 0, 0), f"QUEUE_STATUS fields {state} after the overflows")
    bench.finish()


# =============================================================================
# Overrun with the result stream held
# =============================================================================
@cocotb.test()
async def ready_low_overrun_order(dut):
    """TREADY held low across back-to-back K = 1 jobs, then released.

    The result FIFO takes 32 // B reports of B beats, one more waits in the
    report register, the next holds the map for its sweep, and two more fill
    both corner-turn buffers. The job after those finds no buffer and must end
    OVERRUN. Every job reports in order with START its first sample, and a
    normal job afterwards is DONE and bit-exact.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    beats = 10 if bench.options.neighborhood else 5
    done_count = 32 // beats + 4
    count_jobs = done_count + 1
    chain = [scenario(32, 16, 1, seed=980 + index, tag=0xA00 + index, hypothesis=20 + index)
             for index in range(count_jobs)]
    await bench.ensure_slot(0, chain[0].slot_config)
    await env.drop_checks()
    dut.capture_enable.value = 0
    env.set_ready_pattern([0])
    for job in chain[:8]:
        await env.submit_ok(job.job)
    await env.cycles(PRELOAD_WAIT_CYCLES)
    samples_i, samples_q = stream(*chain, tail=8)
    env.load_samples(samples_i, samples_q)
    base = await env.play()
    period = chain[0].job.samples
    for index in range(8, count_jobs):
        target = (index - 7) * period + 16
        while int(dut.player_position.value) < target:
            await ClockCycles(env.clk, 64)
        await env.submit_ok(chain[index].job)
    await env.wait_played()
    await env.cycles(20000)
    board.expect(env.beats_taken() == env.beats_read, "beats taken with TREADY low")
    env.set_ready_pattern(None)
    reports = await bench.take_reports(count_jobs, timeout=count_jobs * 8000 + 40000)
    dut.capture_enable.value = 1
    check_order(bench, reports, [job.job.tag for job in chain], "TREADY low")
    statuses = [report["fields"]["status"] for report in reports]
    bench.log.info(f"statuses with TREADY low: {statuses}")
    for index, (report, job) in enumerate(zip(reports, chain)):
        start = base + index * period
        if index < done_count:
            board.expect(report["fields"]["status"] == DONE,
                         f"job {index}: status {report['fields']['status']}, expected DONE")
            check_done(bench, report, job, start, f"job {index} with TREADY low")
        else:
            check_empty(bench, report, job.job.tag, OVERRUN, start, f"job {index} overrun")
    status = await status_bits(env)
    board.expect(status & regs.STATUS_JOB_ERROR, f"STATUS 0x{status:x} without JOB_ERROR")
    await clear_status(env)
    after = scenario(32, 16, 1, seed=999, tag=0xAFF, hypothesis=33, doppler_bins=-1.0)
    await bench.run_job(after, name="after TREADY release")
    bench.finish()


# =============================================================================
# Reset while the FFT drains
# =============================================================================
@cocotb.test()
async def reset_while_fft_drains(dut):
    """Reset with an L = 32 job draining and the next job running.

    In the first cycle after the internal reset ends an APB write completes
    with no wait state and a sample is taken and counted, while a sample in
    the last cycle of the internal reset is not. The lost jobs report nothing,
    and a job after the reset is DONE and bit-exact with sequence number 0.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    first = scenario(32, 32, 1, seed=1001, tag=0xB01, hypothesis=44)
    running = scenario(32, 16, 2, seed=1002, tag=0xB02, hypothesis=45)
    await bench.ensure_slot(0, first.slot_config)
    await env.write_ok(regs.IRQ_ENABLE, 0xF)
    await env.submit_ok(first.job)
    await env.submit_ok(running.job)
    await env.cycles(PRELOAD_WAIT_CYCLES)
    samples_i, samples_q = stream(first, running)
    env.load_samples(samples_i, samples_q)
    await env.play()
    await wait_samples_started(env)
    reset_cycle = env.sample_accept_cycle(0) + SAMPLE_PERIOD * (first.job.samples + 150) + 7
    await wait_cycle(env, reset_cycle)
    board.expect(env.beats_taken() == env.beats_read, "report before the reset")
    dut.player_enable.value = 0
    dut.rst_n.value = 0
    await env.cycles(6)

    # Release in cycle R: the internal reset ends at the edge closing R + 1
    env.load_samples(np.array([1, 2, 3]), np.array([0, 0, 0]), gaps=[1])
    await env.cycles(2)
    await FallingEdge(env.clk)
    release = env.cycle()
    dut.rst_n.value = 1
    dut.player_enable.value = 1
    error = await write_at(env, release + 2, regs.IRQ_ENABLE, 0x6)
    board.expect(not error, "APB write in the first cycle after reset refused")
    await env.wait_played()
    takes = [env.sample_accept_cycle(index) for index in range(3)]
    board.expect(takes == [release + 1, release + 2, release + 3],
                 f"samples taken in cycles {takes}, release in {release}")
    value = await env.read_ok(regs.IRQ_ENABLE)
    board.expect(value == 0x6, f"IRQ_ENABLE 0x{value:x} after the write in the first cycle")
    count = await env.sample_count()
    board.expect(count == 2, f"SAMPLE_COUNT {count}, expected 2 (first cycle on)")
    state = await queue_state(env)
    board.expect(state == (0, 0, 0), f"QUEUE_STATUS fields {state} after reset")
    status = await status_bits(env)
    board.expect(status == 0, f"STATUS 0x{status:x} after reset")
    dut.samples_sent.value = count

    await env.cycles(30000)
    board.expect(env.beats_taken() == env.beats_read,
                 f"{env.beats_taken() - env.beats_read} beats after the reset")
    await env.write_ok(regs.IRQ_ENABLE, 0)
    bench.slots = {}
    bench.sequence = 0
    await env.drop_checks()
    after = scenario(32, 16, 1, seed=1003, tag=0xB03, hypothesis=46, doppler_bins=1.0)
    await bench.run_job(after, name="after reset while draining")
    bench.finish()
