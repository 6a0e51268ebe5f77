import pathlib
import subprocess
import sys

import pytest

MODEL = pathlib.Path(__file__).resolve().parents[1]
CASES = MODEL.parent / "tests" / "cases"


@pytest.fixture(scope="module")
def generated(tmp_path_factory):
    out = tmp_path_factory.mktemp("cases")
    subprocess.run([sys.executable, str(MODEL / "gen_cases.py"), "--cases", str(CASES),
                    "--out", str(out)], check=True, capture_output=True)
    return out


def _read_config(folder):
    regions = []
    keys = set()
    for line in (folder / "config.txt").read_text().splitlines():
        parts = line.split()
        keys.add(parts[0])
        if parts[0] == "region":
            regions.append((int(parts[1]), int(parts[2]), int(parts[3], 16), int(parts[4])))
        if parts[0] == "jobs":
            jobs = int(parts[1])
    return keys, regions, jobs


@pytest.mark.parametrize("name", sorted(p.stem for p in CASES.glob("*.json")))
def test_case_files_agree(generated, name):
    folder = generated / name
    keys, regions, jobs = _read_config(folder)
    assert {"dring_base", "dring_log2", "cring_base", "cring_log2", "jobs", "slot_ready",
            "coef", "seed"} <= keys
    records = (folder / "expect_records.txt").read_text().splitlines()
    assert len(records) == jobs
    expected_bytes = {}
    for index, line in enumerate(records):
        fields = line.split()
        status = int(fields[3])
        counts = [int(v) for v in fields[7:11]]
        for stream, count in enumerate(counts):
            if count:
                expected_bytes[index, stream] = count
        if status != 0:
            assert counts == [0, 0, 0, 0]
    assert {(job, stream): size for job, stream, _, size in regions if size} == expected_bytes
    covered = set()
    for _, _, base, size in regions:
        assert base % 32 == 0
        covered.update(range(base, base + size))
    masked = 0
    for line in (folder / "expect_llr.hex").read_text().splitlines():
        address, mask, data = line.split()
        address = int(address, 16)
        mask = int(mask, 16)
        assert len(data) == 64 and address % 32 == 0
        for b in range(32):
            if mask >> b & 1:
                assert address + b in covered
                masked += 1
    assert masked == len(covered)
    for line in (folder / "pilots.txt").read_text().splitlines():
        fields = line.split()
        assert len(fields) == 8
        assert int(fields[0]) < jobs
        assert all(int(c, 16) in (0, 4, 5, 6, 7) for c in fields[4:])
    for line in (folder / "mem.hex").read_text().splitlines():
        address, data = line.split()
        assert int(address, 16) % 32 == 0 and len(data) == 64


def test_sweeps_expand_to_every_combination():
    sys.path.insert(0, str(MODEL))
    import gen_cases
    definition = {
        "jobs": [{"prb_count": 7}],
        "sweeps": [{"job": {"mapping_type_b": 1},
                    "fields": {"double_symbol": [0, 1], "allocation": [[0, 4], [2, 9], [5, 9]]}}],
    }
    jobs = gen_cases.expand_sweeps(definition)
    assert jobs[0] == {"prb_count": 7}
    assert len(jobs) == 7
    assert {(j["double_symbol"], j["symbol_start"], j["symbol_count"]) for j in jobs[1:]} == {
        (d, s, c) for d in (0, 1) for s, c in ((0, 4), (2, 9), (5, 9))}
    assert all(j["mapping_type_b"] == 1 for j in jobs[1:])


def test_prb_position_jobs_match(generated):
    # the three positions carry the same grid and DMRS, so they must give the same output
    folder = generated / "prb_position_24"
    _, regions, jobs = _read_config(folder)
    records = [line.split(None, 2)[2] for line in
               (folder / "expect_records.txt").read_text().splitlines()]
    assert jobs == 3 and len(set(records)) == 1
    beats = {}
    for line in (folder / "expect_llr.hex").read_text().splitlines():
        if line.strip():
            address, mask, data = line.split()
            beats[int(address, 16)] = (mask, data)
    images = []
    for _, _, base, size in sorted(regions):
        images.append([beats.get(base + offset) for offset in range(0, size, 32)])
    assert images[0] == images[1] == images[2]
