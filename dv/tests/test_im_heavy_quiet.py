# =============================================================================
# test_im_heavy_quiet.py : no-interference target repeated on the design
# =============================================================================

import cocotb

import bba_im_stimulus as st
import bba_im_targets as tt
from bba_im_env import ImEnv

# The SNR loss needs whole milliseconds after the first, so the default
# size holds the engagement alone.
SIZES = {
    #                default   heavy
    "samples":     (16384,    1 << 20),
}


@cocotb.test()
async def no_interference(dut):
    """Noise and signal with every function on and every stage in AUTO: no
    stage engages, and the loss against the unquantized input is at most 0.2 dB."""
    env = ImEnv(dut)
    await env.start()
    case = tt.quiet_case(st.size(SIZES, "samples"), seed=6)
    trace, values = await tt.run_design(env, case)
    tt.report(env, tt.quiet_figures([tt.quiet_measure(case, trace, values)]))
    env.board.fail_if_any()
