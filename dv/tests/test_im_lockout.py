# =============================================================================
# test_im_lockout.py : commit lockout, bank tags and restart sets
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


def gain_pair(rng: random.Random):
    """Two manual gains eight times apart, so a sample with the wrong bank shows."""
    mantissa = rng.randint(0x8000, 0xFFFF)
    shift = rng.randint(13, 15)
    return regs.gain(mantissa, shift), regs.gain(mantissa, shift - 3)


@cocotb.test()
async def lockout_bounds(dut):
    """Commits 575 and 576 cycles after the previous accepted one, under a
    standing backlog of three samples in the FIFO, and STATUS read in every
    cycle from 2 to 579 cycles after an accepted commit over four passes."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(71)
    low, high = gain_pair(rng)
    flow.commit(env, [(regs.AGC_CTRL, regs.agc_ctrl(auto=0)), (regs.GAIN, low)], cycle=r0 + 2)
    await env.settle()

    # A burst of four right after a sweep, then one sample a sweep in step
    first = flow.sweep_after(r0, env.cycle() + 40) + 1
    cycles = [first + index for index in range(4)]
    cycles += [first + SWEEP * index + rng.randrange(1, 4) for index in range(1, 240)]
    env.board.expect(all(sweep is not None for sweep in flow.ingress(r0, cycles)),
                     "backlog pattern loses a sample by the ingress rules")
    env.play(arrivals(cycles, flow.noise(len(cycles), 400, seed=72)))

    expected = []

    def status_reads(base, offsets):
        for offset in offsets:
            expected.append((env.read(regs.STATUS, cycle=base + offset), offset))

    # Even offsets, then a commit at 575 that is refused
    first_commit = max(first + 5 * SWEEP, r0 + 30 + LOCKOUT) + rng.randrange(SWEEP)
    env.write(regs.GAIN, high, cycle=first_commit - 2)
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=first_commit, expect_error=False)
    status_reads(first_commit, range(2, LOCKOUT - 3, 2))
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=first_commit + LOCKOUT - 1, expect_error=True)
    status_reads(first_commit, [LOCKOUT + 1])

    # The refused commit does not restart the lockout
    second_commit = first_commit + LOCKOUT + 5
    env.write(regs.GAIN, low, cycle=second_commit - 2)
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=second_commit, expect_error=False)
    status_reads(second_commit, range(3, LOCKOUT - 4, 2))
    env.write(regs.GAIN, high, cycle=second_commit + LOCKOUT - 3)

    # A commit at 576 is accepted, then even and odd offsets to 579
    third_commit = second_commit + LOCKOUT
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=third_commit, expect_error=False)
    status_reads(third_commit, range(2, LOCKOUT + 3, 2))
    fourth_commit = third_commit + LOCKOUT + 8
    env.write(regs.GAIN, low, cycle=fourth_commit - 2)
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=fourth_commit, expect_error=False)
    status_reads(fourth_commit, range(3, LOCKOUT + 4, 2))
    env.board.expect(fourth_commit + LOCKOUT < cycles[-1], "stream ends before the last pass")

    await env.drain()
    env.check()
    for access, offset in expected:
        lockout = bool(access.read_data & regs.STATUS_LOCKOUT)
        env.board.expect(lockout == (offset < LOCKOUT), f"STATUS.LOCKOUT {int(lockout)} "
                         f"{offset} cycles after an accepted commit (cycle {access.done_cycle})")
    flow.check_latency(env, cycles, "backlog")
    env.finish()


@cocotb.test()
async def commit_meets_arrivals(dut):
    """Samples arriving in a commit's access cycle keep the old bank and
    those of the next cycle get the new one, at random slots of the sweep,
    with samples of both banks in the FIFO and the delay line."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(81)
    low, high = gain_pair(rng)
    flow.commit(env, [(regs.AGC_CTRL, regs.agc_ctrl(auto=0)), (regs.GAIN, low)], cycle=r0 + 2)
    await env.settle()

    cycles = []
    commit_cycles = []
    commit_cycle = env.cycle() + LOCKOUT + 50
    gains = [high, low]
    for number in range(10):
        commit_cycles.append(commit_cycle)
        # Arrivals in the commit cycle and the next, between samples at the nominal rate
        around = [commit_cycle - 3 * SWEEP + SWEEP * index for index in range(3)]
        around += [commit_cycle, commit_cycle + 1]
        around += [commit_cycle + 1 + SWEEP * index for index in range(2, 6)]
        cycles += around
        env.write(regs.GAIN, gains[number % 2], cycle=commit_cycle - 10)
        env.write(regs.COMMIT, regs.COMMIT_GO, cycle=commit_cycle, expect_error=False)
        env.read(regs.STATUS, cycle=commit_cycle + 2)
        commit_cycle += LOCKOUT + rng.randrange(3 * SWEEP)
    env.board.expect(all(sweep is not None for sweep in flow.ingress(r0, cycles)),
                     "arrival pattern loses a sample by the ingress rules")
    values = flow.noise(len(cycles), 300, seed=82)
    env.play(arrivals(cycles, values))
    await env.drain()
    env.check()
    flow.check_latency(env, cycles, "commit arrivals")

    # The model tags the two samples of each commit with different banks
    banks = {record.arrival + r0: record.bank for record in env.model.records}
    env.board.expect(len(banks) == len(cycles), f"model holds {len(banks)} records")
    for cycle in commit_cycles:
        env.board.expect(banks.get(cycle) is not None and banks.get(cycle) != banks.get(cycle + 1),
                         f"model banks {banks.get(cycle)} and {banks.get(cycle + 1)} of the "
                         f"arrivals in commit cycle {cycle} and the next")
    env.finish()


