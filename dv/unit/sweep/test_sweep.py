# =============================================================================
# test_sweep.py : detector sweep unit tests against the fixed-point model
# =============================================================================

import math

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import bba_model as model

HYP_COUNT = model.HYP_COUNT
CELL_MAX = (1 << model.CELL_BITS) - 1
THRESHOLD_MAX = (1 << 24) - 1
EXP_MAX = model.EXP_MAX
WORD_CELLS = 8
CLOCK_NS = 2.546
RESULT_TIMEOUT = 3000


# =============================================================================
# Helpers
# =============================================================================
def neighborhood_built() -> bool:
    return cocotb.plusargs.get("neighborhood", "1") != "0"


def seed_rng(salt: int) -> np.random.Generator:
    return np.random.default_rng([cocotb.RANDOM_SEED, salt])


def multiplier_for(pfa: float) -> int:
    return min(THRESHOLD_MAX, int(round(-math.log(pfa) * (1 << model.THRESHOLD_FRAC))))


def row_exponents(final: np.ndarray, dwell_scale: int, rng) -> np.ndarray:
    """Random row exponents at or above D that keep every stored cell in 24 bits."""
    rows = np.empty(HYP_COUNT, dtype=np.int64)
    for hyp in range(HYP_COUNT):
        width = int(final[hyp].max()).bit_length()
        headroom = min((model.CELL_BITS - width) // 2, EXP_MAX - dwell_scale)
        rows[hyp] = dwell_scale + int(rng.integers(0, headroom + 1))
    return rows


async def reset(dut):
    dut.rst_ni.value = 0
    for name in ("load_word_valid_i", "load_bank_i", "load_addr_i", "load_word_i",
                 "load_exponent_valid_i", "load_row_i", "load_exponent_i",
                 "final_valid_i", "final_first_i", "final_last_i", "final_l32_i",
                 "final_dwell_scale_i", "final_record_i", "final_hyp_i",
                 "final_position_i", "final_value_i", "threshold_i", "result_ready_i"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk_i, 4)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 2)


async def load_map(dut, final, l, dwell_scale, rows, rng):
    """Writes the map so that each stored cell aligns back to its final value."""
    for hyp in range(HYP_COUNT):
        shift = 2 * int(rows[hyp] - dwell_scale)
        for word in range(4):
            packed = 0
            for lane in range(WORD_CELLS):
                position = WORD_CELLS * word + lane
                if position < l:
                    low = int(rng.integers(0, 1 << shift)) if shift else 0
                    stored = (int(final[hyp, position]) << shift) | low
                else:
                    stored = int(rng.integers(0, CELL_MAX + 1))
                assert stored <= CELL_MAX
                packed |= stored << (model.CELL_BITS * lane)
            dut.load_word_valid_i.value = 1
            dut.load_bank_i.value = word & 1
            dut.load_addr_i.value = 2 * hyp + (word >> 1)
            dut.load_word_i.value = packed
            await RisingEdge(dut.clk_i)
    dut.load_word_valid_i.value = 0
    for hyp in range(HYP_COUNT):
        dut.load_exponent_valid_i.value = 1
        dut.load_row_i.value = hyp
        dut.load_exponent_i.value = int(rows[hyp])
        await RisingEdge(dut.clk_i)
    dut.load_exponent_valid_i.value = 0


async def stream_final(dut, final, l, dwell_scale, record, rng, gap_rate):
    """Sends the final values in scan order, with random idle cycles."""
    for hyp in range(HYP_COUNT):
        for position in range(l):
            while rng.random() < gap_rate:
                dut.final_valid_i.value = 0
                await RisingEdge(dut.clk_i)
            dut.final_valid_i.value = 1
            dut.final_first_i.value = int(hyp == 0 and position == 0)
            dut.final_last_i.value = int(hyp == HYP_COUNT - 1 and position == l - 1)
            dut.final_l32_i.value = int(l == 32)
            dut.final_dwell_scale_i.value = dwell_scale
            dut.final_record_i.value = record
            dut.final_hyp_i.value = hyp
            dut.final_position_i.value = position
            dut.final_value_i.value = int(final[hyp, position])
            await RisingEdge(dut.clk_i)
    dut.final_valid_i.value = 0
    dut.final_first_i.value = 0
    dut.final_last_i.value = 0


