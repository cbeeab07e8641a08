# =============================================================================
# test_bba_stream.py : back-to-back jobs and result stream backpressure
# =============================================================================

import cocotb
import numpy as np

import bba_regs as regs
from bba_flow import Bench, signal_scenario
from bba_scoreboard import F_RECORD, P_CYCLE, split_by_record
from model import bba_model, bba_stimulus


@cocotb.test()
async def l32_then_l16_no_sample_lost(dut):
    """L = 32, then L = 16 at M = 32, 33 and 34, where a job may wait for the map."""
    bench = Bench(dut)
    await bench.start()
    scenarios = [signal_scenario(255, 32, 32, 1, seed=41, hypothesis=80, doppler_bins=4.0,
                                 tag=0xA0, code_seed=41)]
    for index, m in enumerate((32, 33, 34)):
        scenarios.append(signal_scenario(255, m, 16, 1, seed=42 + index, hypothesis=81 + index,
                                         doppler_bins=-2.0, tag=0xA1 + index, chip_offset=128,
                                         code_seed=41))
    await bench.run_chain(scenarios)
    bench.finish()


@cocotb.test()
async def l16_then_l32_other_slot_backpressure(dut):
    """L = 16 then L = 32 on another slot, with TREADY high one cycle in three."""
    bench = Bench(dut)
    await bench.start()
    scenarios = [
        signal_scenario(150, 37, 16, 2, seed=42, hypothesis=300, doppler_bins=1.0, tag=0xB1),
        signal_scenario(460, 33, 32, 1, seed=43, hypothesis=3, doppler_bins=-7.0, tag=0xB2,
                        slot=5),
    ]
    await bench.run_chain(scenarios, ready_pattern=[1, 0, 0], latency=False)
    bench.finish()


@cocotb.test()
async def ready_low_across_jobs(dut):
    """TREADY held low over eight jobs, then released: one report each, in order.

    Jobs that find no free buffer end OVERRUN with an empty report, and the
    job after the release runs normally.
    """
    bench = Bench(dut)
    await bench.start()
    scenarios = [signal_scenario(255, 32, 16, 1, seed=60 + index, hypothesis=20 + index,
                                 doppler_bins=1.0, tag=0xC0 + index, code_seed=60)
                 for index in range(8)]
    fields = await bench.run_chain(scenarios, ready_pattern=[0], latency=False,
                                   check_points=False, allow_overrun=True)
    statuses = [field["status"] for field in fields]
    bench.log.info(f"statuses with TREADY low: {statuses}")
    bench.board.expect(statuses[0] == 0, "first job not DONE")
    after = signal_scenario(255, 32, 16, 1, seed=70, hypothesis=30, doppler_bins=1.0, tag=0xCF,
                            code_seed=60)
    await bench.run_job(after, name="after release")
    bench.finish()


# =============================================================================
# Held stream over seven jobs
# =============================================================================
# (M, L, K, slot) of each job, in submission order
HELD_JOBS = ((48, 16, 1, 1), (32, 16, 2, 2), (32, 16, 1, 1), (64, 16, 1, 0), (64, 16, 2, 2),
             (48, 32, 1, 1), (64, 32, 1, 1))
HELD_CODE_LENGTHS = (1023, 144, 1023)
HELD_RELEASE_CYCLE = 300000
HELD_SAMPLE_CYCLES = HELD_RELEASE_CYCLE + 30000
HELD_DRAIN_TIMEOUT = 60000
HELD_SETTLE_CYCLES = 2000
CYCLES_PER_SAMPLE = 24
PRELOAD_BOUND_CYCLES = 256
START_SLACK_CYCLES = 16
QUEUE_RUNNING = 1 << 8
QUEUE_QUEUED = 0xF


def held_slot(code_length: int, seed: int) -> bba_model.SlotConfig:
    rng = np.random.default_rng([0xC0DE, code_length, seed])
    return bba_model.SlotConfig(code=rng.integers(0, 2, size=code_length, dtype=np.int64),
                                code_length=code_length)


def held_job(index: int, m: int, l: int, k: int, slot: int, code_length: int) -> bba_model.Job:
    chip, half, sec_pos, sec_index = bba_model.position_from_half_chips(
        977 * index + 301, code_length)
    return bba_model.Job(m=m, l=l, k=k, chip=chip, half=half, sec_pos=sec_pos,
                         sec_index=sec_index,
                         freq=bba_stimulus.freq_word(3100.0 * index - 9000.0),
                         code_rate=bba_stimulus.code_rate_word(),
                         threshold=bba_stimulus.threshold_word(1e-2, k), tag=0xD0 + index,
                         slot=slot)


