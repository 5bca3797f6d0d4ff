# Block model from case to frames
import struct

import numpy as np

from . import capture, datapath, meter, track
from .control import COUNTERS, CREST_REGISTERS, READ_GUARD, Control
from .excite import generator_lut
from .fixed import crc32, load_prototype
from .loop_run import CAPTURE_COUNTED, COUNTED, TRACK_LEAD, LoopRun, first_difference
from .monitor import QualityMonitor, candidate_settings, observed_writes, open_frame_text
from .noise import converter_noise, converter_plants, glitch_samples, tone_glitches

INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1
FLAG_SETTLE = 36
CLIP_LEAD = 40
MAX_LOOP_RUNS = 400
MAX_SEARCH_RUNS = 8
# Output path bracket: the late timing starts a frame this many cycles after it can be read
OUTPUT_LATE = 96
# Monitor settings are taken as unknown for a frame from this many cycles before it can be read
MONITOR_SLACK = 4
# Event banks of the event store
EVENT_BANKS = 3
# Output register and its queue, in beats
OUTPUT_STAGE = 4
NEVER = 1 << 60


def demodulate(control, window, y_re, y_im, chunk=datapath.CHUNK):
    lut_i, lut_q = generator_lut(window.excite)
    params = control.params[window.params]
    tones = control.tones
    channel = np.arange(tones) // (tones // datapath.CHANNELS)
    base = window.start + window.delay - datapath.ANALYSIS_LATENCY
    total_i = np.zeros(tones, dtype=np.int64)
    total_q = np.zeros(tones, dtype=np.int64)
    extreme = np.zeros(tones, dtype=bool)
    for begin in range(0, window.length, chunk):
        end = min(begin + chunk, window.length)
        k = np.arange(begin, end, dtype=np.int64)
        theta = datapath.tone_angles(params, k)
        s_c = np.where(lut_i[theta] < 0, -1, 1)
        s_s = np.where(lut_q[theta] < 0, -1, 1)
        re = y_re[base + begin:base + end][:, channel]
        im = y_im[base + begin:base + end][:, channel]
        partial_i = np.cumsum(s_c * re + s_s * im, axis=0) + total_i
        partial_q = np.cumsum(s_c * im - s_s * re, axis=0) + total_q
        extreme |= (partial_i.min(axis=0) < INT32_MIN) | (partial_i.max(axis=0) > INT32_MAX)
        extreme |= (partial_q.min(axis=0) < INT32_MIN) | (partial_q.max(axis=0) > INT32_MAX)
        total_i = partial_i[-1]
        total_q = partial_q[-1]
    saturated = np.zeros(tones, dtype=bool)
    if extreme.any():
        total_i[extreme], total_q[extreme], saturated[extreme] = saturating_sums(
            control, window, y_re, y_im, np.nonzero(extreme)[0])
    return total_i, total_q, saturated


