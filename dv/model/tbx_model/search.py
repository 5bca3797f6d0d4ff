# Seed search sequencer
from .excite import Plan
from .sweep import COMMAND_LEAD

SEARCH_REGISTERS = {"SEARCH_COUNT": 0x360, "SEARCH_BASE": 0x364, "SEARCH_CONTROL": 0x368, "SEARCH_STATUS": 0x36C,
                    "SEARCH_BEST_SEED": 0x370, "SEARCH_BEST_PEAK": 0x374, "SEARCH_BEST_SATS": 0x378}
SEARCH_READ_ONLY = ("SEARCH_STATUS", "SEARCH_BEST_SEED", "SEARCH_BEST_PEAK", "SEARCH_BEST_SATS")
SEARCH_MAX = 16
SEED_LIMIT = 1 << 32
NEVER = 1 << 62
# A candidate is armed once this many window starts have been counted after the landing before it
CANDIDATE_STARTS = 1
REPORT_LEAD = 23


def report_cycle(pps, boundary):
    """Report cycle of the window that ends at generator index boundary, the second cycle of channel sample
    boundary + 23."""
    return pps.cycle_of(boundary + REPORT_LEAD) + 1


class SearchRun:
    """One accepted GO and what became of it."""

    def __init__(self, number, go, count, base, assumed):
        self.number = number
        self.go = go
        self.count = count
        self.base = base
        self.assumed = assumed
        self.candidates = [{"landing": None, "measured": None, "start": None, "time": None, "report": None}
                           for _ in range(count)]
        self.ended = None
        self.until = None
        self.last_report = None
        self.committed = None
        self.best_landing = None

    def plan(self, candidate):
        return Plan(True, (self.base + candidate) % SEED_LIMIT)

    @property
    def outcome(self):
        if self.until is None:
            return "running"
        return "ended" if self.ended is not None else "done"

    def running(self, cycle):
        return self.go < cycle and (self.until is None or cycle < self.until)


class Search:
    def __init__(self, control, choices=None):
        """choices gives the best candidate that each search (by GO order) is taken to commit at its last
        report. A search not listed keeps its last candidate."""
        self.control = control
        self.choices = dict(choices or {})

        # Reset register state
        self.count = 1
        self.base = 1

        # Reset sequencer state
        self.runs = []
        self.current = None
        self.changes = []

    def running(self, cycle):
        return any(run.running(cycle) for run in self.runs)

    # Decode register accesses
    def write(self, access, name, data, done, m):
        control = self.control
        if name == "SEARCH_COUNT":
            if data < 1 or data > SEARCH_MAX:
                control._reject(access, "VALUE_REJECTED")
            else:
                self.count = data
        elif name == "SEARCH_BASE":
            self.base = data
        elif name == "SEARCH_CONTROL":
            go, stop = data & 1, (data >> 1) & 1
            if go and stop:
                control._reject(access, "VALUE_REJECTED")
            elif go and (self.base == 0 or self.base > SEED_LIMIT - self.count):
                control._reject(access, "VALUE_REJECTED")
            elif go:
                if self.running(done) or control.pending is not None or control.sweep.running \
                        or control.track_mode or control.track_on or control.state != 1:
                    control._reject(access, "SWEEP_REJECTED")
                else:
                    self.go(done, m)
            elif stop:
                self.end(done, m)

    def read(self, name, access):
        if name == "SEARCH_COUNT":
            return self.count
        if name == "SEARCH_BASE":
            return self.base
        if name == "SEARCH_CONTROL":
            return 0
        access.deferred = name
        return 0

    # Start the search with candidate 0 as a commit with PLAN alone
    def go(self, done, m):
        control = self.control
        number = len(self.runs)
        run = SearchRun(number, done, self.count, self.base, self.choices.get(number, self.count - 1))
        self.runs.append(run)
        self.current = run
        control.n_pending = control.n_active
        control.status_changes.append(m)
        self.changes.append(m)
        pending = control.plan_pending(run.plan(0), max(done + 1, control.tones))
        pending.update({"search": run, "candidate": 0, "landed_at": None, "counted": 0})
        control.pending = pending

    def end(self, cycle, m):
        """STOP, an accepted engine stop or restart, or a counter load. A candidate or best whose pass has
        started still lands. One held for its slot is armed in this cycle, one whose pass runs on when it
        completes."""
        run = self.current
        if run is None or run.ended is not None:
            return
        run.ended = cycle
        self.changes.append(m)
        pending = self.control.pending
        if pending is not None and pending.get("search") is run:
            if pending["decision"] == NEVER:
                armed = max(pending["complete"], cycle)
                pending["decision"] = self.control.pps.index_of(armed) + COMMAND_LEAD
                self.control.status_changes.append(armed // 2)
            return
        self._finish(run, cycle + 1)

    def _finish(self, run, cycle):
        run.until = cycle
        self.current = None
        self.changes.append(self.control.pps.index_of(cycle))

    # Follow landings and count window starts, called at every window start after any landing
    def on_start(self, g, landed):
        run = self.current
        if run is None:
            return
        control = self.control
        pps = control.pps
        if landed is not None and landed.get("search") is run:
            candidate = landed["candidate"]
            if candidate is None:
                run.best_landing = g
                self._finish(run, pps.cycle_of(g))
                return
            run.candidates[candidate]["landing"] = g
            if run.ended is not None:
                self._finish(run, pps.cycle_of(g))
                return
            if candidate + 1 < run.count:
                pending = control.plan_pending(run.plan(candidate + 1), pps.cycle_of(g), armed=False)
                pending.update({"search": run, "candidate": candidate + 1, "landed_at": g, "counted": 0})
                control.pending = pending
            return

        # Take the first start after a landing as the candidate's measured window
        for number, entry in enumerate(run.candidates):
            if entry["landing"] is not None and entry["measured"] is None and g > entry["landing"]:
                entry["measured"] = len(control.windows)
                entry["start"] = g
                entry["time"] = (8 * (g + pps.offset_at(g))) & 0xFFFFFFFF
                entry["report"] = report_cycle(pps, g + control.n_active)
                if number == run.count - 1 and run.ended is None:
                    run.last_report = entry["report"]

        # Arm a waiting candidate at the start counted after its landing
        pending = control.pending
        if pending is None or pending.get("search") is not run or pending["landed_at"] is None:
            return
        if g <= pending["landed_at"] or pending["decision"] != NEVER:
            return
        pending["counted"] += 1
        if pending["counted"] == CANDIDATE_STARTS:
            armed = max(pending["complete"], pps.cycle_of(g))
            pending["decision"] = pps.index_of(armed) + COMMAND_LEAD
            control.status_changes.append(armed // 2)

    # Decide the best in the last report cycle
    def tick(self, cycle):
        """Called after the cycle's accesses, so a STOP that completes in the report cycle stops the ranking. The
        best's pass starts as a commit with PLAN alone completed in the next cycle, which the pending change made
        here shows from that cycle on, and an ending request from then on no longer undoes it."""
        run = self.current
        if run is None or run.ended is not None or run.last_report != cycle:
            return
        best = run.assumed
        run.committed = best
        if best == run.count - 1:
            self._finish(run, cycle + 1)
            return
        control = self.control
        pending = control.plan_pending(run.plan(best), max(cycle + 2, control.tones))
        pending.update({"search": run, "candidate": None, "landed_at": None, "counted": 0})
        control.pending = pending
