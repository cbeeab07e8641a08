# =============================================================================
# bba_trk_env.py : access to the harness around bba_trk_top
# =============================================================================

from dataclasses import dataclass
from typing import Optional

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from common.bba_harness import RESET_SYNC_EDGES, HarnessTime

# Harness sizes, as in bba_trk_tb_top
PLAYER_DEPTH = 65536
READY_DEPTH = 256
APB_DEPTH = 64

# Player entries go to the harness through this file and beats come back
# through the beat file, named as in the harness
PLAYER_FILE_PLUSARG = "bba_input_file"
PLAYER_FILE_DEFAULT = "bba_trk_player.hex"
BEAT_FILE_SUFFIX = ".beats"


class TestbenchError(AssertionError):
    pass


@dataclass
class Access:
    """One APB transfer, as requested and as completed."""

    address: int
    write: bool
    data: int = 0
    strobe: int = 0xF
    setup_cycle: int = 0
    read_data: int = 0
    error: bool = False
    done_cycle: int = 0
    waits: int = 0
    count: int = 0
    expect_error: Optional[bool] = None
    model: bool = True
    check: Optional[str] = None


@dataclass
class Beat:
    data: int
    last: bool
    cycle: int


class TrkEnv(HarnessTime):
    """Reset, sample player, APB master and record sink of the harness."""

    def __init__(self, dut):
        self.dut = dut
        self.log = dut._log
        self.clk = dut.clk
        # A test may follow another in the same run, so start from the harness state
        self.apb_loaded = int(dut.apb_count.value)
        self.player_loaded = int(dut.player_position.value)
        dut.player_count.value = self.player_loaded
        self.player_file = cocotb.plusargs.get(PLAYER_FILE_PLUSARG, PLAYER_FILE_DEFAULT)
        self.load_serial = int(dut.player_load_serial.value)
        self.load_lines = []
        self.beats_read = int(dut.sink_count.value)
        self.beat_file = self.player_file + BEAT_FILE_SUFFIX
        self.beat_offset = None
        self.pending_samples = []
        self.set_ready_pattern(None)

    # =========================================================================
    # Reset
    # =========================================================================
    def program_reset(self, assert_cycle: int, release_cycle: int) -> int:
        """Reset from assert_cycle; returns the first cycle out of reset."""
        if release_cycle <= assert_cycle:
            raise TestbenchError("reset released before it asserts")
        self.set_reset_cycles(assert_cycle, release_cycle)
        return release_cycle + RESET_SYNC_EDGES

    def in_reset(self) -> bool:
        """The harness's view of the internal reset, unknown only at time 0."""
        value = self.dut.in_reset.value
        return not value.is_resolvable or bool(int(value))

    def program_release(self, release_cycle: int) -> int:
        self.set_reset_cycles(None, release_cycle)
        return release_cycle + RESET_SYNC_EDGES

    # =========================================================================
    # Sample player
    # =========================================================================
    def queue_samples(self, cycles, i_values, q_values):
        """Queue samples for the player, each on the port in its own cycle."""
        self.pending_samples.extend(
            f"{int(cycle):x}{int(i) & 0xF:x}{int(q) & 0xF:x}"
            for cycle, i, q in zip(cycles, i_values, q_values))
        self.refill()

    def refill(self):
        """Move queued samples into the player ring while it has room."""
        position = int(self.dut.player_position.value)
        room = PLAYER_DEPTH - (self.player_loaded - position)
        count = min(room, len(self.pending_samples))
        if count <= 0:
            return

        # Entries of a file the harness has not read yet go into this one too
        if int(self.dut.player_load_done.value) == self.load_serial:
            self.load_lines = []
        first = self.player_loaded % PLAYER_DEPTH
        head = min(count, PLAYER_DEPTH - first)
        self.load_lines.append(f"@{first:x}")
        self.load_lines.extend(self.pending_samples[:head])
        if head < count:
            self.load_lines.append("@0")
            self.load_lines.extend(self.pending_samples[head:count])
        with open(self.player_file, "w") as handle:
            handle.write("\n".join(self.load_lines) + "\n")
        self.load_serial += 1
        self.dut.player_load_serial.value = self.load_serial

        del self.pending_samples[:count]
        self.player_loaded += count
        self.dut.player_count.value = self.player_loaded

    def samples_queued(self) -> int:
        return len(self.pending_samples) + self.player_loaded - int(self.dut.player_position.value)

    def late_samples(self) -> int:
        return int(self.dut.player_late.value)

    # =========================================================================
    # APB master
    # =========================================================================
    async def transfer(self, accesses, timeout: int = 4000):
        """Run accesses back to back, each not before its setup cycle."""
        if len(accesses) > APB_DEPTH:
            raise TestbenchError("too many accesses in one burst")
        dut = self.dut
        for offset, access in enumerate(accesses):
            slot = (self.apb_loaded + offset) % APB_DEPTH
            dut.apb_addr[slot].value = access.address
            dut.apb_wdata[slot].value = access.data & 0xFFFFFFFF
            dut.apb_strb[slot].value = access.strobe & 0xF
            dut.apb_write[slot].value = int(access.write)
            dut.apb_setup_cycle[slot].value = access.setup_cycle
        first = self.apb_loaded
        self.apb_loaded += len(accesses)
        dut.apb_count.value = self.apb_loaded
        now = self.cycle()
        latest = max([access.setup_cycle for access in accesses] + [now])
        deadline = latest + timeout

        # Nothing completes before the last setup cycle, so skip to it
        if latest > now + 2:
            await self.wait_until(latest)
        while int(dut.apb_done.value) < self.apb_loaded:
            if self.cycle() > deadline:
                raise TestbenchError(f"APB transfer to 0x{accesses[0].address:04x} did not "
                                     f"complete in {timeout} cycles")
            await RisingEdge(self.clk)
        for offset, access in enumerate(accesses):
            slot = (first + offset) % APB_DEPTH
            access.read_data = int(dut.apb_rdata[slot].value)
            access.error = bool(int(dut.apb_error[slot].value))
            access.done_cycle = int(dut.apb_done_cycle[slot].value)
            access.waits = int(dut.apb_waits[slot].value)
        await FallingEdge(self.clk)
        return accesses

    # =========================================================================
    # Record sink
    # =========================================================================
    def set_ready_pattern(self, pattern=None):
        pattern = list(pattern or [])
        if len(pattern) > READY_DEPTH:
            raise TestbenchError("ready pattern too long")
        for index, bit in enumerate(pattern):
            self.dut.sink_ready_pattern[index].value = int(bool(bit))
        self.dut.sink_ready_length.value = len(pattern)

    def read_beats(self):
        """Beats taken since the last call."""
        taken = int(self.dut.sink_count.value)
        if taken == self.beats_read:
            return []
        beats = []
        with open(self.beat_file) as handle:
            # A test that follows another in the same run skips the beats before it
            if self.beat_offset is None:
                for _ in range(self.beats_read):
                    handle.readline()
            else:
                handle.seek(self.beat_offset)
            for _ in range(taken - self.beats_read):
                line = handle.readline()
                if not line.endswith("\n"):
                    raise TestbenchError(f"beat file holds fewer than the {taken} beats taken")
                data, last, cycle = line.split()
                beats.append(Beat(int(data, 16), bool(int(last)), int(cycle)))
            self.beat_offset = handle.tell()
        self.beats_read = taken
        return beats
