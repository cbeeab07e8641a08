# =============================================================================
# test_fft.py : FFT unit tests against the fixed-point model
# =============================================================================

import os
from dataclasses import dataclass, field

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

import bba_model as model

FFT_LATENCY = 43
CLOCK_PERIOD_PS = 2546
IN_SHIFT = 5
DUMP_MAX = 2047
HYP_COUNT = 384
GUARD_LIMIT = 1 << 16
FLOAT_TOLERANCE = 4.0
SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "20261220"))

BUTTERFLY_STAGES = ("u_stage_first", "u_stage_a", "u_stage_b", "u_stage_c", "u_stage_d")
TAG_FIELDS = ("record", "hyp", "exponent", "dwell_scale", "l32", "frame_first", "frame_last",
              "segment_first", "segment_last")


# =============================================================================
# Frames
# =============================================================================
@dataclass
class Reset:
    cycles: int


@dataclass
class Frame:
    d_re: list
    d_im: list
    record: int = 0
    hyp: int = 0
    dwell_scale: int = 0
    segment_first: list = field(default_factory=list)
    segment_last: list = field(default_factory=list)
    cut: int = 0
    forced_exponent: int = -1

    @property
    def l(self):
        return len(self.d_re)

    @property
    def exponent(self):
        if self.forced_exponent >= 0:
            return self.forced_exponent
        return int(model.block_exponent(np.array(self.d_re), np.array(self.d_im)))

    def scaled(self):
        shift = self.exponent + IN_SHIFT
        return [v << shift for v in self.d_re], [v << shift for v in self.d_im]

    def tag(self, position):
        return {
            "record": self.record,
            "hyp": self.hyp,
            "exponent": self.exponent,
            "dwell_scale": self.dwell_scale,
            "l32": int(self.l == 32),
            "frame_first": int(position == 0),
            "frame_last": int(position == self.l - 1),
            "segment_first": self.segment_first[position] if self.segment_first else 0,
            "segment_last": self.segment_last[position] if self.segment_last else 0,
        }


def random_frame(rng, l, bits=None):
    if bits is None:
        bits = int(rng.integers(0, 12))
    amplitude = (1 << bits) - 1
    d = rng.integers(-amplitude, amplitude + 1, size=(2, l))
    return Frame(
        d_re=[int(v) for v in d[0]],
        d_im=[int(v) for v in d[1]],
        record=int(rng.integers(0, 16)),
        hyp=int(rng.integers(0, HYP_COUNT)),
        dwell_scale=int(rng.integers(0, 12)),
        segment_first=[int(v) for v in rng.integers(0, 2, size=l)],
        segment_last=[int(v) for v in rng.integers(0, 2, size=l)],
    )


ROTATIONS = ((1, 1), (-1, 1), (-1, -1), (1, -1))


def phase_frame(phases):
    """Dumps 2047 (1 + j) j^q, with q given per dump."""
    return Frame(d_re=[DUMP_MAX * ROTATIONS[q % 4][0] for q in phases],
                 d_im=[DUMP_MAX * ROTATIONS[q % 4][1] for q in phases])


def sparse_phase_frame(l, phases, exponent):
    """Dumps 2047 (1 + j) j^q at the positions given with their q, zero elsewhere."""
    d_re = [DUMP_MAX * ROTATIONS[phases[i] % 4][0] if i in phases else 0 for i in range(l)]
    d_im = [DUMP_MAX * ROTATIONS[phases[i] % 4][1] if i in phases else 0 for i in range(l)]
    return Frame(d_re=d_re, d_im=d_im, forced_exponent=exponent)


def square_frame(l, k, phase):
    """Full-scale signs of a tone at bin k, the worst case for that bin."""
    angle = 2.0 * np.pi * k * np.arange(l) / l + phase
    d_re = np.where(np.cos(angle) >= 0, DUMP_MAX, -DUMP_MAX)
    d_im = np.where(np.sin(angle) >= 0, DUMP_MAX, -DUMP_MAX)
    return Frame(d_re=[int(v) for v in d_re], d_im=[int(v) for v in d_im])


def expected_points(frame):
    """Model outputs of one frame in position order."""
    x_re, x_im = frame.scaled()
    out_re, out_im = model.fft_block(x_re, x_im, frame.l)
    return [(int(out_re[t]), int(out_im[t])) for t in range(frame.l)]


def float_points(frame):
    """Double-precision spectrum in position order, scaled by 1/L."""
    x_re, x_im = frame.scaled()
    spectrum = np.fft.fft(np.array(x_re) + 1j * np.array(x_im)) / frame.l
    return [spectrum[model.bitrev(t, frame.l)] for t in range(frame.l)]


