# =============================================================================
# test_im_reset.py : reset in mid-stream and the first cycle after it
# =============================================================================

import random

import cocotb

import bba_im_flow as flow
import bba_im_regs as regs
from bba_im_env import ImEnv

SWEEP = flow.SWEEP


def settings(rng: random.Random):
    stage = rng.randrange(regs.STAGE_COUNT)
    return [(regs.notch_ctrl(stage), flow.random_stage(rng)),
            (regs.notch_zero(stage), flow.random_zero(rng)),
            (regs.BLANK_CTRL, regs.blank_ctrl(enable=1, floor_shift=rng.randint(4, 8))),
            (regs.AGC_CTRL, regs.agc_ctrl(auto=1, window=6, step=rng.randint(2, 6))),
            (regs.MON_CTRL, 10)]


async def reset_in_stream(env: ImEnv, rng: random.Random, low_cycles: int, seed: int):
    """A stream with a reset in its middle whose R0 is the cycle of an arrival.
    Returns both R0, the arrivals before the reset and from R0 on, and the
    number of arrivals in the reset."""
    r0 = env.r0
    flow.commit(env, settings(rng), cycle=env.cycle() + 4)
    env.write(regs.IRQ_ENABLE, regs.IRQ_ALL)
    await env.settle()

    # Bunched pairs keep the FIFO busy when the reset comes
    first = env.cycle() + 20 + rng.randrange(SWEEP)
    cycles = []
    for index in range(700):
        cycles.append(first + SWEEP * index)
        if index % 7 == 3:
            cycles.append(first + SWEEP * index + 1 + rng.randrange(5))
    values = flow.tone(len(cycles), 700, rng.uniform(-0.2, 0.2), 250, seed=seed)
    env.play([(cycle, i, q) for cycle, (i, q) in zip(cycles, values)])

    # Reads during the stream, then the reset while samples are inside
    for index in range(4):
        flow.read_all(env, [regs.STATUS, regs.IRQ_STATUS, regs.SAMPLE_COUNT],
                      cycle=first + 1500 * index + 7)
    target = cycles[300 + rng.randrange(40)]
    assert_cycle = target - low_cycles - 2
    await env.settle()
    new_r0 = env.reset(assert_cycle, low_cycles=low_cycles)
    env.board.expect(new_r0 == target, f"R0 {new_r0}, planned {target}")
    env.log.info(f"reset from cycle {assert_cycle}, {low_cycles} cycles low, R0 {new_r0}")
    before = [cycle for cycle in cycles if cycle < assert_cycle]
    after = [cycle for cycle in cycles if cycle >= new_r0]
    inside = len(cycles) - len(before) - len(after)
    return r0, before, new_r0, after, inside


@cocotb.test()
async def reset_mid_stream(dut):
    """Reset alone in mid-stream: samples inside are lost, outputs stop at
    the reset, and the stream after it starts from a block in reset state.
    A write and an input sample in cycle R0 are both taken."""
    env = ImEnv(dut)
    await env.start()
    rng = random.Random(151)
    low = rng.randint(1, 12)
    r0, before, new_r0, after, inside = await reset_in_stream(env, rng, low, seed=152)

    # A sample and a write in R0, then every register read back
    write = env.write(regs.BLANK_POST, 77, cycle=new_r0, expect_error=False)
    count = env.read(regs.SAMPLE_COUNT, cycle=new_r0 + 2)
    for address in regs.MAPPED:
        expect = regs.RESET[address] if address not in (regs.BLANK_POST, regs.SAMPLE_COUNT) \
            else None
        env.read(address, expect_data=expect)
    await env.drain()
    env.check()
    env.board.expect(write.done_cycle == new_r0, f"write in R0 completed in cycle "
                     f"{write.done_cycle}")
    env.board.expect(count.read_data == len([cycle for cycle in after if cycle < new_r0 + 2]),
                     f"SAMPLE_COUNT {count.read_data} two cycles after R0")
    env.board.expect(after and after[0] == new_r0, "no arrival in R0")
    flow.check_latency(env, after, "after reset")
    env.finish()


@cocotb.test()
async def reset_long_with_pending_transfer(dut):
    """A reset held for hundreds of cycles while the master holds a transfer
    and samples arrive: pready_o stays low, the transfer completes in R0,
    no sample of the reset is counted, and irq_o is low throughout."""
    env = ImEnv(dut)
    await env.start()
    rng = random.Random(161)
    low = rng.randint(200, 400)
    r0, before, new_r0, after, inside = await reset_in_stream(env, rng, low, seed=162)
    env.board.expect(inside > 5, f"{inside} arrivals in the reset")

    # A read set up inside the reset waits for R0
    pending = env.read(regs.SAMPLE_COUNT, cycle=new_r0 - 50, expect_data=0)
    env.read(regs.IRQ_STATUS, expect_data=0)
    env.read(regs.SAMPLE_COUNT)
    await env.drain()
    env.check()
    env.board.expect(pending.done_cycle == new_r0, f"transfer held in reset completed in "
                     f"cycle {pending.done_cycle}, R0 is {new_r0}")
    flow.check_latency(env, after, "after long reset")
    env.finish()


