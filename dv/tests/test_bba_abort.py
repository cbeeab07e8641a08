# =============================================================================
# test_bba_abort.py : abort by tag and abort all
# =============================================================================

import cocotb
import numpy as np
from model import bba_model

import bba_regs as regs
from bba_flow import Bench, signal_scenario

FAR_AHEAD = 1 << 30


def aborted_beats(bench, report, tag: int, start: int):
    return bba_model.report_beats(None, tag, bba_model.STATUS_ABORTED, start, report["sequence"],
                                  bench.options.neighborhood)


async def queue_state(env):
    value = await env.read_ok(regs.QUEUE_STATUS)
    return value & 0xF, (value >> 8) & 1, (value >> 16) & 0x1F


@cocotb.test()
async def abort_queued_jobs(dut):
    """Queued jobs aborted by tag and by abort-all report ABORTED with their timestamps."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    scenario = signal_scenario(255, 32, 16, 1, seed=91, tag=0x11)
    await bench.ensure_slot(0, scenario.slot_config)
    count = await env.sample_count()
    jobs = [bba_model.Job(m=32, l=16, k=1, tag=0x11 + index, immediate=False,
                          start=count + FAR_AHEAD + index) for index in range(3)]
    for job in jobs:
        await env.submit_ok(job)
    await env.cycles(400)

    # Second job by tag, then the head job, then the rest by abort-all
    await env.write_ok(regs.ABORT, jobs[1].tag)
    await env.cycles(50)
    queued, _, _ = await queue_state(env)
    board.expect(queued == 2, f"{queued} jobs queued after aborting one of three")
    await env.write_ok(regs.ABORT, jobs[0].tag)
    await env.cycles(50)
    await env.write_ok(regs.ABORT, regs.ABORT_ALL)
    reports = await bench.take_reports(3, timeout=20000)
    for report, job in zip(reports, jobs):
        board.check_report(report["beats"], aborted_beats(bench, report, job.tag, job.start),
                           f"aborted 0x{job.tag:x}")
    queued, running, records = await queue_state(env)
    board.expect((queued, running, records) == (0, 0, 0),
                 f"queue {queued}, running {running}, records {records} after the aborts")
    status = await env.read_ok(regs.STATUS)
    board.expect(status & 3 == 3, f"STATUS 0x{status:x} after ABORTED reports")
    board.expect(not status & regs.STATUS_ABORT_MISSED, "ABORT_MISSED set by aborts that hit")

    # A tag that matches nothing
    await env.write_ok(regs.STATUS, 0xF)
    await env.write_ok(regs.ABORT, 0x7777)
    await env.cycles(20)
    status = await env.read_ok(regs.STATUS)
    board.expect(status & regs.STATUS_ABORT_MISSED, f"STATUS 0x{status:x} without ABORT_MISSED")
    await env.write_ok(regs.STATUS, regs.STATUS_ABORT_MISSED)
    status = await env.read_ok(regs.STATUS)
    board.expect(not status & regs.STATUS_ABORT_MISSED, "ABORT_MISSED not cleared")

    await bench.run_job(scenario, name="after aborts")
    bench.finish()


@cocotb.test()
async def abort_running_while_fft_drains(dut):
    """The running job aborted in its second segment, with the first buffer in the FFT."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    scenario = signal_scenario(255, 32, 16, 3, seed=92, hypothesis=70, tag=0x21)
    await bench.ensure_slot(0, scenario.slot_config)
    await env.submit_ok(scenario.job)
    await env.cycles(400)
    env.load_samples(scenario.samples_i, scenario.samples_q)
    base = await env.play()
    await env.cycles(24 * 600)
    await env.write_ok(regs.ABORT, scenario.job.tag)
    reports = await bench.take_reports(1, timeout=40000)
    env.dut.player_enable.value = 0
    board.check_report(reports[0]["beats"], aborted_beats(bench, reports[0], 0x21, base),
                       "aborted running job")
    await env.cycles(20000)
    board.expect(env.beats_taken() == env.beats_read, "beats after the ABORTED report")
    queued, running, records = await queue_state(env)
    board.expect((queued, running, records) == (0, 0, 0),
                 f"queue {queued}, running {running}, records {records} after the abort")

    after = signal_scenario(255, 32, 16, 2, seed=93, hypothesis=71, tag=0x22, code_seed=92)
    await bench.run_job(after, name="after abort")
    bench.finish()


@cocotb.test()
async def abort_all_running_and_queued(dut):
    """Abort-all ends the running job and two queued jobs, each with its own report."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    scenarios = [signal_scenario(255, 32, 16, 2, seed=94 + index, hypothesis=90, tag=0x31 + index,
                                 code_seed=94) for index in range(3)]
    await bench.ensure_slot(0, scenarios[0].slot_config)
    for scenario in scenarios:
        await env.submit_ok(scenario.job)
    await env.cycles(400)
    samples_i = np.concatenate([s.samples_i for s in scenarios])
    samples_q = np.concatenate([s.samples_q for s in scenarios])
    env.load_samples(samples_i, samples_q)
    base = await env.play()
    await env.cycles(24 * 300)
    await env.write_ok(regs.ABORT, regs.ABORT_ALL)
    reports = await bench.take_reports(3, timeout=40000)
    env.dut.player_enable.value = 0
    starts = [base, 0, 0]
    for report, scenario, start in zip(reports, scenarios, starts):
        board.check_report(report["beats"], aborted_beats(bench, report, scenario.job.tag, start),
                           f"abort-all 0x{scenario.job.tag:x}")
    queued, running, records = await queue_state(env)
    board.expect((queued, running, records) == (0, 0, 0),
                 f"queue {queued}, running {running}, records {records} after abort-all")

    after = signal_scenario(255, 32, 16, 1, seed=97, hypothesis=91, tag=0x3F, code_seed=94)
    await bench.run_job(after, name="after abort-all")
    bench.finish()
