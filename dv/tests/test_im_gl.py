# =============================================================================
# test_im_gl.py : short random case on the synthesized netlist
# =============================================================================

import cocotb

import bba_im_stimulus as st
from bba_im_env import ImEnv
from test_im_random import random_case

# The random cases of the RTL run 7,000 samples, some 170,000 cycles, which
# the netlist build takes over 20 minutes to simulate. This seed and length
# still lose a sample to the FIFO, blank pulses, engage a stage, step the
# AGC, end a monitor window and raise irq_o.
SEED = 1019
SAMPLES = 1100


@cocotb.test()
async def netlist_random_case(dut):
    """Random settings, commits, APB traffic and arrival patterns, every
    output, read and irq_o change against the model."""
    env = ImEnv(dut)
    await env.start()
    case = random_case(SEED, SAMPLES)
    accesses = await st.run_case(env, case)

    records = env.model.records
    board = env.board
    board.expect(len(records) + env.model.lost == SAMPLES,
                 f"{len(records)} samples out and {env.model.lost} lost of {SAMPLES}")
    board.expect(all(record.output - record.sweep == st.LATENCY_CYCLES for record in records),
                 f"a latency other than {st.LATENCY_CYCLES} cycles")

    errors = sum(1 for access in accesses if access.error)
    engaged = sum(1 for record in records if any(record.engaged))
    env.log.info(f"gl-im-test: seed {SEED}, {len(records)} samples out, {env.model.lost} lost, "
                 f"{sum(record.blank for record in records)} blanked, {engaged} with a stage engaged, "
                 f"{len(accesses)} transfers with {errors} refused, "
                 f"{len(env.model.irq_changes)} irq changes, all as the model")
    board.fail_if_any()