# =============================================================================
# Bench
# =============================================================================
class FftBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = np.random.default_rng(seed)
        self.edge = 0
        self.observed = {}
        self.expected = {}
        self.frames = []
        self.slot_ready = False

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start())
        self.drive_idle()
        self.dut.rst_ni.value = 0
        cocotb.start_soon(self.monitor())
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def drive_idle(self):
        # padding carries random contents that must never reach the output
        dut = self.dut
        dut.point_valid_i.value = 0
        dut.point_i_i.value = int(self.rng.integers(0, 1 << 12))
        dut.point_q_i.value = int(self.rng.integers(0, 1 << 12))
        dut.point_record_i.value = int(self.rng.integers(0, 16))
        dut.point_hyp_i.value = int(self.rng.integers(0, 512))
        dut.point_position_i.value = int(self.rng.integers(0, 32))
        dut.point_exponent_i.value = int(self.rng.integers(0, 16))
        dut.point_dwell_scale_i.value = int(self.rng.integers(0, 16))
        for name in ("l32", "frame_first", "frame_last", "segment_first", "segment_last"):
            getattr(dut, f"point_{name}_i").value = int(self.rng.integers(0, 2))

    def drive_point(self, frame, position, value):
        dut = self.dut
        dut.point_valid_i.value = 1
        dut.point_i_i.value = frame.d_re[position] & 0xFFF
        dut.point_q_i.value = frame.d_im[position] & 0xFFF
        dut.point_position_i.value = position
        for name, tag_value in frame.tag(position).items():
            getattr(dut, f"point_{name}_i").value = tag_value
        # sampled on the next rising edge, leaves FFT_LATENCY edges later
        due = self.edge + FFT_LATENCY
        assert due not in self.expected
        self.expected[due] = (value, frame.tag(position) | {"point": position})

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            self.edge += 1
            if str(dut.spectrum_valid_o.value) == "1":
                tag = {name: int(getattr(dut, f"spectrum_{name}_o").value) for name in TAG_FIELDS}
                tag["point"] = int(dut.spectrum_position_o.value)
                value = (dut.spectrum_i_o.value.to_signed(), dut.spectrum_q_o.value.to_signed())
                self.observed[self.edge] = (value, tag)
            else:
                assert str(dut.spectrum_valid_o.value) == "0", "output valid is not 0 or 1"

    async def next_slot(self):
        """Wait for the falling edge where the next input cycle is driven."""
        if self.slot_ready:
            self.slot_ready = False
        else:
            await FallingEdge(self.dut.clk_i)

    async def send(self, schedule):
        """Drive frames, resets and gaps (an int number of idle cycles)."""
        for item in schedule:
            if isinstance(item, Frame):
                self.frames.append(item)
                for position, value in enumerate(expected_points(item)):
                    if item.cut and position == item.cut:
                        break
                    await self.next_slot()
                    self.drive_point(item, position, value)
            elif isinstance(item, Reset):
                await self.reset(item.cycles)
            else:
                for _ in range(item):
                    await self.next_slot()
                    self.drive_idle()
        await self.next_slot()
        self.drive_idle()

    async def drain(self, extra=8):
        for _ in range(FFT_LATENCY + extra):
            await FallingEdge(self.dut.clk_i)
            self.drive_idle()

    async def reset(self, cycles):
        """Reset in the middle of traffic: points not yet out are lost.

        The next item is driven in the first cycle after the reset ends.
        """
        await self.next_slot()
        self.dut.rst_ni.value = 0
        self.drive_idle()
        self.expected = {edge: item for edge, item in self.expected.items() if edge <= self.edge}
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.drive_idle()
        self.dut.rst_ni.value = 1
        self.slot_ready = True

    def checker_failures(self):
        fft = self.dut.u_fft
        counts = {"u_fft_checker": int(fft.u_fft_checker.failure_count.value)}
        for stage in BUTTERFLY_STAGES:
            counts[stage] = int(getattr(fft, stage).u_butterfly_checker.failure_count.value)
        return {name: count for name, count in counts.items() if count}

    def check(self):
        """Every expected point at its edge, bit-exact, and nothing else."""
        failures = self.checker_failures()
        assert not failures, f"bound checker assertions failed: {failures}"
        errors = []
        for edge in sorted(set(self.expected) | set(self.observed)):
            want = self.expected.get(edge)
            got = self.observed.get(edge)
            if want != got:
                errors.append(f"edge {edge}: expected {want}, observed {got}")
        for line in errors[:10]:
            self.dut._log.error(line)
        assert not errors, f"{len(errors)} output cycles differ from the model"
        assert self.expected, "no output was expected"
        self.dut._log.info("%d points bit-exact over %d frames", len(self.expected),
                           len(self.frames))

    def check_no_wrap(self):
        """Outputs follow the double-precision spectrum, so nothing wrapped."""
        observed = [self.observed[edge][0] for edge in sorted(self.observed)]
        references = [value for frame in self.frames for value in float_points(frame)]
        assert len(observed) == len(references)
        worst = max(abs(complex(*point) - reference)
                    for point, reference in zip(observed, references))
        largest = max(max(abs(re), abs(im)) for re, im in observed)
        self.dut._log.info("largest component %d, worst error %.2f", largest, worst)
        assert worst < FLOAT_TOLERANCE, f"output off the float spectrum by {worst:.1f}"
        return largest


