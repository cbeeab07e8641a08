# =============================================================================
# test_trk_pull.py : FLL pull-in from 0.2/T repeated on the block
# =============================================================================

import cocotb
import numpy as np

import bba_trk_target_scenes as ts
from bba_trk_flow import new_bench, stop_all
from model import bba_trk_float_model as fl
from model import bba_trk_model as tm
from model import bba_trk_targets as tt

SIZES = {
    #                 ci   heavy
    "pull_dumps":     (5,  40),
}
PULL_CHANNELS = 8
MARGIN = 64


def locked(records) -> list:
    return [index for index, fields in enumerate(records) if fields["stage"] and fields["phase_lock"]]


def settled(records) -> bool:
    """The model's own records reach the lock stage with phase lock and run on
    for the hold length."""
    first = [index for index, record in enumerate(records) if record["STAGE"] and record["PHASE_LOCK"]]
    return bool(first) and len(records) >= first[0] + ts.HOLD_DUMPS


def linear_remainder(dumps: int) -> float:
    """Signed fraction of a frequency error that the linear pull-in profile
    leaves in the carrier word set by the update of dump dumps - 1. The loop
    overshoots, so the fraction goes negative before it settles.

    The first update of a run has no FLL error, so that word has seen
    dumps - 1 FLL updates.
    """
    response = fl.linear_response(ts.PULL_PROFILE, ts.T, "fll", updates=max(dumps, 1))
    return 1.0 - float(np.sum(response[:dumps - 1]))


@cocotb.test()
async def pull_in_at_40_dbhz(dut):
    """Eight channels handed over 0.2/T off in frequency at 40 dB-Hz in one
    noise, with the pull-in and lock profiles and automatic stages."""
    bench = await new_bench(dut)
    dumps = ts.size(SIZES, "pull_dumps")
    scene = ts.pull_scene(PULL_CHANNELS)
    run = tm.RunCfg(n=tt.PERIODS, pull_profile=0, lock_profile=1, **ts.LOCK_SETTINGS)
    setup = ts.Setup(scene, [ts.PULL_PROFILE, ts.LOCK_PROFILE, ts.PULL_PROFILE, ts.PULL_PROFILE], run)
    await ts.launch_scene(bench, setup)
    ts.play_scene(bench, scene, ts.START + dumps * ts.SAMPLES_PER_DUMP + MARGIN)
    await bench.wait_played()
    await stop_all(bench, range(PULL_CHANNELS))
    await bench.settle()
    bench.check_records()
    seen = ts.seen_dumps(bench)

    # The model alone on the same samples, run to the target's length
    alone = ts.ModelRun(setup).run_dumps(ts.PULL_LIMIT + ts.HOLD_DUMPS, until=settled)

    remainders = []
    for index, channel in enumerate(scene.channels):
        records = ts.first_dumps(bench, seen, index, dumps)
        if records is None:
            continue
        predicted = [ts.lower_fields(record) for record in alone[index]]

        # the model alone meets the target on this scene
        first = locked(predicted)
        lock_dump = first[0] if first else None
        held = lock_dump is not None and all(fields["stage"]
                                             for fields in predicted[lock_dump:lock_dump + ts.HOLD_DUMPS])
        bench.board.expect(lock_dump is not None and lock_dump + 1 <= ts.PULL_LIMIT and held,
                           f"channel {index}: the model alone reaches the lock stage at dump {lock_dump}, "
                           f"held {held}")

        # the block's stretch is the start of that run
        same = [seen_fields["beats"] == model_fields["beats"]
                for seen_fields, model_fields in zip(records, predicted)]
        bench.board.expect(len(predicted) >= dumps and all(same),
                           f"channel {index}: records differ from the model run alone at dumps "
                           f"{[number for number, equal in enumerate(same) if not equal]}")
        seen_first = locked(records)
        expected_first = lock_dump if lock_dump is not None and lock_dump < dumps else None
        bench.board.expect((seen_first[0] if seen_first else None) == expected_first,
                           f"channel {index}: lock stage with phase lock first at dump "
                           f"{seen_first[:1]}, model {expected_first}")

        error = ts.frequency_error(channel, records)
        remainders.append(error[-1] / error[0])
        bench.log.info(f"channel {index}: frequency error {error[0]:+.1f} Hz at dump 0, "
                       f"{error[-1]:+.1f} Hz at dump {dumps - 1}, model alone in the lock stage with "
                       f"phase lock from dump {lock_dump}")
    if remainders:
        bench.log.info(f"frequency error left after {dumps} dumps {np.mean(remainders):+.3f} of the "
                       f"handover error on average, linear FLL {linear_remainder(dumps):+.3f}")
    bench.finish()
