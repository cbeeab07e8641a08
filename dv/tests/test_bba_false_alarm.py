# =============================================================================
# test_bba_false_alarm.py : false-alarm rate on noise alone
# =============================================================================

import cocotb
from model import bba_stimulus

from bba_flow import Bench, noise_scenario

TARGET_PFA = 1e-2
RATE_TOLERANCE = 0.2


async def false_alarm_run(dut, m: int, l: int, k: int, jobs: int, seed: int):
    """Noise-only jobs in turn; the crossing fraction against the Rayleigh or chi-square rate."""
    bench = Bench(dut)
    await bench.start()
    crossings = 0
    cells = 0
    expected_rate = None
    for index in range(jobs):
        scenario = noise_scenario(255, m, l, k, seed=seed + index, pfa=TARGET_PFA,
                                  tag=0x100 + index)
        _, fields, _ = await bench.run_job(scenario, name=f"noise {index}")
        crossings += fields["crossings"]
        cells += 384 * l
        expected_rate = bba_stimulus.false_alarm_rate(scenario.job.threshold, k)
    rate = crossings / cells
    bench.log.info(f"false alarms: {crossings} of {cells} cells, rate {rate:.5f}, "
                   f"expected {expected_rate:.5f} (programmed {TARGET_PFA})")
    bench.board.expect(cells >= 10000, f"only {cells} cells")
    bench.board.expect(abs(rate / expected_rate - 1.0) <= RATE_TOLERANCE,
                       f"false-alarm rate {rate:.5f} is not within 20% of {expected_rate:.5f}")
    bench.finish()


@cocotb.test()
async def noise_k1(dut):
    """K = 1: cells close to exponential, three jobs of 12,288 cells."""
    await false_alarm_run(dut, m=32, l=32, k=1, jobs=3, seed=900)


@cocotb.test()
async def noise_k4(dut):
    """K = 4: chi-square with eight degrees of freedom, three jobs of 6,144 cells."""
    await false_alarm_run(dut, m=32, l=16, k=4, jobs=3, seed=950)
