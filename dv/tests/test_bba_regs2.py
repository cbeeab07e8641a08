# =============================================================================
# test_bba_regs2.py : record limit, status races, interrupt, strobes and errors
# =============================================================================

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly
from model import bba_model, bba_stimulus

import bba_regs as regs
from bba_flow import PRELOAD_WAIT_CYCLES, Bench, signal_scenario
from bba_jobctl import (SAMPLE_RANGE, check_done, check_empty, check_order,
                        clear_status, play_at, queue_state, status_bits, wait_samples_started,
                        write_at)

LATE = bba_model.STATUS_LATE
RECORD_COUNT = 16
QUEUE_DEPTH = 8


def slot_config(length: int, seed: int, sec_length: int = 1, sec_chip_length: int = 2046):
    return bba_model.SlotConfig(code=bba_stimulus.random_code(length, seed), code_length=length,
                                sec_code=bba_stimulus.bits_to_word(
                                    bba_stimulus.random_secondary(sec_length, seed)),
                                sec_length=sec_length, sec_chip_length=sec_chip_length)


async def play_filler(env, count: int, gaps=None):
    env.load_samples(np.zeros(count, dtype=np.int64), np.zeros(count, dtype=np.int64), gaps)
    await env.play()
    await env.wait_played()


def strobe_merge(old: int, new: int, strobe: int) -> int:
    mask = sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)
    return (old & ~mask & 0xFFFFFFFF) | (new & mask)


