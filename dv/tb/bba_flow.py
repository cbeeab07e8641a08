# =============================================================================
# bba_flow.py : job sequences checked against the models
# =============================================================================

from dataclasses import dataclass
from typing import Optional

import numpy as np

from model import bba_float_model, bba_model, bba_stimulus

from bba_env import BbaEnv
from bba_scoreboard import F_RECORD, REPORT_BOUND_CYCLES, Scoreboard, split_by_record

PRELOAD_WAIT_CYCLES = 400
SAMPLE_RATE_HZ = 16.368e6


@dataclass
class Scenario:
    """One job with its slot and samples."""

    slot_config: bba_model.SlotConfig
    job: bba_model.Job
    samples_i: np.ndarray
    samples_q: np.ndarray
    signal: bool = True


def bin_hz(m: int, l: int) -> float:
    return SAMPLE_RATE_HZ / (m * l)


def signal_scenario(code_length: int, m: int, l: int, k: int, seed: int, hypothesis: int = 100,
                    doppler_bins: float = 0.0, amplitude: float = 2.0, noise: float = 1.0,
                    chip_offset: int = 0, tag: int = 1, slot: int = 0, threshold_pfa: float = 1e-3,
                    secondary=None, sec_chip_length: int = 2046, sec_wipe: bool = False,
                    code=None, carrier_offset_hz: float = 0.0,
                    code_seed: Optional[int] = None, rate_hz_s: float = 0.0) -> Scenario:
    """A code signal whose true phase sits on one hypothesis, at a Doppler in bins.

    The job's carrier word is carrier_offset_hz, so the residual carrier after
    the mix is doppler_bins bins minus that offset.
    """
    if code is None:
        code = bba_stimulus.random_code(code_length, seed if code_seed is None else code_seed)
    sec_bits = [0] if secondary is None else list(secondary)
    slot_config = bba_model.SlotConfig(code=code, code_length=code_length,
                                       sec_code=bba_stimulus.bits_to_word(sec_bits),
                                       sec_length=len(sec_bits), sec_chip_length=sec_chip_length)
    doppler_hz = doppler_bins * bin_hz(m, l)
    samples = m * l * k
    samples_i, samples_q = bba_stimulus.make_samples(
        samples, code, code_length, code_phase_chips=float(chip_offset), doppler_hz=doppler_hz,
        amplitude=amplitude, noise_sigma=noise, secondary=None if secondary is None else sec_bits,
        S=sec_chip_length, seed=seed + 1000, doppler_rate_hz_s=rate_hz_s)
    chip, half, sec_pos, sec_index = bba_stimulus.window_for_hypothesis(
        chip_offset, hypothesis, code_length, sec_chip_length, len(sec_bits))
    job = bba_model.Job(m=m, l=l, k=k, chip=chip, half=half, sec_pos=sec_pos, sec_index=sec_index,
                        freq=bba_stimulus.freq_word(carrier_offset_hz),
                        rate=bba_stimulus.doppler_rate_word(rate_hz_s),
                        code_rate=bba_stimulus.code_rate_word(), sec_wipe=sec_wipe,
                        threshold=bba_stimulus.threshold_word(threshold_pfa, k), tag=tag, slot=slot)
    return Scenario(slot_config, job, samples_i, samples_q, signal=amplitude > 0)


def noise_scenario(code_length: int, m: int, l: int, k: int, seed: int, pfa: float,
                   noise: float = 1.5, tag: int = 1, code_seed: int = 0) -> Scenario:
    """Noise alone, with the threshold multiplier of a false-alarm rate."""
    scenario = signal_scenario(code_length, m, l, k, seed, amplitude=0.0, noise=noise, tag=tag,
                               code_seed=code_seed)
    scenario.job.threshold = bba_stimulus.threshold_word(pfa, k)
    scenario.signal = False
    return scenario


def build_options(dut) -> bba_model.Options:
    """Model options of the build under test, from the harness parameters."""
    bits = int(dut.build_options.value)
    return bba_model.Options(secondary=bool(bits & 1), doppler_rate=bool(bits & 2),
                             neighborhood=bool(bits & 4))


