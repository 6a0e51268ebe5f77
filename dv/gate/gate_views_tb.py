#!/usr/bin/env python3
"""Check the flat view of a netlist against the netlist on the platform cell
models. Each view runs alone under Icarus, on the same random inputs, and
writes its outputs at every sample; the two traces are then compared."""

import argparse
import pathlib
import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;", re.MULTILINE)


def read_ports(text, module):
    match = re.search(rf"^module {module}\b.*?;(.*?)^endmodule", text, re.MULTILINE | re.DOTALL)
    if not match:
        sys.exit(f"gate_views_tb: module {module} not found")
    return [(direction, int(high) - int(low) + 1 if high else 1, name)
            for direction, high, low, name in PORT.findall(match.group(1))]


def write_bench(options):
    ports = read_ports(options.flat.read_text(), options.module + "_flat")
    names = [name for _, _, name in ports]
    if "clk_i" not in names or "rst_ni" not in names:
        sys.exit("gate_views_tb: the module has no clk_i or rst_ni")
    inputs = [(width, name) for direction, width, name in ports
              if direction == "input" and name not in ("clk_i", "rst_ni")]
    outputs = [(width, name) for direction, width, name in ports if direction == "output"]
    if not outputs:
        sys.exit("gate_views_tb: the module has no outputs")
    module = options.module + ("_flat" if options.view == "flat" else "")

    lines = ["`timescale 1ns / 1ps", "", "module gate_views_tb;", "",
             "  reg clk_i = 1'b0;", "  reg rst_ni = 1'b0;", "  reg sparse = 1'b0;"]
    for width, name in inputs:
        lines.append(f"  reg [{width - 1}:0] {name} = {width}'d0;")
    for width, name in outputs:
        lines.append(f"  wire [{width - 1}:0] {name};")
    connections = [f".{name}({name})" for _, _, name in ports]
    lines += ["", f"  {module} u_dut (", ",\n".join(f"      {c}" for c in connections), "  );", ""]

    everything = "{" + ", ".join(name for _, name in outputs) + "}"
    lines += [
        "  always #5 clk_i = ~clk_i;",
        "",
        f"  integer seed = {options.seed};",
        "  integer cycle;",
        "  integer trace;",
        "",
        "  // inputs change after the falling edge, outputs are sampled on both sides of it",
        "  // and after the rising edge",
        "  initial begin",
        f"    trace = $fopen(\"{options.trace}\", \"w\");",
        f"    for (cycle = 0; cycle < {options.cycles}; cycle = cycle + 1) begin",
        "      @(negedge clk_i);",
        f"      #1 $fdisplay(trace, \"%b\", {everything});",
        "      rst_ni = cycle >= 4 && ($random(seed) & 1023) != 0;",
        "      if (($random(seed) & 63) == 0) sparse = !sparse;",
    ]
    for width, name in inputs:
        words = ", ".join("$random(seed)" for _ in range((width + 31) // 32))
        lines.append(f"      {name} = {{{words}}};")
        lines.append(f"      if (sparse) {name} = {name} & {{{words}}} & {{{words}}};")
    lines += [
        f"      #1 $fdisplay(trace, \"%b\", {everything});",
        "      @(posedge clk_i);",
        f"      #1 $fdisplay(trace, \"%b\", {everything});",
        "    end",
        "    $fclose(trace);",
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    options.out.write_text("\n".join(lines) + "\n")


def compare(options):
    platform = options.platform.read_text().split()
    flat = options.flat_trace.read_text().split()
    if not platform or len(platform) != len(flat) or len(platform) != 3 * options.cycles:
        print(f"trace lengths {len(platform)} and {len(flat)}, expected {3 * options.cycles}")
        print("RESULT gate_views FAIL")
        return 1
    mismatches = unknown = 0
    toggled = set()
    for sample, (left, right) in enumerate(zip(platform, flat)):
        differing = [] if left == right else \
            [(position, a, b) for position, (a, b) in enumerate(zip(left, right)) if a != b]
        for position, a, b in differing:
            if a not in "01" or b not in "01":
                unknown += 1
                continue
            mismatches += 1
            if mismatches <= 10:
                print(f"MISMATCH sample {sample} (cycle {sample // 3}) output bit "
                      f"{len(left) - 1 - position} platform {a} flat {b}")
        if sample:
            toggled.update(position for position, (a, b) in enumerate(zip(platform[sample - 1], left))
                           if a != b and a in "01" and b in "01")
    print(f"checked {options.cycles} cycles, {len(platform[0])} output bits, {len(toggled)} toggled, "
          f"{mismatches} mismatches, {unknown} with one side unknown")
    print("RESULT gate_views " + ("PASS" if mismatches == 0 else "FAIL"))
    return 0 if mismatches == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cycles", type=int, default=3000)
    commands = parser.add_subparsers(dest="command", required=True)
    bench = commands.add_parser("bench", help="write the testbench of one view")
    bench.add_argument("--flat", type=pathlib.Path, required=True,
                       help="flat view, with its module renamed to <module>_flat")
    bench.add_argument("--module", required=True)
    bench.add_argument("--view", choices=["platform", "flat"], required=True)
    bench.add_argument("--seed", type=int, default=1)
    bench.add_argument("--trace", type=pathlib.Path, required=True)
    bench.add_argument("--out", type=pathlib.Path, required=True)
    check = commands.add_parser("compare", help="compare the traces of the two views")
    check.add_argument("platform", type=pathlib.Path)
    check.add_argument("flat_trace", type=pathlib.Path)
    options = parser.parse_args()
    if options.command == "bench":
        write_bench(options)
        return 0
    return compare(options)


if __name__ == "__main__":
    sys.exit(main())
