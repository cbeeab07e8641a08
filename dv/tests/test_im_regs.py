# =============================================================================
# test_im_regs.py : register map, refused transfers, strobes and interrupt
# =============================================================================

import random

import cocotb

import bba_im_flow as flow
import bba_im_regs as regs
from bba_im_env import ImEnv

SWEEP = flow.SWEEP
LOCKOUT = regs.LOCKOUT_CYCLES

# Fields at and just past each end of their range, as (register, low bit,
# width, values in range, values out of range)
RANGE_CASES = [
    (regs.BLANK_CTRL, 8, 5, [4, 16], [0, 3, 17, 31]),
    (regs.BLANK_CTRL, 16, 5, [8, 16], [0, 7, 17, 31]),
    (regs.BLANK_THRESHOLD, 0, 16, [0x0400, 0xFFFF], [0, 0x03FF]),
    (regs.AGC_CTRL, 8, 5, [6, 16], [5, 17, 31]),
    (regs.AGC_CTRL, 16, 4, [2, 10], [0, 1, 11, 15]),
    (regs.AGC_CTRL, 24, 3, [1, 7], [0]),
    (regs.GAIN, 0, 16, [0x8000, 0xFFFF], [0x7FFF, 0]),
    (regs.GAIN_MIN, 0, 16, [0x8000], [0x7FFF]),
    (regs.GAIN_MAX, 0, 16, [0xFFFF], [0x0001]),
    (regs.MON_CTRL, 0, 5, [10, 24], [9, 25, 31, 0]),
]
for _stage in range(regs.STAGE_COUNT):
    RANGE_CASES += [
        (regs.notch_ctrl(_stage), 0, 2, [0, 1, 2], [3]),
        (regs.notch_ctrl(_stage), 4, 4, [2, 8], [0, 1, 9, 15]),
        (regs.notch_ctrl(_stage), 8, 4, [1, 15], [0]),
        (regs.notch_ctrl(_stage), 16, 5, [4, 16], [3, 17, 31]),
        (regs.notch_ratio(_stage), 0, 16, [0x0100, 0xFFFF], [0x00FF, 0]),
        (regs.notch_ratio(_stage), 16, 16, [0x0100], [0x00FF]),
    ]

# NOTCH_ZERO parts on and just outside the unit circle, 2^28 = 16384^2
ZERO_CASES = [
    ((16384, 0), False), ((0, -16384), False), ((-16384, 0), False), ((16384, 1), True),
    ((11585, 11585), False), ((11586, 11586), True), ((-11585, 11586), True),
    ((-32768, 0), True), ((0, 32767), True), ((9000, -13000), False), ((13000, 10000), True),
]


def staging_addresses():
    return sorted(regs.STAGING)


@cocotb.test()
async def reset_values(dut):
    """Every mapped register reads its reset value after reset, COMMIT reads zero."""
    env = ImEnv(dut)
    r0 = await env.start()
    first = True
    for address in regs.MAPPED:
        env.read(address, cycle=r0 + 1 if first else None, expect_error=False,
                 expect_data=regs.RESET[address])
        first = False
    await env.settle()
    env.finish()


