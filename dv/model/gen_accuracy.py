#!/usr/bin/env python3
"""Write testbench case folders for the accuracy sweeps, each with the float model's results."""

import argparse
import copy
import json
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import channel  # noqa: E402
import gen_cases  # noqa: E402
import layout  # noqa: E402
import model  # noqa: E402
import receiver  # noqa: E402

# ci: the definitions as written at their own SNR points
# full: every 2 dB at 96 PRBs, three channel draws per point
# ratio: the two-layer channel with every modulation, for the LLR magnitude table
# the 64QAM four-layer channel has a raw BER floor of 1 to 3 %, so the QPSK and 16QAM
# definitions give the four-layer points at which the sign agreement is held
# the ptrs definitions add a common phase error per symbol and stream; ci takes the
# two-layer one at its own SNR point only
ACCURACY_NAMES = ["two_layers", "four_layers", "four_layers_qpsk", "four_layers_16qam"]
PTRS_NAMES = ["ptrs_two_layers", "ptrs_four_layers"]
SWEEPS = {
    "ci": {"names": ACCURACY_NAMES + PTRS_NAMES[:1], "snr": None, "prbs": None, "draws": 1,
           "qm": [None]},
    "full": {"names": ACCURACY_NAMES + PTRS_NAMES, "snr": list(range(0, 31, 2)),
             "prbs": 96, "draws": 3, "qm": [None]},
    "ratio": {"names": ["two_layers"], "snr": [0, 10, 20],
              "prbs": None, "draws": 1, "qm": [2, 4, 6, 8]},
}


def variant(definition, snr_db, prbs=None, draw=0, qm=None):
    result = copy.deepcopy(definition)
    result["seed"] = definition["seed"] * 100 + snr_db + 10000 * draw
    for job in result["jobs"]:
        job["channel"]["snr_db"] = snr_db
        if prbs is not None:
            job["prb_count"] = prbs
        if qm is not None:
            for layer in job["layers"]:
                layer["qm"] = qm
    return result


def llr_addresses(job, lay):
    """Byte address of every LLR of each layer, in the order of its sent bits."""
    out = {index: [] for index in range(job.num_layers)}
    for stream, layers in model.stream_layers(job).items():
        offset = job.llr_base[stream]
        width = sum(job.layers[index].qm for index in layers)
        for sym in lay.data_symbols():
            count = len(layout.stream_data_subcarriers(job, lay, sym, stream))
            rows = offset + width * np.arange(count)[:, None]
            column = 0
            for index in layers:
                qm = job.layers[index].qm
                out[index].append((rows + column + np.arange(qm)[None, :]).ravel())
                column += qm
            offset += width * count
    return {index: np.concatenate(parts) for index, parts in out.items()}


def float_results(memory, outcome, seed, snr_db):
    """Per job and layer: addresses, the float LLRs, the sent bits and the float SINR report."""
    arrays = {}
    for number, job in enumerate(outcome.jobs):
        y = model.read_grid(memory, job)
        result = receiver.run(job, y, model.coefficient_banks()[job.fir_bank])
        lay = result["layout"]
        _, bits = channel.transmit(job, np.random.default_rng(seed * 1000 + number))
        uncorrected = None
        if job.has_ptrs():
            uncorrected = receiver.run(job, y, model.coefficient_banks()[job.fir_bank],
                                       cpe_correction=False)
        addresses = llr_addresses(job, lay)
        fixed = outcome.details[number]["llr"]
        for index in range(job.num_layers):
            soft = np.concatenate([result["llr"][s.index][index].ravel()
                                   for s in lay.data_symbols()])
            expected = np.concatenate([np.asarray(fixed[s.index][index]).ravel()
                                       for s in lay.data_symbols()])
            low = int(addresses[index].min())
            span = int(addresses[index].max()) - low + 1
            image = np.frombuffer(outcome.llr.read(low, span), dtype=np.int8)[
                addresses[index] - low]
            # the addresses must pick the fixed model's own LLRs out of its image
            assert np.array_equal(image, expected), (number, index)
            assert len(soft) == len(bits[index]) == len(addresses[index])
            key = f"{number}_{index}"
            arrays[f"address_{key}"] = addresses[index]
            arrays[f"float_{key}"] = soft.astype(np.float32)
            arrays[f"bits_{key}"] = bits[index]
            arrays[f"qm_{key}"] = np.array(job.layers[index].qm)
            arrays[f"sinr_{key}"] = np.array(result["report"]["sinr"][index])
            if uncorrected is not None:
                arrays[f"uncorrected_errors_{key}"] = np.array(
                    raw_errors(uncorrected, index, bits[index]))
        arrays[f"layers_{number}"] = np.array(job.num_layers)
    arrays["jobs"] = np.array(len(outcome.jobs))
    arrays["snr_db"] = np.array(snr_db)
    return arrays


def raw_errors(result, index, bits):
    """Raw bit errors of one layer of a float model result."""
    lay = result["layout"]
    soft = np.concatenate([result["llr"][s.index][index].ravel() for s in lay.data_symbols()])
    return int(np.sum((soft < 0) != (bits == 1)))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--definitions", required=True, type=pathlib.Path)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--sweep", required=True, choices=sorted(SWEEPS))
    parser.add_argument("names", nargs="*", help="only these definitions of the sweep")
    args = parser.parse_args()
    sweep = SWEEPS[args.sweep]
    for name in sweep["names"]:
        if args.names and name not in args.names:
            continue
        definition = json.loads((args.definitions / f"{name}.json").read_text())
        for snr_db in sweep["snr"] or definition["snr_db"]:
            for draw in range(sweep["draws"]):
                for qm in sweep["qm"]:
                    case = variant(definition, snr_db, sweep["prbs"], draw, qm)
                    folder = f"{name}_{snr_db}db"
                    if qm is not None:
                        folder += f"_qm{qm}"
                    if sweep["draws"] > 1:
                        folder += f"_draw{draw}"
                    memory, config, seed = gen_cases.build_case(case)
                    outcome = model.run(memory, config)
                    gen_cases.write_case(args.out / folder, memory, config, seed, outcome)
                    np.savez_compressed(args.out / folder / "float.npz",
                                        **float_results(memory, outcome, seed, snr_db))
                    print(f"{folder}: {config.jobs} jobs")


if __name__ == "__main__":
    main()
