# =============================================================================
# bba_scoreboard.py : comparisons against the fixed-point and float models
# =============================================================================

import numpy as np

from model import bba_float_model, bba_model

# Check point columns
P_RECORD, P_HYP, P_POINT, P_EXPONENT, P_CONTRIB, P_DWELL, P_L32 = range(7)
P_FRAME_FIRST, P_FRAME_LAST, P_SEGMENT_FIRST, P_SEGMENT_LAST, P_CYCLE = range(7, 12)
F_RECORD, F_HYP, F_POSITION, F_VALUE, F_CYCLE = range(5)

REPORT_BOUND_CYCLES = 14000
PEAK_TOLERANCE_DB = 0.3


def split_by_record(entries: np.ndarray, column: int = P_RECORD) -> list:
    """Rows of each record, records in order of first appearance."""
    if not len(entries):
        return []
    records = entries[:, column]
    _, first = np.unique(records, return_index=True)
    order = records[np.sort(first)]
    return [(int(record), entries[records == record]) for record in order]


class Scoreboard:
    """Collects every mismatch of a test and fails it once at the end."""

    def __init__(self, log, limit: int = 8):
        self.log = log
        self.limit = limit
        self.errors = []
        self.checks = 0

    def expect(self, condition: bool, message: str) -> bool:
        self.checks += 1
        if not condition:
            self.errors.append(message)
            self.log.error(message)
        return bool(condition)

    def finish(self):
        if not self.checks:
            raise AssertionError("the test made no check")
        if self.errors:
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")

    # =========================================================================
    # Check points
    # =========================================================================
    def _compare_columns(self, name: str, seen: np.ndarray, expected: np.ndarray, labels):
        count = min(len(seen), len(expected))
        self.expect(len(seen) == len(expected),
                    f"{name}: {len(seen)} entries seen, {len(expected)} expected")
        if count == 0:
            return
        bad = np.nonzero(np.any(seen[:count] != expected[:count], axis=1))[0]
        self.expect(len(bad) == 0, f"{name}: {len(bad)} of {count} entries differ")
        for row in bad[:self.limit]:
            pairs = ", ".join(f"{label} {int(s)}/{int(e)}" for label, s, e in zip(
                labels, seen[row], expected[row]))
            self.log.error(f"{name} entry {row} (seen/expected): {pairs}")

    def check_power(self, entries: np.ndarray, result: "bba_model.JobResult"):
        """Every contribution in order: hypothesis, position, exponent and value."""
        k, hyps, l = result.contributions.shape
        expected = np.array(list(result.power_cells()), dtype=np.int64)
        records = np.unique(entries[:, P_RECORD]) if len(entries) else []
        self.expect(len(records) <= 1, f"power_check: several records in one job: {list(records)}")
        seen = entries[:, [P_HYP, P_POINT, P_EXPONENT, P_CONTRIB]]
        self._compare_columns("power_check", seen, expected[:, 1:],
                              ("hyp", "point", "exponent", "contrib"))
        if len(entries) == len(expected) and len(entries):
            self.expect(np.all(entries[:, P_L32] == int(l == 32)), "power_check: tag.l32 wrong")
            self._check_markers(entries, expected, result)

    def _check_markers(self, entries, expected, result):
        # Only point, hyp, exponent and record are defined by the interface;
        # the other tag fields are logged so that a difference can be judged.
        l = result.job.l
        segment = expected[:, 0]
        notes = []
        if np.any(entries[:, P_FRAME_FIRST] != (expected[:, 2] == 0)):
            notes.append("frame_first is not set exactly on position 0")
        if np.any(entries[:, P_FRAME_LAST] != (expected[:, 2] == l - 1)):
            notes.append("frame_last is not set exactly on position L - 1")
        final = segment == result.job.k - 1
        if np.any(entries[final, P_DWELL] != result.dwell_scale):
            notes.append("dwell_scale of the final segment differs from D")
        for note in notes:
            self.log.warning(f"power_check tag: {note}")

    def check_final(self, entries: np.ndarray, result: "bba_model.JobResult"):
        """Every final value, once per cell, in any order."""
        l = result.job.l
        expected = result.final
        self.expect(len(entries) == bba_model.HYP_COUNT * l,
                    f"final_check: {len(entries)} values seen, {bba_model.HYP_COUNT * l} expected")
        if not len(entries):
            return
        records = np.unique(entries[:, F_RECORD])
        self.expect(len(records) == 1, f"final_check: records {list(records)} in one job")
        hyp = entries[:, F_HYP]
        position = entries[:, F_POSITION]
        inside = (hyp < bba_model.HYP_COUNT) & (position < l)
        self.expect(bool(np.all(inside)), "final_check: cell outside the map")
        hyp, position, value = hyp[inside], position[inside], entries[inside, F_VALUE]
        counts = np.zeros((bba_model.HYP_COUNT, l), dtype=np.int64)
        np.add.at(counts, (hyp, position), 1)
        self.expect(bool(np.all(counts == 1)),
                    f"final_check: {int(np.sum(counts != 1))} cells not seen exactly once")
        wrong = np.nonzero(value != expected[hyp, position])[0]
        self.expect(len(wrong) == 0, f"final_check: {len(wrong)} values differ")
        for row in wrong[:self.limit]:
            self.log.error(f"final_check hyp {hyp[row]} position {position[row]}: "
                           f"seen {value[row]}, expected {expected[hyp[row], position[row]]}")

    # =========================================================================
    # Reports
    # =========================================================================
    def check_report(self, beats, expected_beats, name: str = "report"):
        """Bit-exact report, with the differing fields named."""
        same = len(beats) == len(expected_beats) and all(
            int(a) == int(b) for a, b in zip(beats, expected_beats))
        if self.expect(same, f"{name}: beats differ from the model"):
            return
        self.log.error(f"{name} seen     {[f'{int(b):016x}' for b in beats]}")
        self.log.error(f"{name} expected {[f'{int(b):016x}' for b in expected_beats]}")
        try:
            seen = bba_model.parse_report(beats)
            expected = bba_model.parse_report(expected_beats)
        except ValueError as error:
            self.log.error(f"{name}: {error}")
            return
        for key in expected:
            if seen.get(key) != expected[key]:
                self.log.error(f"{name} field {key}: seen {seen.get(key)}, "
                               f"expected {expected[key]}")

    def check_peak_float(self, fields: dict, float_result, name: str = "peak"):
        """The reported peak against the float model's power.

        The fixed value must be within the tolerance of the float power of the
        same cell, and that cell within the tolerance of the float peak, so
        that two cells of nearly equal power (half-bin Doppler) may swap.
        """
        seen_power = float(bba_float_model.fixed_to_float_power(fields["peak_value"],
                                                                fields["dwell_scale"]))
        cell_power = float(float_result.power[fields["peak_hyp"], fields["peak_bin"]])
        error_db = 10.0 * np.log10(max(seen_power, 1e-30) / max(cell_power, 1e-30))
        cell_db = 10.0 * np.log10(max(cell_power, 1e-30) / float_result.peak_value)
        self.log.info(f"{name}: fixed {seen_power:.1f} at ({fields['peak_hyp']}, "
                      f"{fields['peak_bin']}), float there {cell_power:.1f} ({error_db:+.3f} dB), "
                      f"float peak {float_result.peak_value:.1f} at ({float_result.peak_hyp}, "
                      f"{float_result.peak_bin})")
        self.expect(abs(error_db) <= PEAK_TOLERANCE_DB,
                    f"{name}: {error_db:+.3f} dB from the float power of the same cell")
        self.expect(abs(cell_db) <= PEAK_TOLERANCE_DB,
                    f"{name}: reported cell is {cell_db:+.3f} dB below the float peak")
        return error_db

    def check_latency(self, latency: int, bound: int = REPORT_BOUND_CYCLES, name: str = "job"):
        self.log.info(f"{name}: report latency {latency} cycles")
        self.expect(0 < latency < bound, f"{name}: report latency {latency}, bound {bound}")