@cocotb.test()
async def long_hold_seven_jobs(dut):
    """TREADY low from reset over seven back-to-back jobs, then high: seven DONE reports.

    In the default build both corner-turn buffers hold a finished L = 32
    segment at the release, so each needs a whole pass of the map before
    its report.
    """
    bench = Bench(dut)
    env, board = bench.env, bench.board
    env.set_ready_pattern([0])
    await bench.start()
    origin = env.cycle()

    # Noise from reset
    slots = [held_slot(length, 250 + slot) for slot, length in enumerate(HELD_CODE_LENGTHS)]
    noise_i, noise_q = bba_stimulus.make_samples(
        HELD_SAMPLE_CYCLES // CYCLES_PER_SAMPLE, slots[0].code, slots[0].code_length,
        amplitude=0.0, noise_sigma=1.5, seed=2500)
    env.load_samples(noise_i, noise_q)
    base = await env.play()

    # Slots and jobs
    for slot, config in enumerate(slots):
        await bench.load_slot(slot, config)
    jobs = [held_job(index, m, l, k, slot, HELD_CODE_LENGTHS[slot])
            for index, (m, l, k, slot) in enumerate(HELD_JOBS)]
    submit_cycles = []
    for job in jobs:
        await env.submit_ok(job)
        submit_cycles.append(env.cycle())
    bench.log.info(f"jobs submitted in cycles {submit_cycles[0] - origin} to "
                   f"{submit_cycles[-1] - origin} after reset")

    # Release after every job has stopped taking samples
    await env.cycles(origin + HELD_RELEASE_CYCLE - env.cycle())
    queue = await env.read_ok(regs.QUEUE_STATUS)
    board.expect(queue & (QUEUE_RUNNING | QUEUE_QUEUED) == 0, f"QUEUE_STATUS 0x{queue:08x} "
                 "before the release: a job is still queued or taking samples")
    release = env.cycle()
    env.set_ready_pattern(None)
    bench.log.info(f"TREADY high from cycle {release - origin} after reset")
    reports = await bench.take_reports(len(jobs), timeout=HELD_DRAIN_TIMEOUT)
    await env.wait_played()
    await bench.check_inputs(noise_i, noise_q, "held stream")

    # Reports against the model, in submission order
    first = reports[0]["fields"]["start"]
    offsets = np.concatenate([[0], np.cumsum([job.samples for job in jobs])])
    latest = submit_cycles[0] + PRELOAD_BOUND_CYCLES + START_SLACK_CYCLES
    board.expect(base < first < base + len(noise_i)
                 and env.sample_accept_cycle(first - base) > submit_cycles[0]
                 and env.sample_accept_cycle(first - base - 1) <= latest,
                 f"first job START {first} is not the first sample after its preload")
    results = []
    for index, (report, job) in enumerate(zip(reports, jobs)):
        name = f"held job {index}"
        fields = report["fields"]
        start = first + int(offsets[index])
        player = start - base
        board.expect(fields["status"] == bba_model.STATUS_DONE,
                     f"{name}: status {fields['status']}, expected DONE")
        board.expect(fields["tag"] == job.tag, f"{name}: tag 0x{fields['tag']:04x}")
        result = bba_model.run_job(noise_i[player:], noise_q[player:], slots[job.slot], job,
                                   bench.options)
        bench.check_result(report, result, start, name)
        results.append(result)
        bench.log.info(f"{name}: M {job.m} L {job.l} K {job.k} slot {job.slot}, first beat "
                       f"in cycle {report['cycles'][0] - origin} after reset")

    # Check points of every job
    power = split_by_record(await env.power_entries())
    final = split_by_record(await env.final_entries(), F_RECORD)
    board.expect(len(power) == len(jobs), f"power_check carried {len(power)} records")
    board.expect(len(final) == len(jobs), f"final_check carried {len(final)} records")
    for (_, rows), result in zip(power, results):
        board.check_power(rows, result)
    for (_, rows), result in zip(final, results):
        board.check_final(rows, result)

    # Both L = 32 segments waited in the corner-turn buffers
    last_sample = env.sample_accept_cycle(first - base + int(offsets[-1]) - 1)
    bench.log.info(f"first job START {first}, last job sample taken in cycle "
                   f"{last_sample - origin} after reset")
    board.expect(last_sample + HELD_SETTLE_CYCLES <= release,
                 f"last job sample in cycle {last_sample - origin}, too close to the release")
    # Only 10-beat reports hold both segments back. The result FIFO takes six
    # 5-beat reports, so the stripped build maps the first L = 32 job early.
    if bench.options.neighborhood and len(power) == len(jobs):
        for index in (5, 6):
            cycle = int(power[index][1][0, P_CYCLE])
            board.expect(cycle > release, f"held job {index}: first contribution in cycle "
                         f"{cycle - origin}, before the release")
    bench.finish()