@cocotb.test()
async def back_to_back_resets(dut):
    """Two resets in a row, the second a cycle after R0 of the first, then
    reads from R0 of the second that find the block at reset."""
    env = ImEnv(dut)
    await env.start()
    rng = random.Random(171)
    r0, before, first_r0, after, inside = await reset_in_stream(env, rng, 1, seed=172)
    await env.wait_until(first_r0 - 1)
    second_r0 = env.reset(first_r0 + 1, low_cycles=rng.randint(1, 3))
    taken = sum(1 for cycle, _, _ in env.epoch.arrivals if cycle < second_r0 + 2)
    env.read(regs.ID, cycle=second_r0, expect_data=regs.ID_VALUE)
    env.read(regs.SAMPLE_COUNT, cycle=second_r0 + 2, expect_data=taken)
    env.read(regs.STATUS, expect_data=0)
    await env.drain()
    env.check()
    env.finish()


@cocotb.test()
async def random_resets(dut):
    """Five resets of random length at random times in random traffic with
    random settings and reads, each followed by a read and a sample in R0."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(181)
    addresses = [address for address in regs.MAPPED if address != regs.COMMIT]
    for number in range(5):
        at = r0 + 4
        for address, value in flow.random_settings(rng):
            env.write(address, value, cycle=at)
            at += 2
        env.write(regs.COMMIT, regs.COMMIT_GO, cycle=at, expect_error=False)
        env.write(regs.IRQ_ENABLE, rng.getrandbits(9), cycle=at + 2)
        cycles = flow.random_cycles(rng, r0 + 4, rng.randint(300, 700))

        # The reset falls in the stream, and a sample arrives in its R0
        low = rng.choice([1, 2, rng.randint(3, 40)])
        assert_cycle = cycles[-1] - rng.randrange(600)
        next_r0 = assert_cycle + low + 2
        played = [cycle for cycle in cycles if cycle < next_r0] + [next_r0]
        env.play([(cycle, i, q) for cycle, (i, q) in
                  zip(played, flow.random_values(rng, len(played), 190 + number))])
        at += 4
        while at < assert_cycle - 100:
            env.read(rng.choice(addresses), cycle=at)
            at += 2 + rng.randrange(300)
        await env.settle()
        r0 = env.reset(assert_cycle, low_cycles=low)
        inside = len([cycle for cycle in played if assert_cycle <= cycle < r0])
        env.log.info(f"reset {number} in cycle {assert_cycle}, {low} cycles low, R0 {r0}, "
                     f"{inside} arrivals inside")
        env.read(regs.SAMPLE_COUNT, cycle=r0)
        env.read(regs.SAMPLE_COUNT, cycle=r0 + 2)
        await env.wait_until(r0)

    await env.drain()
    env.check()
    env.finish()


@cocotb.test()
async def reset_meets_transfer_and_arrival(dut):
    """A write and an arrival just before the reset are taken and then
    cleared by it, a write whose access phase meets the reset is held to
    R0 and takes effect, and an arrival in the first cycle of the reset is
    not counted."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(191)
    first = r0 + 10
    cycles = [first + SWEEP * index for index in range(100)]
    assert_cycle = cycles[-1] + 2 + rng.randrange(SWEEP)
    cycles += [assert_cycle - 1, assert_cycle]
    env.play([(cycle, i, q) for cycle, (i, q) in zip(cycles, flow.noise(len(cycles), 300, 192))])

    env.write(regs.BLANK_POST, 11, cycle=assert_cycle - 2, expect_error=False)
    held = env.write(regs.BLANK_THRESHOLD, 0x0999, cycle=assert_cycle, expect_error=False)
    await env.wait_until(assert_cycle - 20)
    low = rng.randint(1, 6)
    new_r0 = env.reset(assert_cycle, low_cycles=low)
    env.read(regs.BLANK_THRESHOLD, cycle=new_r0 + 2, expect_data=0x0999)
    env.read(regs.BLANK_POST, expect_data=regs.RESET[regs.BLANK_POST])
    env.read(regs.SAMPLE_COUNT, expect_data=0)
    await env.drain()
    env.check()
    env.board.expect(held.done_cycle == new_r0, f"write held in reset completed in cycle "
                     f"{held.done_cycle}, R0 is {new_r0}")
    env.board.expect(len(env.epochs[0].arrivals) == 101, f"{len(env.epochs[0].arrivals)} "
                     f"arrivals before the reset")
    env.board.expect(len(env.epochs[0].outputs) < 101, "every arrival before the reset left "
                     "the block, none was inside")
    env.finish()
