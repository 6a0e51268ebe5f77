#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table; existing rows are kept."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# unit, its RTL files and the bench that should see a fault in them
UNITS = {
    "cmd": (["ckd_cmd.sv", "ckd_cmd_regs.sv", "ckd_cmd_ring.sv", "ckd_cmd_seq.sv"], "dv/unit/cmd"),
    "decode": (["ckd_cmd_decode.sv", "ckd_cmd_positions.sv", "ckd_cmd_ptrs_rules.sv",
                "ckd_cmd_ptrs_symbols.sv"], "dv/unit/decode"),
    "dma": (["ckd_dma.sv", "ckd_dma_read.sv", "ckd_dma_lanes.sv", "ckd_dma_gather.sv",
             "ckd_dma_pack.sv", "ckd_dma_write.sv", "ckd_dma_seq.sv", "ckd_dma_ptrs.sv"], "dv/unit/dma"),
    "dmrs": (["ckd_dmrs.sv", "ckd_dmrs_cinit.sv", "ckd_dmrs_gold.sv", "ckd_dmrs_jump.sv",
              "ckd_dmrs_seq.sv", "ckd_dmrs_ptrs.sv"], "dv/unit/dmrs"),
    "ls": (["ckd_ls.sv", "ckd_ls_despread.sv", "ckd_ls_rotate.sv"], "dv/unit/ls"),
    "fint": (["ckd_fint.sv", "ckd_fint_slope.sv", "ckd_fint_resid.sv"], "dv/unit/fint"),
    "tint": (["ckd_tint.sv", "ckd_tint_cfo.sv"], "dv/unit/tint"),
    "cov": (["ckd_cov.sv", "ckd_cov_resid.sv", "ckd_cov_norm.sv"], "dv/unit/cov"),
    "wgt": (["ckd_wgt.sv", "ckd_wgt_ctrl.sv", "ckd_wgt_seq.sv", "ckd_wgt_build.sv",
             "ckd_wgt_ldl.sv", "ckd_wgt_subst.sv", "ckd_wgt_mean.sv", "ckd_wgt_out.sv",
             "ckd_wgt_mul.sv", "ckd_wgt_cmul_wide.sv", "ckd_wgt_shift.sv"], "dv/unit/wgt"),
    "eq": (["ckd_eq.sv", "ckd_eq_layer.sv", "ckd_eq_meta.sv", "ckd_eq_cpe.sv"], "dv/unit/eq"),
    "tdec": (["ckd_tdec.sv", "ckd_tdec_bfly.sv", "ckd_tdec_stage.sv", "ckd_tdec_point.sv",
              "ckd_tdec_plan.sv", "ckd_tdec_reorder.sv", "ckd_tdec_twiddle.sv"], "dv/unit/tdec"),
    "llr": (["ckd_llr.sv", "ckd_llr_demap.sv", "ckd_llr_report.sv"], "dv/unit/llr"),
}

