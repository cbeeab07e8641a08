# =============================================================================
# test_im_heavy_pulses.py : DME pulse target repeated on the design
# =============================================================================

import cocotb

import bba_im_stimulus as st
import bba_im_targets as tt
from bba_im_env import ImEnv

# The default size raises the pair rate and starts the pairs early, so that a
# short run meets several. The loss is measured at the heavy size only.
SIZES = {
    #                default   heavy
    "samples":     (16384,    16 * st.SAMPLES_PER_MS),
    "tone":        (8192,     16 * st.SAMPLES_PER_MS),
}
RATE_HZ = {False: 8000.0, True: tt.DME_RATE_HZ}
FIRST = {False: (8704, 2048), True: (tt.MEASURE_FROM, tt.MEASURE_FROM)}


async def start(dut) -> ImEnv:
    env = ImEnv(dut)
    await env.start()
    return env


async def dme_pairs(env: ImEnv, with_tone: bool):
    count = st.size(SIZES, "tone" if with_tone else "samples")
    rate, first = RATE_HZ[st.heavy()], FIRST[st.heavy()][with_tone]
    case = tt.dme_case(count, 19, with_tone, rate, first)
    trace, values = await tt.run_design(env, case)
    run = tt.dme_measure(case, trace, values)
    clean = None
    if st.heavy():
        clean = tt.model_run(tt.dme_case, (count, 19, with_tone, rate, first, ("pulses", "tones")), tt.dme_measure)
    tt.report(env, tt.dme_figures(with_tone, run, clean, tone_by=first))
    env.board.fail_if_any()


@cocotb.test()
async def dme_in_noise(dut):
    """DME pairs 40 dB above the noise: at least 99% of the pulse energy blanked."""
    await dme_pairs(await start(dut), False)


@cocotb.test()
async def dme_over_tone(dut):
    """The same over a tone held by stage 0, the blanker in absolute mode."""
    await dme_pairs(await start(dut), True)