def saturating_sums(control, window, y_re, y_im, tones_hit):
    # Walk the window step by step for the tones that leave the 32-bit range.
    lut_i, lut_q = generator_lut(window.excite)
    params = control.params[window.params]
    channel = tones_hit // (control.tones // datapath.CHANNELS)
    base = window.start + window.delay - datapath.ANALYSIS_LATENCY
    acc_i = np.zeros(len(tones_hit), dtype=np.int64)
    acc_q = np.zeros(len(tones_hit), dtype=np.int64)
    hit = np.zeros(len(tones_hit), dtype=bool)
    word = params.word[tones_hit]
    offset = params.offset[tones_hit]
    for k in range(window.length):
        theta = ((((k * word) % params.modulus) << 16) // params.modulus + offset) & 0xFFFF
        s_c = np.where(lut_i[theta] < 0, -1, 1)
        s_s = np.where(lut_q[theta] < 0, -1, 1)
        re = y_re[base + k, channel]
        im = y_im[base + k, channel]
        next_i = acc_i + s_c * re + s_s * im
        next_q = acc_q + s_c * im - s_s * re
        hit |= (next_i < INT32_MIN) | (next_i > INT32_MAX) | (next_q < INT32_MIN) | (next_q > INT32_MAX)
        acc_i = np.clip(next_i, INT32_MIN, INT32_MAX)
        acc_q = np.clip(next_q, INT32_MIN, INT32_MAX)
    return acc_i, acc_q, hit


def frame_bytes(sequence, window, tones, flags, values_i, values_q, saturated, monitor_flags=0, offsets=None,
                retune=None):
    timestamp = (8 * (window.start + window.offset)) & 0xFFFFFFFFFFFFFFFF
    tone_flags = flags | (np.asarray(saturated).astype(np.int64) << 3) | monitor_flags
    if window.track:
        tone_flags = tone_flags | (np.asarray(retune).astype(np.int64) << 7)
        return track.frame_bytes_tracked(sequence, window.epoch, timestamp, window.length, flags, window.sweep,
                                         values_i, values_q, tone_flags, offsets)
    header = struct.pack("<IIQHHBBH8x", sequence & 0xFFFFFFFF, window.epoch & 0xFFFFFFFF, timestamp,
                         window.length, tones, flags, 0, window.sweep & 0xFFFF)
    body = bytearray(header)
    records = np.zeros((tones, 9), dtype=np.uint8)
    records[:, 0:4] = np.asarray(values_i, dtype="<i4").view(np.uint8).reshape(tones, 4)
    records[:, 4:8] = np.asarray(values_q, dtype="<i4").view(np.uint8).reshape(tones, 4)
    records[:, 8] = tone_flags
    body += records.tobytes()
    body += bytes(12)
    body += struct.pack("<I", crc32(body))
    return bytes(body)


def frame_beats(tones, tracked):
    return 3 + (3 * tones // 4 if tracked else 9 * tones // 16)


def event_header(entry):
    window = entry["window"]
    return {"sequence": window.sequence, "epoch": window.epoch, "timestamp": 8 * (window.start + window.offset),
            "length": window.length, "flags": entry["flags"], "sweep": window.sweep}


def sends_events(entry):
    """A window with capture on and an output select other than WINDOWS yields an event frame."""
    state = entry.get("capture")
    return bool(state and state["on"] and state["select"] != capture.WINDOWS)


def suppressed(entry):
    state = entry.get("capture")
    return bool(state and state["on"] and state["select"] == capture.EVENTS)


def clear_outcome(access):
    """Forget what an earlier run of the block made of a transfer."""
    access.error = 0
    access.read_data = 0
    access.mask = 0xFFFFFFFF
    access.deferred = ""
    access.reason = ""
    access.region = None
    access.capture_region = None
    access.active_bank = False


def window_flags(first, end, first_of_epoch, next_start, analysis_over, clip_demod, abort_demod):
    """Flag bits of a window with demodulator indices first to end - 1. next_start is None when the
    finish carries no start, else whether that start is first-of-epoch."""
    offset = datapath.ANALYSIS_LATENCY
    over = bool(analysis_over[first - offset:end - offset].any())
    clip = bool(clip_demod[max(first - CLIP_LEAD, 0):end + FLAG_SETTLE].any())
    last = next_start is None or next_start
    last = last or bool(abort_demod[end + 1:end + FLAG_SETTLE + 1].any())
    reconf = first_of_epoch or last
    return int(over) | (int(clip) << 1) | (int(reconf) << 2)


def cover(low, high, size):
    """Boolean array of length size, set on every closed interval [low[i], high[i]]."""
    difference = np.zeros(size + 1, dtype=np.int64)
    low = np.clip(low, 0, size)
    high = np.clip(np.asarray(high) + 1, 0, size)
    keep = low < high
    np.add.at(difference, low[keep], 1)
    np.add.at(difference, high[keep], -1)
    return np.cumsum(difference[:-1]) > 0


# Units that keep capture's pulse records out of their statistics
PULSE_GATES = ("loop", "monitor")


def monitor_settings(changes, low, high, sequence):
    """Monitor settings of a frame whose first record enters the monitor in a cycle from low to high. A write
    that completes in cycle c applies from entry cycle c + 1, so a write inside that range is ambiguous."""
    settings = changes[0][1]
    for cycle, value in changes:
        if cycle < low:
            settings = value
        elif cycle < high:
            raise ValueError(f"monitor settings written in cycle {cycle}, while frame {sequence} may enter the "
                             f"monitor (cycles {low} to {high})")
    return settings


class OutputStream:
    """Beats on AXI4-Stream in stream order under one timing of the output path. A beat leaves the FIFO for the
    output register and its queue once it has been written and the beat four places ahead of it has been
    accepted, so beats of up to two earlier frames can still wait when the next frame starts. The early timing
    moves the beat in that cycle. The specification leaves the cycles of the move open, so the late timing
    allows 96 of them, but never starts the next frame after the cycle that follows the last beat's acceptance."""

    def __init__(self, ready_cycles, late):
        self.ready_cycles = ready_cycles
        self.late = late
        self.position = -1
        self.accepted = np.full(OUTPUT_STAGE, -1, dtype=np.int64)

    def send(self, start, beats, span):
        """Returns the cycle in which the last beat of a frame started in cycle start is accepted, and the first
        cycle in which the next frame can start. The late timing writes the beats evenly over span cycles after
        a delay of 96, and the early one writes one beat a cycle."""
        index = np.arange(beats, dtype=np.int64)
        if self.late:
            written = start + OUTPUT_LATE + -(-(index + 1) * span // beats)
        else:
            written = start + 1 + index

        # Accept each beat in the first ready cycle after the one before it
        found = np.searchsorted(self.ready_cycles, written)
        positions = index + np.maximum(np.maximum.accumulate(found - index), self.position + 1)
        self.position = int(positions[-1])
        last = len(self.ready_cycles) - 1
        accepted = np.where(positions <= last, self.ready_cycles[np.minimum(positions, last)], NEVER)
        history = np.concatenate([self.accepted, accepted])
        self.accepted = history[-OUTPUT_STAGE:]

        # Move the last beat into the output stage
        done = int(accepted[-1])
        moved = max(int(written[-1]), int(history[-1 - OUTPUT_STAGE]))
        if self.late:
            return done, min(done + 1, moved + 1 + OUTPUT_LATE)
        return done, moved + 1


class BlockModel:
    def __init__(self, tones, cycles, accesses, converter, ready=None, seed=1, noise=None, progress=print, pps=(),
                 pulse_gates=PULSE_GATES):
        """pulse_gates names the units whose statistics capture's pulse records are kept from, loop and monitor
        in the block. A run with one of them left out predicts what the block would do without that gate."""
        unknown = set(pulse_gates) - set(PULSE_GATES)
        if unknown:
            raise ValueError(f"unknown pulse gate {' '.join(sorted(unknown))}")
        self.pulse_gates = frozenset(pulse_gates)
        self.tones = tones
        self.cycles = cycles
        self.indices = (cycles + 1) // 2 + 64
        self.converter = converter
        self.ready = ready
        self.progress = progress or (lambda text: None)
        self.accesses = accesses
        self.pulses = pps
        self.control = Control(tones, self.indices, accesses, pps)
        if noise is None:
            noise = converter_noise(cycles, converter, seed)
        self.noise = noise

    def run(self):
        """Run the block with a list of tracking requests and a best candidate for every search, run the loop
        over the windows and the meter over the reported windows, and run again from the first request that the
        loop asks for differently, or with the best that a search ranks, until both agree."""
        say = self.progress
        requests = []
        choices = {}
        search_runs = 0
        rerun = None
        for attempt in range(1, MAX_LOOP_RUNS + 1):
            earlier = getattr(self, "search_outcomes", None)
            self._run_once(requests, choices, say if attempt == 1 else None)
            if rerun is not None:
                self._check_search_repeat(earlier, rerun)
                rerun = None
            asked = self.loop_run.requests
            first = first_difference(requests, asked)
            wrong = self._search_difference(choices)
            if first is None and wrong is None:
                break
            if first is not None:
                requests = asked[:first + 1]
                say(f"tracking: run {attempt} asks for {len(asked)} passes, the first {first} as assumed; "
                    f"running again")
            if wrong is not None:
                search_runs += 1
                if search_runs > MAX_SEARCH_RUNS:
                    raise ValueError(f"the search outcomes did not settle in {MAX_SEARCH_RUNS} runs")
                number, best = wrong
                choices = {key: value for key, value in choices.items() if key < number}
                choices[number] = best
                rerun = number if first is None else None
                say(f"search: search {number} ranks candidate {best} best, running again with its commit")
        else:
            raise ValueError(f"the tracking requests did not settle in {MAX_LOOP_RUNS} runs")
        self.search_choices = choices
        for outcome in self.search_outcomes:
            run = outcome["run"]
            say(f"search: search {run.number} from cycle {run.go}, {len(outcome['ranked'])} of {run.count} "
                f"candidates measured, best {outcome['best']}, {run.outcome}")
        if requests:
            say(f"tracking: {len(requests)} passes, {len(self.control.track_landings)} landings, "
                f"settled in {attempt} runs")
        self._build_frames()
        self._truth()
        self._frames_out()
        self._monitor()
        self._counters()
        self._resolve_reads()
        return self

    def _search_difference(self, choices):
        """The first search whose ranked best differs from the one the run committed, as (number, best)."""
        for outcome in self.search_outcomes:
            run = outcome["run"]
            if outcome["best"] is not None and outcome["best"] != run.assumed:
                return run.number, outcome["best"]
        return None

    def _check_search_repeat(self, earlier, number):
        """A run with another best committed by search number must give the same meter reports as the run
        before it up to that search's last report."""
        last = earlier[number]["last"]
        before = [entry for entry in self._previous_reports if entry[0] <= last]
        after = [(report.cycle, report.time, report.result) for report in self.crest_reports if report.cycle <= last]
        if before != after:
            raise ValueError(f"the meter reports up to the last report of search {number} change once its best "
                             f"is committed")

    def _run_once(self, requests, choices, say):
        quiet = say is None
        say = say or (lambda text: None)
        for access in self.accesses:
            clear_outcome(access)
        self.control = Control(self.tones, self.indices, self.accesses, self.pulses, requests, choices)
        control = self.control.run()
        say(f"control: {len(control.windows)} window starts, {len(control.landings)} landings")
        prototype = load_prototype()
        self.prototype = prototype

        # Run the excitation path
        pps = control.pps
        x_re, x_im, csum_clip = datapath.channel_sums(control, None if quiet else say)
        y_re, y_im, synth_clip, v_clip, yr_re, yr_im = datapath.synthesis(x_re, x_im, prototype,
                                                                          offsets=pps.offsets(control.indices),
                                                                          presat=True)
        self.yr_re, self.yr_im = yr_re, yr_im
        self._meter(csum_clip)
        csum_clip &= control.window_of >= 0
        self.raw_csum_clip, self.raw_synth_clip = csum_clip.copy(), synth_clip.copy()
        for low, high in pps.transient_indices():
            for marks in (csum_clip, synth_clip, v_clip):
                marks[low:high] = False
        self.x_re, self.x_im = x_re, x_im
        self.y_re, self.y_im = y_re, y_im
        self.csum_clip, self.synth_clip, self.v_clip = csum_clip, synth_clip, v_clip
        say(f"synthesis: {int(csum_clip.sum())} csum clips, {int(synth_clip.sum())} synth clips")

        # Drive zero from each load until the datapath has settled
        dac_re = datapath.delayed(y_re, datapath.DAC_LATENCY)
        dac_im = datapath.delayed(y_im, datapath.DAC_LATENCY)
        self.transient_samples = 0
        for low, high in pps.transient_indices():
            self.transient_samples += int(np.count_nonzero(dac_re[8 * low:8 * high] | dac_im[8 * low:8 * high]))
            dac_re[8 * low:8 * high] = 0
            dac_im[8 * low:8 * high] = 0
        dac_re, dac_im = pps.to_cycle_axis(dac_re, dac_im)
        self.dac_re, self.dac_im = dac_re[:4 * self.cycles], dac_im[:4 * self.cycles]

        # Run the converters and the loopback tap on the cycle axis
        samples = 8 * self.indices
        noise_re, noise_im, noise_ovr = (self._extend(part, samples) for part in self.noise)
        settings = self.converter
        self.glitches = tone_glitches(settings, control, self.tones)
        self.plants = converter_plants(settings, control, self.tones, self.cycles)
        glitch_re, glitch_im = glitch_samples(self.glitches, samples)
        adc_re, adc_im, adc_ovr = datapath.converter_port(dac_re, dac_im, settings["delay"], settings["gain_re"],
                                                          settings["gain_im"], noise_re, noise_im, noise_ovr,
                                                          glitch_re, glitch_im, taps=settings.get("taps"),
                                                          plants=self.plants)
        self.glitch_re, self.glitch_im = glitch_re, glitch_im
        self.adc_re, self.adc_im, self.adc_ovr = adc_re, adc_im, adc_ovr
        loop_re = datapath.delayed(dac_re, datapath.LOOPBACK_LATENCY - datapath.DAC_LATENCY)
        loop_im = datapath.delayed(dac_im, datapath.LOOPBACK_LATENCY - datapath.DAC_LATENCY)

        # Run the front end and the analysis bank on the generator-index axis
        loop_re, loop_im, adc_re, adc_im, adc_ovr = pps.to_index_axis(loop_re, loop_im, adc_re, adc_im, adc_ovr)
        fe_control, iq_gain, iq_phase = control.frontend_by_index()
        skip = {load["first"] - 1 for load in pps.loads}
        x2_re, x2_im, over, dc_re, dc_im = datapath.front_end(loop_re, loop_im, adc_re, adc_im, adc_ovr,
                                                              fe_control, iq_gain, iq_phase, skip=skip)
        self.over = over
        self.dc_re, self.dc_im = dc_re, dc_im
        self.fe_control = fe_control
        ya_re, ya_im, flagged = datapath.analysis(x2_re, x2_im, over, prototype, offsets=pps.offsets(control.indices))
        self.analysis_re, self.analysis_im, self.analysis_over = ya_re, ya_im, flagged
        over_groups = np.nonzero(over.reshape(-1, 4).any(axis=1))[0]
        self.over_cycles = np.unique(pps.cycle_of_group(over_groups))
        say(f"analysis: {int((self.over_cycles < self.cycles).sum())} over-range cycles")

        self._sideband()
        self._windows(say)
        self.loop_run = LoopRun(self, requests).run()

    # Run the crest meter and rank the candidates of every search
    def _meter(self, clipped):
        self._previous_reports = [(report.cycle, report.time, report.result)
                                  for report in getattr(self, "crest_reports", [])]
        self.crest_reports = meter.reports(self.control, self.yr_re, self.yr_im, clipped)
        self.search_outcomes = meter.rank(self.control.search.runs, self.crest_reports)
        self.crest_registers = meter.CrestRegisters(self.crest_reports, self.control.crest_writes,
                                                    self.search_outcomes)

    def _extend(self, values, samples):
        out = np.zeros(samples, dtype=values.dtype)
        count = min(samples, len(values))
        out[:count] = values[:count]
        return out

    # Map sideband bits to demodulator indices
    def _sideband(self):
        control = self.control
        size = self.indices + 512
        g = np.arange(self.indices)
        clip = np.zeros(self.indices, dtype=bool)
        clip[4:] |= self.csum_clip[:-4]
        clip[12:] |= self.synth_clip[:-12]
        target = g + control.delay_at
        self.clip_demod = np.zeros(size, dtype=bool)
        self.abort_demod = np.zeros(size, dtype=bool)
        self.clip_demod[target[clip]] = True
        self.abort_demod[target[control.sideband_abort]] = True
        control.pps.mask_sideband(self.clip_demod, self.abort_demod)

    def _windows(self, say):
        control = self.control
        self.completed = []
        sequence = 0
        for number, window in enumerate(control.windows):
            if window.kind != "finish":
                continue
            first = window.start + window.delay
            end = window.end + window.delay
            if end + FLAG_SETTLE + 8 >= self.indices:
                continue
            window.sequence = sequence
            sequence += 1
            values_i, values_q, saturated = demodulate(control, window, self.analysis_re, self.analysis_im)
            following = control.windows[number + 1] if number + 1 < len(control.windows) else None
            next_start = None
            after_land = False
            if following is not None and following.start == window.end:
                next_start = following.first
                after_land = following.land
            flags = window_flags(first, end, window.first, next_start, self.analysis_over, self.clip_demod,
                                 self.abort_demod)
            flags |= control.pps.open_flags(end)
            drain = control.pps.cycle_of(end + FLAG_SETTLE)
            self.completed.append({"window": window, "first": first, "end": end, "flags": flags,
                                   "i": values_i, "q": values_q, "saturated": saturated, "after_land": after_land,
                                   "drain": drain, "request": drain + self.tones // 2 + TRACK_LEAD,
                                   "offsets": np.zeros(self.tones, dtype=np.int64),
                                   "retune": np.zeros(self.tones, dtype=bool)})
            if len(self.completed) % 16 == 0:
                say(f"demodulator: {len(self.completed)} windows")
        say(f"demodulator: {len(self.completed)} completed windows")

    def _build_frames(self):
        for entry in self.completed:
            entry["frame"] = self._frame(entry)
            if sends_events(entry):
                state = entry["capture"]
                entry["event_frame"] = capture.event_frame_bytes(event_header(entry), state["events"], state["lost"],
                                                                 state["vetoed"], state["triggers"], self.tones)

    def _frame(self, entry, monitor_flags=0):
        window = entry["window"]
        return frame_bytes(window.sequence, window, self.tones, entry["flags"], entry["i"], entry["q"],
                           entry["saturated"], monitor_flags, entry["offsets"], entry["retune"])

    # Compute physical truth without the flag rules
    def _lags(self, first=None, end=None):
        """Converter-sample lags from the synthesis output to the front end, for the input selects in
        effect over the analysis inputs of demodulator indices first to end - 1 (whole run by default)."""
        control = self.fe_control
        if first is not None:
            offset = datapath.ANALYSIS_LATENCY
            control = control[max(first - offset - 16, 0):max(end - offset, 1)]
        select = set((control & 3).tolist())
        lags = set()
        if select & {1, 2}:
            lags.add(datapath.LOOPBACK_LATENCY)
        if select & {0, 2} and (self.converter["gain_re"] or self.converter["gain_im"]):
            lags.add(datapath.DAC_LATENCY + self.converter["delay"])
            if self.converter.get("taps") is not None:
                lags.add(datapath.DAC_LATENCY + self.converter["delay"] + len(self.converter["taps"][0]) - 1)
        return sorted(lags)

    def _truth(self):
        control = self.control
        size = self.indices + 512
        offset = datapath.ANALYSIS_LATENCY

        # Spread over-range samples
        samples = np.nonzero(self.over)[0]
        reached_ovr = cover(-(-samples // 8) + offset, (samples + 127) // 8 + offset, size)

        # Spread saturations through both banks
        reached_clip = {}
        wide = self.csum_clip | self.v_clip
        narrow = self.synth_clip & ~self.v_clip
        for lag in self._lags():
            reached_clip[lag] = np.zeros(size, dtype=bool)
            for marks, span in ((wide, 127), (narrow, 7)):
                g = np.nonzero(marks)[0]
                low = -(-(8 * g + lag) // 8) + offset
                high = (8 * g + span + lag + 127) // 8 + offset
                reached_clip[lag] |= cover(low, high, size)

        # Label generator indices by epoch, -1 while idle
        epoch_of = np.full(self.indices, -1, dtype=np.int64)
        running = control.window_of >= 0
        epochs = np.array([window.epoch for window in control.windows] or [0], dtype=np.int64)
        epoch_of[running] = epochs[control.window_of[running]]

        for entry in self.completed:
            first, end = entry["first"], entry["end"]
            entry["truth_ovr"] = int(reached_ovr[first:end].any())
            lags = self._lags(first, end)
            entry["truth_clip"] = int(any(reached_clip[lag][first:end].any() for lag in lags))
            mixed = False
            for lag in lags:
                low = (8 * (first - offset) - 127 - lag) // 8 - 15
                high = (8 * (end - 1 - offset) - lag) // 8
                span = epoch_of[max(low, 0):high + 1]
                mixed |= low < 0 or bool((span != entry["window"].epoch).any())
            entry["truth_reconf"] = int(mixed)

    # Model the output FIFO and drops
    def _frames_out(self):
        """Bracket the output path between an early and a late timing. A frame is sent or dropped for
        certain only when both agree. The early timing starts a frame as soon as it can be read and drops it
        when the next window finishes, the late one starts it 96 cycles later, writes one tone a cycle, and
        drops it only 96 cycles after the next frame can be read. Under both, a frame waits only until the
        last beat of the frame before it has left the FIFO (see OutputStream). Event frames follow the window
        frame of their window and are dropped by the bank rule under each timing."""
        ready = self.ready if self.ready is not None else np.ones(self.cycles, dtype=bool)
        ready_cycles = np.nonzero(ready)[0]
        early = self._output(ready_cycles, late=False)
        late = self._output(ready_cycles, late=True)
        for number, entry in enumerate(self.completed):
            entry["output"] = self._outcome(entry, early[("window", number)], late[("window", number)])
            late_done = late[("window", number)][1]
            entry["monitor_by"] = late_done if late_done >= 0 else self.cycles
            if ("events", number) in early:
                entry["event_output"] = self._outcome(entry, early[("events", number)], late[("events", number)])
                entry["event_timing"] = (early[("events", number)], late[("events", number)])

    def _outcome(self, entry, early, late):
        (early_state, early_done), (late_state, late_done) = early[:2], late[:2]
        if early_state == late_state == "suppressed":
            return "suppressed"
        if early_state == late_state == "sent" and min(early_done, late_done) >= 0 \
                and 2 * entry["end"] + 4000 <= self.cycles:
            return "sent"
        if early_state == late_state == "dropped":
            return "dropped"
        return "uncertain"

    def _output(self, ready_cycles, late):
        """One timing of the output path. Returns (state, cycle, start, bank free) for every frame, keyed by kind
        and window: the cycle of the last beat for a sent frame, of the dropping drain for a dropped event frame."""
        results = {}
        free_at = 0
        stream = OutputStream(ready_cycles, late)
        entries = self.completed
        delay = OUTPUT_LATE if late else 0
        banks = [number for number, entry in enumerate(entries) if sends_events(entry)]
        bank_free = {}
        decided = set()
        for number, entry in enumerate(entries):
            ready = entry["request"] + 1 + delay

            # Window frame
            start = max(ready, free_at)
            if suppressed(entry):
                # The records still pass the monitor, which the late timing lets hold the output path.
                done = start + self.tones + OUTPUT_LATE if late else start
                free_at = done + 1 if late else free_at
                results[("window", number)] = ("suppressed", done, start, None)
            else:
                dropped = False
                if number + 1 < len(entries):
                    following = entries[number + 1]
                    deadline = following["request"] + 1 + delay if late else 2 * following["end"]
                    dropped = start > deadline
                if dropped:
                    results[("window", number)] = ("dropped", start, start, None)
                else:
                    done, free_at = stream.send(start, frame_beats(self.tones, entry["window"].track), self.tones)
                    results[("window", number)] = ("sent", done if done < self.cycles else -1, start, None)
            if not sends_events(entry):
                continue

            # Event frame, unless a later drain finds no free bank before it starts
            start = max(ready, free_at)
            beats = capture.event_frame_beats(len(entry["capture"]["events"]))
            dropped_at = None
            for later in banks:
                if later <= number or later in decided:
                    continue
                cycle = entries[later]["drain"]
                if cycle >= start:
                    break
                decided.add(later)
                taken = sum(1 for other in banks if other < later
                            and (other >= number or bank_free.get(other, 0) > cycle))
                if taken >= EVENT_BANKS:
                    dropped_at = cycle
                    break
            if dropped_at is not None:
                results[("events", number)] = ("dropped", dropped_at, start, None)
                continue
            done, free_at = stream.send(start, beats, beats)
            bank_free[number] = start + beats + (OUTPUT_LATE if late else 0)
            results[("events", number)] = ("sent", done if done < self.cycles else -1, start, bank_free[number])
        return results

    # Run the monitor over the frames that reach it
    def _monitor(self):
        """A dropped frame never reaches the monitor. After a frame that may or may not have been dropped
        the monitor state is unknown, so later frames with the monitor enabled are left unchecked."""
        quality = QualityMonitor(self.tones)
        self.glitch_spans = []
        self.monitor_open_from = 1 << 62
        observed = observed_writes(self.control.accesses)
        unknown_after = None
        for entry in self.completed:
            if entry["output"] == "dropped":
                continue
            window = entry["window"]
            low = entry["request"] + 1 - MONITOR_SLACK
            high = entry["monitor_by"]
            flags = entry["flags"] | (entry["saturated"].astype(np.int64) << 3) | (entry["retune"].astype(np.int64) << 7)
            pulse = entry.get("pulse") if "monitor" in self.pulse_gates else None

            # Leave the records to the run from the first frame that an observed write may reach
            if observed:
                candidates = candidate_settings(self.control.monitor_changes, low, high, window.sequence, observed)
                if len(candidates) > 1 or unknown_after is not None:
                    self.monitor_open_from = min(self.monitor_open_from, low)
                if self.monitor_open_from <= low:
                    if window.track:
                        raise ValueError(f"frame {window.sequence} has record format 1, whose records the model "
                                         f"cannot leave open for an observed monitor write")
                    entry["frame_text"] = open_frame_text(entry["frame"], flags, candidates, pulse)
                    continue
            settings = monitor_settings(self.control.monitor_changes, low, high, window.sequence)
            values_i, values_q, merged, events = quality.frame(window.epoch, entry["i"], entry["q"], flags, settings,
                                                               pulse)
            if settings.enable and unknown_after is not None:
                entry["output"] = "uncertain"
                entry["unpredictable"] = True
            if entry["output"] == "uncertain" and unknown_after is None:
                unknown_after = window.sequence
            if not settings.enable:
                continue
            entry["i"] = np.array(values_i, dtype=np.int64)
            entry["q"] = np.array(values_q, dtype=np.int64)
            entry["monitor_flags"] = np.array(merged, dtype=np.int64) & 0x70
            entry["glitches"] = events
            entry["frame"] = self._frame(entry, entry["monitor_flags"])
            self.glitch_spans.append((low, high + self.tones + 10, events))

    def _counters(self):
        """Every counted event as the span of cycles in which it can be counted."""
        control = self.control
        events = {name: [] for name in COUNTERS}
        pps = control.pps
        self.dropped_clips = {}
        for name, marks, kind in (("CSUM_CLIPS", self.raw_csum_clip, "csum"),
                                  ("SYNTH_CLIPS", self.raw_synth_clip, "synth")):
            counted, self.dropped_clips[name] = pps.clip_events(marks, kind)
            events[name] = [(cycle, cycle) for cycle in counted]
        events["OVERRANGES"] = [(cycle, cycle) for cycle in (self.over_cycles + 8).tolist()]
        for window in control.windows:
            if window.kind == "abort":
                events["ABORTS"].append((2 * (window.end + window.delay),) * 2)
        events["ABORTS"] += [(cycle, cycle) for cycle in control.pps.discards]
        for entry in self.completed:
            if entry["saturated"].any():
                events["SATURATIONS"].append((2 * entry["end"], entry["request"]))
        for low, _, count in self.glitch_spans:
            events["GLITCHES"] += [(low, low)] * count
        events["TRACK_LANDINGS"] = [(pps.cycle_of(g),) * 2 for g in control.track_landings]
        for name in COUNTED + CAPTURE_COUNTED:
            events[name] = list(self.loop_run.events[name])
        self._capture_counters(events)

        # Count a drop when the next window completes, and leave reads after an open outcome unchecked.
        self.drops_open_from = 1 << 62
        for entry, following in zip(self.completed, self.completed[1:] + [None]):
            if following is not None:
                decided = (2 * following["end"], following["request"] + 1 + OUTPUT_LATE)
            else:
                decided = (1 << 62, 1 << 62)
            if entry["output"] == "dropped":
                events["DROPS"].append(decided)
            elif entry["output"] == "uncertain" and following is not None:
                self.drops_open_from = min(self.drops_open_from, decided[0])
        self.counter_spans = {name: np.array(sorted(values), dtype=np.int64).reshape(-1, 2)
                              for name, values in events.items()}
        self.counter_events = {name: spans[:, 0] for name, spans in self.counter_spans.items()}

    def _capture_counters(self, events):
        """Sent and vetoed events count as their frame is read from its bank, and a drop at the drain that finds
        no free bank. A frame whose fate is open leaves those counters unchecked from its earliest start."""
        self.capture_open_from = {name: 1 << 62 for name in ("CAPTURE_EVENTS", "CAPTURE_VETOED", "CAPTURE_DROPS")}
        for entry in self.completed:
            if "event_output" not in entry:
                continue
            state = entry["capture"]
            (early_state, early_cycle, early_start, _), (late_state, late_cycle, late_start, late_free) = \
                entry["event_timing"]
            outcome = entry["event_output"]
            if outcome == "dropped":
                events["CAPTURE_DROPS"].append((min(early_cycle, late_cycle), max(early_cycle, late_cycle)))
            elif early_state == late_state == "sent":
                span = (early_start, late_free)
                events["CAPTURE_EVENTS"] += [span] * len(state["events"])
                events["CAPTURE_VETOED"] += [span] * state["vetoed"]
            else:
                first = min(early_start if early_state == "sent" else early_cycle,
                            late_start if late_state == "sent" else late_cycle)
                for name in self.capture_open_from:
                    self.capture_open_from[name] = min(self.capture_open_from[name], first)

    def counter_value(self, name, cycle, guard=100):
        """Events counted by the read completing in cycle, and whether the value is certain."""
        spans = self.counter_spans.get(name, np.zeros((0, 2), dtype=np.int64))
        first, last = spans[:, 0], spans[:, 1]
        clears = [c for c in self.control.counter_clears[name] if c < cycle]
        start = max(clears) if clears else -1
        edges = [start, cycle] if start >= 0 else [cycle]
        certain = not any(np.any((first - guard <= edge) & (edge <= last + guard)) for edge in edges)
        if name == "GLITCHES":
            certain = certain and not any(count and low - guard <= edge <= high + guard
                                          for low, high, count in self.glitch_spans for edge in edges)
        if name == "DROPS" and cycle + guard >= self.drops_open_from:
            certain = False
        if name == "GLITCHES" and cycle + guard >= self.monitor_open_from:
            certain = False
        if cycle + guard >= self.capture_open_from.get(name, 1 << 62):
            certain = False
        count = int(((first > start) & (last <= cycle)).sum())
        return min(count, 0xFFFFFFFF), certain

    def _resolve_reads(self):
        for access in self.control.accesses:
            if not access.deferred:
                continue
            name = access.deferred
            if name in COUNTERS:
                if name == "FRAMES":
                    access.mask = 0
                    access.reason = "depends on the output timing"
                    continue
                value, certain = self.counter_value(name, access.cycle + 1)
                access.read_data = value
                if not certain:
                    access.mask = 0
                    access.reason = "counter event nearby"
            elif name == "REGION":
                access.read_data = self.loop_run.reads[id(access)]
                if not self.loop_run.certain[id(access)]:
                    access.mask = 0
                    access.reason = "the loop takes a window while the access may wait"
            elif name == "CAPTURE_REGION":
                access.read_data = self.loop_run.reads[id(access)]
                if not self.loop_run.certain[id(access)]:
                    access.mask = 0
                    access.reason = "capture takes a window while the access may wait"
            elif name == "CAPTURE_STATUS":
                m = self.control.pps.index_of(access.cycle + 1)
                access.read_data = self.control.capture_shown(m)
                if any(abs(m - change) <= READ_GUARD for change in self.control.capture_status_changes()):
                    access.mask = 0
                    access.reason = "capture setting lands nearby"
            elif name == "TRACK_STATUS":
                access.read_data |= self.loop_run.reads[id(access)]
                if not self.loop_run.certain[id(access)]:
                    access.mask &= ~2
                    access.reason = "the loop changes nearby"
            elif name in CREST_REGISTERS:
                access.read_data = self.crest_registers.read(name, access.cycle + 1)
                if name == "SEARCH_STATUS":
                    changes = [change for run in self.control.search.runs for change in (run.go, run.until)
                               if change is not None]
                    if any(abs(access.cycle + 1 - change) <= 2 * READ_GUARD for change in changes):
                        access.mask &= ~7
                        access.reason = "search starts or ends nearby"
            elif name in ("DC_RE", "DC_IM"):
                m = self.control.pps.index_of(access.cycle + 1)
                values = self.dc_re if name == "DC_RE" else self.dc_im
                access.read_data = int(values[min(m, len(values) - 1)]) & 0xFFFFFFFF
                if m == 0 or m + 2 >= len(values) or values[m - 1] != values[m] or values[m] != values[m + 2]:
                    access.mask = 0
                    access.reason = "estimate moving"
