# =============================================================================
# bba_im_targets.py : scenarios and figures of the front end targets
# =============================================================================

import copy
import math
import multiprocessing
import os
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass
from typing import List, Optional, Sequence, Tuple

import numpy as np

try:
    from . import bba_im_model as im
    from . import bba_im_stimulus as st
except ImportError:
    import bba_im_model as im
    import bba_im_stimulus as st

MS = st.SAMPLES_PER_MS
PROGRAM_START = 4
NOISE_SIGMA = 8.0
OUTPUT_SIGMA = 2.83
CN0_DBHZ = 45.0

# =============================================================================
# Bounds
# =============================================================================
QUIET_LOSS_DB = 0.2
TONE_DB = 40.0
ENGAGE_BOUND = 4096
SUPPRESSION_DB = -30.0
TONE_LOSS_DB = 2.0
OFF_LOSS_DB = 8.0
TONES_DB = 35.0
ZERO_BOUND_HZ = 10e3
TONES_LOSS_DB = 3.0
FALSE_BOUND = 0.2
DME_RATE_HZ = 2700.0
DME_DB = 40.0
ENERGY_BOUND = 0.99
DME_LOSS_DB = 1.0
STEP_DB = 20.0
RECOVERY_BOUND = 0.2
AGC_LEVEL_DB = 0.5
AGC_SETTLE = 1 << 18

# Blanking goes on after eight time constants of the floor, which starts at
# zero and would otherwise blank every sample up to the run limit.
BLANK_ON = 8 << 10
MEASURE_FROM = MS
OFF_SHOWN_DB = 60.0


# =============================================================================
# Parallel runs
# =============================================================================
def workers() -> int:
    return max(1, int(os.environ.get("BBA_IM_JOBS", min(3, os.cpu_count() or 1))))


def parallel_map(function, arguments) -> list:
    """Map over independent runs in forked worker processes, in order."""
    arguments = list(arguments)
    count = min(workers(), len(arguments))
    if count <= 1:
        return [function(argument) for argument in arguments]
    context = multiprocessing.get_context("fork")
    with ProcessPoolExecutor(max_workers=count, mp_context=context) as pool:
        return list(pool.map(function, arguments))


# =============================================================================
# Results
# =============================================================================
@dataclass
class Figure:
    """One measured figure of a target and whether it meets its bound."""
    target: str
    text: str
    met: bool

    def __str__(self):
        return f"{self.target}: {self.text} ({'met' if self.met else 'MISSED'})"


# =============================================================================
# Traces
# =============================================================================
@dataclass
class Trace:
    """Per-sample arrays of the model's records, in order of acceptance."""
    arrival: np.ndarray
    sweep: np.ndarray
    output: np.ndarray
    out: np.ndarray
    blank: np.ndarray
    exceeded: np.ndarray
    suspended: np.ndarray
    engaged: np.ndarray
    stage_out: np.ndarray
    gain: np.ndarray
    zero: Tuple[Tuple[int, int], ...] = ()
    lost: int = 0

    def __len__(self):
        return len(self.out)

    @classmethod
    def of(cls, records, lost: int = 0) -> "Trace":
        count = len(records)
        stage_out = np.empty((count, im.STAGE_COUNT), dtype=np.complex128)
        for number, record in enumerate(records):
            stage_out[number] = [complex(*part) for part in record.stage_out]
        return cls(
            arrival=np.array([record.arrival for record in records], dtype=np.int64),
            sweep=np.array([record.sweep for record in records], dtype=np.int64),
            output=np.array([record.output for record in records], dtype=np.int64),
            out=np.array([complex(*record.out) for record in records], dtype=np.complex128),
            blank=np.array([record.blank for record in records], dtype=bool),
            exceeded=np.array([record.exceeded for record in records], dtype=bool),
            suspended=np.array([record.suspended for record in records], dtype=bool),
            engaged=np.array([record.engaged for record in records], dtype=bool).reshape(count, im.STAGE_COUNT),
            stage_out=stage_out,
            gain=np.array([st.gain_value(*record.gain) for record in records]),
            zero=tuple(records[-1].zero) if records else (),
            lost=lost,
        )

    @classmethod
    def join(cls, parts: Sequence["Trace"], lost: int) -> "Trace":
        parts = [part for part in parts if len(part)]
        joined = {name: np.concatenate([getattr(part, name) for part in parts])
                  for name in ("arrival", "sweep", "output", "out", "blank", "exceeded", "suspended",
                               "engaged", "stage_out", "gain")}
        return cls(**joined, zero=parts[-1].zero, lost=lost)


