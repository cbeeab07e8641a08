# =============================================================================
# test_im_heavy_stream.py : stream target repeated on the design
# =============================================================================

import cocotb

import bba_im_stimulus as st
import bba_im_targets as tt
from bba_im_env import ImEnv

SIZES = {
    #                default   heavy
    "stream":      (4096,     65536),
}


async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


@cocotb.test()
async def bunched_stream(dut):
    """Bursts of four samples in consecutive cycles, one burst every four
    sweeps: one output per sample at the FIFO rule's cycle, none lost."""
    env = await start(dut)
    case = tt.stream_case(st.size(SIZES, "stream"), seed=2)
    trace, _ = await tt.run_design(env, case)
    cycles = [arrival[0] for arrival in case.arrivals]
    outputs = [cycle for cycle, _, _ in env.epoch.outputs]
    tt.report(env, [tt.stream_figure(cycles, outputs, trace.sweep, trace.lost)])
    env.board.fail_if_any()
