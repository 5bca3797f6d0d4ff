# Registers and window sequencing
from dataclasses import dataclass, field

import numpy as np

from . import capture, monitor, track
from .excite import PLAN_RESET, SINE, Plan
from .period import joint_period
from .pps import PPS_PAGE, PPS_REGISTERS, Pps
from .search import SEARCH_READ_ONLY, SEARCH_REGISTERS, Search
from .sweep import SWEEP_REGISTERS, Sweep

IDLE, RUNNING, STOPPING = 0, 1, 2
COMMAND_LEAD = 4
FIRST_START = 64
N_RESET = 65520
ID_VALUE = 0x54424D58

REGISTERS = {
    "ID": 0x000, "CONFIG": 0x004, "CONTROL": 0x008, "STATUS": 0x00C, "ERROR": 0x010,
    "N_NEXT": 0x014, "N_ACTIVE": 0x018, "N_PENDING": 0x01C, "COMMIT": 0x020, "EPOCH": 0x024,
    "DELAY": 0x028, "HEADROOM": 0x02C, "FE_CONTROL": 0x030, "IQ_GAIN": 0x034, "IQ_PHASE": 0x038,
    "DC_RE": 0x03C, "DC_IM": 0x040, "COUNT_LO": 0x044, "COUNT_HI": 0x048,
    "CSUM_CLIPS": 0x080, "SYNTH_CLIPS": 0x084, "OVERRANGES": 0x088, "DROPS": 0x08C,
    "ABORTS": 0x090, "FRAMES": 0x094, "SATURATIONS": 0x098,
    "MON_CONTROL": 0x100, "MON_SETTINGS": 0x104, "GLITCHES": 0x108,
}
TRACK_REGISTERS = {
    "TRACK_MODE": 0x200, "TRACK_STATUS": 0x204, "TRACK_SCALE": 0x208, "TRACK_GAIN": 0x20C, "TRACK_BOUND": 0x210,
    "TRACK_OUTLIER": 0x214, "TRACK_STEP": 0x218, "TRACK_LANDINGS": 0x220, "TRACK_OUTLIERS": 0x224,
    "TRACK_REACQUIRES": 0x228, "TRACK_BOUND_HITS": 0x22C,
}
CAPTURE_REGISTERS = {
    "CAPTURE_MODE": 0x280, "CAPTURE_STATUS": 0x284, "CAPTURE_CONTROL": 0x288, "CAPTURE_TIMING": 0x28C,
    "CAPTURE_COINCIDENCE": 0x290, "CAPTURE_TRIGGERS": 0x2A0, "CAPTURE_EVENTS": 0x2A4, "CAPTURE_LOST": 0x2A8,
    "CAPTURE_VETOED": 0x2AC, "CAPTURE_ABORTED": 0x2B0, "CAPTURE_TRUNCATED": 0x2B4, "CAPTURE_COINCIDENT": 0x2B8,
    "CAPTURE_DROPS": 0x2BC,
}
CREST_REGISTERS = {
    "EXCITATION": 0x300, "EXCITATION_STATUS": 0x304, "PLAN_NEXT": 0x308, "PLAN_NEXT_SEED": 0x30C, "PLAN_ACTIVE": 0x310,
    "PLAN_ACTIVE_SEED": 0x314, "CREST_TIME": 0x320, "CREST_PEAK": 0x324, "CREST_POWER_LO": 0x328,
    "CREST_POWER_HI": 0x32C, "CREST_DAC_SATS": 0x330, "CREST_CSUM_SATS": 0x334, "CREST_WINDOWS": 0x338,
    "CREST_MAX_PEAK": 0x33C, "CREST_LIMIT": 0x340, "CREST_OVERS": 0x344, "CREST_STATUS": 0x348,
}
CREST_REGISTERS.update(SEARCH_REGISTERS)
REGISTERS.update(SWEEP_REGISTERS)
REGISTERS.update(PPS_REGISTERS)
REGISTERS.update(TRACK_REGISTERS)
REGISTERS.update(CAPTURE_REGISTERS)
REGISTERS.update(CREST_REGISTERS)
NAMES = {address: name for name, address in REGISTERS.items()}
CREST_RESULTS = ("CREST_TIME", "CREST_PEAK", "CREST_POWER_LO", "CREST_POWER_HI", "CREST_DAC_SATS", "CREST_CSUM_SATS")
READ_ONLY = {"ID", "CONFIG", "STATUS", "N_ACTIVE", "N_PENDING", "EPOCH", "DC_RE", "DC_IM", "COUNT_LO", "COUNT_HI",
             "SWEEP_STATUS", "TRACK_STATUS", "CAPTURE_STATUS", "EXCITATION_STATUS", "PLAN_ACTIVE",
             "PLAN_ACTIVE_SEED"} | set(CREST_RESULTS) | set(SEARCH_READ_ONLY)