# =============================================================================
# Records
# =============================================================================
@cocotb.test()
async def submit_refused_all_records_in_use(dut):
    """With TREADY low, LATE jobs fill the result FIFO and then hold their records.

    Once all 16 records are in use with fewer than eight jobs queued, a submit
    is refused with PSLVERR and changes nothing. After the release every job
    reports LATE in order, and a submit is taken again.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    config = slot_config(255, 11)
    await bench.load_slot(0, config)
    env.set_ready_pattern([0])
    count = await env.sample_count()
    jobs = []
    for _ in range(60):
        queued, _, records = await queue_state(env)
        if records == RECORD_COUNT and queued < QUEUE_DEPTH:
            break
        if queued == QUEUE_DEPTH or records == RECORD_COUNT:
            await play_filler(env, QUEUE_DEPTH * 3)
            continue
        job = bba_model.Job(m=32, l=16, k=1, tag=0xC00 + len(jobs), immediate=False,
                            start=(count - 1000 - len(jobs)) % SAMPLE_RANGE)
        board.expect(not await env.submit(job), f"submit {len(jobs)} refused with {records} "
                     f"records and {queued} queued")
        jobs.append(job)
    queued, running, records = await queue_state(env)
    board.expect(records == RECORD_COUNT, f"RECORDS {records}, expected {RECORD_COUNT}")
    board.expect(queued < QUEUE_DEPTH, f"QUEUED {queued}: the queue is full, not the records")
    extra = bba_model.Job(m=32, l=16, k=1, tag=0xCFF, immediate=False, start=count)
    error = await env.submit(extra)
    board.expect(error, "submit with 16 records in use not refused")
    state = await queue_state(env)
    board.expect(state == (queued, running, records),
                 f"QUEUE_STATUS fields {state} after the refused submit, were "
                 f"{(queued, running, records)}")

    env.set_ready_pattern(None)
    await play_filler(env, QUEUE_DEPTH * 10)
    beats = 10 if bench.options.neighborhood else 5
    reports = await bench.take_reports(len(jobs), timeout=len(jobs) * beats * 4 + 20000)
    check_order(bench, reports, [job.tag for job in jobs], "records")
    for report, job in zip(reports, jobs):
        check_empty(bench, report, job.tag, LATE, job.start, f"LATE 0x{job.tag:x}")
    await env.cycles(200)
    board.expect(env.beats_taken() == env.beats_read, "report of the refused submit")
    state = await queue_state(env)
    board.expect(state == (0, 0, 0), f"QUEUE_STATUS fields {state} after the reports")

    await clear_status(env)
    scenario = signal_scenario(255, 32, 16, 1, seed=12, hypothesis=77, tag=0xCF0,
                               code=config.code)
    await bench.run_job(scenario, name="after the record limit")
    bench.finish()


# =============================================================================
# Status set and clear in one cycle
# =============================================================================
async def event_cycles(env, bit: int, start: int, span: int):
    """Cycles in which the status set strobe of `bit` is high, from `start` on.

    Reads the register block's internal set strobe, a backdoor: the delay from
    a port event to its status bit is not specified.
    """
    strobe = env.dut.i_dut.u_sequencer.u_regs.status_set
    seen = []
    await FallingEdge(env.clk)
    while env.cycle() < start + span:
        if int(strobe.value) >> bit & 1:
            seen.append(env.cycle())
        await FallingEdge(env.clk)
    return seen


async def stop_player(env):
    env.dut.player_enable.value = 0
    await env.cycles(1)


async def burst_at(env, cycle: int):
    """Six samples on consecutive cycles, the first taken at the end of `cycle`."""
    await stop_player(env)
    env.load_samples(np.zeros(6, dtype=np.int64), np.zeros(6, dtype=np.int64), gaps=[1])
    await env.cycles(2)
    await play_at(env, cycle)


async def late_at(env, cycle: int, tag: int):
    """A LATE job decided on one sample taken at the end of `cycle`."""
    await stop_player(env)
    count = await env.sample_count()
    await env.submit_ok(bba_model.Job(m=32, l=16, k=1, tag=tag, immediate=False,
                                      start=(count - 5) % SAMPLE_RANGE))
    await env.cycles(PRELOAD_WAIT_CYCLES)
    env.load_samples(np.zeros(1, dtype=np.int64), np.zeros(1, dtype=np.int64))
    await env.cycles(2)
    await play_at(env, cycle)


@cocotb.test()
async def status_set_wins_over_clear(dut):
    """A status event and a W1C write of its bit in one cycle leave the bit set.

    The event cycle is found from the register block's internal set strobe
    (a backdoor), since the interface gives no delay from a port event to its
    status bit. The same stimulus is then repeated with the clearing write in
    that cycle, where the bit must stay set, and one cycle later, where it
    must clear. Both INPUT_OVERFLOW and REPORT are tried.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    await bench.load_slot(0, slot_config(255, 13))
    await env.write_ok(regs.IRQ_ENABLE, 0xF)
    clear_strobe = dut.i_dut.u_sequencer.u_regs.status_clear
    sources = (("INPUT_OVERFLOW", 3, burst_at), ("REPORT", 0, late_at))
    for name, bit, stimulus in sources:
        relative = None
        for trial in ("find", "same", "after"):
            await clear_status(env)
            env.beats_read = env.beats_taken()
            await env.cycles(600)
            start = env.cycle() + PRELOAD_WAIT_CYCLES + 200
            if name == "REPORT":
                driver = cocotb.start_soon(stimulus(env, start, 0xD00 + bit * 4 + len(trial)))
            else:
                driver = cocotb.start_soon(stimulus(env, start))
            if trial == "find":
                watch = cocotb.start_soon(event_cycles(env, bit, start - 30, 300))
                await driver
                seen = await watch
                board.expect(len(seen) >= 1, f"{name}: no set strobe seen")
                if not seen:
                    break
                relative = seen[-1] - start
                bench.log.info(f"{name}: set strobe {[c - start for c in seen]} cycles after "
                               f"the stimulus")
                await env.cycles(300)
                continue
            clear_cycle = start + relative + (0 if trial == "same" else 1)
            if name == "REPORT":
                await driver
            met = []

            async def watch_meet():
                await FallingEdge(env.clk)
                while env.cycle() < clear_cycle:
                    await FallingEdge(env.clk)
                await ReadOnly()
                met.append((int(dut.i_dut.u_sequencer.u_regs.status_set.value) >> bit & 1,
                            int(clear_strobe.value) >> bit & 1))

            meet = cocotb.start_soon(watch_meet())
            error = await write_at(env, clear_cycle, regs.STATUS, 1 << bit)
            board.expect(not error, f"{name}: W1C write refused")
            await meet
            if name != "REPORT":
                await driver
            await env.cycles(300)
            status = await status_bits(env)
            if trial == "same":
                board.expect(met == [(1, 1)], f"{name}: set and clear strobes {met} in the "
                             f"clearing cycle, expected both")
                board.expect(status >> bit & 1, f"{name}: bit cleared by a W1C write in the "
                             f"event's cycle, STATUS 0x{status:x}")
                board.expect(int(dut.irq.value) == 1, f"{name}: irq_o low with the bit set")
            else:
                board.expect(not status >> bit & 1, f"{name}: bit still set after a W1C write "
                             f"one cycle after the event, STATUS 0x{status:x}")
            bench.log.info(f"{name}, clear in the {trial} cycle: STATUS 0x{status:x}")
            if name == "REPORT":
                await bench.take_reports(1, timeout=5000)
    bench.finish()


