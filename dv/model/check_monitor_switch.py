#!/usr/bin/env python3
# Monitor settings switch check
import argparse
import copy
import os
import struct
import sys
from dataclasses import dataclass

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tbx_model import BlockModel  # noqa: E402
from tbx_model.case import load_case  # noqa: E402
from tbx_model.fixed import crc32  # noqa: E402
from tbx_model.monitor import (CONTROL_ADDRESS, CONTROL_RESET, RECORD_BYTES, RECORDS_OFFSET,  # noqa: E402
                               SETTINGS_ADDRESS, SETTINGS_MASK, SETTINGS_RESET, QualityMonitor, Settings,
                               observed_writes)
from tbx_model.noise import ready_pattern  # noqa: E402

MONITOR_STAGES = 10
HYPOTHESIS_LIMIT = 256
LONG_STALL = 1000
TRAILER_BYTES = 12
DIAGNOSED_HYPOTHESES = 4
NAMES = {CONTROL_ADDRESS: "MON_CONTROL", SETTINGS_ADDRESS: "MON_SETTINGS"}


class CheckError(Exception):
    pass


@dataclass
class Write:
    cycle: int
    address: int
    data: int
    error: int


@dataclass
class Passage:
    sequence: int
    epoch: int
    first: int
    last: int = -1
    records: int = 0


@dataclass
class RawFrame:
    epoch: int
    header: bytes
    i: list
    q: list
    flags: list


@dataclass
class Change:
    number: int
    cycle: int
    address: int
    data: int
    settings: Settings
    observed: bool = True

    @property
    def label(self):
        return f"write {self.number} ({NAMES[self.address]} 0x{self.data:08x}, completed in cycle {self.cycle})"


@dataclass
class Hypothesis:
    applied: int
    switches: tuple
    monitor: QualityMonitor


class RawModel(BlockModel):
    """The block model without its monitor pass, so every window keeps the demodulators' records."""

    def _monitor(self):
        self.glitch_spans = []
        self.monitor_open_from = 1 << 62


# Read the testbench's logs
def read_writes(path):
    writes = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 5:
                raise CheckError(f"{path} line {number} is not <cycle> <address> <data> <strobe> <pslverr>: {line!r}")
            writes.append(Write(int(fields[0]), int(fields[1], 16), int(fields[2], 16), int(fields[4])))
    return writes


def read_records(path):
    passages = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 4 or fields[1] not in ("first", "last"):
                raise CheckError(f"{path} line {number} is not <cycle> first|last <sequence> <value>: {line!r}")
            cycle, kind, sequence, value = int(fields[0]), fields[1], int(fields[2]), int(fields[3])
            if kind == "first":
                passages.append(Passage(sequence, value, cycle))
            elif not passages or passages[-1].sequence != sequence or passages[-1].last >= 0:
                raise CheckError(f"{path} line {number}: last record of frame {sequence} without its first")
            else:
                passages[-1].last = cycle
                passages[-1].records = value
    return passages


def read_received(path, tones):
    size = RECORDS_OFFSET + RECORD_BYTES * tones + TRAILER_BYTES + 4
    frames = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != 2 or len(fields[1]) != 2 * size:
                raise CheckError(f"{path} line {number} is not <sequence> <{size}-byte frame>")
            sequence = int(fields[0])
            if sequence in frames:
                raise CheckError(f"{path}: frame {sequence} received twice")
            frames[sequence] = bytes.fromhex(fields[1])
    return frames


def settings_changes(writes, observed=None):
    """Accepted monitor writes in order, each with the settings it leaves. A write that leaves them as they
    were is returned separately, because no frame can show it. observed holds the completion cycles of the
    writes whose frame the case leaves to the run, every write when None."""
    control, settings = CONTROL_RESET, SETTINGS_RESET
    current = Settings.from_registers(control, settings)
    changes, unchanged = [], []
    number = 0
    for write in writes:
        if write.address not in NAMES:
            continue
        number += 1
        if write.error:
            continue
        if write.address == CONTROL_ADDRESS:
            control = write.data & 3
        else:
            settings = write.data & SETTINGS_MASK
        after = Settings.from_registers(control, settings)
        change = Change(number, write.cycle, write.address, write.data, after,
                        observed is None or write.cycle in observed)
        if after == current:
            unchanged.append(change)
        else:
            changes.append(change)
        current = after
    return changes, unchanged


