#!/usr/bin/env python3
"""Summarise a merged Verilator coverage database per RTL unit and per cover point."""

import argparse
import collections
import pathlib
import re
import sys

UNITS = ["cmd", "dma", "dmrs", "ls", "fint", "tint", "cov", "wgt", "eq", "tdec", "llr"]


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for line in path.read_text(errors="replace").splitlines():
        match = pattern.match(line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def unit_of(path):
    name = pathlib.PurePath(path).name
    if not name.startswith("ckd_") or not name.endswith(".sv"):
        return None
    stem = name[len("ckd_"):-len(".sv")]
    if stem == "top":
        return "top"
    for unit in UNITS:
        if stem == unit or stem.startswith(unit + "_"):
            return unit
    return "leaf"


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}" if total else "    -"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("database", type=pathlib.Path)
    parser.add_argument("--out", type=pathlib.Path)
    parser.add_argument("--waivers", type=pathlib.Path,
                        help="bins that cannot be hit, one per line with its reason")
    parser.add_argument("--minimum", type=float, default=90.0,
                        help="least percent of line and branch points hit, in the whole RTL "
                             "and in each unit")
    options = parser.parse_args()
    if not options.database.exists():
        sys.exit(f"{options.database} missing")
    points = read_points(options.database)
    if not points:
        sys.exit(f"{options.database} holds no coverage points")

    # code coverage per unit, over the RTL files only
    code = collections.defaultdict(lambda: collections.Counter())
    bins = collections.OrderedDict()
    for fields, count in points:
        kind = fields.get("t")
        if kind == "covergroup":
            group, point, name = fields["h"].split(".", 2)
            bins.setdefault(group, collections.OrderedDict()).setdefault(point, []).append(
                (name, count))
            continue
        if "/rtl/" not in "/" + fields.get("f", "") or kind not in ("line", "branch", "toggle"):
            continue
        unit = unit_of(fields["f"])
        if unit is None:
            continue
        for key in (unit, "all"):
            code[key][kind + "_total"] += 1
            code[key][kind + "_hit"] += count > 0

    lines = ["Code coverage of the RTL (percent of points hit, points in parentheses)", ""]
    lines.append(f"{'unit':8} {'line':>16} {'branch':>16} {'toggle':>18}")
    for unit in ["top"] + UNITS + ["leaf", "all"]:
        counts = code.get(unit)
        if not counts:
            continue
        row = f"{'ckd_' + unit if unit not in ('leaf', 'all') else unit:8}"
        for kind, width in (("line", 16), ("branch", 16), ("toggle", 18)):
            hit = counts[kind + "_hit"]
            total = counts[kind + "_total"]
            row += f" {percent(hit, total) + ' (' + str(total) + ')':>{width}}"
        lines.append(row)

    lines += ["", "Functional coverage (bins hit of bins)", ""]
    missed = []
    all_hit = all_total = 0
    for group, group_points in bins.items():
        for point, entries in group_points.items():
            hit = sum(1 for _, count in entries if count > 0)
            all_hit += hit
            all_total += len(entries)
            lines.append(f"{group + '.' + point:40} {hit:3} of {len(entries):3}")
            missed += [f"{group}.{point}.{name}" for name, count in entries if count == 0]
    lines.append(f"{'all cover points':40} {all_hit:3} of {all_total:3}")
    lines += ["", f"Bins not hit ({len(missed)})", ""] + (missed or ["none"])

    # the checks: code coverage of the whole RTL, and every unhit bin waived
    waivers = {}
    if options.waivers:
        for number, line in enumerate(options.waivers.read_text().splitlines(), 1):
            if not line.strip() or line.startswith("#"):
                continue
            name, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"{options.waivers}:{number}: waiver of {name} gives no reason")
            waivers[name] = reason.strip()
    failures = []
    for unit in ["all"] + UNITS + ["leaf"]:
        name = {"all": "RTL", "leaf": "leaf library"}.get(unit, "ckd_" + unit)
        for kind in ("line", "branch"):
            hit = code[unit][kind + "_hit"]
            total = code[unit][kind + "_total"]
            if not total:
                failures.append(f"{name} has no {kind} points")
            elif 100.0 * hit < options.minimum * total:
                failures.append(f"{name} {kind} coverage {percent(hit, total).strip()} % "
                                f"is below {options.minimum:.0f} %")
    failures += [f"bin {name} is not hit and not waived" for name in missed
                 if name not in waivers]
    lines += ["", "Waived bins", ""]
    lines += [f"{name}: {reason}" for name, reason in waivers.items()] or ["none"]
    lines += ["", "Checks", ""] + (failures or ["all passed"])

    text = "\n".join(lines) + "\n"
    print(text, end="")
    if options.out:
        options.out.write_text(text)
    if not bins:
        sys.exit("no covergroup bins in the database")
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
