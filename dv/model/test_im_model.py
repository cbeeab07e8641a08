# =============================================================================
# test_im_model.py : self-checks of the front end models
# =============================================================================

import numpy as np
import pytest

from . import bba_im_float_model as fm
from . import bba_im_model as im

SWEEP = im.SWEEP_CYCLES
LATENCY = im.LATENCY_CYCLES

BLANK_CTRL_RESET = 0x020C0A00
AGC_CTRL_MANUAL = 0x04050A00
NOTCH_CTRL_RESET = 0x00080660


# =============================================================================
# Helpers
# =============================================================================
class Bench:
    """Model with a running APB cycle and a queue of port samples."""

    def __init__(self, cycle=0):
        self.model = im.ImModel()
        self.cycle = cycle
        self.queued = []
        self.position = 0

    def write(self, addr, data, strobe=0xF):
        self.play(self.cycle)
        result = self.model.apb(self.cycle, True, addr, data, strobe)
        assert result == (0, False), f"write of {data:#x} to {addr:#05x} refused"
        self.cycle += 2

    def read(self, addr):
        self.play(self.cycle)
        rdata, error = self.model.apb(self.cycle, False, addr)
        assert not error
        self.cycle += 2
        return rdata

    def apb_at(self, cycle, write, addr, data=0):
        self.play(cycle)
        return self.model.apb(cycle, write, addr, data)

    def commit(self):
        self.write(im.COMMIT, im.COMMIT_GO)

    def queue(self, values, first=None):
        """One sample per sweep, arriving 5 cycles into the sweep before."""
        if first is None:
            first = (self.cycle // SWEEP + 1) * SWEEP + 5
        values = list(values)
        self.queued += [(first + SWEEP * n, i, q) for n, (i, q) in enumerate(values)]
        self.cycle = first + SWEEP * len(values)
        return first

    def play(self, cycle):
        while self.position < len(self.queued) and self.queued[self.position][0] <= cycle:
            self.model.sample(*self.queued[self.position])
            self.position += 1

    def stream(self, values, first=None):
        first = self.queue(values, first)
        self.play(self.cycle)
        return first


def output_cycle(first, n):
    """Output cycle of the n-th sample of a queue starting at ``first``."""
    return first - 5 + SWEEP + SWEEP * n + LATENCY


def blank_ctrl(enable=0, absolute=0, floor_shift=10, run_limit=12, pre=2):
    return enable | absolute << 1 | floor_shift << 8 | run_limit << 16 | pre << 24


def notch_ctrl(mode, width=6, step=6, average=8):
    return mode | width << 4 | step << 8 | average << 16


def agc_ctrl(auto=1, window=10, step=5, level=4):
    return auto | window << 8 | step << 16 | level << 24


def finish(bench, extra=2 * LATENCY):
    bench.play(bench.cycle)
    bench.model.advance(bench.cycle + extra)
    return bench.model.records


# =============================================================================
# Sweeps, FIFO and latency
# =============================================================================
@pytest.mark.parametrize("slot", range(SWEEP))
def test_latency_and_sweep_of_each_slot(slot):
    model = im.ImModel()
    arrival = 10 * SWEEP + slot
    model.sample(arrival, 1, -1)
    model.advance(11 * SWEEP + LATENCY)
    assert model.outputs == []
    model.advance(11 * SWEEP + LATENCY + 1)
    assert model.outputs == [(11 * SWEEP + LATENCY, 1, -1)]
    record = model.records[0]
    assert record.sweep == 11 * SWEEP
    assert record.output - arrival == 440 - slot


def test_sample_in_first_cycle_waits_for_second_sweep():
    model = im.ImModel()
    model.sample(0, 2, 3)
    model.advance(1000)
    assert model.records[0].sweep == 24
    assert model.outputs == [(440, 2, 3)]


def test_backlog_and_loss_at_the_boundary():
    model = im.ImModel()
    for cycle in (100, 101, 102, 103):
        model.sample(cycle, 1, 1)

    # four wait at the start of 119 although one leaves at its end
    model.sample(119, 2, 2)
    assert model.apb(119, False, im.IRQ_STATUS) == (0, False)
    model.sample(120, 3, 3)
    assert model.apb(120, False, im.IRQ_STATUS) == (im.IRQ_LOST, False)
    assert model.apb(122, False, im.SAMPLE_COUNT) == (6, False)
    model.advance(2000)

    assert model.lost == 1
    assert [record.sweep for record in model.records] == [120, 144, 168, 192, 216]
    assert [cycle for cycle, _, _ in model.outputs] == [536, 560, 584, 608, 632]
    assert [record.lost_count for record in model.records] == [0, 0, 0, 0, 1]
    assert model.outputs[-1] == (632, 3, 3)


def test_sample_count_read_in_arrival_cycle():
    model = im.ImModel()
    model.sample(7, 0, 0)
    assert model.apb(7, False, im.SAMPLE_COUNT) == (0, False)
    assert model.apb(8, False, im.SAMPLE_COUNT) == (1, False)


def test_lost_set_and_cleared_in_one_cycle_stays_set():
    model = im.ImModel()
    model.apb(1, True, im.IRQ_ENABLE, im.IRQ_LOST)
    for cycle in (100, 101, 102, 103):
        model.sample(cycle, 1, 1)
    model.sample(110, 0, 0)
    assert model.apb(110, True, im.IRQ_STATUS, im.IRQ_LOST) == (0, False)
    assert model.apb(112, False, im.IRQ_STATUS) == (im.IRQ_LOST, False)
    model.apb(114, True, im.IRQ_STATUS, im.IRQ_LOST)
    assert model.apb(116, False, im.IRQ_STATUS) == (0, False)
    model.advance(200)
    assert model.irq_changes == [(111, True), (115, False)]


def test_irq_follows_enable_and_status():
    model = im.ImModel()
    for cycle in (100, 101, 102, 103, 104):
        model.sample(cycle, 1, 1)
    assert model.apb(150, True, im.IRQ_ENABLE, im.IRQ_ALL) == (0, False)
    assert model.apb(160, True, im.IRQ_ENABLE, im.IRQ_WINDOW, strobe=0b0010) == (0, False)
    assert model.apb(162, False, im.IRQ_ENABLE) == (im.IRQ_ALL & 0xFF, False)
    assert model.apb(170, True, im.IRQ_ENABLE, 0) == (0, False)
    model.advance(300)
    assert model.irq_changes == [(151, True), (171, False)]


# =============================================================================
# Commit, lockout and restarts
# =============================================================================
def test_commit_tags_by_arrival_and_lockout_bounds():
    model = im.ImModel()
    model.sample(10, 1, 1)
    assert model.apb(10, True, im.COMMIT, 1) == (0, False)
    model.sample(11, 1, 1)
    assert model.apb(11, False, im.STATUS) == (im.STATUS_BANK | im.STATUS_LOCKOUT, False)
    assert model.apb(585, False, im.STATUS) == (im.STATUS_BANK | im.STATUS_LOCKOUT, False)
    assert model.apb(586, False, im.STATUS) == (im.STATUS_BANK, False)
    model.advance(2000)
    assert [record.bank for record in model.records] == [0, 1]


def test_commit_at_575_refused_and_at_576_accepted():
    model = im.ImModel()
    assert model.apb(10, True, im.COMMIT, 1) == (0, False)
    assert model.apb(585, True, im.COMMIT, 1) == (0, True)
    assert model.apb(586, False, im.STATUS) == (im.STATUS_BANK, False)
    assert model.apb(587, True, im.COMMIT, 0) == (0, False)
    assert model.apb(588, False, im.STATUS) == (im.STATUS_BANK, False)
    assert model.apb(589, True, im.COMMIT, 1) == (0, False)
    assert model.apb(590, False, im.STATUS) == (im.STATUS_LOCKOUT, False)
    assert model.apb(589 + 576, True, im.COMMIT, 1) == (0, False)


def test_restart_set_from_bits_and_off_to_on():
    bench = Bench()
    bench.write(im.notch_ctrl(0), notch_ctrl(im.MODE_ON))
    bench.write(im.notch_ctrl(3), notch_ctrl(im.MODE_AUTO))
    bench.write(im.RESTART, im.RESTART_AGC)
    bench.commit()
    assert bench.read(im.RESTART) == 0

    # no sample between two commits: the sets merge
    bench.write(im.AGC_CTRL, AGC_CTRL_MANUAL)
    bench.write(im.RESTART, 1 << 1)
    bench.cycle += 576
    bench.commit()
    bench.stream([(1, 1)])

    # stage 0 stays ON, the AGC goes back to automatic
    bench.write(im.AGC_CTRL, agc_ctrl())
    bench.write(im.notch_ctrl(3), notch_ctrl(im.MODE_OFF))
    bench.cycle += 576
    bench.commit()
    bench.stream([(1, 1), (1, 1)])

    records = finish(bench)
    assert [record.restart for record in records] == [0b11011, 0b10000, 0]


def test_restart_set_skips_lost_and_same_cycle_samples():
    model = im.ImModel()
    model.apb(0, True, im.RESTART, 0b00101)
    for cycle in (100, 101, 102, 103):
        model.sample(cycle, 1, 1)
    model.sample(110, 1, 1)
    assert model.apb(110, True, im.COMMIT, 1) == (0, False)
    model.sample(111, 1, 1)
    model.sample(130, 1, 1)
    model.advance(1000)
    assert model.lost == 2
    assert [(record.arrival, record.restart, record.lost_count) for record in model.records] == [
        (100, 0, 0), (101, 0, 0), (102, 0, 0), (103, 0, 0), (130, 0b00101, 2)]


def test_restart_loads_seed_and_off_stage_holds_it():
    bench = Bench()
    bench.write(im.notch_ctrl(0), notch_ctrl(im.MODE_ON))
    bench.write(im.notch_zero(0), 0xF800_1000)
    bench.write(im.notch_zero(1), 0x0000_0100)
    bench.commit()
    bench.stream([(0, 0)])
    record = finish(bench)[0]

    # a' is zero on the first sample, so z stays at the seed
    assert record.zero[0] == (0x1000 << 8, -0x0800 << 8)
    assert record.zero[1] == (0x0100 << 8, 0)


# =============================================================================
# Registers and PSLVERR
# =============================================================================
def test_reset_values_and_id():
    bench = Bench()
    assert bench.read(im.ID) == 0xBBA2_0010
    assert bench.read(im.BLANK_CTRL) == BLANK_CTRL_RESET
    assert bench.read(im.BLANK_THRESHOLD) == 0x0800
    assert bench.read(im.BLANK_POST) == 32
    assert bench.read(im.AGC_CTRL) == 0x0405_0A01
    assert bench.read(im.AGC_TARGET) == 0x3753
    assert bench.read(im.GAIN) == 0x000F_8000
    assert bench.read(im.GAIN_MIN) == 0x001F_8000
    assert bench.read(im.GAIN_MAX) == 0x0009_8000
    assert bench.read(im.MON_CTRL) == 16
    for k in range(4):
        assert bench.read(im.notch_ctrl(k)) == NOTCH_CTRL_RESET
        assert bench.read(im.notch_ratio(k)) == 0x0140_0180
    assert bench.read(im.COMMIT) == 0


def test_strobes_merge_and_range_applies_to_merged_value():
    bench = Bench()
    bench.write(im.BLANK_CTRL, 0x0000_0500, strobe=0b0010)
    assert bench.read(im.BLANK_CTRL) == 0x020C_0500

    # byte 1 of the data is out of range but not strobed
    bench.write(im.BLANK_CTRL, 0x0000_FF01, strobe=0b0001)
    assert bench.read(im.BLANK_CTRL) == 0x020C_0501

    assert bench.model.apb(bench.cycle, True, im.BLANK_CTRL, 0x0000_0300, 0b0010) == (0, True)
    bench.cycle += 2
    assert bench.read(im.BLANK_CTRL) == 0x020C_0501

    bench.write(im.BLANK_POST, 0xFFFF_FFFF)
    assert bench.read(im.BLANK_POST) == 0x3FF
    bench.write(im.BLANK_THRESHOLD, 0xFFFF_FFFF, strobe=0)
    assert bench.read(im.BLANK_THRESHOLD) == 0x0800


REFUSED_WRITES = [
    (im.BLANK_CTRL, blank_ctrl(floor_shift=3)),
    (im.BLANK_CTRL, blank_ctrl(floor_shift=17)),
    (im.BLANK_CTRL, blank_ctrl(run_limit=7)),
    (im.BLANK_CTRL, blank_ctrl(run_limit=17)),
    (im.BLANK_THRESHOLD, 0x03FF),
    (im.AGC_CTRL, agc_ctrl(window=5)),
    (im.AGC_CTRL, agc_ctrl(window=17)),
    (im.AGC_CTRL, agc_ctrl(step=1)),
    (im.AGC_CTRL, agc_ctrl(step=11)),
    (im.AGC_CTRL, agc_ctrl(level=0)),
    (im.GAIN, 0x0000_7FFF),
    (im.GAIN_MIN, 0x001F_7FFF),
    (im.GAIN_MAX, 0x0009_0000),
    (im.MON_CTRL, 9),
    (im.MON_CTRL, 25),
    (im.notch_ctrl(1), notch_ctrl(3)),
    (im.notch_ctrl(2), notch_ctrl(0, width=1)),
    (im.notch_ctrl(2), notch_ctrl(0, width=9)),
    (im.notch_ctrl(3), notch_ctrl(0, step=0)),
    (im.notch_ctrl(0), notch_ctrl(0, average=3)),
    (im.notch_ctrl(0), notch_ctrl(0, average=17)),
    (im.notch_ratio(1), 0x0200_00FF),
    (im.notch_ratio(1), 0x00FF_0400),
    (im.notch_zero(2), 0x0001_4000),
    (im.notch_zero(2), 0x0000_8000),
    (im.ID, 0),
    (im.STATUS, 0),
    (im.SAMPLE_COUNT, 0),
    (im.MISSED_COUNT, 0),
    (im.MON_INDEX, 0),
    (im.MONITOR_OFFSETS["MON_AVG_Y[3]"], 0),
    (0x01C, 0),
    (0x06C, 0),
    (0x08C, 0),
    (0x3FC, 0),
    (0x041, 0),
]


@pytest.mark.parametrize("addr, data", REFUSED_WRITES)
def test_refused_write_changes_nothing(addr, data):
    model = im.ImModel()
    before = model.apb(0, False, addr)
    assert model.apb(2, True, addr, data) == (0, True)
    assert model.apb(4, False, addr) == before


ACCEPTED_LIMITS = [
    (im.BLANK_CTRL, blank_ctrl(floor_shift=4, run_limit=16, pre=15)),
    (im.BLANK_CTRL, blank_ctrl(floor_shift=16, run_limit=8)),
    (im.BLANK_THRESHOLD, 0x0400),
    (im.AGC_CTRL, agc_ctrl(window=6, step=10, level=1)),
    (im.AGC_CTRL, agc_ctrl(window=16, step=2, level=7)),
    (im.MON_CTRL, 10),
    (im.MON_CTRL, 24),
    (im.notch_ctrl(0), notch_ctrl(2, width=2, step=1, average=4)),
    (im.notch_ctrl(0), notch_ctrl(1, width=8, step=15, average=16)),
    (im.notch_ratio(0), 0x0100_0100),
    (im.notch_zero(0), 0x0000_4000),
    (im.notch_zero(0), 0xC000_0000),
]


@pytest.mark.parametrize("addr, data", ACCEPTED_LIMITS)
def test_range_limits_accepted(addr, data):
    model = im.ImModel()
    assert model.apb(0, True, addr, data) == (0, False)
    assert model.apb(2, False, addr) == (data, False)


def test_reads_of_unmapped_refused_with_zero_data():
    model = im.ImModel()
    assert model.apb(0, False, 0x01C) == (0, True)
    assert model.apb(2, False, 0x002) == (0, True)
    assert model.apb(4, False, 0x3FC) == (0, True)
    assert model.apb(6, False, im.ID) == (0xBBA2_0010, False)


def test_write_without_strobes_is_not_refused():
    model = im.ImModel()
    assert model.apb(0, True, im.STATUS, 0xFF, strobe=0) == (0, False)
    assert model.apb(2, True, im.COMMIT, 1, strobe=0) == (0, False)
    assert model.apb(4, False, im.STATUS) == (0, False)
    assert model.apb(6, True, im.COMMIT, 1, strobe=0b1110) == (0, False)
    assert model.apb(8, False, im.STATUS) == (0, False)


# =============================================================================
# Blanker
# =============================================================================
def test_floor_and_relative_exceed_by_hand():
    bench = Bench()
    bench.write(im.BLANK_CTRL, blank_ctrl(floor_shift=4))
    bench.commit()
    bench.stream([(3, 4), (3, 4), (0, 20), (1, 0), (0, 0)])
    records = finish(bench)

    # F += fdiv(P * 2^16 - F, 16) and P * 2^24 > F * 8.0
    assert [record.floor for record in records] == [102400, 198400, 1824400, 1714471, 1607316]
    assert [record.exceeded for record in records] == [True, True, True, False, False]
    assert not any(record.blank for record in records)


def test_relative_exceed_is_strict():
    for second, expected in (((3, 4), False), ((1, 5), True)):
        bench = Bench()
        bench.write(im.BLANK_CTRL, blank_ctrl(floor_shift=4))
        bench.write(im.BLANK_THRESHOLD, 0x1000)
        bench.commit()
        bench.stream([(3, 4), second])
        assert finish(bench)[1].exceeded == expected


def test_absolute_exceed_is_strict():
    bench = Bench()
    bench.write(im.BLANK_CTRL, blank_ctrl(absolute=1, floor_shift=4))
    bench.write(im.BLANK_ABSOLUTE, 25)
    bench.commit()
    bench.stream([(3, 4), (1, 5), (0, 0)])
    assert [record.exceeded for record in finish(bench)] == [False, True, False]


def absolute_blanker(bench, pre=2, post=3, run_limit=8):
    bench.write(im.BLANK_CTRL, blank_ctrl(enable=1, absolute=1, floor_shift=4, run_limit=run_limit, pre=pre))
    bench.write(im.BLANK_ABSOLUTE, 100)
    bench.write(im.BLANK_POST, post)
    bench.commit()


def test_pre_and_post_windows_by_hand():
    bench = Bench()
    absolute_blanker(bench)
    quiet, loud = (1, 0), (20, 0)
    bench.stream([loud if n == 10 else quiet for n in range(16)])
    records = finish(bench)
    assert [n for n, record in enumerate(records) if record.blank] == [8, 9, 10, 11, 12, 13]
    assert [n for n, record in enumerate(records) if record.blank_entry] == [10, 11, 12, 13]
    assert [n for n, record in enumerate(records) if record.pulse_start] == [8]

    # blanked at entry holds the floor, a pre-marked sample moved it
    assert records[9].floor != records[8].floor
    assert records[10].floor == records[11].floor == records[13].floor == records[9].floor


def test_windows_count_sweeps_not_samples():
    bench = Bench()
    absolute_blanker(bench)
    quiet, loud = (1, 0), (20, 0)
    first = 40 * SWEEP + 5
    for sweep, value in ((42, quiet), (43, quiet), (45, loud), (47, quiet), (49, quiet)):
        bench.model.sample(first + SWEEP * (sweep - 41), *value)
    bench.cycle = first + SWEEP * 10
    records = finish(bench)
    assert [record.sweep // SWEEP for record in records] == [42, 43, 45, 47, 49]
    assert [record.blank for record in records] == [False, True, True, True, False]

    # one pulse across the empty sweeps
    assert [record.pulse_start for record in records] == [False, True, False, False, False]


def test_suspension_by_hand():
    bench = Bench()
    absolute_blanker(bench, run_limit=8)
    quiet, loud = (1, 0), (20, 0)
    first = bench.queue([loud] * 319 + [quiet, quiet, loud, quiet, quiet, quiet, quiet])

    # 256 blanked samples reach 2^8: sample 256 opens the suspension. Sample
    # 319 does not exceed after 63 suspended samples and changes nothing,
    # sample 320 does after 64 = 4 x 2^4 and ends it.
    open_output = output_cycle(first, 256)
    close_output = output_cycle(first, 320)
    bank = im.STATUS_BANK
    assert bench.apb_at(open_output, False, im.STATUS) == (bank, False)
    assert bench.apb_at(open_output + 1, False, im.STATUS) == (bank | im.STATUS_SUSPENDED, False)
    assert bench.apb_at(open_output + 3, False, im.IRQ_STATUS) == (im.IRQ_SUSPENSION, False)
    assert bench.apb_at(close_output, False, im.STATUS) == (bank | im.STATUS_SUSPENDED, False)
    assert bench.apb_at(close_output + 1, False, im.STATUS) == (bank, False)

    # the sample ending the suspension can be marked, a suspended one cannot
    records = finish(bench)
    blanked = [n for n, record in enumerate(records) if record.blank]
    assert blanked == list(range(256)) + [320, 321, 322, 323, 324]
    assert [n for n, record in enumerate(records) if record.suspended] == list(range(256, 320))
    assert [n for n, record in enumerate(records) if record.suspension_start] == [256]
    assert [n for n, record in enumerate(records) if record.pulse_start] == [0, 320]
    assert records[256].output == open_output

    # the floor stays at zero through the run, then the suspension moves it
    assert records[255].floor == 0
    assert records[256].floor == 400 << 12


def test_suspension_runs_on_after_blanking_is_turned_off():
    bench = Bench()
    absolute_blanker(bench, run_limit=8)
    quiet, loud = (1, 0), (20, 0)
    first = bench.queue([loud] * 319 + [quiet, quiet, loud, quiet])
    bench.cycle = first + SWEEP * 280
    bench.write(im.BLANK_CTRL, blank_ctrl(enable=0, absolute=1, floor_shift=4, run_limit=8, pre=2))
    bench.commit()
    bench.cycle = first + SWEEP * 323
    records = finish(bench)
    assert [n for n, record in enumerate(records) if record.suspended] == list(range(256, 320))
    assert [n for n, record in enumerate(records) if record.blank] == list(range(256))
    assert records[321].exceeded and not records[321].blank_entry


# =============================================================================
# Notch stage
# =============================================================================
def stage_settings(mode=im.MODE_ON, width=2, step=1, average=4, engage=0x400, release=0x200, zero=0):
    return im.StageSettings(notch_ctrl(mode, width, step, average), engage | release << 16, zero)


def run_stage(settings, inputs):
    stage = im.Stage()
    stage.initial(settings.zero_r, settings.zero_i)
    outputs = [im.stage_step(stage, settings, xr, xi, False)[:2] for xr, xi in inputs]
    return stage, outputs


def test_stage_first_samples_by_hand():
    stage, outputs = run_stage(stage_settings(zero=0x2000), [(101, 0), (0, 100)])

    # first sample: a' = 0, so p = 0, y = x and z keeps the seed
    # second: p = rnd(0.5 * 101) = 51, rnd(51, 2) = 13, e = 9, s = 0
    assert outputs == [(101, 0), (-13, 100)]
    assert (stage.ar, stage.ai) == (38, 100)
    assert (stage.zr, stage.zi) == ((1 << 21) - 1313, 10100)
    assert stage.ax == 41783296 + 38348544
    assert stage.ay == 41783296 + 39040768
    assert stage.aa == 41783296 + 44263168
    assert stage.warm == 2


def test_stage_step_shift_rounds():
    # m = 15 gives s = 15 + 9 - 22 = 2: rnd(-1313, 2) = -328, rnd(10100, 2) = 2525
    stage, outputs = run_stage(stage_settings(step=15, zero=0x2000), [(101, 0), (0, 100)])
    assert (stage.zr, stage.zi) == ((1 << 21) - 328, 2525)

    stage, outputs = run_stage(stage_settings(step=15, zero=0x2000), [(101, 0), (0, 101)])
    # gi = 101 * 101 = 10201, rnd(10201, 2) = fdiv(10203, 4) = 2550
    assert (stage.zr, stage.zi) == ((1 << 21) - 328, 2550)


def test_stage_candidate_on_circle_kept_and_outside_moved_in():
    # z0 = 1.0 exactly is on the circle and kept by the first sample
    stage, _ = run_stage(stage_settings(zero=0x4000), [(101, 0)])
    assert (stage.zr, stage.zi) == (1 << 22, 0)

    # p = 101, rnd(101, 2) = 25, y = 200 - 25 = 175, g = 17675 pushes z outside
    stage, outputs = run_stage(stage_settings(zero=0x4000), [(101, 0), (200, 0)])
    assert outputs[1] == (175, 0)
    assert (stage.zr, stage.zi) == ((1 << 22) - 64, 0)

    # negative part: p = (0, -101), rnd(-101, 2) = -25, y = (0, -175)
    stage, outputs = run_stage(stage_settings(zero=0xC000_0000), [(101, 0), (0, -200)])
    assert outputs[1] == (0, -175)
    assert (stage.ar, stage.ai) == (0, -276)
    assert (stage.zr, stage.zi) == (0, -(1 << 22) + 64)


def test_stage_inward_move_rounds_down():
    settings = stage_settings()
    stage = im.Stage()
    stage.zr, stage.zi, stage.ar, stage.ai = 0, -(1 << 22) + 1, 101, 0

    # zc leaves the circle, fdiv(-4194303, 2^16) = -64
    assert im.stage_step(stage, settings, 0, -200, False)[:2] == (0, -175)
    assert (stage.zr, stage.zi) == (0, -(1 << 22) + 1 + 64)


def test_stage_blanked_sample_holds_prediction():
    settings = stage_settings(zero=0x2000)
    stage, _ = run_stage(settings, [(101, 0)])
    before = (stage.zr, stage.zi, stage.ax, stage.ay, stage.aa, stage.warm)
    assert im.stage_step(stage, settings, 999, 999, True) == (0, 0, False)
    assert (stage.ar, stage.ai) == (51, 0)
    assert (stage.zr, stage.zi, stage.ax, stage.ay, stage.aa, stage.warm) == before


def prepared_stage(ax, ay, warm, engaged):
    stage = im.Stage()
    stage.ax, stage.ay, stage.warm, stage.engaged = ax, ay, warm, engaged
    return stage


def test_engagement_needs_warm_count_and_strict_ratios():
    settings = stage_settings(average=4)

    # zero input: each average loses exactly 1/16
    stage = prepared_stage(64000, 16000, 63, False)
    assert im.stage_step(stage, settings, 0, 0, False)[2] is False
    assert (stage.ax, stage.ay, stage.engaged) == (60000, 15000, False)

    stage = prepared_stage(64016, 16000, 63, False)
    assert im.stage_step(stage, settings, 0, 0, False)[2] is True
    assert stage.engaged

    stage = prepared_stage(64016, 16000, 62, False)
    im.stage_step(stage, settings, 0, 0, False)
    assert not stage.engaged

    stage = prepared_stage(32000, 16000, 100, True)
    im.stage_step(stage, settings, 0, 0, False)
    assert stage.engaged

    stage = prepared_stage(31984, 16000, 100, True)
    assert im.stage_step(stage, settings, 0, 0, False)[2] is True
    assert not stage.engaged


def test_auto_output_follows_engagement_before_the_sample():
    settings = stage_settings(mode=im.MODE_AUTO, zero=0x2000)

    # engages on this sample, still passes x
    stage = prepared_stage(10 ** 12, 1, 63, False)
    stage.zr, stage.ar = 1 << 21, 101
    assert im.stage_step(stage, settings, 0, 100, False) == (0, 100, True)
    assert stage.engaged

    # releases on this sample, still outputs y
    stage = prepared_stage(0, 10 ** 12, 63, True)
    stage.zr, stage.ar = 1 << 21, 101
    assert im.stage_step(stage, settings, 0, 100, False) == (-13, 100, True)
    assert not stage.engaged


def test_stage_through_the_block():
    bench = Bench()
    bench.write(im.notch_ctrl(0), notch_ctrl(im.MODE_ON, width=2, step=1, average=4))
    bench.write(im.notch_zero(0), 0x2000)
    bench.write(im.AGC_CTRL, AGC_CTRL_MANUAL)
    bench.write(im.GAIN, 0x0013_8000)
    bench.commit()
    bench.stream([(101, 0), (0, 100)])
    records = finish(bench)
    assert records[0].restart == 0b0001
    assert [record.stage_out[0] for record in records] == [(101, 0), (-13, 100)]
    assert [record.v for record in records] == [(101, 0), (-13, 100)]
    assert records[1].zero[0] == ((1 << 21) - 1313, 10100)

    # gain 2^-4: 101 / 16 = 6.3, -13 / 16 = -0.81, 100 / 16 = 6.25
    assert [record.out for record in records] == [(6, 0), (-1, 6)]


def test_engagement_reaches_status_and_irq_after_output():
    bench = Bench()
    bench.write(im.notch_ctrl(2), notch_ctrl(im.MODE_AUTO, average=4))
    bench.write(im.IRQ_ENABLE, im.IRQ_ALL)
    bench.commit()
    signal = fm.tone(400, 0.2, 1500.0)
    first = bench.queue(zip(np.round(signal.real).astype(int).tolist(), np.round(signal.imag).astype(int).tolist()))
    bench.play(bench.cycle)
    bench.model.advance(bench.cycle + 2 * LATENCY)
    records = bench.model.records
    changed = [n for n, record in enumerate(records) if record.change]

    # no decision before the warm count reaches 4 x 2^4
    assert changed and changed[0] >= 63
    assert records[changed[0]].change == 1 << 2
    assert records[changed[0]].engaged[2]
    assert bench.model.irq_changes[0] == (output_cycle(first, changed[0]) + 1, True)


# =============================================================================
# Requantizer and AGC
# =============================================================================
@pytest.mark.parametrize("v, mantissa, shift, expected", [
    (1, 0x8000, 16, (1, False)),
    (-1, 0x8000, 16, (-1, False)),
    (2, 0x8000, 16, (1, False)),
    (3, 0x8000, 16, (2, False)),
    (-3, 0x8000, 16, (-2, False)),
    (14, 0x8000, 16, (7, False)),
    (-15, 0x8000, 16, (-7, True)),
    (15, 0x8000, 16, (7, True)),
    (5, 0xC000, 16, (4, False)),
    (-5, 0xC000, 16, (-4, False)),
    (0, 0x8000, 0, (0, False)),
    (1, 0x8000, 0, (7, True)),
    (-1, 0x8000, 0, (-7, True)),
    (131071, 0xFFFF, 31, (4, False)),
    (-131072, 0xFFFF, 14, (-7, True)),
])
def test_requantizer_rounds_half_away_from_zero(v, mantissa, shift, expected):
    assert im.requantize(v, mantissa, shift) == expected


def test_manual_gain_through_the_block():
    bench = Bench()
    bench.write(im.AGC_CTRL, AGC_CTRL_MANUAL)
    bench.write(im.GAIN, 0x0010_8000)
    bench.commit()
    bench.stream([(1, -1), (3, -3), (2, -2), (14, -15)])
    records = finish(bench)
    assert [record.out for record in records] == [(1, -1), (2, -2), (1, -1), (7, -7)]
    assert [record.out_clips for record in records] == [0, 0, 0, 1]


def agc_bench(gain_max=0x0009_8000, target=0x3753, gain_min=0x001F_8000):
    bench = Bench()
    bench.write(im.AGC_CTRL, agc_ctrl(window=6, step=2, level=4))
    bench.write(im.GAIN_MAX, gain_max)
    bench.write(im.GAIN_MIN, gain_min)
    bench.write(im.AGC_TARGET, target)
    bench.commit()
    return bench


def test_agc_window_end_down():
    bench = agc_bench()
    bench.stream([(5, 5)] * 65)
    records = finish(bench)

    # C = 128 parts at 4 or more, well above the target: 0x8000 - 0x2000 = 0x6000, renormalized
    assert records[62].gain == (0x8000, 15)
    assert records[63].gain == (0xC000, 16)
    assert records[63].out == (5, 5)
    assert records[64].out == (4, 4)
    assert not records[63].agc_limit


def test_agc_window_end_up():
    bench = agc_bench()
    bench.stream([(1, 1)] * 64)
    assert finish(bench)[63].gain == (0xA000, 15)


def test_agc_window_end_clamped_at_maximum():
    bench = agc_bench(gain_max=0x000F_8000)
    first = bench.queue([(1, 1)] * 64)
    end = output_cycle(first, 63)
    bank = im.STATUS_BANK
    assert bench.apb_at(end, False, im.STATUS) == (bank, False)
    assert bench.apb_at(end + 1, False, im.STATUS) == (bank | im.STATUS_AGC_LIMIT, False)
    assert bench.apb_at(end + 3, False, im.IRQ_STATUS) == (im.IRQ_AGC_LIMIT, False)
    record = finish(bench)[63]
    assert record.gain == (0x8000, 15)
    assert record.agc_limit and record.agc_limit_event


def test_agc_window_end_clamped_at_minimum():
    bench = agc_bench(gain_min=0x000F_8000)
    bench.stream([(5, 5)] * 64)
    record = finish(bench)[63]
    assert record.gain == (0x8000, 15)
    assert record.agc_limit and record.agc_limit_event


def test_agc_minimum_wins_over_maximum():
    # GAIN_MIN of 2.0 above GAIN_MAX of 1.0: the minimum is applied last
    bench = agc_bench(gain_max=0x000F_8000, gain_min=0x000E_8000)
    bench.stream([(1, 1)] * 64)
    assert finish(bench)[63].gain == (0x8000, 14)


def test_agc_target_met_keeps_gain_but_applies_limits():
    # C = 64 parts exactly at the target 32768 / 2^16 of 128 parts
    bench = agc_bench(gain_max=0x000F_8000, target=0x8000)
    bench.stream([(5, 1)] * 64)
    assert finish(bench)[63].gain == (0x8000, 15)
    assert not bench.model.records[63].agc_limit

    bench = agc_bench(gain_max=0x0010_8000, target=0x8000)
    bench.stream([(5, 1)] * 64)
    record = finish(bench)[63]
    assert record.gain == (0x8000, 16)
    assert record.agc_limit


def test_agc_step_edges():
    assert im.agc_step((0x8000, 31), True, 2) == (0x8000, 31)
    assert im.agc_step((0x8000, 30), True, 2) == (0xC000, 31)
    assert im.agc_step((0xF000, 0), False, 2) == (0xFFFF, 0)
    assert im.agc_step((0xF000, 5), False, 2) == (0x9600, 4)
    assert im.agc_step((0x8000, 5), False, 10) == (0x8020, 5)


# =============================================================================
# Monitor
# =============================================================================
def test_publish_miss_and_clear_order():
    bench = Bench()
    bench.write(im.MON_CTRL, 10)
    bench.write(im.IRQ_ENABLE, im.IRQ_WINDOW)
    bench.commit()
    first = bench.queue([(3, 4)] * 5120)

    def end(window):
        return output_cycle(first, 1024 * window + 1023)

    # window 0 published
    assert bench.apb_at(end(0), False, im.IRQ_STATUS) == (0, False)
    assert bench.apb_at(end(0) + 1, False, im.IRQ_STATUS) == (im.IRQ_WINDOW, False)
    floor = 0
    for _ in range(1024):
        floor += ((25 << 16) - floor) >> 10
    assert floor >> 16 == 15
    expected = {
        "MON_INDEX": 0, "MON_IN_POWER_LO": 25600, "MON_IN_POWER_HI": 0,
        "MON_RQ_POWER_LO": 25600, "MON_RQ_POWER_HI": 0, "MON_OUT_POWER": 25600,
        "MON_BLANKED": 0, "MON_PULSES": 0, "MON_SUSPENSIONS": 0, "MON_IN_CLIPS": 0,
        "MON_OUT_CLIPS": 0, "MON_LOST": 0, "MON_FLOOR": 15, "MON_GAIN": 0x0010_F800,
        "MON_STAGE[2]": 0, "MON_ZERO_I[1]": 0, "MON_AVG_X[0]": 0,
    }
    cycle = end(0) + 3
    for name, value in expected.items():
        assert bench.apb_at(cycle, False, im.MONITOR_OFFSETS[name]) == (value, False), name
        cycle += 2

    # window 1 missed, window 2 published after the clear
    assert bench.apb_at(end(1) + 1, False, im.IRQ_STATUS) == (im.IRQ_WINDOW | im.IRQ_MISSED, False)
    assert bench.apb_at(end(1) + 3, False, im.MISSED_COUNT) == (1, False)
    assert bench.apb_at(end(1) + 5, False, im.MON_INDEX) == (0, False)
    assert bench.apb_at(end(1) + 7, True, im.IRQ_STATUS, im.IRQ_WINDOW | im.IRQ_MISSED) == (0, False)
    assert bench.apb_at(end(2) + 1, False, im.MON_INDEX) == (2, False)

    # window 3 ends in the cycle of a clear and is discarded
    assert bench.apb_at(end(3), True, im.IRQ_STATUS, im.IRQ_WINDOW) == (0, False)
    assert bench.apb_at(end(3) + 1, False, im.IRQ_STATUS) == (im.IRQ_MISSED, False)
    assert bench.apb_at(end(3) + 3, False, im.MISSED_COUNT) == (2, False)

    # window 4 published in the cycle of a clear stays set
    bench.apb_at(end(4), True, im.IRQ_STATUS, im.IRQ_WINDOW | im.IRQ_MISSED)
    assert bench.apb_at(end(4) + 1, False, im.IRQ_STATUS) == (im.IRQ_WINDOW, False)
    assert bench.apb_at(end(4) + 3, False, im.MON_INDEX) == (4, False)

    model = bench.model
    assert [window["published"] for window in model.windows] == [True, False, True, False, True]
    assert [window["cycle"] for window in model.windows] == [end(window) for window in range(5)]
    assert model.irq_changes == [
        (end(0) + 1, True),
        (end(1) + 8, False),
        (end(2) + 1, True),
        (end(3) + 1, False),
        (end(4) + 1, True),
    ]


def test_lower_window_ends_at_next_sample():
    bench = Bench()
    bench.write(im.MON_CTRL, 11)
    bench.commit()
    first = bench.queue([(3, 4)] * 1600)
    bench.cycle = first + SWEEP * 1500
    bench.write(im.MON_CTRL, 10)
    bench.commit()
    bench.cycle = first + SWEEP * 1600
    finish(bench)
    windows = bench.model.windows
    assert len(windows) == 1
    assert windows[0]["cycle"] == output_cycle(first, 1501)
    assert windows[0]["snapshot"]["MON_IN_POWER_LO"] == 25 * 1502


def test_monitor_counts_lost_and_clips():
    bench = Bench()
    bench.write(im.MON_CTRL, 10)
    bench.commit()
    model = bench.model
    for cycle in (100, 101, 102, 103, 104, 105):
        model.sample(cycle, -2048, 2047)
    for n in range(1020):
        model.sample(200 + SWEEP * n, 0, 0)
    model.advance(200 + SWEEP * 1100)
    snapshot = model.windows[0]["snapshot"]
    assert model.lost == 2
    assert snapshot["MON_LOST"] == 2
    assert snapshot["MON_IN_CLIPS"] == 8
    assert snapshot["MON_OUT_CLIPS"] == 8


# =============================================================================
# One tone, bit-exact and float
# =============================================================================
TONE_FREQUENCY = 0.11
TONE_SAMPLES = 12000
TONE_SETTLE = 4096
TONE_AGREEMENT_DB = 1.0


def test_tone_notched_and_float_model_agrees():
    rng = np.random.default_rng(20261221)
    signal = fm.tone(TONE_SAMPLES, TONE_FREQUENCY, 1000.0, 0.3)
    i, q = fm.quantize_input(signal, rng, 1000.0 / np.sqrt(2e4))

    # tone 40 dB above the noise, stage 0 ON at its reset settings
    bench = Bench()
    bench.write(im.notch_ctrl(0), notch_ctrl(im.MODE_ON))
    bench.commit()
    bench.stream(zip(i.tolist(), q.tolist()))
    records = finish(bench)
    exact = np.array([complex(*record.stage_out[0]) for record in records])

    cfg = fm.StageSettings(mode=fm.MODE_ON)
    outputs, zeros = fm.cascade(i + 1j * q, [cfg])

    tone_in = fm.tone_power(i + 1j * q, TONE_FREQUENCY, TONE_SETTLE)
    depth_exact = 10 * np.log10(tone_in / fm.tone_power(exact, TONE_FREQUENCY, TONE_SETTLE))
    depth_float = 10 * np.log10(tone_in / fm.tone_power(outputs[0], TONE_FREQUENCY, TONE_SETTLE))
    assert depth_exact > 30.0
    assert abs(depth_exact - depth_float) < TONE_AGREEMENT_DB

    zero = complex(*records[-1].zero[0]) / (1 << 22)
    assert abs(np.angle(zero) / (2 * np.pi) - TONE_FREQUENCY) < 1e-4
    assert abs(np.angle(zeros[0, -1]) / (2 * np.pi) - TONE_FREQUENCY) < 1e-4

    response = fm.notch_response(zeros[0, -1], 6, [TONE_FREQUENCY, TONE_FREQUENCY + 0.25])
    assert abs(response[0]) < 0.1
    assert abs(abs(response[1]) - 1.0) < 0.1


# =============================================================================
# Float model
# =============================================================================
def pulse_stream(count, rng):
    """Noise of 100 per part with Gaussian pulse pairs every 2,000 samples."""
    n = np.arange(count)
    envelope = np.zeros(count)
    for start in range(500, count, 2000):
        for centre in (start, start + 196):
            envelope += 3000.0 * np.exp(-0.5 * ((n - centre) / 24.0) ** 2)
    signal = envelope * np.exp(2j * np.pi * 0.05 * n)
    return fm.quantize_input(signal, rng, 100.0)


def test_float_blanker_agrees_with_bit_exact_flags():
    rng = np.random.default_rng(7)
    i, q = pulse_stream(12000, rng)
    bench = Bench()
    bench.write(im.BLANK_CTRL, blank_ctrl(enable=1, floor_shift=8, run_limit=8, pre=3))
    bench.write(im.BLANK_POST, 8)
    bench.commit()
    bench.stream(zip(i.tolist(), q.tolist()))
    exact = np.array([record.blank for record in finish(bench)])

    cfg = fm.BlankerSettings(enable=True, floor_shift=8, run_limit=8, pre=3, post=8, factor=8.0)
    result = fm.blanker(i, q, cfg)
    assert exact.sum() > 500
    assert np.mean(exact != result.blank) < 0.002

    # the floor starts at zero, so the first run reaches the limit and suspends
    assert result.suspended[256] and not result.suspended[255]
    assert result.suspended.sum() == 4 << 8


def test_float_stage_follows_its_frequency_response():
    zero = 0.98 * np.exp(2j * np.pi * 0.2)
    stage = fm.Stage(fm.StageSettings(mode=fm.MODE_ON, width=5, zero=zero))
    stage.adapt = False
    for probe in (0.2, 0.21, 0.31, -0.4):
        stage.initial()
        signal = fm.tone(3000, probe, 500.0)
        output = [stage.step(complex(value)) for value in signal]
        measured = np.sqrt(fm.tone_power(output, probe, 1000) / fm.tone_power(signal, probe, 1000))
        expected = abs(fm.notch_response(zero, 5, probe))
        assert abs(measured - expected) < 1e-6 + 1e-3 * expected
    assert abs(fm.notch_response(zero / 0.98, 5, 0.2)) < 1e-12


# =============================================================================
# Widths
# =============================================================================
@pytest.mark.parametrize("width", [2, 8])
def test_full_scale_input_stays_inside_stated_widths(width):
    rng = np.random.default_rng(width)
    signal = fm.tone(3000, 0.07, 2600.0) + fm.tone(3000, -0.23, 2600.0)
    i, q = fm.quantize_input(signal, rng, 600.0)
    bench = Bench()
    for k in range(4):
        bench.write(im.notch_ctrl(k), notch_ctrl(im.MODE_ON, width=width, step=1, average=4))
    bench.commit()
    bench.stream(zip(i.tolist(), q.tolist()))
    records = finish(bench)
    assert len(records) == 3000
    assert max(max(abs(part) for part in record.v) for record in records) < 1 << 17
    assert any(abs(part) == 2048 or part == 2047 for record in records for part in (record.i, record.q))
