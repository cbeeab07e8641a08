# =============================================================================
# test_trk_loops.py : loop jitter and measurements repeated on the block
# =============================================================================

import math

import cocotb
import numpy as np

import bba_trk_target_scenes as ts
from bba_trk_flow import new_bench, stop_all
from model import bba_trk_float_model as fl
from model import bba_trk_model as tm
from model import bba_trk_targets as tt

SIZES = {
    #                   ci   heavy
    "jitter_dumps":     (4,  24),
    "measure_dumps":    (2,  10),
}
JITTER_CHANNELS = 8
MEASURE_CHANNELS = 4

# Samples past the last wanted dump, for the code Doppler of the slowest channel
MARGIN = 64

# A Costas slip moves the phase by half a cycle, so a quarter cycle marks one
SLIP_CYCLES = 0.25
CARRIER_BOUND_CYCLES = 0.02
CODE_BOUND_CHIPS = 0.01


def jitter_runs(scene: ts.Scene):
    """Run-time words of the jitter channels: the lock stage forced for the
    first update, automatic after it.

    Demotion after four updates without frequency or phase lock lets a lost
    lock show within a short run. The presence level is a quarter of the
    expected prompt power.
    """
    settings = dict(n=tt.PERIODS, pull_profile=0, lock_profile=1, filter_shift=2, phase_fraction=128,
                    freq_level=5000, promote=90, demote=4, signal_level=int(scene.prompt_power() / 4))
    return tm.RunCfg(auto=0, force_stage=1, **settings), tm.RunCfg(auto=1, **settings)


async def run_scene(bench, setup: ts.Setup, dumps: int):
    """Play the scene until every channel has made dumps records, then stop all."""
    await ts.launch_scene(bench, setup)
    ts.play_scene(bench, setup.scene, ts.START + dumps * ts.SAMPLES_PER_DUMP + MARGIN)
    await bench.wait_played()
    await stop_all(bench, range(len(setup.scene.channels)))
    await bench.settle()
    bench.check_records()
    return ts.seen_dumps(bench)


# =============================================================================
# PLL and DLL jitter
# =============================================================================
@cocotb.test()
async def jitter_in_lock(dut):
    """Eight channels handed over in lock at 40 dB-Hz and T = 1 ms, in one
    noise, tracked with the jitter profile."""
    bench = await new_bench(dut)
    dumps = ts.size(SIZES, "jitter_dumps")
    scene = ts.jitter_scene(JITTER_CHANNELS)
    first, later = jitter_runs(scene)
    setup = ts.Setup(scene, [ts.JITTER_PROFILE] * tm.PROFILE_COUNT, first, later)
    seen = await run_scene(bench, setup, dumps)

    carrier_errors, code_errors, phase_locks = [], [], 0
    for index, channel in enumerate(scene.channels):
        records = ts.first_dumps(bench, seen, index, dumps)
        if records is None:
            continue
        stages = [fields["stage"] for fields in records]
        bench.board.expect(all(stages), f"channel {index}: lock stage not held, stages {stages}")
        bench.board.expect(not any(fields["signal_lost"] for fields in records),
                           f"channel {index}: SIGNAL_LOST set")
        carrier = ts.carrier_error(channel, records)
        code = ts.code_error(channel, records)
        bench.board.expect(np.max(np.abs(carrier)) < SLIP_CYCLES,
                           f"channel {index}: carrier error reached {np.max(np.abs(carrier)):.3f} cycles")
        carrier_errors.append(carrier)
        code_errors.append(code)
        phase_locks += sum(fields["phase_lock"] for fields in records)

    # Reduced-length estimate. The loops start from zero error, so the error
    # is taken about zero and set against linear theory over the same dumps.
    if carrier_errors:
        loss = tt.quantization_loss_db()["total_db"]
        cn0 = ts.CN0_DBHZ - loss
        pll_bandwidth = fl.noise_bandwidth(ts.JITTER_PROFILE, ts.T, "pll")
        dll_updates = int(40 / (2 * ts.T))
        dll_bandwidth = fl.noise_bandwidth(ts.JITTER_PROFILE, ts.T, "dll", updates=dll_updates)
        pll_theory = tt.pll_jitter_cycles(pll_bandwidth, cn0, ts.T)
        dll_theory = tt.dll_jitter_chips(dll_bandwidth, cn0, ts.T, spacing_chips=1.0)
        pll_share = ts.transient_fraction(ts.JITTER_PROFILE, "pll", dumps, 4000)
        dll_share = ts.transient_fraction(ts.JITTER_PROFILE, "dll", dumps, dll_updates)
        pll = math.sqrt(np.mean(np.concatenate(carrier_errors) ** 2))
        dll = math.sqrt(np.mean(np.concatenate(code_errors) ** 2))
        count = sum(errors.size for errors in carrier_errors)
        bench.log.info(f"PLL jitter {pll:.5f} cycles over {len(carrier_errors)} channels x {dumps} dumps, "
                       f"linear theory {pll_theory * math.sqrt(pll_share):.5f} over these dumps from zero "
                       f"({pll_share:.3f} of the steady variance), steady {pll_theory:.5f}, "
                       f"Bn {pll_bandwidth:.2f} Hz, C/N0 {cn0:.2f} dB-Hz")
        bench.log.info(f"DLL jitter {dll:.5f} chips, linear theory {dll_theory * math.sqrt(dll_share):.5f} "
                       f"over these dumps ({dll_share:.3f} of the steady variance), steady "
                       f"{dll_theory:.5f}, Bn {dll_bandwidth:.2f} Hz, spacing 1 chip")
        bench.log.info(f"the other signals cost about {scene.code_noise_db():.2f} dB of C/N0 more; "
                       f"phase lock in {phase_locks} of {count} records")
    bench.finish()


