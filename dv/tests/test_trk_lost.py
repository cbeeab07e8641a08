# =============================================================================
# test_trk_lost.py : input overflow against starts, aiding and loop updates
# =============================================================================

import cocotb

import bba_trk_regs as regs
import bba_trk_scenes as scenes
from bba_trk_flow import configure, default_run, new_bench, stop_all
from bba_trk_scoreboard import parse_record

SWEEP = 24
PERIOD = 508
UPDATE_DELAY = 128
BURST = 5
DRAIN_CYCLES = 5 * SWEEP


def play_until(bench, signals, last: int, lose=(), noise: float = 0.8, seed: int = 0):
    """Samples up to number last at 24-cycle spacing, losing each number in lose.

    A lost number is the fifth of five samples in consecutive cycles from a
    sweep start, with the FIFO empty before them. The stream then pauses
    until the FIFO has drained.
    """
    first = bench.samples_taken()
    i_values, q_values = scenes.samples(signals, first, last + 1 - first, noise, seed)
    sweep_base = bench.epoch.first_cycle
    burst_starts = {target - BURST + 1: target for target in lose}
    cycle = bench.next_free_cycle(margin=60)
    cycles = []
    number = first
    while number <= last:
        if number in burst_starts:
            sweep = sweep_base + ((cycle + DRAIN_CYCLES - sweep_base) // SWEEP + 1) * SWEEP
            cycles += [sweep + index for index in range(BURST)]
            number += BURST
            cycle = sweep + BURST - 1 + DRAIN_CYCLES
            continue
        cycles.append(cycle)
        cycle += SWEEP
        number += 1
    bench.play(cycles, i_values, q_values)
    for target in lose:
        samples = bench.epoch.samples
        bench.board.expect(samples[target][4] and not any(sample[4] for sample in
                                                          samples[target - BURST + 1:target]),
                           f"the stream does not lose sample {target} alone by the FIFO rules")


async def first_dump_after(bench, signals, after: int, chunk: int = 40) -> int:
    """Play in short runs until channel 0 dumps after sample after; return that dump."""
    while True:
        play_until(bench, signals, bench.samples_taken() + chunk - 1, seed=bench.samples_taken())
        await bench.wait_played()
        dumps = [fields["dump_sample"] for fields in bench.model_records()
                 if fields["channel"] == 0 and fields["kind"] == 0 and
                 fields["dump_sample"] > after]
        if dumps:
            return dumps[0]


@cocotb.test()
async def overflow_loses_start_aiding_and_update_samples(dut):
    """Bursts lose a timed start's sample, an aiding commit's sample and the
    effective samples of two loop updates. Each applies on the next sample
    the channel processes, and the records go on normally."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=61)
    await configure(bench, {0: slot})
    await bench.write(regs.IRQ_ENABLE, regs.STATUS_SAMPLE_LOST)
    signal = scenes.Signal(slot, chip=40, frac=5 << 28, code_word=(1 << 30) - 20000,
                           carrier=0.0021, phase=0.4, amplitude=2.5)

    # Channels 0 and 1 run closed loops from sample 16
    first_samples = {0: 16, 1: 16}
    for channel in (0, 1):
        config = scenes.channel_for(signal, 16, tag=0xD0 + channel, slot=0, carrier_error=2e-5,
                                    pilot=channel)
        await bench.setup_channel(channel, config, default_run())
        await bench.start_channel(channel, timed=True)
    dump = await first_dump_after(bench, [signal], 0)

    # Channel 2 starts on a lost sample and channel 1 aids on another
    start = dump + UPDATE_DELAY + 300
    aid_time = dump + UPDATE_DELAY + 150
    config = scenes.channel_for(signal, start + 1, tag=0xD2, slot=0, carrier_error=-1e-5)
    config.start_time = start
    first_samples[2] = start + 1
    await bench.setup_channel(2, config, default_run(n=2))
    await bench.start_channel(2, timed=True)
    for address, value in ((regs.AID_CARRIER, scenes.frequency_word(signal.carrier)),
                           (regs.AID_RATE, 0), (regs.AID_CODE, regs.word(-700)),
                           (regs.AID_TIME, aid_time)):
        await bench.write(address, value)
    await bench.command(1, regs.COMMAND_AID)
    play_until(bench, [signal], start + 60, lose=[dump + UPDATE_DELAY, aid_time, start], seed=1)
    await bench.wait_played()
    status = await bench.read(regs.STATUS, check=None)
    board.expect(status & regs.STATUS_SAMPLE_LOST, f"STATUS 0x{status:02x} without SAMPLE_LOST")
    board.expect(int(dut.irq.value) == 1, "irq_o low with SAMPLE_LOST enabled")

    # The next dump's update sample is lost as well, then the stream runs normally
    dump = await first_dump_after(bench, [signal], dump)
    play_until(bench, [signal], dump + 5 * PERIOD, lose=[dump + UPDATE_DELAY], seed=2)
    await bench.wait_played()
    await stop_all(bench, range(3))
    await bench.settle()
    bench.check_records()

    # Every integration that processed a gap-marked sample carries SAMPLE_LOST
    records = [parse_record(beats) for beats in bench.seen_records()]
    marks = [number + 1 for number in bench.epoch.lost_numbers()]
    board.expect(len(marks) == 4, f"{len(marks)} samples lost, 4 planned")
    for channel, first in first_samples.items():
        own = [fields for fields in records if fields.get("channel") == channel and
               fields["kind"] == 0]
        board.expect(len(own) >= 2, f"channel {channel}: {len(own)} dumps")
        previous = first - 1
        for fields in own:
            dump_sample = fields["dump_sample"]
            expected = any(previous < mark <= dump_sample for mark in marks)
            board.expect(fields["sample_lost"] == int(expected),
                         f"channel {channel} dump {dump_sample}: SAMPLE_LOST "
                         f"{fields['sample_lost']}, gap marks {marks}")
            previous = dump_sample
    bench.finish()