def run_model(case: st.Case, chunk: int = 1 << 15) -> Trace:
    """The case on the bit-exact model, with its records taken off in chunks."""
    model = im.ImModel()
    transfers = sorted(case.transfers, key=lambda transfer: transfer.cycle)
    parts, position = [], 0

    def apply(transfer):
        model.apb(transfer.cycle, transfer.write, transfer.addr, transfer.data, transfer.strobe)

    for start in range(0, len(case.arrivals), chunk):
        for cycle, part_i, part_q in case.arrivals[start:start + chunk]:
            while position < len(transfers) and transfers[position].cycle < cycle:
                apply(transfers[position])
                position += 1
            model.sample(cycle, part_i, part_q)
        parts.append(Trace.of(model.records))
        model.records.clear()
        model.outputs.clear()
    for transfer in transfers[position:]:
        apply(transfer)
    last = max([case.arrivals[-1][0]] + [transfer.cycle for transfer in transfers])
    model.advance(last + st.LATENCY_CYCLES + (st.FIFO_DEPTH + 1) * st.SWEEP_CYCLES)
    parts.append(Trace.of(model.records))
    return Trace.join(parts, model.lost)


def port_values(outputs) -> np.ndarray:
    """Complex output samples from (cycle, i, q) entries."""
    return np.array([complex(i, q) for _, i, q in outputs], dtype=np.complex128)


# =============================================================================
# Cases
# =============================================================================
def signal(seed: int) -> st.Bpsk:
    rng = np.random.default_rng([0x7A26, seed])
    return st.Bpsk(st.random_code(1023, seed), cn0_dbhz=CN0_DBHZ, offset_hz=float(rng.uniform(-3000, 3000)),
                   code_phase=float(rng.uniform(0, 1023)), phase=float(rng.uniform()))


def base_settings(sigma: float = NOISE_SIGMA) -> st.Settings:
    return st.Settings(gain=st.gain_fields(OUTPUT_SIGMA / sigma))


def make_case(scene: st.Scene, settings: st.Settings, without=(), blank_on: Optional[int] = BLANK_ON,
              cycles: Optional[np.ndarray] = None) -> st.Case:
    """Every setting from the first sample, and blanking from sample blank_on
    when it is enabled and blank_on is given."""
    settings = copy.deepcopy(settings)
    rendered = scene.render(without)
    enabled = settings.blank_enable
    if blank_on:
        settings.blank_enable = 0
    transfers = st.program(settings, PROGRAM_START, restart=st.RESTART_AGC)
    first = transfers[-1].cycle + 2
    if cycles is None:
        cycles = st.regular_cycles(scene.count, start=first)
    else:
        cycles = np.asarray(cycles, dtype=np.int64) + first
    if blank_on and enabled:
        settings.blank_enable = enabled
        transfers += st.update([st.word_of(settings, st.REG_BLANK_CTRL)], int(cycles[blank_on]))
    return st.Case(st.arrivals(cycles, rendered.i, rendered.q), transfers, scene, rendered)


def stream_case(count: int, seed: int) -> st.Case:
    """Bursts of FIFO_DEPTH samples in consecutive cycles, one burst every FIFO_DEPTH sweeps."""
    scene = st.Scene(count=count, noise_sigma=300.0, signal=signal(seed), seed=seed)
    settings = base_settings(300.0)
    for stage in settings.stages:
        stage.mode = st.MODE_AUTO
    cycles = st.bunched_cycles(count, st.FIFO_DEPTH)
    return make_case(scene, settings, cycles=cycles)


