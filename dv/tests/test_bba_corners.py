# =============================================================================
# test_bba_corners.py : corner cases of the search
# =============================================================================

import cocotb
from model import bba_model, bba_stimulus

import bba_regs as regs
from bba_flow import Bench, signal_scenario


async def checked_job(dut, name, slots=None, **scenario_args):
    bench = Bench(dut)
    await bench.start()
    scenario = signal_scenario(**scenario_args)
    for slot, config in (slots or {}).items():
        await bench.load_slot(slot, config)
    result, fields, _ = await bench.run_job(scenario, name=name, tail=24)
    return bench, scenario, result, fields


@cocotb.test()
async def doppler_half_bin(dut):
    """Residual carrier exactly half a bin from two bins."""
    bench, _, result, fields = await checked_job(
        dut, "half bin", code_length=211, m=32, l=16, k=1, seed=31, hypothesis=140,
        doppler_bins=3.5, amplitude=1.5, noise=1.0)
    bench.board.expect(fields["peak_bin"] in (3, 4), f"half bin: peak in bin {fields['peak_bin']}")
    bench.finish()


@cocotb.test()
async def window_wraps_code_end(dut):
    """Window start near chip 0, so the hypotheses behind it wrap to the code's end.

    The signal's chip 0 sits on hypothesis 200, whose neighbors 201 and up are
    the last chips of the code.
    """
    bench, scenario, _, fields = await checked_job(
        dut, "wrap", code_length=255, m=32, l=16, k=2, seed=32, hypothesis=200,
        doppler_bins=-2.0, amplitude=1.5, noise=1.0)
    bench.board.expect(scenario.job.chip == 100, f"wrap: window start chip {scenario.job.chip}")
    bench.board.expect(fields["peak_hyp"] == 200, f"wrap: peak at {fields['peak_hyp']}")
    bench.finish()


@cocotb.test()
async def secondary_transition_in_segment(dut):
    """511-chip code, S = 2,046, a secondary transition 121 chips into segment 0."""
    secondary = [0, 1, 1, 0, 1, 0, 0, 1]
    bench, scenario, result, fields = await checked_job(
        dut, "secondary", code_length=511, m=64, l=32, k=2, seed=33, hypothesis=50,
        chip_offset=1900, doppler_bins=1.0, amplitude=1.5, noise=1.0, secondary=secondary,
        sec_chip_length=2046, sec_wipe=True)
    job = scenario.job
    bench.board.expect((job.sec_pos, job.sec_index) == (1925, 0),
                       f"secondary: window at position {job.sec_pos}, index {job.sec_index}")
    bench.board.expect(fields["peak_hyp"] == 50, f"secondary: peak at {fields['peak_hyp']}")
    bench.finish()


@cocotb.test()
async def strong_signal_block_exponent(dut):
    """A near full-scale signal whose dumps take the smallest block exponents."""
    bench, _, result, fields = await checked_job(
        dut, "strong", code_length=401, m=64, l=32, k=2, seed=34, hypothesis=222,
        doppler_bins=0.3, amplitude=7.0, noise=0.3)
    bench.board.expect(int(result.exponents.min()) == 0,
                       f"strong: smallest block exponent {int(result.exponents.min())}, want 0")
    bench.board.expect(int(result.exponents.max()) >= 2,
                       f"strong: largest block exponent {int(result.exponents.max())}")
    bench.finish()


@cocotb.test()
async def eight_slots_job_on_slot_7(dut):
    """All eight slots loaded with different codes, the job on slot 7."""
    slots = {slot: bba_model.SlotConfig(code=bba_stimulus.random_code(127 + 50 * slot, 60 + slot),
                                        code_length=127 + 50 * slot) for slot in range(7)}
    bench, scenario, _, fields = await checked_job(
        dut, "slot 7", slots=slots, code_length=509, m=32, l=16, k=1, seed=35, slot=7,
        hypothesis=301, doppler_bins=-4.0, amplitude=1.5, noise=1.0)
    words = regs.slot_words(scenario.slot_config)
    for word_index in (0, 7, 15):
        value = await bench.env.read_ok(regs.replica_address(7, word_index))
        bench.board.expect(value == words["replica"][word_index],
                           f"slot 7 replica word {word_index} reads 0x{value:08x}")
    bench.board.expect(fields["peak_hyp"] == 301, f"slot 7: peak at {fields['peak_hyp']}")
    bench.finish()


@cocotb.test()
async def short_code_alias(dut):
    """A 127-chip code fills the window three times, so the second peak is an alias."""
    bench, _, result, fields = await checked_job(
        dut, "alias", code_length=127, m=32, l=16, k=1, seed=36, hypothesis=60,
        doppler_bins=2.0, amplitude=1.5, noise=1.0)
    bench.board.expect(fields["peak_hyp"] in (60, 314), f"alias: peak at {fields['peak_hyp']}")
    bench.board.expect({fields["peak_hyp"], fields["second_hyp"]} == {60, 314},
                       f"alias: peak {fields['peak_hyp']}, second {fields['second_hyp']}")
    bench.board.expect(fields["second_bin"] == fields["peak_bin"],
                       f"alias: second bin {fields['second_bin']}, peak bin {fields['peak_bin']}")
    bench.finish()


@cocotb.test()
async def weak_half_bin_zero_carrier(dut):
    """Weak signal half a bin off a zero carrier word, K = 8: peak against the float model.

    With the carrier word at zero the mixer does not rotate, and its rounding
    of odd inputs leaves a steady offset that the code folds into the cells.
    """
    bench, _, _, fields = await checked_job(
        dut, "weak half bin", code_length=255, m=32, l=32, k=8, seed=703, hypothesis=100,
        doppler_bins=0.5, amplitude=0.21, noise=1.5, code_seed=7)
    bench.board.expect(fields["peak_hyp"] == 100, f"weak half bin: peak at {fields['peak_hyp']}")
    bench.finish()
