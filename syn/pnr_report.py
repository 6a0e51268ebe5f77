#!/usr/bin/env python3
import json
import math
import re
import sys
from pathlib import Path

NUMBER = r"(-?[0-9.]+(?:e[-+]?[0-9]+)?)"


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def match(pattern, text, where):
    found = re.search(pattern, text, re.MULTILINE)
    if not found:
        raise ReportError(f"{where}: no line matches '{pattern}'")
    return found


CORNERS = ("WC", "BC")
PATHS = [f"{check} {corner}" for check in ("setup", "hold", "recovery", "removal") for corner in CORNERS]


# a slack printed as -0.0 was negative before rounding
def negative(slack):
    return math.copysign(1.0, slack) < 0


def timing(path, routed):
    text = read(path)
    if not text.rstrip().endswith("end of report"):
        raise ReportError(f"{path} is incomplete")
    figures = {}
    area = match(rf"^cells (\d+), cell area {NUMBER} um2, macros (\d+), macro area {NUMBER} um2, "
                 rf"core area {NUMBER} um2, utilization {NUMBER} %$", text, path)
    figures["area"] = area.groups()
    for check in ("setup", "hold"):
        for corner in CORNERS:
            worst, total = match(rf"^{check} {corner} worst {NUMBER} ps, total {NUMBER} ps$", text, path).groups()
            figures[f"{check} {corner} worst"] = (float(worst), float(total))
    for kind in PATHS:
        line = match(rf"^{kind} path (.*)$", text, path).group(1)
        found = re.fullmatch(rf"{NUMBER} ps, depth \d+, \S+ -> \S+", line)
        if not found:
            raise ReportError(f"{path}: cannot parse the {kind} path '{line}'")
        figures[kind] = (float(found.group(1)), line)
    if routed:
        figures["unrouted"] = int(match(r"^unrouted nets (\d+)$", text, path).group(1))
    return figures


def power(path, when):
    text = read(path)
    section = match(rf"^{when} report_power\n-+\n((?:.*\n)*?)\n=+", text + "\n=", path).group(1)
    corners = {}
    for corner in ("WC", "BC"):
        block = match(rf"^Corner: {corner}\n((?:.*\n)*?)(?=^Corner: |\Z)", section, f"{path}, power").group(1)
        total = match(rf"^Total\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}", block,
                      f"{path}, power at {corner}").groups()
        corners[corner] = [float(value) for value in total]
    return corners


def drc(path):
    metrics = json.loads(read(path))
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"{path} has no {key}")
    return int(metrics[key])


# The cts stage reads the reports written after clock tree synthesis, so that
# a unit whose routing is still running can be read.
# A layout is named by its top module, or by the module and its flow variant
# joined by a dot (ckd_tdec_stage.slot4).
def summary(work, design, stage):
    module, _, variant = design.partition(".")
    reports = work / "reports/asap7" / module / (variant or "base")
    logs = work / "logs/asap7" / module / (variant or "base")
    routed = stage == "finish"
    cts = timing(reports / "4_cts_timing.rpt", False)
    if routed:
        final = timing(reports / "6_finish_timing.rpt", True)
        violations = drc(logs / "5_2_route.json")
        watts = power(reports / "6_finish.rpt", "finish")
    else:
        final = cts
        watts = power(reports / "4_cts_final.rpt", "cts final")

    failures = []
    lines = [f"{design}, after {stage}"]
    for check in ("setup", "hold"):
        for corner in CORNERS:
            worst, total = final[f"{check} {corner} worst"]
            lines.append(f"  {check} {corner:<10} worst {worst} ps, total {total} ps")
            if negative(worst):
                failures.append(f"{check} at {corner} {worst} ps")
    for when, figures in (("cts", cts), ("route", final))[:2 if routed else 1]:
        for kind in PATHS:
            lines.append(f"  {kind:<12} {when:<5} {figures[kind][1]}")
            if figures is final and negative(figures[kind][0]):
                failures.append(f"{kind} path {figures[kind][0]} ps")
    if routed:
        lines.append(f"  unrouted nets    {final['unrouted']}")
        lines.append(f"  routed DRC       {violations}")
        if final["unrouted"] > 0:
            failures.append(f"{final['unrouted']} unrouted nets")
        if violations > 0:
            failures.append(f"{violations} router DRC violations")
    else:
        lines.append("  routing          not routed at this stage")

    cells, cell_area, macros, macro_area, core_area, utilization = final["area"]
    lines += [
        f"  utilization      {utilization} % of {core_area} um2",
        f"  cells            {cells}, {cell_area} um2",
        f"  macros           {macros}, {macro_area} um2",
    ]
    for corner, (internal, switching, leakage, total) in watts.items():
        lines.append(f"  power {corner}         {total * 1e3:.3f} mW (internal {internal * 1e3:.3f}, "
                     f"switching {switching * 1e3:.3f}, leakage {leakage * 1e3:.4f})")
    return "\n".join(lines), failures


def main():
    if len(sys.argv) < 4 or sys.argv[2] not in ("cts", "finish"):
        sys.exit("usage: pnr_report.py WORK_HOME cts|finish LAYOUT...")
    work = Path(sys.argv[1])
    failed = False
    try:
        for design in sys.argv[3:]:
            text, failures = summary(work, design, sys.argv[2])
            print(text)
            for failure in failures:
                print(f"pnr_report: {design} fails: {failure}", file=sys.stderr)
            failed = failed or bool(failures)
    except (ReportError, ValueError, json.JSONDecodeError) as error:
        sys.exit(f"pnr_report: {error}")
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