def quiet_case(count: int, seed: int, without=()) -> st.Case:
    scene = st.Scene(count=count, noise_sigma=NOISE_SIGMA, signal=signal(seed), seed=seed)
    settings = base_settings()
    settings.blank_enable = 1
    for stage in settings.stages:
        stage.mode = st.MODE_AUTO
    return make_case(scene, settings, without)


def tone_case(offset_hz: float, count: int, seed: int, mode: int = st.MODE_AUTO, without=()) -> st.Case:
    scene = st.Scene(count=count, noise_sigma=NOISE_SIGMA, signal=signal(seed),
                     tones=[st.Tone(TONE_DB, offset_hz, phase=0.37 * seed)], seed=seed)
    settings = base_settings()
    settings.stages[0].mode = mode
    return make_case(scene, settings, without)


def tones_case(offsets: Sequence[float], count: int, seed: int, without=()) -> st.Case:
    tones = [st.Tone(TONES_DB, offset, phase=0.29 * (index + 1) * seed) for index, offset in enumerate(offsets)]
    scene = st.Scene(count=count, noise_sigma=NOISE_SIGMA, signal=signal(seed), tones=tones, seed=seed)
    settings = base_settings()
    for stage in settings.stages[:len(offsets)]:
        stage.mode = st.MODE_AUTO
    return make_case(scene, settings, without)


# The tone's power holds a relative floor near the pulse peak, so with a tone
# the blanker runs in absolute mode at the tone's crest plus six noise
# deviations. The pre-window is at its widest because the first exceeding
# sample waits for the pulse to come into phase with the tone.
DME_TONE_HZ = 2.0e6
DME_TONE_LEVEL = int((st.level_amplitude(TONE_DB, NOISE_SIGMA) + 6 * NOISE_SIGMA) ** 2)


def dme_case(count: int, seed: int, with_tone: bool, rate_hz: float = DME_RATE_HZ, first: int = MEASURE_FROM,
             without=()) -> st.Case:
    pulses = [st.PulsePairs(rate_hz, DME_DB, offset_hz=1.1e6, first=first, seed=seed)]
    tones = [st.Tone(TONE_DB, DME_TONE_HZ, phase=0.61)] if with_tone else []
    scene = st.Scene(count=count, noise_sigma=NOISE_SIGMA, signal=signal(seed), tones=tones, pulses=pulses,
                     seed=seed)
    settings = base_settings()
    settings.blank_enable = 1
    if with_tone:
        settings.absolute, settings.level, settings.pre, settings.post = 1, DME_TONE_LEVEL, 15, 64
        settings.stages[0].mode = st.MODE_AUTO
    else:
        settings.pre, settings.post = 4, 64
    return make_case(scene, settings, without, blank_on=None if with_tone else BLANK_ON)


@dataclass
class StepSettings:
    factor: int
    floor_shift: int
    run_limit: int
    pre: int = 2
    post: int = 32

    def settings(self) -> st.Settings:
        settings = base_settings(16.0)
        settings.blank_enable = 1
        settings.factor, settings.floor_shift, settings.run_limit = self.factor, self.floor_shift, self.run_limit
        settings.pre, settings.post = self.pre, self.post
        return settings

    @property
    def deadline(self) -> int:
        return (1 << self.run_limit) + (8 << self.floor_shift)


def step_case(config: StepSettings, before: int, after: int, seed: int, steady: bool = False) -> st.Case:
    """Noise that rises by STEP_DB after before samples; with steady, at the
    higher level from the start on the same noise."""
    step = st.LevelStep(0 if steady else before, STEP_DB)
    scene = st.Scene(count=before + after, noise_sigma=16.0, noise_steps=[step], seed=seed)
    return make_case(scene, config.settings(), blank_on=16 << config.floor_shift)


def false_case(factor: int, floor_shift: int, count: int, seed: int) -> st.Case:
    """Noise alone, blanking on once the floor has run 16 time constants."""
    scene = st.Scene(count=(16 << floor_shift) + count, noise_sigma=20.0, seed=seed)
    settings = base_settings(20.0)
    settings.blank_enable, settings.factor, settings.floor_shift = 1, factor, floor_shift
    return make_case(scene, settings, blank_on=16 << floor_shift)


