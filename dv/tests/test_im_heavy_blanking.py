# =============================================================================
# test_im_heavy_blanking.py : false-blanking and noise-step targets on the design
# =============================================================================

import math

import cocotb

import bba_im_stimulus as st
import bba_im_targets as tt
from bba_im_env import ImEnv

SIZES = {
    #                default   heavy
    "false":       (12288,    1 << 20),
    "step_before": (4096,     1 << 16),
    "step_after":  (8192,     1 << 17),
}
STEP = {
    False: tt.StepSettings(0x0600, 6, 8),
    True:  tt.StepSettings(0x0600, 8, 8),
}
FALSE_FACTOR = 0x0600
FALSE_SHIFT = 8


async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


@cocotb.test()
async def false_blanking(dut):
    """Noise alone at T = 6 and f = 8: the exceeding fraction against e^-T.
    Below about 2,500 expected exceedances the 20% bound is under four
    standard deviations, so the bound widens to four at the default size."""
    env = await start(dut)
    count = st.size(SIZES, "false")
    case = tt.false_case(FALSE_FACTOR, FALSE_SHIFT, count, seed=15)
    trace, _ = await tt.run_design(env, case)
    exceeded, checked = tt.false_measure(trace, 16 << FALSE_SHIFT)
    expected = math.exp(-FALSE_FACTOR / 256.0) * checked
    bound = max(tt.FALSE_BOUND, 4.0 / math.sqrt(expected))
    env.log.info(f"false blanking: bound {bound:.3f} for {expected:.0f} expected")
    tt.report(env, [tt.false_figure(FALSE_FACTOR, FALSE_SHIFT, exceeded, checked, bound)])
    env.board.fail_if_any()


@cocotb.test()
async def noise_step(dut):
    """A 20 dB noise step: the blanked fraction from the run limit plus 8 x 2^f
    samples after it against the same noise with no step."""
    env = await start(dut)
    config = STEP[st.heavy()]
    before, after = st.size(SIZES, "step_before"), st.size(SIZES, "step_after")
    case = tt.step_case(config, before, after, seed=17)
    trace, _ = await tt.run_design(env, case)
    stepped = tt.step_measure(before + config.deadline, trace)
    steady = tt.step_measure(before + config.deadline, tt.run_model(tt.step_case(config, before, after, 17, True)))
    tt.report(env, [tt.step_figure(config, stepped, steady)])
    env.board.fail_if_any()