def read_result(dut) -> dict:
    neighbor_word = int(dut.result_neighbor_o.value)
    return {
        "record": int(dut.result_record_o.value),
        "dwell_scale": int(dut.result_dwell_scale_o.value),
        "peak_hyp": int(dut.result_peak_hyp_o.value),
        "peak_bin": int(dut.result_peak_bin_o.value),
        "peak_value": int(dut.result_peak_value_o.value),
        "second_hyp": int(dut.result_second_hyp_o.value),
        "second_bin": int(dut.result_second_bin_o.value),
        "second_value": int(dut.result_second_value_o.value),
        "sum": int(dut.result_sum_o.value),
        "floor": int(dut.result_floor_o.value),
        "crossings": int(dut.result_crossings_o.value),
        "detect": bool(int(dut.result_detect_o.value)),
        "neighbor": [(neighbor_word >> (model.CELL_BITS * index)) & CELL_MAX
                     for index in range(9)],
    }


def expected_result(final, l, threshold, dwell_scale, record) -> dict:
    expected = dict(model.detect(final, l, threshold))
    expected["detect"] = bool(expected["detect"])
    expected["record"] = record
    expected["dwell_scale"] = dwell_scale
    if not neighborhood_built():
        expected["neighbor"] = [0] * 9
    return expected


def compare(dut, name, got, expected):
    wrong = [key for key in expected if got[key] != expected[key]]
    for key in wrong:
        dut._log.error(f"{name}: {key} is {got[key]}, model gives {expected[key]}")
    assert not wrong, f"{name}: fields differ from the model: {', '.join(wrong)}"


async def wait_result(dut, timeout=RESULT_TIMEOUT) -> int:
    for cycle in range(timeout):
        await ReadOnly()
        if int(dut.result_valid_o.value):
            return cycle
        await RisingEdge(dut.clk_i)
    raise AssertionError(f"no result within {timeout} cycles")


async def take_result(dut, rng, hold_max=20) -> dict:
    """Holds ready low for a while, checks the result holds, then takes it."""
    first = read_result(dut)
    for _ in range(int(rng.integers(0, hold_max + 1))):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert int(dut.result_valid_o.value), "result valid dropped before it was taken"
        assert read_result(dut) == first, "result changed before it was taken"
    await RisingEdge(dut.clk_i)
    dut.result_ready_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.result_ready_i.value = 0
    return first


async def run_job(dut, name, final, l, threshold, dwell_scale, record, rng, gap_rate=0.0):
    """One job: load, stream, check the result and the report latency."""
    final = np.asarray(final, dtype=np.int64)
    rows = row_exponents(final, dwell_scale, rng)
    await load_map(dut, final, l, dwell_scale, rows, rng)
    dut.threshold_i.value = threshold
    await stream_final(dut, final, l, dwell_scale, record, rng, gap_rate)
    latency = await wait_result(dut) + 1
    got = await take_result(dut, rng)
    compare(dut, name, got, expected_result(final, l, threshold, dwell_scale, record))
    dut._log.info(f"{name}: L = {l}, last final value to result valid {latency} cycles, "
                  f"{got['crossings']} crossings")
    return latency


async def start(dut):
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    await reset(dut)


def noise_map(rng, l, mean, peak=None):
    final = np.minimum(rng.exponential(mean, size=(HYP_COUNT, l)).astype(np.int64), CELL_MAX)
    if peak is not None:
        hyp, position, value = peak
        final[hyp, position] = value
    return final


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def noise_with_peak(dut):
    """Exponential noise with one strong cell, both lengths, Pfa 1e-2."""
    await start(dut)
    rng = seed_rng(1)
    threshold = multiplier_for(1e-2)
    for index, l in enumerate((32, 16, 32, 16)):
        peak = (int(rng.integers(1, HYP_COUNT - 1)), int(rng.integers(0, l)), 60000)
        final = noise_map(rng, l, 1500.0, peak)
        await run_job(dut, f"noise {index}", final, l, threshold,
                      int(rng.integers(0, 6)), int(rng.integers(0, 16)), rng, gap_rate=0.1)


