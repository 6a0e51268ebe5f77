#!/usr/bin/env python3
"""Write an Icarus testbench that runs one netlist on the platform cell models
and on its flat view side by side, under random inputs, and compares every
output each cycle."""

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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--flat", type=pathlib.Path, required=True,
                        help="flat view, with its module renamed to <module>_flat")
    parser.add_argument("--module", required=True)
    parser.add_argument("--cycles", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    options = parser.parse_args()

    ports = read_ports(options.flat.read_text(), options.module + "_flat")
    names = [name for _, _, name in ports]
    if "clk_i" not in names or "rst_ni" not in names:
        sys.exit("gate_views_tb: the module has no clk_i or rst_ni")
    inputs = [(width, name) for direction, width, name in ports
              if direction == "input" and name not in ("clk_i", "rst_ni")]
    outputs = [(width, name) for direction, width, name in ports if direction == "output"]
    if not outputs:
        sys.exit("gate_views_tb: the module has no outputs")

    lines = ["`timescale 1ns / 1ps", "", "module gate_views_tb;", "",
             "  reg clk_i = 1'b0;", "  reg rst_ni = 1'b0;"]
    for width, name in inputs:
        lines.append(f"  reg [{width - 1}:0] {name} = {width}'d0;")
    for width, name in outputs:
        lines.append(f"  wire [{width - 1}:0] platform_{name};")
        lines.append(f"  wire [{width - 1}:0] flat_{name};")
    lines.append("")

    for view, module in (("platform", options.module), ("flat", options.module + "_flat")):
        connections = [f".{name}({name})" for name in ("clk_i", "rst_ni")]
        connections += [f".{name}({name})" for _, name in inputs]
        connections += [f".{name}({view}_{name})" for _, name in outputs]
        lines.append(f"  {module} u_{view} (")
        lines.append(",\n".join(f"      {c}" for c in connections))
        lines.append("  );")
        lines.append("")

    total = sum(width for width, _ in outputs)
    label = max(len(name) for _, name in outputs)
    lines += [
        "  always #5 clk_i = ~clk_i;",
        "",
        f"  integer seed = {options.seed};",
        "  integer cycle;",
        "  integer index;",
        "  integer mismatches = 0;",
        "  integer unknown = 0;",
        "  reg sparse = 1'b0;",
        f"  reg [{total - 1}:0] previous;",
        f"  reg [{total - 1}:0] toggled = {total}'d0;",
        "",
        f"  task check(input platform, input flat, input [{8 * label - 1}:0] port, input integer position);",
        "    begin",
        "      if (platform !== flat) begin",
        "        if (platform === 1'bx || flat === 1'bx) begin",
        "          unknown = unknown + 1;",
        "        end else begin",
        "          mismatches = mismatches + 1;",
        "          if (mismatches <= 10)",
        "            $display(\"MISMATCH cycle %0d %0s[%0d] platform %b flat %b\", cycle, port, position,",
        "                     platform, flat);",
        "        end",
        "      end",
        "    end",
        "  endtask",
        "",
        "  task compare;",
        "    begin",
    ]
    for width, name in outputs:
        lines += [
            f"      for (index = 0; index < {width}; index = index + 1)",
            f"        check(platform_{name}[index], flat_{name}[index], \"{name}\", index);",
        ]
    everything = "{" + ", ".join(f"platform_{name}" for _, name in outputs) + "}"
    lines += [
        f"      toggled = toggled | (previous ^ {everything});",
        f"      previous = {everything};",
        "    end",
        "  endtask",
        "",
        "  // inputs change after the falling edge, outputs are compared on both sides of it",
        "  // and after the rising edge",
        "  initial begin",
        f"    for (cycle = 0; cycle < {options.cycles}; cycle = cycle + 1) begin",
        "      @(negedge clk_i);",
        "      #1 compare;",
        "      rst_ni = cycle >= 4 && ($random(seed) & 1023) != 0;",
        "      if (($random(seed) & 63) == 0) sparse = !sparse;",
    ]
    for width, name in inputs:
        words = ", ".join("$random(seed)" for _ in range((width + 31) // 32))
        lines.append(f"      {name} = {{{words}}};")
        lines.append(f"      if (sparse) {name} = {name} & {{{words}}} & {{{words}}};")
    lines += [
        "      #1 compare;",
        "      @(posedge clk_i);",
        "      #1 compare;",
        "    end",
        "    $display(\"checked %0d cycles, %0d output bits, %0d toggled, %0d mismatches, %0d with one side unknown\",",
        f"             {options.cycles}, {total}, $countones(toggled), mismatches, unknown);",
        "    if (mismatches == 0) $display(\"RESULT gate_views PASS\");",
        "    else $display(\"RESULT gate_views FAIL\");",
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    options.out.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
