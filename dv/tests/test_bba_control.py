# =============================================================================
# test_bba_control.py : start rule, reset under traffic and input overflow
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge
from model import bba_model

import bba_regs as regs
from bba_flow import Bench, signal_scenario


@cocotb.test()
async def timestamp_inside_previous_dwell(dut):
    """A job timed inside the running dwell is LATE, and a job timed for the sample after runs."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    first = signal_scenario(255, 32, 16, 1, seed=81, hypothesis=40, doppler_bins=2.0, tag=0xD1,
                            code_seed=80)
    third = signal_scenario(255, 32, 16, 1, seed=82, hypothesis=41, doppler_bins=-3.0, tag=0xD3,
                            code_seed=80)
    await bench.ensure_slot(0, first.slot_config)
    count = await env.sample_count()
    late = bba_model.Job(m=32, l=16, k=1, tag=0xD2, immediate=False, start=count + 300)
    third.job.immediate = False
    third.job.start = count + first.job.samples
    for job in (first.job, late, third.job):
        await env.submit_ok(job)
    await env.cycles(400)

    samples_i = np.concatenate([first.samples_i, third.samples_i])
    samples_q = np.concatenate([first.samples_q, third.samples_q])
    env.load_samples(samples_i, samples_q)
    base = await env.play()
    board.expect(base == count, f"player base {base}, SAMPLE_COUNT {count}")
    reports = await bench.take_reports(3, timeout=len(samples_i) * 40 + 40000)
    await env.wait_played()

    tags = [report["fields"]["tag"] for report in reports]
    board.expect(tags == [0xD1, 0xD2, 0xD3], f"report order {[hex(tag) for tag in tags]}")
    results = [bba_model.run_job(s.samples_i, s.samples_q, s.slot_config, s.job, bench.options)
               for s in (first, third)]
    bench.check_result(reports[0], results[0], base, "first")
    board.check_report(reports[1]["beats"], bba_model.report_beats(
        None, late.tag, bba_model.STATUS_LATE, late.start, reports[1]["sequence"],
        bench.options.neighborhood), "timed inside the dwell")
    bench.check_result(reports[2], results[1], base + first.job.samples, "third")
    bench.finish()


@cocotb.test()
async def reset_in_mid_job(dut):
    """Reset while a K = 2 job runs: no report, then access and samples right after reset."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    scenario = signal_scenario(300, 32, 32, 2, seed=83, hypothesis=10, doppler_bins=0.0,
                               tag=0xE1)
    await bench.ensure_slot(0, scenario.slot_config)
    await env.submit_ok(scenario.job)
    await env.cycles(400)
    env.load_samples(scenario.samples_i, scenario.samples_q)
    await env.play()

    # Reset during the second segment, with the first in the FFT
    await env.cycles(24 * 1100)
    beats_before = env.beats_taken() - env.beats_read
    dut.player_enable.value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await env.cycles(5)

    # Samples every cycle across the release; the sample counter must count
    # exactly those taken from the cycle after the internal reset ends
    burst = 12
    env.load_samples(np.arange(burst) % 8, np.zeros(burst, dtype=np.int64), gaps=[1])
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    sent_before = int(dut.samples_sent.value)
    dut.player_enable.value = 1
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    release = int(dut.cycle.value)

    # First APB access in the cycle after the internal reset ends, two edges after the release
    await RisingEdge(dut.clk)
    await RisingEdge(dut.clk)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.paddr.value = regs.ID
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    await FallingEdge(dut.clk)
    ready = int(dut.pready.value)
    data = int(dut.prdata.value)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    board.expect(ready == 1, "first APB access after reset took a wait state")
    board.expect(data >> 16 == 0xBBA0, f"first APB read after reset gave 0x{data:08x}")

    await env.wait_played()
    counted = 0
    for index in range(burst):
        if env.sample_accept_cycle(index) >= release + 2:
            counted += 1
    count = await env.sample_count()
    board.expect(count == counted, f"SAMPLE_COUNT {count} after the reset, {counted} samples taken "
                 f"from the cycle after the internal reset ended")
    board.expect(int(dut.samples_sent.value) - sent_before == burst, "burst not played whole")
    status = await env.read_ok(regs.QUEUE_STATUS)
    board.expect(status == 0, f"QUEUE_STATUS 0x{status:08x} after reset")

    # The harness counted the samples it sent during the internal reset too
    dut.samples_sent.value = counted

    # The lost job reports nothing
    env.beats_read = env.beats_taken()
    await env.cycles(30000)
    board.expect(env.beats_taken() == env.beats_read,
                 f"{env.beats_taken() - env.beats_read} beats after the reset")
    board.expect(beats_before == 0, "report before the reset")

    # Slots were cleared, so the job's slot is reloaded and a new job runs clean
    length = await env.read_ok(regs.slot_register(0, regs.SLOT_LENGTH))
    board.expect(length == 0, f"SLOT_LENGTH {length} after reset")
    bench.slots = {}
    bench.sequence = 0
    await env.drop_checks()
    after = signal_scenario(300, 32, 16, 1, seed=84, hypothesis=11, doppler_bins=1.0, tag=0xE2)
    await bench.run_job(after, name="after reset")
    bench.finish()


