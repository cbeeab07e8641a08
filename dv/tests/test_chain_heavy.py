# =============================================================================
# test_chain_heavy.py : chained acquisition at more tone offsets and levels
# =============================================================================

from dataclasses import dataclass

import cocotb
import numpy as np
from model import bba_model, bba_stimulus

import bba_im_stimulus as st
import test_chain_tone as chain
from bba_chain_env import engine_env
from bba_im_env import ImEnv
from bba_im_model import ImModel
from bba_scoreboard import Scoreboard


@dataclass
class Scenario:
    tone_hz: float
    cn0_dbhz: float
    k: int


# One tone below and one above the carrier at the CI case's level, and the CI
# case's tone under a signal 10 dB weaker, where a dwell of K = 64 blocks is
# needed to find it.
BELOW = Scenario(-3.7e6, 58.0, 2)
ABOVE = Scenario(1.3e6, 58.0, 2)
WEAK = Scenario(2.5e6, 48.0, 64)


# =============================================================================
# Stimulus
# =============================================================================
def scene(scenario: Scenario, tone: bool = True) -> st.Scene:
    code = (1 - 2 * chain.replica_bits()).astype(np.int8)
    signal = st.Bpsk(code, cn0_dbhz=scenario.cn0_dbhz, offset_hz=chain.DOPPLER_BINS * chain.bin_hz(),
                     code_phase=chain.CODE_PHASE_CHIPS)
    tones = [st.Tone(chain.TONE_DB, scenario.tone_hz, chain.TONE_PHASE)] if tone else []
    count = chain.JOB_START + chain.M * chain.L * scenario.k + chain.TAIL
    return st.Scene(count=count, noise_sigma=chain.NOISE_SIGMA, signal=signal, tones=tones,
                    seed=chain.SCENE_SEED)


def front_case(scenario: Scenario, mode: int, tone: bool = True) -> st.Case:
    chosen = scene(scenario, tone)
    rendered = chosen.render()
    transfers = st.program(chain.front_settings(mode), chain.PROGRAM_START, restart=st.RESTART_AGC)
    cycles = st.regular_cycles(chosen.count, start=transfers[-1].cycle + 2)
    return st.Case(st.arrivals(cycles, rendered.i, rendered.q), transfers, chosen, rendered)


def job(scenario: Scenario) -> bba_model.Job:
    timed = chain.job()
    timed.k = scenario.k
    timed.threshold = bba_stimulus.threshold_word(chain.PFA, scenario.k)
    return timed


def engine_result(outputs, scenario: Scenario) -> bba_model.JobResult:
    samples_i = np.array([i for _, i, _ in outputs[chain.JOB_START:]], dtype=np.int64)
    samples_q = np.array([q for _, _, q in outputs[chain.JOB_START:]], dtype=np.int64)
    return bba_model.run_job(samples_i, samples_q, chain.slot_config(), job(scenario))


def model_fields(scenario: Scenario, mode: int, tone: bool = True) -> dict:
    """Report fields of the engine's model on the front end model's output."""
    model, _ = st.dry_run(front_case(scenario, mode, tone), ImModel)
    result = engine_result(model.outputs, scenario)
    beats = bba_model.report_beats(result, chain.TAG, bba_model.STATUS_DONE, chain.JOB_START, 0)
    return bba_model.parse_report(beats)