@cocotb.test()
async def restart_sets(dut):
    """RESTART bits and OFF to ON or AUTO changes form restart sets, which the
    next accepted sample takes. A refused commit keeps RESTART, an accepted one
    clears it, and a set whose commit falls in a stop waits for the next sample."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(91)

    # A tone that a stage locks to, in noise
    count = 1400
    spacing = SWEEP
    first = r0 + 3 * LOCKOUT
    values = flow.tone(count, 900, rng.uniform(0.05, 0.2), 120, seed=92)
    cycles = [first + spacing * index for index in range(count)]

    # Stop after sample 1000 for 3000 cycles
    cycles = cycles[:1000] + [cycle + 3000 for cycle in cycles[1000:]]
    env.play(arrivals(cycles, values))

    stages = [flow.random_stage(rng, mode=regs.MODE_ON) for _ in range(regs.STAGE_COUNT)]
    plan = [
        # (staging writes, RESTART, refused commit first)
        ([(regs.notch_ctrl(0), stages[0]), (regs.notch_zero(0), flow.random_zero(rng))], 0, False),
        ([(regs.notch_ctrl(1), stages[1] & ~3 | regs.MODE_AUTO),
          (regs.notch_zero(1), flow.random_zero(rng))], regs.restart(stages=0b0001), True),
        ([(regs.AGC_CTRL, regs.agc_ctrl(auto=0)), (regs.GAIN, flow.manual_gain(rng))],
         regs.restart(stages=0b0011, agc=1), False),
        ([(regs.AGC_CTRL, regs.agc_ctrl(auto=1, window=6)),
          (regs.GAIN, regs.gain(0x9000, 13))], 0, False),
        ([(regs.notch_ctrl(0), stages[0] & ~3)], regs.restart(stages=0b0110), True),
        ([(regs.notch_ctrl(0), stages[0]), (regs.notch_zero(0), flow.random_zero(rng))],
         regs.restart(agc=1), False),
    ]
    # Four commits in the stream, two in the stop
    stop_start, stop_end = cycles[999], cycles[1000]
    commits = []
    commit_cycle = first + 150 * spacing + rng.randrange(SWEEP)
    for _ in range(4):
        commits.append(commit_cycle)
        commit_cycle += LOCKOUT + 20 + rng.randrange(8 * SWEEP)
    commits += [stop_start + 600, stop_start + 600 + LOCKOUT + 100]
    env.board.expect(commits[3] + LOCKOUT < stop_start and commits[5] < stop_end,
                     "commit plan does not fit the stream")

    restart_reads = []
    previous = None
    for (writes, restart, refused_first), commit_cycle in zip(plan, commits):
        at = previous + 100 if previous is not None else commit_cycle - 200
        for address, value in writes:
            env.write(address, value, cycle=at)
            at += 2
        env.write(regs.RESTART, restart, cycle=at)
        restart_reads.append((env.read(regs.RESTART, cycle=at + 2), restart))
        if refused_first:
            env.write(regs.COMMIT, regs.COMMIT_GO, cycle=previous + LOCKOUT - 1,
                      expect_error=True)
            restart_reads.append((env.read(regs.RESTART, cycle=previous + LOCKOUT + 1),
                                  restart))
        env.write(regs.COMMIT, regs.COMMIT_GO, cycle=commit_cycle, expect_error=False)
        restart_reads.append((env.read(regs.RESTART, cycle=commit_cycle + 2), 0))
        previous = commit_cycle

    await env.drain()
    env.check()
    for access, value in restart_reads:
        env.board.expect(access.read_data == value, f"RESTART read 0x{access.read_data:02x} in "
                         f"cycle {access.done_cycle}, 0x{value:02x} expected")
    flow.check_latency(env, cycles, "restarts")
    env.finish()


async def random_commits(dut, seed: int):
    """Random settings committed at random times around the lockout bound,
    under random traffic with bursts, losses and stops; refusals predicted
    by the lockout rule, every read and output checked against the model."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(seed)
    cycles = flow.random_cycles(rng, r0 + 10, 2500)
    env.play(arrivals(cycles, flow.random_values(rng, len(cycles), seed)))
    addresses = [address for address in regs.MAPPED if address != regs.COMMIT]

    at = r0 + 2
    accepted = None
    commits = refused = 0
    while at < cycles[-1]:
        for address, value in flow.random_settings(rng):
            env.write(address, value, cycle=at, expect_error=False)
            at += 2
        for _ in range(rng.randint(0, 4)):
            env.read(rng.choice(addresses), cycle=at)
            at += 2 + rng.randrange(30)
        if rng.random() < 0.2:
            env.write(regs.IRQ_STATUS, rng.getrandbits(9), cycle=at)
            at += 2

        # A commit near the bound, or at a random time
        if accepted is not None and rng.random() < 0.5:
            target = accepted + LOCKOUT + rng.choice([-2, -1, 0, 1])
            at = max(at, target)
        else:
            at += rng.randrange(800)
        refuse = accepted is not None and at - accepted < LOCKOUT
        env.write(regs.COMMIT, regs.COMMIT_GO, cycle=at, expect_error=refuse)
        env.read(regs.STATUS, cycle=at + 2)
        if refuse:
            refused += 1
        else:
            accepted = at
            commits += 1
        at += 4 + rng.randrange(200)

    env.log.info(f"{commits} commits accepted, {refused} refused")
    await env.drain()
    env.check()
    flow.check_latency(env, cycles, "random commits")
    env.finish()


@cocotb.test()
async def random_commits_a(dut):
    """Random commits and traffic, first seed."""
    await random_commits(dut, 201)


@cocotb.test()
async def random_commits_b(dut):
    """Random commits and traffic, second seed."""
    await random_commits(dut, 202)
