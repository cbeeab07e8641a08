# =============================================================================
# test_chain_tone.py : acquisition through the front end under a tone
# =============================================================================

import cocotb
import numpy as np
from model import bba_model, bba_stimulus

import bba_im_stimulus as st
from bba_chain_env import engine_env
from bba_im_env import ImEnv
from bba_scoreboard import Scoreboard

# =============================================================================
# Scene
# =============================================================================
NOISE_SIGMA = 8.0
TONE_DB = 40.0
TONE_HZ = 2.5e6
TONE_PHASE = 0.3

# The signal is 13 dB stronger than in the front end's own targets, so that a
# dwell of 1,024 samples finds it with margin once the tone is gone.
SIGNAL_CN0_DBHZ = 58.0
CODE_LENGTH = 255
CODE_SEED = 21
CODE_PHASE_CHIPS = 37.0
SCENE_SEED = 1

# =============================================================================
# Job
# =============================================================================
# The dwell starts well after the first engagement decision at sample 1,023,
# on a whole chip, so the true phase sits on one hypothesis.
M, L, K = 32, 16, 2
DOPPLER_BINS = -3
HYPOTHESIS = 100
JOB_START = 4096
TAIL = 64
PFA = 1e-3
TAG = 0x0C7A
REPORT_TIMEOUT = 20000
ENGINE_RESET_CYCLES = 8

PROGRAM_START = 4


# =============================================================================
# Stimulus
# =============================================================================
def replica_bits() -> np.ndarray:
    return bba_stimulus.random_code(CODE_LENGTH, CODE_SEED)


def bin_hz() -> float:
    return st.SAMPLE_RATE_HZ / (M * L)


def scene() -> st.Scene:
    code = (1 - 2 * replica_bits()).astype(np.int8)
    signal = st.Bpsk(code, cn0_dbhz=SIGNAL_CN0_DBHZ, offset_hz=DOPPLER_BINS * bin_hz(),
                     code_phase=CODE_PHASE_CHIPS)
    return st.Scene(count=JOB_START + M * L * K + TAIL, noise_sigma=NOISE_SIGMA, signal=signal,
                    tones=[st.Tone(TONE_DB, TONE_HZ, TONE_PHASE)], seed=SCENE_SEED)


def front_settings(mode: int) -> st.Settings:
    # The AGC restart loads a gain for the noise alone, which is right once a
    # stage has taken the tone out. The OFF run keeps the same gain.
    settings = st.Settings(gain=st.gain_fields(2.83 / NOISE_SIGMA))
    for stage in settings.stages:
        stage.mode = mode
    return settings


def front_case(mode: int) -> st.Case:
    chosen = scene()
    rendered = chosen.render()
    transfers = st.program(front_settings(mode), PROGRAM_START, restart=st.RESTART_AGC)
    cycles = st.regular_cycles(chosen.count, start=transfers[-1].cycle + 2)
    return st.Case(st.arrivals(cycles, rendered.i, rendered.q), transfers, chosen, rendered)


def slot_config() -> bba_model.SlotConfig:
    return bba_model.SlotConfig(code=replica_bits(), code_length=CODE_LENGTH)


def job() -> bba_model.Job:
    """Timed job whose window puts the signal on HYPOTHESIS at sample JOB_START."""
    phase = CODE_PHASE_CHIPS + JOB_START * st.CHIP_RATE_HZ / st.SAMPLE_RATE_HZ
    chip, half, sec_pos, sec_index = bba_stimulus.window_for_hypothesis(phase, HYPOTHESIS,
                                                                        CODE_LENGTH)
    return bba_model.Job(m=M, l=L, k=K, chip=chip, half=half, sec_pos=sec_pos,
                         sec_index=sec_index, freq=0, code_rate=bba_stimulus.code_rate_word(),
                         threshold=bba_stimulus.threshold_word(PFA, K), tag=TAG,
                         start=JOB_START, immediate=False, slot=0)


def signal_cell():
    return HYPOTHESIS, DOPPLER_BINS % L


