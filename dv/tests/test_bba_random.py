# =============================================================================
# test_bba_random.py : random jobs on fixed seeds
# =============================================================================

import cocotb
import numpy as np

from bba_flow import Bench, bin_hz, signal_scenario

# M values at and around each change of the dump shift
M_EDGES = (32, 33, 64, 65, 128, 129, 256, 257, 511)
SAMPLE_CAP = 12000
BUNCHED_GAPS = [1, 1, 1, 93]


def random_job_args(seed: int) -> dict:
    rng = np.random.default_rng([0xB0BA, seed])
    l = int(rng.choice((16, 32)))
    m = int(rng.choice(M_EDGES)) if rng.random() < 0.5 else int(rng.integers(32, 512))
    k = int(rng.integers(1, 5))
    while k > 1 and m * l * k > SAMPLE_CAP:
        k -= 1
    code_length = int(rng.integers(127, 512))
    residual_bins = float(rng.uniform(-l / 2 + 1, l / 2 - 1))
    carrier_hz = float(rng.uniform(-60e3, 60e3))
    args = dict(code_length=code_length, m=m, l=l, k=k, seed=seed,
                hypothesis=int(rng.integers(1, 383)), chip_offset=int(rng.integers(0, 2046)),
                doppler_bins=residual_bins + carrier_hz / bin_hz(m, l),
                carrier_offset_hz=carrier_hz, amplitude=float(rng.uniform(0.8, 2.0)),
                noise=float(rng.uniform(1.0, 1.5)), slot=int(rng.integers(0, 8)),
                tag=int(rng.integers(0, 1 << 16)),
                rate_hz_s=float(rng.uniform(-20e3, 20e3)) if rng.random() < 0.5 else 0.0)
    if rng.random() < 0.4:
        sec_length = int(rng.integers(1, 33))
        args.update(secondary=list(rng.integers(0, 2, size=sec_length)),
                    sec_chip_length=int(rng.integers(1, 2047)), sec_wipe=bool(rng.random() < 0.7))
    args["_gaps"] = BUNCHED_GAPS if rng.random() < 0.3 else None
    args["_tail"] = int(rng.integers(0, 40))
    return args


async def random_jobs(dut, seeds):
    bench = Bench(dut)
    await bench.start()
    for seed in seeds:
        args = random_job_args(seed)
        gaps = args.pop("_gaps")
        tail = args.pop("_tail")
        scenario = signal_scenario(**args)
        job = scenario.job
        name = (f"seed {seed}: M {job.m} L {job.l} K {job.k} slot {job.slot} code "
                f"{args['code_length']} S {scenario.slot_config.sec_chip_length} sec "
                f"{scenario.slot_config.sec_length} wipe {int(job.sec_wipe)} rate {job.rate}")
        bench.log.info(name)
        await bench.run_job(scenario, gaps=gaps, tail=tail, name=name)
    bench.finish()


@cocotb.test()
async def random_jobs_a(dut):
    """Eight random jobs back to back, each checked bit for bit."""
    await random_jobs(dut, range(1000, 1008))


@cocotb.test()
async def random_jobs_b(dut):
    """Eight more random jobs after a reset."""
    await random_jobs(dut, range(1008, 1016))
