# =============================================================================
# test_bba_jobs.py : single jobs checked bit for bit
# =============================================================================

import cocotb
import numpy as np
from model import bba_model

from bba_flow import Bench, signal_scenario

# Input jitter that bunches four samples and keeps the mean rate
BUNCHED_GAPS = [1, 1, 1, 93]


async def single_job(dut, name, gaps=None, tail=0, **scenario_args):
    bench = Bench(dut)
    await bench.start()
    scenario = signal_scenario(**scenario_args)
    _, fields, _ = await bench.run_job(scenario, gaps=gaps, tail=tail, name=name)
    bench.board.expect(fields["peak_hyp"] == scenario_args.get("hypothesis", 100),
                       f"{name}: peak at hypothesis {fields['peak_hyp']}")
    bench.board.expect(bool(fields["detect"]), f"{name}: signal not detected")
    bench.finish()


@cocotb.test()
async def job_l16_k1(dut):
    """L = 16, K = 1, M = 32, 255-chip code."""
    await single_job(dut, "L16 K1", code_length=255, m=32, l=16, k=1, seed=11, hypothesis=100,
                     doppler_bins=2.2, amplitude=1.5, noise=1.2)


@cocotb.test()
async def job_l32_k1(dut):
    """L = 32, K = 1, M = 48, 511-chip code, the last sample behind a full input FIFO."""
    await single_job(dut, "L32 K1", gaps=BUNCHED_GAPS, code_length=511, m=48, l=32, k=1, seed=12,
                     hypothesis=250, doppler_bins=-5.3, amplitude=1.0, noise=1.5)


@cocotb.test()
async def job_l16_k3_jitter(dut):
    """L = 16, K = 3 with ping-pong buffers, bunched input samples."""
    await single_job(dut, "L16 K3", gaps=BUNCHED_GAPS, code_length=383, m=40, l=16, k=3,
                     seed=13, hypothesis=17, doppler_bins=1.4, amplitude=1.0, noise=1.5)


@cocotb.test()
async def job_l32_k3(dut):
    """L = 32, K = 3, M = 32, 300-chip code, trailing samples after the dwell."""
    await single_job(dut, "L32 K3", tail=48, code_length=300, m=32, l=32, k=3, seed=14,
                     hypothesis=333, doppler_bins=-11.7, amplitude=0.8, noise=1.5)


@cocotb.test()
async def job_timed_start(dut):
    """A timed job starts on the sample whose index equals its timestamp."""
    bench = Bench(dut)
    await bench.start()
    env = bench.env
    lead = 37
    scenario = signal_scenario(code_length=201, m=32, l=16, k=1, seed=15, hypothesis=5,
                               doppler_bins=0.0, amplitude=1.5, noise=1.0)
    await bench.load_slot(0, scenario.slot_config)
    count = await env.sample_count()
    job = scenario.job
    job.immediate = False
    job.start = count + lead
    await env.submit_ok(job)
    await env.cycles(400)

    # Filler ahead of the timestamp, then the job's own samples
    samples_i = np.concatenate([np.full(lead, 3), scenario.samples_i])
    samples_q = np.concatenate([np.full(lead, -2), scenario.samples_q])
    env.load_samples(samples_i, samples_q)
    base = await env.play()
    bench.board.expect(base == count, f"player base {base}, sample counter {count}")
    result = bba_model.run_job(scenario.samples_i, scenario.samples_q, scenario.slot_config, job,
                               bench.options)
    reports = await bench.take_reports(1, timeout=job.samples * 40 + 40000)
    await env.wait_played()
    fields = reports[0]["fields"]
    bench.board.expect(fields["start"] == job.start,
                       f"START {fields['start']}, timestamp {job.start}")
    bench.check_result(reports[0], result, job.start, "timed")
    bench.board.check_power(await env.power_entries(), result)
    bench.board.check_final(await env.final_entries(), result)
    latency = reports[0]["cycles"][-1] - env.sample_accept_cycle(lead + job.samples - 1)
    bench.board.check_latency(latency, name="timed")
    bench.finish()
