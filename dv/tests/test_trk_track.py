# =============================================================================
# test_trk_track.py : pull-in and tracking with closed loops
# =============================================================================

import cocotb

import bba_trk_scenes as scenes
from bba_trk_flow import configure, default_run, launch, new_bench, stop_all, stream

PERIOD = 508
CODE_WORD = (1 << 30) - (1 << 16)
DATA_BITS = [0, 1, 1, 0, 1, 0, 0, 1]


@cocotb.test()
async def pull_in_data_and_pilot(dut):
    """Noiseless pull-in from 0.2/T at 45 degrees to the lock stage, data and pilot.

    Promotion rests on frequency lock alone, because the FLL leaves the
    carrier phase where it settles. The lock stage must be reached and held.
    """
    bench = await new_bench(dut)
    data_slot = scenes.slot_config(127, seed=3)
    pilot_slot = scenes.slot_config(127, seed=4)
    await configure(bench, {0: data_slot, 1: pilot_slot})

    # Chip edges fall half a sample off the sampling instants
    data = scenes.Signal(data_slot, chip=5, frac=1 << 29, code_word=CODE_WORD, carrier=0.01,
                         phase=0.125, amplitude=2.5, data_bits=DATA_BITS, bit_periods=4)
    pilot = scenes.Signal(pilot_slot, chip=90, frac=3 << 29, code_word=CODE_WORD,
                          carrier=-0.0213, phase=0.125, amplitude=2.5)
    start = bench.samples_taken() + 40
    error = 0.2 / PERIOD
    run = default_run(freq_level=4500, promote=3, demote=8)
    await launch(bench, 0, scenes.channel_for(data, start, tag=0xDA7A, slot=0,
                                              carrier_error=error, pilot=0), run)
    await launch(bench, 1, scenes.channel_for(pilot, start, tag=0x9110, slot=1,
                                              carrier_error=-error, pilot=1), run)
    stream(bench, [data, pilot], 84000)
    await bench.wait_played()
    await stop_all(bench, [0, 1])
    await bench.settle()
    bench.check_records()

    for channel in (0, 1):
        dumps = [fields for fields in bench.model_records()
                 if fields["channel"] == channel and fields["kind"] == 0]
        stages = [fields["stage"] for fields in dumps]
        first_lock = stages.index(1) if 1 in stages else None
        bench.log.info(f"channel {channel}: {len(dumps)} dumps, lock stage from dump "
                       f"{first_lock}, last PLL {dumps[-1]['pll']} FLL {dumps[-1]['fll']}")
        bench.board.expect(stages[0] == 0, f"channel {channel} starts in the lock stage")
        bench.board.expect(first_lock is not None, f"channel {channel} never reached lock")
        bench.board.expect(all(stages[-20:]), f"channel {channel} did not hold the lock stage")
    bench.finish()
