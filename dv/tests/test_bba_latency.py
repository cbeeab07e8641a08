# =============================================================================
# test_bba_latency.py : report latency at the corners of M, L and K
# =============================================================================

import cocotb

from bba_flow import PRELOAD_WAIT_CYCLES, Bench, signal_scenario
from bba_jobctl import check_done, play_long, record_latency


async def latency_job(dut, m: int, l: int, k: int, seed: int):
    """One immediate job, its report bit-exact and within the report bound."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    name = f"M {m} L {l} K {k}"
    scenario = signal_scenario(255, m, l, k, seed=seed, hypothesis=120 + k, doppler_bins=1.0,
                               amplitude=1.0, noise=1.5, tag=0x700 + seed)
    await bench.ensure_slot(0, scenario.slot_config)
    dut.capture_enable.value = 0
    await env.submit_ok(scenario.job)
    await env.cycles(PRELOAD_WAIT_CYCLES)
    base, last_cycle = await play_long(env, scenario.samples_i, scenario.samples_q)
    reports = await bench.take_reports(1, timeout=30000)
    fields = reports[0]["fields"]
    board.expect(fields["status"] == 0, f"{name}: status {fields['status']}, expected DONE")
    board.expect(fields["start"] == base, f"{name}: START {fields['start']}, first sample {base}")
    check_done(bench, reports[0], scenario, base, name)
    record_latency(bench, reports[0], last_cycle, name)
    bench.finish()


@cocotb.test()
async def latency_m32_l16_k1(dut):
    """M = 32, L = 16, K = 1."""
    await latency_job(dut, 32, 16, 1, seed=1)


@cocotb.test()
async def latency_m32_l32_k1(dut):
    """M = 32, L = 32, K = 1."""
    await latency_job(dut, 32, 32, 1, seed=2)


@cocotb.test()
async def latency_m511_l16_k1(dut):
    """M = 511, L = 16, K = 1."""
    await latency_job(dut, 511, 16, 1, seed=3)


@cocotb.test()
async def latency_m511_l32_k1(dut):
    """M = 511, L = 32, K = 1."""
    await latency_job(dut, 511, 32, 1, seed=4)


@cocotb.test()
async def latency_m32_l16_k64(dut):
    """M = 32, L = 16, K = 64."""
    await latency_job(dut, 32, 16, 64, seed=5)


@cocotb.test()
async def latency_m32_l32_k64(dut):
    """M = 32, L = 32, K = 64."""
    await latency_job(dut, 32, 32, 64, seed=6)


@cocotb.test()
async def latency_m511_l16_k64(dut):
    """M = 511, L = 16, K = 64, about 12.6 million cycles."""
    await latency_job(dut, 511, 16, 64, seed=7)


@cocotb.test()
async def latency_m511_l32_k64(dut):
    """M = 511, L = 32, K = 64, about 25.1 million cycles."""
    await latency_job(dut, 511, 32, 64, seed=8)
