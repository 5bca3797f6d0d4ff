#!/usr/bin/env python3
# Stimulus and expected files for one case
import argparse
import copy
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tbx_model import BlockModel, joint_period  # noqa: E402
from tbx_model.case import expand_tracking, load_case  # noqa: E402
from tbx_model.channel_gain import CENTRE, measured_gains  # noqa: E402
from tbx_model.capture import BOTH, EVENTS, WINDOWS  # noqa: E402
from tbx_model.control import (CAPTURE_COUNTERS, CAPTURE_PAGE, CAPTURE_REGION, CREST_PAGE,  # noqa: E402
                                CREST_REGISTERS, NAMES, REGISTERS, TABLE_BANK_STRIDE, TABLE_BASE, Access)
from tbx_model.excite import SQUARE  # noqa: E402
from tbx_model.pairs import square_collisions  # noqa: E402
from tbx_model.model import PULSE_GATES  # noqa: E402
from tbx_model.monitor import GLITCH, SUBSTITUTED  # noqa: E402
from tbx_model.noise import ready_pattern  # noqa: E402
from tbx_model.plant import write_plants, write_pulses  # noqa: E402

FINAL_COUNTERS = ("CSUM_CLIPS", "SYNTH_CLIPS", "OVERRANGES", "ABORTS", "SATURATIONS")
FINAL_READ_SPACING = 4
GAIN_TOLERANCE = 0.05
GAIN_SEPARATION = 0.1


class CaseError(Exception):
    pass


def describe(access):
    name = NAMES.get(access.address, f"0x{access.address:04X}")
    return f"{'write' if access.write else 'read'} {name} at cycle {access.cycle}"


# Compare the case's stated outcomes with the model
def check_expectations(accesses):
    problems = []
    for access in accesses:
        source = access.source
        if "error" in source and bool(source["error"]) != bool(access.error):
            problems.append(f"{describe(access)}: case expects error={int(bool(source['error']))}, "
                            f"model gives {access.error} ({access.reason or 'accepted'})")
        if not access.write and "mask" in source:
            access.mask &= int(source["mask"], 0) if isinstance(source["mask"], str) else int(source["mask"])
        if not access.write and "expect" in source:
            expected = int(source["expect"], 0) if isinstance(source["expect"], str) else int(source["expect"])
            if access.mask == 0:
                print(f"  note: {describe(access)} is left unchecked ({access.reason or 'masked by the case'})")
            elif (expected ^ access.read_data) & access.mask:
                problems.append(f"{describe(access)}: case expects 0x{expected:08X}, model gives "
                                f"0x{access.read_data:08X} under mask 0x{access.mask:08X}")
    if problems:
        raise CaseError("case disagrees with the model:\n  " + "\n  ".join(problems))


# Measure the channel gains against a plain delay
def check_channel_gains(case, accesses, ready, model, say):
    converter = case["converter"]
    plain = {key: value for key, value in converter.items() if key not in ("taps", "channel_gains")}
    plain["delay"] = converter["delay"] + CENTRE
    reference = BlockModel(case["tones"], case["cycles"], accesses, plain, ready=ready, seed=case["seed"],
                           progress=None).run()
    measured, windows = measured_gains(model.completed, reference.completed, case["tones"])
    nominal = np.array([complex(float(re), float(im)) for re, im in converter["channel_gains"]])
    error = np.abs(measured - nominal)
    say(f"  channel gains over {windows} clean windows, measured against a plain delay of {plain['delay']} samples:")
    for channel in range(len(nominal)):
        say(f"    channel {channel:2d}: set {nominal[channel]:.3f}, measured {measured[channel]:.3f}, "
            f"error {error[channel]:.4f}")
    distance = np.abs(measured[:, None] - measured[None, :]) + np.eye(len(measured)) * 1e9
    say(f"  channel gains: worst error {error.max():.4f}, closest pair {distance.min():.3f} apart")
    if error.max() > GAIN_TOLERANCE:
        raise CaseError(f"channel gain of channel {int(error.argmax())} is off by {error.max():.4f}, "
                        f"more than {GAIN_TOLERANCE}")
    if distance.min() < GAIN_SEPARATION:
        raise CaseError(f"two channels have gains only {distance.min():.3f} apart, less than {GAIN_SEPARATION}")


