# =============================================================================
# test_trk_corners.py : code wrap, secondary codes, epoch wrap and word limits
# =============================================================================

import cocotb

import bba_trk_regs as regs
import bba_trk_scenes as scenes
from bba_trk_bench import make_access
from bba_trk_flow import configure, default_run, new_bench, stop_all, stream
from bba_trk_scoreboard import parse_record

PERIOD = 508
SWEEP = 24
WORD = 1 << 32


@cocotb.test()
async def code_and_epoch_corners(dut):
    """Replicas across the code end, secondary transitions inside integrations,
    the epoch counter across 2^32, spacing and code word limits, chips beyond
    the code length set to one, and a carrier ramp on a negative frequency."""
    bench = await new_bench(dut)
    board = bench.board
    primary = scenes.slot_config(127, seed=71, sec_bits=[1, 0, 1, 1, 0])
    long_secondary = scenes.slot_config(131, seed=72,
                                        sec_bits=[(0x9E3779B9 >> bit) & 1 for bit in range(32)])
    await configure(bench, {0: primary, 1: long_secondary}, if_word=scenes.frequency_word(-0.05))

    # Chips at and beyond the code length are never read
    words = regs.code_words(primary.chips)
    await bench.write(regs.code_address(0, 3), words[3] | (1 << 31))
    for index in range(4, regs.CODE_WORDS):
        await bench.write(regs.code_address(0, index), 0xFFFFFFFF)

    near = scenes.Signal(primary, chip=126, frac=WORD - (1 << 28), code_word=(1 << 30) - 777,
                         carrier=-0.0371, phase=0.05, amplitude=2.0, sec_index=4)
    other = scenes.Signal(long_secondary, chip=7, frac=1 << 31, code_word=(1 << 30) - 4321,
                          carrier=0.0123, phase=0.55, amplitude=2.0, sec_index=30)
    start = 20
    cases = [
        # Early and late across the code end, secondary transitions inside N = 2
        (near, 0, dict(), dict(n=2)),
        (near, 0, dict(spacing=0), dict()),
        (near, 0, dict(spacing=1 << 31, pilot=1), dict(n=3)),
        (near, 0, dict(spacing=1 << 30), dict()),
        # Epoch counter through 2^32: E = 2^32 - 1 and 0 are both multiples of 3
        (near, 0, dict(epoch=WORD - 2), dict(n=3)),
        (near, 0, dict(epoch=WORD - 7), dict(n=4)),
        # Code word limits: above 2^30 clips, a large ratio clips the sum
        (near, 0, dict(code_word=0xFFFFFFFF), dict()),
        (near, 0, dict(code_word=1 << 29, ratio=0xFFFFFF,
                       carrier=scenes.frequency_word(0.3)), dict(carrier_open=1)),
        (near, 0, dict(code_word=(1 << 30) - 5000, ratio=0xFFFFFF,
                       carrier=scenes.frequency_word(-0.3)), dict(carrier_open=1)),
        # Carrier ramps up and down from a negative frequency
        (near, 0, dict(rate=(1 << 23) - 1), dict(carrier_open=1)),
        (near, 0, dict(rate=-(1 << 23)), dict(carrier_open=1)),
        # 32-chip secondary code, data and pilot, and a last secondary index
        (other, 1, dict(), dict(n=2)),
        (other, 1, dict(pilot=1, sec_index=31), dict()),
    ]
    for channel, (signal, slot_index, fields, run) in enumerate(cases):
        config = scenes.channel_for(signal, start, tag=0xE0 + channel, slot=slot_index,
                                    carrier_error=1e-5 * (channel % 5))
        for key, value in fields.items():
            setattr(config, key, value)
        await bench.setup_channel(channel, config, default_run(**run))
        await bench.start_channel(channel, timed=True)
    stream(bench, [near, other], 10 * PERIOD, noise=0.6, seed=11)
    await bench.wait_played()
    await stop_all(bench, range(len(cases)))
    await bench.settle()
    bench.check_records()

    records = [parse_record(beats) for beats in bench.seen_records()]
    dumps = [fields for fields in records if fields["kind"] == 0]
    epochs = sorted({fields["epoch"] for fields in dumps if fields["channel"] == 4})
    board.expect(WORD - 1 in epochs and 0 in epochs,
                 f"channel 4 dumps at epochs {epochs}, 2^32 - 1 and 0 expected")
    sec_indices = {fields["sec_index"] for fields in dumps if fields["channel"] == 11}
    board.expect(len(sec_indices) > 1, f"channel 11 secondary indices {sec_indices}")
    periods = [fields["dump_sample"] for fields in dumps if fields["channel"] == 6]
    board.expect(all(later - earlier == PERIOD for earlier, later in zip(periods, periods[1:])),
                 f"channel 6 with a clipped code word dumps at {periods}")
    bench.finish()