TRACK_COUNTERS = ("TRACK_LANDINGS", "TRACK_OUTLIERS", "TRACK_REACQUIRES", "TRACK_BOUND_HITS")
CAPTURE_COUNTERS = ("CAPTURE_TRIGGERS", "CAPTURE_EVENTS", "CAPTURE_LOST", "CAPTURE_VETOED", "CAPTURE_ABORTED",
                    "CAPTURE_TRUNCATED", "CAPTURE_COINCIDENT", "CAPTURE_DROPS")
COUNTERS = ("CSUM_CLIPS", "SYNTH_CLIPS", "OVERRANGES", "DROPS", "ABORTS", "FRAMES", "SATURATIONS",
            "GLITCHES") + TRACK_COUNTERS + CAPTURE_COUNTERS
TABLE_BASE = 0x8000
TABLE_BANK_STRIDE = 0x2000
TRACK_PAGE = range(0x200, 0x280)
CAPTURE_PAGE = range(0x280, 0x300)
CAPTURE_REGION = range(capture.REGION_ADDRESS, capture.REGION_END)
CREST_PAGE = range(0x300, 0x380)
CREST_LIMIT_RESET = 32767
CREST_PEAK_MASK = 0xFFFFF
REGION_BASE = 0xC000
REGION_STRIDE = 16
TRACK_OFF, TRACK_RUN, TRACK_HOLD = 0, 1, 2
TRACK_COUNT_MODULUS = 16
# Cycles from a tracking request to the completion of its pass, beyond T
TRACK_PASS_LATENCY = 41
NEVER = 1 << 62

# Register fields of the tracking page, written and read back
TRACK_FIELDS = {"TRACK_SCALE": 0x1F, "TRACK_GAIN": 0xF, "TRACK_BOUND": 0x3FF, "TRACK_OUTLIER": 0xFFFFFF,
                "TRACK_STEP": 0xFFFF}
TRACK_RESETS = {"TRACK_SCALE": 0, "TRACK_GAIN": 2, "TRACK_BOUND": 8, "TRACK_OUTLIER": 0x00080400,
                "TRACK_STEP": 0x00002001}

# Register fields of the capture page, written and read back
CAPTURE_FIELDS = {"CAPTURE_MODE": 0x31, "CAPTURE_CONTROL": 0xFF03, "CAPTURE_TIMING": 0xFFFFFF,
                  "CAPTURE_COINCIDENCE": 0xFFF}
CAPTURE_RESETS = {"CAPTURE_MODE": 0, "CAPTURE_CONTROL": capture.CONTROL_RESET, "CAPTURE_TIMING": capture.TIMING_RESET,
                  "CAPTURE_COINCIDENCE": capture.COINCIDENCE_RESET}

ERROR_BITS = {"N_ILLEGAL": 0, "COMMIT_REJECTED": 1, "START_REJECTED": 2, "TABLE_REJECTED": 3,
              "DELAY_REJECTED": 4, "VALUE_REJECTED": 5, "ADDRESS": 6, "SWEEP_REJECTED": 7}

# Reads within this many channel samples of a state change are left unchecked
READ_GUARD = 4


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


@dataclass
class Access:
    cycle: int
    write: bool
    address: int
    data: int = 0
    source: dict = field(default_factory=dict)
    error: int = 0
    read_data: int = 0
    mask: int = 0xFFFFFFFF
    deferred: str = ""
    reason: str = ""
    region: tuple = None
    capture_region: tuple = None


@dataclass
class Window:
    start: int
    length: int
    delay: int
    epoch: int
    first: bool
    params: int
    end: int = -1
    kind: str = "open"
    sequence: int = -1
    sweep: int = 0
    offset: int = 0
    track: bool = False
    count: int = 0
    land: bool = False
    clear: bool = False
    discarded_at: int = -1
    capture: int = 0
    excite: int = SINE
    plan: Plan = PLAN_RESET
    boundary: bool = False

    def tag(self):
        return track.Tag(self.track, self.count, self.land, self.clear)


@dataclass
class ToneParams:
    word: np.ndarray
    offset: np.ndarray
    shift: np.ndarray
    enable: np.ndarray
    modulus: int