@cocotb.test()
async def input_overflow(dut):
    """Six samples in six cycles overflow the input FIFO: status set, count kept, next job clean."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    scenario = signal_scenario(255, 32, 16, 1, seed=85, hypothesis=50, tag=0xF1)
    await bench.ensure_slot(0, scenario.slot_config)
    await env.submit_ok(scenario.job)
    await env.cycles(400)
    gaps = [24] * 199 + [1, 1, 1, 1, 1, 139]
    played = scenario.job.samples + 8
    samples_i = np.concatenate([scenario.samples_i, np.zeros(8, dtype=np.int64)])
    samples_q = np.concatenate([scenario.samples_q, np.zeros(8, dtype=np.int64)])
    env.load_samples(samples_i, samples_q, gaps)
    base = await env.play()
    reports = await bench.take_reports(1, timeout=played * 40 + 40000)
    await env.wait_played()
    count = await env.sample_count()
    board.expect(count == base + played, f"SAMPLE_COUNT {count}, {base + played} samples sent")
    status = await env.read_ok(regs.STATUS)
    board.expect(status & regs.STATUS_INPUT_OVERFLOW, f"STATUS 0x{status:x} without INPUT_OVERFLOW")
    fields = reports[0]["fields"]
    board.expect(fields["tag"] == 0xF1 and fields["status"] in (bba_model.STATUS_DONE,
                                                                bba_model.STATUS_OVERRUN),
                 f"report of the overflowed job: tag 0x{fields['tag']:x} status {fields['status']}")
    await env.write_ok(regs.STATUS, regs.STATUS_INPUT_OVERFLOW)
    status = await env.read_ok(regs.STATUS)
    board.expect(not status & regs.STATUS_INPUT_OVERFLOW, "INPUT_OVERFLOW not cleared")

    after = signal_scenario(255, 32, 16, 1, seed=86, hypothesis=51, tag=0xF2, code_seed=85)
    await bench.run_job(after, name="after overflow")
    bench.finish()


@cocotb.test()
async def reset_in_mid_report(dut):
    """Reset while a report leaves: the fragment has no TLAST and the next report starts clean."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    scenario = signal_scenario(255, 32, 16, 1, seed=87, hypothesis=60, tag=0xF5)
    await bench.ensure_slot(0, scenario.slot_config)
    env.set_ready_pattern([1, 0, 0, 0, 0, 0, 0, 0])
    await env.submit_ok(scenario.job)
    await env.cycles(400)
    env.load_samples(scenario.samples_i, scenario.samples_q)
    await env.play()
    await env.wait_played()

    waited = 0
    while env.beats_taken() - env.beats_read < 3:
        await env.cycles(1)
        waited += 1
        if waited > 20000:
            break
    fragment_start = env.beats_read
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await env.cycles(3)
    taken = env.beats_taken() - fragment_start
    board.expect(3 <= taken < 10, f"{taken} beats taken before the reset")
    lasts = [int(dut.sink_last[(fragment_start + index) % 4096].value) for index in range(taken)]
    board.expect(not any(lasts), "the fragment cut by the reset carries TLAST")
    first = int(dut.sink_data[fragment_start % 4096].value)
    board.expect(first >> 48 == bba_model.REPORT_START_CODE, "fragment does not begin a report")

    env.set_ready_pattern(None)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await env.cycles(3)
    env.beats_read = env.beats_taken()
    bench.sequence = 0
    bench.slots = {}
    dut.samples_sent.value = 0
    after = signal_scenario(255, 32, 16, 1, seed=88, hypothesis=61, tag=0xF6, code_seed=87)
    await bench.run_job(after, name="after reset in mid-report")
    bench.finish()


@cocotb.test()
async def replica_access_during_job(dut):
    """Replica writes and reads of an idle slot while a job fetches chips from the same RAM."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    rng = np.random.default_rng(89)
    words = [int(word) for word in rng.integers(0, 1 << 32, size=64, dtype=np.uint64)]
    scenario = signal_scenario(511, 32, 16, 1, seed=89, hypothesis=200, doppler_bins=-1.0,
                               tag=0xF9)

    async def replica_traffic():
        await env.cycles(3000)
        for index, word in enumerate(words):
            await env.write_ok(regs.replica_address(3, index), word)
        for index, word in enumerate(words):
            value = await env.read_ok(regs.replica_address(3, index))
            board.expect(value == word, f"REPLICA[3][{index}] 0x{value:08x}, wrote 0x{word:08x}")

    traffic = cocotb.start_soon(replica_traffic())
    await bench.run_job(scenario, name="with replica traffic")
    await traffic
    bench.log.info(f"largest replica wait: {env.max_replica_waits} cycles")
    bench.finish()