@cocotb.test()
async def stopped_code_and_late_aiding(dut):
    """A code word of 0 never dumps, until an aiding offset moves the code."""
    bench = await new_bench(dut)
    slot = scenes.slot_config(127, seed=73)
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, chip=10, frac=0, code_word=0, carrier=0.02, amplitude=2.0)
    config = scenes.channel_for(signal, 16, tag=0xEF, slot=0)
    await bench.setup_channel(0, config, default_run())
    await bench.start_channel(0, timed=True)
    stream(bench, [signal], 4 * PERIOD, noise=1.0, seed=12)
    await bench.env.wait_until(bench.epoch.samples[PERIOD][0])
    for address, value in ((regs.AID_CARRIER, scenes.frequency_word(0.02)), (regs.AID_RATE, 0),
                           (regs.AID_CODE, 1 << 30), (regs.AID_TIME, 2 * PERIOD)):
        await bench.write(address, value)
    await bench.command(0, regs.COMMAND_AID)
    await bench.wait_played()
    await stop_all(bench, [0])
    await bench.settle()
    bench.check_records()
    dumps = [fields for fields in map(parse_record, bench.seen_records()) if fields["kind"] == 0]
    bench.board.expect(dumps and min(fields["dump_sample"] for fields in dumps) >= 2 * PERIOD,
                       "a dump before the aiding moved the code")
    bench.finish()


def sweep_after(bench, cycle: int) -> int:
    """First sweep start at or after cycle."""
    first = bench.epoch.first_cycle
    return first + -(-(cycle - first) // SWEEP) * SWEEP


@cocotb.test()
async def stop_before_start_sample_processed(dut):
    """Stops whose access phase follows the start sample at the port but comes
    before the channel processes it: channel 23 late in a sweep, and channel 0
    with its start sample behind three others in the input FIFO. Each start
    sample is an epoch, so its one-sample dump precedes the STOPPED record."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=74)
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, chip=126, frac=WORD - (1 << 29), code_word=1 << 30,
                           carrier=0.011, phase=0.3, amplitude=2.5)

    # Regular samples up to 59, a burst of four from 60 just before a sweep
    # starts, and regular samples again once the FIFO has drained
    late_start, burst_start = 40, 60
    first_cycle = bench.cycle() + 1500
    cycles = [first_cycle + SWEEP * index for index in range(burst_start)]
    burst = sweep_after(bench, cycles[-1] + 3 * SWEEP) - 1
    cycles += [burst + index for index in range(4)]
    cycles += [burst + 6 * SWEEP + SWEEP * index for index in range(40)]
    i_values, q_values = scenes.samples([signal], 0, len(cycles), 0.4, 13)
    bench.play(cycles, i_values, q_values)
    board.expect(not any(sample[4] for sample in bench.epoch.samples),
                 "the stream loses a sample by the FIFO rules")
    fifo_start = burst_start + 3

    for channel, start in ((23, late_start), (0, fifo_start)):
        config = scenes.channel_for(signal, start, tag=0xE800 + channel, slot=0, chip=126,
                                    frac=WORD - (1 << 29), sec_index=0)
        await bench.setup_channel(channel, config, default_run())
        await bench.start_channel(channel, timed=True)

    # Each stop's access phase is the cycle after its start sample is taken
    sweeps = bench.epoch.ingress.processing_sweeps()
    for channel, start in ((23, late_start), (0, fifo_start)):
        taken = bench.epoch.samples[start][0]
        board.expect(sweeps[start] + channel > taken + 1,
                     f"channel {channel} processes sample {start} at cycle "
                     f"{sweeps[start] + channel}, before the stop")
        stop = make_access(regs.channel_register(channel, regs.CH_COMMAND), True,
                           regs.COMMAND_STOP, setup_cycle=taken, expect_error=False)
        await bench.apb([stop])
        board.expect(stop.done_cycle == taken + 1 and stop.count == start + 1,
                     f"channel {channel}: stop in cycle {stop.done_cycle} with C {stop.count}, "
                     f"cycle {taken + 1} and C {start + 1} planned")

    await bench.wait_played()
    await bench.wait_idle([0, 23])
    await bench.settle()
    bench.check_records()
    records = [parse_record(beats) for beats in bench.seen_records()]
    for channel, start in ((23, late_start), (0, fifo_start)):
        own = [(fields["kind"], fields.get("dump_sample", fields.get("stop_sample")))
               for fields in records if fields["channel"] == channel]
        board.expect(own == [(0, start), (1, start + 1)],
                     f"channel {channel} records {own}, a dump of sample {start} and a "
                     f"STOPPED record with C {start + 1} expected")
    bench.finish()


@cocotb.test()
async def zero_input_dll_denominator(dut):
    """Samples of zero give all-zero sums, so the DLL denominator is zero and
    every discriminator is zero, with closed loops on data and pilot channels."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=75)
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, chip=9, frac=1 << 31, code_word=(1 << 30) - 3000,
                           carrier=0.02, amplitude=0.0)
    for channel in (0, 1):
        config = scenes.channel_for(signal, 16, tag=0xEA + channel, slot=0, pilot=channel)
        await bench.setup_channel(channel, config, default_run(n=1 + channel))
        await bench.start_channel(channel, timed=True)
    stream(bench, [signal], 3 * PERIOD + 50)
    await bench.wait_played()
    await stop_all(bench, [0, 1])
    await bench.settle()
    bench.check_records()
    dumps = [fields for fields in map(parse_record, bench.seen_records()) if fields["kind"] == 0]
    board.expect(len(dumps) >= 4, f"{len(dumps)} dumps")
    for fields in dumps:
        sums = [fields[name] for name in ("ie", "qe", "ip", "qp", "il", "ql")]
        board.expect(sums == [0] * 6 and fields["dll"] == 0 and fields["pll"] == 0,
                     f"channel {fields['channel']} dump {fields['dump_sample']}: sums {sums}, "
                     f"DLL {fields['dll']}, PLL {fields['pll']}")
    bench.finish()