async def setup(dut, salt):
    bench = FftBench(dut, SEED + salt)
    await bench.start()
    return bench


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_random_frames(dut):
    """Random frames of each length, back to back."""
    bench = await setup(dut, 1)
    for l in (16, 32):
        await bench.send([random_frame(bench.rng, l) for _ in range(24)])
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_length_changes(dut):
    """Frames of both lengths back to back in every order."""
    bench = await setup(dut, 2)
    lengths = [32, 16, 32, 32, 16, 16, 32, 16]
    lengths += [int(v) for v in bench.rng.choice([16, 32], size=40)]
    await bench.send([random_frame(bench.rng, l) for l in lengths])
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_gaps(dut):
    """Gaps of random length between frames, shorter and longer than the pipeline."""
    bench = await setup(dut, 3)
    schedule = []
    for gap in [1, 2, 15, 16, 17, 31, 42, 43, 44, 100] + [int(v) for v in bench.rng.integers(
            0, 60, size=30)]:
        schedule.append(random_frame(bench.rng, int(bench.rng.choice([16, 32]))))
        schedule.append(gap)
    await bench.send(schedule)
    await bench.drain()
    bench.check()


@cocotb.test()
async def test_single_frames(dut):
    """A lone frame leaves at the fixed latency with no frame behind it."""
    bench = await setup(dut, 4)
    for l in (16, 32, 16, 32):
        await bench.send([random_frame(bench.rng, l, bits=11)])
        await bench.drain(extra=20)
    bench.check()
    assert len(bench.observed) == 96


@cocotb.test()
async def test_full_scale(dut):
    """Full-scale frames: constants, alternations, impulses and worst-case signs."""
    bench = await setup(dut, 5)
    frames = []
    for l in (16, 32):
        for sign_re, sign_im in ((1, 1), (-1, -1), (1, -1), (1, 0), (0, -1)):
            frames.append(Frame(d_re=[sign_re * DUMP_MAX] * l, d_im=[sign_im * DUMP_MAX] * l))
        frames.append(Frame(d_re=[DUMP_MAX * (-1) ** i for i in range(l)],
                            d_im=[-DUMP_MAX * (-1) ** i for i in range(l)]))
        for position in (0, 1, l // 2 - 1, l - 1):
            impulse = [0] * l
            impulse[position] = -DUMP_MAX
            frames.append(Frame(d_re=list(impulse), d_im=list(impulse)))
        for k in range(l):
            for phase in (0.0, np.pi / 4, np.pi / 7):
                frames.append(square_frame(l, k, phase))
        frames += [random_frame(bench.rng, l, bits=11) for _ in range(8)]
    await bench.send(frames)
    await bench.drain()
    bench.check()
    bench.check_no_wrap()


@cocotb.test()
async def test_stepped_phase(dut):
    """Dumps 2047 (1 + j) j^q with q stepping every eighth dump at L = 32."""
    bench = await setup(dut, 6)
    frames = []
    for start in range(4):
        for direction in (1, -1):
            frames.append(phase_frame([start + direction * (i // 8) for i in range(32)]))
            frames.append(phase_frame([start + direction * (i // 4) for i in range(16)]))
        frames.append(phase_frame([start] * 32))
        frames.append(phase_frame([start] * 16))
    await bench.send(frames)
    await bench.drain()
    bench.check()
    largest = bench.check_no_wrap()
    # the stepped phase needs the guard bit: one bit less would have wrapped
    assert largest >= GUARD_LIMIT, f"largest component {largest} left the guard bit unused"


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Resets cut frames at the input and the output, and later frames are exact."""
    bench = await setup(dut, 7)
    schedule = [random_frame(bench.rng, l) for l in (32, 16, 32, 32)]
    cut_input = random_frame(bench.rng, 32)
    cut_input.cut = 21
    schedule += [cut_input, Reset(cycles=3)]
    schedule += [random_frame(bench.rng, l) for l in (16, 32, 16)]
    schedule += [FFT_LATENCY - 9, Reset(cycles=1)]
    schedule += [random_frame(bench.rng, l) for l in (32, 16, 32)]
    await bench.send(schedule)
    await bench.drain()
    bench.check()
    driven = sum(frame.cut or frame.l for frame in bench.frames)
    assert 0 < len(bench.expected) < driven, "the resets dropped no point in flight"


@cocotb.test()
async def test_twiddle_saturation(dut):
    """Inputs at twice the normalized range saturate both twiddle products."""
    bench = await setup(dut, 8)
    frames = []
    for turn in (0, 2):
        # 32 points: x_4 - x_20 meets W32^4 at twice full scale
        frames.append(sparse_phase_frame(32, {4: turn, 20: turn + 2}, exponent=1))
        # 16 points: the quarter-wave pattern on 1, 5, 9, 13 lands on W16^1 at position 9
        frames.append(sparse_phase_frame(16, {1: turn, 5: turn + 1, 9: turn + 2, 13: turn + 3},
                                         exponent=1))
    frames.append(random_frame(bench.rng, 32, bits=11))
    await bench.send(frames)
    await bench.drain()
    bench.check()
