# =============================================================================
# test_im_pass.py : pass-through, bunched input and FIFO overflow
# =============================================================================

import math
import random

import cocotb

import bba_im_flow as flow
import bba_im_regs as regs
from bba_im_env import ImEnv

SWEEP = flow.SWEEP


@cocotb.test()
async def pass_through_defaults(dut):
    """Reset defaults with the AGC on: every output bit-exact and at S + 416,
    for a stream that starts in a random slot of the sweep."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(11)
    count = 1500
    offset = rng.randrange(SWEEP)
    sigma = rng.uniform(150, 900)
    env.log.info(f"{count} samples from slot {offset}, sigma {sigma:.0f}")
    values = flow.noise(count, sigma, seed=12)
    first = r0 + 2 * SWEEP + offset
    env.play_regular(values, first)
    cycles = [first + SWEEP * index for index in range(count)]

    # Status and count reads while the stream runs
    for index in range(6):
        at = first + 4000 * index + rng.randrange(40)
        flow.read_all(env, [regs.STATUS, regs.SAMPLE_COUNT, regs.IRQ_STATUS], cycle=at)

    await env.drain()
    env.check()
    flow.check_latency(env, cycles, "defaults")
    env.board.expect(len(env.outputs) == count, f"{len(env.outputs)} outputs of {count}")
    env.board.expect(env.model.lost == 0, f"model lost {env.model.lost}")
    env.finish()


@cocotb.test()
async def pass_through_manual_gain(dut):
    """Random manual gain and AGC settings, committed before the stream."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(21)

    # Noise at about three output steps, so that few parts saturate
    sigma = rng.uniform(100, 700)
    mantissa = rng.randint(0x8000, 0xFFFF)
    gain = regs.gain(mantissa, round(math.log2(mantissa * sigma / 3)))
    agc = regs.agc_ctrl(auto=0, window=rng.randint(6, 10), step=rng.randint(2, 10),
                        level=rng.randint(1, 7))
    env.log.info(f"GAIN 0x{gain:06x}, AGC_CTRL 0x{agc:08x}, sigma {sigma:.0f}")
    flow.commit(env, [(regs.GAIN, gain), (regs.AGC_CTRL, agc)], cycle=r0 + 4)
    await env.settle()

    count = 600
    first = env.cycle() + 30 + rng.randrange(SWEEP)
    values = flow.noise(count, sigma, seed=22)
    env.play_regular(values, first)
    cycles = [first + SWEEP * index for index in range(count)]

    # Back to automatic gain with random AGC settings in mid-stream
    agc = regs.agc_ctrl(auto=1, window=6, step=rng.randint(2, 6), level=rng.randint(2, 6))
    flow.commit(env, [(regs.AGC_CTRL, agc)], cycle=first + SWEEP * 300 + rng.randrange(SWEEP))
    await env.drain()
    env.check()
    flow.check_latency(env, cycles, "manual gain")

    # The first 300 outputs by the requantizer rule alone
    shift = gain >> 16
    saturated = sum(abs(i) == 7 or abs(q) == 7 for _, i, q in env.outputs[:300])
    env.board.expect(saturated < 150, f"{saturated} of 300 outputs saturated")
    for index, ((i, q), (_, out_i, out_q)) in enumerate(zip(values[:300], env.outputs)):
        want = (requantize(i, mantissa, shift), requantize(q, mantissa, shift))
        env.board.expect((out_i, out_q) == want, f"output {index} is {(out_i, out_q)}, "
                         f"{want} by the gain rule for input {(i, q)}")
    env.finish()


def requantize(value: int, mantissa: int, shift: int) -> int:
    """One part through the gain, rounded half away from zero and saturated."""
    product = value * mantissa
    magnitude = abs(product)
    if shift:
        magnitude = (magnitude + (1 << (shift - 1))) >> shift
    return max(-7, min(7, magnitude if product >= 0 else -magnitude))