def port_words(samples_re, samples_im, cycles):
    """32 hex digits a cycle in port layout: lane 3 first, imaginary part above real."""
    words = np.zeros((cycles, 8), dtype=np.uint16)
    for lane in range(4):
        words[:, 2 * (3 - lane)] = (samples_im[lane::4][:cycles] & 0xFFFF).astype(np.uint16)
        words[:, 2 * (3 - lane) + 1] = (samples_re[lane::4][:cycles] & 0xFFFF).astype(np.uint16)
    return words.astype(">u2").tobytes().hex()


def write_noise(path, noise, cycles):
    noise_re, noise_im, noise_ovr = noise
    text = port_words(noise_re, noise_im, cycles)
    over = noise_ovr[:4 * cycles].reshape(cycles, 4).astype(np.int64) @ np.array([1, 2, 4, 8])
    with open(path, "w") as handle:
        for cycle in range(cycles):
            handle.write(f"{text[32 * cycle:32 * cycle + 32]} {over[cycle]:x}\n")


def write_dac(path, model, cycles):
    text = port_words(model.dac_re, model.dac_im, cycles)
    with open(path, "w") as handle:
        for cycle in range(cycles):
            handle.write(text[32 * cycle:32 * cycle + 32] + "\n")


# Outcome of each frame kind in kinds.txt
FRAME_KINDS = {"sent": "expected", "uncertain": "maybe", "dropped": "dropped", "suppressed": "suppressed"}
SELECT_NAMES = {WINDOWS: "WINDOWS", BOTH: "BOTH", EVENTS: "EVENTS"}


def frame_kind(outcome, unpredictable=False):
    if outcome is None:
        return "none"
    if unpredictable:
        return "open"
    return FRAME_KINDS[outcome]


def write_kinds(path, model):
    """One line a completed window: sequence number, epoch, capture on or off, output select, and what
    becomes of its window frame and its event frame."""
    with open(path, "w") as handle:
        for entry in model.completed:
            window = entry["window"]
            state = entry.get("capture") or {"on": False, "select": (window.capture >> 4) & 3}
            select = SELECT_NAMES.get(state["select"], str(state["select"]))
            handle.write(f"{window.sequence} {window.epoch} {'on' if state['on'] else 'off'} {select} "
                         f"{frame_kind(entry['output'], entry.get('unpredictable'))} "
                         f"{frame_kind(entry.get('event_output'))}\n")


# Write the plants, their pulses and the ADC words that the converter model must drive
def write_converter_check(out_dir, model, cycles):
    write_plants(os.path.join(out_dir, "plant.txt"), model.plants)
    write_pulses(os.path.join(out_dir, "pulses.txt"), model.plants)
    write_noise(os.path.join(out_dir, "adc.txt"), (model.adc_re, model.adc_im, model.adc_ovr), cycles)


# Report and check what capture did
CAPTURE_TOTALS = ("event_frames", "events", "triggers", "lost", "vetoed", "aborted", "truncated", "coincident",
                  "drops")


def uses_capture(case):
    return bool(case.get("capture")) or any(access.address in CAPTURE_PAGE or access.address in CAPTURE_REGION
                                            for access in case["accesses"])


def writes_crest_page(case):
    return any(access.write and access.address in CREST_PAGE for access in case["accesses"])


# Refuse square-mode windows whose tone set breaks the pair rule
def square_report(case, model):
    """Every set of tone parameters that a SQUARE window runs with must pass the square-mode pair rule, unless
    the case asks for the collision with square_collisions."""
    control = model.control
    checked = {}
    for window in control.windows:
        if window.excite != SQUARE or window.params in checked:
            continue
        params = control.params[window.params]
        checked[window.params] = square_collisions(params.word, params.modulus, params.enable.astype(bool))
    found = [collision for collisions in checked.values() for collision in collisions]
    squares = sum(window.excite == SQUARE for window in control.windows)
    lines = [f"square windows: {squares}, tone parameter sets checked: {len(checked)}, pair collisions: {len(found)}"]
    if not squares:
        lines = []
    if found and not case["square_collisions"]:
        first = found[0]
        raise CaseError(f"a SQUARE window runs a tone set that breaks the square-mode pair rule: {len(found)} "
                        f"collisions, the first tone {first.source} harmonic {first.excitation} onto tone "
                        f"{first.victim} reference harmonic {first.reference}; set square_collisions to run it")
    if case["square_collisions"] and not found:
        raise CaseError("the case asks for a square-mode collision, but no SQUARE window has one")
    return lines