class Control:
    def __init__(self, tones, indices, accesses, pulses=(), requests=(), search_choices=None):
        self.tones = tones
        self.indices = indices
        self.accesses = sorted(accesses, key=lambda access: access.cycle)
        self.requests = sorted(requests, key=lambda request: request["cycle"])
        self.period = joint_period()

        # Reset register state
        self.state = IDLE
        self.n_next = N_RESET
        self.n_active = N_RESET
        self.n_pending = N_RESET
        self.delay = 44
        self.headroom = 4
        self.fe_control = 0
        self.iq_gain = 16384
        self.iq_phase = 0
        self.error = 0
        self.epoch = 0
        self.active_bank = 0
        self.table = np.zeros((2, tones, 4), dtype=np.int64)
        self.word0_hold = 0

        # Reset sequencing state
        self.started_once = False
        self.scheduled_start = None
        self.restart_at = None
        self.stop_at = None
        self.idle_at = None
        self.last_start = None
        self.current = None
        self.pending = None
        self.stage_busy_until = -1
        self.settings_pending = None

        zero = np.zeros(tones, dtype=np.int64)
        self.params = [ToneParams(zero, zero, zero, zero, N_RESET)]
        self.lane_params = 0
        self.windows = []
        self.landings = []
        self.settings_landings = []
        self.epoch_changes = []
        self.status_changes = [tones // 2]
        self.counter_clears = {name: [] for name in COUNTERS}
        self.monitor_control = monitor.CONTROL_RESET
        self.monitor_settings = monitor.SETTINGS_RESET
        self.monitor_changes = [(0, monitor.Settings.from_registers(monitor.CONTROL_RESET, monitor.SETTINGS_RESET))]

        # Allocate per-index outputs
        self.window_of = np.full(indices, -1, dtype=np.int64)
        self.sideband_start = np.zeros(indices, dtype=bool)
        self.sideband_finish = np.zeros(indices, dtype=bool)
        self.sideband_abort = np.zeros(indices, dtype=bool)
        self.delay_at = np.zeros(indices, dtype=np.int64)
        self.headroom_changes = [(0, 4)]
        self.frontend_changes = [(0, (0, 16384, 0))]
        self.sweep = Sweep(self)
        self.pps = Pps(self, pulses)

        # Reset tracking registers and sequencing
        self.track_mode = TRACK_OFF
        self.track_registers = dict(TRACK_RESETS)
        self.track_on = False
        self.track_held = None
        self.track_count = 0
        self.track_change = None
        self.track_changes = []
        self.track_landings = []
        self.track_status_changes = []
        self.mode_changes = [(-1, TRACK_OFF)]
        self.loop_settings_changes = [(-1, track.Settings())]
        self.region_accesses = []
        self.cancels = []
        self.host_pending = np.zeros(2 * indices + 2, dtype=bool)

        # Reset capture registers
        self.capture_registers = dict(CAPTURE_RESETS)
        self.capture_setting = 0
        self.capture_held = False
        self.capture_settings_changes = [(-1, capture.CaptureSettings())]
        self.capture_accesses = []

        # Reset the crest page
        self.excite_written = SINE
        self.excite = SINE
        self.excite_held = False
        self.excite_changes = []
        self.plan_next = PLAN_RESET
        self.plan_active = PLAN_RESET
        self.crest_writes = []
        self.crest_limit = CREST_LIMIT_RESET
        self.search = Search(self, search_choices)

    # Apply generator events at index g
    def _generator_step(self, g):
        finish = abort = start = False
        incremented = False
        current = self.current
        boundary = current.start + current.length if current is not None else None

        if self.restart_at == g:
            self.restart_at = None
            start = incremented = True
            if current is not None and g == boundary:
                finish = True
            elif current is not None:
                abort = True
        elif self.scheduled_start == g:
            self.scheduled_start = None
            start = incremented = True
        elif current is not None and g == boundary:
            finish = True
            if self.stop_at is not None and g >= self.stop_at:
                self.stop_at = None
                self.idle_at = g + self.delay + 3
                self.status_changes.append(self.idle_at)
            else:
                start = True

        if finish or abort:
            current.end = g
            current.kind = "finish" if finish else "abort"
            current.boundary = finish
            self.current = None

        if start:
            pending = self.pending
            landed = None
            if pending is not None and pending["decision"] <= g:
                landed = pending
                if pending["swap"]:
                    self.active_bank ^= 1
                self.n_active = pending["modulus"]
                self.plan_active = pending["plan"]
                self.params.append(pending["params"])
                self.lane_params = len(self.params) - 1
                self.pending = None
                self.landings.append(g)
                self.status_changes.append(g)
                incremented = True
                if pending.get("off"):
                    self.track_on = False
            tracked = self._track_landing(g, landed)
            self.sweep.on_start(g, landed)
            self.search.on_start(g, landed)
            if self.settings_pending is not None and self.settings_pending <= g:
                self._land_settings(g)
                incremented = True
            if incremented:
                self.epoch = (self.epoch + 1) & 0xFFFFFFFF
                self.epoch_changes.append(g)
            window = Window(g, self.n_active, self.delay, self.epoch, incremented, self.lane_params)
            window.sweep = self.sweep.index
            window.offset = self.pps.offset_at(g)
            window.track = self.track_on
            if window.track != self._track_shown():
                self.track_status_changes.append(g)
            window.count = self.track_count
            window.land = tracked
            window.clear = landed is not None
            window.capture = self.capture_setting
            window.excite = self.excite
            window.plan = self.plan_active
            self.windows.append(window)
            self.current = window

        self.sideband_start[g] = start
        self.sideband_finish[g] = finish
        self.sideband_abort[g] = abort
        self.delay_at[g] = self.delay
        if self.current is not None:
            self.window_of[g] = len(self.windows) - 1

        if self.state == STOPPING and self.idle_at is not None and g >= self.idle_at:
            self.state = IDLE
            self.idle_at = None

    def run(self):
        queue = list(self.accesses)
        position = 0
        asked = 0
        for g in range(self.indices):
            self.pps.enter(g)
            self._generator_step(g)

            # Take each cycle's tracking request, then its accesses, ahead of its PPS step
            for cycle in self.pps.cycles_of(g):
                if cycle < len(self.host_pending):
                    self.host_pending[cycle] = self.pending is not None
                while asked < len(self.requests) and self.requests[asked]["cycle"] <= cycle:
                    self._track_request(self.requests[asked], cycle)
                    asked += 1
                while position < len(queue) and queue[position].cycle + 1 <= cycle:
                    access = queue[position]
                    done = access.cycle + 1
                    if done != cycle:
                        raise ValueError(f"access at cycle {access.cycle} is out of order")
                    self._access(access, done, g)
                    position += 1
                self.pps.step(cycle)

                # End the search at a load ahead of the ranking, so a load in the report cycle stops it
                for load in self.pps.loads:
                    if load["cycle"] == cycle:
                        self.search.end(cycle, g)
                self.search.tick(cycle)
        for access in queue[position:]:
            access.mask = 0
            access.reason = "beyond the simulated range"
        return self

    def _reject(self, access, name):
        access.error = 1
        self.error |= 1 << ERROR_BITS[name]
        access.reason = name

    def _near(self, changes, m):
        return any(abs(m - change) <= READ_GUARD for change in changes)

    def _status(self, done, m):
        marker = self.last_start is not None and m <= self.last_start + self.delay + 2
        allowed = self.state != STOPPING and not marker and not self.pps.armed
        value = self.state | (allowed << 2)
        if self.pending is not None:
            value |= 1 << 3
            value |= int(self.pending["swap"]) << 7
            value |= int(self.pending["new_n"]) << 8
        if done <= self.stage_busy_until or self._track_pass_running(done):
            value |= 1 << 4
        if done < self.tones:
            value |= 1 << 5
        value |= self.active_bank << 6
        value |= int(self.settings_pending is not None) << 9
        value |= int(self.sweep.running) << 10
        return value

    def _access(self, access, done, m):
        decision = m + COMMAND_LEAD
        address = access.address
        data = access.data & 0xFFFFFFFF

        if address in PPS_PAGE:
            return self.pps.access(access, done, m)
        if address in TRACK_PAGE:
            return self._track_access(access, done, m)
        if address in CAPTURE_PAGE:
            return self._capture_access(access, done, m)
        if address in CAPTURE_REGION:
            return self._capture_region_access(access)
        if address in CREST_PAGE:
            return self._crest_access(access, done, m)
        if address >= REGION_BASE:
            return self._region_access(access, done, m)
        if address >= TABLE_BASE:
            return self._table_access(access, done, m)
        name = NAMES.get(address)
        if name is None:
            access.read_data = 0
            self._reject(access, "ADDRESS")
            return

        if not access.write:
            access.read_data = self._read(name, access, done, m)
            return

        if name in READ_ONLY:
            self._reject(access, "ADDRESS")
        elif name in SWEEP_REGISTERS:
            self.sweep.write(access, name, data, done, m)
        elif name == "CONTROL":
            start, stop = data & 1, (data >> 1) & 1
            if stop and not start:
                self.pps.cancel(m)
            if start and stop:
                self._reject(access, "VALUE_REJECTED")
            elif start:
                marker = self.last_start is not None and m <= self.last_start + self.delay + 2
                if self.state == STOPPING or marker or self.pps.armed:
                    self._reject(access, "START_REJECTED")
                elif self.state == IDLE:
                    index = decision
                    if not self.started_once and index < FIRST_START:
                        index = FIRST_START
                    self.started_once = True
                    self.scheduled_start = index
                    self.last_start = index
                    self.state = RUNNING
                else:
                    self.restart_at = decision
                    self.last_start = decision
                    self.search.end(done, m)
                if self.last_start is not None:
                    self.status_changes.append(self.last_start + self.delay + 3)
            elif stop and self.state == RUNNING:
                self.state = STOPPING
                self.stop_at = decision
                self.sweep.stop(done, m)
                self.search.end(done, m)
        elif name == "COMMIT":
            swap, new_n, plan = data & 1, (data >> 1) & 1, (data >> 2) & 1
            if not (swap or new_n or plan):
                self._reject(access, "VALUE_REJECTED")
            elif self.sweep.running or self.search.running(done):
                self._reject(access, "SWEEP_REJECTED")
            elif self.pending is not None:
                self._reject(access, "COMMIT_REJECTED")
            else:
                if new_n:
                    self.n_pending = self.n_next
                bank = self.active_bank ^ swap
                modulus = self.n_pending
                staged = self.plan_next if plan else self.plan_active
                params = self.stage(bank, 0, modulus, staged)
                stage_start = max(done + 1, self.tones)
                complete = stage_start + self.tones + 40
                self.stage_busy_until = complete
                self.pending = {"swap": bool(swap), "new_n": bool(new_n), "modulus": modulus, "params": params,
                                "plan": staged, "commit": done, "stage_start": stage_start, "complete": complete,
                                "decision": self.pps.index_of(complete) + COMMAND_LEAD}
                self.status_changes.append(complete // 2)
                self._track_cancel(done, m)
        elif name == "N_NEXT":
            value = data
            if value < 1024 or value > 65535 or value % self.period:
                self._reject(access, "N_ILLEGAL")
            else:
                self.n_next = value
        elif name == "DELAY":
            if data < 28 or data > 255 or self.state != IDLE:
                self._reject(access, "DELAY_REJECTED")
            else:
                self.delay = data
        elif name == "HEADROOM":
            self.headroom = data & 7
            self._settings_write(m)
        elif name == "FE_CONTROL":
            if data & 3 == 3:
                self._reject(access, "VALUE_REJECTED")
            else:
                self.fe_control = data & 0x1F33
                self._settings_write(m)
        elif name == "IQ_GAIN":
            self.iq_gain = signed16(data)
            self._settings_write(m)
        elif name == "IQ_PHASE":
            self.iq_phase = signed16(data)
            self._settings_write(m)
        elif name == "ERROR":
            self.error &= ~data & 0xFF
        elif name in COUNTERS:
            self.counter_clears[name].append(done)
        elif name in ("MON_CONTROL", "MON_SETTINGS"):
            self._monitor_write(access, name, data, done)

    # Record monitor settings by the cycle of the write
    def _monitor_write(self, access, name, data, done):
        if name == "MON_CONTROL":
            self.monitor_control = data & 3
        elif monitor.settings_rejected(data):
            self._reject(access, "VALUE_REJECTED")
            return
        else:
            self.monitor_settings = data & monitor.SETTINGS_MASK
        self.monitor_changes.append((done, monitor.Settings.from_registers(self.monitor_control,
                                                                           self.monitor_settings)))

    # Apply settings at once while idle, else hold them for the next window start
    def _settings_write(self, m):
        if self.state == IDLE and self.settings_pending is None:
            self.headroom_changes.append((m + 1, self.headroom))
            self.frontend_changes.append((m + 1, (self.fe_control, self.iq_gain, self.iq_phase)))
        elif self.settings_pending is None:
            self.settings_pending = m + COMMAND_LEAD
            self.status_changes.append(m)

    def _land_settings(self, g):
        self.headroom_changes.append((g, self.headroom))
        self.frontend_changes.append((g + self.delay - 10, (self.fe_control, self.iq_gain, self.iq_phase)))
        self.settings_landings.append(g)
        self.settings_pending = None
        self.status_changes.append(g)
        if self.capture_held:
            self.capture_setting = self.capture_registers["CAPTURE_MODE"]
            self.capture_held = False
        if self.track_held is not None:
            self.track_on = self.track_held
            self.track_held = None
        if self.excite_held:
            self.excite = self.excite_written
            self.excite_held = False
            self.excite_changes.append(g)

    # Stage tone parameters from a bank
    def stage(self, bank, offsets, modulus, plan):
        """What a staging pass loads: each word plus its offset modulo N, and the phase offset with the plan's
        dither."""
        entries = self.table[bank]
        return ToneParams((entries[:, 0] + offsets) % modulus, plan.offsets(entries[:, 1]), entries[:, 2].copy(),
                          entries[:, 3].copy(), modulus)

    def plan_pending(self, plan, stage_start, armed=True):
        """A change that restages the active bank with N_ACTIVE and a plan, as a commit with PLAN alone."""
        modulus = self.n_active
        complete = stage_start + self.tones + 40
        self.stage_busy_until = complete
        self.status_changes.append(complete // 2)
        decision = self.pps.index_of(complete) + COMMAND_LEAD if armed else NEVER
        params = self.stage(self.active_bank, 0, modulus, plan)
        return {"swap": False, "new_n": False, "modulus": modulus, "params": params, "plan": plan,
                "commit": stage_start - 1, "stage_start": stage_start, "complete": complete, "decision": decision}

    # Decode the crest page
    def _crest_access(self, access, done, m):
        name = NAMES.get(access.address)
        data = access.data & 0xFFFFFFFF
        if name not in CREST_REGISTERS:
            access.read_data = 0
            self._reject(access, "ADDRESS")
            return
        if not access.write:
            access.read_data = self._crest_read(name, access, m)
            return
        if name in READ_ONLY:
            self._reject(access, "ADDRESS")
        elif name in SEARCH_REGISTERS:
            self.search.write(access, name, data, done, m)
        elif name == "EXCITATION":
            if self.track_mode or self.track_on or self.search.running(done):
                self._reject(access, "SWEEP_REJECTED")
            else:
                self._excitation_write(data & 1, m)
        elif name == "PLAN_NEXT":
            self.plan_next = Plan(bool(data & 1), self.plan_next.seed)
        elif name == "PLAN_NEXT_SEED":
            if data == 0:
                self._reject(access, "VALUE_REJECTED")
            else:
                self.plan_next = Plan(self.plan_next.enable, data)
        else:
            if name == "CREST_LIMIT":
                self.crest_limit = data & CREST_PEAK_MASK
            self.crest_writes.append((done, name, data))

    # The mode applies at once while idle with no settings pending, and is held like any setting otherwise
    def _excitation_write(self, mode, m):
        self.excite_written = mode
        if self.state == IDLE and self.settings_pending is None:
            self.excite = mode
        else:
            self.excite_held = True
            self._settings_write(m)

    def _crest_read(self, name, access, m):
        if name == "EXCITATION":
            return self.excite_written
        if name == "EXCITATION_STATUS":
            if self._near(self.excite_changes, m):
                access.mask = 0
                access.reason = "excitation lands nearby"
            return self.excite | (int(self.excite_held) << 1)
        if name == "PLAN_NEXT":
            return int(self.plan_next.enable)
        if name == "PLAN_NEXT_SEED":
            return self.plan_next.seed
        if name in ("PLAN_ACTIVE", "PLAN_ACTIVE_SEED"):
            if self._near(self.landings, m):
                access.mask = 0
                access.reason = "landing nearby"
            return int(self.plan_active.enable) if name == "PLAN_ACTIVE" else self.plan_active.seed
        if name == "CREST_LIMIT":
            return self.crest_limit
        if name in SEARCH_REGISTERS:
            return self.search.read(name, access)
        access.deferred = name
        return 0

    def excite_by_index(self):
        """Excitation mode of the window running at each generator index, SINE while idle."""
        values = np.zeros(self.indices, dtype=np.int64)
        for window in self.windows:
            first = window.start
            last = window.end if window.end >= 0 else window.start + window.length
            values[first:min(last, self.indices)] = window.excite
        return values

    # Land a tracking change at a window start
    def _track_landing(self, g, landed):
        change = self.track_change
        if change is None or change.get("landing") is not None:
            return False
        if g >= change["cancel_from"]:
            change["outcome"] = "cancelled"
            self.track_change = None
            return False
        if change["decision"] > g:
            return False
        if landed is not None:
            raise ValueError(f"a host change and a tracking change land together at index {g}")
        self.params.append(change["params"])
        self.lane_params = len(self.params) - 1
        self.track_count = (self.track_count + 1) % TRACK_COUNT_MODULUS
        if self.track_count != change["count"]:
            raise ValueError(f"tracking landing at index {g} gives count {self.track_count}, the loop expects "
                             f"{change['count']}")
        change["landing"] = g
        change["outcome"] = "landed"
        self.track_change = None
        self.track_landings.append(g)
        self.track_status_changes.append(g)
        return True

    # Bit 0 of TRACK_STATUS follows the windows as they start
    def _track_shown(self):
        return bool(self.windows) and self.windows[-1].track

    def _loop_on(self):
        """Whether OFF is the return to OFF: the setting is in force and the engine runs, or a window has
        started with it."""
        return self.track_on and (self.state != IDLE or self._track_shown())

    # Start a tracking pass asked for by the loop
    def _track_request(self, request, cycle):
        if cycle != request["cycle"]:
            raise ValueError(f"tracking request of cycle {request['cycle']} taken in cycle {cycle}")
        if self.pending is not None:
            raise ValueError(f"the loop asks for a tracking pass in cycle {cycle} while a host change is pending")
        if self.track_change is not None:
            raise ValueError(f"the loop asks for a tracking pass in cycle {cycle} while one is in flight")
        offsets = np.asarray(request["offsets"], dtype=np.int64)
        params = self.stage(self.active_bank, offsets, self.n_active, self.plan_active)
        complete = cycle + self.tones + TRACK_PASS_LATENCY
        change = {"request": cycle, "offsets": offsets, "params": params, "complete": complete,
                  "pass_end": complete, "decision": self.pps.index_of(complete) + COMMAND_LEAD,
                  "cancel_from": NEVER, "count": int(request["count"]), "landing": None, "outcome": "pending"}
        self.track_change = change
        self.track_changes.append(change)
        self.status_changes += [cycle // 2, complete // 2]
        self.track_status_changes += [cycle // 2, complete // 2]

    def _track_pass_running(self, cycle):
        return any(change["request"] < cycle <= change["pass_end"] for change in self.track_changes)

    # Cancel a tracking change by a commit or the return to OFF
    def _track_cancel(self, done, m):
        self.cancels.append(done)
        change = self.track_change
        if change is None:
            return
        change["cancel_from"] = m + COMMAND_LEAD
        if change["pass_end"] > done:
            change["pass_end"] = done
            self.status_changes.append(m)
            self.track_status_changes.append(m)

    # Decode the tracking page
    def _track_access(self, access, done, m):
        name = NAMES.get(access.address)
        data = access.data & 0xFFFFFFFF
        if name not in TRACK_REGISTERS:
            access.read_data = 0
            self._reject(access, "ADDRESS")
            return
        if not access.write:
            access.read_data = self._track_read(name, access, done, m)
            return
        if name == "TRACK_STATUS":
            self._reject(access, "ADDRESS")
        elif name == "TRACK_MODE":
            self._track_mode_write(access, data & 3, done, m)
        elif name in TRACK_COUNTERS:
            self.counter_clears[name].append(done)
        elif name == "TRACK_STEP" and data & 0xFF == 0:
            self._reject(access, "VALUE_REJECTED")
        else:
            self.track_registers[name] = data & TRACK_FIELDS[name]
            registers = self.track_registers
            settings = track.Settings.from_registers(registers["TRACK_SCALE"], registers["TRACK_GAIN"],
                                                     registers["TRACK_BOUND"], registers["TRACK_OUTLIER"],
                                                     registers["TRACK_STEP"])
            self.loop_settings_changes.append((done, settings))

    def _track_mode_write(self, access, mode, done, m):
        pending = self.pending
        returning = pending is not None and pending.get("off")
        if mode == 3:
            self._reject(access, "VALUE_REJECTED")
        elif mode != TRACK_OFF and (self.sweep.running or self.excite_held):
            self._reject(access, "SWEEP_REJECTED")
        elif self.search.running(done):
            self._reject(access, "SWEEP_REJECTED")
        elif mode == TRACK_OFF and self._loop_on() and pending is not None:
            self._reject(access, "COMMIT_REJECTED")
        elif mode != TRACK_OFF and returning:
            self._reject(access, "COMMIT_REJECTED")
        else:
            self.track_mode = mode
            self.mode_changes.append((done, mode))
            if mode == TRACK_OFF and self._loop_on():
                self._return_to_off(done, m)
            elif mode == TRACK_OFF:
                # Undo a held setting, or one in force that no window has run with yet
                if self.track_held is not None:
                    self.track_held = False
                self.track_on = False
            elif not self.track_on:
                # Turning the loop on is a setting, held while the engine runs
                if self.state == IDLE and self.settings_pending is None:
                    self.track_on = True
                else:
                    self.track_held = True
                    self._settings_write(m)

    # Return to OFF: a change that stages the table words
    def _return_to_off(self, done, m):
        modulus = self.n_active
        params = self.stage(self.active_bank, 0, modulus, self.plan_active)
        stage_start = max(done + 1, self.tones)
        complete = stage_start + self.tones + 40
        self.stage_busy_until = complete
        self.n_pending = self.n_active
        self.pending = {"swap": False, "new_n": False, "off": True, "modulus": modulus, "params": params,
                        "plan": self.plan_active, "commit": done, "stage_start": stage_start, "complete": complete,
                        "decision": self.pps.index_of(complete) + COMMAND_LEAD}
        self.status_changes += [m, complete // 2]
        self.track_status_changes += [m, complete // 2]
        self._track_cancel(done, m)

    def _track_read(self, name, access, done, m):
        if name == "TRACK_MODE":
            return self.track_mode
        if name in TRACK_FIELDS:
            return self.track_registers[name]
        if name == "TRACK_STATUS":
            pending = self.pending
            value = int(self._track_shown()) | (int(pending is not None and bool(pending.get("off"))) << 2)
            value |= int(self._track_pass_running(done)) << 3
            if self._near(self.track_status_changes, m):
                access.mask &= ~0xD
                access.reason = "tracking status changes nearby"
            access.deferred = "TRACK_STATUS"
            return value
        access.deferred = name
        return 0

    # Per-tone region: eta and enable are written, every word is read after the loop has run
    def _region_access(self, access, done, m):
        offset = access.address - REGION_BASE
        tone, within = divmod(offset, REGION_STRIDE)
        if tone >= self.tones or within % 4:
            access.read_data = 0
            self._reject(access, "ADDRESS")
            return
        word = within // 4
        access.region = (tone, word)
        self.region_accesses.append(access)
        if access.write and word >= track.WORD_OFFSET:
            self._reject(access, "ADDRESS")
        elif not access.write:
            access.deferred = "REGION"

    # Decode the capture page
    def _capture_access(self, access, done, m):
        name = NAMES.get(access.address)
        data = access.data & 0xFFFFFFFF
        if name not in CAPTURE_REGISTERS:
            access.read_data = 0
            self._reject(access, "ADDRESS")
            return
        if not access.write:
            access.read_data = self.capture_registers.get(name, 0)
            if name not in CAPTURE_FIELDS:
                access.deferred = name
            return
        if name == "CAPTURE_STATUS":
            self._reject(access, "ADDRESS")
        elif name in CAPTURE_COUNTERS:
            self.counter_clears[name].append(done)
        elif name == "CAPTURE_MODE" and capture.mode_rejected(data):
            self._reject(access, "VALUE_REJECTED")
        elif name == "CAPTURE_CONTROL" and capture.control_rejected(data):
            self._reject(access, "VALUE_REJECTED")
        elif name == "CAPTURE_TIMING" and capture.timing_rejected(data):
            self._reject(access, "VALUE_REJECTED")
        elif name == "CAPTURE_MODE":
            self.capture_registers[name] = data & CAPTURE_FIELDS[name]
            self._capture_mode_write(m)
        else:
            self.capture_registers[name] = data & CAPTURE_FIELDS[name]
            registers = self.capture_registers
            settings = capture.CaptureSettings.from_registers(registers["CAPTURE_CONTROL"], registers["CAPTURE_TIMING"],
                                                              registers["CAPTURE_COINCIDENCE"])
            self.capture_settings_changes.append((done, settings))

    # The capture setting applies to the next start while idle, and is held like any setting otherwise
    def _capture_mode_write(self, m):
        if self.state == IDLE and self.settings_pending is None:
            self.capture_setting = self.capture_registers["CAPTURE_MODE"]
        else:
            self.capture_held = True
            self._settings_write(m)

    # Per-tone capture region: threshold and enable are written, every word is read after capture has run
    def _capture_region_access(self, access):
        tone, within = divmod(access.address - capture.REGION_ADDRESS, capture.REGION_STRIDE)
        if tone >= self.tones or within % 4:
            access.read_data = 0
            self._reject(access, "ADDRESS")
            return
        word = within // 4
        access.capture_region = (tone, word)
        self.capture_accesses.append(access)
        if access.write and word >= capture.WORD_BASELINE:
            self._reject(access, "ADDRESS")
        elif not access.write:
            access.deferred = "CAPTURE_REGION"

    def capture_shown(self, m):
        """CAPTURE_STATUS in channel sample m: the setting of the last window started by then."""
        value = 0
        for window in self.windows:
            if window.start > m:
                break
            value = window.capture
        return value

    def capture_status_changes(self):
        """Window starts at which CAPTURE_STATUS takes a new value."""
        changes = []
        shown = 0
        for window in self.windows:
            if window.capture != shown:
                changes.append(window.start)
                shown = window.capture
        return changes

    def _read(self, name, access, done, m):
        if name == "ID":
            return ID_VALUE
        if name == "CONFIG":
            return self.tones | (16 << 16) | (8 << 24)
        if name in ("CONTROL", "COMMIT"):
            return 0
        if name in SWEEP_REGISTERS:
            return self.sweep.read(name, access, m)
        if name == "STATUS":
            if self._near(self.status_changes, m):
                access.mask = 0
                access.reason = "status changes nearby"
            return self._status(done, m)
        if name == "ERROR":
            return self.error
        if name == "N_NEXT":
            return self.n_next
        if name == "N_ACTIVE":
            if self._near(self.landings, m):
                access.mask = 0
                access.reason = "landing nearby"
            return self.n_active
        if name == "N_PENDING":
            return self.n_pending
        if name == "EPOCH":
            if self._near(self.epoch_changes, m) or (self.scheduled_start is not None
                                                     and abs(self.scheduled_start - m) <= READ_GUARD):
                access.mask = 0
                access.reason = "epoch changes nearby"
            return self.epoch
        if name == "DELAY":
            return self.delay
        if name == "MON_CONTROL":
            return self.monitor_control
        if name == "MON_SETTINGS":
            return self.monitor_settings
        if name == "HEADROOM":
            return self.headroom
        if name == "FE_CONTROL":
            return self.fe_control
        if name == "IQ_GAIN":
            return self.iq_gain & 0xFFFF
        if name == "IQ_PHASE":
            return self.iq_phase & 0xFFFF
        if name in ("COUNT_LO", "COUNT_HI"):
            access.mask = 0
            access.reason = "free-running counter"
            return (4 * done) & 0xFFFFFFFF if name == "COUNT_LO" else 0
        access.deferred = name
        return 0

    def _table_access(self, access, done, m):
        offset = access.address - TABLE_BASE
        bank, within = divmod(offset, TABLE_BANK_STRIDE)
        tone, word_offset = divmod(within, 8)
        if bank > 1 or tone >= self.tones or word_offset not in (0, 4):
            access.read_data = 0
            self._reject(access, "ADDRESS")
            return
        word = word_offset // 4
        access.active_bank = bank == self.active_bank
        if not access.write:
            entry = self.table[bank, tone]
            if word == 0:
                access.read_data = int(entry[0] | (entry[1] << 16))
            else:
                access.read_data = int(entry[2] | (entry[3] << 4))
            if self._near(self.landings, m):
                access.mask = 0
                access.reason = "landing nearby"
            return
        swap_bank = self.pending is not None and self.pending["swap"] and bank != self.active_bank
        if bank == self.active_bank or swap_bank:
            self._reject(access, "TABLE_REJECTED")
            return
        data = access.data & 0xFFFFFFFF
        if word == 0:
            self.word0_hold = data
        else:
            self.table[bank, tone] = (self.word0_hold & 0xFFFF, self.word0_hold >> 16, data & 7, (data >> 4) & 1)

    # Expand register values by index
    def headroom_by_index(self):
        values = np.zeros(self.indices, dtype=np.int64)
        for index, value in sorted(self.headroom_changes, key=lambda change: change[0]):
            if index < self.indices:
                values[index:] = value
        return values

    def frontend_by_index(self):
        control = np.zeros(self.indices, dtype=np.int64)
        gain = np.zeros(self.indices, dtype=np.int64)
        phase = np.zeros(self.indices, dtype=np.int64)
        for index, (fe, g, p) in sorted(self.frontend_changes, key=lambda change: change[0]):
            if index < self.indices:
                control[index:] = fe
                gain[index:] = g
                phase[index:] = p
        return control, gain, phase
