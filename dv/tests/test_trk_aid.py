# =============================================================================
# test_trk_aid.py : aiding commits and vector mode
# =============================================================================

import cocotb

import bba_trk_regs as regs
import bba_trk_scenes as scenes
from bba_trk_flow import configure, default_run, new_bench, stop_all, stream
from bba_trk_openloop import Commit, open_loop_dumps
from bba_trk_scoreboard import parse_record

PERIOD = 508
IF_WORD = scenes.frequency_word(0.0612)


async def commit(bench, channel: int, time, carrier: int, rate: int, code: int,
                 expect_error=False):
    """Stage aiding words and commit them.

    time is a sample number, or ("lead", k) for a commit whose access phase
    falls three cycles after a sample, so that its lead is exactly k.
    """
    planned = None
    if isinstance(time, tuple):
        sample = bench.number_at(bench.cycle() + 60)
        planned = bench.epoch.samples[sample][0] + 3
        time = bench.number_at(planned) + time[1]
    for address, value in ((regs.AID_CARRIER, regs.word(carrier)),
                           (regs.AID_RATE, regs.word(rate, 24)),
                           (regs.AID_CODE, regs.word(code)), (regs.AID_TIME, regs.word(time))):
        await bench.write(address, value)
    access = await bench.command(channel, regs.COMMAND_AID, expect_error=expect_error,
                                 setup_cycle=0 if planned is None else planned - 1)
    if planned is not None:
        bench.board.expect(access.done_cycle == planned, f"commit in cycle {access.done_cycle}, "
                           f"{planned} planned")
    return time


async def wait_for_sample(bench, number: int):
    """Wait until sample number has been taken at the port."""
    await bench.env.wait_until(bench.epoch.samples[number][0] + 1)


@cocotb.test()
async def commits_on_running_and_pending_channels(dut):
    """Commits at the minimum lead, a replaced commit, loops opened and closed at
    run time, and commits to PENDING channels due before, at and after the start."""
    bench = await new_bench(dut)
    slot = scenes.slot_config(127, seed=41, sec_bits=[0, 1])
    await configure(bench, {0: slot}, if_word=IF_WORD)
    signal = scenes.Signal(slot, chip=17, frac=123456789, code_word=(1 << 30) - 3000,
                           carrier=0.0612 + 0.0011, phase=0.2, amplitude=2.0)
    start = 20
    config = scenes.channel_for(signal, start, tag=0xA0, slot=0, carrier_error=1e-5,
                                ratio=scenes.RATIO_L1, rate=-1200)
    await bench.setup_channel(0, config, default_run(lock_profile=1))
    await bench.start_channel(0, timed=True)
    stream(bench, [signal], 12 * PERIOD, noise=0.8, seed=3)

    # A commit, then one that a later one replaces before it is due, then the minimum lead
    await wait_for_sample(bench, 700)
    count = bench.number_at(bench.cycle() + 4)
    carrier = scenes.frequency_word(signal.carrier)
    await commit(bench, 0, count + 40, carrier, 0, 500)
    await wait_for_sample(bench, count + 80)
    now = bench.number_at(bench.cycle())
    await commit(bench, 0, now + 2000, carrier + 5000, 300, -400)
    await commit(bench, 0, now + 600, carrier - 2000, -77, 1234)
    await wait_for_sample(bench, now + 700)
    await commit(bench, 0, ("lead", 8), carrier + 333, 5, -20)

    # Open both loops between two dumps, then close them again
    for opened in (True, False):
        dumps = [fields["dump_sample"] for fields in bench.model_records()
                 if fields["channel"] == 0 and fields["kind"] == 0]
        await wait_for_sample(bench, dumps[-1] + 300)
        await bench.set_run(0, default_run(carrier_open=int(opened), code_open=int(opened)))
        await wait_for_sample(bench, dumps[-1] + 2 * PERIOD)

    # PENDING channels: a commit due before the start sample, one due on it and one after
    start = bench.number_at(bench.cycle() + 4) + 300
    for channel, time in ((1, ("lead", 8)), (2, start), (3, start + 100)):
        config = scenes.channel_for(signal, start, tag=0xA0 + channel, slot=0,
                                    carrier_error=2e-5 * channel)
        await bench.setup_channel(channel, config, default_run(carrier_open=1, code_open=1))
        await bench.start_channel(channel, timed=True)
        time = await commit(bench, channel, time, carrier + 100 * channel, 11 * channel,
                            70 * channel)
        bench.board.expect(regs.signed(start - time, 32) >= 0 or channel == 3,
                           f"channel {channel}: commit at {time} is not due by the start")
    await bench.wait_played()
    await stop_all(bench, range(4))
    await bench.settle()
    bench.check_records()
    bench.finish()


