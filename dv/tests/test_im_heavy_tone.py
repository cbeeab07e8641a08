# =============================================================================
# test_im_heavy_tone.py : one- and two-tone targets repeated on the design
# =============================================================================

import cocotb

import bba_im_stimulus as st
import bba_im_targets as tt
from bba_im_env import ImEnv

# The losses need whole milliseconds after the engagement, so they are
# measured at the heavy size only, against paired runs on the model.
SIZES = {
    #                default   heavy
    "samples":     (8192,     16 * st.SAMPLES_PER_MS),
}

TONE_HZ = 4.25e6
PAIR_HZ = (-2.5e6, 1.25e6)


async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


@cocotb.test()
async def one_tone(dut):
    """A tone 40 dB above the noise, stage 0 in AUTO from z = 0."""
    env = await start(dut)
    count = st.size(SIZES, "samples")
    case = tt.tone_case(TONE_HZ, count, seed=4)
    trace, values = await tt.run_design(env, case)
    auto = tt.tone_measure(case, trace, values)
    clean = off = None
    blocks = (tt.block_range(count)[1] - tt.MEASURE_FROM) // st.SAMPLES_PER_MS
    if blocks:
        clean = tt.model_run(tt.tone_case, (TONE_HZ, count, 4, st.MODE_AUTO, ("tones",)), tt.tone_measure)
        off = tt.model_run(tt.tone_case, (TONE_HZ, count, 4, st.MODE_OFF), tt.tone_measure)
    tt.report(env, tt.tone_figures(TONE_HZ, auto, clean, off, blocks))
    env.board.fail_if_any()


@cocotb.test()
async def two_tones(dut):
    """Two tones 35 dB above the noise and 3.75 MHz apart, stages 0 and 1 in AUTO."""
    env = await start(dut)
    count = st.size(SIZES, "samples")
    case = tt.tones_case(PAIR_HZ, count, seed=6)
    trace, values = await tt.run_design(env, case)
    run = tt.tones_measure(case, trace, values)
    clean = None
    if tt.block_range(count)[1] > tt.MEASURE_FROM:
        clean = tt.model_run(tt.tones_case, (PAIR_HZ, count, 6, ("tones",)), tt.tones_measure)
    tt.report(env, tt.tones_figures(PAIR_HZ, run, clean))
    env.board.fail_if_any()
