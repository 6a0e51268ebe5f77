#!/usr/bin/env python3
"""Run every mutant of the table on a copy of the RTL against its bench."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# what a bench prints when one of its checks or assertions fails or its cycle watchdog ends
# the run; a bench that fails without such a line (a crash, or a wall-clock limit inside its
# own Makefile) has not killed the row
CHECK_FAILED = re.compile(
    r"FAIL|ERROR|^error: |Assertion failed|%Fatal|%Error: \S+\.sv:\d+|watchdog|no progress|"
    r"mismatch|differs|not covered")
MAKE_LINE = re.compile(r"^make(\[\d+\])?: |^\$ make ")
# a bench that keeps its simulation output in a file names it in its failure message
SEE_LOG = re.compile(r"see (\S+\.log)")


def read_table(path):
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE,
                                   escapechar="\\"))


def locate(lines, old, recorded):
    matches = [index for index, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index + 1 - recorded))


def make_copy(row, work):
    if work.exists():
        shutil.rmtree(work)
    (work / "dv").mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    os.symlink(ROOT / "dv" / "macros", work / "dv" / "macros")
    os.symlink(ROOT / "sw", work / "sw")

    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row["old"], int(row["line"]))
    if index is None:
        return None
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return index + 1


def make(args, cwd, log, timeout):
    with log.open("a") as handle:
        handle.write(f"$ make {' '.join(args)}\n")
        handle.flush()
        try:
            result = subprocess.run(["make", "--no-print-directory", *args], cwd=cwd,
                                    stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    return result.returncode


def check_failure(text, follow=True):
    # the named simulation log first, because the bench's own output may hold only its tail
    for name in SEE_LOG.findall(text) if follow else []:
        path = Path(name)
        if path.is_file():
            found = check_failure(path.read_text(errors="replace"), follow=False)
            if found:
                return found
    for line in text.splitlines():
        if CHECK_FAILED.search(line) and not MAKE_LINE.search(line):
            return line.strip()
    return ""


EQY_CONFIG = """[gold]
read_slang -D SYNTHESIS -F {gold} --top {top}
prep -top {top}

[gate]
read_slang -D SYNTHESIS -F {gate} --top {top}
prep -top {top}