# =============================================================================
# Measurements on a noiseless signal
# =============================================================================
@cocotb.test()
async def measurements_in_lock(dut):
    """Four noiseless pilot channels in lock at T = 1 ms: the records' code
    and carrier phase against the signal generator's truth."""
    bench = await new_bench(dut)
    dumps = ts.size(SIZES, "measure_dumps")
    scene = ts.measure_scene(MEASURE_CHANNELS)
    settings = dict(n=tt.PERIODS, pull_profile=0, lock_profile=1, **ts.LOCK_SETTINGS)
    profiles = [ts.PULL_PROFILE, ts.MEASURE_PROFILE, ts.PULL_PROFILE, ts.PULL_PROFILE]
    forced = tm.RunCfg(auto=0, force_stage=1, **settings)
    setup = ts.Setup(scene, profiles, forced, tm.RunCfg(auto=1, **settings))
    seen = await run_scene(bench, setup, dumps)

    worst_carrier = worst_code = 0.0
    for index, channel in enumerate(scene.channels):
        records = ts.first_dumps(bench, seen, index, dumps)
        if records is None:
            continue
        bench.board.expect(all(fields["stage"] and fields["phase_lock"] for fields in records),
                           f"channel {index}: not in the lock stage with phase lock on every record")
        carrier = ts.carrier_error(channel, records)
        cycles = np.round(carrier)
        code = ts.code_error(channel, records)
        bench.board.expect(np.all(cycles == 0), f"channel {index}: carrier cycles {cycles.tolist()}")
        carrier_peak = float(np.max(np.abs(carrier - cycles)))
        code_peak = float(np.max(np.abs(code)))
        bench.board.expect(carrier_peak <= CARRIER_BOUND_CYCLES,
                           f"channel {index}: carrier phase {carrier_peak:.5f} cycles off")
        bench.board.expect(code_peak <= CODE_BOUND_CHIPS,
                           f"channel {index}: code phase {code_peak:.5f} chips off")
        worst_carrier = max(worst_carrier, carrier_peak)
        worst_code = max(worst_code, code_peak)
    bench.log.info(f"largest carrier phase error {worst_carrier:.5f} cycles, largest code phase error "
                   f"{worst_code:.5f} chips, {len(scene.channels)} channels x {dumps} dumps")
    bench.finish()
