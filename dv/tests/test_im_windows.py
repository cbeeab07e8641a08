# =============================================================================
# test_im_windows.py : monitor windows, snapshots and the WINDOW handshake
# =============================================================================

import random

import cocotb

import bba_im_flow as flow
import bba_im_regs as regs
from bba_im_env import ImEnv

SWEEP = flow.SWEEP
WINDOW = 1 << 10

SNAPSHOT = [regs.MON_INDEX, regs.MISSED_COUNT, regs.IRQ_STATUS] + regs.MONITOR[1:]


def busy_settings(rng: random.Random):
    """Blanker, every notch stage and the AGC at random settings."""
    stages = rng.sample(range(regs.STAGE_COUNT), regs.STAGE_COUNT)
    writes = [(regs.BLANK_CTRL, regs.blank_ctrl(enable=1, floor_shift=rng.randint(4, 8),
                                                run_limit=rng.randint(8, 9),
                                                pre=rng.randint(0, 15))),
              (regs.BLANK_THRESHOLD, rng.randint(0x0600, 0x1800)),
              (regs.BLANK_POST, rng.randint(0, 20)),
              (regs.AGC_CTRL, regs.agc_ctrl(auto=1, window=rng.randint(6, 8),
                                            step=rng.randint(2, 6), level=rng.randint(2, 6)))]
    for stage, mode in zip(stages, (regs.MODE_ON, regs.MODE_AUTO) * 2):
        writes += [(regs.notch_ctrl(stage), flow.random_stage(rng, mode)),
                   (regs.notch_ratio(stage), regs.ratios(rng.randint(0x0180, 0x0800),
                                                         rng.randint(0x0100, 0x0180))),
                   (regs.notch_zero(stage), flow.random_zero(rng))]
    return writes


def busy_values(count: int, rng: random.Random, seed: int, long_pulse: int):
    """A tone with short pulses, which reach full scale, and one pulse long
    enough to suspend blanking, so that every sum and count moves."""
    values = flow.tone(count, rng.uniform(300, 900), rng.uniform(-0.3, 0.3), 200, seed=seed)
    values = flow.with_pulses(values, every=rng.randint(150, 300), width=rng.randint(2, 6),
                              amplitude=3000)
    values[long_pulse:long_pulse + 700] = flow.with_pulses(
        values[long_pulse:long_pulse + 700], every=700, width=700, amplitude=1500)
    return values


def with_losses(cycles, rng: random.Random, first: int, last: int):
    """Arrivals with one burst of six in consecutive cycles, of which some are lost."""
    position = rng.randrange(first, last)
    burst = [cycles[position] + 1 + index for index in range(6)]
    return sorted(cycles + burst)


def check_sums_move(env: ImEnv, accesses):
    """Every monitor sum and count read nonzero at least once."""
    seen = {}
    for access in accesses:
        if access.read_data:
            seen[access.address] = True
    for address in regs.MONITOR:
        if address in (regs.MON_IN_POWER_HI, regs.MON_RQ_POWER_HI):
            continue
        env.board.expect(seen.get(address, False), f"{regs.name(address)} read zero in every "
                         f"snapshot, the stimulus does not reach it")


def read_snapshot(env: ImEnv, cycle: int):
    return flow.read_all(env, SNAPSHOT, cycle=cycle)