def quiet_run(case, accesses, ready, sources):
    """Completed windows by sequence number of a run with the source tones disabled in every table write."""
    quiet = copy.deepcopy(accesses)
    for access in quiet:
        offset = access.address - TABLE_BASE
        if access.write and 0 <= offset < 2 * TABLE_BANK_STRIDE and offset % 8 == 4:
            if (offset % TABLE_BANK_STRIDE) // 8 in sources:
                access.data &= ~0x10
    without = BlockModel(case["tones"], case["cycles"], quiet, case["converter"], ready=ready, seed=case["seed"],
                         progress=None, pps=case["pps"]).run()
    return {entry["window"].sequence: entry for entry in without.completed}


# Measure what each square-mode collision adds to its victim
def square_pickup(case, accesses, ready, model):
    """For a case that asks for collisions: run the model again with each victim's source tones disabled, and give
    the victim's mean change of I and Q over the windows without over-range or clip flags in either run. A window
    with the reconfiguration flag is counted, because both runs share every landing, but its samples from before
    the start or the landing carry less of the pickup."""
    if not case["square_collisions"]:
        return []
    control = model.control
    found = {}
    for window in control.windows:
        if window.excite != SQUARE:
            continue
        params = control.params[window.params]
        for collision in square_collisions(params.word, params.modulus, params.enable.astype(bool)):
            if collision.source != collision.victim:
                found.setdefault(collision.victim, set()).add((collision.source, collision.excitation,
                                                               collision.reference))
    lines = []
    runs = {}
    for victim, pairs in sorted(found.items()):
        sources = frozenset(source for source, _, _ in pairs)
        if sources not in runs:
            runs[sources] = quiet_run(case, accesses, ready, sources)
        pairs_of = runs[sources]
        used = [entry for entry in model.completed
                if entry["window"].excite == SQUARE and not entry["flags"] & 3 and not entry["saturated"][victim]
                and entry["window"].sequence in pairs_of and not pairs_of[entry["window"].sequence]["flags"] & 3]
        named = ", ".join(f"tone {source} (n {n}, m {m})" for source, n, m in sorted(pairs))
        if not used:
            lines.append(f"square pickup on tone {victim} from {named}: no window to measure it")
            continue
        changes = [complex(entry["i"][victim] - pairs_of[entry["window"].sequence]["i"][victim],
                           entry["q"][victim] - pairs_of[entry["window"].sequence]["q"][victim]) for entry in used]
        mean = sum(changes) / len(changes)
        flagged = sum(1 for entry in used if entry["flags"] & 4)
        lines.append(f"square pickup on tone {victim} from {named}: I {mean.real:+.1f}, Q {mean.imag:+.1f} "
                     f"over {len(used)} windows ({flagged} with the reconfiguration flag)")
    return lines


def crest_report(model):
    lines = [f"crest reports: {len(model.crest_reports)}"]
    if model.crest_reports:
        peaks = [report.result.peak for report in model.crest_reports]
        lines.append(f"crest peaks: lowest {min(peaks)}, highest {max(peaks)}")
    for outcome in model.search_outcomes:
        run = outcome["run"]
        ranked = " ".join(f"{number}:{report.result.saturations}/{report.result.peak}"
                          for number, report in outcome["ranked"])
        lines.append(f"search {run.number}: GO at cycle {run.go}, {run.count} candidates from seed {run.base}, "
                     f"measured (sats/peak) {ranked or 'none'}, best {outcome['best']}, {run.outcome}")
    return lines


