#!/usr/bin/env python3
import json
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


def timing(path):
    text = read(path)
    if not text.rstrip().endswith("end of report"):
        raise ReportError(f"{path} is incomplete")
    figures = {}
    area = match(rf"^cells (\d+), cell area {NUMBER} um2, macros (\d+), macro area {NUMBER} um2, "
                 rf"core area {NUMBER} um2, utilization {NUMBER} %$", text, path)
    figures["area"] = area.groups()
    figures["setup"] = match(rf"^setup WC worst {NUMBER} ps, total {NUMBER} ps$", text, path).groups()
    figures["hold"] = match(rf"^hold BC worst {NUMBER} ps$", text, path).group(1)
    for kind in ("setup WC", "hold BC", "recovery WC", "recovery BC", "removal WC", "removal BC"):
        line = match(rf"^{kind} path (.*)$", text, path).group(1)
        if not re.fullmatch(rf"{NUMBER} ps, depth \d+, \S+ -> \S+", line):
            raise ReportError(f"{path}: cannot parse the {kind} path '{line}'")
        figures[kind] = line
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
def summary(work, design, stage):
    reports = work / "reports/asap7" / design / "base"
    logs = work / "logs/asap7" / design / "base"
    cts = timing(reports / "4_cts_timing.rpt")
    if stage == "cts":
        final = cts
        violations = "not routed at this stage"
        watts = power(reports / "4_cts_final.rpt", "cts final")
    else:
        final = timing(reports / "6_finish_timing.rpt")
        violations = drc(logs / "5_2_route.json")
        watts = power(reports / "6_finish.rpt", "finish")

    cells, cell_area, macros, macro_area, core_area, utilization = final["area"]
    lines = [
        f"{design}, after {stage}",
        f"  setup WC         worst {final['setup'][0]} ps, total {final['setup'][1]} ps",
        f"  hold BC          worst {final['hold']} ps",
        f"  worst setup      {final['setup WC']}",
        f"  worst hold       {final['hold BC']}",
    ]
    for when, figures in (("cts", cts), ("route", final))[:1 if stage == "cts" else 2]:
        for kind in ("recovery WC", "removal BC", "recovery BC", "removal WC"):
            lines.append(f"  {kind:<12} {when:<5} {figures[kind]}")
    lines += [
        f"  routed DRC       {violations}",
        f"  utilization      {utilization} % of {core_area} um2",
        f"  cells            {cells}, {cell_area} um2",
        f"  macros           {macros}, {macro_area} um2",
    ]
    for corner, (internal, switching, leakage, total) in watts.items():
        lines.append(f"  power {corner}         {total * 1e3:.3f} mW (internal {internal * 1e3:.3f}, "
                     f"switching {switching * 1e3:.3f}, leakage {leakage * 1e3:.4f})")
    return "\n".join(lines)


def main():
    if len(sys.argv) < 4 or sys.argv[2] not in ("cts", "finish"):
        sys.exit("usage: pnr_report.py WORK_HOME cts|finish DESIGN...")
    work = Path(sys.argv[1])
    try:
        for design in sys.argv[3:]:
            print(summary(work, design, sys.argv[2]))
    except (ReportError, ValueError, json.JSONDecodeError) as error:
        sys.exit(f"pnr_report: {error}")


if __name__ == "__main__":
    main()
