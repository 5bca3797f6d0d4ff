#!/usr/bin/env python3
# Crest-factor figure
import argparse
import math
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from tbx_model import BlockModel  # noqa: E402
from tbx_model.case import load_case  # noqa: E402
from tbx_model.control import REGISTERS  # noqa: E402
from tbx_model.crest import best_candidate, crest_db  # noqa: E402
from tbx_model.noise import ready_pattern  # noqa: E402

CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
TARGET_DB = 13.0
FULL_SCALE = 32767
MODES = {"sine": 0, "square": 1}
FIELDS = ("CREST_TIME", "CREST_PEAK", "CREST_POWER_LO", "CREST_POWER_HI", "CREST_DAC_SATS", "CREST_CSUM_SATS")
FULL_MASK = 0xFFFFFFFF
DAC_LAG = 8 * 17


def dither(seed, tones):
    """Offsets d_t of a plan, the top 16 bits of x_(t+1) of xorshift32 from the seed."""
    values = []
    x = seed
    for _ in range(tones):
        x ^= (x << 13) & 0xFFFFFFFF
        x ^= x >> 17
        x ^= (x << 5) & 0xFFFFFFFF
        values.append(x >> 16)
    return values


class Verdict:
    def __init__(self, say):
        self.say = say
        self.failures = []

    def check(self, condition, text):
        self.say(f"  {'pass' if condition else 'FAIL'}: {text}")
        if not condition:
            self.failures.append(text)
        return condition


def run_model(case_path, say):
    case = load_case(case_path)
    ready = ready_pattern(case["cycles"], case["ready"], case["seed"])
    model = BlockModel(case["tones"], case["cycles"], case["accesses"], case["converter"], ready=ready,
                       seed=case["seed"], progress=lambda text: say("  " + text), pps=case["pps"]).run()
    return case, model


def simulated_reads(folder):
    """Reads of apb.txt as (cycle, address, data, mask), which the testbench compared with the design."""
    path = os.path.join(folder, "apb.txt")
    if not os.path.exists(path):
        raise SystemExit(f"{path} is missing, run the case on the simulator first")
    reads = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) < 6 or fields[1] not in ("R", "r", "W", "w"):
                raise SystemExit(f"{path}:{number}: cannot parse {line.strip()!r}")
            if fields[1] in ("R", "r"):
                reads.append((int(fields[0]), int(fields[2], 16), int(fields[3], 16), int(fields[5], 16)))
    return reads


def dac_samples(folder):
    """DAC port samples from dac.txt, which the testbench compared with the design word by word."""
    path = os.path.join(folder, "dac.txt")
    if not os.path.exists(path):
        raise SystemExit(f"{path} is missing, run the case on the simulator first")
    with open(path) as handle:
        text = "".join(line.strip() for line in handle)
    if len(text) % 32 or "x" in text.lower():
        raise SystemExit(f"{path} has open digits or a short line")
    words = np.frombuffer(bytes.fromhex(text), dtype=">u2").reshape(-1, 8).astype(np.int64)
    words = np.where(words >= 1 << 15, words - (1 << 16), words)
    dac_re = words[:, [7, 5, 3, 1]].reshape(-1)
    dac_im = words[:, [6, 4, 2, 0]].reshape(-1)
    return dac_re, dac_im


def port_figures(report, dac_re, dac_im):
    """Peak and power of the window's 8N samples at the DAC port, which carries them 17 channel samples on."""
    first = 8 * report.window.start + DAC_LAG
    last = first + 8 * report.window.length
    if last > len(dac_re):
        return None
    part_re, part_im = dac_re[first:last], dac_im[first:last]
    peak = int(max(np.abs(part_re).max(), np.abs(part_im).max()))
    return peak, int(np.sum(part_re * part_re)) + int(np.sum(part_im * part_im))


def check_reads_match_model(reads, model, verdict):
    """Refuse a stale apb.txt by finding this model run's reads in it. The case generator appends its closing
    reads after them."""
    expected = [(access.cycle, access.address, access.read_data & access.mask, access.mask)
                for access in model.control.accesses if not access.write]
    verdict.check(reads[:len(expected)] == expected,
                  f"apb.txt holds this model run's {len(expected)} reads, then {len(reads) - len(expected)} more")


