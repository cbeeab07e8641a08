# =============================================================================
# test_trk_regs.py : tracking bank registers, refusals, status and code store
# =============================================================================

import cocotb
import numpy as np

import bba_trk_regs as regs
import bba_trk_scenes as scenes
from bba_trk_bench import make_access
from bba_trk_flow import configure, default_run, new_bench, read_all, stop_all, stream

SWEEP = 24


@cocotb.test()
async def identity_and_reset_values(dut):
    """ID and the reset value of every register, against the tables and the model."""
    bench = await new_bench(dut)
    count = bench.channel_count
    ident = await bench.read(regs.ID)
    bench.board.expect(ident == regs.reset_value(regs.ID, count), f"ID reads 0x{ident:08x}")
    bench.board.expect(int(dut.irq.value) == 0, "irq_o high after reset")
    addresses = regs.register_addresses(count)
    expected = {address: regs.reset_value(address, count) for address in addresses}
    await read_all(bench, addresses, expected, "reset value")
    bench.finish()


@cocotb.test()
async def read_write_masks_and_strobes(dut):
    """Every read-write field keeps exactly its bits, strobes select bytes."""
    bench = await new_bench(dut)
    board = bench.board
    last = bench.channel_count - 1
    masks = dict(regs.RW_MASKS)
    for index in range(regs.COEFFICIENT_COUNT):
        masks[regs.profile_stage(index)] = regs.PROFILE_STAGE_MASK
    for slot in (0, 17, 31):
        masks[regs.slot_register(slot, regs.SLOT_CFG)] = regs.SLOT_CFG_MASK
        masks[regs.slot_register(slot, regs.SLOT_SEC_CODE)] = 0xFFFFFFFF
    for channel in sorted({0, last // 2, last}):
        for offset, mask in regs.CHANNEL_RW_MASKS.items():
            masks[regs.channel_register(channel, offset)] = mask

    # All ones, then a pattern, then zero; N stays inside 1 to 20
    for pattern in (0xFFFFFFFF, 0xA5C3F00F, 0x00000000):
        for address, mask in masks.items():
            data = pattern
            if (address - regs.CHANNEL_BASE) % regs.CHANNEL_STRIDE == regs.CH_LOOP and \
                    address >= regs.CHANNEL_BASE:
                data = (pattern & ~0x1F) | 0x14
            await bench.write(address, data)
            value = await bench.read(address)
            board.expect(value == data & mask, f"0x{address:04x} <- 0x{data:08x} reads "
                         f"0x{value:08x}, mask 0x{mask:08x}")

    # Byte strobes of a block, a channel and a code store register
    for address in (regs.IF_WORD, regs.channel_register(last, regs.CH_CARRIER),
                    regs.code_address(5, 3)):
        await bench.write(address, 0)
        await bench.write(address, 0x12345678, strobe=0b0101)
        value = await bench.read(address)
        board.expect(value == 0x00340078, f"0x{address:04x} after strobes 0101 reads 0x{value:08x}")
        await bench.write(address, 0xFFFFFFFF, strobe=0b1010)
        value = await bench.read(address)
        board.expect(value == 0xFF34FF78, f"0x{address:04x} after strobes 1010 reads 0x{value:08x}")
    await bench.write(regs.AID_RATE, 0xFFFFFFFF, strobe=0b1000)
    value = await bench.read(regs.AID_RATE)
    board.expect(value == 0, f"AID_RATE after a byte 3 write reads 0x{value:08x}")

    # N is checked after the strobes apply
    loop = regs.channel_register(0, regs.CH_LOOP)
    await bench.write(loop, regs.loop_word(n=5))
    await bench.write(loop, 0x00000000, strobe=0b1110)
    value = await bench.read(loop)
    board.expect(value == 5, f"CH_LOOP after a write that keeps N reads 0x{value:08x}")
    for data, strobe, refused in ((0x19, 0b0001, True), (0x00, 0b0001, True),
                                  (0x15, 0b0001, True), (0x00, 0b0010, False),
                                  (0x14, 0b0001, False), (0x01, 0b0001, False),
                                  (0xFFFFFF00, 0b1111, True)):
        await bench.write(loop, data, strobe=strobe, expect_error=refused)
    value = await bench.read(loop)
    board.expect(value == 1, f"CH_LOOP after the N writes reads 0x{value:08x}")

    # Read-only registers ignore writes without an error
    read_only = [regs.ID, regs.SAMPLE_COUNT, regs.RECORD_STATUS, regs.ACTIVE,
                 regs.profile_register(2, 4), regs.channel_register(last, regs.CH_STATUS)]
    for address in read_only:
        before = await bench.read(address)
        await bench.write(address, 0xFFFFFFFF, expect_error=False)
        after = await bench.read(address)
        board.expect(before == after, f"read-only 0x{address:04x} changed by a write")

    # Write-only registers read without an error
    for address in (regs.PROFILE_COMMIT, regs.channel_register(last, regs.CH_COMMAND)):
        access = await bench.read_access(address, check="error")
        board.expect(not access.error, f"read of write-only 0x{address:04x} refused")

    # Profile commit copies the staging into one profile only
    words = [regs.coefficient_word(1000 + 17 * index, 16 + 3 * index) for index in range(7)]
    for index, value in enumerate(words):
        await bench.write(regs.profile_stage(index), value)
    await bench.write(regs.PROFILE_COMMIT, 0xFFFFFFFE)
    for profile in range(regs.PROFILE_COUNT):
        for index in range(regs.COEFFICIENT_COUNT):
            value = await bench.read(regs.profile_register(profile, index))
            expected = words[index] if profile == 2 else regs.PROFILE_RESET
            board.expect(value == expected, f"PROFILE[{profile}][{index}] reads 0x{value:08x}, "
                         f"0x{expected:08x} expected")
    bench.finish()


@cocotb.test()
async def unmapped_and_unaligned(dut):
    """PSLVERR with zero data on every hole of the map, and nothing changes."""
    bench = await new_bench(dut)
    count = bench.channel_count
    await bench.write(regs.IF_WORD, 0x0BADF00D)
    await bench.write(regs.channel_register(count - 1, regs.CH_EPOCH), 0x12345678)
    holes = [0x0024, 0x0028, 0x002C, 0x0060, 0x007C, 0x009C, 0x00BC, 0x00DC, 0x00FC, 0x0200,
             0x0400, 0x07FC, regs.channel_register(count, regs.CH_COMMAND),
             regs.channel_register(count, regs.CH_EPOCH), 0x0E00, 0x1000, 0x1FFC,
             0x0001, 0x0002, 0x0003, 0x0011, 0x0806, 0x2001, 0x3FFE]
    holes = sorted(set(address for address in holes if not regs.mapped(address, count)))
    for address in holes:
        await bench.read(address, check="value", expect_error=True)
        await bench.write(address, 0xFFFFFFFF, expect_error=True)
    for address in (regs.IF_WORD, regs.channel_register(count - 1, regs.CH_EPOCH)):
        await bench.read(address)
    bench.board.expect(len(holes) > 10, "too few unmapped offsets tried")
    bench.finish()


@cocotb.test()
async def command_refusals(dut):
    """Every start, stop and aiding refusal, and writes refused while in use."""
    bench = await new_bench(dut)
    board = bench.board
    last = bench.channel_count - 1
    slot = scenes.slot_config(127, seed=11, sec_bits=[1, 0, 1, 1])
    await configure(bench, {2: slot})
    base = scenes.Signal(slot, code_word=1 << 30)

    async def set_fields(channel, **changes):
        config = scenes.channel_for(base, 0, tag=0x100 + channel, slot=2, **changes)
        await bench.setup_channel(channel, config, default_run())

    # Command words with other than exactly one action
    await set_fields(0)
    for bits in (0x0, regs.COMMAND_TIMED, 0xF0, regs.COMMAND_START | regs.COMMAND_STOP,
                 regs.COMMAND_START | regs.COMMAND_AID, regs.COMMAND_STOP | regs.COMMAND_AID,
                 0xF):
        await bench.command(0, bits, expect_error=True)

    # Stop and aiding commit of an IDLE channel
    await bench.stop_channel(0, expect_error=True)
    await bench.write(regs.AID_TIME, 1000)
    await bench.command(0, regs.COMMAND_AID, expect_error=True)

    # Slots that are not programmed
    for cfg in (0, regs.slot_cfg_word(126, 1), regs.slot_cfg_word(2047, 1),
                regs.slot_cfg_word(127, 0), regs.slot_cfg_word(127, 33)):
        await bench.write(regs.slot_register(9, regs.SLOT_CFG), cfg)
        config = scenes.channel_for(base, 0, tag=1, slot=9)
        await bench.setup_channel(1, config)
        await bench.start_channel(1, expect_error=True)

    # Code phase and spacing limits
    for changes in (dict(chip=127), dict(sec_index=4), dict(spacing=(1 << 31) + 1),
                    dict(chip=2047, sec_index=31)):
        config = scenes.channel_for(base, 0, tag=1, slot=2, **changes)
        await bench.setup_channel(1, config)
        await bench.start_channel(1, expect_error=True)

    # Start leads, with no sample moving so C stays put
    count = bench.samples_taken()
    for lead, refused in ((7, True), (-1, True), (1 << 31, True), (0, True),
                          ((1 << 31) - 8, True), ((1 << 31) - 127, True), (8, False)):
        await set_fields(1, start_time=regs.word(count + lead))
        await bench.start_channel(1, timed=True, expect_error=refused)
    await set_fields(2, start_time=regs.word(count + (1 << 31) - 128))
    await bench.start_channel(2, timed=True, expect_error=False)

    # A start with no strobe set still acts, and the edge values are accepted
    await set_fields(3, chip=126, sec_index=3, spacing=1 << 31)
    await bench.write(regs.channel_register(3, regs.CH_COMMAND), regs.COMMAND_START, strobe=0,
                      expect_error=False)
    status = regs.status_fields(await bench.read(regs.channel_register(3, regs.CH_STATUS)))
    board.expect(status["state"] == regs.STATE_PENDING and status["generation"] == 1,
                 f"channel 3 after a start with no strobes: {status}")

    # A PENDING channel refuses a start and its start fields, not its run-time fields
    await bench.start_channel(1, expect_error=True)
    for offset in regs.START_FIELDS:
        await bench.write(regs.channel_register(1, offset), 0x5A5A5A5A, expect_error=True)
        await bench.read(regs.channel_register(1, offset))
    await bench.write(regs.channel_register(1, regs.CH_LOCK), 0x00112233, expect_error=False)
    await bench.write(regs.channel_register(1, regs.CH_SIGNAL_LEVEL), 77, expect_error=False)

    # A slot in use refuses its registers and window, others do not
    await bench.write(regs.slot_register(2, regs.SLOT_CFG), regs.slot_cfg_word(200, 2),
                      expect_error=True)
    await bench.write(regs.slot_register(2, regs.SLOT_SEC_CODE), 0, expect_error=True)
    await bench.write(regs.code_address(2, 63), 0xFFFFFFFF, expect_error=True)
    await bench.write(regs.code_address(2, 0), 0xFFFFFFFF, strobe=0, expect_error=True)
    await bench.write(regs.slot_register(3, regs.SLOT_CFG), regs.slot_cfg_word(200, 2),
                      expect_error=False)
    await bench.write(regs.code_address(3, 1), 0x13572468, expect_error=False)
    await bench.read(regs.slot_register(2, regs.SLOT_CFG))
    await bench.read(regs.code_address(2, 63))

    # IF word while any channel is not IDLE
    await bench.write(regs.IF_WORD, 0x01000000, expect_error=True)
    await bench.read(regs.IF_WORD)
    await bench.read(regs.ACTIVE)

    # Aiding commit leads on a PENDING channel
    count = bench.samples_taken()
    for lead, refused in ((7, True), (-5, True), ((1 << 31) - 8, True),
                          ((1 << 31) - 127, True), (8, False), ((1 << 31) - 128, False),
                          (1 << 30, False)):
        await bench.write(regs.AID_TIME, regs.word(count + lead))
        await bench.command(1, regs.COMMAND_AID, expect_error=refused)

    # Stop of a STOPPING channel, and a start before its STOPPED record. The
    # stop lands just after the channel's own cycle of a sweep, and its entry
    # cannot be written before that cycle of the next sweep.
    first = bench.epoch.first_cycle
    for channel in (1, 2, 3):
        sweep = first + ((bench.cycle() + 60 - first) // SWEEP) * SWEEP
        command = regs.channel_register(channel, regs.CH_COMMAND)
        accesses = [make_access(command, True, regs.COMMAND_STOP, setup_cycle=sweep + channel,
                                expect_error=False),
                    make_access(command, True, regs.COMMAND_STOP, expect_error=True, model=False),
                    make_access(command, True, regs.COMMAND_START, expect_error=True, model=False),
                    make_access(regs.channel_register(channel, regs.CH_EPOCH), True, 99,
                                expect_error=True, model=False)]
        await bench.apb(accesses)
        board.expect(accesses[0].done_cycle == sweep + channel + 1,
                     f"channel {channel}: stop in cycle {accesses[0].done_cycle}")
        board.expect(accesses[-1].done_cycle < sweep + SWEEP + channel,
                     f"channel {channel}: accesses after the stop took until cycle "
                     f"{accesses[-1].done_cycle}")

    # Once IDLE, a start and the writes refused before are accepted
    await bench.wait_idle([1, 2, 3])
    await bench.read(regs.ACTIVE)
    await bench.write(regs.IF_WORD, 0x01000000, expect_error=False)
    await bench.write(regs.slot_register(2, regs.SLOT_SEC_CODE), 0x5, expect_error=False)
    await bench.write(regs.channel_register(1, regs.CH_EPOCH), 99, expect_error=False)
    await bench.start_channel(1, expect_error=False)
    await bench.stop_channel(1, expect_error=False)
    await bench.wait_idle([1])
    status = regs.status_fields(await bench.read(regs.channel_register(1, regs.CH_STATUS)))
    board.expect(status["generation"] == 2, f"channel 1 generation {status['generation']}")
    await bench.settle(200)
    bench.check_records()
    bench.finish()


@cocotb.test()
async def status_w1c_and_interrupt(dut):
    """SAMPLE_LOST against a clearing write one cycle before, in and after its cycle."""
    bench = await new_bench(dut)
    board = bench.board
    await bench.write(regs.IRQ_ENABLE, regs.STATUS_SAMPLE_LOST)
    first = bench.epoch.first_cycle
    for offset, stays in ((0, True), (1, False), (-1, True), (0, True)):
        # Five samples from a sweep start lose the fifth
        sweep = first + ((bench.cycle() + 200 - first) // SWEEP) * SWEEP
        cycles = [sweep + index for index in range(5)]
        bench.play(cycles, [1] * 5, [-1] * 5)
        lost_cycle = sweep + 4
        board.expect(bench.epoch.samples[-1][4] and not bench.epoch.samples[-2][4],
                     "the burst does not lose its fifth sample by the FIFO rules")
        clear = make_access(regs.STATUS, True, regs.STATUS_ALL,
                            setup_cycle=lost_cycle + offset - 1, expect_error=False)
        await bench.apb([clear])
        board.expect(clear.done_cycle == lost_cycle + offset,
                     f"clearing write in cycle {clear.done_cycle}, {lost_cycle + offset} planned")
        await bench.env.wait_cycles(4)
        status = await bench.read(regs.STATUS)
        board.expect(bool(status & regs.STATUS_SAMPLE_LOST) == stays,
                     f"clear {offset:+d} cycles from the loss: STATUS 0x{status:02x}")
        board.expect(int(dut.irq.value) == int(stays), f"clear {offset:+d}: irq_o {dut.irq.value}")
        await bench.env.wait_cycles(6 * SWEEP)

        # Clearing with the bit's byte not strobed, or with the bit at 0, keeps it
        if stays:
            await bench.write(regs.STATUS, regs.STATUS_ALL, strobe=0b1110)
            await bench.write(regs.STATUS, regs.STATUS_ALL & ~regs.STATUS_SAMPLE_LOST)
            status = await bench.read(regs.STATUS)
            board.expect(bool(status & regs.STATUS_SAMPLE_LOST), "SAMPLE_LOST cleared by a write "
                         "that did not write its bit")
            await bench.write(regs.IRQ_ENABLE, 0)
            await bench.env.wait_cycles(2)
            board.expect(int(dut.irq.value) == 0, "irq_o high with every enable clear")
            await bench.write(regs.IRQ_ENABLE, regs.STATUS_SAMPLE_LOST)
            await bench.write(regs.STATUS, regs.STATUS_SAMPLE_LOST)
            status = await bench.read(regs.STATUS)
            board.expect(status == 0, f"STATUS 0x{status:02x} after clearing")
            await bench.env.wait_cycles(2)
            board.expect(int(dut.irq.value) == 0, "irq_o high after the clear")

    # SAMPLE_COUNT counts every sample taken, the lost ones too
    count = await bench.read(regs.SAMPLE_COUNT)
    board.expect(count == bench.samples_taken() == 20, f"SAMPLE_COUNT {count}")
    bench.finish()


@cocotb.test()
async def sample_count_in_every_cycle(dut):
    """SAMPLE_COUNT in the cycle of a sample and the cycles around it."""
    bench = await new_bench(dut)
    start = bench.cycle() + 40
    cycles = [start + 24 * index + (index % 5) for index in range(12)]
    bench.play(cycles, [0] * 12, [0] * 12)
    for index in range(2, 11):
        planned = cycles[index] + index % 3 - 1
        access = make_access(regs.SAMPLE_COUNT, False, setup_cycle=planned - 1,
                             expect_error=False, check="value")
        await bench.apb([access])
        expected = sum(1 for cycle in cycles if cycle < access.done_cycle)
        bench.board.expect(access.done_cycle == planned, f"read in cycle {access.done_cycle}, "
                           f"{planned} planned")
        bench.board.expect(access.read_data == expected, f"SAMPLE_COUNT in cycle "
                           f"{access.done_cycle} reads {access.read_data}, {expected} expected")
    await bench.wait_played()
    bench.finish()


@cocotb.test()
async def code_store_window_with_fetches(dut):
    """Window reads and writes of one slot while a channel fetches from another."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=21)
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, code_word=1 << 30, carrier=0.0)
    start = bench.samples_taken() + 8
    for channel in range(bench.channel_count):
        config = scenes.channel_for(signal, start, tag=channel, slot=0)
        await bench.setup_channel(channel, config, default_run())
    for channel in range(bench.channel_count):
        await bench.start_channel(channel, timed=True)
    stream(bench, [signal], 1200)

    rng = np.random.default_rng(5)
    words = [int(value) for value in rng.integers(0, 1 << 32, size=regs.CODE_WORDS)]
    await bench.env.wait_cycles(40 * SWEEP)
    for index, value in enumerate(words):
        await bench.write(regs.code_address(9, index), value)
    for index in range(regs.CODE_WORDS):
        await bench.read(regs.code_address(9, index))
    await bench.write(regs.code_address(9, 7), 0, strobe=0b1001)
    value = await bench.read(regs.code_address(9, 7))
    board.expect(value == words[7] & 0x00FFFF00, f"window word after strobes 0x{value:08x}")

    # Every channel advances its chip on sample start + 4 k + 3, and fetches
    # in its own cycle of the sweep that processes it. A window access that
    # arrives in the middle of such a sweep must wait.
    sweeps = bench.epoch.ingress.processing_sweeps()
    for write in (False, True):
        number = start + 3 + 4 * ((bench.number_at(bench.cycle() + 400) - start) // 4)
        sweep = sweeps[number]
        access = make_access(regs.code_address(9, 11), write, 0x600DC0DE, setup_cycle=sweep + 11,
                             expect_error=False, check="value")
        await bench.apb([access])
        board.expect(access.waits > 0, f"window {'write' if write else 'read'} in the fetch sweep "
                     f"of sample {number} at cycle {sweep} did not wait")
    bench.log.info(f"longest code store wait {bench.max_code_waits} cycles")

    await bench.wait_played(2 * SWEEP)
    for channel in range(bench.channel_count):
        await bench.stop_channel(channel)
    await bench.wait_idle(range(bench.channel_count))
    await bench.settle(200)
    bench.check_records()
    bench.finish()


@cocotb.test()
async def change_bits_and_clearing_writes(dut):
    """CHANGE bits set by a forced stage and by a lost flag, kept by writes that
    do not write a 1 to them, and cleared one at a time."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=23)
    await configure(bench, {0: slot})
    await bench.write(regs.IRQ_ENABLE, regs.STATUS_CHANNEL_CHANGE)
    signal = scenes.Signal(slot, chip=60, frac=0, code_word=1 << 30, carrier=0.01, amplitude=2.0)
    last = bench.channel_count - 1
    runs = {0: default_run(auto=0, force_stage=1),
            last: default_run(signal_level=0xFFFFFFFF, demote=1)}
    for channel, run in runs.items():
        config = scenes.channel_for(signal, 16, tag=0x300 + channel, slot=0)
        await bench.setup_channel(channel, config, run)
        await bench.start_channel(channel, timed=True)
    stream(bench, [signal], 300 + 508, noise=0.5, seed=3)
    await bench.settle()
    bench.check_records()
    bits = (1 << 0) | (1 << last)
    change = await bench.read(regs.CHANGE)
    board.expect(change == bits, f"CHANGE 0x{change:06x}, 0x{bits:06x} expected")
    status = await bench.read(regs.STATUS)
    board.expect(status & regs.STATUS_CHANNEL_CHANGE, f"STATUS 0x{status:02x}")
    board.expect(int(dut.irq.value) == 1, "irq_o low with CHANNEL_CHANGE enabled")

    # Writes of zeros and writes without the bit's byte strobed keep the bits
    await bench.write(regs.CHANGE, 0)
    await bench.write(regs.CHANGE, 0xFFFFFF & ~bits)
    await bench.write(regs.CHANGE, 0xFFFFFF, strobe=0b1000)
    board.expect(await bench.read(regs.CHANGE) == bits, "CHANGE cleared by a write of no 1")

    # One bit at a time, then the status bit and the interrupt
    await bench.write(regs.CHANGE, 1 << last, strobe=1 << (last // 8))
    board.expect(await bench.read(regs.CHANGE) == 1, "CHANGE after clearing the last channel")
    await bench.write(regs.CHANGE, 0xFFFFFFFF)
    board.expect(await bench.read(regs.CHANGE) == 0, "CHANGE after clearing every bit")
    await bench.write(regs.STATUS, regs.STATUS_CHANNEL_CHANGE)
    status = await bench.read(regs.STATUS)
    board.expect(not status & regs.STATUS_CHANNEL_CHANGE, f"STATUS 0x{status:02x} after clear")
    await bench.env.wait_cycles(2)
    board.expect(int(dut.irq.value) == 0, "irq_o high after the clears")

    await bench.stop_channel(0)
    await bench.stop_channel(last)
    await bench.wait_idle([0, last])
    await bench.settle(200)
    bench.check_records()
    bench.finish()


@cocotb.test()
async def status_and_change_on_their_cycles(dut):
    """CH_STATUS and CHANGE read in the cycle of each update and in the cycle
    before, for four channels whose dumps meet in the loop processor's queue."""
    bench = await new_bench(dut)
    slot = scenes.slot_config(127, seed=29)
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, chip=60, frac=0, code_word=1 << 30, carrier=0.01, amplitude=2.0)
    last = bench.channel_count - 1

    # Two forced lock stages and a lost flag change on the first update
    runs = {0: default_run(auto=0, force_stage=1), 1: default_run(),
            2: default_run(auto=0, force_stage=1),
            last: default_run(signal_level=0xFFFFFFFF, demote=1)}
    for channel, run in runs.items():
        config = scenes.channel_for(signal, 16, tag=0x400 + channel, slot=0)
        await bench.setup_channel(channel, config, run)
        await bench.start_channel(channel, timed=True)
    stream(bench, [signal], 300 + 2 * 508, noise=0.5, seed=7)

    # The model takes every sample now, so the CHANGE clears bypass it
    events = bench.status_events(bench.last_sample_cycle() + 1)
    bench.board.expect(len(events) == 4 * 3, f"{len(events)} updates, 12 expected")
    bench.board.expect(sum(event.change for event in events) == 3,
                       "three updates with a change expected")
    for plan, event in enumerate(events):
        if plan % len(runs) == 0:
            await bench.write(regs.CHANGE, 0xFFFFFF, setup_cycle=event.cycle - 40, model=False)
        await bench.check_status_cycles(events, event, plan)

    await bench.wait_played()
    await stop_all(bench, list(runs))
    await bench.settle()
    bench.check_records()
    bench.finish()


@cocotb.test()
async def code_store_writes_between_fetches(dut):
    """Window writes, single and back to back, while every channel runs at the
    largest code word. Each channel fetches in one of two sweeps by a fixed
    random choice, so free and fetch cycles alternate irregularly in both."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=24)
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, code_word=1 << 30, carrier=0.0, amplitude=2.0)
    start = bench.samples_taken() + 8
    groups = [int(bit) for bit in np.random.default_rng(7).integers(0, 2, bench.channel_count)]
    for channel in range(bench.channel_count):
        config = scenes.channel_for(signal, start, tag=channel, slot=0,
                                    frac=groups[channel] << 31)
        await bench.setup_channel(channel, config, default_run())
        await bench.start_channel(channel, timed=True)
    stream(bench, [signal], 800, noise=0.5, seed=4)

    # Writes starting in every cycle of the fetch sweeps of both groups
    sweeps = bench.epoch.ingress.processing_sweeps()
    rng = np.random.default_rng(6)
    words = {}
    placed = 0
    for round_index in range(6):
        number = max(start + 8, bench.number_at(bench.cycle() + 4 * SWEEP))
        number += (start - number) % 4
        for offset in (1, 3):
            sweep = sweeps[number + offset]
            accesses = []
            for cycle in range(round_index % 3, SWEEP, 3):
                for position in range(1 + (cycle + round_index) % 3):
                    index = int(rng.integers(0, regs.CODE_WORDS))
                    value = int(rng.integers(0, 1 << 32))
                    accesses.append(make_access(regs.code_address(9, index), True, value,
                                                setup_cycle=sweep + cycle if not position else 0,
                                                expect_error=False))
                    words[index] = value
            await bench.apb(accesses)
            placed += len(accesses)
    board.expect(placed > 40, f"only {placed} window writes placed")
    bench.log.info(f"longest code store wait {bench.max_code_waits} cycles")
    for index in sorted(words):
        value = await bench.read(regs.code_address(9, index))
        board.expect(value == words[index], f"window word {index} reads 0x{value:08x}, "
                     f"0x{words[index]:08x} written")

    await bench.wait_played(2 * SWEEP)
    for channel in range(bench.channel_count):
        await bench.stop_channel(channel)
    await bench.wait_idle(range(bench.channel_count))
    await bench.settle(200)
    bench.check_records()
    bench.finish()
