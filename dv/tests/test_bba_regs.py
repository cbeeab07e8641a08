# =============================================================================
# test_bba_regs.py : registers, code slots and submit refusals
# =============================================================================

import cocotb
import numpy as np
from model import bba_model, bba_stimulus

import bba_regs as regs
from bba_flow import Bench, signal_scenario

QUEUE_FIELD = 0xF


def slot_config(length: int, seed: int, sec_length: int = 1, sec_chip_length: int = 2046):
    return bba_model.SlotConfig(code=bba_stimulus.random_code(length, seed), code_length=length,
                                sec_code=bba_stimulus.bits_to_word(
                                    bba_stimulus.random_secondary(sec_length, seed)),
                                sec_length=sec_length, sec_chip_length=sec_chip_length)


async def queued(env) -> int:
    return (await env.read_ok(regs.QUEUE_STATUS)) & QUEUE_FIELD


@cocotb.test()
async def identity_and_reset_values(dut):
    """ID, reset values, read-write masks and unmapped offsets."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board

    ident = await env.read_ok(regs.ID)
    board.expect(ident >> 16 == 0xBBA0, f"ID.BLOCK 0x{ident >> 16:04x}")
    board.expect((ident >> 8) & 0xFF == 0x10, f"ID.VERSION 0x{(ident >> 8) & 0xFF:02x}")
    built = int(dut.build_options.value)
    board.expect(ident & 0x7 == built, f"ID options 0x{ident & 7:x}, built 0x{built:x}")
    board.expect(ident & 0xF8 == 0, f"ID reserved bits 0x{ident & 0xF8:x}")

    for address, name in ((regs.STATUS, "STATUS"), (regs.IRQ_ENABLE, "IRQ_ENABLE"),
                          (regs.QUEUE_STATUS, "QUEUE_STATUS"), (regs.SAMPLE_COUNT, "SAMPLE_COUNT"),
                          (regs.JOB_TAG, "JOB_TAG"), (regs.JOB_DWELL, "JOB_DWELL"),
                          (regs.JOB_CARRIER, "JOB_CARRIER"), (regs.JOB_START, "JOB_START"),
                          (regs.slot_register(5, regs.SLOT_LENGTH), "SLOT_LENGTH[5]")):
        value = await env.read_ok(address)
        board.expect(value == 0, f"{name} reads 0x{value:08x} after reset")
    board.expect(int(dut.irq.value) == 0, "irq_o high after reset")

    # Staging registers keep what is written, within their fields
    for address, width in ((regs.JOB_TAG, 16), (regs.JOB_CARRIER, 32), (regs.JOB_RATE, 24),
                           (regs.JOB_CODE_RATE, 32), (regs.JOB_THRESHOLD, 24),
                           (regs.JOB_START, 32)):
        await env.write_ok(address, 0xFFFFFFFF)
        value = await env.read_ok(address)
        board.expect(value == (1 << width) - 1, f"0x{address:03x} reads 0x{value:08x}")
    await env.write_ok(regs.JOB_MODE, 0xFFFFFFFF)
    value = await env.read_ok(regs.JOB_MODE)
    board.expect(value == 0x307, f"JOB_MODE reads 0x{value:08x}")
    await env.write_ok(regs.JOB_DWELL, 0xFFFFFFFF)
    value = await env.read_ok(regs.JOB_DWELL)
    board.expect(value == 0x017F01FF, f"JOB_DWELL reads 0x{value:08x}")
    await env.write_ok(regs.JOB_WINDOW, 0xFFFFFFFF)
    value = await env.read_ok(regs.JOB_WINDOW)
    board.expect(value == 0x0FFFFFFF, f"JOB_WINDOW reads 0x{value:08x}")

    # Byte strobes
    await env.write_ok(regs.JOB_CARRIER, 0x00000000)
    await env.write_ok(regs.JOB_CARRIER, 0x12345678, strobe=0b0101)
    value = await env.read_ok(regs.JOB_CARRIER)
    board.expect(value == 0x00340078, f"JOB_CARRIER after strobed write 0x{value:08x}")

    # Read-only registers ignore writes without an error
    error = await env.write(regs.ID, 0)
    board.expect(not error, "write to ID refused")
    board.expect(await env.read_ok(regs.ID) == ident, "ID changed by a write")

    # Unmapped and unaligned offsets answer PSLVERR with zero data and change nothing
    await env.write_ok(regs.JOB_TAG, 0x1234)
    for address in (0x018, 0x01C, 0x048, 0x0FC, 0x10C, 0x7FC, 0x002, 0x021, 0x803):
        data, error = await env.read(address)
        board.expect(error, f"read of 0x{address:03x} gave no PSLVERR")
        board.expect(data == 0, f"read of 0x{address:03x} gave data 0x{data:08x}")
        error = await env.write(address, 0xFFFFFFFF)
        board.expect(error, f"write to 0x{address:03x} gave no PSLVERR")
    board.expect(await env.read_ok(regs.JOB_TAG) == 0x1234, "unaligned write changed JOB_TAG")
    bench.finish()


@cocotb.test()
async def slots_and_replica(dut):
    """Slot registers and the replica window read back, with byte strobes."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    configs = {slot: slot_config(127 + 48 * slot, 40 + slot, sec_length=1 + 4 * slot,
                                 sec_chip_length=100 + slot) for slot in range(8)}
    for slot, config in configs.items():
        await env.load_slot(slot, config)
    for slot, config in configs.items():
        words = regs.slot_words(config)
        for word_index, word in enumerate(words["replica"]):
            value = await env.read_ok(regs.replica_address(slot, word_index))
            board.expect(value == word, f"REPLICA[{slot}][{word_index}] 0x{value:08x}, "
                         f"wrote 0x{word:08x}")
        for offset, key in ((regs.SLOT_LENGTH, "length"), (regs.SLOT_SEC_CODE, "sec_code"),
                            (regs.SLOT_SEC_CFG, "sec_cfg")):
            value = await env.read_ok(regs.slot_register(slot, offset))
            board.expect(value == words[key], f"slot {slot} {key} 0x{value:08x}, "
                         f"wrote 0x{words[key]:08x}")

    # Strobed replica write touches only its bytes
    address = regs.replica_address(3, 63)
    await env.write_ok(address, 0xA5A5A5A5)
    await env.write_ok(address, 0x5A5A5A5A, strobe=0b1000)
    value = await env.read_ok(address)
    board.expect(value == 0x5AA5A5A5, f"strobed replica write gave 0x{value:08x}")
    bench.finish()


