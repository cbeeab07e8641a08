# =============================================================================
# bba_im_env.py : cocotb environment and scoreboard of the front end
# =============================================================================
"""Reset, sample player, APB master and output capture of bba_im_tb_top,
with the model of every reset epoch and one scoreboard.

Times are harness cycles (``dut.cycle``): a value "in cycle c" is the one the
block samples, or drives, at the rising edge that reads c. ``env.r0`` is R0
of the current reset epoch, and the model of that epoch runs in cycles
counted from it.

Use
---

.. code-block:: python

    env = ImEnv(dut)
    r0 = await env.start()                    # reset, ImModel() for R0
    env.play([(r0 + 30, 100, -7), ...])       # arrivals (cycle, i, q)
    env.play_regular(values, first, 24)       # [(i, q), ...] every 24 cycles
    env.write(address, data, strobe=0xF, cycle=None)   # returns an Access
    env.read(address, cycle=None)                      # returns an Access
    await env.wait_until(cycle)               # or await env.wait_cycles(count)
    await env.settle()                        # every transfer done
    await env.drain()                         # every played sample is out
    env.check()                               # raises on any mismatch

``start`` resets the block, makes a new model for R0 and returns R0 two
cycles ahead of it, so that a test can place an arrival or a transfer in R0.
A test calls it once, before anything else, because tests of one module
share one simulation.

``play`` queues arrivals: sample_valid_i is high in each given cycle with
the given 12-bit parts. Cycles must rise, lie after every arrival queued
before and be at least two cycles ahead of the harness. ``play_regular``
spaces a list of (i, q) from cycle ``first`` and returns the cycle after the
last one.

``write`` and ``read`` queue one APB transfer. ``cycle`` is the access cycle
the test wants (setup phase one cycle before). With ``cycle=None`` the
transfer follows the previously queued one back to back, or starts at once
when the master is idle. Queue order is bus order, so the cycles of queued
transfers must rise by at least 2. The returned ``Access`` gets
``done_cycle``, ``read_data``, ``error`` and the model's ``model_data`` and
``model_error`` when ``check`` reaches it. ``expect_error`` and
``expect_data``, when set, are checked against the specification as well.
Every transfer must complete with no wait state, except one whose access
phase falls in reset, which must complete in the first cycle out of it.

``reset(assert_cycle, low_cycles=4)`` programs a reset in mid-stream:
rst_ni falls so that the edge of ``assert_cycle`` is the first in reset and
rises ``low_cycles`` later. It returns the new R0 and opens a new epoch with
a new model. The previous reset must have been released. Arrivals from
``assert_cycle`` until R0 are not taken by the block and are given to no
model, and arrivals queued beyond R0 move to the new epoch. Outputs, irq_o
edges and transfers of the old epoch are compared up to ``assert_cycle``.

``settle`` waits until every queued transfer has completed and fills in
their results. ``drain`` also waits until the last queued arrival has had
the longest lifetime of a sample (512 cycles) and a margin.

``check`` gives each model, in cycle order, every arrival and every
completed transfer of its epoch up to the cycle now reached (samples before
transfers in one cycle), advances it, and compares with it:

- every output sample, its cycle, I and Q, and the output count;
- every read's data and every transfer's pslverr;
- every change of irq_o and its cycle;
- the harness's own port rules (outputs low in reset, zero parts while
  sample_valid_o is low, no -8, no wait state) and late player entries.

It can be called several times, and each call goes on from the previous
one. Every mismatch is logged, and the first call that finds one raises
``AssertionError``. A capture line that does not parse, a missing file, or
fewer captured lines than the harness counted also fail it. A test adds
its own checks with ``env.board.expect(condition, message)`` and ends with
``env.finish()``, which checks once more, logs the totals and fails on a
transfer that never completed.

After ``check``, ``env.model`` is the model of the current epoch (its
``records``, ``windows`` and ``lost``), ``env.epochs`` lists every epoch
with its ``r0``, ``end``, ``model``, ``outputs`` (captured, in model
cycles), ``irq_changes`` and ``accesses``, and ``env.outputs`` holds the
captured outputs of the current epoch as (harness cycle, i, q).
"""

