# =============================================================================
# test_bba_gl.py : one job on the synthesized netlist
# =============================================================================

import cocotb

from bba_env import BbaEnv
from bba_flow import Bench, signal_scenario
from bba_scoreboard import REPORT_BOUND_CYCLES

HYPOTHESIS = 200


class NetlistEnv(BbaEnv):
    """The environment with the input samples as its only capture file."""

    async def drop_checks(self):
        await self.flush_checks()
        self.inputs.read_new()


@cocotb.test()
async def netlist_job_l16_k1(dut):
    """L = 16, K = 1, M = 32, 311-chip code, checked at the result stream."""
    bench = Bench(dut)
    bench.env = NetlistEnv(dut)
    await bench.start()

    # Window from chip 300, so it wraps across the end of the code
    scenario = signal_scenario(code_length=311, m=32, l=16, k=1, seed=21, hypothesis=HYPOTHESIS,
                               doppler_bins=-3.4, amplitude=1.5, noise=1.2, chip_offset=200)
    _, fields, latency = await bench.run_job(scenario, name="netlist L16 K1", check_points=False)

    bench.board.expect(fields["peak_hyp"] == HYPOTHESIS,
                       f"peak at hypothesis {fields['peak_hyp']}, signal at {HYPOTHESIS}")
    bench.board.expect(bool(fields["detect"]), "signal not detected")
    dut._log.info(f"gl-test: report latency {latency} cycles, bound {REPORT_BOUND_CYCLES}")
    bench.finish()
