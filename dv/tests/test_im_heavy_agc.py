# =============================================================================
# test_im_heavy_agc.py : AGC settling target repeated on the design
# =============================================================================

import cocotb

import bba_im_stimulus as st
import bba_im_targets as tt
from bba_im_env import ImEnv

# The default size shortens the AGC window to 2^6, which shortens the
# settling by 16, and the bound scales with it.
SIZES = {
    #                default   heavy
    "window":      (6,        10),
    "before":      (4096,     32768),
    "after":       (20480,    (1 << 18) + (1 << 16)),
}


async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


async def input_step(env: ImEnv, step_db: float):
    window = st.size(SIZES, "window")
    before, after = st.size(SIZES, "before"), st.size(SIZES, "after")
    case = tt.agc_case(before, after, step_db, seed=13, window=window)
    _, values = await tt.run_design(env, case)
    tt.report(env, [tt.agc_figure(step_db, before, after, window, values)])
    env.board.fail_if_any()


@cocotb.test()
async def agc_after_fall(dut):
    """The output level back within 0.5 dB of its steady level after a 20 dB fall."""
    await input_step(await start(dut), -tt.STEP_DB)


@cocotb.test()
async def agc_after_rise(dut):
    """The output level back within 0.5 dB of its steady level after a 20 dB rise."""
    await input_step(await start(dut), tt.STEP_DB)