def same_slot(first: bba_model.SlotConfig, second: bba_model.SlotConfig) -> bool:
    length = first.code_length
    return (length == second.code_length
            and np.array_equal(first.code[:length], second.code[:length])
            and first.sec_code == second.sec_code and first.sec_length == second.sec_length
            and first.sec_chip_length == second.sec_chip_length)


class Bench:
    """The environment, a scoreboard and the report sequence of one test."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.env = BbaEnv(dut)
        self.board = Scoreboard(self.log)
        self.options = build_options(dut)
        self.sequence = 0
        self.latencies = []
        self.slots = {}

    async def start(self):
        await self.env.reset()
        await self.env.drop_checks()
        self.sequence = 0
        self.slots = {}

    async def load_slot(self, slot: int, config: bba_model.SlotConfig):
        await self.env.load_slot(slot, config)
        self.slots[slot] = config

    async def ensure_slot(self, slot: int, config: bba_model.SlotConfig):
        """Program the slot unless it already holds exactly this configuration."""
        loaded = self.slots.get(slot)
        if loaded is None or not same_slot(loaded, config):
            await self.load_slot(slot, config)

    async def check_inputs(self, samples_i, samples_q, name: str):
        """The harness presented exactly the samples loaded, in order."""
        seen = await self.env.input_entries()
        same = (len(seen) == len(samples_i) and np.array_equal(seen[:, 0], samples_i)
                and np.array_equal(seen[:, 1], samples_q))
        self.board.expect(same, f"{name}: the player presented {len(seen)} samples that "
                          f"differ from the {len(samples_i)} loaded")

    async def take_reports(self, count: int, timeout: int):
        beats = 10 if self.options.neighborhood else 5
        reports = await self.env.wait_reports(count, timeout, beats)
        for report in reports:
            fields = bba_model.parse_report(report["beats"])
            self.board.expect(fields["start_code"] == bba_model.REPORT_START_CODE,
                              f"report start code 0x{fields['start_code']:04x}")
            self.board.expect(fields["beats"] == beats and len(report["beats"]) == beats,
                              f"report of {len(report['beats'])} beats, field {fields['beats']}")
            self.board.expect(fields["reserved"] == 0,
                              f"report reserved bits 0x{fields['reserved']:x} set")
            report["fields"] = fields
            report["sequence"] = self.sequence
            self.sequence = (self.sequence + 1) % 256
        return reports

    def check_result(self, report, result, start: int, name: str):
        expected = bba_model.report_beats(result, result.job.tag, bba_model.STATUS_DONE, start,
                                          report["sequence"], self.options.neighborhood)
        self.board.check_report(report["beats"], expected, name)

    async def run_job(self, scenario: Scenario, gaps=None, tail: int = 0, float_check: bool = True,
                      name: str = "job", bound: int = REPORT_BOUND_CYCLES,
                      check_points: bool = True):
        """Submit, play and check one job: check points, report, float peak, latency."""
        env, job = self.env, scenario.job
        await self.ensure_slot(job.slot, scenario.slot_config)
        await env.drop_checks()
        self.dut.capture_enable.value = int(check_points)
        await env.submit_ok(job)
        await env.cycles(PRELOAD_WAIT_CYCLES)

        samples = job.samples
        samples_i = np.concatenate([scenario.samples_i[:samples], np.zeros(tail, dtype=np.int64)])
        samples_q = np.concatenate([scenario.samples_q[:samples], np.zeros(tail, dtype=np.int64)])
        env.load_samples(samples_i, samples_q, gaps)
        base = await env.play()
        result = bba_model.run_job(scenario.samples_i, scenario.samples_q, scenario.slot_config,
                                   job, self.options)

        reports = await self.take_reports(1, timeout=samples * 40 + 40000)
        await env.wait_played()
        await self.check_inputs(samples_i, samples_q, name)
        report = reports[0]
        fields = report["fields"]
        self.board.expect(fields["status"] == bba_model.STATUS_DONE,
                          f"{name}: status {fields['status']}, expected DONE")
        self.board.expect(fields["start"] == base,
                          f"{name}: START {fields['start']}, first sample played {base}")
        self.check_result(report, result, base, name)

        if check_points:
            self.board.check_power(await env.power_entries(), result)
            self.board.check_final(await env.final_entries(), result)
        self.dut.capture_enable.value = 1

        latency = report["cycles"][-1] - env.sample_accept_cycle(samples - 1)
        self.latencies.append((name, latency))
        self.board.check_latency(latency, bound, name)

        if float_check and scenario.signal:
            float_result = bba_float_model.run_float_job(scenario.samples_i, scenario.samples_q,
                                                         scenario.slot_config, job, self.options)
            self.board.check_peak_float(fields, float_result, name)
        return result, fields, latency

    async def run_chain(self, scenarios, ready_pattern=None, gaps=None, latency: bool = True,
                        check_points: bool = True, allow_overrun: bool = False,
                        timeout: int = None):
        """Immediate jobs submitted together and played as one continuous stream.

        Each job takes the sample after the previous one's last. With
        allow_overrun a job may end OVERRUN, whose report must carry no result.
        Returns the parsed reports in order.
        """
        env, board = self.env, self.board
        for scenario in scenarios:
            await self.ensure_slot(scenario.job.slot, scenario.slot_config)
        await env.drop_checks()
        env.set_ready_pattern(ready_pattern)
        for scenario in scenarios:
            await env.submit_ok(scenario.job)
        await env.cycles(PRELOAD_WAIT_CYCLES)

        samples_i = np.concatenate([s.samples_i[:s.job.samples] for s in scenarios])
        samples_q = np.concatenate([s.samples_q[:s.job.samples] for s in scenarios])
        env.load_samples(samples_i, samples_q, gaps)
        base = await env.play()
        offsets = np.concatenate([[0], np.cumsum([s.job.samples for s in scenarios])])
        results = [bba_model.run_job(s.samples_i, s.samples_q, s.slot_config, s.job, self.options)
                   for s in scenarios]

        await env.wait_played()
        if ready_pattern is not None and not any(ready_pattern):
            await env.cycles(20000)
            env.set_ready_pattern(None)
        reports = await self.take_reports(len(scenarios),
                                          timeout=timeout or len(samples_i) * 40 + 60000)
        await self.check_inputs(samples_i, samples_q, "chain")
        env.set_ready_pattern(None)
        done_records = []
        for index, (report, result) in enumerate(zip(reports, results)):
            name = f"chain job {index}"
            fields = report["fields"]
            start = base + int(offsets[index])
            board.expect(fields["tag"] == result.job.tag,
                         f"{name}: tag 0x{fields['tag']:04x}, expected 0x{result.job.tag:04x}")
            board.expect(fields["start"] == start, f"{name}: START {fields['start']}, "
                         f"expected {start}")
            status = fields["status"]
            if allow_overrun and status == bba_model.STATUS_OVERRUN:
                self.log.info(f"{name}: OVERRUN")
                board.check_report(report["beats"], bba_model.report_beats(
                    None, result.job.tag, status, start, report["sequence"],
                    self.options.neighborhood), name)
                continue
            board.expect(status == bba_model.STATUS_DONE, f"{name}: status {status}")
            self.check_result(report, result, start, name)
            done_records.append(index)
            measured = report["cycles"][-1] - env.sample_accept_cycle(
                int(offsets[index]) + result.job.samples - 1)
            self.latencies.append((name, measured))
            if latency:
                board.check_latency(measured, name=name)

        if check_points:
            power = split_by_record(await env.power_entries())
            final = split_by_record(await env.final_entries(), F_RECORD)
            board.expect(len(power) == len(scenarios),
                         f"power_check carried {len(power)} records, expected {len(scenarios)}")
            board.expect(len(final) == len(scenarios),
                         f"final_check carried {len(final)} records, expected {len(scenarios)}")
            for (_, rows), result in zip(power, results):
                board.check_power(rows, result)
            for (_, rows), result in zip(final, results):
                board.check_final(rows, result)
        return [report["fields"] for report in reports]

    def finish(self):
        for name, latency in self.latencies:
            self.log.info(f"latency {name}: {latency} cycles")
        self.board.finish()
