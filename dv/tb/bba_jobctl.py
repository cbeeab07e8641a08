# =============================================================================
# bba_jobctl.py : timed APB writes, long streams and job-control checks
# =============================================================================

from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly
from model import bba_model

import bba_regs as regs
from bba_env import SAMPLE_DEPTH, TestbenchError
from bba_scoreboard import REPORT_BOUND_CYCLES

SAMPLE_RANGE = 1 << 32


# =============================================================================
# Cycle-exact APB
# =============================================================================
# Cycle c is the clock period that ends with the rising edge at which the
# harness's cycle counter still reads c. A sample taken at that edge has
# sample_accept_cycle c, and an APB access phase sampled there is "at c".
async def wait_cycle(env, cycle: int):
    """Return at the falling edge inside cycle `cycle`, or at once if already there."""
    now = env.cycle()
    if now == cycle and not int(env.clk.value):
        return
    if now > cycle - 1:
        raise TestbenchError(f"cycle {cycle} asked for at cycle {now}")
    if cycle - now > 4:
        await ClockCycles(env.clk, cycle - now - 3)
    await FallingEdge(env.clk)
    while env.cycle() < cycle:
        await FallingEdge(env.clk)
    if env.cycle() != cycle:
        raise TestbenchError(f"missed cycle {cycle}")


async def access_at(env, cycle: int, address: int, write: bool, data: int = 0,
                    strobe: int = 0xF):
    """One APB transfer whose access phase is at `cycle`; returns (rdata, pslverr).

    The setup phase is in the cycle before, so the bus must be idle from the
    falling edge two cycles ahead.
    """
    dut = env.dut
    await wait_cycle(env, cycle - 1)
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = int(write)
    dut.paddr.value = address
    dut.pwdata.value = data & 0xFFFFFFFF
    dut.pstrb.value = strobe if write else 0
    await FallingEdge(env.clk)
    dut.penable.value = 1
    await ReadOnly()
    ready = int(dut.pready.value)
    error = int(dut.pslverr.value)
    read_data = int(dut.prdata.value)
    await FallingEdge(env.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    if not ready:
        raise TestbenchError(f"access to 0x{address:03x} at cycle {cycle} took a wait state")
    return read_data, bool(error)


async def write_at(env, cycle: int, address: int, data: int, strobe: int = 0xF) -> bool:
    _, error = await access_at(env, cycle, address, True, data, strobe)
    return error


# =============================================================================
# Register fields
# =============================================================================
async def queue_state(env):
    """(QUEUED, RUNNING, RECORDS) of QUEUE_STATUS."""
    value = await env.read_ok(regs.QUEUE_STATUS)
    return value & 0xF, (value >> 8) & 1, (value >> 16) & 0x1F


async def status_bits(env) -> int:
    return await env.read_ok(regs.STATUS)


async def clear_status(env):
    await env.write_ok(regs.STATUS, 0xF)


# =============================================================================
# Sample counter backdoor
# =============================================================================
def preset_sample_counter(dut, value: int):
    """Deposit a value into the ingress sample counter flop.

    This is a backdoor: the interface has no way to set the counter, and
    running it through 2^32 samples is out of reach in simulation. The bound
    ingress checker keeps its own copy of the count, which is moved with it.
    Call it only while no sample is in flight.
    """
    ingress = dut.i_dut.u_ingress
    ingress.sample_count_q.value = value % SAMPLE_RANGE
    if hasattr(ingress, "u_ingress_checker"):
        ingress.u_ingress_checker.expected_count_q.value = value % SAMPLE_RANGE


# =============================================================================
# Streams
# =============================================================================
def first_accept_cycle(env) -> int:
    return env.sample_accept_cycle(0)


async def wait_samples_started(env, count: int = 1):
    """Wait until the player has presented `count` samples of its load."""
    timeout = 30 * 24 * count + 2000
    waited = 0
    while int(env.dut.player_position.value) < count:
        await ClockCycles(env.clk, 1)
        waited += 1
        if waited > timeout:
            raise TestbenchError("sample player did not start")
    await ClockCycles(env.clk, 2)


async def play_at(env, cycle: int):
    """Enable the loaded samples so that the first is taken at the end of `cycle`."""
    await wait_cycle(env, cycle - 1)
    env.player_loaded = int(env.dut.player_count.value)
    env.sample_base = int(env.dut.samples_sent.value)
    env.dut.player_enable.value = 1
    return env.sample_base


async def play_long(env, samples_i, samples_q):
    """Play a stream longer than the player memory, one load at a time.

    Returns the index of the first sample and the accept cycle of the last.
    The reload between loads leaves a short gap, which only slows the stream.
    """
    base = None
    total = len(samples_i)
    last_cycle = None
    for start in range(0, total, SAMPLE_DEPTH):
        stop = min(start + SAMPLE_DEPTH, total)
        env.load_samples(samples_i[start:stop], samples_q[start:stop])
        first = await env.play()
        base = first if base is None else base
        await env.wait_played()
        await ClockCycles(env.clk, 1)
        last_cycle = env.sample_accept_cycle(stop - start - 1)
    return base, last_cycle


# =============================================================================
# Report checks
# =============================================================================
def empty_beats(bench, report, tag: int, status: int, start: int):
    """Beats of a report with no result (ABORTED, LATE or OVERRUN)."""
    return bba_model.report_beats(None, tag, status, start % SAMPLE_RANGE, report["sequence"],
                                  bench.options.neighborhood)


def check_empty(bench, report, tag: int, status: int, start: int, name: str):
    bench.board.check_report(report["beats"], empty_beats(bench, report, tag, status, start),
                             name)


def check_done(bench, report, scenario, start: int, name: str, samples_i=None, samples_q=None):
    """A DONE report bit-exact with the model run on the job's own samples."""
    samples_i = scenario.samples_i if samples_i is None else samples_i
    samples_q = scenario.samples_q if samples_q is None else samples_q
    result = bba_model.run_job(samples_i, samples_q, scenario.slot_config, scenario.job,
                               bench.options)
    expected = bba_model.report_beats(result, scenario.job.tag, bba_model.STATUS_DONE,
                                      start % SAMPLE_RANGE, report["sequence"],
                                      bench.options.neighborhood)
    bench.board.check_report(report["beats"], expected, name)
    return result


def check_order(bench, reports, tags, name: str):
    seen = [report["fields"]["tag"] for report in reports]
    bench.board.expect(seen == list(tags), f"{name}: report tags {[hex(t) for t in seen]}, "
                       f"expected {[hex(t) for t in tags]}")


def record_latency(bench, report, last_accept_cycle: int, name: str,
                   bound: int = REPORT_BOUND_CYCLES) -> int:
    latency = report["cycles"][-1] - last_accept_cycle
    bench.latencies.append((name, latency))
    bench.board.check_latency(latency, bound, name)
    return latency
