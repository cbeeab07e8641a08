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


# =============================================================================
# Stop during an empty sweep
# =============================================================================
# (channels stopped, cycle of sample n in its sweep, cycles from sample n to
# each stop's access phase)
EMPTY_SWEEP_STOPS = [
    ((2,), 0, (1,)),
    ((20,), 1, (1,)),
    ((0,), 0, (1,)),
    ((1,), 0, (1,)),
    ((7,), 5, (1,)),
    ((12,), 2, (10,)),
    ((23,), 20, (2,)),
    ((3, 21), 0, (1, 3)),
]
EMPTY_SWEEP_FIRST = 1100
EMPTY_SWEEP_SPACING = 36
REGULAR_PHASE = 9


@cocotb.test()
async def stop_during_empty_sweep(dut):
    """A stop accepted while a sweep runs empty, after sample n arrived in that
    sweep, so C = n + 1. Sample n is the stopping channel's epoch, so its dump
    must come before the STOPPED record, whether the channel's cycle of the
    empty sweep lies before, at or after the stop."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=76, sec_bits=[0, 1, 1])
    await configure(bench, {0: slot})

    # One signal per case, its epochs on sample n and every PERIOD before it
    numbers = [EMPTY_SWEEP_FIRST + EMPTY_SWEEP_SPACING * index
               for index in range(len(EMPTY_SWEEP_STOPS))]
    signals = [scenes.Signal(slot, chip=0, frac=0, code_word=1 << 30,
                             carrier=0.004 + 0.0021 * index, phase=0.13 * index, amplitude=0.9,
                             reference=number - 2 * PERIOD + 1)
               for index, number in enumerate(numbers)]
    start = 24
    for index, (channels, _, _) in enumerate(EMPTY_SWEEP_STOPS):
        for channel in channels:
            config = scenes.channel_for(signals[index], start, tag=0xE900 + channel, slot=0,
                                        carrier_error=2e-5 * (channel % 3), pilot=channel % 2)
            await bench.setup_channel(channel, config, default_run(code_open=1))
            await bench.start_channel(channel, timed=True)

    # Regular samples, each taken by the next sweep, with one sweep left empty
    # before every sample n
    phase_of = {number: phase for number, (_, phase, _) in zip(numbers, EMPTY_SWEEP_STOPS)}
    total = numbers[-1] + 60
    sweep = sweep_after(bench, bench.cycle() + 300)
    cycles = []
    for number in range(total):
        if number in phase_of:
            sweep += SWEEP
        cycles.append(sweep + phase_of.get(number, REGULAR_PHASE))
        sweep += SWEEP
    i_values, q_values = scenes.samples(signals, 0, total, 0.5, 14)
    bench.play(cycles, i_values, q_values)

    sweeps = bench.epoch.ingress.processing_sweeps()
    carried = set(sweeps)
    for number, (_, phase, _) in zip(numbers, EMPTY_SWEEP_STOPS):
        empty = cycles[number] - phase
        board.expect(empty not in carried and sweeps[number] == empty + SWEEP,
                     f"sample {number} does not follow an empty sweep at cycle {empty}")

    for number, (channels, phase, delays) in zip(numbers, EMPTY_SWEEP_STOPS):
        empty = cycles[number] - phase
        stops = [make_access(regs.channel_register(channel, regs.CH_COMMAND), True,
                             regs.COMMAND_STOP, setup_cycle=cycles[number] + delay - 1,
                             expect_error=False)
                 for channel, delay in zip(channels, delays)]
        await bench.apb(stops)
        for channel, delay, stop in zip(channels, delays, stops):
            board.expect(stop.done_cycle == cycles[number] + delay and stop.count == number + 1,
                         f"channel {channel}: stop in cycle {stop.done_cycle} with C "
                         f"{stop.count}, cycle {cycles[number] + delay} and C {number + 1} "
                         f"planned")
            bench.log.info(f"channel {channel}: empty sweep at cycle {empty}, sample {number} "
                           f"in its cycle {phase}, stop in its cycle {stop.done_cycle - empty}")

    await bench.wait_played()
    stopped = [channel for channels, _, _ in EMPTY_SWEEP_STOPS for channel in channels]
    await bench.wait_idle(stopped)
    await bench.settle()
    bench.check_records()

    records = [parse_record(beats) for beats in bench.seen_records()]
    for number, (channels, _, _) in zip(numbers, EMPTY_SWEEP_STOPS):
        for channel in channels:
            own = [(fields["kind"], fields.get("dump_sample", fields.get("stop_sample")))
                   for fields in records if fields["channel"] == channel]
            board.expect(own[-2:] == [(0, number), (1, number + 1)],
                         f"channel {channel} ends with records {own[-2:]}, a dump of sample "
                         f"{number} and a STOPPED record with C {number + 1} expected")
    bench.finish()


# =============================================================================
# Largest lead behind lost samples
# =============================================================================
LEAD_LIMIT = (1 << 31) - 128
LOSS_CYCLES = 480
LOSS_AGE_MIN = 100


def oldest_in_flight(ingress, sweeps, channel: int, cycle: int):
    """C of an access phase in cycle, and how far the oldest sample that
    channel has yet to see at that point lies behind it."""
    count = ingress.count_before(cycle)
    ages = [count - number for number, (taken, sweep) in enumerate(zip(ingress.cycles, sweeps))
            if sweep is not None and taken < cycle and sweep + channel > cycle]
    return count, max(ages, default=0)


@cocotb.test()
async def largest_lead_behind_lost_samples(dut):
    """Timed starts and aiding commits written while the input FIFO is full and
    samples are lost, each when the oldest sample its channel has yet to see
    is about 120 behind C. A lead of 2^31 - 128 is accepted and never matches
    such a sample, and longer leads are refused."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=77)
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, chip=3, frac=1 << 30, code_word=1 << 30, carrier=0.017,
                           phase=0.4, amplitude=2.0)

    # Channel 22 runs through the losses, channels 23, 21 and 20 wait IDLE. An
    # early start on channel 23 dumps at once, because it begins at the code end.
    aided, pending = 22, 23
    await bench.setup_channel(aided, scenes.channel_for(signal, 16, tag=0xEA22, slot=0),
                              default_run(code_open=1))
    await bench.start_channel(aided, timed=True)
    for channel in (pending, 21, 20):
        config = scenes.channel_for(signal, 0, tag=0xEA00 + channel, slot=0, chip=126,
                                    frac=0xF0000000, sec_index=0)
        await bench.setup_channel(channel, config, default_run())

    # Regular samples, a sample in every cycle, a pause to drain, regular again.
    # The first cycle of each sweep is left out, so the ages here do not hang
    # on the loss rule of that cycle, which has a test of its own.
    before, after = 700, 1200
    first = sweep_after(bench, bench.cycle() + 300) + REGULAR_PHASE
    cycles = [first + SWEEP * index for index in range(before)]
    loss_start = sweep_after(bench, cycles[-1] + SWEEP)
    cycles += [loss_start + index for index in range(LOSS_CYCLES) if index % SWEEP]
    resume = sweep_after(bench, cycles[-1] + 6 * SWEEP) + REGULAR_PHASE
    cycles += [resume + SWEEP * index for index in range(after)]
    i_values, q_values = scenes.samples([signal], 0, len(cycles), 0.6, 15)
    bench.play(cycles, i_values, q_values)
    lost = bench.epoch.lost_numbers()
    board.expect(len(lost) > LOSS_CYCLES // 2, f"only {len(lost)} samples lost")

    # Each command when its channel has the oldest sample still ahead of it
    probes = [
        ("start", pending, LEAD_LIMIT, False),
        ("start", 21, LEAD_LIMIT + 1, True),
        ("start", 20, (1 << 31) - 8, True),
        ("aid", aided, LEAD_LIMIT, False),
        ("aid", aided, LEAD_LIMIT + 1, True),
        ("aid", aided, (1 << 31) - 8, True),
    ]
    ingress = bench.epoch.ingress
    sweeps = ingress.processing_sweeps()
    window = 2 * SWEEP
    plan = []
    for index, (kind, channel, lead, refused) in enumerate(probes):
        # Four spare cycles keep an aiding commit's AID_TIME write clear of
        # the previous command
        low = loss_start + 5 * SWEEP + window * index + 4
        cycle = max(range(low, low + window - 4),
                    key=lambda cycle: oldest_in_flight(ingress, sweeps, channel, cycle)[1])
        count, age = oldest_in_flight(ingress, sweeps, channel, cycle)
        board.expect(age >= LOSS_AGE_MIN, f"{kind} on channel {channel} in cycle {cycle}: "
                     f"oldest sample in flight only {age} behind C")
        plan.append((kind, channel, lead, refused, cycle, count, age))

    # Start times are written ahead, while the channels are IDLE
    for kind, channel, lead, _, _, count, _ in plan:
        if kind == "start":
            await bench.write(regs.channel_register(channel, regs.CH_START_TIME),
                              regs.word(count + lead))
    for address, value in ((regs.AID_CARRIER, scenes.frequency_word(0.05)),
                           (regs.AID_RATE, 1 << 20), (regs.AID_CODE, regs.word(-(1 << 28)))):
        await bench.write(address, value)

    for kind, channel, lead, refused, cycle, count, age in plan:
        command = make_access(regs.channel_register(channel, regs.CH_COMMAND), True,
                              regs.COMMAND_START | regs.COMMAND_TIMED if kind == "start"
                              else regs.COMMAND_AID, setup_cycle=cycle - 1,
                              expect_error=refused)
        accesses = [command]
        if kind == "aid":
            accesses.insert(0, make_access(regs.AID_TIME, True, regs.word(count + lead),
                                           setup_cycle=cycle - 3, expect_error=False))
        await bench.apb(accesses)
        board.expect(command.done_cycle == cycle and command.count == count,
                     f"{kind} on channel {channel} in cycle {command.done_cycle} with C "
                     f"{command.count}, cycle {cycle} and C {count} planned")
        bench.log.info(f"{kind} on channel {channel} with lead {lead:#x} at C {count}, oldest "
                       f"sample {age} behind: PSLVERR {int(command.error)}")

    status = await bench.read(regs.STATUS, check=None)
    board.expect(status & regs.STATUS_SAMPLE_LOST, f"SAMPLE_LOST clear, STATUS 0x{status:02x}")

    # The started channel stays PENDING through the rest of the stream
    for number in range(bench.number_at(bench.cycle()) + 100, len(cycles), 100):
        await bench.env.wait_until(cycles[number])
        state = regs.status_fields(await bench.read(regs.channel_register(pending,
                                                                          regs.CH_STATUS)))
        board.expect(state["state"] == regs.STATE_PENDING,
                     f"channel {pending} in state {state['state']} at sample {number}")
        await bench.read(regs.channel_register(aided, regs.CH_STATUS))
    await bench.wait_played()

    # Channels 21 and 20 are IDLE unless a refused start was taken
    for channel in (21, 20):
        if await bench.channel_state(channel) != regs.STATE_IDLE:
            await bench.stop_channel(channel, expect_error=None)
    await stop_all(bench, [aided, pending])
    await bench.wait_idle([21, 20])
    await bench.settle()
    bench.check_records()

    records = [parse_record(beats) for beats in bench.seen_records()]
    kinds = [fields["kind"] for fields in records if fields["channel"] == pending]
    board.expect(kinds == [1], f"channel {pending} records of kinds {kinds}, one STOPPED only")
    # With the code loop open and no ratio, only an applied commit moves the
    # dumps. Its negative code offset slows the code, since a faster one clips.
    resumed = [fields["dump_sample"] for fields in records
               if fields["channel"] == aided and fields["kind"] == 0 and fields["dump_sample"]
               > lost[-1]]
    board.expect(len(resumed) >= 2 and all(later - earlier == PERIOD for earlier, later
                                           in zip(resumed, resumed[1:])),
                 f"channel {aided} dumps after the losses at {resumed}, every {PERIOD} expected")
    bench.finish()


# =============================================================================
# Loss in the first cycle of a sweep
# =============================================================================
@cocotb.test()
async def loss_in_sweep_start_cycle(dut):
    """With four samples in the input FIFO, a sample arriving in the first
    cycle of a sweep is lost although the sweep takes one in that cycle, and
    the sample of the next cycle is kept. A sample in the last cycle before
    the sweep is lost as well, and so is one that arrives once the FIFO has
    filled again. The stream is zero apart from the samples around each loss,
    so every dump shows which of them were processed."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=78)
    await configure(bench, {0: slot})
    silent = scenes.Signal(slot, chip=5, frac=0, code_word=1 << 30, amplitude=0.0)
    for channel in (0, 11, 23):
        config = scenes.channel_for(silent, 8, tag=0xEB00 + channel, slot=0, carrier=0)
        await bench.setup_channel(channel, config, default_run(carrier_open=1, code_open=1))
        await bench.start_channel(channel, timed=True)

    # Four samples fill the FIFO after an empty sweep, then the samples around
    # the next sweep start at the given offsets, each with its own value
    events = [
        [(SWEEP, 7, 0), (SWEEP + 1, 0, -8)],
        [(SWEEP - 1, -6, 2), (SWEEP, 3, 5), (SWEEP + 1, -2, -7)],
        [(SWEEP, 5, -3), (SWEEP + 1, 7, 7), (SWEEP + 2, -8, 1)],
    ]
    cycles, i_values, q_values = [], [], []
    sweep = sweep_after(bench, bench.cycle() + 300)
    for index, event in enumerate(events):
        quiet = 2 * PERIOD if index else 40
        cycles += [sweep + REGULAR_PHASE + SWEEP * step for step in range(quiet)]
        sweep += SWEEP * (quiet + 1)
        cycles += [sweep + offset for offset in range(1, 5)]
        i_values += [0] * (quiet + 4)
        q_values += [0] * (quiet + 4)
        for offset, i, q in event:
            cycles.append(sweep + offset)
            i_values.append(i)
            q_values.append(q)
        sweep += 8 * SWEEP
    tail = 2 * PERIOD
    cycles += [sweep + REGULAR_PHASE + SWEEP * step for step in range(tail)]
    i_values += [0] * tail
    q_values += [0] * tail
    bench.play(cycles, i_values, q_values)

    lost = bench.epoch.lost_numbers()
    bench.log.info(f"samples lost by the FIFO rules: {lost}")
    board.expect(len(lost) == 5, f"{len(lost)} samples lost by the FIFO rules, 5 planned")

    await bench.wait_played()
    await stop_all(bench, [0, 11, 23])
    await bench.settle()
    bench.check_records()
    status = await bench.read(regs.STATUS, check=None)
    board.expect(status & regs.STATUS_SAMPLE_LOST, f"SAMPLE_LOST clear, STATUS 0x{status:02x}")
    bench.finish()
