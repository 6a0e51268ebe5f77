#!/usr/bin/env python3
"""List the flip-flop bits of a flattened model that have neither a reset nor an initial value."""

import collections
import json
import re
import sys

# fine-grained cells that hold state without any reset
NO_RESET = {"$_DFF_P_", "$_DFF_N_", "$_DFFE_PP_", "$_DFFE_PN_", "$_DFFE_NP_", "$_DFFE_NN_",
            "$_DLATCH_P_", "$_DLATCH_N_"}
WORD_LEVEL = ("$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$dlatch",
              "$mem", "$mem_v2", "$memwr", "$memwr_v2", "$memrd", "$memrd_v2")


def bit_names(netnames):
    names = {}
    for name, net in netnames.items():
        score = (not name.startswith("$"), -len(name))
        for bit in net["bits"]:
            if isinstance(bit, str):
                continue
            if bit not in names or score > names[bit][0]:
                names[bit] = (score, name.lstrip("\\"))
    return {bit: entry[1] for bit, entry in names.items()}


def main(source, target):
    module = next(iter(json.load(open(source))["modules"].values()))
    names = bit_names(module["netnames"])
    initialized = set()
    for net in module["netnames"].values():
        if "init" in net.get("attributes", {}):
            initialized.update(bit for bit in net["bits"] if not isinstance(bit, str))

    groups = collections.Counter()
    for cell in module["cells"].values():
        kind = cell["type"]
        if kind in WORD_LEVEL:
            sys.exit(f"list_undefined: word-level state cell {kind} left in the model")
        if kind not in NO_RESET:
            continue
        bit = cell["connections"]["Q"][0]
        if bit in initialized:
            continue
        name = names.get(bit, "?")
        # memory words carry no source line, so they are grouped by memory
        source_line = cell.get("attributes", {}).get("src", "").split("|")[0]
        source_line = re.sub(r"(\.\d+)+(-\d+\.\d+)?$", "", source_line).split("/")[-1]
        if not source_line:
            source_line = re.sub(r"\[\d+\]$", "", name)
        instance = ".".join(name.split(".")[:-1]) or "(top)"
        groups[(instance, source_line)] += 1

    with open(target, "w") as out:
        for (instance, source_line), bits in sorted(groups.items()):
            out.write(f"{bits:6d}  {instance}  {source_line}\n")
        out.write(f"{sum(groups.values()):6d}  total\n")
    print(f"list_undefined: {sum(groups.values())} bits in {len(groups)} groups")


if __name__ == "__main__":
    main(sys.argv[1], sys.argv[2])