# =============================================================================
# Interrupt
# =============================================================================
async def check_all_enables(bench, expected_status: int, name: str):
    env, board = bench.env, bench.board
    status = await status_bits(env)
    board.expect(status == expected_status, f"{name}: STATUS 0x{status:x}, expected "
                 f"0x{expected_status:x}")
    for enable in range(16):
        await env.write_ok(regs.IRQ_ENABLE, enable)
        await env.cycles(2)
        irq = int(bench.dut.irq.value)
        board.expect(irq == int(bool(status & enable)),
                     f"{name}: irq_o {irq} with STATUS 0x{status:x} and IRQ_ENABLE 0x{enable:x}")
    await env.write_ok(regs.IRQ_ENABLE, 0)


@cocotb.test()
async def interrupt_each_source(dut):
    """irq_o against every enable value, with each status source set on its own.

    A DONE job sets REPORT alone, a LATE job REPORT and JOB_ERROR, an abort
    of an unknown tag ABORT_MISSED and a burst of six samples INPUT_OVERFLOW.
    Clearing each bit drops the interrupt once no enabled bit is left.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    config = slot_config(255, 14)
    await bench.load_slot(0, config)
    board.expect(int(dut.irq.value) == 0, "irq_o high after reset")
    await check_all_enables(bench, 0, "after reset")

    scenario = signal_scenario(255, 32, 16, 1, seed=14, hypothesis=12, tag=0xE01,
                               code=config.code)
    await bench.run_job(scenario, name="DONE for REPORT")
    await check_all_enables(bench, regs.STATUS_REPORT, "DONE report")
    await clear_status(env)

    count = await env.sample_count()
    await env.submit_ok(bba_model.Job(m=32, l=16, k=1, tag=0xE02, immediate=False,
                                      start=(count - 3) % SAMPLE_RANGE))
    await env.cycles(PRELOAD_WAIT_CYCLES)
    await play_filler(env, 2)
    await bench.take_reports(1, timeout=5000)
    await env.cycles(10)
    await check_all_enables(bench, regs.STATUS_REPORT | regs.STATUS_JOB_ERROR, "LATE report")
    await env.write_ok(regs.STATUS, regs.STATUS_REPORT)
    await check_all_enables(bench, regs.STATUS_JOB_ERROR, "JOB_ERROR alone")
    await clear_status(env)

    await env.write_ok(regs.ABORT, 0xEEEE)
    await env.cycles(20)
    await check_all_enables(bench, regs.STATUS_ABORT_MISSED, "missed abort")

    await play_filler(env, 6, gaps=[1])
    await check_all_enables(bench, regs.STATUS_ABORT_MISSED | regs.STATUS_INPUT_OVERFLOW,
                            "missed abort and overflow")
    await env.write_ok(regs.IRQ_ENABLE, 0xF)
    await env.write_ok(regs.STATUS, regs.STATUS_ABORT_MISSED)
    await env.cycles(2)
    board.expect(int(dut.irq.value) == 1, "irq_o low with INPUT_OVERFLOW set and enabled")
    await env.write_ok(regs.STATUS, regs.STATUS_INPUT_OVERFLOW)
    await env.cycles(2)
    board.expect(int(dut.irq.value) == 0, "irq_o high with every bit cleared")
    await check_all_enables(bench, 0, "all cleared")
    bench.finish()


# =============================================================================
# Byte strobes
# =============================================================================
@cocotb.test()
async def strobes_on_registers_and_replica(dut):
    """Every strobe pattern on read-write registers and on the replica window."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    data = 0xA1B2C3D4
    targets = (("JOB_START", regs.JOB_START, 0xFFFFFFFF),
               ("JOB_DWELL", regs.JOB_DWELL, 0x017F01FF),
               ("JOB_THRESHOLD", regs.JOB_THRESHOLD, 0x00FFFFFF),
               ("IRQ_ENABLE", regs.IRQ_ENABLE, 0x0000000F),
               ("SLOT_SEC_CODE[2]", regs.slot_register(2, regs.SLOT_SEC_CODE), 0xFFFFFFFF),
               ("SLOT_SEC_CFG[6]", regs.slot_register(6, regs.SLOT_SEC_CFG), 0x07FF003F))
    for name, address, field_mask in targets:
        for strobe in range(16):
            old = 0x5E6F7081 & field_mask
            await env.write_ok(address, old)
            await env.write_ok(address, data, strobe=strobe)
            value = await env.read_ok(address)
            expected = strobe_merge(old, data, strobe) & field_mask
            board.expect(value == expected, f"{name} strobe 0b{strobe:04b}: 0x{value:08x}, "
                         f"expected 0x{expected:08x}")
    for strobe in range(16):
        address = regs.replica_address(4, strobe)
        old = 0x0F1E2D3C ^ (strobe * 0x01010101)
        await env.write_ok(address, old)
        await env.write_ok(address, data ^ strobe, strobe=strobe)
        value = await env.read_ok(address)
        expected = strobe_merge(old, data ^ strobe, strobe)
        board.expect(value == expected, f"REPLICA[4][{strobe}] strobe 0b{strobe:04b}: "
                     f"0x{value:08x}, expected 0x{expected:08x}")
    await env.write_ok(regs.IRQ_ENABLE, 0)
    bench.finish()