import os
from dataclasses import dataclass, field
from typing import List, Optional

import cocotb
from cocotb.triggers import Timer
from cocotb.utils import get_sim_time

from bba_im_model import ImModel
from common.bba_harness import CLOCK_PERIOD_NS, RESET_SYNC_EDGES, HarnessTime

# =============================================================================
# Harness constants
# =============================================================================
# Sizes as in bba_im_tb_top
PLAYER_DEPTH = 65536
APB_DEPTH = 4096

SWEEP_CYCLES = 24
LATENCY_CYCLES = 416
LIFETIME_CYCLES = 512
DRAIN_MARGIN = 64
REFILL_CYCLES = 20000

FILE_PLUSARG = "bba_input_file"
FILE_DEFAULT = "bba_im_input.txt"
APB_SUFFIX = ".apb"
CAPTURE_SUFFIX = ".out"

CYCLE_MASK = (1 << 64) - 1


class TestbenchError(AssertionError):
    pass


@dataclass
class Access:
    """One APB transfer, as queued, as completed and as the model saw it."""

    address: int
    write: bool
    data: int = 0
    strobe: int = 0xF
    cycle: Optional[int] = None
    expect_error: Optional[bool] = None
    expect_data: Optional[int] = None
    index: int = -1
    start_cycle: Optional[int] = None
    done_cycle: Optional[int] = None
    read_data: Optional[int] = None
    error: Optional[bool] = None
    model_data: Optional[int] = None
    model_error: Optional[bool] = None
    compared: bool = False
    line: str = ""

    def label(self) -> str:
        text = f"{'write' if self.write else 'read'} 0x{self.address:03x}"
        if self.write:
            text += f" <- 0x{self.data:08x}/{self.strobe:x}"
        return text + f" (transfer {self.index}, access cycle {self.done_cycle})"


@dataclass
class Epoch:
    """The block between two resets."""

    r0: int
    model: ImModel
    end: Optional[int] = None
    arrivals: List[tuple] = field(default_factory=list)
    accesses: List[Access] = field(default_factory=list)
    outputs: List[tuple] = field(default_factory=list)
    irq_changes: List[tuple] = field(default_factory=list)
    arrivals_fed: int = 0
    accesses_fed: int = 0
    outputs_checked: int = 0
    irq_checked: int = 0
    advanced: int = 0

    def covers(self, cycle: int) -> bool:
        return cycle >= self.r0 and (self.end is None or cycle < self.end)


# =============================================================================
# Scoreboard
# =============================================================================
class Scoreboard:
    """Collects every mismatch of a test and fails it at the next check."""

    def __init__(self, log, limit: int = 40):
        self.log = log
        self.limit = limit
        self.errors = []
        self.reported = 0
        self.checks = 0

    def expect(self, condition: bool, message: str) -> bool:
        self.checks += 1
        if not condition:
            self.errors.append(message)
            if len(self.errors) <= self.limit:
                self.log.error(message)
        return bool(condition)

    def fail_if_any(self):
        if len(self.errors) > self.reported:
            new = self.errors[self.reported:]
            self.reported = len(self.errors)
            raise TestbenchError(f"{len(new)} mismatches, first: {new[0]}")

    def summary(self) -> str:
        return f"{self.checks} checks, {len(self.errors)} mismatches"