# fixed operator list, tried in this order; each replaces one occurrence
OPERATORS = [
    ("eq-ne", re.compile(r" == "), " != "),
    ("ne-eq", re.compile(r" != "), " == "),
    ("and-or", re.compile(r" && "), " || "),
    ("or-and", re.compile(r" \|\| "), " && "),
    ("lt-le", re.compile(r" < (?!=)"), " <= "),
    ("gt-ge", re.compile(r" > (?!=)"), " >= "),
    ("ge-gt", re.compile(r" >= "), " > "),
    ("not-drop", re.compile(r"!(?=[A-Za-z_(])"), ""),
    ("true-false", re.compile(r"1'b1"), "1'b0"),
    ("false-true", re.compile(r"1'b0"), "1'b1"),
    ("add-sub", re.compile(r" \+ "), " - "),
    ("sub-add", re.compile(r" - "), " + "),
    ("ashr-shr", re.compile(r" >>> "), " >> "),
    ("xor-or", re.compile(r" \^ "), " | "),
    ("inv-drop", re.compile(r"~(?=[A-Za-z_(])"), ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|last|first|done|busy|idle|flush|start|full|empty|abort|"
    r"enable|_en\b|pass|pointer|ptr|index|pending|credit|outstanding|stall|header|"
    r"advance|fire|accept|take|push|pop|wrap|end_|_end|bank|step|select|symbol|prb|apply_|"
    r"discard|stale|fatal|error|keep|run|left|burst|beat|addr|stream|odd|even|"
    r"=\s*1'b[01];|\+ 1'b1|<= !|[=!]= [A-Z][a-z]\w+"
)
SKIP_LINE = re.compile(
    r"^\s*(//|/\*|\*|`|import|module|endmodule|input|output|localparam|parameter|typedef|"
    r"logic|function|endfunction|return|\$error|\$fatal|genvar|end\b|else\s*$|begin)"
)


def added_lines(path, base):
    """Line numbers of path that are new or changed since the commit base."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", str(path)], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    if not diff and subprocess.run(["git", "cat-file", "-e", f"{base}:{path.relative_to(ROOT)}"],
                                   cwd=ROOT, capture_output=True).returncode != 0:
        return set(range(1, len(path.read_text().splitlines()) + 1))
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first = int(match.group(1))
        count = int(match.group(2)) if match.group(2) is not None else 1
        numbers.update(range(first, first + count))
    return numbers


def candidate_lines(path, only=None):
    lines = path.read_text().splitlines()
    body = []
    in_ports = True
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if in_ports:
            if stripped.startswith(");"):
                in_ports = False
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            break
        if not stripped or SKIP_LINE.match(text):
            continue
        if only is not None and number not in only:
            continue
        if stripped.count(";") > 1 or "assert" in stripped or "rst_ni" in stripped:
            continue
        if re.search(r"begin\s*:\s*g_", stripped):
            continue
        for name, pattern, replacement in OPERATORS:
            if pattern.search(stripped):
                new = pattern.sub(replacement, text, count=1)
                kind = "control" if CONTROL_WORDS.search(stripped) else "datapath"
                body.append((number, kind, name, text, new))
                break
    return body


def random_source(seed, tag):
    stream = bytearray()
    counter = 0
    while len(stream) < 1 << 16:
        stream += hashlib.sha256(f"{seed}:{tag}:{counter}".encode()).digest()
        counter += 1
    handle = tempfile.NamedTemporaryFile(delete=False)
    handle.write(stream)
    handle.close()
    return handle.name


def shuf(items, count, seed, tag):
    if count <= 0 or not items:
        return []
    source = random_source(seed, tag)
    keys = [f"{index}" for index in range(len(items))]
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(keys) + "\n", capture_output=True, text=True, check=True)
    Path(source).unlink()
    return [items[int(key)] for key in result.stdout.split()]


FIELDS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "proof", "waiver"]


def read_table(path):
    if not path.exists():
        return []
    with path.open(newline="") as handle:
        return list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))


def write_table(path, rows):
    with path.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t",
                                quoting=csv.QUOTE_NONE, escapechar="\\", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", type=Path, default=Path(__file__).with_name("mutants.tsv"))
    parser.add_argument("--seed", default="20261220")
    parser.add_argument("--per-unit", type=int, default=2,
                        help="rows per unit, alternately control and datapath")
    parser.add_argument("--extra", type=int, default=6,
                        help="one more row for this many units with the most candidates")
    parser.add_argument("--kind", choices=("alternate", "control", "datapath"),
                        default="alternate",
                        help="draw every row from this kind of line, and rank the units for "
                             "--extra by their candidates of that kind")
    parser.add_argument("--since", metavar="COMMIT",
                        help="draw only from lines added or changed since this commit")
    parser.add_argument("--units", nargs="+", choices=sorted(UNITS),
                        help="draw only for these units")
    args = parser.parse_args()
    units = args.units or list(UNITS)

    rows = read_table(args.table)
    taken = {(row["file"], row["old"].strip()) for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1

    pools = {}
    for unit in units:
        files = UNITS[unit][0]
        pool = {"control": [], "datapath": []}
        for name in files:
            path = ROOT / "rtl" / name
            only = added_lines(path, args.since) if args.since else None
            for number, kind, operator, old, new in candidate_lines(path, only):
                if (name, old.strip()) not in taken:
                    pool[kind].append((name, number, operator, old, new))
        pools[unit] = pool

    kinds = ("control", "datapath") if args.kind == "alternate" else (args.kind,)
    sizes = sorted(units, key=lambda unit: -sum(len(pools[unit][kind]) for kind in kinds))
    counts = {unit: args.per_unit + (1 if unit in sizes[:args.extra] else 0) for unit in units}

    added = []
    toggle = 0
    for unit in units:
        wanted = {"control": 0, "datapath": 0}
        for _ in range(counts[unit]):
            if args.kind == "alternate":
                wanted["control" if toggle == 0 else "datapath"] += 1
                toggle ^= 1
            else:
                wanted[args.kind] += 1
        for kind in ("control", "datapath"):
            tag = f"{unit}:{kind}:{len(rows)}"
            for name, number, operator, old, new in shuf(pools[unit][kind], wanted[kind],
                                                         args.seed, tag):
                added.append({
                    "id": f"m{next_id:02d}", "unit": unit, "kind": kind, "file": f"rtl/{name}",
                    "line": str(number), "operator": operator, "old": old.strip(),
                    "new": new.strip(), "test": UNITS[unit][1], "proof": "", "waiver": "",
                })
                next_id += 1

    write_table(args.table, rows + added)
    print(f"{len(added)} rows added, {len(rows) + len(added)} in {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