def capture_totals(model):
    """Totals over the drained windows, whatever became of their frames, and the event frames dropped for certain."""
    totals = dict.fromkeys(CAPTURE_TOTALS, 0)
    for entry in model.completed:
        state = entry.get("capture")
        if state is None:
            continue
        for name in ("triggers", "lost", "vetoed", "aborted", "truncated"):
            totals[name] += state[name]
        totals["coincident"] += int(state["coincident"])
        if "event_output" in entry:
            totals["event_frames"] += 1
            totals["events"] += len(state["events"])
            totals["drops"] += entry["event_output"] == "dropped"
    return totals


def capture_report(case, model):
    totals = capture_totals(model)
    lines = [f"capture {name.replace('_', ' ')}: {value}" for name, value in totals.items()]
    spec = case.get("capture_expect") or {}
    problems = []
    for key, bound in spec.items():
        name, _, side = key.rpartition("_")
        if name in totals and side in ("min", "max"):
            value = totals[name]
            if (side == "min" and value < int(bound)) or (side == "max" and value > int(bound)):
                problems.append(f"capture {name.replace('_', ' ')}: {value}, expected {side} {bound}")
        elif key in ("event_tones", "quiet_tones"):
            counts = {}
            for entry in model.completed:
                if "event_output" not in entry:
                    continue
                for event in entry["capture"]["events"]:
                    counts[event.tone] = counts.get(event.tone, 0) + 1
            for tone in bound:
                seen = counts.get(int(tone), 0)
                lines.append(f"tone {tone}: {seen} events sent")
                if (key == "event_tones") != (seen > 0):
                    problems.append(f"tone {tone} has {seen} events, expected "
                                    f"{'some' if key == 'event_tones' else 'none'}")
        elif key == "events_dropped_in_epoch":
            outcomes = [entry["event_output"] for entry in model.completed
                        if entry["window"].epoch == int(bound) and "event_output" in entry]
            lines.append(f"event frames of epoch {bound}: {len(outcomes)}, {outcomes.count('dropped')} dropped")
            if not outcomes or outcomes.count("dropped") != len(outcomes):
                problems.append(f"epoch {bound} has {len(outcomes)} event frames, {outcomes.count('dropped')} of them "
                                f"dropped for certain, expected every one")
        elif key == "no_track_landing_from":
            landings = [g for g in model.control.track_landings if 2 * g >= int(bound)]
            lines.append(f"tracking landings from cycle {bound}: {len(landings)}")
            if landings:
                problems.append(f"tracking landings at generator index {' '.join(map(str, landings))}, expected none "
                                f"from cycle {bound}")
        else:
            problems.append(f"unknown capture_expect field {key}")
    if problems:
        raise CaseError("capture does not do what the case states:\n  " + "\n  ".join(problems))
    return lines


# Marks that a pulse gate keeps from each unit, keyed by window sequence number and tone
def loop_marks(model):
    marks = {"outlier": set(), "re-acquisition": set(), "tracking landing": set()}
    for entry in model.completed:
        sequence = entry["window"].sequence
        for name, key in (("outlier", "outliers"), ("re-acquisition", "reacquires")):
            for tone in np.nonzero(entry.get(key, ()))[0].tolist():
                marks[name].add((sequence, tone))
    marks["tracking landing"] = set(model.control.track_landings)
    return marks


def monitor_marks(model):
    marks = {"glitch flag": set(), "substitution": set()}
    for entry in model.completed:
        if "monitor_flags" not in entry or entry.get("pulse") is None:
            continue
        sequence = entry["window"].sequence
        for tone in np.nonzero(entry["pulse"])[0].tolist():
            bits = int(entry["monitor_flags"][tone])
            if bits & GLITCH:
                marks["glitch flag"].add((sequence, tone))
            if bits & SUBSTITUTED:
                marks["substitution"].add((sequence, tone))
    return marks


GATE_MARKS = {"loop": loop_marks, "monitor": monitor_marks}


def describe_marks(marks):
    return ", ".join(f"{len(found)} {name}{'s' if len(found) != 1 else ''}" for name, found in marks.items())


