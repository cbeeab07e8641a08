# =============================================================================
# test_trk_random.py : random channels, commands, backpressure and input timing
# =============================================================================

import cocotb
import numpy as np

from model import bba_trk_model

import bba_trk_regs as regs
import bba_trk_scenes as scenes
from bba_trk_bench import make_access, run_words
from bba_trk_flow import LOCK_PROFILE, PULL_PROFILE, WIDE_PROFILE, configure, new_bench, stop_all

SWEEP = 24
RUN_TIME_WINDOW = 6
SPARE_PROFILE = 3
BURST = 5

# Status probes look this far ahead, start this far from their clearing write
# and stay clear of a STOPPED entry, which can wait behind 24 dumps
STATUS_HORIZON = 3000
STATUS_MARGIN = 40
STOP_CLEARANCE = 2500
STATUS_PROBE_EVERY = 3


def random_run(rng) -> "bba_trk_model.RunCfg":
    """Run-time fields that never name the spare profile."""
    return bba_trk_model.RunCfg(
        n=int(rng.choice([1, 1, 2, 3, 4])), pull_profile=int(rng.integers(0, 3)),
        lock_profile=int(rng.integers(0, 3)), auto=int(rng.random() < 0.8),
        force_stage=int(rng.integers(0, 2)), carrier_open=int(rng.random() < 0.2),
        code_open=int(rng.random() < 0.2), filter_shift=int(rng.integers(0, 16)),
        phase_fraction=int(rng.integers(0, 256)), promote=int(rng.integers(0, 6)),
        demote=int(rng.integers(0, 10)), freq_level=int(rng.integers(0, 1 << 14)),
        signal_level=int(rng.integers(0, 1 << 12)))


def random_channel(rng, signals, slots, tag: int, start: int) -> "bba_trk_model.ChanCfg":
    slot = int(rng.choice(list(slots)))
    signal = signals[slot]
    config = scenes.channel_for(signal, start, tag=tag, slot=slot,
                                code_offset=int(rng.integers(-(1 << 31), 1 << 31)),
                                carrier_error=float(rng.normal(0, 2e-4)),
                                pilot=int(rng.integers(0, 2)))
    config.ratio = int(rng.choice([0, scenes.RATIO_L1, int(rng.integers(0, 1 << 24))]))
    config.spacing = int(rng.choice([1 << 31, 1 << 30, int(rng.integers(0, (1 << 31) + 1))]))
    config.epoch = int(rng.choice([0, int(rng.integers(0, 1 << 32)), (1 << 32) - 3]))
    config.rate = int(rng.integers(-(1 << 12), 1 << 12))
    return config


def jittered_cycles(rng, begin: int, count: int, burst_every: int) -> list:
    """One sample in each 24-cycle slot at a random place, with an occasional
    burst of five in consecutive cycles followed by a pause."""
    cycles = []
    slot = begin
    index = 0
    while index < count:
        if burst_every and index and index % burst_every == 0 and count - index >= BURST:
            cycles += [slot + offset for offset in range(BURST)]
            index += BURST
            slot += 6 * SWEEP
            continue
        cycles.append(slot + int(rng.integers(0, SWEEP)))
        slot += SWEEP
        index += 1
    return cycles


async def safe_access(bench, rng, accesses, channels=(), window: int = RUN_TIME_WINDOW):
    """Run accesses back to back between two samples, at a count C where no dump
    of the given channels lies in C - window + 1 to C - 1."""
    samples = bench.epoch.samples
    number = bench.number_at(bench.cycle() + 40)
    room = 2 * len(accesses) + 6
    while number < len(samples) - 1:
        if samples[number + 1][0] - samples[number][0] >= room:
            planned = samples[number][0] + 2
            count = bench.number_at(planned)
            if not any(bench.dumps_between(count - window + 1, count - 1, channel)
                       for channel in channels):
                accesses[0].setup_cycle = planned - 1
                await bench.apb(accesses)
                counts = {access.count for access in accesses}
                bench.board.expect(counts == {count}, f"accesses at counts {counts}, "
                                   f"{count} planned")
                return True
        number += 1
    return False


async def status_probe(bench, plan: int, last_stop: int) -> bool:
    """Clear CHANGE, then check CH_STATUS and CHANGE around the first coming
    update that no STOPPED entry can delay and whose channel has no other
    update before it. The model takes the samples up to the horizon, so the
    probe returns after it."""
    horizon = bench.cycle() + STATUS_HORIZON
    if horizon >= bench.last_sample_cycle():
        return False
    cleared = (await bench.write(regs.CHANGE, 0xFFFFFF)).done_cycle
    earliest = bench.cycle() + STATUS_MARGIN
    events = bench.status_events(horizon)
    coming = [event for event in events if event.cycle >= cleared]
    checked = False
    for event in coming:
        if event.cycle < earliest or event.cycle - last_stop < STOP_CLEARANCE:
            continue
        if any(other.channel == event.channel and other.cycle < event.cycle for other in coming):
            continue
        await bench.check_status_cycles(events, event, plan)
        checked = True
        break
    await bench.env.wait_until(horizon)
    return checked