def meter_sets(reads):
    """Meter results read as one set on the simulator, by window timestamp. A set counts when CREST_WINDOWS
    reads the same before and after it and every field is compared in full."""
    names = {address: name for name, address in REGISTERS.items()}
    named = [(cycle, names.get(address), data, mask) for cycle, address, data, mask in reads]
    sets = {}
    last = 0
    for index, (cycle, name, data, mask) in enumerate(named):
        if name != "CREST_WINDOWS":
            continue
        group = named[index + 1:index + 1 + len(FIELDS) + 1]
        if [entry[1] for entry in group] != list(FIELDS) + ["CREST_WINDOWS"]:
            continue
        if group[-1][2] != data or any(entry[3] != FULL_MASK for entry in group) or mask != FULL_MASK:
            continue
        values = {entry[1]: entry[2] for entry in group[:-1]}
        power = values["CREST_POWER_LO"] | values["CREST_POWER_HI"] << 32
        sets.setdefault(values["CREST_TIME"], set()).add(
            (values["CREST_PEAK"], power, values["CREST_DAC_SATS"], values["CREST_CSUM_SATS"]))
        last = cycle
    return sets, last


def last_read(reads, name):
    address = REGISTERS[name]
    found = [(data, mask) for cycle, where, data, mask in reads if where == address]
    return found[-1] if found else (None, 0)


def on_simulator(report, sets):
    result = report.result
    return sets.get(report.time) == {(result.peak, result.power, result.dac_sats, result.csum_sats)}


def describe(label, report, sets, model):
    result = report.result
    read = "read" if on_simulator(report, sets) else "NOT READ"
    start = report.window.start
    synth = int(model.raw_synth_clip[start:start + report.window.length].sum())
    return (f"{label:>10} {start:>7} {result.peak:>7} {result.power:>16} {result.dac_sats:>6} "
            f"{result.csum_sats:>6} {synth:>6} {result.crest_db:>8.2f}  {read}")