# =============================================================================
# Slot writes while in use
# =============================================================================
@cocotb.test()
async def slot_write_in_use(dut):
    """Writes to the slot of a running job or a queued job are refused and change nothing.

    Every slot register and several replica words are written with new
    values while a job takes samples from slot 0 and a timed job waits on
    slot 2; each write answers PSLVERR and reads back unchanged, while slot 1
    takes writes. Once slot 0's job has taken its last sample, a write to it
    is taken even though the job is still draining, and that job's report is
    DONE and bit-exact with the slot as it was. Aborting the queued job frees
    slot 2.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    scenario = signal_scenario(255, 32, 16, 1, seed=15, hypothesis=140, doppler_bins=2.0,
                               tag=0xF01)
    await bench.load_slot(0, scenario.slot_config)
    waiting_config = slot_config(300, 16, sec_length=3, sec_chip_length=600)
    await bench.load_slot(2, waiting_config)
    await bench.load_slot(1, slot_config(127, 17))
    count = await env.sample_count()
    waiting = bba_model.Job(m=32, l=16, k=1, slot=2, tag=0xF02, immediate=False,
                            start=(count + (1 << 30)) % SAMPLE_RANGE)
    await env.submit_ok(scenario.job)
    await env.submit_ok(waiting)
    await env.cycles(PRELOAD_WAIT_CYCLES)
    env.load_samples(scenario.samples_i, scenario.samples_q)
    base = await env.play()
    await wait_samples_started(env, 100)

    async def refused_everywhere(slot: int, config, name: str):
        words = regs.slot_words(config)
        writes = [(regs.slot_register(slot, regs.SLOT_LENGTH), "length", 200),
                  (regs.slot_register(slot, regs.SLOT_SEC_CODE), "sec_code", 0x13579BDF),
                  (regs.slot_register(slot, regs.SLOT_SEC_CFG), "sec_cfg", (5 << 16) | 7)]
        for address, key, value in writes:
            board.expect(await env.write(address, value), f"{name}: {key} write taken")
            seen = await env.read_ok(address)
            board.expect(seen == words[key], f"{name}: {key} 0x{seen:08x} after a refused "
                         f"write, was 0x{words[key]:08x}")
        for word in (0, 3, len(words["replica"]) - 1, 63):
            address = regs.replica_address(slot, word)
            before = await env.read_ok(address)
            board.expect(await env.write(address, ~before & 0xFFFFFFFF),
                         f"{name}: REPLICA word {word} write taken")
            seen = await env.read_ok(address)
            board.expect(seen == before, f"{name}: REPLICA word {word} changed by a refused "
                         f"write")

    await refused_everywhere(0, scenario.slot_config, "running job's slot")
    await refused_everywhere(2, waiting_config, "queued job's slot")
    board.expect(not await env.write(regs.slot_register(1, regs.SLOT_SEC_CODE), 0x2468ACE0),
                 "write to an idle slot refused while a job runs")
    _, running, _ = await queue_state(env)
    board.expect(running == 1, "the job is no longer taking samples during the checks")

    await env.wait_played()
    address = regs.slot_register(0, regs.SLOT_SEC_CODE)
    board.expect(not await env.write(address, 0x0F0F0F0F),
                 "slot write refused after its job took its last sample")
    board.expect(await env.read_ok(address) == 0x0F0F0F0F, "slot write after the dwell lost")
    reports = await bench.take_reports(1, timeout=20000)
    board.expect(reports[0]["fields"]["start"] == base, "running job START")
    check_done(bench, reports[0], scenario, base, "job whose slot was written")
    await env.write_ok(address, scenario.slot_config.sec_code)

    await env.write_ok(regs.ABORT, waiting.tag)
    reports = await bench.take_reports(1, timeout=5000)
    check_empty(bench, reports[0], waiting.tag, bba_model.STATUS_ABORTED, waiting.start,
                "aborted queued job")
    board.expect(not await env.write(regs.slot_register(2, regs.SLOT_SEC_CODE), 0x1),
                 "slot write refused after its queued job was aborted")
    bench.finish()


# =============================================================================
# Misaligned addresses
# =============================================================================
@cocotb.test()
async def misaligned_refused(dut):
    """Offsets one to three bytes past a register answer PSLVERR and act on nothing.

    A misaligned JOB_SUBMIT queues nothing, a misaligned ABORT aborts nothing
    and sets no status, a misaligned STATUS write clears nothing, and the
    register, slot and replica word beside each offset keep their values.
    """
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    config = slot_config(255, 18)
    await bench.load_slot(0, config)
    count = await env.sample_count()
    queued_job = bba_model.Job(m=32, l=16, k=1, tag=0xAB, immediate=False,
                               start=(count + (1 << 30)) % SAMPLE_RANGE)
    await env.submit_ok(queued_job)
    await env.write_ok(regs.JOB_TAG, 0x1234)
    await env.write_ok(regs.IRQ_ENABLE, 0x5)
    await env.write_ok(regs.ABORT, 0x7777)
    await env.cycles(20)
    watched = {"STATUS": regs.STATUS, "IRQ_ENABLE": regs.IRQ_ENABLE,
               "QUEUE_STATUS": regs.QUEUE_STATUS, "JOB_TAG": regs.JOB_TAG,
               "SLOT_LENGTH[0]": regs.slot_register(0, regs.SLOT_LENGTH),
               "REPLICA[0][1]": regs.replica_address(0, 1)}
    before = {name: await env.read_ok(address) for name, address in watched.items()}
    board.expect(before["STATUS"] == regs.STATUS_ABORT_MISSED,
                 f"STATUS 0x{before['STATUS']:x} before the misaligned writes")

    targets = (("STATUS", regs.STATUS, 0xF), ("IRQ_ENABLE", regs.IRQ_ENABLE, 0xA),
               ("ABORT", regs.ABORT, regs.ABORT_ALL | 0xAB), ("JOB_TAG", regs.JOB_TAG, 0xFFFF),
               ("JOB_SUBMIT", regs.JOB_SUBMIT, 1),
               ("SLOT_LENGTH[0]", regs.slot_register(0, regs.SLOT_LENGTH), 300),
               ("REPLICA[0][1]", regs.replica_address(0, 1), 0xFFFFFFFF))
    for name, address, value in targets:
        for misalign in (1, 2, 3):
            data, error = await env.read(address + misalign)
            board.expect(error and data == 0, f"read of {name} + {misalign}: PSLVERR {error}, "
                         f"data 0x{data:08x}")
            error = await env.write(address + misalign, value)
            board.expect(error, f"write to {name} + {misalign} gave no PSLVERR")
    await env.cycles(50)
    for name, address in watched.items():
        value = await env.read_ok(address)
        board.expect(value == before[name], f"{name} 0x{value:08x} after misaligned writes, "
                     f"was 0x{before[name]:08x}")
    board.expect(env.beats_taken() == env.beats_read, "report after misaligned writes")

    await env.write_ok(regs.ABORT, queued_job.tag)
    reports = await bench.take_reports(1, timeout=5000)
    check_empty(bench, reports[0], queued_job.tag, bba_model.STATUS_ABORTED, queued_job.start,
                "queued job")
    await env.write_ok(regs.IRQ_ENABLE, 0)
    bench.finish()
