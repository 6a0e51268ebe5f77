#!/usr/bin/env python3
"""Run the top-level testbench tests on fixed seeds and summarise the results."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys

DIRECTED = [
    ("reset_access", [1, 2]),
    ("reg_reset", [1]),
    ("reg_access", [1, 2]),
    ("invalid_desc", [1, 2]),
    ("ring_wrap", [1, 2]),
    ("queue_full", [1]),
    ("slot_ready", [1]),
    ("cring_full", [1]),
    ("abort_queued", [1]),
    ("abort_running", [1, 2]),
    ("abort_miss", [1]),
    ("abort_bus_error", [1]),
    ("read_error", [1]),
    ("fatal_fetch", [1, 2]),
    ("fatal_record", [1]),
    ("fatal_fetch_race", [1, 2]),
    ("disable", [1]),
    ("unexpected", [1]),
    ("reset_traffic", [1, 2]),
    ("coef_busy", [1]),
    ("gates_idle", [1]),
    ("ptrs_validation", [1]),
]

# tests built on model cases: name, test, case, second case, seeds
CASE_TESTS = [
    ("reset_solo", "reset_solo", "cp_qpsk_type_a", None, [1]),
    ("coef_job", "coef_job", "cp_qpsk_type_a", None, [1]),
    ("light_load", "light_load", "full_band_uc1", "light_qpsk_24prb", [1]),
    ("abort_commit", "abort_commit", "cp_qpsk_type_a", None, [1]),
    ("disable_running", "disable_running", "back_to_back", None, [1]),
    ("abort_in_flight", "abort_in_flight", "abort_full_band", None, [1, 2, 3, 4]),
    ("abort_in_flight_dfts", "abort_in_flight", "abort_dfts", None, [1, 2]),
    ("seq_read_error", "seq_read_error", "dfts_back_to_back", None, [1]),
    ("llr_write_error", "llr_write_error", "back_to_back", None, [1, 2]),
    ("prb_position", "prb_position", "prb_position_24", None, [1]),
    ("held_beat_job_end", "held_beat_job_end", "held_beat", None, [1, 2, 58]),
    ("held_beat_abort", "held_beat_abort", "held_beat", None, [1, 2]),
    ("irq_wrap", "irq_wrap", "irq_wrap_jobs", None, [1, 2]),
    ("abort_sweep", "abort_sweep", "abort_sweep", None, [1, 2, 3]),
    ("abort_sweep_queued", "abort_sweep_queued", "abort_sweep", None, [1, 2, 3]),
    ("flush_sweep", "flush_sweep", "flush_sizes", None, [1, 2, 3]),
    ("ptrs_order", "ptrs_order", "ptrs_order", None, [1]),
    ("ptrs_abort", "ptrs_abort", "ptrs_abort", None, [1, 2, 3]),
    ("ptrs_round_trip", "ptrs_round_trip", "ptrs_uc6", None, [1]),
]

# tests whose abort point count --sweep-points sets, and those whose seeds --sweep-seeds sets
POINT_SWEEPS = {"abort_sweep", "abort_sweep_queued"}
SEED_SWEEPS = POINT_SWEEPS | {"flush_sweep"}

# cycle limits per job from the use cases, checked against the record's job_cycles
JOB_CYCLE_LIMITS = {"full_band_uc1": 90_000, "ptrs_uc6": 90_000}

CASE_SEED = 1
CYCLES_PER_JOB = 150_000
BASE_CYCLES = 50_000


def read_known(path):
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) != 2:
            sys.exit(f"{path}:{number}: a known failure needs a test name and a reason")
        known[parts[0]] = parts[1]
    return known


def case_jobs(folder):
    config = folder / "config.txt"
    if not config.exists():
        return None
    match = re.search(r"^jobs (\d+)$", config.read_text(), re.MULTILINE)
    return int(match.group(1)) if match else None


def run_one(binary, log_dir, name, args, timeout, coverage):
    log = log_dir / f"{name}.log"
    command = [str(binary), "+verilator+rand+reset+2"] + args
    if coverage:
        command.append(f"+verilator+coverage+file+{coverage / (name + '.dat')}")
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode(errors="replace") if isinstance(error.stdout, bytes) \
            else (error.stdout or "")
        log.write_text(output)
        return False, f"timeout after {timeout} s"
    log.write_text(output)
    passed = re.search(r"^RESULT \S+ PASS$", output, re.MULTILINE) is not None
    if passed and result.returncode == 0:
        return True, ""
    reason = "no result line, crash or assertion"
    errors = re.findall(r"ERROR (.*)", output)
    if "watchdog" in output:
        reason = "watchdog"
    elif errors:
        reason = errors[0]
    elif re.search(r"Assertion failed|%Error", output):
        reason = re.search(r".*(Assertion failed|%Error).*", output).group(0).strip()
    return False, reason[:160]


def initial_value(log):
    match = re.search(r"initial value ([0-9a-f]+)$", log.read_text(), re.MULTILINE) \
        if log.exists() else None
    return match.group(1) if match else None


def same_file(first, second):
    return first.exists() and second.exists() and first.read_bytes() == second.read_bytes()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bin", type=pathlib.Path, required=True)
    parser.add_argument("--cases", type=pathlib.Path, required=True)
    parser.add_argument("--known", type=pathlib.Path, required=True)
    parser.add_argument("--logs", type=pathlib.Path, required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--coverage", type=pathlib.Path,
                        help="folder for one coverage database per test")
    parser.add_argument("--sweep-points", type=int,
                        help="abort points of each abort sweep run instead of the test's default")
    parser.add_argument("--sweep-seeds", type=int, nargs="+", metavar="SEED",
                        help="seeds of the abort and flush sweeps instead of the listed ones")
    parser.add_argument("--init-seeds", type=int, nargs=2, metavar="SEED",
                        help="run every model case under both seeds of the random initial "
                             "values and compare the records and memory images")
    options = parser.parse_args()

    known = read_known(options.known)
    options.logs.mkdir(parents=True, exist_ok=True)
    if options.coverage:
        options.coverage.mkdir(parents=True, exist_ok=True)
    runs = []
    broken = []

    for test, seeds in DIRECTED:
        for seed in seeds:
            runs.append((f"{test}.{seed}", [f"+TEST={test}", f"+SEED={seed}",
                                            f"+verilator+seed+{seed}"]))

    folders = sorted(p for p in options.cases.iterdir() if p.is_dir()) \
        if options.cases.is_dir() else []
    if not folders:
        broken.append((f"cases", f"no case folders under {options.cases}"))
    for folder in folders:
        jobs = case_jobs(folder)
        if jobs is None:
            broken.append((f"case_{folder.name}", "config.txt missing or without a job count"))
            continue
        budget = BASE_CYCLES + CYCLES_PER_JOB * jobs
        args = ["+TEST=case", f"+CASE={folder}", f"+SEED={CASE_SEED}",
                f"+verilator+seed+{CASE_SEED}", f"+BUDGET={budget}"]
        if folder.name in JOB_CYCLE_LIMITS:
            args.append(f"+MAX_JOB_CYCLES={JOB_CYCLE_LIMITS[folder.name]}")
        runs.append((f"case_{folder.name}", args))
    for name, test, first, second, seeds in CASE_TESTS:
        if name in SEED_SWEEPS and options.sweep_seeds:
            seeds = options.sweep_seeds
        for seed in seeds:
            args = ["+TEST=" + test, f"+CASE={options.cases / first}", f"+SEED={seed}",
                    f"+verilator+seed+{seed}"]
            jobs = case_jobs(options.cases / first) or 1
            if second:
                args.append(f"+CASE2={options.cases / second}")
                jobs += case_jobs(options.cases / second) or 1
            args.append(f"+BUDGET={BASE_CYCLES + 2 * CYCLES_PER_JOB * jobs}")
            if name in POINT_SWEEPS and options.sweep_points:
                args.append(f"+POINTS={options.sweep_points}")
            runs.append((name if len(seeds) == 1 else f"{name}.{seed}", args))

    if options.only:
        runs = [r for r in runs if re.search(options.only, r[0])]
        broken = [b for b in broken if re.search(options.only, b[0])]

    # the stimulus seed stays, only the seed of the initial values changes
    pairs = []
    if options.init_seeds:
        doubled = []
        for name, args in runs:
            if not name.startswith("case_"):
                continue
            names = []
            for init in options.init_seeds:
                run = f"{name}.init{init}"
                files = [f"+DUMP={options.logs / (run + '.dump')}",
                         f"+IMAGE={options.logs / (run + '.image')}"]
                doubled.append((run, [a for a in args if not a.startswith("+verilator+seed+")]
                                + [f"+verilator+seed+{init}"] + files))
                names.append(run)
            pairs.append((name, names))
        runs = doubled

    if not options.bin.exists():
        sys.exit(f"{options.bin} missing; build it with make tb-build")

    passed = failed = known_failed = 0
    for name, reason in broken:
        print(f"FAIL  {name}: {reason}")
        failed += 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        futures = [pool.submit(run_one, options.bin, options.logs, name, args, options.timeout,
                               options.coverage)
                   for name, args in runs]
        for (name, _), future in zip(runs, futures):
            ok, reason = future.result()
            base = name.split(".")[0]
            listed = name in known or base in known
            if ok:
                passed += 1
                print(f"PASS  {name}" + ("  (listed as known failing)" if listed else ""))
            elif listed:
                known_failed += 1
                print(f"KNOWN {name}: {reason}")
            else:
                failed += 1
                print(f"FAIL  {name}: {reason}")
    for name, (first, second) in pairs:
        listed = name in known or name.split(".")[0] in known
        problems = [f"{kind} differs between the initial-value seeds" for kind in ("dump", "image")
                    if not same_file(options.logs / f"{first}.{kind}",
                                     options.logs / f"{second}.{kind}")]
        # both seeds giving one initial value would make the comparison empty
        values = [initial_value(options.logs / f"{run}.log") for run in (first, second)]
        if None in values or values[0] == values[1]:
            problems.append("the seeds gave the same initial value")
        if not problems:
            passed += 1
            print(f"PASS  {name} initial values"
                  + ("  (listed as known failing)" if listed else ""))
        elif listed:
            known_failed += 1
            print(f"KNOWN {name}: {', '.join(problems)}")
        else:
            failed += 1
            print(f"FAIL  {name}: {', '.join(problems)}")
    print(f"{known_failed} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