# =============================================================================
# Chain run
# =============================================================================
async def chain_run(dut, scenario: Scenario, mode: int, label: str):
    """One front end case and one engine job on its output; returns the
    scoreboard, the report fields and the first sample with a stage engaged."""
    front = ImEnv(dut.i_front)
    r0 = await front.start()
    engine = engine_env(dut)
    board = Scoreboard(dut._log)
    port_errors = int(dut.engine_port_errors.value)
    case = front_case(scenario, mode)

    # front end settings and samples
    for transfer in case.transfers:
        front.write(transfer.addr, transfer.data, transfer.strobe, cycle=r0 + transfer.cycle)
    front.play([(r0 + cycle, i, q) for cycle, i, q in case.arrivals])

    # engine slot and timed job
    await front.wait_until(front.cycle() + chain.ENGINE_RESET_CYCLES)
    acquisition = job(scenario)
    await engine.load_slot(0, chain.slot_config())
    await engine.submit_ok(acquisition)
    submitted = front.cycle()
    first_out = r0 + case.arrivals[chain.JOB_START][0] + st.LATENCY_CYCLES
    board.expect(submitted < first_out, f"{label}: job submitted in cycle {submitted}, after "
                 f"its first sample in cycle {first_out}")

    # front end outputs against its model
    await front.drain()
    front.finish()
    outputs = front.model.outputs
    board.expect(len(outputs) == len(case.arrivals), f"{label}: {len(outputs)} front end "
                 f"outputs for {len(case.arrivals)} samples")

    # engine report against its model on the front end model's output
    reports = await engine.wait_reports(1, chain.REPORT_TIMEOUT, bba_model.REPORT_BEATS_FULL)
    report = reports[0]
    result = engine_result(outputs, scenario)
    expected = bba_model.report_beats(result, chain.TAG, bba_model.STATUS_DONE, chain.JOB_START, 0)
    board.check_report(report["beats"], expected, label)
    fields = bba_model.parse_report(report["beats"])

    count = await engine.sample_count()
    board.expect(count == len(outputs), f"{label}: engine counted {count} samples, front end "
                 f"gave {len(outputs)}")
    last_taken = outputs[chain.JOB_START + acquisition.samples - 1][0] + r0
    board.check_latency(report["cycles"][-1] - last_taken, name=label)
    errors = int(dut.engine_port_errors.value) - port_errors
    board.expect(errors == 0, f"{label}: {errors} engine port rule violations")

    engaged = next((number for number, record in enumerate(front.model.records)
                    if any(record.engaged)), None)
    hyp, bin_number = chain.signal_cell()
    position = int(np.nonzero(bba_model.bitrev_table(chain.L) == bin_number)[0][0])
    dut._log.info(f"{label}: first engagement after sample {engaged}, peak "
                  f"({fields['peak_hyp']}, {fields['peak_bin']}) value {fields['peak_value']}, "
                  f"floor {fields['floor']}, detect {int(fields['detect'])}, crossings "
                  f"{fields['crossings']}, signal cell ({hyp}, {bin_number}) "
                  f"{int(result.final[hyp, position])}")
    return board, fields, engaged


async def stages_auto(dut, scenario: Scenario, label: str):
    """Stages in AUTO: a stage engages before the job, and the job finds the
    signal exactly when the models find it on the same scene without the tone."""
    board, fields, engaged = await chain_run(dut, scenario, st.MODE_AUTO, label)
    reference = model_fields(scenario, st.MODE_AUTO, tone=False)
    dut._log.info(f"{label}: models without the tone peak at ({reference['peak_hyp']}, "
                  f"{reference['peak_bin']}), detect {int(reference['detect'])}")
    board.expect(engaged is not None and engaged < chain.JOB_START,
                 f"{label}: first engagement after sample {engaged}, job from {chain.JOB_START}")
    board.expect(chain.found(reference), f"{label}: the models miss the signal even without the tone")
    board.expect(chain.found(fields) == chain.found(reference),
                 f"{label}: found {chain.found(fields)}, models without the tone {chain.found(reference)}")
    board.finish()


async def stages_off(dut, scenario: Scenario, label: str):
    """Stages OFF: no stage engages and the job misses the signal."""
    board, fields, engaged = await chain_run(dut, scenario, st.MODE_OFF, label)
    board.expect(engaged is None, f"{label}: a stage engaged after sample {engaged}")
    board.expect(not chain.found(fields), f"{label}: detection at {chain.signal_cell()} with the stages OFF")
    board.finish()


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def tone_below_auto(dut):
    """Tone at -3.7 MHz, 58 dB-Hz, stages in AUTO."""
    await stages_auto(dut, BELOW, "-3.7 MHz AUTO")


@cocotb.test()
async def tone_below_off(dut):
    """Tone at -3.7 MHz, 58 dB-Hz, stages OFF."""
    await stages_off(dut, BELOW, "-3.7 MHz OFF")


@cocotb.test()
async def tone_above_auto(dut):
    """Tone at +1.3 MHz, 58 dB-Hz, stages in AUTO."""
    await stages_auto(dut, ABOVE, "+1.3 MHz AUTO")


@cocotb.test()
async def tone_above_off(dut):
    """Tone at +1.3 MHz, 58 dB-Hz, stages OFF."""
    await stages_off(dut, ABOVE, "+1.3 MHz OFF")


@cocotb.test()
async def weak_signal_auto(dut):
    """Tone at +2.5 MHz, 48 dB-Hz with K = 64, stages in AUTO."""
    await stages_auto(dut, WEAK, "48 dB-Hz AUTO")


@cocotb.test()
async def weak_signal_off(dut):
    """Tone at +2.5 MHz, 48 dB-Hz with K = 64, stages OFF."""
    await stages_off(dut, WEAK, "48 dB-Hz OFF")