@cocotb.test()
async def bunched_input(dut):
    """Bursts of one to four samples in consecutive cycles, each burst after
    the FIFO has emptied: nothing lost, every output at its sweep plus 416."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(31)
    cycles = []
    cycle = r0 + 5
    while len(cycles) < 1000:
        burst = rng.randint(1, 4)
        spacing = rng.choice([1, 1, 1, 2, 3])
        for index in range(burst):
            cycles.append(cycle + spacing * index)
        # The last sample of a burst of four is taken within five sweeps
        cycle += (burst + 1) * SWEEP + rng.randrange(SWEEP)
    values = flow.noise(len(cycles), 500, seed=32)
    env.play([(cycle, i, q) for cycle, (i, q) in zip(cycles, values)])
    env.board.expect(all(sweep is not None for sweep in flow.ingress(r0, cycles)),
                     "the bursts lose a sample by the ingress rules")

    env.write(regs.IRQ_ENABLE, regs.IRQ_ALL, cycle=r0 + 3)
    await env.drain()
    flow.read_all(env, [regs.STATUS])
    env.read(regs.IRQ_STATUS, expect_data=0)
    env.read(regs.SAMPLE_COUNT, expect_data=len(cycles))
    await env.settle()
    env.check()
    flow.check_latency(env, cycles, "bunched")
    env.board.expect(env.model.lost == 0, f"model lost {env.model.lost}")
    env.board.expect(len(env.outputs) == len(cycles), f"{len(env.outputs)} outputs of "
                     f"{len(cycles)} samples")
    env.finish()


@cocotb.test()
async def fifo_overflow(dut):
    """Bursts longer than the FIFO: the lost samples are counted in
    SAMPLE_COUNT, set LOST and irq_o, and reach MON_LOST of the window."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(41)
    flow.commit(env, [(regs.MON_CTRL, 10)], cycle=r0 + 2)
    env.write(regs.IRQ_ENABLE, regs.IRQ_LOST | regs.IRQ_WINDOW)
    await env.settle()

    # Bursts of five to eight at random spacing, apart enough to empty the FIFO
    cycles = []
    cycle = env.cycle() + 20
    while len(cycles) < 1500:
        burst = rng.randint(1, 8) if len(cycles) < 1400 else 1
        for index in range(burst):
            cycles.append(cycle + index)
        cycle += (min(burst, 4) + 1) * SWEEP + rng.randrange(SWEEP)
    sweeps = flow.ingress(r0, cycles)
    lost = sum(sweep is None for sweep in sweeps)
    env.log.info(f"{len(cycles)} arrivals, {lost} lost by the ingress rules")
    values = flow.noise(len(cycles), 400, seed=42)
    env.play([(cycle, i, q) for cycle, (i, q) in zip(cycles, values)])

    # Reads of LOST right after the first loss and a clear of it. A loss in
    # the cycle of the clear or the next sets it again.
    lost_cycles = [cycle for cycle, sweep in zip(cycles, sweeps) if sweep is None]
    first_lost = lost_cycles[0]
    before = env.read(regs.IRQ_STATUS, cycle=first_lost)
    after = env.read(regs.IRQ_STATUS, cycle=first_lost + 2)
    env.write(regs.IRQ_STATUS, regs.IRQ_LOST, cycle=first_lost + 4)
    cleared = env.read(regs.IRQ_STATUS, cycle=first_lost + 6)
    again = any(cycle in (first_lost + 4, first_lost + 5) for cycle in lost_cycles)

    # MON_LOST of window 0 counts the losses ahead of its last sample
    accepted = [index for index, sweep in enumerate(sweeps) if sweep is not None]
    last = accepted[1023]
    window_lost = sum(1 for sweep in sweeps[:last] if sweep is None)

    await env.drain()
    flow.read_all(env, [regs.IRQ_STATUS, regs.MON_IN_POWER_LO, regs.MON_OUT_POWER])
    env.read(regs.SAMPLE_COUNT, expect_data=len(cycles))
    env.read(regs.MON_INDEX, expect_data=0)
    env.read(regs.MON_LOST, expect_data=window_lost)
    await env.settle()
    env.check()
    env.board.expect(not before.read_data & regs.IRQ_LOST, "LOST set before the first loss")
    env.board.expect(after.read_data & regs.IRQ_LOST, "LOST clear after the first loss")
    env.board.expect(bool(cleared.read_data & regs.IRQ_LOST) == again,
                     f"LOST {int(bool(cleared.read_data & regs.IRQ_LOST))} after its clear, "
                     f"{int(again)} by the losses around it")
    flow.check_latency(env, cycles, "overflow")
    env.board.expect(env.model.lost == lost, f"model lost {env.model.lost}, ingress rules "
                     f"{lost}")
    env.board.expect(len(env.outputs) == len(cycles) - lost, f"{len(env.outputs)} outputs, "
                     f"{len(cycles) - lost} accepted")
    env.board.expect(any(level for _, level in env.epoch.irq_changes), "irq_o never rose")
    env.finish()


@cocotb.test()
async def dense_bursts(dut):
    """Arrivals in every cycle for hundreds of cycles, so that up to 24
    samples are lost between two accepted ones, in a window of 2^10 whose
    MON_LOST must hold every loss."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(51)
    flow.commit(env, [(regs.MON_CTRL, 10)], cycle=r0 + 2)
    await env.settle()

    cycles = []
    cycle = env.cycle() + 10 + rng.randrange(SWEEP)
    regular = 0
    while regular < 3200:
        if rng.random() < 0.004:
            length = rng.randint(100, 400)
            cycles += [cycle + index for index in range(length)]
            cycle += length + 5 * SWEEP
        else:
            cycles.append(cycle)
            cycle += SWEEP
            regular += 1
    sweeps = flow.ingress(r0, cycles)
    accepted = [index for index, sweep in enumerate(sweeps) if sweep is not None]
    runs = [index - previous - 1 for previous, index in zip([-1] + accepted, accepted)]
    env.log.info(f"{len(cycles)} arrivals, {len(accepted)} accepted, longest loss run "
                 f"{max(runs)}")
    env.board.expect(max(runs) >= 23, f"longest run of losses {max(runs)}")
    env.play([(cycle, i, q) for cycle, (i, q) in
              zip(cycles, flow.noise(len(cycles), 350, seed=52))])

    # MON_LOST of every window published, WINDOW cleared after each read
    ends = [flow.LATENCY + sweeps[accepted[1024 * (index + 1) - 1]]
            for index in range(len(accepted) // 1024)]
    lost_reads = []
    for number, end in enumerate(ends):
        last = accepted[1024 * (number + 1) - 1]
        first = accepted[1024 * number - 1] if number else -1
        lost = sum(1 for sweep in sweeps[first + 1:last] if sweep is None)
        lost_reads.append((env.read(regs.MON_LOST, cycle=end + 2, expect_data=lost), lost))
        env.read(regs.MON_INDEX, expect_data=number)
        env.write(regs.IRQ_STATUS, regs.IRQ_WINDOW)

    await env.drain()
    env.read(regs.SAMPLE_COUNT, expect_data=len(cycles))
    await env.settle()
    env.check()
    flow.check_latency(env, cycles, "dense bursts")
    env.finish()