@cocotb.test()
async def vector_mode_follows_the_aiding(dut):
    """Open loops: loop words zero and every NCO value at a dump equal to the
    aiding alone, computed here from the start fields and the commits."""
    bench = await new_bench(dut)
    board = bench.board
    slot = scenes.slot_config(127, seed=43, sec_bits=[1, 0, 0, 1, 1])
    await configure(bench, {0: slot}, if_word=IF_WORD)
    signal = scenes.Signal(slot, chip=60, frac=987654321, code_word=(1 << 30) - 70000,
                           carrier=0.0612 - 0.0021, phase=0.6, amplitude=2.0, sec_index=2)
    start = 24
    channels = {}
    for channel, (n, ratio, rate) in enumerate(((1, scenes.RATIO_L1, 0), (2, 0, 350),
                                               (3, 0xFFFFFF, -2000))):
        config = scenes.channel_for(signal, start, tag=0xB0 + channel, slot=0, ratio=ratio,
                                    rate=rate, carrier_error=1e-5 * channel, pilot=channel % 2)
        await bench.setup_channel(channel, config,
                                  default_run(n=n, carrier_open=1, code_open=1))
        await bench.start_channel(channel, timed=True)
        channels[channel] = (config, n, [])
    stream(bench, [signal], 16 * PERIOD, noise=1.0, seed=5)

    # Commits every few periods, carrier base, rate and code offset all moving
    for step in range(5):
        await wait_for_sample(bench, 1200 + step * 1300)
        count = bench.number_at(bench.cycle() + 4)
        for channel, (config, n, commits) in channels.items():
            time = count + 30 + 17 * channel
            aid = Commit(time, scenes.frequency_word(signal.carrier) + 900 * (step - 2),
                         (-1) ** step * 40 * (step + channel), 6000 * (step - 2) - 500 * channel)
            await commit(bench, channel, aid.time, aid.carrier, aid.rate, aid.code)
            commits.append(aid)
    await bench.wait_played()
    await stop_all(bench, channels)
    await bench.settle()
    bench.check_records()

    # Every dump against the open-loop NCO
    seen = [fields for fields in map(parse_record, bench.seen_records()) if fields["kind"] == 0]
    numbers = [number for _, number, _, _, lost in bench.epoch.samples if not lost]
    for channel, (config, n, commits) in channels.items():
        own = [fields for fields in seen if fields["channel"] == channel]
        expected = open_loop_dumps(config, n, slot.length, slot.sec_length,
                                   regs.signed(IF_WORD, 32),
                                   [number for number in numbers if number >= start], commits)
        expected = [dump for dump in expected if dump["dump_sample"] < numbers[-1]]
        board.expect(len(own) == len(expected) and len(expected) >= 4,
                     f"channel {channel}: {len(own)} dumps seen, {len(expected)} computed")
        for fields, dump in zip(own, expected):
            for key, value in dump.items():
                board.expect(fields[key] == value, f"channel {channel} dump of sample "
                             f"{dump['dump_sample']}: {key} {fields[key]}, aiding gives {value}")
            board.expect(fields["carrier_loop"] == 0 and fields["code_loop"] == 0,
                         f"channel {channel}: loop words {fields['carrier_loop']}, "
                         f"{fields['code_loop']} in vector mode")
            board.expect(fields["carrier_open"] == 1 and fields["code_open"] == 1,
                         f"channel {channel}: loop modes not latched open")
    bench.finish()