def evaluate(case_path, folder, excitation, say):
    verdict = Verdict(say)
    began = time.time()
    _, model = run_model(case_path, say)
    say(f"model done in {time.time() - began:.1f} s")
    reads = simulated_reads(folder)
    say(f"reads from {os.path.join(folder, 'apb.txt')}, which the testbench compared with the design")
    check_reads_match_model(reads, model, verdict)
    sets, sets_end = meter_sets(reads)
    say(f"{len(sets)} windows read as whole sets on the simulator")

    # Measure every reported window again from the DAC port
    dac_re, dac_im = dac_samples(folder)
    ported = [(report, port_figures(report, dac_re, dac_im)) for report in model.crest_reports]
    ported = [(report, figures) for report, figures in ported if figures is not None]
    verdict.check(bool(ported) and all(figures[1] == report.result.power for report, figures in ported),
                  f"the power of all {len(ported)} windows within the run matches the DAC port's words")
    verdict.check(all(figures[0] == report.result.peak for report, figures in ported if not report.result.dac_sats),
                  "the peak of every window without a saturated sample matches the DAC port's words")

    # Find the search and its windows
    outcomes = model.search_outcomes
    if not verdict.check(len(outcomes) == 1, f"one search in the case (found {len(outcomes)})"):
        return verdict.failures
    outcome = outcomes[0]
    run = outcome["run"]
    reports = model.crest_reports
    modes = {report.window.excite for report in reports}
    verdict.check(modes == {MODES[excitation]}, f"every reported window in {excitation} mode (modes {sorted(modes)})")
    first_landing = run.candidates[0]["landing"]
    if not verdict.check(first_landing is not None, "candidate 0 landed"):
        return verdict.failures
    length = reports[0].window.length
    # The synth column counts the model's synthesis clip events, which the meter does not count.
    header = f"{'':>10} {'start':>7} {'peak':>7} {'power':>16} {'D_s':>6} {'C_s':>6} {'synth':>6} {'crest dB':>8}"

    # Score the plan-off windows
    plan_off = [report for report in reports if report.window.start + report.window.length <= first_landing]
    say(f"plan off, every offset zero: {len(plan_off)} windows")
    say(header)
    for report in plan_off:
        say(describe("plan off", report, sets, model))
    verdict.check(len(plan_off) >= 3, "at least three windows with the plan off")
    verdict.check(all(not report.window.plan.enable for report in plan_off), "the plan is off in those windows")
    tone_sets = [model.control.params[report.window.params] for report in plan_off]
    verdict.check(all(not params.offset.any() for params in tone_sets), "every phase offset zero in those windows")
    verdict.check(all(params.enable.all() and len(set(params.shift.tolist())) == 1 for params in tone_sets),
                  f"all {model.tones} tones enabled with one amplitude shift")
    verdict.check(all(report.result.saturations > 0 for report in plan_off),
                  "the meter reports saturations in every plan-off window")
    verdict.check(all(on_simulator(report, sets) for report in plan_off), "every plan-off window read on the simulator")

    # Score every candidate
    say(f"search of {run.count} seeds from {run.base}: {run.outcome}")
    say(f"{'candidate':>10}" + header[10:] + "   seed")
    ranked = dict(outcome["ranked"])
    for number in range(run.count):
        if number in ranked:
            say(describe(f"{number}", ranked[number], sets, model) + f"   {run.plan(number).seed}")
        else:
            say(f"{number:>10} not measured")
    verdict.check(run.outcome == "done", "the search is done, not ended early")
    verdict.check(sorted(ranked) == list(range(run.count)), f"all {run.count} candidates measured")
    verdict.check(all(on_simulator(report, sets) for report in ranked.values()),
                  "every candidate's measured window read on the simulator")
    verdict.check(all(report.window.plan == run.plan(number) for number, report in ranked.items()),
                  "every measured window has its candidate's plan in force")
    verdict.check(all(model.control.params[report.window.params].offset.tolist()
                      == dither(run.plan(number).seed, model.tones) for number, report in ranked.items()),
                  "every measured window's offsets are its seed's dither on the zero table offsets")
    best = best_candidate([ranked[number].result for number in sorted(ranked)])
    verdict.check(best is not None and outcome["best"] == best and run.committed == best,
                  f"the model commits candidate {run.committed}, the best by saturations and peak is {best}")
    if best is None:
        return verdict.failures
    seed = run.plan(best).seed

    # Check the closing registers as the simulator read them
    status, status_mask = last_read(reads, "SEARCH_STATUS")
    expected_status = 2 | run.count << 8 | best << 16
    verdict.check(status_mask == FULL_MASK and status == expected_status,
                  f"SEARCH_STATUS read 0x{status or 0:08X}, done with {run.count} measured and best {best} "
                  f"(0x{expected_status:08X})")
    for name, value in (("SEARCH_BEST_SEED", seed), ("PLAN_ACTIVE_SEED", seed), ("PLAN_ACTIVE", 1),
                        ("SEARCH_BEST_PEAK", ranked[best].result.peak),
                        ("SEARCH_BEST_SATS", ranked[best].result.saturations)):
        data, mask = last_read(reads, name)
        verdict.check(mask == FULL_MASK and data == value, f"{name} read {data} at the end, {value} expected")

    # Check the landed best holds the measured composite
    landing = run.best_landing if run.committed != run.count - 1 else run.candidates[best]["landing"]
    later = [report for report in reports
             if landing is not None and report.window.start > landing and report.cycle < sets_end]
    say(f"after the best's landing at index {landing}: {len(later)} windows")
    for report in later:
        say(describe("landed", report, sets, model))
    measured = ranked[best].result
    verdict.check(all(report.window.plan == run.plan(best) for report in later),
                  "the best's plan is in force after its landing")
    verdict.check(len(later) >= 2 and all((r.result.peak, r.result.power, r.result.dac_sats, r.result.csum_sats)
                                      == (measured.peak, measured.power, measured.dac_sats, measured.csum_sats)
                                      for r in later),
                  "every window after the best's landing repeats its measured window")
    verdict.check(len(later) >= 2 and all(on_simulator(report, sets) for report in later),
                  "the windows after the landing read on the simulator")

    # Score the best against the target
    figure = crest_db(measured.peak, measured.power, length)
    rms = math.sqrt(measured.power / (16 * length))
    say(f"best candidate {best} (seed {seed}): peak {measured.peak}, D_s {measured.dac_sats}, "
        f"C_s {measured.csum_sats}, crest factor {figure:.2f} dB")
    say(f"composite rms {rms:.0f} per part, so a composite peaks at full scale with a crest factor of "
        f"{20 * math.log10(FULL_SCALE / rms):.2f} dB")
    if excitation == "square":
        verdict.check(measured.dac_sats == 0 and measured.csum_sats == 0,
                      "the best's measured window has no DAC or channel-sum saturation")
        verdict.check(figure <= TARGET_DB, f"the best's crest factor {figure:.2f} dB is at most {TARGET_DB} dB")

        # Check the synthesis bank, whose clips the meter cannot see, left the best's peak whole
        start = ranked[best].window.start
        verdict.check(not model.raw_synth_clip[start:start + length].any(),
                      "no synthesis clip event in the best's measured window")
    else:
        say(f"  sine figures only: saturations {measured.saturations}, crest factor {figure:.2f} dB "
            f"against {TARGET_DB} dB")
    return verdict.failures


def main():
    parser = argparse.ArgumentParser(description="Score the crest-factor case run on the simulator.")
    parser.add_argument("--case", default=os.path.join(CASES, "crest_factor_1024.json"), help="case file (JSON)")
    parser.add_argument("--run", required=True, help="folder of the case's files, as the simulator ran them")
    parser.add_argument("--excitation", choices=sorted(MODES), default="square")
    arguments = parser.parse_args()
    failures = evaluate(arguments.case, arguments.run, arguments.excitation, print)
    for failure in failures:
        print(f"crest-factor: failed: {failure}")
    print(f"crest-factor: {arguments.excitation} {'FAIL' if failures else 'PASS'}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