# Run the model again without each pulse gate that the case names, and refuse the case unless the gate matters
def check_pulse_gates(case, accesses, ready, model):
    """The case must give the gate something to hold back: the run without it predicts at least one mark that
    the gated run does not. For the monitor only marks on pulse records count."""
    names = case.get("pulse_gate_checks") or []
    unknown = [name for name in names if name not in GATE_MARKS]
    if unknown:
        raise CaseError(f"unknown pulse gate {' '.join(map(str, unknown))} in pulse_gate_checks, "
                        f"expected {' or '.join(PULSE_GATES)}")
    lines = []
    for name in names:
        gates = tuple(gate for gate in PULSE_GATES if gate != name)
        ungated = BlockModel(case["tones"], case["cycles"], copy.deepcopy(accesses), case["converter"], ready=ready,
                             seed=case["seed"], progress=None, pps=case["pps"], pulse_gates=gates).run()
        gated_marks = GATE_MARKS[name](model)
        ungated_marks = GATE_MARKS[name](ungated)
        extra = {kind: ungated_marks[kind] - gated_marks[kind] for kind in gated_marks}
        lines.append(f"pulse gate of the {name}: with it {describe_marks(gated_marks)}, without it "
                     f"{describe_marks(ungated_marks)}, {describe_marks(extra)} only without it")
        if not any(extra.values()):
            raise CaseError(f"the {name}'s pulse gate changes nothing in this case: the model without it predicts "
                            f"no {' or '.join(extra)} that the gated run does not, so the case cannot tell the gate "
                            f"from its absence")
    return lines


# Report and check what the loop did
def tracking_report(case, model):
    control = model.control
    loop_run = model.loop_run
    tracked = [entry for entry in model.completed if entry["window"].track]
    lines = [f"tracking passes asked for at cycle: {' '.join(str(r['cycle']) for r in loop_run.requests) or 'none'}",
             f"tracking landings at generator index: {' '.join(map(str, control.track_landings)) or 'none'}",
             f"frames of record format 1: {len(tracked)} of {len(model.completed)}"]
    spec = case.get("tracking") or {}
    plants = {plant.tone: plant for plant in model.plants if plant.tone >= 0}
    problems = []

    # Worst distance between each plant's resonance and its tone
    follow = spec.get("follow")
    if follow:
        first = int(follow["from"])
        for tone, plant in sorted(plants.items()):
            distances = []
            for entry in tracked:
                window = entry["window"]
                if 2 * window.start < first:
                    continue
                middle = 2 * window.start + window.length
                resonance = [offset for cycle, offset in plant.offsets if cycle <= middle][-1]
                distances.append(abs(resonance - int(entry["offsets"][tone])))
            if not distances:
                problems.append(f"tone {tone}: no window of record format 1 from cycle {first}")
                continue
            worst = max(distances)
            lines.append(f"tone {tone}: worst distance to its resonance {worst:.3f} bins over {len(distances)} "
                         f"windows from cycle {first}")
            if worst > float(follow["limit"]):
                problems.append(f"tone {tone} strays {worst:.3f} bins from its resonance, more than "
                                f"{follow['limit']}")

    # Tones that must not move
    still = spec.get("still")
    if still:
        first = int(still["from"])
        for tone in still["tones"]:
            offsets = [int(entry["offsets"][tone]) for entry in tracked if 2 * entry["window"].start >= first]
            moves = sum(1 for before, after in zip(offsets, offsets[1:]) if before != after)
            lines.append(f"tone {tone}: {moves} moves over {len(offsets)} windows from cycle {first}")
            if moves or len(offsets) < int(still["windows"]):
                problems.append(f"tone {tone} moves {moves} times over {len(offsets)} windows from cycle {first}, "
                                f"expected none over at least {still['windows']}")

    # Offsets of the last frame
    final = spec.get("final")
    if final:
        last = tracked[-1] if tracked else None
        for tone, expected in final.items():
            seen = int(last["offsets"][int(tone)]) if last is not None else None
            lines.append(f"tone {tone}: offset {seen} in the last frame of record format 1, expected {expected}")
            if seen != int(expected):
                problems.append(f"tone {tone} ends at offset {seen}, expected {expected}")
    if problems:
        raise CaseError("the loop does not do what the case states:\n  " + "\n  ".join(problems))
    return lines


