# =============================================================================
# test_bba_mutants.py : cases added for surviving mutants
# =============================================================================

import cocotb
import numpy as np
from model import bba_model

import bba_regs as regs
from bba_flow import Bench

QUEUE_FIELD = 0xF


def slot_legal(length: int, sec_length: int, sec_chip_length: int) -> bool:
    """Whether the model takes these slot values as a programmed slot."""
    try:
        bba_model.SlotConfig(code=np.zeros(max(length, 1), dtype=np.int64), code_length=length,
                             sec_length=sec_length, sec_chip_length=sec_chip_length)
    except ValueError:
        return False
    return True


async def write_slot_fields(env, slot: int, length: int, sec_length: int, sec_chip_length: int):
    """Slot length and secondary config as raw register fields, legal or not."""
    await env.write_ok(regs.slot_register(slot, regs.SLOT_LENGTH), length & 0x7FF)
    await env.write_ok(regs.slot_register(slot, regs.SLOT_SEC_CFG),
                       ((sec_chip_length & 0x7FF) << 16) | (sec_length & 0x3F))


@cocotb.test()
async def slot_programmed_each_bound(dut):
    """Each bound of a programmed slot decides the submit alone, the others being legal."""
    bench = Bench(dut)
    await bench.start()
    env, board = bench.env, bench.board

    # Window at the origin, so only the slot fields can refuse the submit
    job = bba_model.Job(m=32, l=16, k=1, tag=0x40, immediate=False, start=1 << 30)

    # Refused values on slot 0, which no queued job ever holds
    cases = [(126, 4, 300), (2047, 4, 300), (255, 33, 300), (255, 63, 300), (255, 4, 2047)]
    for length, sec_length, sec_chip_length in cases:
        await write_slot_fields(env, 0, length, sec_length, sec_chip_length)
        error = await env.submit(bba_model.Job(**{**job.__dict__, "slot": 0}))
        expected = not slot_legal(length, sec_length, sec_chip_length)
        board.expect(error == expected,
                     f"slot length {length}, secondary length {sec_length}, S {sec_chip_length}: "
                     f"refused {error}, expected {expected}")
        board.expect((await env.read_ok(regs.QUEUE_STATUS)) & QUEUE_FIELD == 0,
                     "a refused submit queued a job")

    # Edge values taken, one slot each, as a queued job holds its slot
    edges = [(127, 1, 1), (2046, 32, 2046), (127, 32, 1), (2046, 1, 2046)]
    for index, (length, sec_length, sec_chip_length) in enumerate(edges):
        slot = index + 1
        await write_slot_fields(env, slot, length, sec_length, sec_chip_length)
        error = await env.submit(bba_model.Job(**{**job.__dict__, "slot": slot,
                                                  "tag": job.tag + slot}))
        expected = not slot_legal(length, sec_length, sec_chip_length)
        board.expect(error == expected,
                     f"slot length {length}, secondary length {sec_length}, S {sec_chip_length}: "
                     f"refused {error}, expected {expected}")
    queued = (await env.read_ok(regs.QUEUE_STATUS)) & QUEUE_FIELD
    board.expect(queued == len(edges), f"{queued} jobs queued, expected {len(edges)}")
    bench.finish()