@cocotb.test()
async def refused_transfers(dut):
    """PSLVERR for unmapped and unaligned offsets, read-only writes and every
    out-of-range field. A refused write changes nothing, a refused read
    returns zero."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(101)
    env.read(regs.ID, cycle=r0 + 1, expect_data=regs.ID_VALUE)

    # Unmapped word offsets, read and written
    for address in range(0, 0x400, 4):
        if address in regs.MAPPED:
            continue
        env.read(address, expect_error=True, expect_data=0)
        env.write(address, rng.getrandbits(32), expect_error=True)

    # Unaligned offsets of every mapped register
    for address in regs.MAPPED:
        for low in (1, 2, 3):
            env.read(address + low, expect_error=True, expect_data=0)
            env.write(address + low, rng.getrandbits(32), strobe=rng.randrange(1, 16),
                      expect_error=True)
    for address in staging_addresses():
        env.read(address, expect_data=regs.RESET[address])

    # Read-only registers refuse writes with a strobe set, and take one with
    # none as a write that changes nothing
    for address in regs.READ_ONLY:
        env.write(address, rng.getrandbits(32), strobe=rng.randrange(1, 16), expect_error=True)
        env.write(address, rng.getrandbits(32), strobe=0, expect_error=False)
        env.read(address, expect_error=False, expect_data=regs.RESET[address])
    env.write(0x3FC, rng.getrandbits(32), strobe=0, expect_error=True)
    env.write(regs.STATUS + 2, rng.getrandbits(32), strobe=0, expect_error=True)

    # Fields out of range, each written alone over the reset value
    for address, low, width, good, bad in RANGE_CASES:
        base = regs.RESET[address]
        mask = ((1 << width) - 1) << low
        for value in bad:
            env.write(address, base & ~mask | value << low, expect_error=True)
            env.read(address, expect_data=base)
        for value in good:
            env.write(address, base & ~mask | value << low, expect_error=False)
            env.read(address, expect_data=(base & ~mask | value << low) & regs.STAGING[address][1])
        env.write(address, base, expect_error=False)

    # The initial zero must lie inside the unit circle
    for stage in range(regs.STAGE_COUNT):
        for (real, imag), refused in ZERO_CASES:
            word = regs.zero(real, imag)
            env.write(regs.notch_zero(stage), word, expect_error=refused)
        env.read(regs.notch_zero(stage), expect_data=regs.zero(9000, -13000))

    # The range check takes the merged value: one byte of a part can push the zero out
    stage = rng.randrange(regs.STAGE_COUNT)
    env.write(regs.notch_zero(stage), regs.zero(16384, 0), expect_error=False)
    env.write(regs.notch_zero(stage), 0x00010000, strobe=0b0100, expect_error=True)
    env.write(regs.notch_zero(stage), 0x00000000, strobe=0b0011, expect_error=False)
    env.write(regs.notch_zero(stage), 0x40000000, strobe=0b1000, expect_error=False)
    env.read(regs.notch_zero(stage), expect_data=regs.zero(0, 16384))

    # A bad byte outside the strobes does not refuse the write
    env.write(regs.BLANK_CTRL, 0xFFFF_0001, strobe=0b0001, expect_error=False)
    env.write(regs.BLANK_CTRL, 0x0000_0300, strobe=0b0010, expect_error=True)
    env.write(regs.BLANK_CTRL, 0x0000_0000, strobe=0b0000, expect_error=False)
    env.read(regs.BLANK_CTRL, expect_data=regs.RESET[regs.BLANK_CTRL] | 1)

    # COMMIT with GO clear does nothing, then a commit and one in its lockout
    env.write(regs.COMMIT, 0xFFFF_FFFE, expect_error=False)
    env.write(regs.COMMIT, regs.COMMIT_GO, strobe=0b1110, expect_error=False)
    env.read(regs.STATUS, expect_data=0)
    commit = env.write(regs.COMMIT, regs.COMMIT_GO, expect_error=False)
    env.read(regs.COMMIT, expect_data=0)
    env.write(regs.COMMIT, regs.COMMIT_GO, expect_error=True)

    # GO counts only with strobe 0 set, so these are not commits and not refused
    env.write(regs.COMMIT, 0xFFFF_FFFF, strobe=0b1110, expect_error=False)
    env.write(regs.COMMIT, regs.COMMIT_GO, strobe=0, expect_error=False)
    env.read(regs.STATUS, expect_data=regs.STATUS_BANK | regs.STATUS_LOCKOUT)
    await env.settle()
    env.write(regs.COMMIT, regs.COMMIT_GO, cycle=commit.done_cycle + LOCKOUT,
              expect_error=False)
    env.read(regs.STATUS, expect_data=regs.STATUS_LOCKOUT)
    await env.settle()
    env.finish()


@cocotb.test()
async def strobes_and_reserved(dut):
    """Random writes with random strobes to every writable register, checked
    against a shadow of merged values with reserved bits read as zero."""
    env = ImEnv(dut)
    await env.start()
    rng = random.Random(111)
    masks = {address: mask for address, (_, mask) in regs.STAGING.items()}
    masks[regs.IRQ_ENABLE] = regs.IRQ_ALL
    shadow = {address: regs.RESET[address] for address in masks}
    addresses = sorted(masks)
    for _ in range(900):
        address = rng.choice(addresses)
        strobe = rng.choice([0xF, 0xF, rng.randrange(16)])
        data = rng.getrandbits(32)
        # Mostly in range, so that the merges are seen
        if rng.random() < 0.7:
            data = rng.choice(legal_words(address, rng)) ^ (rng.getrandbits(32) & ~masks[address])
        merged = regs.merge(shadow[address], data, strobe)
        refused = regs.out_of_range(address, merged)
        env.write(address, data, strobe=strobe, expect_error=refused)
        if not refused:
            shadow[address] = merged & masks[address]
        if rng.random() < 0.5:
            env.read(address, expect_data=shadow[address])
    for address in addresses:
        env.read(address, expect_data=shadow[address])
    await env.settle()
    env.finish()


def legal_words(address, rng):
    """A few words whose defined fields are all in range."""
    if address == regs.BLANK_CTRL:
        return [regs.blank_ctrl(rng.randint(0, 1), rng.randint(0, 1), rng.randint(4, 16),
                                rng.randint(8, 16), rng.randint(0, 15))]
    if address == regs.AGC_CTRL:
        return [regs.agc_ctrl(rng.randint(0, 1), rng.randint(6, 16), rng.randint(2, 10),
                              rng.randint(1, 7))]
    if address in (regs.GAIN, regs.GAIN_MIN, regs.GAIN_MAX):
        return [regs.gain(rng.randint(0x8000, 0xFFFF), rng.randint(0, 31))]
    if address == regs.MON_CTRL:
        return [rng.randint(10, 24)]
    if address == regs.BLANK_THRESHOLD:
        return [rng.randint(0x0400, 0xFFFF)]
    for stage in range(regs.STAGE_COUNT):
        if address == regs.notch_ctrl(stage):
            return [regs.notch_ctrl_word(rng.randint(0, 2), rng.randint(2, 8), rng.randint(1, 15),
                                         rng.randint(4, 16))]
        if address == regs.notch_ratio(stage):
            return [regs.ratios(rng.randint(0x100, 0xFFFF), rng.randint(0x100, 0xFFFF))]
        if address == regs.notch_zero(stage):
            return [flow.random_zero(rng)]
    return [rng.getrandbits(32)]


@cocotb.test()
async def interrupt_and_w1c(dut):
    """Every IRQ_STATUS event, cleared by writing ones, with IRQ_ENABLE
    changing at random; irq_o is checked against the model in every cycle and
    a clear in the cycle of a loss leaves LOST set."""
    env = ImEnv(dut)
    r0 = await env.start()
    rng = random.Random(121)

    # Absolute blanking of everything suspends after 2^8 samples, a stage on
    # a tone engages, the AGC hits a low GAIN_MAX, and windows of 2^10
    writes = [(regs.BLANK_CTRL, regs.blank_ctrl(enable=1, absolute=1, floor_shift=4,
                                                run_limit=8, pre=0)),
              (regs.BLANK_ABSOLUTE, 0), (regs.BLANK_POST, 0),
              *[(regs.notch_ctrl(stage), regs.notch_ctrl_word(regs.MODE_ON, width=4, step=4,
                                                               average=4))
                for stage in range(regs.STAGE_COUNT)],
              (regs.AGC_CTRL, regs.agc_ctrl(auto=1, window=6, step=2, level=1)),
              (regs.GAIN_MAX, regs.gain(0x8000, 16)), (regs.MON_CTRL, 10)]
    flow.commit(env, writes, cycle=r0 + 2)
    enables = rng.getrandbits(9) | regs.IRQ_LOST
    env.write(regs.IRQ_ENABLE, enables)
    await env.settle()

    count = 2600
    first = env.cycle() + 30
    cycles = [first + SWEEP * index for index in range(count)]
    # Bursts that lose samples at three places
    losses = []
    for position in (300, 1500, 2300):
        start = cycles[position] + 2
        burst = [start + index for index in range(6)]
        cycles += burst
        losses.append(burst[-1])
    cycles = sorted(cycles)
    sweeps = flow.ingress(r0, cycles)
    lost_cycles = [cycle for cycle, sweep in zip(cycles, sweeps) if sweep is None]
    env.board.expect(len(lost_cycles) >= 3, f"only {len(lost_cycles)} losses planned")
    # Four tones, one for each stage
    tones = [flow.tone(len(cycles), amplitude, frequency, 15, seed=122 + index)
             for index, (amplitude, frequency) in
             enumerate([(700, 0.11), (500, -0.23), (350, 0.31), (250, -0.05)])]
    values = [(flow.clip(sum(i for i, _ in parts)), flow.clip(sum(q for _, q in parts)))
              for parts in zip(*tones)]
    env.play([(cycle, i, q) for cycle, (i, q) in zip(cycles, values)])

    # Reads, clears and enable changes every few hundred cycles. WINDOW is
    # left set, so that later windows are missed.
    clear_at = lost_cycles[len(lost_cycles) // 2]
    at = first + 200
    seen = []
    kept = None
    while at < cycles[-1] + 600:
        if clear_at - 40 < at < clear_at + 40:
            # A clear of LOST in the cycle of a loss leaves it set
            env.read(regs.IRQ_STATUS, cycle=clear_at - 4)
            env.write(regs.IRQ_STATUS, regs.IRQ_LOST, cycle=clear_at - 2)
            env.write(regs.IRQ_STATUS, regs.IRQ_LOST, cycle=clear_at)
            kept = env.read(regs.IRQ_STATUS, cycle=clear_at + 2)
            at = clear_at + 40
            continue
        seen.append(env.read(regs.IRQ_STATUS, cycle=at))
        env.read(regs.STATUS, cycle=at + 2)
        env.write(regs.IRQ_STATUS, rng.getrandbits(9) & ~regs.IRQ_WINDOW, cycle=at + 4)
        if rng.random() < 0.3:
            env.write(regs.IRQ_ENABLE, rng.getrandbits(32), cycle=at + 6)
        at += rng.randrange(200, 900)

    await env.drain()
    flow.read_all(env, [regs.IRQ_STATUS, regs.IRQ_ENABLE, regs.MISSED_COUNT, regs.MON_INDEX])
    env.write(regs.IRQ_ENABLE, regs.IRQ_ALL)
    env.write(regs.IRQ_STATUS, regs.IRQ_ALL)
    env.read(regs.IRQ_STATUS)
    await env.settle()
    env.check()
    union = 0
    for access in seen:
        union |= access.read_data
    env.log.info(f"IRQ_STATUS bits seen 0x{union:03x}")
    wanted = regs.IRQ_ALL
    env.board.expect(union & wanted == wanted, f"IRQ_STATUS bits 0x{wanted & ~union:03x} "
                     f"never seen, the stimulus misses their events")
    env.board.expect(len(env.epoch.irq_changes) >= 4, "irq_o changed fewer than four times")
    env.board.expect(kept is not None and kept.read_data & regs.IRQ_LOST,
                     "LOST cleared in the cycle of a loss")
    env.finish()
