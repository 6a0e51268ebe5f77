#!/usr/bin/env python3
"""Run the formal harness in simulation over seeds and stall modes and summarize latency."""

import argparse
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

STALL_MODES = {0: "never", 1: "always", 2: "random"}
VIOLATIONS = {1: "dfts", 2: "slot_seq", 3: "prb_count", 4: "llr_base"}
RESULT = re.compile(r"^RESULT (.*)$", re.M)
DESC = re.compile(r"^DESC (.*)$", re.M)
FIELD = re.compile(r"(\w+)=(\S+)")
JOB_FIELDS = ("latency", "bound", "max_wait", "job_cycles", "llr_bytes", "gated_after",
              "read_bursts", "read_beats", "write_bursts", "write_beats", "desc")
GATE_FIELDS = ("records", "records_ok", "free_writes", "desc_reads")
ASSUMPTION = re.compile(r"fv_top\.sv:\d+: Assertion failed in \S+\.u_fv[.:]")


def run(binary, args, log, timeout):
    command = [str(binary)] + args
    try:
        done = subprocess.run(command, capture_output=True, text=True, timeout=timeout)
        text = done.stdout + done.stderr
        code = done.returncode
    except subprocess.TimeoutExpired as expired:
        text = (expired.stdout or b"").decode() + (expired.stderr or b"").decode()
        text += f"\ntimed out after {timeout} s\n"
        code = None
    log.write_text(" ".join(command) + "\n" + text)
    return code, text


def parse(code, text):
    """Fields of the one RESULT line, or the reason the run failed."""
    if code is None:
        return None, "timed out"
    errors = [line for line in text.splitlines() if "%Error" in line or "%Warning" in line]
    if errors:
        return None, errors[0]
    if code != 0:
        return None, f"exit code {code}"
    results = RESULT.findall(text)
    if len(results) != 1:
        return None, f"{len(results)} RESULT lines"
    fields = dict(FIELD.findall(results[0]))
    descs = DESC.findall(text)
    if descs:
        fields["desc"] = descs[0]
    return fields, None


def seed_args(seed, mode):
    return [f"+seed={seed}", f"+stall={mode}", f"+verilator+seed+{seed}",
            "+verilator+rand+reset+2"]


