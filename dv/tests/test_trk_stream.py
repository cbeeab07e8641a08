# =============================================================================
# test_trk_stream.py : record FIFO full, drops, watermark and backpressure
# =============================================================================

import cocotb

import bba_trk_regs as regs
import bba_trk_scenes as scenes
from bba_trk_flow import configure, default_run, new_bench, stop_all, stream
from bba_trk_scoreboard import DUMP_BEATS, parse_record

PERIOD = 508
FIFO_BEATS = 256
WATERMARK = 100


async def wait_for_sample(bench, number: int):
    await bench.env.wait_until(bench.epoch.samples[number][0] + 1)


@cocotb.test()
async def record_fifo_full_with_ready_low(dut):
    """TREADY low until the record FIFO is full: whole records only, drops
    counted per channel, and every channel runs on undisturbed."""
    bench = await new_bench(dut)
    board = bench.board
    count = bench.channel_count
    slot = scenes.slot_config(127, seed=81)
    await configure(bench, {0: slot})
    await bench.write(regs.WATERMARK, WATERMARK)
    await bench.write(regs.IRQ_ENABLE, regs.STATUS_WATERMARK | regs.STATUS_RECORD_DROPPED)
    signal = scenes.Signal(slot, chip=0, frac=1 << 29, code_word=(1 << 30) - 10000,
                           carrier=0.008, amplitude=2.0)
    bench.env.set_ready_pattern([0])
    for channel in range(count):
        config = scenes.channel_for(signal, 16 + 21 * channel, tag=0xF000 + channel, slot=0,
                                    carrier_error=1e-5 * (channel % 7), pilot=channel % 2)
        await bench.setup_channel(channel, config, default_run())
        await bench.start_channel(channel, timed=True)
    stream(bench, [signal], 10 * PERIOD, noise=0.8, seed=13)

    # Two dumps of every channel with TREADY low: 25 whole records fit
    await wait_for_sample(bench, 3 * PERIOD + 21 * count)
    beats = await bench.read(regs.RECORD_STATUS, check=None)
    fit = FIFO_BEATS // DUMP_BEATS * DUMP_BEATS
    board.expect(beats == fit, f"RECORD_STATUS {beats} with TREADY low, {fit} expected")
    status = await bench.read(regs.STATUS, check=None)
    board.expect(status & regs.STATUS_WATERMARK and status & regs.STATUS_RECORD_DROPPED,
                 f"STATUS 0x{status:02x} with the FIFO full")
    board.expect(int(dut.irq.value) == 1, "irq_o low with the FIFO above the watermark")

    # The watermark event repeats every cycle, so a clear leaves it set
    await bench.write(regs.STATUS, regs.STATUS_WATERMARK | regs.STATUS_RECORD_DROPPED)
    status = await bench.read(regs.STATUS, check=None)
    board.expect(status & regs.STATUS_WATERMARK and not status & regs.STATUS_RECORD_DROPPED,
                 f"STATUS 0x{status:02x} after clearing with the FIFO above the watermark")

    # Release slowly, then fully; the FIFO drains below the watermark
    bench.env.set_ready_pattern([1, 0, 0])
    await wait_for_sample(bench, 5 * PERIOD)
    bench.env.set_ready_pattern(None)
    await bench.env.wait_cycles(2000)
    await bench.write(regs.STATUS, regs.STATUS_ALL)
    status = await bench.read(regs.STATUS, check=None)
    beats = await bench.read(regs.RECORD_STATUS, check=None)
    board.expect(beats <= WATERMARK and not status & regs.STATUS_WATERMARK,
                 f"STATUS 0x{status:02x}, {beats} beats after the release")

    # Stops while TREADY is low again: STOPPED records may be dropped too, and
    # the channels still return to IDLE. Each restarted channel's first record
    # carries what its earlier run lost.
    await wait_for_sample(bench, 8 * PERIOD)
    bench.env.set_ready_pattern([0])
    await bench.env.wait_cycles(PERIOD * 24)
    await stop_all(bench, range(count))
    for channel in range(count):
        await bench.start_channel(channel)
    bench.env.set_ready_pattern([1, 1, 0, 1, 0, 0, 0, 1])
    await bench.wait_played()
    await stop_all(bench, range(count))
    await bench.settle()
    summaries = bench.check_records()
    dropped = summaries[-1]["dropped"]
    board.expect(dropped > 0, "no record was counted as dropped")

    records = [parse_record(beats) for beats in bench.seen_records()]
    carrying = [fields for fields in records if fields.get("drops")]
    bench.log.info(f"{dropped} drops reported by {len(carrying)} records")
    bench.finish()


@cocotb.test()
async def backpressure_patterns(dut):
    """Sparse and bursty TREADY with every record kept."""
    bench = await new_bench(dut)
    slot = scenes.slot_config(127, seed=82)
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, chip=30, frac=1 << 30, code_word=(1 << 30) - 600,
                           carrier=-0.004, amplitude=2.0)
    for channel in range(bench.channel_count):
        config = scenes.channel_for(signal, 16 + 7 * channel, tag=channel, slot=0,
                                    pilot=channel % 3 == 0)
        await bench.setup_channel(channel, config, default_run(n=1 + channel % 2))
        await bench.start_channel(channel, timed=True)
    stream(bench, [signal], 6 * PERIOD, noise=1.0, seed=14)
    for pattern in ([1, 0], [0, 0, 0, 1], [1] * 7 + [0] * 9, [0] * 30 + [1]):
        bench.env.set_ready_pattern(pattern)
        await bench.env.wait_cycles(PERIOD * 24)
    bench.env.set_ready_pattern([0, 1, 1])
    await bench.wait_played()
    await stop_all(bench, range(bench.channel_count))
    await bench.settle()
    summaries = bench.check_records()
    bench.board.expect(summaries[-1]["dropped"] == 0, "records dropped with TREADY moving")
    bench.finish()