def generate(case_path, out_dir, quiet=False):
    say = (lambda text: None) if quiet else (lambda text: print(text, flush=True))
    began = time.time()
    case = load_case(case_path)
    tones, cycles = case["tones"], case["cycles"]
    etas, shift = expand_tracking(case, progress=None)
    for tone, eta in sorted(etas.items()):
        say(f"tracking: tone {tone} eta ({eta[0]}, {eta[1]}) with scale shift {shift}")
    accesses = case["accesses"]
    say(f"case {os.path.basename(case_path)}: {tones} tones, {cycles} cycles, {len(accesses)} transfers")

    # Append the counter reads, and ahead of them the crest page in a case that writes it
    final_reads = []
    final_counters = FINAL_COUNTERS + (CAPTURE_COUNTERS if uses_capture(case) else ())
    crest_names = tuple(CREST_REGISTERS) if case["crest_reads"] and writes_crest_page(case) else ()
    final_names = crest_names + (final_counters if case["counter_reads"] else ())
    if final_names:
        first = cycles - FINAL_READ_SPACING * (len(final_names) + 1)
        last_listed = max((access.cycle for access in accesses), default=0)
        if first <= last_listed:
            raise CaseError("no room for the counter reads at the end of the run")
        for number, name in enumerate(final_names):
            final_reads.append(Access(first + FINAL_READ_SPACING * number, False, REGISTERS[name], 0, {}))
    accesses = accesses + final_reads

    # Reject overlapping transfers
    ordered = sorted(accesses, key=lambda access: access.cycle)
    for before, after in zip(ordered, ordered[1:]):
        if after.cycle - before.cycle < 2:
            raise CaseError(f"{describe(after)} starts before {describe(before)} has finished")

    ready = ready_pattern(cycles, case["ready"], case["seed"])
    reference_accesses = copy.deepcopy(accesses)
    model = BlockModel(tones, cycles, accesses, case["converter"], ready=ready, seed=case["seed"],
                       progress=lambda text: say("  " + text), pps=case["pps"])
    model.run()
    check_expectations(model.control.accesses)
    if "channel_gains" in case["converter"]:
        check_channel_gains(case, reference_accesses, ready, model, say)
    gate_lines = check_pulse_gates(case, reference_accesses, ready, model)
    gate_lines += square_pickup(case, reference_accesses, ready, model)
    os.makedirs(out_dir, exist_ok=True)

    # Write bus transfers
    with open(os.path.join(out_dir, "apb.txt"), "w") as handle:
        for access in model.control.accesses:
            kind = "W" if access.write else "R"
            data = access.data if access.write else access.read_data & access.mask
            mask = 0 if access.write else access.mask
            handle.write(f"{access.cycle} {kind} {access.address:04x} {data & 0xFFFFFFFF:08x} "
                         f"{access.error} {mask:08x}\n")

    converter = case["converter"]
    with open(os.path.join(out_dir, "converter.txt"), "w") as handle:
        handle.write(f"delay {converter['delay']}\ngain_re {converter['gain_re']}\ngain_im {converter['gain_im']}\n")
        for glitch in model.glitches:
            handle.write(f"glitch {glitch['sample']} {glitch['length']} {glitch['start_re']} {glitch['start_im']} "
                         f"{glitch['rotor_re']} {glitch['rotor_im']}\n")
        for tap_re, tap_im in zip(*converter.get("taps", ((), ()))):
            handle.write(f"tap {tap_re} {tap_im}\n")
    write_noise(os.path.join(out_dir, "noise.hex"), model.noise, cycles)
    write_converter_check(out_dir, model, cycles)
    with open(os.path.join(out_dir, "ready.txt"), "w") as handle:
        handle.write("\n".join("1" if value else "0" for value in ready) + "\n")
    with open(os.path.join(out_dir, "pps.txt"), "w") as handle:
        for cycle, width in case["pps"]:
            handle.write(f"{cycle} {width}\n")
    say("  stimulus written")

    # Write the DAC words and the counter loads
    write_dac(os.path.join(out_dir, "dac.txt"), model, cycles)
    pps = model.control.pps
    with open(os.path.join(out_dir, "loads.txt"), "w") as handle:
        for low, high in pps.transient_indices():
            handle.write(f"{pps.cycle_of(low)} {pps.cycle_of(high)}\n")

    # Write frames of both kinds in the order they leave, each window frame ahead of its event frame
    sent = [entry for entry in model.completed if entry["output"] == "sent"]
    maybe = [entry for entry in model.completed if entry["output"] == "uncertain" and not entry.get("unpredictable")]
    listed = {"sent": [], "uncertain": []}
    for entry in model.completed:
        sequence = entry["window"].sequence
        if entry["output"] in listed and not entry.get("unpredictable"):
            listed[entry["output"]].append((sequence, 0, entry.get("frame_text") or entry["frame"].hex()))
        if entry.get("event_output") in listed:
            listed[entry["event_output"]].append((sequence, 1, entry["event_frame"].hex()))
    for name, outcome in (("expected.txt", "sent"), ("maybe.txt", "uncertain")):
        with open(os.path.join(out_dir, name), "w") as handle:
            for sequence, _, text in sorted(listed[outcome]):
                handle.write(f"{sequence} {text}\n")
    write_kinds(os.path.join(out_dir, "kinds.txt"), model)
    with open(os.path.join(out_dir, "windows.txt"), "w") as handle:
        for entry in model.completed:
            window = entry["window"]
            handle.write(f"{window.sequence} {window.start} {window.length} {window.delay} {entry['end']} "
                         f"{entry['flags']:x} {entry['truth_ovr']} {entry['truth_clip']} {entry['truth_reconf']} "
                         f"{window.epoch}\n")

    # Write final counters
    uncertain = []
    with open(os.path.join(out_dir, "counters.txt"), "w") as handle:
        for name in final_counters:
            value, certain = model.counter_value(name, cycles)
            handle.write(f"{name} {value}\n")
            if not certain:
                uncertain.append(name)

    # Check the invariant on the model
    violations = [entry["window"].sequence for entry in model.completed
                  if (entry["truth_ovr"] and not entry["flags"] & 1) or (entry["truth_clip"] and not entry["flags"] & 2)
                  or (entry["truth_reconf"] and not entry["flags"] & 4)]
    epochs = sorted({entry["window"].epoch for entry in model.completed})
    lines = [
        f"case: {os.path.basename(case_path)}",
        f"description: {case['description']}",
        f"tones: {tones}",
        f"cycles: {cycles}",
        f"joint period P: {joint_period()}",
        f"window starts: {len(model.control.windows)}",
        f"completed windows: {len(model.completed)}",
        f"aborted windows: {sum(window.kind == 'abort' for window in model.control.windows)}",
        f"frames expected: {len(sent)}",
        f"frames that may be dropped (maybe.txt): {len(maybe)}",
        f"frames dropped: {sum(entry['output'] == 'dropped' for entry in model.completed)}",
        f"landings at generator index: {' '.join(map(str, model.control.landings)) or 'none'}",
        f"epochs of completed windows: {' '.join(map(str, epochs)) or 'none'}",
        f"unchecked counters (event near the end): {' '.join(uncertain) or 'none'}",
        f"windows whose flags miss the physical truth: {' '.join(map(str, violations)) or 'none'}",
        f"unchecked reads: {sum(1 for access in model.control.accesses if not access.write and access.mask == 0)}",
        f"counter loads at cycle: {' '.join(str(load['cycle']) for load in model.control.pps.loads) or 'none'}",
        f"old DAC samples held at zero after a load: {model.transient_samples}",
    ] + tracking_report(case, model) + capture_report(case, model) + gate_lines + square_report(case, model)
    if writes_crest_page(case):
        lines += crest_report(model)
    with open(os.path.join(out_dir, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for line in lines[2:]:
        say("  " + line)
    say(f"  done in {time.time() - began:.1f} s")
    return model


def main():
    parser = argparse.ArgumentParser(description="Write stimulus and expected files for one case.")
    parser.add_argument("case", help="case file (JSON)")
    parser.add_argument("--out", required=True, help="output directory")
    parser.add_argument("--quiet", action="store_true")
    arguments = parser.parse_args()
    try:
        generate(arguments.case, arguments.out, arguments.quiet)
    except (CaseError, ValueError) as error:
        print(f"gen_case: {error}", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