def agc_case(before: int, after: int, step_db: float, seed: int, window: int = 10) -> st.Case:
    """A step of the whole input at the reset AGC settings, the gain starting
    at its steady value for the level before the step."""
    sigma = 160.0 if step_db < 0 else 16.0
    scene = st.Scene(count=before + after, noise_sigma=sigma, power_steps=[st.LevelStep(before, step_db)],
                     seed=seed)
    settings = base_settings(sigma)
    settings.agc_window = window
    return make_case(scene, settings)


# =============================================================================
# Measurements
# =============================================================================
def stream_figure(arrival_cycles, output_cycles, sweeps=None, lost: int = 0) -> Figure:
    """One output per arrival at its FIFO-rule cycle, which is its sweep plus the latency."""
    expected = st.output_cycles(arrival_cycles)
    outputs = list(output_cycles)
    wrong = sum(1 for seen, want in zip(outputs, expected) if seen != want)
    late = [] if sweeps is None else set(int(value) for value in np.asarray(outputs) - np.asarray(sweeps))
    held = max(waiting(arrival_cycles))
    met = (len(outputs) == len(expected) and None not in expected and wrong == 0 and lost == 0
           and (sweeps is None or late == {st.LATENCY_CYCLES}))
    latency = f", latency {sorted(late)} cycles" if sweeps is not None else ""
    return Figure("stream", f"{len(outputs)} outputs for {len(expected)} arrivals, up to {held} waiting, "
                  f"{lost} lost, {wrong} off the FIFO rule{latency}", met)


def waiting(cycles) -> np.ndarray:
    """Samples in the FIFO just after each arrival by the FIFO rule, the new one included."""
    sweeps = st.expected_sweeps(cycles)
    accepted = np.cumsum([sweep is not None for sweep in sweeps])
    taken = np.array([sweep for sweep in sweeps if sweep is not None], dtype=np.int64)
    return accepted - np.searchsorted(taken, np.asarray(cycles, dtype=np.int64), side="right")