@cocotb.test()
async def published_and_missed(dut):
    """Window 0 is published, window 1 is missed because WINDOW stays set,
    WINDOW cleared one cycle before window 2 ends lets it be published, and
    every MON_ register, MON_INDEX and MISSED_COUNT is read after each."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(131)
    writes = busy_settings(rng) + [(regs.MON_CTRL, 10)]
    env.log.info(", ".join(f"{regs.name(a)} 0x{v:08x}" for a, v in writes))
    flow.commit(env, writes, cycle=r0 + 2)
    env.write(regs.IRQ_ENABLE, regs.IRQ_WINDOW | regs.IRQ_MISSED)
    await env.settle()

    count = 3 * WINDOW + 60
    first = env.cycle() + 20 + rng.randrange(SWEEP)
    cycles = [first + SWEEP * index + rng.randrange(3) for index in range(count)]
    cycles = with_losses(cycles, rng, 100, WINDOW - 100)
    values = busy_values(len(cycles), rng, 132, long_pulse=WINDOW // 4)
    env.play([(cycle, i, q) for cycle, (i, q) in zip(cycles, values)])
    outputs = flow.output_cycles(r0, cycles)
    ends = [outputs[WINDOW * (index + 1) - 1] for index in range(3)]
    env.log.info(f"windows end in cycles {ends}")

    # Snapshot reads before and after each window end
    reads = []
    for index, end in enumerate(ends):
        reads += read_snapshot(env, end - 200)
        if index == 2:
            env.write(regs.IRQ_STATUS, regs.IRQ_WINDOW, cycle=end - 1)
        reads += read_snapshot(env, end + 2)

    await env.drain()
    read_snapshot(env, None)
    await env.settle()
    env.check()
    windows = env.model.windows
    published = [window["published"] for window in windows]
    env.board.expect(published[:3] == [True, False, True], f"model windows published "
                     f"{published}, expected published, missed, published")
    model_ends = [window["cycle"] + r0 for window in windows[:3]]
    env.board.expect(model_ends == ends, f"model window ends {model_ends}")
    check_sums_move(env, reads)
    env.finish()


@cocotb.test()
async def clear_in_publishing_cycle(dut):
    """A W1C of WINDOW in the cycle that would publish discards that window;
    a commit that shortens MON_CTRL.WINDOW below the count ends the window at
    the next sample."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(141)
    writes = busy_settings(rng) + [(regs.MON_CTRL, 11)]
    flow.commit(env, writes, cycle=r0 + 2)
    env.write(regs.IRQ_ENABLE, rng.getrandbits(9))
    await env.settle()

    count = 1500 + 2 * WINDOW + 30
    first = env.cycle() + 20 + rng.randrange(SWEEP)
    cycles = [first + SWEEP * index for index in range(count)]
    values = busy_values(count, rng, 142, long_pulse=1600)
    env.play([(cycle, i, q) for cycle, (i, q) in zip(cycles, values)])
    outputs = flow.output_cycles(r0, cycles)

    # Window 0 runs at 2^11 until a commit to 2^10 after sample 1500 arrived:
    # sample 1501 has the new bank and ends it
    commit_cycle = cycles[1500] + 5
    env.write(regs.MON_CTRL, 10, cycle=commit_cycle - 2)
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=commit_cycle, expect_error=False)
    ends = [outputs[1501], outputs[1501 + WINDOW], outputs[1501 + 2 * WINDOW]]
    env.log.info(f"windows end in cycles {ends}")

    # Window 0 published; WINDOW cleared in the cycle window 1 ends, which
    # discards it; window 2 is published
    read_snapshot(env, ends[0] + 2)
    env.read(regs.IRQ_STATUS, cycle=ends[1] - 2)
    env.write(regs.IRQ_STATUS, regs.IRQ_WINDOW, cycle=ends[1])
    read_snapshot(env, ends[1] + 2)
    read_snapshot(env, ends[2] + 2)

    await env.drain()
    read_snapshot(env, None)
    await env.settle()
    env.check()
    windows = env.model.windows
    published = [window["published"] for window in windows]
    env.board.expect(published[:3] == [True, False, True], f"model windows published "
                     f"{published}, expected published, missed, published")
    model_ends = [window["cycle"] + r0 for window in windows[:3]]
    env.board.expect(model_ends == ends, f"model window ends {model_ends}")
    env.finish()


@cocotb.test()
async def window_length_changes(dut):
    """MON_CTRL.WINDOW raised in mid-window stretches the window, lowered
    below the count ends it at the next sample, and stage modes committed
    just before a window end show in MON_STAGE from that sample's bank."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(151)
    writes = busy_settings(rng) + [(regs.MON_CTRL, 10)]
    flow.commit(env, writes, cycle=r0 + 2)
    await env.settle()

    count = 2048 + 1500 + 60
    first = env.cycle() + 20 + rng.randrange(SWEEP)
    cycles = [first + SWEEP * index for index in range(count)]
    values = busy_values(count, rng, 152, long_pulse=2600)
    env.play([(cycle, i, q) for cycle, (i, q) in zip(cycles, values)])
    outputs = flow.output_cycles(r0, cycles)

    # Raised to 2^11 after sample 500, then lowered to 2^10 after sample 3548
    env.write(regs.MON_CTRL, 11, cycle=cycles[500] - 2)
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=cycles[500], expect_error=False)
    mode_commit = cycles[2046] - 3
    env.write(regs.notch_ctrl(0), flow.random_stage(rng, regs.MODE_OFF), cycle=mode_commit - 4)
    env.write(regs.notch_ctrl(1), flow.random_stage(rng, regs.MODE_AUTO), cycle=mode_commit - 2)
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=mode_commit, expect_error=False)
    ends = [outputs[2047], outputs[3549]]
    reads = read_snapshot(env, ends[0] + 2)
    env.write(regs.IRQ_STATUS, regs.IRQ_WINDOW)
    env.write(regs.MON_CTRL, 10, cycle=cycles[3548] - 2)
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=cycles[3548], expect_error=False)
    reads += read_snapshot(env, ends[1] + 2)

    await env.drain()
    await env.settle()
    env.check()
    model_ends = [window["cycle"] + r0 for window in env.model.windows[:2]]
    env.board.expect(model_ends == ends, f"model window ends {model_ends}, expected {ends}")
    stage_reads = {access.address: access.read_data for access in reads[:len(SNAPSHOT)]}
    env.board.expect(stage_reads.get(regs.mon_stage(0), 0) & 3 == regs.MODE_OFF and
                     stage_reads.get(regs.mon_stage(1), 0) & 3 == regs.MODE_AUTO,
                     "MON_STAGE modes of window 0 are not those committed before its end")
    env.finish()
