#!/usr/bin/env python3
"""Move memory write ports behind a clock gate onto the ungated clock."""

import re
import sys


def main(source, target):
    text = open(source).read()

    # gated clock: $and of the ungated clock and a clock-gate latch
    gates = {}
    for cell in re.finditer(r"  cell \$and \S+\n(.*?)  end\n", text, re.S):
        body = cell.group(1)
        ports = dict(re.findall(r"    connect \\([ABY]) (\S+)\n", body))
        if ports.get("A") == "\\clk_i" and ports.get("B", "").endswith("enable_latch"):
            gates[ports["Y"]] = ports["B"]
    if not gates:
        sys.exit("declock_memory: no clock gate found")

    moved = 0
    wires = []
    cells = []

    def rewrite(match):
        nonlocal moved
        body = match.group(0)
        clock = re.search(r"    connect \\CLK (\S+)\n", body).group(1)
        if clock not in gates:
            return body
        width = int(re.search(r"    parameter \\WIDTH (\d+)\n", body).group(1))
        enable = re.search(r"    connect \\EN (.+)\n", body).group(1)
        wire = f"$declock_enable_{moved}"
        replicated = "{ " + " ".join([gates[clock]] * width) + " }"
        wires.append(f"  wire width {width} {wire}\n")
        cells.append(
            f"  cell $and $declock_and_{moved}\n"
            f"    parameter \\A_SIGNED 0\n    parameter \\B_SIGNED 0\n"
            f"    parameter \\A_WIDTH {width}\n    parameter \\B_WIDTH {width}\n"
            f"    parameter \\Y_WIDTH {width}\n"
            f"    connect \\A {enable}\n    connect \\B {replicated}\n"
            f"    connect \\Y {wire}\n  end\n")
        moved += 1
        body = body.replace(f"    connect \\CLK {clock}\n", "    connect \\CLK \\clk_i\n")
        return body.replace(f"    connect \\EN {enable}\n", f"    connect \\EN {wire}\n")

    text = re.sub(r"  cell \$memwr_v2 \S+\n.*?  end\n", rewrite, text, flags=re.S)
    # RTLIL declares a wire before its first use
    header = re.search(r"^module \S+\n", text, re.M).end()
    text = text[:header] + "".join(wires) + text[header:]
    index = text.rfind("\nend\n")
    text = text[:index + 1] + "".join(cells) + text[index + 1:]
    open(target, "w").write(text)
    print(f"declock_memory: {moved} write ports moved off {len(gates)} gated clocks")


if __name__ == "__main__":
    main(sys.argv[1], sys.argv[2])
