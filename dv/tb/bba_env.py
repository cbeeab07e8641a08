# =============================================================================
# bba_env.py : drivers and monitors around the harness
# =============================================================================

import os
import pathlib

import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import bba_regs as regs

# Harness memory sizes, as in bba_tb_top
SAMPLE_DEPTH = 65536
GAP_DEPTH = 256
READY_DEPTH = 256
BEAT_DEPTH = 4096

# Power check point columns, as the harness writes them
POWER_COLUMNS = ("record", "hyp", "point", "exponent", "contrib", "dwell_scale", "l32",
                 "frame_first", "frame_last", "segment_first", "segment_last", "cycle")
FINAL_COLUMNS = ("record", "hyp", "position", "value", "cycle")
INPUT_COLUMNS = ("i", "q", "cycle")


class TestbenchError(AssertionError):
    pass


def run_dir() -> pathlib.Path:
    return pathlib.Path(os.environ.get("BBA_RUN_DIR", "."))


class CaptureFile:
    """Reads the lines a check point file has gained since the last read."""

    def __init__(self, path: pathlib.Path, columns):
        self.path = path
        self.columns = columns
        self.offset = 0

    def read_new(self) -> np.ndarray:
        if not self.path.exists():
            raise TestbenchError(f"check point file {self.path} is missing")
        with open(self.path, "rb") as handle:
            handle.seek(self.offset)
            text = handle.read()
        cut = text.rfind(b"\n") + 1
        self.offset += cut
        rows = [line.split() for line in text[:cut].decode().splitlines() if line.strip()]
        if not rows:
            return np.zeros((0, len(self.columns)), dtype=np.int64)
        return np.array(rows, dtype=np.int64)


