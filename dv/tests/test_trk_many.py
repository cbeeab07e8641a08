# =============================================================================
# test_trk_many.py : every channel dumping on one sample, stops and restarts
# =============================================================================

import cocotb

import bba_trk_regs as regs
import bba_trk_scenes as scenes
from bba_trk_bench import make_access
from bba_trk_flow import configure, default_run, new_bench, stop_all, stream
from bba_trk_scoreboard import KIND_STOPPED, parse_record

SWEEP = 24
PERIOD = 508
START = 16


def dump_sample(period: int) -> int:
    """Dump of every channel that starts at chip 0 and fraction 0 on sample START,
    with its code loop open at 2^30."""
    return START + PERIOD - 1 + PERIOD * period


@cocotb.test()
async def all_channels_dump_on_one_sample(dut):
    """Every channel on one slot at 2^30 dumps on the same sample while APB loads
    another slot; several channels stop in that sweep and restart at once."""
    bench = await new_bench(dut)
    board = bench.board
    count = bench.channel_count
    slot = scenes.slot_config(127, seed=31)
    other = scenes.slot_config(255, seed=32, sec_bits=[1, 1, 0])
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, code_word=scenes.CODE_WORD_MAX, carrier=0.003, phase=0.3,
                           amplitude=2.0, reference=START)

    for channel in range(count):
        config = scenes.channel_for(signal, START, tag=0x1000 + channel, slot=0,
                                    carrier_error=(channel - 12) * 2e-5, pilot=channel % 2)
        await bench.setup_channel(channel, config,
                                  default_run(filter_shift=channel % 4, code_open=1))
    for channel in range(count):
        await bench.start_channel(channel, timed=True)

    # Each sample arrives one cycle before a sweep starts, so it is processed
    # in that sweep and the next one arrives late in it
    first = bench.epoch.first_cycle
    begin = first + ((bench.cycle() + 100 - first) // SWEEP + 1) * SWEEP - 1
    stream(bench, [signal], dump_sample(9) + 200, noise=1.0, seed=7, start_cycle=begin)
    sweeps = bench.epoch.ingress.processing_sweeps()

    # Load the other slot while the first simultaneous dumps are processed
    await bench.env.wait_until(sweeps[dump_sample(1)] - 30)
    await bench.load_slot(1, other)
    for index in range(regs.CODE_WORDS):
        await bench.read(regs.code_address(1, index))
    bench.log.info(f"code store load waited up to {bench.max_code_waits} cycles")

    # Stops of several channels in the sweep of the fourth dump, back to back
    stopped = sorted({2, 9, 16, count - 1} & set(range(count)))
    sweep = sweeps[dump_sample(3)]
    accesses = [make_access(regs.channel_register(channel, regs.CH_COMMAND), True,
                            regs.COMMAND_STOP, setup_cycle=sweep if index == 0 else 0,
                            expect_error=False) for index, channel in enumerate(stopped)]
    await bench.apb(accesses)
    board.expect(all(access.count == dump_sample(3) + 1 for access in accesses),
                 f"stops at counts {[access.count for access in accesses]}, "
                 f"{dump_sample(3) + 1} planned")
    board.expect(accesses[-1].done_cycle < sweep + SWEEP, "stops spread over two sweeps")

    # Restart each as soon as it is IDLE, on the signal's code phase
    await bench.wait_idle(stopped, timeout=6000)
    restart = bench.number_at(bench.cycle() + 40 * SWEEP) + 8
    for channel in stopped:
        config = scenes.channel_for(signal, restart, tag=0x2000 + channel, slot=0, pilot=1)
        await bench.setup_channel(channel, config)
        await bench.start_channel(channel, timed=True)

    await bench.wait_played()
    await stop_all(bench, range(count))
    await bench.settle()
    bench.check_records()

    # The dump on the stop's last sample comes just before STOPPED
    records = [parse_record(beats) for beats in bench.seen_records()]
    for channel in stopped:
        own = [fields for fields in records if fields.get("channel") == channel]
        index = next((k for k, fields in enumerate(own) if fields["kind"] == KIND_STOPPED), None)
        board.expect(index is not None and index > 0 and
                     own[index - 1].get("dump_sample") == dump_sample(3),
                     f"channel {channel}: the dump of sample {dump_sample(3)} is not the record "
                     f"before its first STOPPED")
        board.expect(index is not None and own[index]["stop_sample"] == dump_sample(3) + 1,
                     f"channel {channel}: STOP_SAMPLE of the first STOPPED record")
    same = [fields for fields in records if fields.get("dump_sample") == dump_sample(2)]
    board.expect(len(same) == count, f"{len(same)} records of the dump on sample "
                 f"{dump_sample(2)}, {count} expected")
    bench.finish()