[strategy sat]
use sat
depth 5
timeout 10

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
"""


def eqy_file_lists(row_id, out):
    # slang splits an option value at commas, so eqy runs in the output folder and reads both
    # file lists by paths relative to it, which hold a comma only if the checkout's path does
    gold = os.path.relpath(ROOT / "rtl" / "ckd_top.f", out)
    gate = os.path.relpath(out / row_id / "rtl" / "ckd_top.f", out)
    return gold, gate


def prove_equivalent(row, out, timeout):
    # one module per file, so the file names the module that eqy compares
    top = Path(row["file"]).stem
    gold, gate = eqy_file_lists(row["id"], out)
    config = out / f"{row['id']}.eqy"
    config.write_text(EQY_CONFIG.format(gold=gold, gate=gate, top=top))
    log = out / f"{row['id']}.log"
    with log.open("a") as handle:
        handle.write(f"$ eqy {config}\n")
        handle.flush()
        try:
            result = subprocess.run(["eqy", "-f", "-d", f"{row['id']}_eqy", config.name], cwd=out,
                                    stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            return None
    # eqy that stops before its summary line, on a read error for one, has decided nothing
    text = log.read_text()
    if result.returncode == 0 and "DONE (PASS" in text:
        return "equivalent"
    return "survived" if "DONE (" in text else "error"


def run_row(row, out, timeout, proof_timeout):
    work = out / row["id"]
    log = out / f"{row['id']}.log"
    log.write_text("")
    start = time.monotonic()

    line = make_copy(row, work)
    if line is None:
        return row, "gone", "", 0.0, ""

    bench = ROOT / row["test"]
    # a light C++ build, because each mutant is built once and run for seconds
    overrides = [f"ROOT={work}", "OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]
    query = subprocess.run(
        ["make", "--no-print-directory", "-s", *overrides,
         "--eval=mutant-binary: ; @echo $(BINARY)", "mutant-binary"],
        cwd=bench, capture_output=True, text=True)
    binary = query.stdout.strip()
    if query.returncode != 0 or not binary:
        return row, "no-binary", str(line), time.monotonic() - start, ""

    status = make([*overrides, binary], bench, log, timeout)
    if status is None:
        return row, "undecided", str(line), time.monotonic() - start, ""
    if status != 0:
        # only a Verilator error in the mutated copy counts as a mutant that does not build
        outcome = "no-build" if "%Error" in log.read_text() else "error"
        return row, outcome, str(line), time.monotonic() - start, ""

    built = len(log.read_text())
    remaining = max(1.0, timeout - (time.monotonic() - start))
    status = make([*overrides, "test"], bench, log, remaining)
    elapsed = time.monotonic() - start
    if status is None:
        return row, "undecided", str(line), elapsed, ""
    if status == 0:
        if row.get("proof") != "eqy":
            return row, "survived", str(line), elapsed, ""
        proved = prove_equivalent(row, out, proof_timeout)
        elapsed = time.monotonic() - start
        if proved is None:
            return row, "undecided", str(line), elapsed, ""
        evidence = {"equivalent": "eqy proved the copy equivalent",
                    "error": "eqy ended without a result"}.get(proved, "")
        return row, proved, str(line), elapsed, evidence
    evidence = check_failure(log.read_text()[built:])
    return row, ("killed" if evidence else "no-check"), str(line), elapsed, evidence


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=Path(__file__).with_name("mutants.tsv"))
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--units", default="", help="comma-separated units, all when empty")
    parser.add_argument("--ids", default="", help="comma-separated row ids, all when empty")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=float, default=900.0,
                        help="wall-clock limit per row in seconds")
    parser.add_argument("--proof-timeout", type=float, default=1800.0,
                        help="wall-clock limit of an equivalence proof in seconds")
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    args = parser.parse_args()

    rows = read_table(args.table)
    waivers = len([row for row in rows if row["waiver"]])
    if args.units:
        units = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in units]
    if args.ids:
        ids = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in ids]
    args.out = args.out.resolve()
    for row in rows:
        for path in eqy_file_lists(row["id"], args.out) if row.get("proof") == "eqy" else []:
            if "," in path:
                print(f"{row['id']}: slang would split the file list {path} at its comma; "
                      f"give an --out folder inside the checkout")
                return 1
    args.out.mkdir(parents=True, exist_ok=True)
    venv = ROOT / "build" / "pyenv" / "bin" / "python"
    if "PYTHON" not in os.environ and venv.exists():
        os.environ["PYTHON"] = str(venv)

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, args.out, args.timeout, args.proof_timeout) for row in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, line, elapsed, evidence = future.result()
            results.append((row, outcome, line, elapsed, evidence))
            print(f"{row['id']:4} {row['unit']:6} {outcome:9} {elapsed:6.0f} s  "
                  f"{row['file']}:{line or row['line']}  {evidence[:90]}", flush=True)
            for folder in (args.out / row["id"], args.out / f"{row['id']}_eqy"):
                if not args.keep and folder.exists():
                    shutil.rmtree(folder)

    results.sort(key=lambda item: item[0]["id"])
    summary = args.out / "results.tsv"
    with summary.open("w") as handle:
        handle.write("id\tunit\tkind\toutcome\tline\tseconds\tfailed check\twaiver\n")
        for row, outcome, line, elapsed, evidence in results:
            handle.write(f"{row['id']}\t{row['unit']}\t{row['kind']}\t{outcome}\t{line}\t"
                         f"{elapsed:.0f}\t{evidence}\t{row['waiver']}\n")

    counts = {}
    for _, outcome, _, _, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    print("mutants: " + ", ".join(f"{count} {name}" for name, count in sorted(counts.items())))

    waived = [row for row, outcome, _, _, _ in results if outcome == "survived" and row["waiver"]]
    # a gone or non-building row must leave the table, so it fails the run until it does
    failing = [row for row, outcome, _, _, _ in results
               if outcome in ("undecided", "no-binary", "error", "no-check", "gone", "no-build")
               or (outcome == "survived" and not row["waiver"])]
    if waivers > 2:
        print("more than two waived rows in the table")
        return 1
    for row in waived:
        print(f"{row['id']} survives, waived: {row['waiver']}")
    for row in failing:
        print(f"{row['id']} not killed: {row['file']} '{row['old']}'")
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