@cocotb.test()
async def neighborhood_edges(dut):
    """Peaks on the first and last hypothesis and on the wrapping bins."""
    await start(dut)
    rng = seed_rng(2)
    threshold = multiplier_for(1e-3)
    cases = []
    for l in (16, 32):
        bins = model.bitrev_table(l)
        position_of_bin = {int(b): p for p, b in enumerate(bins)}
        for hyp, bin_number in ((0, 0), (HYP_COUNT - 1, l - 1), (0, l - 1),
                                (HYP_COUNT - 1, 0), (1, 1), (200, l // 2)):
            cases.append((l, hyp, position_of_bin[bin_number]))
    for index, (l, hyp, position) in enumerate(cases):
        final = noise_map(rng, l, 800.0, (hyp, position, 40000))
        # strong neighbors, so that a wrong exclusion shows as the second peak
        for dh in (-1, 0, 1):
            for db in (-1, 0, 1):
                neighbor_hyp = hyp + dh
                if 0 <= neighbor_hyp < HYP_COUNT and (dh, db) != (0, 0):
                    neighbor_bin = (int(model.bitrev(position, l)) + db) % l
                    neighbor_position = int(model.bitrev(neighbor_bin, l))
                    final[neighbor_hyp, neighbor_position] = 30000 + 100 * (3 * dh + db)
        await run_job(dut, f"edge {index}", final, l, threshold, 2, index % 16, rng)


@cocotb.test()
async def ties_and_extremes(dut):
    """Equal cells, an empty map, zero and full-scale thresholds, full-scale cells."""
    await start(dut)
    rng = seed_rng(3)
    jobs = []
    for l in (16, 32):
        jobs.append(("constant equal", np.full((HYP_COUNT, l), 777), l, 1 << 16))
        jobs.append(("constant below", np.full((HYP_COUNT, l), 777), l, (1 << 16) - 1))
        jobs.append(("zero map", np.zeros((HYP_COUNT, l), dtype=np.int64), l, 0))
        jobs.append(("small values", rng.integers(0, 4, size=(HYP_COUNT, l)), l, 0))
        jobs.append(("small values max threshold", rng.integers(0, 4, size=(HYP_COUNT, l)),
                     l, THRESHOLD_MAX))
        jobs.append(("full scale", CELL_MAX - rng.integers(0, 3, size=(HYP_COUNT, l)), l,
                     THRESHOLD_MAX))
        jobs.append(("full scale low threshold",
                     CELL_MAX - rng.integers(0, 3, size=(HYP_COUNT, l)), l, 1 << 16))
    for index, (name, final, l, threshold) in enumerate(jobs):
        await run_job(dut, f"{name} L{l}", final, l, threshold, 0, index % 16, rng)


@cocotb.test()
async def second_peak_order(dut):
    """Several cells share the largest value outside the neighborhood."""
    await start(dut)
    rng = seed_rng(4)
    for index, l in enumerate((32, 16, 32)):
        final = rng.integers(0, 1000, size=(HYP_COUNT, l))
        peak_hyp = int(rng.integers(0, HYP_COUNT))
        final[peak_hyp, int(rng.integers(0, l))] = 90000
        for _ in range(6):
            final[int(rng.integers(0, HYP_COUNT)), int(rng.integers(0, l))] = 5000
        await run_job(dut, f"order {index}", final, l, multiplier_for(1e-2), 3, 7, rng)


@cocotb.test()
async def report_register_full(dut):
    """A second job sweeps while the first result waits in the report register."""
    await start(dut)
    rng = seed_rng(5)
    threshold = multiplier_for(1e-2)
    jobs = []
    for record, l in ((3, 32), (4, 16)):
        final = noise_map(rng, l, 1000.0, (int(rng.integers(0, HYP_COUNT)), 5, 50000))
        jobs.append((final, l, record))

    final, l, record = jobs[0]
    rows = row_exponents(final, 1, rng)
    await load_map(dut, final, l, 1, rows, rng)
    dut.threshold_i.value = threshold
    await stream_final(dut, final, l, 1, record, rng, 0.0)
    await wait_result(dut)
    await RisingEdge(dut.clk_i)
    first = read_result(dut)

    # the first result stays while the second job runs to the end of its sweep
    final_b, l_b, record_b = jobs[1]
    rows_b = row_exponents(final_b, 1, rng)
    await load_map(dut, final_b, l_b, 1, rows_b, rng)
    await stream_final(dut, final_b, l_b, 1, record_b, rng, 0.0)
    await ClockCycles(dut.clk_i, 600)
    await ReadOnly()
    assert int(dut.result_valid_o.value)
    assert read_result(dut) == first, "first result changed while the register was full"
    compare(dut, "first job", first, expected_result(final, l, threshold, 1, record))

    await RisingEdge(dut.clk_i)
    dut.result_ready_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.result_ready_i.value = 0
    await wait_result(dut)
    second = await take_result(dut, rng)
    compare(dut, "second job", second, expected_result(final_b, l_b, threshold, 1, record_b))