class BbaEnv:
    """APB master, sample player, result sink and check point readers."""

    def __init__(self, dut, log=None):
        self.dut = dut
        self.log = log or dut._log
        self.clk = dut.clk
        self.power = CaptureFile(run_dir() / "power_check.txt", POWER_COLUMNS)
        self.final = CaptureFile(run_dir() / "final_check.txt", FINAL_COLUMNS)
        self.inputs = CaptureFile(run_dir() / "input_samples.txt", INPUT_COLUMNS)
        self.flush_count = 0
        self.max_replica_waits = 0
        self.beats_read = 0
        self.sample_base = 0
        self.player_loaded = 0

    # =========================================================================
    # Reset
    # =========================================================================
    async def reset(self, cycles: int = 8):
        """Hold rst_ni low, release it and wait until the internal reset ends."""
        self.dut.player_enable.value = 0
        await FallingEdge(self.clk)
        self.dut.rst_n.value = 0
        await ClockCycles(self.clk, cycles)
        await FallingEdge(self.clk)
        self.dut.rst_n.value = 1
        await ClockCycles(self.clk, 3)
        self.sample_base = int(self.dut.samples_sent.value)
        self.beats_read = int(self.dut.sink_count.value)

    async def cycles(self, count: int):
        await ClockCycles(self.clk, count)

    def cycle(self) -> int:
        return int(self.dut.cycle.value)

    # =========================================================================
    # APB master
    # =========================================================================
    async def _transfer(self, address: int, write: bool, data: int = 0, strobe: int = 0xF,
                        timeout: int = 200):
        dut = self.dut
        await RisingEdge(self.clk)
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = address
        dut.pwdata.value = data & 0xFFFFFFFF
        dut.pstrb.value = strobe if write else 0
        await RisingEdge(self.clk)
        dut.penable.value = 1
        for waits in range(timeout):
            await FallingEdge(self.clk)
            if int(dut.pready.value):
                read_data = int(dut.prdata.value)
                error = int(dut.pslverr.value)
                await RisingEdge(self.clk)
                dut.psel.value = 0
                dut.penable.value = 0
                dut.pwrite.value = 0
                self._check_waits(address, waits)
                return read_data, bool(error)
            await RisingEdge(self.clk)
        raise TestbenchError(f"APB transfer to 0x{address:03x} got no PREADY in {timeout} cycles")

    def _check_waits(self, address: int, waits: int):
        """Registers answer with no wait state, the replica window within 64 cycles."""
        self.max_replica_waits = max(self.max_replica_waits, waits) if address >= \
            regs.REPLICA_BASE else self.max_replica_waits
        if address >= regs.REPLICA_BASE and waits > 64:
            raise TestbenchError(f"replica access to 0x{address:03x} took {waits} wait states")
        if address < regs.REPLICA_BASE and waits:
            raise TestbenchError(f"register access to 0x{address:03x} took {waits} wait states")

    async def write(self, address: int, data: int, strobe: int = 0xF) -> bool:
        """Write a register, returning PSLVERR."""
        _, error = await self._transfer(address, True, data, strobe)
        return error

    async def read(self, address: int):
        """Read a register, returning (data, PSLVERR)."""
        return await self._transfer(address, False)

    async def write_ok(self, address: int, data: int, strobe: int = 0xF):
        if await self.write(address, data, strobe):
            raise TestbenchError(f"write of 0x{data:08x} to 0x{address:03x} refused")

    async def read_ok(self, address: int) -> int:
        data, error = await self.read(address)
        if error:
            raise TestbenchError(f"read of 0x{address:03x} refused")
        return data

    # =========================================================================
    # Code slots and jobs
    # =========================================================================
    async def load_slot(self, slot: int, slot_config):
        """Program a code slot from the model's SlotConfig."""
        words = regs.slot_words(slot_config)
        for word_index, word in enumerate(words["replica"]):
            await self.write_ok(regs.replica_address(slot, word_index), word)
        await self.write_ok(regs.slot_register(slot, regs.SLOT_LENGTH), words["length"])
        await self.write_ok(regs.slot_register(slot, regs.SLOT_SEC_CODE), words["sec_code"])
        await self.write_ok(regs.slot_register(slot, regs.SLOT_SEC_CFG), words["sec_cfg"])

    async def stage(self, job):
        for address, value in regs.job_words(job):
            await self.write_ok(address, value)

    async def submit(self, job) -> bool:
        """Stage and submit a job, returning PSLVERR of the submit write."""
        await self.stage(job)
        return await self.write(regs.JOB_SUBMIT, 1)

    async def submit_ok(self, job):
        if await self.submit(job):
            raise TestbenchError(f"submit of job {job} refused")

    async def sample_count(self) -> int:
        return await self.read_ok(regs.SAMPLE_COUNT)

    # =========================================================================
    # Sample player
    # =========================================================================
    def load_samples(self, i_values, q_values, gaps=None):
        """Load samples for the next play, with an optional cyclic gap pattern."""
        i_values = np.asarray(i_values, dtype=np.int64)
        q_values = np.asarray(q_values, dtype=np.int64)
        if len(i_values) != len(q_values) or len(i_values) > SAMPLE_DEPTH:
            raise TestbenchError("bad sample load")
        if np.any(i_values < -8) or np.any(i_values > 7) or np.any(q_values < -8) or np.any(
                q_values > 7):
            raise TestbenchError("sample out of the 4-bit range")
        if int(self.dut.player_enable.value):
            raise TestbenchError("player still enabled")
        packed = ((i_values & 0xF) << 4) | (q_values & 0xF)
        memory = self.dut.player_samples
        for index, value in enumerate(packed.tolist()):
            memory[index].value = value
        gaps = list(gaps or [])
        if len(gaps) > GAP_DEPTH or any(gap < 1 or gap > 255 for gap in gaps):
            raise TestbenchError("bad gap pattern")
        for index, gap in enumerate(gaps):
            self.dut.player_gaps[index].value = gap
        self.dut.player_gap_length.value = len(gaps)
        self.dut.player_count.value = len(packed)
        self.dut.player_restart.value = int(self.dut.player_restart.value) + 1
        self.player_loaded = len(packed)

    async def play(self):
        """Start the loaded samples; returns the index of the first one."""
        await RisingEdge(self.clk)
        await RisingEdge(self.clk)
        self.sample_base = int(self.dut.samples_sent.value)
        self.dut.player_enable.value = 1
        return self.sample_base

    async def wait_played(self, timeout: int = None):
        timeout = timeout or 30 * 24 * max(self.player_loaded, 1) + 1000
        waited = 0
        while int(self.dut.player_position.value) < self.player_loaded:
            await ClockCycles(self.clk, 256)
            waited += 256
            if waited > timeout:
                raise TestbenchError("sample player did not finish")
        await ClockCycles(self.clk, 30)
        self.dut.player_enable.value = 0

    def sample_accept_cycle(self, player_index: int) -> int:
        """Cycle count at the edge that took loaded sample player_index.

        The player stores the count of the edge that raised the sample, and the
        DUT takes it on the next edge, the convention of the sink's cycles.
        """
        return int(self.dut.player_cycles[player_index].value) + 1

    # =========================================================================
    # Result stream sink
    # =========================================================================
    def set_ready_pattern(self, pattern=None):
        pattern = list(pattern or [])
        if len(pattern) > READY_DEPTH:
            raise TestbenchError("ready pattern too long")
        for index, bit in enumerate(pattern):
            self.dut.sink_ready_pattern[index].value = int(bool(bit))
        self.dut.sink_ready_length.value = len(pattern)

    def beats_taken(self) -> int:
        return int(self.dut.sink_count.value)

    async def wait_beats(self, count: int, timeout: int):
        """Wait until count more beats than already read have been taken."""
        target = self.beats_read + count
        waited = 0
        while self.beats_taken() < target:
            await ClockCycles(self.clk, 64)
            waited += 64
            if waited > timeout:
                raise TestbenchError(
                    f"{self.beats_taken() - self.beats_read} of {count} beats in {timeout} cycles")

    def read_reports(self):
        """Reports taken since the last call, each a dict of beats and cycles."""
        taken = self.beats_taken()
        if taken - self.beats_read > BEAT_DEPTH:
            raise TestbenchError("sink memory overran")
        reports = []
        current = {"beats": [], "cycles": []}
        index = self.beats_read
        last_complete = self.beats_read
        while index < taken:
            slot = index % BEAT_DEPTH
            current["beats"].append(int(self.dut.sink_data[slot].value))
            current["cycles"].append(int(self.dut.sink_cycle[slot].value))
            index += 1
            if int(self.dut.sink_last[slot].value):
                reports.append(current)
                current = {"beats": [], "cycles": []}
                last_complete = index
        self.beats_read = last_complete
        return reports

    async def wait_reports(self, count: int, timeout: int, beats: int = 10):
        await self.wait_beats(count * beats, timeout)
        reports = self.read_reports()
        if len(reports) < count:
            raise TestbenchError(f"{len(reports)} of {count} reports framed")
        return reports

    # =========================================================================
    # Check points
    # =========================================================================
    async def flush_checks(self):
        self.flush_count += 1
        self.dut.capture_flush.value = self.flush_count
        await RisingEdge(self.clk)
        await RisingEdge(self.clk)

    async def power_entries(self) -> np.ndarray:
        await self.flush_checks()
        return self.power.read_new()

    async def final_entries(self) -> np.ndarray:
        await self.flush_checks()
        return self.final.read_new()

    async def input_entries(self) -> np.ndarray:
        await self.flush_checks()
        return self.inputs.read_new()

    async def drop_checks(self):
        """Forget the check point and input lines written so far."""
        await self.flush_checks()
        self.power.read_new()
        self.final.read_new()
        self.inputs.read_new()