def block_range(count: int, start: int = MEASURE_FROM) -> Tuple[int, int]:
    blocks = max(0, (count - start) // MS)
    return start, start + blocks * MS


def correlation_snr(values: np.ndarray, scene: st.Scene, start: int = MEASURE_FROM) -> float:
    low, high = block_range(len(values), start)
    if high <= low:
        return float("nan")
    return st.post_correlation_snr(values[low:high], np.arange(low, high), scene.signal)


def loss_db(snr_values, reference) -> float:
    return 10.0 * math.log10(float(np.sum(reference)) / max(float(np.sum(snr_values)), 1e-30))


def loss_text(loss: float) -> str:
    return f"{loss:.2f} dB" if loss < OFF_SHOWN_DB else f"over {OFF_SHOWN_DB:.0f} dB, no correlation peak"


def first_engaged(engaged: np.ndarray) -> Optional[int]:
    hits = np.nonzero(engaged)[0]
    return int(hits[0]) if len(hits) else None


def held_engaged(engaged: np.ndarray) -> bool:
    first = first_engaged(engaged)
    return first is not None and bool(engaged[first:].all())


def engaged_from(engaged: np.ndarray) -> Optional[int]:
    """First sample from which a stage stays engaged to the end, None if it ends released."""
    if not len(engaged) or not engaged[-1]:
        return None
    released = np.nonzero(~engaged)[0]
    return int(released[-1]) + 1 if len(released) else 0


def tone_residual(values: np.ndarray, tone: st.Tone, start: int, scale=1.0) -> float:
    numbers = np.arange(start, len(values))
    return st.tone_residual_db(values[start:], numbers, tone, NOISE_SIGMA, scale)


def port_residual(values: np.ndarray, gain: np.ndarray, tone: st.Tone, start: int) -> float:
    """Tone left at the output port in input units, through the mean gain."""
    return tone_residual(values, tone, start, 1.0 / float(np.mean(gain[start:])))


def zero_errors(zeros, tones: Sequence[st.Tone]) -> List[float]:
    """Distance in Hz of each zero from its own tone, zeros matched to tones by the nearest assignment."""
    frequencies = [st.zero_offset_hz(*zero) for zero in zeros]
    best = None
    for order in _permutations(len(tones)):
        errors = [abs(frequencies[stage] - tones[index].offset_hz) for stage, index in enumerate(order)]
        if best is None or max(errors) < max(best):
            best = errors
    return best


def _permutations(count: int):
    if count <= 1:
        return [list(range(count))]
    result = []
    for first in range(count):
        for rest in _permutations(count - 1):
            result.append([first] + [value + (value >= first) for value in rest])
    return result


def exceed_ratio(exceeded: np.ndarray, factor: int) -> float:
    return float(np.mean(exceeded)) / math.exp(-factor / 256.0)


def window_levels(values: np.ndarray, size: int) -> np.ndarray:
    """Output power per complex sample over consecutive windows, in dB."""
    power = np.abs(values) ** 2
    count = len(power) // size
    return 10.0 * np.log10(power[:count * size].reshape(count, size).mean(axis=1))


def agc_settling(values: np.ndarray, before: int, size: int, tail: int) -> Tuple[int, float, float]:
    """(samples from the step to the end of the last window outside the bound,
    steady level, level before the step) over windows of size samples."""
    levels = window_levels(values, size)
    steady = float(np.mean(levels[-tail:]))
    first = before // size
    previous = float(np.mean(levels[1:first])) if first > 1 else float("nan")
    outside = [index for index in range(first, len(levels)) if abs(levels[index] - steady) > AGC_LEVEL_DB]
    settled = (outside[-1] + 1) * size - before if outside else 0
    return settled, steady, previous


# =============================================================================
# Blanker alone
# =============================================================================
def bank_of(settings: st.Settings) -> im.Bank:
    registers = {offset: reset for offset, (reset, _) in im.STAGING.items()}
    registers.update(dict(settings.words()))
    return im.Bank(registers)


def blanker_alone(factor: int, floor_shift: int, count: int, seed: int, chunk: int = 1 << 20) -> Tuple[int, int]:
    """Noise alone through the blanker of the bit-exact model, one sample per
    sweep. Returns (exceeding, samples) over the samples after blanking goes
    on that are not in a suspension."""
    settings = st.Settings(blank_enable=1, factor=factor, floor_shift=floor_shift)
    on = bank_of(settings)
    settings.blank_enable = 0
    off = bank_of(settings)
    blank_on = 16 << floor_shift
    model = im.ImModel()
    delay = model._delay
    rng = np.random.default_rng([0xFA15E, factor, floor_shift, seed])
    exceeded = checked = 0
    number = 0
    while number < blank_on + count:
        size = min(chunk, blank_on + count - number)
        parts_i, parts_q = st.quantize(20.0 * (rng.standard_normal(size) + 1j * rng.standard_normal(size)))
        for part_i, part_q in zip(parts_i.tolist(), parts_q.tolist()):
            bank = on if number >= blank_on else off
            record = im.Record(st.SWEEP_CYCLES * number, 0, bank, part_i, part_q, 0, 0, False)
            record.sweep = st.SWEEP_CYCLES * (number + 1)
            model._enter(record)
            delay.append(record)
            if len(delay) > im.DELAY_SWEEPS:
                delay.popleft()
            if number >= blank_on and not record.suspended:
                checked += 1
                exceeded += record.exceeded
            number += 1
    return exceeded, checked


# =============================================================================
# Figures of one run
# =============================================================================
# Each measure takes the case, the model's trace and the output values, which
# come from the model's outputs or from the design's output port.
def quiet_measure(case: st.Case, trace: Trace, values: np.ndarray) -> dict:
    return dict(engaged=int(trace.engaged.any(axis=1).sum()), blanked=float(np.mean(trace.blank[BLANK_ON:])),
                snr=correlation_snr(values, case.scene), reference=correlation_snr(case.rendered.total, case.scene),
                count=len(values))


def tone_measure(case: st.Case, trace: Trace, values: np.ndarray) -> dict:
    start = len(values) // 2
    result = dict(snr=correlation_snr(values, case.scene))
    if case.scene.tones:
        tone = case.scene.tones[0]
        result.update(engaged=first_engaged(trace.engaged[:, 0]), held=held_engaged(trace.engaged[:, 0]),
                      stage=tone_residual(trace.stage_out[:, 0], tone, start),
                      port=port_residual(values, trace.gain, tone, start),
                      zero=st.zero_offset_hz(*trace.zero[0]) - tone.offset_hz)
    return result


def tones_measure(case: st.Case, trace: Trace, values: np.ndarray) -> dict:
    result = dict(snr=correlation_snr(values, case.scene))
    stages = len(case.scene.tones)
    if stages:
        result.update(held=[engaged_from(trace.engaged[:, stage]) for stage in range(stages)],
                      zeros=zero_errors(trace.zero[:stages], case.scene.tones))
    return result


def dme_measure(case: st.Case, trace: Trace, values: np.ndarray) -> dict:
    pulses = case.rendered.components.get("pulses")
    energy = st.blanked_energy_fraction(pulses, trace.blank) if pulses is not None else 1.0
    return dict(energy=energy, blanked=float(np.mean(trace.blank)), snr=correlation_snr(values, case.scene),
                engaged=held_engaged(trace.engaged[:, 0]), first=first_engaged(trace.engaged[:, 0]))


def step_measure(late: int, trace: Trace) -> dict:
    return dict(blanked=float(np.mean(trace.blank[late:])), suspended=int(trace.suspended[late:].sum()),
                suspensions=int(np.count_nonzero(np.diff(trace.suspended.astype(int)) == 1)))


def false_measure(trace: Trace, blank_on: int) -> Tuple[int, int]:
    """(exceeding, samples) after blanking goes on, outside suspensions."""
    checked = ~trace.suspended[blank_on:]
    return int(np.count_nonzero(trace.exceeded[blank_on:] & checked)), int(np.count_nonzero(checked))


def model_run(builder, arguments, measure) -> dict:
    case = builder(*arguments)
    trace = run_model(case)
    return measure(case, trace, trace.out)


# =============================================================================
# Figures of a target
# =============================================================================
def quiet_figures(results: Sequence[dict]) -> List[Figure]:
    engaged = sum(result["engaged"] for result in results)
    blanked = float(np.mean([result["blanked"] for result in results]))
    counts = [result["count"] for result in results]
    figures = [Figure("no interference, engagement", f"{engaged} samples with a stage engaged over "
                      f"{len(results)} x {counts[0]} samples, {100 * blanked:.2f}% blanked", engaged == 0)]
    blocks = sum((block_range(count)[1] - MEASURE_FROM) // MS for count in counts)
    if blocks:
        loss = loss_db([result["snr"] for result in results], [result["reference"] for result in results])
        figures.append(Figure("no interference, SNR loss", f"{loss:.2f} dB against the unquantized input over "
                              f"{blocks} ms", loss <= QUIET_LOSS_DB))
    return figures


def tone_figures(offset: float, auto: dict, clean: Optional[dict] = None, off: Optional[dict] = None,
                 blocks: int = 0) -> List[Figure]:
    label = f"one tone at {offset / 1e6:+.2f} MHz"
    engaged = auto["engaged"]
    figures = [
        Figure(f"{label}, engagement", f"engaged after sample {engaged}, {'held' if auto['held'] else 'not held'}",
               engaged is not None and engaged < ENGAGE_BOUND and auto["held"]),
        Figure(f"{label}, suppression", f"tone {auto['stage']:.1f} dB at the stage output, {auto['port']:.1f} dB "
               f"at the port, zero {auto['zero']:+.0f} Hz off", auto["stage"] <= SUPPRESSION_DB),
    ]
    if clean is not None:
        loss = loss_db([auto["snr"]], [clean["snr"]])
        figures.append(Figure(f"{label}, SNR loss", f"{loss:.2f} dB against no tone over {blocks} ms",
                              loss <= TONE_LOSS_DB))
    if clean is not None and off is not None:
        off_loss = loss_db([off["snr"]], [clean["snr"]])
        figures.append(Figure(f"{label}, stages OFF", f"loss {loss_text(off_loss)}", off_loss > OFF_LOSS_DB))
    return figures


def tones_figures(pair: Sequence[float], run: dict, clean: Optional[dict] = None) -> List[Figure]:
    label = f"two tones at {pair[0] / 1e6:+.2f} and {pair[1] / 1e6:+.2f} MHz"
    errors, held = run["zeros"], run["held"]
    figures = [Figure(f"{label}, stages", f"stages engaged for good from samples {held}, zeros "
                      f"{', '.join(f'{error / 1e3:.2f}' for error in errors)} kHz from their tones",
                      None not in held and max(held) <= MEASURE_FROM and max(errors) <= ZERO_BOUND_HZ)]
    if clean is not None:
        loss = loss_db([run["snr"]], [clean["snr"]])
        figures.append(Figure(f"{label}, SNR loss", f"{loss:.2f} dB against no tones", loss <= TONES_LOSS_DB))
    return figures


def false_figure(factor: int, shift: int, exceeded: int, checked: int, bound: float = FALSE_BOUND) -> Figure:
    ratio = exceed_ratio(np.array([exceeded / checked]), factor)
    return Figure(f"false blanking at T = {factor / 256:g}, f = {shift}",
                  f"{exceeded} of {checked} samples exceed, {ratio:.3f} times e^-T", abs(ratio - 1.0) <= bound)


def dme_figures(with_tone: bool, run: dict, clean: Optional[dict] = None, tone_by: int = MEASURE_FROM) -> List[Figure]:
    label = "DME pairs" + (" over an engaged tone" if with_tone else "")
    met = run["energy"] >= ENERGY_BOUND and (not with_tone or (run["engaged"] and run["first"] < tone_by))
    engaged = f", stage 0 engaged after sample {run['first']}" if with_tone else ""
    figures = [Figure(f"{label}, energy", f"{100 * run['energy']:.3f}% of the pulse energy blanked, "
                      f"{100 * run['blanked']:.2f}% of the samples{engaged}", met)]
    if clean is not None:
        loss = loss_db([run["snr"]], [clean["snr"]])
        figures.append(Figure(f"{label}, SNR loss", f"{loss:.2f} dB against no interference", loss <= DME_LOSS_DB))
    return figures


def step_figure(config: "StepSettings", stepped: dict, steady: dict) -> Figure:
    ratio = stepped["blanked"] / steady["blanked"] if steady["blanked"] else float("inf")
    label = f"noise step at T = {config.factor / 256:g}, f = {config.floor_shift}, limit 2^{config.run_limit}"
    return Figure(label, f"{stepped['suspensions']} suspension(s), from sample {config.deadline} after the step "
                  f"{100 * stepped['blanked']:.3f}% blanked against {100 * steady['blanked']:.3f}% on the same "
                  f"noise with no step (ratio {ratio:.3f}), {stepped['suspended']} suspended",
                  stepped["suspended"] == 0 and stepped["suspensions"] >= 1 and abs(ratio - 1.0) <= RECOVERY_BOUND)


# Over one AGC window of 1,024 samples the output level scatters by about
# 0.23 dB in steady state, so single windows leave a 0.5 dB band long after
# the gain has settled. The level is taken over eight AGC windows instead.
def level_window(window: int) -> int:
    return max(2048, 8 << window)


def agc_tail(after: int, size: int) -> int:
    return max(4, after // size // 8)


def agc_bound(window: int) -> int:
    """Settling bound, scaled with the window when the window is shortened."""
    return AGC_SETTLE >> (10 - window)


def agc_figure(step: float, before: int, after: int, window: int, values: np.ndarray) -> Figure:
    size = level_window(window)
    tail = agc_tail(after, size)
    settled, steady, previous = agc_settling(values, before, size, tail)
    bound = agc_bound(window)
    return Figure(f"AGC, {step:+.0f} dB step" + ("" if window == 10 else f", window 2^{window}"),
                  f"within {AGC_LEVEL_DB} dB of {steady:.2f} dB after {settled} samples (bound {bound}, level over "
                  f"{size} samples), {previous:.2f} dB before", settled <= bound and settled + tail * size < after)


# =============================================================================
# Targets on the model
# =============================================================================
def stream_target(count: int, seed: int = 1) -> List[Figure]:
    case = stream_case(count, seed)
    trace = run_model(case)
    cycles = [arrival[0] for arrival in case.arrivals]
    return [stream_figure(cycles, trace.output, trace.sweep, trace.lost)]


def _quiet_run(arguments):
    return model_run(quiet_case, arguments, quiet_measure)


def quiet_target(count: int, seeds: int) -> List[Figure]:
    results = parallel_map(_quiet_run, [(count, seed) for seed in range(1, seeds + 1)])
    return quiet_figures(results)


def _tone_run(arguments):
    return model_run(tone_case, arguments, tone_measure)


def tone_target(offsets: Sequence[float], count: int, seed: int = 3) -> List[Figure]:
    runs = [(offset, count, seed, st.MODE_AUTO, ()) for offset in offsets]
    runs += [(offset, count, seed, st.MODE_AUTO, ("tones",)) for offset in offsets]
    runs += [(offset, count, seed, st.MODE_OFF, ()) for offset in offsets]
    results = parallel_map(_tone_run, runs)
    blocks = (block_range(count)[1] - MEASURE_FROM) // MS
    figures = []
    for index, offset in enumerate(offsets):
        figures += tone_figures(offset, results[index], results[len(offsets) + index],
                                results[2 * len(offsets) + index], blocks)
    return figures


def _tones_run(arguments):
    return model_run(tones_case, arguments, tones_measure)


def tones_target(pairs: Sequence[Tuple[float, float]], count: int, seed: int = 5) -> List[Figure]:
    runs = [(pair, count, seed, ()) for pair in pairs] + [(pair, count, seed, ("tones",)) for pair in pairs]
    results = parallel_map(_tones_run, runs)
    figures = []
    for index, pair in enumerate(pairs):
        figures += tones_figures(pair, results[index], results[len(pairs) + index])
    return figures


def _false_run(arguments):
    return blanker_alone(*arguments)


def false_target(settings: Sequence[Tuple[int, int]], count: int, seed: int = 1) -> List[Figure]:
    results = parallel_map(_false_run, [(factor, shift, count, seed) for factor, shift in settings])
    return [false_figure(factor, shift, *result) for (factor, shift), result in zip(settings, results)]


def _dme_run(arguments):
    return model_run(dme_case, arguments, dme_measure)


def dme_target(count: int, seed: int = 7, rate: float = DME_RATE_HZ) -> List[Figure]:
    runs = [(count, seed, with_tone, rate) for with_tone in (False, True)]
    runs += [(count, seed, with_tone, rate, MEASURE_FROM, ("pulses", "tones")) for with_tone in (False, True)]
    results = parallel_map(_dme_run, runs)
    return dme_figures(False, results[0], results[2]) + dme_figures(True, results[1], results[3])


def _step_run(arguments):
    config, before, after, seed, steady = arguments
    trace = run_model(step_case(config, before, after, seed, steady))
    return step_measure(before + config.deadline, trace)


def step_target(configs: Sequence["StepSettings"], before: int, after: int, seed: int = 9) -> List[Figure]:
    runs = [(config, before, after, seed, steady) for config in configs for steady in (False, True)]
    results = parallel_map(_step_run, runs)
    return [step_figure(config, results[2 * index], results[2 * index + 1]) for index, config in enumerate(configs)]


def _agc_run(arguments):
    before, after, step, seed, window = arguments
    trace = run_model(agc_case(before, after, step, seed, window))
    return agc_figure(step, before, after, window, trace.out)


def agc_target(before: int, after: int, steps: Sequence[float], seed: int = 11, window: int = 10) -> List[Figure]:
    return parallel_map(_agc_run, [(before, after, step, seed, window) for step in steps])


# =============================================================================
# Runs on the design
# =============================================================================
async def run_design(env, case: st.Case) -> Tuple[Trace, np.ndarray]:
    """The case on the harness, compared with the model throughout; returns
    the model's trace and the values seen at the design's output port."""
    await st.run_case(env, case)
    return Trace.of(env.model.records, env.model.lost), port_values(env.epoch.outputs)


def report(env, figures: Sequence[Figure]):
    for figure in figures:
        env.log.info(str(figure))
        env.board.expect(figure.met, str(figure))