# =============================================================================
# Chain run
# =============================================================================
async def chain_run(dut, mode: int, label: str):
    """One front end case and one engine job on its output.

    Returns the scoreboard, the report fields and the first sample with a
    stage engaged.
    """
    front = ImEnv(dut.i_front)
    r0 = await front.start()
    engine = engine_env(dut)
    board = Scoreboard(dut._log)
    port_errors = int(dut.engine_port_errors.value)
    case = front_case(mode)

    # front end settings and samples
    for transfer in case.transfers:
        front.write(transfer.addr, transfer.data, transfer.strobe, cycle=r0 + transfer.cycle)
    front.play([(r0 + cycle, i, q) for cycle, i, q in case.arrivals])

    # engine slot and timed job
    await front.wait_cycles(ENGINE_RESET_CYCLES)
    acquisition = job()
    await engine.load_slot(0, slot_config())
    await engine.submit_ok(acquisition)
    submitted = front.cycle()
    first_out = r0 + case.arrivals[JOB_START][0] + st.LATENCY_CYCLES
    board.expect(submitted < first_out, f"{label}: job submitted in cycle {submitted}, after "
                 f"its first sample in cycle {first_out}")

    # front end outputs against its model
    await front.drain()
    front.finish()
    outputs = front.model.outputs
    board.expect(len(outputs) == len(case.arrivals), f"{label}: {len(outputs)} front end "
                 f"outputs for {len(case.arrivals)} samples")

    # engine report against its model on the front end model's output
    reports = await engine.wait_reports(1, REPORT_TIMEOUT, bba_model.REPORT_BEATS_FULL)
    report = reports[0]
    samples_i = np.array([i for _, i, _ in outputs[JOB_START:]], dtype=np.int64)
    samples_q = np.array([q for _, _, q in outputs[JOB_START:]], dtype=np.int64)
    result = bba_model.run_job(samples_i, samples_q, slot_config(), acquisition)
    expected = bba_model.report_beats(result, TAG, bba_model.STATUS_DONE, JOB_START, 0)
    board.check_report(report["beats"], expected, label)
    fields = bba_model.parse_report(report["beats"])

    # every front end output reached the engine
    count = await engine.sample_count()
    board.expect(count == len(outputs), f"{label}: engine counted {count} samples, front end "
                 f"gave {len(outputs)}")

    last_taken = outputs[JOB_START + acquisition.samples - 1][0] + r0
    latency = report["cycles"][-1] - last_taken
    board.check_latency(latency, name=label)
    errors = int(dut.engine_port_errors.value) - port_errors
    board.expect(errors == 0, f"{label}: {errors} engine port rule violations")

    engaged = next((number for number, record in enumerate(front.model.records)
                    if any(record.engaged)), None)
    hyp, bin_number = signal_cell()
    position = int(np.nonzero(bba_model.bitrev_table(L) == bin_number)[0][0])
    dut._log.info(f"{label}: first engagement after sample {engaged}, peak "
                  f"({fields['peak_hyp']}, {fields['peak_bin']}) value {fields['peak_value']}, "
                  f"floor {fields['floor']}, detect {int(fields['detect'])}, crossings "
                  f"{fields['crossings']}, signal cell ({hyp}, {bin_number}) "
                  f"{int(result.final[hyp, position])}, threshold "
                  f"{acquisition.threshold / 2 ** 16:.2f} times the floor")
    return board, fields, engaged


def found(fields) -> bool:
    hyp, bin_number = signal_cell()
    return bool(fields["detect"]) and fields["peak_hyp"] == hyp and fields["peak_bin"] == bin_number


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def tone_stages_auto(dut):
    """All four stages in AUTO: a stage engages and the job finds the signal."""
    board, fields, engaged = await chain_run(dut, st.MODE_AUTO, "AUTO")
    board.expect(engaged is not None and engaged < JOB_START,
                 f"AUTO: first engagement after sample {engaged}, job from {JOB_START}")
    board.expect(found(fields), f"AUTO: no detection at {signal_cell()}")
    board.finish()


@cocotb.test()
async def tone_stages_off(dut):
    """The same samples with every stage OFF: the job misses the signal."""
    board, fields, engaged = await chain_run(dut, st.MODE_OFF, "OFF")
    board.expect(engaged is None, f"OFF: a stage engaged after sample {engaged}")
    board.expect(not found(fields), f"OFF: detection at {signal_cell()} with the stages OFF")
    board.finish()
