import json
import pathlib

import numpy as np

import check_accuracy
import descriptor
import gen_accuracy
import gen_cases
import model

ACCURACY = pathlib.Path(__file__).resolve().parents[2] / "tests" / "cases" / "accuracy"


def _write_case(folder, snr_db):
    definition = json.loads((ACCURACY / "two_layers.json").read_text())
    case = gen_accuracy.variant(definition, snr_db, prbs=4)
    memory, config, seed = gen_cases.build_case(case)
    outcome = model.run(memory, config)
    gen_cases.write_case(folder, memory, config, seed, outcome)
    np.savez_compressed(folder / "float.npz",
                        **gen_accuracy.float_results(memory, outcome, seed, snr_db))
    return outcome


def _dump(folder, outcome, change=None):
    lines = []
    for index, record in enumerate(outcome.records):
        raw = int.from_bytes(descriptor.pack_record(record), "little")
        lines.append(f"record {index} {raw:0128x}")
    for beat, (content, mask) in sorted(outcome.llr.beats.items()):
        data = bytearray(content)
        if change:
            beat, data, mask = change(beat, data, mask)
        lines.append(f"llr {beat:016x} {mask:08x} {int.from_bytes(bytes(data), 'little'):064x}")
    (folder / check_accuracy.DUMP).write_text("\n".join(lines) + "\n")


def test_model_image_passes(tmp_path):
    outcome = _write_case(tmp_path, 20)
    _dump(tmp_path, outcome)
    rows, incomplete, failures = check_accuracy.check_case(tmp_path)
    assert not incomplete and not failures
    assert len(rows) == 2 and all(r["held"] for r in rows)
    for r in rows:
        assert r["sinr_rtl"] == outcome.records[0]["sinr"][r["layer"]] / 256


def test_magnitude_ratio_of_the_model_image(tmp_path):
    outcome = _write_case(tmp_path, 0)
    _dump(tmp_path, outcome)
    rows, _, _ = check_accuracy.check_case(tmp_path)
    for r in rows:
        assert r["inside"] > 1000
        assert 0.95 < r["rtl_magnitude"] / r["float_magnitude"] < 1.05
    table = check_accuracy.ratio_table(rows)
    assert table[table.index("   * - 16QAM") + 1].startswith("     - 0.9") or \
        table[table.index("   * - 16QAM") + 1].startswith("     - 1.0")


def test_flipped_signs_missing_bytes_and_sinr_fail(tmp_path):
    outcome = _write_case(tmp_path, 20)

    def negate(beat, data, mask):
        return beat, bytearray((-np.frombuffer(bytes(data), dtype=np.int8)).astype(np.int8)
                               .tobytes()), mask
    _dump(tmp_path, outcome, negate)
    _, _, failures = check_accuracy.check_case(tmp_path)
    assert any("sign agreement" in f for f in failures)

    _dump(tmp_path, outcome, lambda beat, data, mask: (beat, data, mask & ~1))
    _, incomplete, _ = check_accuracy.check_case(tmp_path)
    assert any("not written" in f for f in incomplete)

    outcome.records[0]["sinr"][1] += 200
    _dump(tmp_path, outcome)
    _, _, failures = check_accuracy.check_case(tmp_path)
    assert any("layer 1: SINR" in f for f in failures)

    (tmp_path / check_accuracy.DUMP).unlink()
    _, incomplete, _ = check_accuracy.check_case(tmp_path)
    assert incomplete


def _write_ptrs_case(folder, snr_db):
    definition = json.loads((ACCURACY / "ptrs_two_layers.json").read_text())
    case = gen_accuracy.variant(definition, snr_db)
    memory, config, seed = gen_cases.build_case(case)
    outcome = model.run(memory, config)
    gen_cases.write_case(folder, memory, config, seed, outcome)
    np.savez_compressed(folder / "float.npz",
                        **gen_accuracy.float_results(memory, outcome, seed, snr_db))
    return outcome


def test_ptrs_case_checks_against_its_own_image(tmp_path):
    folder = tmp_path / "ptrs_two_layers_20db"
    outcome = _write_ptrs_case(folder, 20)
    _dump(folder, outcome)
    rows, incomplete, failures = check_accuracy.check_case(folder)
    assert not incomplete and not failures
    assert len(rows) == 2 and all(r["held"] for r in rows)


def test_correction_check_needs_ten_times_the_errors(tmp_path):
    folder = tmp_path / "ptrs_two_layers_20db"
    _write_ptrs_case(folder, 20)
    lines, failures = check_accuracy.correction_check([folder])
    assert not failures and len(lines) == 1 and lines[0].startswith("ptrs_two_layers:")
    arrays = dict(np.load(folder / "float.npz"))
    corrected = sum(int(np.sum((arrays[f"float_0_{i}"] < 0) != (arrays[f"bits_0_{i}"] == 1)))
                    for i in range(2))
    uncorrected = sum(int(arrays[f"uncorrected_errors_0_{i}"]) for i in range(2))
    assert uncorrected >= 10 * corrected and uncorrected > 0
    # flip float signs until the corrected errors reach a tenth of the uncorrected ones
    flips = uncorrected // 10 + 1 - corrected
    original = arrays["float_0_0"]
    soft = original.copy()
    bits = arrays["bits_0_0"]
    right = np.flatnonzero((soft < 0) == (bits == 1))[:flips]
    soft[right] = -soft[right] - 1
    arrays["float_0_0"] = soft
    np.savez_compressed(folder / "float.npz", **arrays)
    _, failures = check_accuracy.correction_check([folder])
    assert failures
    arrays["float_0_0"] = original
    for i in range(2):
        arrays[f"uncorrected_errors_0_{i}"] = np.array(0)
    np.savez_compressed(folder / "float.npz", **arrays)
    _, failures = check_accuracy.correction_check([folder])
    assert failures