def records_of(frame, tones):
    values_i, values_q, flags = [], [], []
    for tone in range(tones):
        offset = RECORDS_OFFSET + RECORD_BYTES * tone
        record_i, record_q = struct.unpack_from("<ii", frame, offset)
        values_i.append(record_i)
        values_q.append(record_q)
        flags.append(frame[offset + 8])
    return values_i, values_q, flags


def frame_from_records(header, values_i, values_q, flags):
    body = bytearray(header)
    for record_i, record_q, flag in zip(values_i, values_q, flags):
        body += struct.pack("<iiB", record_i, record_q, flag)
    body += bytes(TRAILER_BYTES)
    body += struct.pack("<I", crc32(bytes(body)))
    return bytes(body)


# Check the probe against the received frames
def check_passages(passages, raw, received, tones):
    problems = []
    if not passages:
        return ["the record probe never fired, so no frame's entry into the monitor is known"]
    if not received:
        return ["no frame was received"]
    for before, after in zip(passages, passages[1:]):
        if after.sequence <= before.sequence or after.first <= before.last:
            problems.append(f"frame {after.sequence} entered the monitor after frame {before.sequence} out of order")
    for passage in passages:
        if passage.last < 0 or passage.records != tones or passage.last - passage.first != tones - 1:
            problems.append(f"frame {passage.sequence}: {passage.records} records from cycle {passage.first} to "
                            f"{passage.last}, {tones} consecutive ones expected")
        if passage.sequence not in raw:
            problems.append(f"frame {passage.sequence} entered the monitor, the model has no such window")
        elif raw[passage.sequence].epoch != passage.epoch:
            problems.append(f"frame {passage.sequence} entered the monitor with epoch {passage.epoch}, the model's "
                            f"window has epoch {raw[passage.sequence].epoch}")
    probed = {passage.sequence for passage in passages}
    for sequence in sorted(set(received) - probed):
        problems.append(f"frame {sequence} was received but never entered the monitor")
    last = max(received)
    for sequence in sorted(probed - set(received)):
        if sequence < last:
            problems.append(f"frame {sequence} entered the monitor but was not received")
    return problems


def check_frame_fields(raw, received):
    problems = []
    for sequence, frame in sorted(received.items()):
        if sequence not in raw:
            continue
        if frame[:RECORDS_OFFSET] != raw[sequence].header:
            problems.append(f"frame {sequence}: header differs from the model")
        if any(frame[-4 - TRAILER_BYTES:-4]):
            problems.append(f"frame {sequence}: trailer bytes are not zero")
        if crc32(frame[:-4]) != struct.unpack_from("<I", frame, len(frame) - 4)[0]:
            problems.append(f"frame {sequence}: CRC does not match the frame")
    return problems


def spec_frames(changes, passages):
    """Index of the first passage whose first record left the result buffer in cycle c + 1 or later."""
    frames = []
    for change in changes:
        frames.append(next((index for index, passage in enumerate(passages) if passage.first >= change.cycle + 1),
                           None))
    return frames


def earliest_frames(changes, passages):
    """Index of the first passage still inside the monitor when the register takes the write's value. No
    earlier frame can show the write, even from a design that reads its settings late in the pipeline."""
    return [next((index for index, passage in enumerate(passages)
                  if passage.last + MONITOR_STAGES > change.cycle), len(passages)) for change in changes]


def settings_after(changes, applied):
    if applied == 0:
        return Settings.from_registers(CONTROL_RESET, SETTINGS_RESET)
    return changes[applied - 1].settings


def settings_label(changes, applied):
    return "the reset values" if applied == 0 else f"the settings of {changes[applied - 1].label}"


def differing_tones(monitor, frame, seen, settings):
    trial = copy.deepcopy(monitor)
    out_i, out_q, out_flags, _ = trial.frame(frame.epoch, frame.i, frame.q, frame.flags, settings)
    return [tone for tone, expected in enumerate(zip(out_i, out_q, out_flags))
            if expected != (seen[0][tone], seen[1][tone], seen[2][tone])]


