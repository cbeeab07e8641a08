# =============================================================================
# test_bba_stream.py : back-to-back jobs and result stream backpressure
# =============================================================================

import cocotb

from bba_flow import Bench, signal_scenario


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
