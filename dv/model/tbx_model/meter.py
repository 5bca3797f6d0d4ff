# Crest meter reports, their registers and the search ranking
from dataclasses import dataclass

from . import crest
from .search import report_cycle

COUNTER_MAX = 0xFFFFFFFF
OVER = 1


@dataclass
class Report:
    window: object
    cycle: int
    time: int
    result: crest.CrestReport


def reports(control, yr_re, yr_im, clipped):
    """Every reported window in report order, each with its report cycle. A window is reported when it finishes
    at its boundary, unless a counter load falls after its start and before its report cycle. A window that a
    load discards at the demodulators can still have been reported."""
    pps = control.pps
    found = []
    for window in control.windows:
        if not window.boundary:
            continue
        start, length = window.start, window.length
        if 8 * (start + length) > len(yr_re) or start + length > len(clipped):
            continue
        cycle = report_cycle(pps, start + length)
        first = pps.cycle_of(start)
        if any(first < load["cycle"] < cycle for load in pps.loads):
            continue
        time = (8 * (start + window.offset)) & 0xFFFFFFFF
        found.append(Report(window, cycle, time, crest.measure_window(yr_re, yr_im, clipped, start, length)))
    return found


# Rank the measured candidates of each search
def rank(runs, found):
    """For every search, the ranked candidates as (candidate, report) in report order, and the best that it
    commits at its last report, where it gets there."""
    by_time = {}
    for report in found:
        by_time.setdefault(report.time, []).append(report)
    outcomes = []
    for run in runs:
        ranked = []
        for number, entry in enumerate(run.candidates):
            if entry["time"] is None:
                continue
            matches = [report for report in by_time.get(entry["time"], ()) if report.cycle == entry["report"]]
            if not matches or (run.ended is not None and matches[0].cycle >= run.ended):
                continue
            ranked.append((number, matches[0]))
        best = None
        for number, report in ranked:
            if best is None or crest.strictly_better(report.result, best[1].result):
                best = (number, report)
        reached = run.last_report is not None and len(ranked) == run.count
        outcomes.append({"run": run, "ranked": ranked, "best": best[0] if best and reached else None,
                         "last": ranked[-1][1].cycle if reached else None})
    return outcomes


class CrestRegisters:
    """Meter and search registers as a read completing in a given cycle sees them. The registers take a report
    at the end of its report cycle, together with any write that completes in that cycle."""

    def __init__(self, found, writes, outcomes):
        self.found = sorted(found, key=lambda report: report.cycle)
        self.writes = writes
        self.outcomes = outcomes

    def _last_write(self, names, cycle, test=lambda data: True):
        last = None
        for done, name, data in self.writes:
            if name in names and done < cycle and test(data):
                last = done
        return last

    def _limit(self, cycle):
        """Peak limit that a report in cycle compares with, the last limit written before that cycle."""
        limit = 32767
        for done, name, data in self.writes:
            if name == "CREST_LIMIT" and done < cycle:
                limit = data & 0xFFFFF
        return limit

    def _since(self, names, cycle, test=lambda data: True):
        cleared = self._last_write(names, cycle, test)
        return [report for report in self.found
                if report.cycle < cycle and (cleared is None or report.cycle >= cleared)]

    def read(self, name, cycle):
        seen = [report for report in self.found if report.cycle < cycle]
        last = seen[-1] if seen else None
        if name in ("CREST_TIME", "CREST_PEAK", "CREST_POWER_LO", "CREST_POWER_HI", "CREST_DAC_SATS",
                    "CREST_CSUM_SATS"):
            if last is None:
                return 0
            result = last.result
            return {"CREST_TIME": last.time, "CREST_PEAK": result.peak, "CREST_POWER_LO": result.power & 0xFFFFFFFF,
                    "CREST_POWER_HI": result.power >> 32, "CREST_DAC_SATS": result.dac_sats,
                    "CREST_CSUM_SATS": result.csum_sats}[name]
        if name == "CREST_WINDOWS":
            return min(len(self._since(("CREST_WINDOWS",), cycle)), COUNTER_MAX)
        if name == "CREST_OVERS":
            overs = [report for report in self._since(("CREST_OVERS",), cycle)
                     if report.result.peak > self._limit(report.cycle)]
            return min(len(overs), COUNTER_MAX)
        if name == "CREST_MAX_PEAK":
            return max((report.result.peak for report in self._since(("CREST_MAX_PEAK",), cycle)), default=0)
        if name == "CREST_STATUS":
            overs = [report for report in self._since(("CREST_STATUS",), cycle, lambda data: data & OVER)
                     if report.result.peak > self._limit(report.cycle)]
            return OVER if overs else 0
        return self._search(name, cycle)

    def _search(self, name, cycle):
        outcome = None
        for entry in self.outcomes:
            if entry["run"].go < cycle:
                outcome = entry
        if outcome is None:
            return 0
        run = outcome["run"]
        ranked = [(number, report) for number, report in outcome["ranked"] if report.cycle + 1 <= cycle]
        best = None
        for number, report in ranked:
            if best is None or crest.strictly_better(report.result, best[1].result):
                best = (number, report)
        if name == "SEARCH_STATUS":
            value = int(run.running(cycle))
            if run.until is not None and cycle >= run.until:
                value |= 4 if run.ended is not None else 2
            value |= len(ranked) << 8
            if best is not None:
                value |= best[0] << 16
            return value
        if best is None:
            return 0
        number, report = best
        if name == "SEARCH_BEST_SEED":
            return run.plan(number).seed
        if name == "SEARCH_BEST_PEAK":
            return report.result.peak
        return report.result.saturations