def diagnose(hypotheses, changes, available, frame, seen, passage):
    """Say how a frame that no hypothesis explains differs from the settings around it."""
    lines = [f"frame {passage.sequence} (first record in cycle {passage.first}) matches no single setting"]
    for hypothesis in hypotheses[:DIAGNOSED_HYPOTHESES]:
        history = ", ".join(f"write {change.number} at frame {frame_number}" for change, frame_number
                            in zip(changes, hypothesis.switches)) or "no switch yet"
        lines.append(f"  after {history}:")
        candidates = range(max(hypothesis.applied - 1, 0), max(available, hypothesis.applied + 1) + 1)
        misses = {}
        for applied in candidates:
            if applied > len(changes):
                continue
            misses[applied] = differing_tones(hypothesis.monitor, frame, seen, settings_after(changes, applied))
            lines.append(f"    {len(misses[applied])} of {len(frame.i)} records differ from "
                         f"{settings_label(changes, applied)}: tones {misses[applied][:12]}")
        for old, new in zip(sorted(misses), sorted(misses)[1:]):
            if misses[old] and misses[new] and not set(misses[old]) & set(misses[new]):
                lines.append(f"    the frame mixes two settings: tones {misses[new][:8]} follow "
                             f"{settings_label(changes, old)}, tones {misses[old][:8]} follow "
                             f"{settings_label(changes, new)}")
    return lines


# Find every switch sequence that the received frames allow
def search(raw, passages, changes, received, tones):
    """Walk the frames that entered the monitor in order. Each frame must equal, record for record, the
    monitor's output under exactly one setting, and a write once applied stays applied. Returns the surviving
    hypotheses, or the problems of the frame where none survived."""
    earliest = earliest_frames(changes, passages)
    specified = spec_frames(changes, passages)
    hypotheses = [Hypothesis(0, (), QualityMonitor(tones))]
    for index, passage in enumerate(passages):
        if passage.sequence not in received:
            break
        frame = raw[passage.sequence]
        seen = records_of(received[passage.sequence], tones)
        available = sum(1 for first in earliest if first <= index)

        # Hold every write that the case placed outside the frames' entry spans to its frame
        due = [number + 1 for number, change in enumerate(changes)
               if not change.observed and specified[number] is not None and specified[number] <= index]
        held = [number for number, change in enumerate(changes)
                if not change.observed and (specified[number] is None or specified[number] > index)]
        lowest = max(due, default=0)
        available = min([available] + held)
        survivors = []
        for hypothesis in hypotheses:
            for applied in range(max(hypothesis.applied, lowest), max(available, hypothesis.applied) + 1):
                trial = copy.deepcopy(hypothesis.monitor)
                out_i, out_q, out_flags, _ = trial.frame(frame.epoch, frame.i, frame.q, frame.flags,
                                                         settings_after(changes, applied))
                if out_i == seen[0] and out_q == seen[1] and out_flags == seen[2]:
                    switches = hypothesis.switches + (index,) * (applied - hypothesis.applied)
                    survivors.append(Hypothesis(applied, switches, trial))
        if not survivors:
            return [], diagnose(hypotheses, changes, available, frame, seen, passage)
        if len(survivors) > HYPOTHESIS_LIMIT:
            return [], [f"frame {passage.sequence}: {len(survivors)} switch sequences fit the frames so far, more "
                        f"than {HYPOTHESIS_LIMIT}, so the switch cannot be decided"]
        hypotheses = survivors
    return hypotheses, []


def judge(raw, passages, changes, received, tones, say=print):
    """Problems found in a run's frames, or an empty list when every write switches the monitor exactly at
    the first frame whose first record leaves the result buffer after the write completes."""
    # Drop a frame still entering the monitor when the run ends
    if passages and passages[-1].last < 0 and passages[-1].sequence not in received:
        passages = passages[:-1]

    problems = check_passages(passages, raw, received, tones)
    if problems:
        return problems
    problems += check_frame_fields(raw, received)
    compared = [passage for passage in passages if passage.sequence <= max(received)]
    say(f"  {len(compared)} frames entered the monitor and were received, {len(changes)} writes change the settings")

    hypotheses, failures = search(raw, compared, changes, received, tones)
    if failures:
        return problems + failures
    say(f"  {len(hypotheses)} switch sequence{'s' if len(hypotheses) != 1 else ''} fit every received frame")

    # Judge each write against the rule
    for number, (change, spec) in enumerate(zip(changes, spec_frames(changes, compared))):
        if spec is None:
            problems.append(f"{change.label}: no received frame entered the monitor after it, so nothing shows it")
            continue
        rule = compared[spec]
        if not change.observed:
            say(f"  {change.label}: placed where its frame is known, applied from frame {rule.sequence}")
            continue
        seen = sorted({hypothesis.switches[number] if number < len(hypothesis.switches) else len(compared)
                       for hypothesis in hypotheses})
        named = [str(compared[index].sequence) if index < len(compared) else "none" for index in seen]
        if len(seen) > 1:
            problems.append(f"{change.label}: the frames fit a switch at frames {', '.join(named)}, so they cannot "
                            f"show that it reaches exactly frame {rule.sequence}")
        elif seen[0] > spec:
            problems.append(f"{change.label}: the frames switch at frame {named[0]}, later than frame "
                            f"{rule.sequence}, whose first record left the result buffer in cycle {rule.first}")
        elif seen[0] < spec:
            problems.append(f"{change.label}: the frames switch at frame {named[0]}, earlier than frame "
                            f"{rule.sequence}, whose first record left the result buffer in cycle {rule.first}")
        else:
            say(f"  {change.label}: applies from frame {rule.sequence}, whose first record left the result buffer "
                f"{rule.first - change.cycle} cycles later")
    return problems


