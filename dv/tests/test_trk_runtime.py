# =============================================================================
# test_trk_runtime.py : run-time field changes and profile commits
# =============================================================================

import cocotb

import bba_trk_regs as regs
import bba_trk_scenes as scenes
from bba_trk_bench import make_access, run_words
from bba_trk_flow import WIDE_PROFILE, configure, default_run, new_bench, stop_all, stream

PERIOD = 508
PROFILE_WINDOW = 128


async def wait_for_sample(bench, number: int):
    await bench.env.wait_until(bench.epoch.samples[number][0] + 1)


def own_dumps(bench, channel: int):
    return [fields for fields in bench.model_records()
            if fields["channel"] == channel and fields["kind"] == 0]


async def write_between_dumps(bench, channel: int, accesses, after: int = 200):
    """Run accesses so that every one falls after + k samples past the channel's
    last dump, clear of the latch windows of that dump and the next."""
    last = own_dumps(bench, channel)[-1]["dump_sample"]
    await wait_for_sample(bench, last + after)
    planned = bench.epoch.samples[last + after][0] + 3
    accesses[0].setup_cycle = planned - 1
    await bench.apb(accesses)
    counts = [access.count for access in accesses]
    bench.board.expect(all(count - last >= PROFILE_WINDOW for count in counts) and
                       not bench.dumps_between(last + 1, max(counts) - 1, channel),
                       f"writes at counts {counts} are not clear of dump {last}")
    return last


@cocotb.test()
async def n_1_to_20_with_stage_force_and_profile(dut):
    """N from 1 to 20 at run time with a stage force and a profile commit in the
    same dump period, and back after the first long dump, while another channel
    keeps N = 3."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=51, sec_bits=[0, 0, 1, 0, 1])
    await configure(bench, {0: slot})
    signal = scenes.Signal(slot, chip=3, frac=1 << 30, code_word=(1 << 30) - 9000, carrier=0.004,
                           phase=0.9, amplitude=2.5)
    start = 16
    for channel, n in ((0, 1), (1, 3)):
        config = scenes.channel_for(signal, start, tag=0xC0 + channel, slot=0,
                                    carrier_error=3e-5, pilot=channel)
        await bench.setup_channel(channel, config, default_run(n=n))
        await bench.start_channel(channel, timed=True)
    stream(bench, [signal], 46 * PERIOD, noise=0.7, seed=9)

    # N = 20, stage forced to lock and a new lock profile, all in one dump period
    await wait_for_sample(bench, 6 * PERIOD)
    for index, coefficient in enumerate(WIDE_PROFILE):
        await bench.write(regs.profile_stage(index),
                          regs.coefficient_word(coefficient.mantissa, coefficient.shift))
    changed = default_run(n=20, lock_profile=2, auto=0, force_stage=1)
    loop = [make_access(regs.channel_register(0, offset), True, value)
            for offset, value in run_words(changed)]
    last = await write_between_dumps(
        bench, 0, loop + [make_access(regs.PROFILE_COMMIT, True, 2)])

    # Back to N = 1 with automatic stages, latched at the second long dump
    await wait_for_sample(bench, (20 + 1) * PERIOD)
    await write_between_dumps(bench, 0, [make_access(regs.channel_register(0, offset), True,
                                                     value)
                                         for offset, value in run_words(default_run())])

    await bench.wait_played()
    await stop_all(bench, [0, 1])
    await bench.settle()
    bench.check_records()

    # The dump of the write's period still has N = 1. The next integration
    # ends at the first epoch that is a multiple of 20, forced to the lock
    # stage, with the FLL invalid because N changed.
    dumps = [fields for fields in bench.model_records() if fields["channel"] == 0
             and fields["kind"] == 0]
    changed_at = next(index for index, fields in enumerate(dumps) if fields["dump_sample"] > last)
    before, first_long = dumps[changed_at], dumps[changed_at + 1]
    board.expect(before["n"] == 1, f"dump {before['dump_sample']}: N {before['n']}, 1 expected")
    board.expect(first_long["n"] == 20 and first_long["epoch"] % 20 == 0,
                 f"dump {first_long['dump_sample']}: N {first_long['n']} at epoch "
                 f"{first_long['epoch']}")
    board.expect(first_long["fll_valid"] == 0 and first_long["fll"] == 0,
                 f"first dump with N = 20 has FLL {first_long['fll']}, valid "
                 f"{first_long['fll_valid']}")
    board.expect(first_long["stage"] == 1, "stage not forced to lock")
    longs = [fields for fields in dumps if fields["n"] == 20]
    board.expect(len(longs) == 2, f"{len(longs)} dumps with N = 20, 2 expected")
    board.expect(dumps[-1]["n"] == 1, "N not back to 1")
    bench.finish()



@cocotb.test()
async def lock_stage_demoted_by_runtime_levels(dut):
    """A channel promoted on its first valid FLL update is demoted after DEMOTE
    updates once the run-time levels allow neither frequency nor phase lock."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=53)
    await configure(bench, {0: slot})

    # A quarter cycle of carrier error per integration with the carrier loop
    # open keeps the prompt turning, so phase lock at a fraction of 255 never holds
    signal = scenes.Signal(slot, chip=20, frac=1 << 29, code_word=1 << 30, carrier=0.003,
                           phase=0.2, amplitude=3.0)
    demote = 3
    config = scenes.channel_for(signal, 16, tag=0xC5, slot=0, carrier_error=0.25 / PERIOD)
    await bench.setup_channel(0, config, default_run(carrier_open=1, promote=1, demote=8,
                                                     freq_level=0xFFFF, phase_fraction=0,
                                                     signal_level=0))
    await bench.start_channel(0, timed=True)
    stream(bench, [signal], 9 * PERIOD, noise=0.5, seed=21)

    # New levels after the third dump, clear of its latch window
    await wait_for_sample(bench, 3 * PERIOD)
    levels = default_run(carrier_open=1, promote=1, demote=demote, freq_level=0,
                         phase_fraction=255, signal_level=0)
    last = await write_between_dumps(
        bench, 0, [make_access(regs.channel_register(0, offset), True, value)
                   for offset, value in run_words(levels)])

    await bench.wait_played()
    await stop_all(bench, [0])
    await bench.settle()
    bench.check_records()
    change = await bench.read(regs.CHANGE)
    board.expect(change & 1, f"CHANGE 0x{change:06x} without channel 0")

    # Stage 0 on the first dump, 1 from the second, and 0 again on the
    # DEMOTE-th update that uses the new levels
    dumps = own_dumps(bench, 0)
    stages = [fields["stage"] for fields in dumps]
    latched = next(index for index, fields in enumerate(dumps) if fields["dump_sample"] > last)
    board.expect(len(dumps) > latched + demote + 1, f"only {len(dumps)} dumps")
    board.expect(stages[:2] == [0, 1] and all(stages[2:latched + demote]),
                 f"stages {stages}, promotion on dump 1 expected")
    board.expect(stages[latched + demote:] == [0] * (len(stages) - latched - demote),
                 f"stages {stages}, demotion on dump {latched + demote} expected")
    board.expect(not any(fields["freq_lock"] or fields["phase_lock"]
                         for fields in dumps[latched + 1:]),
                 "a lock held under the new levels")
    bench.finish()