# =============================================================================
# Environment
# =============================================================================
class ImEnv(HarnessTime):
    """Harness access, epochs and model comparison of one test."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.clk = dut.clk
        self.board = Scoreboard(self.log)
        self.epochs: List[Epoch] = []
        self.base_file = cocotb.plusargs.get(FILE_PLUSARG, FILE_DEFAULT)
        self.apb_file = self.base_file + APB_SUFFIX
        self.capture_file = self.base_file + CAPTURE_SUFFIX

        self.pending_samples = []
        self.pending_accesses: List[Access] = []
        self.queued_accesses: List[Access] = []
        self.access_by_index = {}
        self.last_arrival = None
        self.last_access_cycle = None
        self.reset_cycle = None
        self.ignored_lines = 0
        self.refill_task = None

    # =========================================================================
    # Epochs
    # =========================================================================
    @property
    def epoch(self) -> Epoch:
        return self.epochs[-1]

    @property
    def r0(self) -> int:
        return self.epoch.r0

    @property
    def model(self) -> ImModel:
        return self.epoch.model

    @property
    def outputs(self):
        return [(cycle + self.epoch.r0, i, q) for cycle, i, q in self.epoch.outputs]

    def epoch_at(self, cycle: int) -> Optional[Epoch]:
        for epoch in self.epochs:
            if epoch.covers(cycle):
                return epoch
        return None

    def in_reset(self, cycle: int) -> bool:
        return self.epoch_at(cycle) is None

    def first_out_of_reset(self, cycle: int) -> int:
        """The first cycle at or after cycle in which the block is out of reset."""
        for epoch in self.epochs:
            if epoch.end is None or cycle < epoch.end:
                return max(cycle, epoch.r0)
        return cycle

    # =========================================================================
    # Reset
    # =========================================================================
    def _attach(self):
        """Take over the harness from whatever ran before in this simulation."""
        dut = self.dut
        # A test may follow another in the same simulation, which can have
        # left arrivals and transfers queued. Those not yet started are
        # dropped, and what the harness still records of them, before this
        # test's reset, is ignored.
        self.player_loaded = int(dut.player_position.value)
        dut.player_count.value = self.player_loaded
        self.player_serial = int(dut.player_load_serial.value)
        self.player_lines = []
        self.apb_loaded = int(dut.apb_done.value) + int(int(dut.apb_state.value) != 0)
        dut.apb_count.value = self.apb_loaded
        self.first_index = self.apb_loaded
        self.apb_serial = int(dut.apb_load_serial.value)
        self.apb_lines = []
        self.capture_lines = int(dut.capture_count.value)
        self.capture_offset = None
        self.port_errors = int(dut.port_errors.value)
        self.player_late = int(dut.player_late.value)

    async def start(self, low_cycles: int = 4) -> int:
        """Reset the block and return R0, with a new model for it."""
        if self.epochs:
            raise TestbenchError("start called twice in one test")
        # Some simulators run the test before the harness's initial blocks
        if get_sim_time("ns") < 1:
            await Timer(1, unit="ns")
        self._attach()
        now = self.cycle()
        if self.refill_task is None:
            self.refill_task = cocotb.start_soon(self._refill())
        # The reset state is unknown only at time 0, which is in reset too
        level = self.dut.in_reset.value
        if not level.is_resolvable or int(level):
            release = now + low_cycles
            self.set_reset_cycles(None, release)
            self.reset_cycle = now
        else:
            assert_cycle = now + 2
            release = assert_cycle + low_cycles
            self.set_reset_cycles(assert_cycle, release)
            self.reset_cycle = assert_cycle
        r0 = release + RESET_SYNC_EDGES
        self.epochs.append(Epoch(r0, ImModel()))
        await self.wait_until(r0 - 2)
        self.log.info(f"out of reset in cycle {r0}")
        return r0

    def reset(self, assert_cycle: int, low_cycles: int = 4) -> int:
        """Program a reset in mid-stream and return the new R0."""
        if assert_cycle <= self.cycle() + 1:
            raise TestbenchError(f"reset at {assert_cycle} is not ahead of cycle {self.cycle()}")
        if self.cycle() < self.epoch.r0 - 1:
            raise TestbenchError("reset programmed before the previous one was released")
        if low_cycles < 1:
            raise TestbenchError("reset must hold rst_ni low for a cycle at least")
        release = assert_cycle + low_cycles
        self.set_reset_cycles(assert_cycle, release)
        self.epoch.end = assert_cycle
        r0 = release + RESET_SYNC_EDGES
        self.epochs.append(Epoch(r0, ImModel()))
        self._sort_arrivals()
        return r0

    def _sort_arrivals(self):
        """Move arrivals queued ahead of a reset to the epoch that takes them."""
        moved = []
        for epoch in self.epochs[:-1]:
            keep = [entry for entry in epoch.arrivals if epoch.covers(entry[0])]
            moved.extend(entry for entry in epoch.arrivals if not epoch.covers(entry[0]))
            epoch.arrivals = keep
        new = self.epoch
        new.arrivals = sorted(new.arrivals + [entry for entry in moved if new.covers(entry[0])])

    # =========================================================================
    # Sample player
    # =========================================================================
    def play(self, arrivals):
        """Queue arrivals (cycle, i, q) on the input port."""
        arrivals = [(int(cycle), int(i), int(q)) for cycle, i, q in arrivals]
        if not arrivals:
            return
        earliest = self.cycle() + 2
        previous = self.last_arrival
        for cycle, i, q in arrivals:
            if cycle < earliest:
                raise TestbenchError(f"arrival at {cycle} is not ahead of cycle {earliest - 2}")
            if previous is not None and cycle <= previous:
                raise TestbenchError(f"arrival at {cycle} is not after the one at {previous}")
            if not (-2048 <= i <= 2047 and -2048 <= q <= 2047):
                raise TestbenchError(f"arrival at {cycle} holds ({i}, {q}), outside 12 bits")
            previous = cycle
        self.last_arrival = previous
        for entry in arrivals:
            epoch = self.epoch_at(entry[0])
            if epoch is not None:
                epoch.arrivals.append(entry)
        self.pending_samples.extend(
            f"{cycle & CYCLE_MASK:016x}{i & 0xFFF:03x}{q & 0xFFF:03x}" for cycle, i, q in arrivals)
        self._refill_player()

    def play_regular(self, values, first: int, spacing: int = SWEEP_CYCLES) -> int:
        """Queue (i, q) pairs every spacing cycles from first; return the cycle after."""
        values = list(values)
        self.play((first + spacing * index, i, q) for index, (i, q) in enumerate(values))
        return first + spacing * len(values)

    def _refill_player(self):
        position = int(self.dut.player_position.value)
        room = PLAYER_DEPTH - (self.player_loaded - position)
        count = min(room, len(self.pending_samples))
        if count <= 0:
            return
        self.player_lines = self._ring_lines(
            self.player_lines, int(self.dut.player_load_done.value) == self.player_serial,
            self.player_loaded, PLAYER_DEPTH, self.pending_samples[:count])
        with open(self.base_file, "w") as handle:
            handle.write("\n".join(self.player_lines) + "\n")
        del self.pending_samples[:count]
        self.player_loaded += count
        self.player_serial += 1
        self.dut.player_count.value = self.player_loaded
        self.dut.player_load_serial.value = self.player_serial

    @staticmethod
    def _ring_lines(lines, file_read, loaded, depth, entries):
        """$readmemh lines that put entries into a ring after the loaded ones.

        Lines of a file the harness has not read yet are kept ahead of them,
        because the harness reads only the newest file.
        """
        lines = [] if file_read else list(lines)
        first = loaded % depth
        head = min(len(entries), depth - first)
        lines.append(f"@{first:x}")
        lines.extend(entries[:head])
        if head < len(entries):
            lines.append("@0")
            lines.extend(entries[head:])
        return lines

    async def _refill(self):
        while True:
            await Timer(REFILL_CYCLES * CLOCK_PERIOD_NS, unit="ns")
            if self.pending_samples:
                self._refill_player()
            if self.pending_accesses:
                self._refill_apb()

    def samples_waiting(self) -> int:
        return len(self.pending_samples) + self.player_loaded - int(self.dut.player_position.value)

    # =========================================================================
    # APB master
    # =========================================================================
    def write(self, address: int, data: int, strobe: int = 0xF, cycle: Optional[int] = None,
              expect_error: Optional[bool] = None) -> Access:
        access = Access(address, True, data & 0xFFFFFFFF, strobe & 0xF, cycle, expect_error)
        return self.queue(access)

    def read(self, address: int, cycle: Optional[int] = None,
             expect_error: Optional[bool] = None, expect_data: Optional[int] = None) -> Access:
        access = Access(address, False, cycle=cycle, expect_error=expect_error,
                        expect_data=expect_data)
        return self.queue(access)

    def queue(self, access: Access) -> Access:
        """Queue a transfer behind every one queued before."""
        if access.cycle is not None:
            if access.cycle < self.cycle() + 2:
                raise TestbenchError(f"{access.label()}: access cycle {access.cycle} is not "
                                     f"ahead of cycle {self.cycle()}")
            if self.last_access_cycle is not None and access.cycle < self.last_access_cycle + 2:
                raise TestbenchError(f"{access.label()}: access cycle {access.cycle} overlaps "
                                     f"the transfer queued at {self.last_access_cycle}")
            self.last_access_cycle = access.cycle
            setup = access.cycle - 1
        else:
            setup = 0
            self.last_access_cycle = None
        access.index = self.apb_loaded + len(self.pending_accesses)
        self.access_by_index[access.index] = access
        self.queued_accesses.append(access)
        flags = int(access.write)
        self.pending_accesses.append(access)
        access.line = (f"{setup & CYCLE_MASK:016x}{flags:02x}{access.strobe:02x}"
                       f"{access.address & 0xFFFF:04x}{access.data:08x}")
        self._refill_apb()
        return access

    def _refill_apb(self):
        done = int(self.dut.apb_done.value)
        room = APB_DEPTH - (self.apb_loaded - done)
        count = min(room, len(self.pending_accesses))
        if count <= 0:
            return
        self.apb_lines = self._ring_lines(
            self.apb_lines, int(self.dut.apb_load_done.value) == self.apb_serial,
            self.apb_loaded, APB_DEPTH, [access.line for access in self.pending_accesses[:count]])
        with open(self.apb_file, "w") as handle:
            handle.write("\n".join(self.apb_lines) + "\n")
        del self.pending_accesses[:count]
        self.apb_loaded += count
        self.apb_serial += 1
        self.dut.apb_count.value = self.apb_loaded
        self.dut.apb_load_serial.value = self.apb_serial

    async def settle(self, timeout: int = 100000):
        """Wait until every queued transfer has completed."""
        deadline = self.cycle() + timeout
        while self.pending_accesses or int(self.dut.apb_done.value) < self.apb_loaded:
            if self.cycle() > deadline:
                raise TestbenchError(f"APB transfers not complete after {timeout} cycles")
            self._refill_apb()
            latest = max([access.cycle or 0 for access in self.queued_accesses] + [0])
            await self.wait_until(max(self.cycle() + 8, min(latest, self.cycle() + 4096)))
        self._read_capture()

    async def drain(self):
        """Run until every played sample has left and every transfer has completed."""
        await self.settle()
        if self.last_arrival is not None:
            await self.wait_until(self.last_arrival + LIFETIME_CYCLES + DRAIN_MARGIN)
        while self.samples_waiting():
            await self.wait_cycles(4096)
            self._refill_player()

    # =========================================================================
    # Capture file
    # =========================================================================
    def _read_capture(self):
        """Parse capture lines written since the last call into their epochs."""
        count = int(self.dut.capture_count.value)
        if count == self.capture_lines:
            return
        if not os.path.exists(self.capture_file):
            self.board.expect(False, f"capture file {self.capture_file} is missing")
            return
        with open(self.capture_file) as handle:
            if self.capture_offset is None:
                for _ in range(self.capture_lines):
                    handle.readline()
            else:
                handle.seek(self.capture_offset)
            for _ in range(count - self.capture_lines):
                line = handle.readline()
                if not line.endswith("\n"):
                    self.board.expect(False, f"capture file holds fewer than the {count} "
                                      f"lines the harness wrote")
                    break
                self._parse_capture(line)
            self.capture_offset = handle.tell()
        self.capture_lines = count

    def _parse_capture(self, line: str):
        words = line.split()
        try:
            kind = words[0]
            cycle = int(words[1])
            if self.reset_cycle is None or cycle < self.reset_cycle or \
                    kind == "A" and int(words[2]) < self.first_index:
                self.ignored_lines += 1
            elif kind == "O" and len(words) == 4:
                self._add_output(cycle, int(words[2]), int(words[3]))
            elif kind == "I" and len(words) == 3:
                self._add_irq(cycle, int(words[2]))
            elif kind == "A" and len(words) == 6:
                self._add_completion(int(words[2]), cycle, int(words[3]), int(words[4], 16),
                                     int(words[5]))
            else:
                raise ValueError(kind)
        except (ValueError, IndexError):
            self.board.expect(False, f"capture line not understood: {line.strip()!r}")

    def _add_output(self, cycle: int, i: int, q: int):
        epoch = self.epoch_at(cycle)
        if not self.board.expect(epoch is not None, f"output ({i}, {q}) in cycle {cycle}, "
                                 f"which is in reset"):
            return
        epoch.outputs.append((cycle - epoch.r0, i, q))

    def _add_irq(self, cycle: int, level: int):
        epoch = self.epoch_at(cycle)
        if not self.board.expect(epoch is not None, f"irq_o {level} in cycle {cycle}, "
                                 f"which is in reset"):
            return
        epoch.irq_changes.append((cycle - epoch.r0, level))

    def _add_completion(self, index: int, done: int, start: int, data: int, error: int):
        access = self.access_by_index.get(index)
        if not self.board.expect(access is not None, f"transfer {index} completed in cycle "
                                 f"{done} but was not queued by this test"):
            return
        access.start_cycle = start
        access.done_cycle = done
        access.read_data = data
        access.error = bool(error)
        expected = self.first_out_of_reset(start + 1)
        self.board.expect(done == expected, f"{access.label()}: set up in cycle {start}, "
                          f"completed in {done}, {expected} expected")
        if access.cycle is not None:
            self.board.expect(start + 1 == access.cycle, f"{access.label()}: wanted in cycle "
                              f"{access.cycle}, the bus was busy")
        epoch = self.epoch_at(done)
        if self.board.expect(epoch is not None, f"{access.label()}: completed in reset"):
            epoch.accesses.append(access)

    # =========================================================================
    # Model comparison
    # =========================================================================
    def check(self):
        """Compare everything up to the cycle now reached with the models."""
        now = self.cycle()
        self._read_capture()

        errors = int(self.dut.port_errors.value)
        self.board.expect(errors == self.port_errors,
                          f"{errors - self.port_errors} port rule violations in the harness")
        self.port_errors = errors
        late = int(self.dut.player_late.value)
        self.board.expect(late == self.player_late, f"{late - self.player_late} arrivals "
                          f"were loaded into the player after their cycle")
        self.player_late = late

        for epoch in self.epochs:
            if epoch.r0 > now:
                break
            limit = now if epoch.end is None else min(now, epoch.end)
            self._run_model(epoch, limit)
            self._compare(epoch, limit)
        self.board.fail_if_any()

    def _run_model(self, epoch: Epoch, limit: int):
        """Feed the model of epoch every event before limit, in cycle order."""
        arrivals = [entry for entry in epoch.arrivals[epoch.arrivals_fed:] if entry[0] < limit]
        accesses = sorted((access for access in epoch.accesses[epoch.accesses_fed:]
                           if access.done_cycle < limit), key=lambda access: access.done_cycle)
        model = epoch.model
        position = 0
        for access in accesses:
            while position < len(arrivals) and arrivals[position][0] <= access.done_cycle:
                cycle, i, q = arrivals[position]
                model.sample(cycle - epoch.r0, i, q)
                position += 1
            cycle = access.done_cycle - epoch.r0
            if access.write:
                data, error = model.apb(cycle, True, access.address, access.data, access.strobe)
            else:
                data, error = model.apb(cycle, False, access.address)
            access.model_data = int(data)
            access.model_error = bool(error)
        for cycle, i, q in arrivals[position:]:
            model.sample(cycle - epoch.r0, i, q)
        epoch.arrivals_fed += len(arrivals)
        epoch.accesses_fed += len(accesses)
        if limit - epoch.r0 > epoch.advanced:
            model.advance(limit - epoch.r0)
            epoch.advanced = limit - epoch.r0

    def _compare(self, epoch: Epoch, limit: int):
        end = limit - epoch.r0
        where = f"epoch from cycle {epoch.r0}"

        # Outputs
        model_outputs = [entry for entry in epoch.model.outputs if entry[0] < end]
        seen = epoch.outputs
        start = epoch.outputs_checked
        for index in range(start, max(len(model_outputs), len(seen))):
            want = tuple(model_outputs[index]) if index < len(model_outputs) else None
            got = tuple(seen[index]) if index < len(seen) else None
            if want != got:
                self.board.expect(False, f"{where}: output {index} is {self._show(got, epoch)}, "
                                  f"model {self._show(want, epoch)}")
        self.board.expect(len(model_outputs) == len(seen), f"{where}: {len(seen)} outputs "
                          f"before cycle {limit}, model {len(model_outputs)}")
        epoch.outputs_checked = min(len(model_outputs), len(seen))

        # Interrupt
        model_irq = [tuple(entry) for entry in epoch.model.irq_changes if entry[0] < end]
        seen_irq = [tuple(entry) for entry in epoch.irq_changes]
        for index in range(epoch.irq_checked, max(len(model_irq), len(seen_irq))):
            want = model_irq[index] if index < len(model_irq) else None
            got = seen_irq[index] if index < len(seen_irq) else None
            if want != got:
                self.board.expect(False, f"{where}: irq_o change {index} is "
                                  f"{self._show(got, epoch)}, model {self._show(want, epoch)}")
        epoch.irq_checked = min(len(model_irq), len(seen_irq))

        # Transfers
        for access in epoch.accesses:
            if access.model_error is None or getattr(access, "compared", False):
                continue
            access.compared = True
            label = access.label()
            self.board.expect(access.error == access.model_error, f"{label}: pslverr "
                              f"{int(access.error)}, model {int(access.model_error)}")
            if not access.write:
                self.board.expect(access.read_data == access.model_data, f"{label}: read "
                                  f"0x{access.read_data:08x}, model 0x{access.model_data:08x}")
            if access.error:
                self.board.expect(access.read_data == 0, f"{label}: read data "
                                  f"0x{access.read_data:08x} with pslverr")
            if access.expect_error is not None:
                self.board.expect(access.error == access.expect_error, f"{label}: pslverr "
                                  f"{int(access.error)}, {int(access.expect_error)} expected")
            if access.expect_data is not None:
                self.board.expect(access.read_data == access.expect_data, f"{label}: read "
                                  f"0x{access.read_data:08x}, 0x{access.expect_data:08x} expected")

    @staticmethod
    def _show(entry, epoch: Epoch) -> str:
        if entry is None:
            return "none"
        return f"{tuple(entry[1:])} in cycle {entry[0] + epoch.r0} (R0 + {entry[0]})"

    def finish(self):
        """Check everything and log the totals; call at the end of a test."""
        self.check()
        outputs = sum(len(epoch.outputs) for epoch in self.epochs)
        accesses = sum(len(epoch.accesses) for epoch in self.epochs)
        self.log.info(f"{outputs} outputs, {accesses} transfers, {self.board.summary()}")
        if self.ignored_lines:
            self.log.info(f"{self.ignored_lines} capture lines of the previous test ignored")
        unfinished = [access for access in self.queued_accesses if access.done_cycle is None]
        if unfinished:
            raise TestbenchError(f"{len(unfinished)} transfers never completed, first "
                                 f"{unfinished[0].label()}")
