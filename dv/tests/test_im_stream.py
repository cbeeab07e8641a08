# =============================================================================
# test_im_stream.py : stopped input, commits in the stop, every sweep slot
# =============================================================================

import random

import cocotb

import bba_im_flow as flow
import bba_im_regs as regs
from bba_im_env import ImEnv

SWEEP = flow.SWEEP
LOCKOUT = regs.LOCKOUT_CYCLES


def arrivals(cycles, values):
    return [(cycle, i, q) for cycle, (i, q) in zip(cycles, values)]


@cocotb.test()
async def input_stops(dut):
    """The input stops in mid-stream, once at the nominal rate and once with
    a FIFO backlog: every accepted sample leaves at its sweep plus 416 and
    nothing stays inside. Two commits during the stop, 576 cycles apart,
    are both accepted, and the samples after the stop use the second."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(51)
    flow.commit(env, [(regs.AGC_CTRL, regs.agc_ctrl(auto=0)),
                      (regs.GAIN, flow.manual_gain(rng))], cycle=r0 + 2)
    await env.settle()

    # First run, then a stop
    cycles = []
    start = env.cycle() + 20 + rng.randrange(SWEEP)
    cycles += [start + SWEEP * index for index in range(200)]
    stop = cycles[-1]

    # Commits in the stop, the second as soon as the lockout allows
    first_commit = stop + 40 + rng.randrange(SWEEP)
    second_commit = first_commit + LOCKOUT
    env.write(regs.GAIN, flow.manual_gain(rng), cycle=first_commit - 2)
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=first_commit, expect_error=False)
    env.read(regs.STATUS, cycle=first_commit + 2)
    env.write(regs.GAIN, flow.manual_gain(rng), cycle=second_commit - 6)
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=second_commit - 2, expect_error=True)
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=second_commit, expect_error=False)
    env.read(regs.STATUS, cycle=second_commit + 2)

    # Second run ends in a burst that leaves a backlog, then a stop
    resume = second_commit + 700 + rng.randrange(SWEEP)
    cycles += [resume + SWEEP * index for index in range(150)]
    burst = cycles[-1] + 1
    cycles += [burst + index for index in range(3)]

    # Third run after a long stop, with an arrival in every slot once
    restart = burst + 3000 + rng.randrange(SWEEP)
    cycles += [restart + 25 * index for index in range(48)]

    values = flow.noise(len(cycles), 450, seed=52)
    env.play(arrivals(cycles, values))

    # Outputs of the first run are all out before the second starts
    await env.wait_until(resume)
    env.check()
    env.board.expect(len(env.outputs) == 200, f"{len(env.outputs)} outputs before the "
                     f"input resumed, 200 samples were taken")
    env.board.expect(env.outputs and env.outputs[-1][0] == flow.sweep_after(r0, stop) +
                     flow.LATENCY, "last output of the first run not at its latency")

    await env.drain()
    env.check()
    flow.check_latency(env, cycles, "stops")
    env.finish()


@cocotb.test()
async def every_slot(dut):
    """Arrivals in every cycle of the sweep: 25-cycle spacing walks through
    all 24 slots, a few bunched pairs and jittered arrivals follow, with a
    notch stage and the blanker on at random settings."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(61)
    stage = rng.randrange(regs.STAGE_COUNT)
    writes = [(regs.notch_ctrl(stage), flow.random_stage(rng)),
              (regs.notch_zero(stage), flow.random_zero(rng)),
              (regs.BLANK_CTRL, regs.blank_ctrl(enable=1, floor_shift=rng.randint(4, 8),
                                                run_limit=8, pre=rng.randint(0, 15))),
              (regs.BLANK_POST, rng.randint(0, 40))]
    env.log.info(f"stage {stage}: " + ", ".join(f"{regs.name(a)} 0x{v:08x}" for a, v in writes))
    flow.commit(env, writes, cycle=r0 + 2)
    await env.settle()

    cycles = []
    cycle = env.cycle() + 10
    for index in range(24 * 8):
        cycles.append(cycle)
        cycle += 25
    for index in range(40):
        cycles += [cycle, cycle + 1 + rng.randrange(3)]
        cycle += 48 + rng.randrange(8)
    for index in range(400):
        cycles.append(cycle + rng.randrange(SWEEP))
        cycle += SWEEP
    cycles = sorted(set(cycles))
    slots = {(cycle - r0) % SWEEP for cycle in cycles}
    env.board.expect(len(slots) == SWEEP, f"arrivals in {len(slots)} slots only")

    values = flow.with_pulses(flow.noise(len(cycles), 300, seed=62), every=97, width=3,
                              amplitude=1800)
    env.play(arrivals(cycles, values))
    env.read(regs.SAMPLE_COUNT, cycle=cycles[100])
    env.read(regs.SAMPLE_COUNT, cycle=cycles[100] + 2)
    await env.drain()
    env.check()
    flow.check_latency(env, cycles, "every slot")
    env.finish()