def case_coverage(changes, passages, ready):
    """Problems when the case no longer places a write inside a frame's records and one in a long stall."""
    problems = []
    observed = [change for change in changes if change.observed]
    inside = [change for change in observed
              if any(passage.first <= change.cycle < passage.last for passage in passages)]
    stalled = []
    for change in observed:
        low = high = change.cycle
        while low > 0 and not ready[low - 1]:
            low -= 1
        while high < len(ready) and not ready[high]:
            high += 1
        if high - low >= LONG_STALL:
            stalled.append(change)
    if not inside:
        problems.append("no observed write completes while a frame's records leave the result buffer")
    if not stalled:
        problems.append(f"no observed write completes inside an output stall of {LONG_STALL} cycles or more")
    return problems, inside, stalled


def log_writes_match(writes, accesses):
    """Problems when the testbench's log of monitor writes differs from the case's transfers."""
    logged = [(write.cycle, write.address, write.data) for write in writes if write.address in NAMES]
    listed = [(access.cycle + 1, access.address, access.data & 0xFFFFFFFF) for access in accesses
              if access.write and access.address in NAMES]
    if logged != listed:
        return [f"the testbench logged {len(logged)} monitor writes, the case lists {len(listed)}, and they "
                f"differ from {next((a for a, b in zip(logged, listed) if a != b), 'the end of the shorter list')}"]
    return []


def main():
    parser = argparse.ArgumentParser(description="Check where monitor settings written while frames flow apply.")
    parser.add_argument("case", help="case file (JSON)")
    parser.add_argument("run", help="case directory of the run, with received.txt, records.txt and writes.txt")
    arguments = parser.parse_args()
    name = os.path.splitext(os.path.basename(arguments.case))[0]
    say = (lambda text: print(text, flush=True))

    try:
        say(f"check_monitor_switch: {name}, running the model without its monitor")
        case = load_case(arguments.case)
        tones = case["tones"]
        ready = ready_pattern(case["cycles"], case["ready"], case["seed"])
        model = RawModel(tones, case["cycles"], case["accesses"], case["converter"], ready=ready,
                         seed=case["seed"], progress=None, pps=case["pps"]).run()
        raw = {}
        for entry in model.completed:
            flags = (entry["flags"] | (entry["saturated"].astype(int) << 3)).tolist()
            raw[entry["window"].sequence] = RawFrame(entry["window"].epoch, entry["frame"][:RECORDS_OFFSET],
                                                     entry["i"].tolist(), entry["q"].tolist(), flags)
        say(f"  {len(raw)} completed windows in the model")

        writes = read_writes(os.path.join(arguments.run, "writes.txt"))
        passages = read_records(os.path.join(arguments.run, "records.txt"))
        received = read_received(os.path.join(arguments.run, "received.txt"), tones)
        say(f"  read {len(writes)} writes, {len(passages)} frames entering the monitor, {len(received)} frames received")
    except (CheckError, OSError, ValueError) as error:
        print(f"FAIL check_monitor_switch {name}: {error}", flush=True)
        return 1

    problems = log_writes_match(writes, model.control.accesses)
    changes, unchanged = settings_changes(writes, observed_writes(model.control.accesses))
    for change in unchanged:
        say(f"  {change.label} leaves the settings as they were")
    problems += judge(raw, passages, changes, received, tones, say)
    coverage, inside, stalled = case_coverage(changes, passages, ready)
    problems += coverage
    for change in inside:
        say(f"  {change.label} completes while a frame's records leave the result buffer")
    for change in stalled:
        say(f"  {change.label} completes during a long output stall")

    for problem in problems:
        print(f"ERROR check_monitor_switch: {problem}", flush=True)
    if problems:
        print(f"FAIL check_monitor_switch {name}: {len(problems)} problems", flush=True)
        return 1
    print(f"PASS check_monitor_switch {name}: {len(received)} frames, {len(changes)} settings changes", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