@cocotb.test()
async def submit_refusals(dut):
    """Out-of-range fields, unprogrammed slots, a full queue and slots in use."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    config = slot_config(255, 7, sec_length=4, sec_chip_length=300)
    await env.load_slot(0, config)
    good = bba_model.Job(m=32, l=16, k=1, tag=0x10, immediate=False, start=1 << 30)

    refused = {
        "M = 31": dict(m=31),
        "M = 0": dict(m=0),
        "K = 0": dict(k=0),
        "K = 65": dict(k=65),
        "chip at code length": dict(chip=255),
        "secondary position at S": dict(sec_pos=300),
        "secondary index at its length": dict(sec_index=4),
        "unprogrammed slot": dict(slot=3),
    }
    for name, change in refused.items():
        job = bba_model.Job(**{**good.__dict__, **change})
        error = await env.submit(job)
        board.expect(error, f"submit with {name} was not refused")
        board.expect(await queued(env) == 0, f"submit with {name} queued a job")

    # Edge values are taken
    accepted = [dict(m=32, l=16, k=1), dict(m=511, l=32, k=64, chip=254, sec_pos=299, sec_index=3),
                dict(m=33, l=32, k=7, half=1)]
    for index, change in enumerate(accepted):
        job = bba_model.Job(**{**good.__dict__, **change, "tag": 0x20 + index})
        board.expect(not await env.submit(job), f"legal submit {change} refused")
    board.expect(await queued(env) == 3, "three jobs are not queued")

    # A command register acts whatever the strobes
    error = await env.write(regs.JOB_SUBMIT, 0, strobe=0)
    board.expect(not error, "submit with no strobes refused")
    board.expect(await queued(env) == 4, "submit with no strobes queued nothing")

    # Slot in use: writes refused, reads allowed
    words = regs.slot_words(config)
    error = await env.write(regs.slot_register(0, regs.SLOT_LENGTH), 300)
    board.expect(error, "SLOT_LENGTH write to a slot in use not refused")
    error = await env.write(regs.replica_address(0, 2), 0)
    board.expect(error, "REPLICA write to a slot in use not refused")
    data, error = await env.read(regs.replica_address(0, 2))
    board.expect(not error and data == words["replica"][2], "REPLICA read of a slot in use")
    data = await env.read_ok(regs.slot_register(0, regs.SLOT_LENGTH))
    board.expect(data == 255, f"refused SLOT_LENGTH write changed it to {data}")
    other = slot_config(130, 8)
    await env.load_slot(1, other)

    # Fill the queue to eight, the ninth is refused
    for index in range(4):
        job = bba_model.Job(**{**good.__dict__, "tag": 0x30 + index})
        board.expect(not await env.submit(job), f"submit {5 + index} of 8 refused")
    board.expect(await queued(env) == 8, "queue does not hold eight jobs")
    error = await env.submit(bba_model.Job(**{**good.__dict__, "tag": 0x99}))
    board.expect(error, "ninth submit not refused")
    board.expect(await queued(env) == 8, "refused ninth submit changed the queue")
    status = await env.read_ok(regs.QUEUE_STATUS)
    board.expect((status >> 16) & 0x1F == 8, f"QUEUE_STATUS.RECORDS {(status >> 16) & 0x1F}")
    bench.finish()


@cocotb.test()
async def late_job_and_interrupt(dut):
    """A timed job whose timestamp has passed gets a LATE report and raises the interrupt."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board
    await env.load_slot(2, slot_config(127, 3))
    await env.write_ok(regs.IRQ_ENABLE, regs.STATUS_REPORT | regs.STATUS_JOB_ERROR)

    # Run the counter forward, then submit a job timed in the past
    env.load_samples(np.zeros(40, dtype=np.int64), np.zeros(40, dtype=np.int64))
    await env.play()
    await env.wait_played()
    count = await env.sample_count()
    board.expect(count == 40, f"SAMPLE_COUNT {count} after 40 samples")
    late = bba_model.Job(m=32, l=16, k=1, slot=2, tag=0x4C, immediate=False, start=count - 20)
    await env.submit_ok(late)
    board.expect(int(dut.irq.value) == 0, "irq_o before any report")
    await env.cycles(400)
    env.load_samples(np.ones(8, dtype=np.int64), np.ones(8, dtype=np.int64))
    await env.play()
    reports = await bench.take_reports(1, timeout=5000)
    await env.wait_played()
    expected = bba_model.report_beats(None, late.tag, bba_model.STATUS_LATE, late.start,
                                      reports[0]["sequence"], bench.options.neighborhood)
    board.check_report(reports[0]["beats"], expected, "LATE report")
    await env.cycles(4)
    status = await env.read_ok(regs.STATUS)
    board.expect(status & 3 == 3, f"STATUS 0x{status:x} after a LATE report")
    board.expect(int(dut.irq.value) == 1, "irq_o low with REPORT enabled and set")
    await env.write_ok(regs.STATUS, regs.STATUS_REPORT)
    status = await env.read_ok(regs.STATUS)
    board.expect(status & 3 == 2, f"STATUS 0x{status:x} after clearing REPORT")
    board.expect(int(dut.irq.value) == 1, "irq_o low with JOB_ERROR enabled and set")
    await env.write_ok(regs.STATUS, regs.STATUS_JOB_ERROR)
    await env.cycles(2)
    board.expect(int(dut.irq.value) == 0, "irq_o high after clearing both bits")
    board.expect(await queued(env) == 0, "LATE job still queued")

    # The next job runs normally, and its report follows in sequence
    scenario = signal_scenario(code_length=127, m=32, l=16, k=1, seed=21, hypothesis=9, slot=2,
                               tag=0x4D, doppler_bins=-1.0, code=bba_stimulus.random_code(127, 3))
    await bench.run_job(scenario, name="after LATE")
    bench.finish()
