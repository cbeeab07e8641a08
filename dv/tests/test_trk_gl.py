# =============================================================================
# test_trk_gl.py : two tracked channels on the synthesized netlist
# =============================================================================

import cocotb

import bba_trk_regs as regs
import bba_trk_scenes as scenes
from bba_trk_flow import configure, default_run, launch, new_bench, read_all, stop_all, stream
from bba_trk_scoreboard import KIND_DUMP, KIND_STOPPED

PERIOD = 508
CODE_WORD = (1 << 30) - (1 << 16)
DUMPS = 3
CHANNELS = (0, 1)

# TREADY low one cycle in three while the channels run
READY_PATTERN = [1, 1, 0]


def register_reads():
    """Global registers, then both channels' blocks with the command register left out."""
    addresses = [regs.ID, regs.STATUS, regs.IRQ_ENABLE, regs.SAMPLE_COUNT, regs.IF_WORD,
                 regs.RECORD_STATUS, regs.WATERMARK, regs.CHANGE, regs.ACTIVE]
    addresses += [regs.profile_register(profile, index) for profile in (0, 1) for index in (0, 3)]
    addresses += [regs.slot_register(0, regs.SLOT_CFG), regs.slot_register(1, regs.SLOT_CFG)]
    for channel in CHANNELS:
        addresses += [regs.channel_register(channel, offset)
                      for offset in range(regs.CH_STATUS, regs.CH_SIGNAL_LEVEL + 4, 4)]
    return addresses


@cocotb.test()
async def netlist_two_channels(dut):
    """Data and pilot channels with closed loops, a stop and register reads."""
    bench = await new_bench(dut)
    data_slot = scenes.slot_config(127, seed=31)
    pilot_slot = scenes.slot_config(127, seed=32)
    await configure(bench, {0: data_slot, 1: pilot_slot})
    await bench.write(regs.WATERMARK, 40)
    bench.log.info(f"slots and profiles loaded by cycle {bench.cycle()}")

    # Chip edges between the sampling instants, carriers off by 0.1 cycle per dump
    data = scenes.Signal(data_slot, chip=11, frac=1 << 29, code_word=CODE_WORD, carrier=0.012,
                         phase=0.2, amplitude=2.5, data_bits=[0, 1, 1, 0], bit_periods=2)
    pilot = scenes.Signal(pilot_slot, chip=70, frac=3 << 29, code_word=CODE_WORD,
                          carrier=-0.007, phase=0.6, amplitude=2.5)
    start = bench.samples_taken() + 12
    error = 0.1 / PERIOD
    run = default_run(freq_level=4500, promote=2, demote=8)
    await launch(bench, 0, scenes.channel_for(data, start, tag=0x61DA, slot=0,
                                              carrier_error=error, code_offset=1 << 28,
                                              pilot=0), run)
    await launch(bench, 1, scenes.channel_for(pilot, start, tag=0x61B1, slot=1,
                                              carrier_error=-error, pilot=1), run)
    bench.log.info(f"channels started by cycle {bench.cycle()}")

    # Reads in mid-run, with records held back by TREADY
    bench.env.set_ready_pattern(READY_PATTERN)
    stream(bench, [data, pilot], DUMPS * PERIOD, noise=0.6, seed=7)
    await bench.env.wait_until(bench.epoch.samples[2 * PERIOD][0])
    await read_all(bench, register_reads(), {regs.ID: (regs.ID_BLOCK << 16)
                                             | (regs.ID_VERSION << 8) | bench.channel_count},
                   "running")
    bench.log.info(f"reads in mid-run done by cycle {bench.cycle()}")

    # Stop, then read again with both channels IDLE
    await bench.wait_played()
    bench.env.set_ready_pattern(None)
    await stop_all(bench, CHANNELS)
    await bench.settle()
    bench.log.info(f"channels stopped and records out by cycle {bench.cycle()}")
    await read_all(bench, register_reads(), {regs.ACTIVE: 0}, "stopped")

    summaries = bench.check_records()
    records = bench.model_records()
    for channel in CHANNELS:
        dumps = [fields for fields in records
                 if fields["channel"] == channel and fields["kind"] == KIND_DUMP]
        stops = [fields for fields in records
                 if fields["channel"] == channel and fields["kind"] == KIND_STOPPED]
        bench.board.expect(len(dumps) >= DUMPS - 1,
                           f"channel {channel}: {len(dumps)} dumps, {DUMPS - 1} or more expected")
        bench.board.expect(len(stops) == 1, f"channel {channel}: {len(stops)} STOPPED records")
        bench.log.info(f"channel {channel}: dumps at samples "
                       f"{[fields['dump_sample'] for fields in dumps]}, stages "
                       f"{[fields['stage'] for fields in dumps]}, last FLL {dumps[-1]['fll']}")
    bench.board.expect(summaries[-1]["dropped"] == 0,
                       f"{summaries[-1]['dropped']} records dropped")
    dut._log.info(f"gl-trk-test: {summaries[-1]['matched']} records bit-exact with the model, "
                  f"{bench.board.checks} checks")
    bench.finish()
