#!/usr/bin/env python3
"""Hold the RTL's LLR image and records from the testbench dump to the float model."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import descriptor  # noqa: E402

BEAT = 32
DUMP = "rtl_dump.txt"
BER_LIMIT = 0.01
AGREEMENT_LIMIT = 0.995
SINR_LIMIT_DB = 0.5
LLR_LIMIT = 127
CORRECTION_RATIO = 10
MODULATIONS = {2: "QPSK", 4: "16QAM", 6: "64QAM", 8: "256QAM"}


def run_case(binary, folder, timeout):
    config = (folder / "config.txt").read_text()
    jobs = int(re.search(r"^jobs (\d+)$", config, re.MULTILINE).group(1))
    (folder / DUMP).unlink(missing_ok=True)
    command = [str(binary), "+verilator+rand+reset+2", "+TEST=case", f"+CASE={folder}",
               "+SEED=1", "+verilator+seed+1", f"+BUDGET={50_000 + 150_000 * jobs}",
               f"+DUMP={folder / DUMP}"]
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout)
        output = result.stdout + result.stderr
        passed = result.returncode == 0 and re.search(r"^RESULT \S+ PASS$", output,
                                                       re.MULTILINE) is not None
    except subprocess.TimeoutExpired:
        output = f"timeout after {timeout} s\n"
        passed = False
    (folder / "sim.log").write_text(output)
    errors = re.findall(r"ERROR (.*)", output)
    return passed, errors[0][:120] if errors else ""


def read_dump(path):
    records = {}
    beats = {}
    for line in path.read_text().splitlines():
        parts = line.split()
        if not parts:
            continue
        if parts[0] == "record":
            raw = int(parts[2], 16).to_bytes(descriptor.RECORD_BYTES, "little")
            records[int(parts[1])] = descriptor.unpack_record(raw)
        elif parts[0] == "llr":
            data = int(parts[3], 16).to_bytes(BEAT, "little")
            beats[int(parts[1], 16)] = (np.frombuffer(data, dtype=np.int8), int(parts[2], 16))
    return records, beats


def gather(beats, addresses):
    """LLR bytes at the addresses and a flag for each that the RTL wrote."""
    values = np.zeros(len(addresses), dtype=np.int64)
    written = np.zeros(len(addresses), dtype=bool)
    for i, address in enumerate(addresses.tolist()):
        beat = beats.get(address - address % BEAT)
        if beat is not None and beat[1] >> (address % BEAT) & 1:
            values[i] = beat[0][address % BEAT]
            written[i] = True
    return values, written


def check_case(folder):
    """Rows of per-layer results, what the dump lacks, and the limits missed."""
    reference = np.load(folder / "float.npz")
    dump = folder / DUMP
    if not dump.exists():
        return [], [f"{folder.name}: no dump from the testbench"], []
    records, beats = read_dump(dump)
    rows = []
    incomplete = []
    failures = []
    for job in range(int(reference["jobs"])):
        record = records.get(job)
        if record is None or record["status"] != descriptor.STATUS_OK:
            incomplete.append(f"{folder.name} job {job}: no OK record")
            continue
        for layer in range(int(reference[f"layers_{job}"])):
            key = f"{job}_{layer}"
            soft = reference[f"float_{key}"].astype(np.float64)
            bits = reference[f"bits_{key}"]
            rtl, written = gather(beats, reference[f"address_{key}"])
            if not written.all():
                incomplete.append(f"{folder.name} job {job} layer {layer}: "
                                  f"{int((~written).sum())} LLR bytes not written")
            raw_ber = float(np.mean((soft < 0) != (bits == 1)))
            agreement = float(np.mean((rtl < 0) == (soft < 0)))
            held = raw_ber < BER_LIMIT
            sinr_rtl = record["sinr"][layer] / 256
            sinr_float = float(reference[f"sinr_{key}"])
            inside = np.abs(soft) < LLR_LIMIT
            row = {"case": folder.name, "snr": int(reference["snr_db"]), "job": job,
                   "layer": layer, "layers": int(reference[f"layers_{job}"]),
                   "qm": int(reference[f"qm_{key}"]), "raw_ber": raw_ber,
                   "agreement": agreement, "held": held, "sinr_rtl": sinr_rtl,
                   "sinr_float": sinr_float, "inside": int(inside.sum()),
                   "rtl_magnitude": float(np.abs(rtl[inside]).sum()),
                   "float_magnitude": float(np.abs(soft[inside]).sum())}
            rows.append(row)
            if held and agreement < AGREEMENT_LIMIT:
                failures.append(f"{folder.name} layer {layer}: sign agreement {agreement:.4f} "
                                f"at raw BER {raw_ber:.4f}")
            if abs(sinr_rtl - sinr_float) > SINR_LIMIT_DB:
                failures.append(f"{folder.name} layer {layer}: SINR {sinr_rtl:.2f} dB, "
                                f"float {sinr_float:.2f} dB")
    return rows, incomplete, failures


def correction_check(folders):
    """Raw bit errors of the float model with and without the CPE correction, per definition.

    Only layers under the BER limit with the correction count, because at low SNR the noise
    and not the phase sets the error rate. This needs the model alone, not the testbench dump.
    """
    totals = {}
    for folder in folders:
        reference = np.load(folder / "float.npz")
        name = re.sub(r"_\d+db(_draw\d+)?$", "", folder.name)
        for job in range(int(reference["jobs"])):
            for layer in range(int(reference[f"layers_{job}"])):
                key = f"{job}_{layer}"
                if f"uncorrected_errors_{key}" not in reference:
                    continue
                bits = reference[f"bits_{key}"]
                corrected = int(np.sum((reference[f"float_{key}"] < 0) != (bits == 1)))
                entry = totals.setdefault(name, [0, 0, 0])
                if corrected < BER_LIMIT * len(bits):
                    entry[0] += corrected
                    entry[1] += int(reference[f"uncorrected_errors_{key}"])
                    entry[2] += len(bits)
    lines = []
    failures = []
    for name, (corrected, uncorrected, count) in sorted(totals.items()):
        lines.append(f"{name}: raw bit errors {uncorrected} without the CPE correction and "
                     f"{corrected} with it, over {count} bits under the BER limit")
        if count == 0 or uncorrected == 0 or uncorrected < CORRECTION_RATIO * corrected:
            failures.append(f"{name}: the CPE correction does not cut the raw BER "
                            f"{CORRECTION_RATIO} times")
    return lines, failures


def ratio_table(rows):
    """LLR magnitude of the RTL over the float model per modulation and SNR, as list-table rows."""
    snrs = sorted({r["snr"] for r in rows})
    lines = ["   * - Modulation"] + [f"     - {snr} dB" for snr in snrs]
    for qm, name in MODULATIONS.items():
        lines.append(f"   * - {name}")
        for snr in snrs:
            chosen = [r for r in rows if r["qm"] == qm and r["snr"] == snr]
            count = sum(r["inside"] for r in chosen)
            if not chosen or count == 0:
                lines.append("     - no unclipped LLR")
                continue
            ratio = sum(r["rtl_magnitude"] for r in chosen) / sum(r["float_magnitude"]
                                                                  for r in chosen)
            lines.append(f"     - {ratio:.3f} ({count} LLRs)")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", required=True, type=pathlib.Path)
    parser.add_argument("--bin", type=pathlib.Path, help="run the testbench on each case first")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--measure", action="store_true",
                        help="measure the LLR magnitude ratio only, without the acceptance limits")
    parser.add_argument("--table", type=pathlib.Path, help="write the ratio table here")
    options = parser.parse_args()

    folders = sorted(p for p in options.cases.iterdir() if (p / "float.npz").exists()) \
        if options.cases.is_dir() else []
    if not folders:
        sys.exit(f"no accuracy cases under {options.cases}")
    testbench = {}
    if options.bin:
        if not options.bin.exists():
            sys.exit(f"{options.bin} missing; build it with make tb-build")
        with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
            futures = {f: pool.submit(run_case, options.bin, f, options.timeout) for f in folders}
            testbench = {f: futures[f].result() for f in folders}

    rows = []
    failures = []
    incomplete = []
    correction_lines, failures = correction_check(folders)
    for line in correction_lines:
        print(line)
    for folder in folders:
        case_rows, case_incomplete, case_failures = check_case(folder)
        rows += case_rows
        incomplete += case_incomplete
        failures += case_failures
        if folder in testbench:
            passed, reason = testbench[folder]
            print(f"{folder.name}: testbench against the fixed-point model "
                  f"{'PASS' if passed else 'FAIL ' + reason}")
            if not passed and not options.measure:
                failures.append(f"{folder.name}: testbench checks failed")

    for r in rows:
        print(f"{r['case']} layer {r['layer']} {MODULATIONS.get(r['qm'], r['qm'])}: "
              f"raw BER {r['raw_ber']:.4f}, sign agreement {100 * r['agreement']:.2f} %"
              f"{'' if r['held'] else ' (not held)'}, SINR {r['sinr_rtl']:.2f} dB "
              f"against {r['sinr_float']:.2f} dB")
    if options.table:
        options.table.write_text("\n".join(ratio_table(rows)) + "\n")
        print("\n".join(ratio_table(rows)))
    held = [r for r in rows if r["held"]]

    # the criterion must reach four-layer jobs, not only the two-layer ones
    four = [r for r in held if r["layers"] == 4]
    if any(r["layers"] == 4 for r in rows) and not four:
        failures.append(f"no four-layer layer has a raw BER below {100 * BER_LIMIT:.0f} %")
    for message in incomplete + ([] if options.measure else failures):
        print(f"FAIL  {message}")
    if rows:
        worst = max(abs(r["sinr_rtl"] - r["sinr_float"]) for r in rows)
        print(f"SINR within {worst:.2f} dB of the float model on {len(rows)} layers")
    if held:
        lowest = min(r["agreement"] for r in held)
        print(f"sign agreement at least {100 * lowest:.2f} % on the {len(held)} layers "
              f"with a raw BER below {100 * BER_LIMIT:.0f} %")
        print(f"{len(four)} of them in four-layer jobs")
    print(f"{len(folders)} cases, {len(incomplete)} incomplete, {len(failures)} failures")
    return 1 if incomplete or (failures and not options.measure) else 0


if __name__ == "__main__":
    sys.exit(main())
