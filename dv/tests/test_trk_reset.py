# =============================================================================
# test_trk_reset.py : reset in mid-traffic and the first cycle after it
# =============================================================================

import cocotb

import bba_trk_regs as regs
import bba_trk_scenes as scenes
from bba_trk_bench import make_access
from bba_trk_flow import configure, default_run, new_bench, read_all, stop_all, stream

SWEEP = 24
PERIOD = 508


async def wait_for_sample(bench, number: int):
    await bench.env.wait_until(bench.epoch.samples[number][0] + 1)


async def start_channels(bench, signal, channels, start: int, slot: int = 0):
    for channel in channels:
        config = scenes.channel_for(signal, start + 13 * channel, tag=0x7E00 + channel,
                                    slot=slot, carrier_error=1e-5 * channel, pilot=channel % 2)
        await bench.setup_channel(channel, config, default_run(n=1 + channel % 3))
        await bench.start_channel(channel, timed=True)


@cocotb.test()
async def reset_in_mid_traffic(dut):
    """Reset while channels dump and records leave under backpressure. In the
    first cycle after it an APB write completes and a sample is counted; every
    register is back at reset, the code store keeps its chips and the slots
    must be programmed again."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=91)
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, chip=77, frac=3 << 29, code_word=(1 << 30) - 2500,
                           carrier=0.017, phase=0.33, amplitude=2.0)
    channels = range(8)
    await start_channels(bench, signal, channels, 16)
    bench.env.set_ready_pattern([1, 0, 0, 0, 0, 0, 0, 1, 0, 0])
    stream(bench, [signal], 3 * PERIOD + 60, noise=0.9, seed=15)

    # Reset while samples arrive and records are queued and leaving. The
    # samples that reach the port in reset are not taken.
    await wait_for_sample(bench, 3 * PERIOD + 40)
    assert_cycle = bench.epoch.samples[3 * PERIOD + 50][0] + 5
    first = bench.program_reset(assert_cycle, assert_cycle + 300)
    board.expect(len(bench.epochs[-2].samples) == 3 * PERIOD + 51 and not bench.epoch.samples,
                 "samples in reset were taken by the bookkeeping")

    # A sample and a write in the first cycle after the reset
    bench.play([first], [3], [-4])
    accesses = [make_access(regs.WATERMARK, True, 77, setup_cycle=first - 1, expect_error=False),
                make_access(regs.SAMPLE_COUNT, False, expect_error=False, check="value"),
                make_access(regs.WATERMARK, False, expect_error=False, check="value")]
    await bench.apb(accesses)
    board.expect(accesses[0].done_cycle == first, f"first write completed in cycle "
                 f"{accesses[0].done_cycle}, {first} is the first cycle after reset")
    board.expect(accesses[1].read_data == 1, f"SAMPLE_COUNT {accesses[1].read_data} after the "
                 f"sample of the first cycle")
    board.expect(accesses[2].read_data == 77, f"WATERMARK {accesses[2].read_data}")
    board.expect(int(dut.tvalid.value) == 0, "a record leaves right after reset")
    bench.env.set_ready_pattern(None)

    # Every register at reset, the code store kept, slots cleared
    count = bench.channel_count
    addresses = regs.register_addresses(count)
    expected = {address: regs.reset_value(address, count) for address in addresses}
    expected[regs.WATERMARK] = 77
    await read_all(bench, addresses, expected, "after reset")
    words = regs.code_words(slot.chips)
    for index, word in enumerate(words):
        value = await bench.read(regs.code_address(0, index))
        board.expect(value == word, f"code word {index} 0x{value:08x} after reset, 0x{word:08x} "
                     f"written before")
    later = scenes.Signal(slot, chip=5, frac=1 << 28, code_word=(1 << 30) - 800,
                          carrier=-0.006, phase=0.1, amplitude=2.0, reference=1)
    config = scenes.channel_for(later, 40, tag=0x7F00, slot=0)
    await bench.setup_channel(0, config, default_run())
    await bench.start_channel(0, timed=True, expect_error=True)

    # Only the slot registers again, then a run on the kept chips
    await bench.write(regs.slot_register(0, regs.SLOT_CFG),
                      regs.slot_cfg_word(slot.length, slot.sec_length))
    await bench.write(regs.slot_register(0, regs.SLOT_SEC_CODE), slot.sec_code)
    await configure(bench, {})
    await start_channels(bench, later, range(4), 40)
    status = regs.status_fields(await bench.read(regs.channel_register(3, regs.CH_STATUS)))
    board.expect(status["generation"] == 1, f"generation {status['generation']} after reset")
    stream(bench, [later], 3 * PERIOD, noise=0.9, seed=16)
    await bench.wait_played()
    await stop_all(bench, range(4))
    await bench.settle()
    summaries = bench.check_records()
    board.expect(summaries[0]["matched"] > 8, f"only {summaries[0]['matched']} records before "
                 f"the reset")
    bench.finish()


@cocotb.test()
async def reset_with_full_fifo_and_stopping_channel(dut):
    """Reset with samples in the input FIFO and a channel STOPPING: afterwards
    no channel is active, the count starts at zero and no stale record leaves."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=92)
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, chip=1, frac=1 << 30, code_word=(1 << 30) - 100,
                           carrier=0.001, amplitude=2.0)
    await start_channels(bench, signal, range(3), 16)
    stream(bench, [signal], PERIOD + 100, noise=1.0, seed=17)
    await bench.wait_played()

    # A burst fills the FIFO, a stop waits for the samples in it, and the reset
    # lands before they are all processed
    sweep_base = bench.epoch.first_cycle
    burst = sweep_base + ((bench.cycle() + 100 - sweep_base) // SWEEP + 1) * SWEEP
    bench.play([burst + index for index in range(4)], [1, 2, 3, 4], [-1, -2, -3, -4])
    stop = make_access(regs.channel_register(2, regs.CH_COMMAND), True, regs.COMMAND_STOP,
                       setup_cycle=burst + 5, expect_error=False)
    await bench.apb([stop])
    first = bench.program_reset(burst + 40, burst + 45)
    await bench.env.wait_until(first + 1)
    board.expect(await bench.read(regs.ACTIVE) == 0, "a channel is active after reset")
    board.expect(await bench.read(regs.SAMPLE_COUNT) == 0, "SAMPLE_COUNT not zero after reset")
    board.expect(await bench.read(regs.RECORD_STATUS, check=None) == 0,
                 "record FIFO not empty after reset")
    await bench.env.wait_cycles(8 * SWEEP)
    bench.collect()
    board.expect(not bench.epoch.beats, "a record left after the reset")
    await configure(bench, {0: slot})
    await start_channels(bench, signal, range(2), 8)
    stream(bench, [signal], PERIOD + 60, noise=1.0, seed=18)
    await bench.wait_played()
    await stop_all(bench, range(2))
    await bench.settle()
    bench.check_records()
    bench.finish()


@cocotb.test()
async def reads_in_first_cycle_after_reset(dut):
    """Run-time, status and code store registers written or changed in traffic
    read their reset values from the first cycle after a reset, in one burst."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=93)
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, chip=30, frac=1 << 31, code_word=(1 << 30) - 1200,
                           carrier=-0.008, amplitude=2.0)
    last = bench.channel_count - 1
    await start_channels(bench, signal, (0, 1), 16)
    for offset, value in ((regs.CH_LOOP, regs.loop_word(n=7, auto=False, force_stage=1,
                                                        code_open=True, filter_shift=9)),
                          (regs.CH_LOCK, 0x00A0B0C0), (regs.CH_FREQ_LEVEL, 0x1234),
                          (regs.CH_SIGNAL_LEVEL, 0x89ABCDEF)):
        await bench.write(regs.channel_register(last, offset), value)
    await bench.write(regs.IRQ_ENABLE, regs.STATUS_ALL)
    stream(bench, [signal], PERIOD + 200, noise=0.9, seed=19)
    await wait_for_sample(bench, PERIOD + 100)

    # Reset with samples still arriving, then the burst from the first cycle
    assert_cycle = bench.cycle() + 20
    first = bench.program_reset(assert_cycle, assert_cycle + 40)
    addresses = [regs.channel_register(last, regs.CH_LOOP),
                 regs.channel_register(last, regs.CH_LOCK),
                 regs.channel_register(last, regs.CH_FREQ_LEVEL),
                 regs.channel_register(last, regs.CH_SIGNAL_LEVEL),
                 regs.channel_register(0, regs.CH_STATUS), regs.channel_register(0, regs.CH_LOOP),
                 regs.STATUS, regs.IRQ_ENABLE, regs.CHANGE, regs.ACTIVE, regs.RECORD_STATUS,
                 regs.SAMPLE_COUNT, regs.ID, regs.slot_register(0, regs.SLOT_CFG),
                 regs.profile_register(1, 0), regs.code_address(0, 0)]
    accesses = [make_access(address, False, setup_cycle=first - 1 if index == 0 else 0,
                            expect_error=False, check="value")
                for index, address in enumerate(addresses)]
    await bench.apb(accesses)
    board.expect(accesses[0].done_cycle == first, f"first read completed in cycle "
                 f"{accesses[0].done_cycle}, {first} is the first cycle after reset")
    count = bench.channel_count
    expected = {address: regs.reset_value(address, count) for address in addresses}
    expected[regs.code_address(0, 0)] = regs.code_words(slot.chips)[0]
    for access in accesses:
        value = expected[access.address]
        if value is not None:
            board.expect(access.read_data == value, f"0x{access.address:04x} reads "
                         f"0x{access.read_data:08x} in cycle {access.done_cycle}, "
                         f"0x{value:08x} expected")
    board.expect(int(dut.irq.value) == 0, "irq_o high after reset")

    # The block runs normally afterwards
    await configure(bench, {0: slot})
    await start_channels(bench, signal, (0, 1), bench.samples_taken() + 16)
    stream(bench, [signal], PERIOD + 60, noise=0.9, seed=20)
    await bench.wait_played()
    await stop_all(bench, (0, 1))
    await bench.settle()
    bench.check_records()
    bench.finish()