async def random_traffic(dut, seed: int, periods: int):
    rng = np.random.default_rng([0x7A4D, seed])
    bench = await new_bench(dut)
    count = bench.channel_count
    lengths = [int(length) for length in rng.choice([127, 131, 140, 160], size=3)]
    slots = {index: scenes.slot_config(length, seed=100 * seed + index,
                                       sec_bits=list(rng.integers(0, 2,
                                                                  size=int(rng.integers(1, 33)))))
             for index, length in zip((0, 7, 31), lengths)}
    if_word = int(rng.integers(-(1 << 28), 1 << 28))
    spare = [bba_trk_model.Coeff(int(rng.integers(0, 1 << 16)), int(rng.integers(16, 64)))
             for _ in range(7)]
    await configure(bench, slots, {0: PULL_PROFILE, 1: LOCK_PROFILE, 2: WIDE_PROFILE,
                                   SPARE_PROFILE: spare}, if_word=if_word)
    signals = {index: scenes.Signal(slot, chip=int(rng.integers(0, slot.length)),
                                    frac=int(rng.integers(0, 1 << 32)),
                                    code_word=int(rng.integers(int(0.97 * (1 << 30)), 1 << 30)),
                                    carrier=if_word / 2**32 + float(rng.normal(0, 0.003)),
                                    phase=float(rng.random()), amplitude=float(rng.uniform(1, 2)),
                                    sec_index=int(rng.integers(0, slot.sec_length)))
               for index, slot in slots.items()}
    period = 4 * max(lengths)

    # Channels start over the first period, some timed and some at once
    active = sorted(int(channel) for channel in
                    rng.choice(count, size=int(rng.integers(count // 3, count + 1)),
                               replace=False))
    for tag, channel in enumerate(active):
        start = int(rng.integers(8, period))
        await bench.setup_channel(channel, random_channel(rng, signals, slots, tag, start),
                                  random_run(rng))
        await bench.start_channel(channel, timed=bool(rng.random() < 0.8))
    total = periods * period
    first = bench.samples_taken()
    i_values, q_values = scenes.samples(list(signals.values()), first, total,
                                        float(rng.uniform(0.5, 1.5)), seed)
    burst_every = int(rng.choice([0, 1500, 3000]))
    bench.play(jittered_cycles(rng, bench.next_free_cycle(), total, burst_every),
               i_values, q_values)

    # Random commands until the stream is nearly over, with a status probe
    # after every few of them
    end = bench.epoch.samples[-period // 2][0]
    stopped = []
    last_stop = 0
    probes = 0
    rounds = 0
    while bench.cycle() < end:
        rounds += 1
        if rounds % STATUS_PROBE_EVERY == 0 and await status_probe(bench, probes, last_stop):
            probes += 1
        bench.env.set_ready_pattern([int(bit) for bit in rng.random(int(rng.integers(1, 40)))
                                     < rng.uniform(0.1, 1.0)])
        action = rng.random()
        channel = int(rng.choice(active))
        if action < 0.25:
            aid = [(regs.AID_CARRIER, regs.word(scenes.frequency_word(
                        if_word / 2**32 + float(rng.normal(0, 0.003))))),
                   (regs.AID_RATE, regs.word(int(rng.integers(-(1 << 23), 1 << 23)), 24)),
                   (regs.AID_CODE, regs.word(int(rng.integers(-(1 << 20), 1 << 20))))]
            for address, value in aid:
                await bench.write(address, value)
            lead = int(rng.integers(8, 3 * period))
            number = bench.number_at(bench.cycle() + 60)
            await bench.apb([make_access(regs.AID_TIME, True, regs.word(number + lead),
                                         setup_cycle=bench.cycle() + 50),
                             make_access(regs.channel_register(channel, regs.CH_COMMAND), True,
                                         regs.COMMAND_AID)])
        elif action < 0.5:
            words = run_words(random_run(rng))
            await safe_access(bench, rng, [make_access(regs.channel_register(channel, offset),
                                                       True, value) for offset, value in words],
                              channels=[channel])
        elif action < 0.6:
            for index, coefficient in enumerate(spare):
                await bench.write(regs.profile_stage(index),
                                  regs.coefficient_word(coefficient.mantissa, coefficient.shift))
            await bench.write(regs.PROFILE_COMMIT, SPARE_PROFILE)
        elif action < 0.7 and channel not in stopped:
            await bench.stop_channel(channel)
            stopped.append(channel)
            last_stop = bench.cycle()
        elif action < 0.8 and stopped:
            channel = stopped.pop(0)
            await bench.wait_idle([channel])
            start = bench.number_at(bench.cycle() + 200) + int(rng.integers(8, 300))
            await bench.setup_channel(channel, random_channel(rng, signals, slots,
                                                              int(rng.integers(0, 1 << 16)),
                                                              start), random_run(rng))
            await bench.start_channel(channel, timed=True)
        else:
            address = int(rng.choice([regs.SAMPLE_COUNT, regs.IF_WORD, regs.AID_TIME,
                                      regs.profile_register(int(rng.integers(0, 4)), 3),
                                      regs.slot_register(7, regs.SLOT_CFG),
                                      regs.code_address(31, int(rng.integers(0, 64))),
                                      regs.channel_register(channel, regs.CH_LOOP)]))
            await bench.read(address)
        await bench.env.wait_cycles(int(rng.integers(1, 3000)))

    bench.env.set_ready_pattern([1, 0, 1])
    await bench.wait_played()
    await stop_all(bench, [channel for channel in active if channel not in stopped])
    await bench.wait_idle(stopped)
    await bench.settle()
    summaries = bench.check_records()
    bench.log.info(f"seed {seed}: {len(active)} channels, lost samples "
                   f"{bench.epoch.lost_numbers()}, {summaries[-1]}")
    bench.board.expect(summaries[-1]["matched"] > 2 * len(active), "too few records")
    bench.board.expect(probes >= 3, f"only {probes} status probes")
    bench.finish()


@cocotb.test()
async def random_seed_1(dut):
    """Random channels, commands and backpressure, seed 1."""
    await random_traffic(dut, 1, 10)


@cocotb.test()
async def random_seed_2(dut):
    """Random channels, commands and backpressure, seed 2."""
    await random_traffic(dut, 2, 10)


@cocotb.test()
async def random_seed_3(dut):
    """Random channels, commands and backpressure, seed 3."""
    await random_traffic(dut, 3, 10)
