# Sweep sequencer
NEVER = 1 << 62
STAGE_LATENCY = 40
COMMAND_LEAD = 4
RUNNING = 1
HOLD = 0

SWEEP_REGISTERS = {"SWEEP_STEP": 0x0C0, "SWEEP_K": 0x0C4, "SWEEP_COUNT": 0x0C8, "SWEEP_END": 0x0CC,
                   "SWEEP_CONTROL": 0x0D0, "SWEEP_STATUS": 0x0D4}


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


class Sweep:
    def __init__(self, control):
        self.control = control

        # Reset register state
        self.step = 0
        self.k = 1
        self.count = 1
        self.end = HOLD

        # Reset sequencer state
        self.running = False
        self.late = False
        self.index = 0
        self.program = None
        self.changes = []
        self.steps = []

    # Decode register accesses
    def write(self, access, name, data, done, m):
        control = self.control
        if name == "SWEEP_STEP":
            self.step = data & 0xFFFF
        elif name in ("SWEEP_K", "SWEEP_COUNT"):
            if data < 1 or data > 0xFFFF:
                control._reject(access, "VALUE_REJECTED")
            elif name == "SWEEP_K":
                self.k = data
            else:
                self.count = data
        elif name == "SWEEP_END":
            self.end = data & 1
        elif name == "SWEEP_CONTROL":
            go, stop = data & 1, (data >> 1) & 1
            if go and stop:
                control._reject(access, "VALUE_REJECTED")
            elif go:
                if self.running or control.search.running(done) or control.pending is not None \
                        or control.state != RUNNING or control.track_mode or control.track_on:
                    control._reject(access, "SWEEP_REJECTED")
                else:
                    self.go(done, m)
            elif stop:
                self.stop(done, m)

    def read(self, name, access, m):
        if name == "SWEEP_STEP":
            return self.step
        if name == "SWEEP_K":
            return self.k
        if name == "SWEEP_COUNT":
            return self.count
        if name == "SWEEP_END":
            return self.end
        if name == "SWEEP_CONTROL":
            return 0
        if self.control._near(self.changes, m):
            access.mask = 0
            access.reason = "sweep status changes nearby"
        return self.status()

    def status(self):
        return (self.index & 0xFFFF) | (int(self.running) << 16) | (int(self.late) << 17)

    # Start and stop the sweep
    def go(self, done, m):
        control = self.control
        self.program = (signed16(self.step), self.k, self.count, self.end)
        self.running = True
        self.late = False
        control.n_pending = control.n_active
        self.changes.append(m)
        control.status_changes.append(m)
        stage_start = max(done + 1, control.tones)
        self._stage(1, stage_start, landed_at=None)

    def stop(self, done, m):
        """End the sweep at once. A step not yet armed by cycle done is abandoned."""
        if not self.running:
            return
        control = self.control
        self.running = False
        self.changes.append(m)
        control.status_changes.append(m)
        pending = control.pending
        if pending is not None and "sweep" in pending:
            armed = pending["armed_cycle"]
            if armed is None or armed > done:
                pending["outcome"] = "abandoned"
                control.pending = None
                control.stage_busy_until = min(control.stage_busy_until, done - 1)

    # Stage a step from the active bank
    def _stage(self, number, stage_start, landed_at):
        control = self.control
        step, k, count, end = self.program
        returning = number > count
        offset = 0 if returning else number * step
        modulus = control.n_active
        params = control.stage(control.active_bank, offset, modulus, control.plan_active)
        complete = stage_start + control.tones + STAGE_LATENCY
        pending = {"swap": False, "new_n": False, "modulus": modulus, "params": params, "plan": control.plan_active,
                   "commit": stage_start - 1,
                   "stage_start": stage_start, "complete": complete, "decision": NEVER,
                   "sweep": 0 if returning else number, "number": number, "landed_at": landed_at, "counted": 0,
                   "armed_cycle": None, "outcome": "pending"}
        if landed_at is None or k == 1:
            self._arm(pending, complete)
        control.pending = pending
        control.stage_busy_until = complete
        control.status_changes.append(complete // 2)
        self.steps.append(pending)

    def _arm(self, pending, cycle):
        pending["armed_cycle"] = cycle
        pending["decision"] = cycle // 2 + COMMAND_LEAD
        self.control.status_changes.append(cycle // 2)

    # Count window starts and follow landings
    def on_start(self, g, landed):
        """Called at every window start g, after a landing at g (landed is the change that landed, or None)."""
        control = self.control
        if landed is not None:
            self.changes.append(g)
            if "sweep" not in landed:
                self.index = 0
                return
            landed["outcome"] = "landed"
            landed["landing"] = g
            k = self.program[1]
            if landed["landed_at"] is not None and landed["counted"] + 1 > k:
                self.late = True
                landed["late"] = True
            self.index = landed["sweep"]
            if not self.running:
                return
            step, k, count, end = self.program
            number = landed["number"]
            if number > count or (number == count and end == HOLD):
                self.running = False
                return
            self._stage(number + 1, 2 * g, landed_at=g)
            return

        pending = control.pending
        if pending is None or "sweep" not in pending or pending["landed_at"] is None or g <= pending["landed_at"]:
            return
        pending["counted"] += 1
        if pending["armed_cycle"] is None and pending["counted"] == self.program[1] - 1:
            self._arm(pending, max(pending["complete"], 2 * g))