def table(title, groups, key):
    """Latency per stall mode and the descriptor of each maximum."""
    lines = [title, f"{'stall':8} {'runs':>5} {'min':>6} {'max':>6} {'mean':>8}  {key} of max"]
    worst = []
    for mode, name in STALL_MODES.items():
        results = sorted(groups[mode], key=lambda entry: entry[0])
        if not results:
            continue
        mean = sum(entry[0] for entry in results) / len(results)
        lines.append(f"{name:8} {len(results):5d} {results[0][0]:6d} {results[-1][0]:6d} "
                     f"{mean:8.1f}  {results[-1][1]}")
        latency, number, fields = results[-1]
        worst.append(f"maximum with stall {name}: {latency} cycles, {key} {number}, "
                     f"job_cycles {fields['job_cycles']}, llr_bytes {fields['llr_bytes']}, "
                     f"read bursts {fields['read_bursts']}, read beats {fields['read_beats']}, "
                     f"write bursts {fields['write_bursts']}, write beats {fields['write_beats']}")
        worst.append(f"  {fields['desc']}")
    return lines + [""] + worst + [""]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--completion", type=Path, required=True, help="completion build")
    parser.add_argument("--gate", type=Path, required=True, help="gate build")
    parser.add_argument("--light", type=Path, help="light job build")
    parser.add_argument("--seeds", type=int, default=100, help="completion seeds per stall mode")
    parser.add_argument("--gate-seeds", type=int, default=10, help="gate seeds per stall mode")
    parser.add_argument("--first-seed", type=int, default=1)
    parser.add_argument("--sweep", action="store_true",
                        help="also run every legal symbol and pilot configuration")
    parser.add_argument("--focus", type=int, default=0,
                        help="then run this many of the slowest configurations of the sweep")
    parser.add_argument("--focus-seeds", type=int, default=200,
                        help="seeds per stall mode for each of those configurations")
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=120)
    options = parser.parse_args()

    logs = options.out / "logs"
    logs.mkdir(parents=True, exist_ok=True)
    seeds = range(options.first_seed, options.first_seed + options.seeds)
    gate_seeds = range(options.first_seed, options.first_seed + options.gate_seeds)

    runs = [("completion", options.completion, mode, seed, seed_args(seed, mode))
            for mode in STALL_MODES for seed in seeds]
    runs += [("gate", options.gate, mode, seed, seed_args(seed, mode))
             for mode in STALL_MODES for seed in gate_seeds]
    if options.light:
        runs += [("light", options.light, mode, seed, seed_args(seed, mode))
                 for mode in STALL_MODES for seed in seeds]
    if options.sweep:
        _, text = run(options.completion, ["+sweep=1000000"], logs / "sweep_count.log",
                      options.timeout)
        count = re.search(r"SWEEP_COUNT (\d+)", text)
        if not count:
            sys.exit(f"{logs / 'sweep_count.log'}: no configuration count")
        runs += [("sweep", options.completion, mode, index,
                  seed_args(options.first_seed + index, mode) + [f"+sweep={index}"])
                 for mode in (1, 2) for index in range(int(count.group(1)))]
    checks = [("violate", options.completion, kind, options.first_seed,
               seed_args(options.first_seed, 2) + [f"+violate={kind}"]) for kind in VIOLATIONS]

    def execute(item):
        build, binary, mode, seed, args = item
        log = logs / f"{build}_{mode}_{seed}.log"
        return item, run(binary, args, log, options.timeout), log

    with ThreadPoolExecutor(options.jobs) as pool:
        outcomes = list(pool.map(execute, runs + checks))

        # the slowest configurations again, with other addresses, PRBs and stalls
        if options.sweep and options.focus:
            slowest = sorted(((int(re.search(r"latency=(\d+)", text).group(1)), seed)
                              for (build, _, mode, seed, _), (_, text), _ in outcomes
                              if build == "sweep" and mode == 1 and "latency=" in text),
                             reverse=True)[:options.focus]
            base = options.first_seed + 1000000
            focus = [("focus", options.completion, mode, base + rank * options.focus_seeds + step,
                      seed_args(base + rank * options.focus_seeds + step, mode) +
                      [f"+sweep={index}"])
                     for rank, (_, index) in enumerate(slowest) for mode in (1, 2)
                     for step in range(options.focus_seeds)]
            outcomes += list(pool.map(execute, focus))

    failures = []
    completion = {mode: [] for mode in STALL_MODES}
    sweep = {mode: [] for mode in STALL_MODES}
    focused = {mode: [] for mode in STALL_MODES}
    gate = {mode: [] for mode in STALL_MODES}
    light = {mode: [] for mode in STALL_MODES}
    harness = set()
    for (build, _, mode, seed, _), (code, text), log in outcomes:
        if build == "violate":
            # a driver that breaks an assumption must fail on that assumption
            if code == 0 or not ASSUMPTION.search(text):
                failures.append(f"{log}: assumption on {VIOLATIONS[mode]} broken, run not failed")
            continue
        fields, reason = parse(code, text)
        if reason:
            failures.append(f"{log}: {reason}")
            continue
        job = build in ("completion", "sweep", "focus", "light")
        missing = [name for name in (JOB_FIELDS if job else GATE_FIELDS) if name not in fields]
        if missing:
            failures.append(f"{log}: no {', '.join(missing)} in the log")
            continue
        if job:
            if int(fields["latency"]) > int(fields["bound"]):
                failures.append(f"{log}: latency {fields['latency']} above {fields['bound']}")
            if build != "light":
                harness.add((fields["max_wait"], fields["bound"]))
            groups = {"completion": completion, "sweep": sweep, "focus": focused, "light": light}
            groups[build][mode].append((int(fields["latency"]), seed, fields))
        else:
            gate[mode].append(fields)

    gate_ok = sum(int(fields["records_ok"]) for results in gate.values() for fields in results)
    if gate_seeds and gate_ok == 0:
        failures.append("the gate runs wrote no record with status OK")

    settings = ", ".join(f"MaxWait {wait}, Bound {bound}" for wait, bound in sorted(harness))
    lines = [f"Doorbell-to-record latency in cycles, fv_top completion build, {settings}", ""]
    lines += table(f"random descriptors, seeds {seeds.start} to {seeds.stop - 1} per stall mode",
                   completion, "seed")
    if options.sweep:
        lines += table("every legal symbol and pilot configuration, 256QAM, rows and LLR "
                       "stream split at 4 KB", sweep, "index")
    if options.focus:
        lines += table(f"the {options.focus} slowest configurations of the sweep, "
                       f"{options.focus_seeds} seeds each per stall mode", focused, "seed")
    jobs = [entry for group in (completion, sweep, focused) for results in group.values()
            for entry in results]
    if jobs:
        gated = max(int(entry[2]["gated_after"]) for entry in jobs)
        lines.append(f"overall: min {min(jobs)[0]}, max {max(jobs)[0]} cycles over {len(jobs)} "
                     f"jobs; units gated at most {gated} cycles after the record")
    if options.light:
        bounds = sorted({entry[2]["bound"] for results in light.values() for entry in results})
        lines += [""] + table(f"light job build, Bound {', '.join(bounds)}, seeds {seeds.start} to "
                       f"{seeds.stop - 1} per stall mode", light, "seed")
    if gate_seeds:
        lines.append("")
        lines.append("gate build, free register writes and descriptors:")
        for mode, name in STALL_MODES.items():
            results = gate[mode]
            lines.append(f"  stall {name}: {len(results)} runs, "
                         f"{sum(int(f['records']) for f in results)} records, "
                         f"{sum(int(f['records_ok']) for f in results)} OK, "
                         f"{sum(int(f['free_writes']) for f in results)} free writes, "
                         f"{sum(int(f['desc_reads']) for f in results)} descriptor reads")
    lines.append("")
    lines.append(f"assumption checks: {len(checks)} runs that break one assumption each")
    lines.append(f"failures: {len(failures)}")
    lines += failures
    (options.out / "latency.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
