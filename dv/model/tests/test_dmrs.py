import numpy as np
import pytest
from py3gpp.nrPRBS import nrPRBS

import dmrs


# entries of TS 38.211 tables 6.4.1.1.3-3 and 6.4.1.1.3-4, as (mapping B, start,
# count, double, additional, pos3) -> positions in slot numbering
TABLE_ENTRIES = [
    ((0, 0, 14, 0, 0, 0), [2]),
    ((0, 0, 14, 0, 1, 0), [2, 11]),
    ((0, 0, 14, 0, 2, 0), [2, 7, 11]),
    ((0, 0, 14, 0, 3, 0), [2, 5, 8, 11]),
    ((0, 0, 12, 0, 1, 1), [3, 9]),
    ((0, 0, 10, 0, 2, 0), [2, 6, 9]),
    ((0, 0, 8, 0, 1, 0), [2, 7]),
    ((0, 0, 14, 1, 1, 0), [2, 10]),
    ((0, 0, 12, 1, 1, 0), [2, 8]),
    ((1, 4, 7, 0, 1, 0), [4, 8]),
    ((1, 2, 10, 0, 3, 0), [2, 5, 8, 11]),
    ((1, 0, 12, 0, 2, 0), [0, 5, 10]),
    ((1, 5, 8, 0, 2, 0), [5, 8, 11]),
    ((1, 1, 13, 0, 1, 0), [1, 11]),
    ((1, 3, 2, 0, 0, 0), [3]),
    ((1, 0, 14, 1, 1, 0), [0, 9]),
    ((1, 6, 8, 1, 1, 0), [6, 11]),
    ((1, 2, 10, 1, 1, 0), [2, 9]),
]


@pytest.mark.parametrize("args,expected", TABLE_ENTRIES)
def test_position_table(args, expected):
    assert dmrs.dmrs_positions(*args) == expected


@pytest.mark.parametrize("args", [
    (0, 0, 3, 0, 0, 0),
    (0, 0, 14, 0, 3, 1),
    (0, 0, 14, 1, 2, 0),
    (1, 0, 4, 1, 0, 0),
    (0, 4, 10, 0, 0, 0),
    (1, 10, 5, 0, 0, 0),
])
def test_position_table_rejects(args):
    assert dmrs.dmrs_positions(*args) is None


def test_c_init_corner():
    # N_ID 65535, slot 19, symbol 13, lambda 1 swaps n_SCID 0 to 1 and so picks N_ID^1:
    # 280 * 131071 mod 2^14 = 16104, times 2^17, plus 2 * 65535 + 1
    assert dmrs.c_init(19, 13, 0, 65535, 0, 1, 1) == 2110914559
    # n_SCID 1 swaps to 0, so N_ID^0 = 65535 and the last term is 0
    assert dmrs.c_init(19, 13, 65535, 0, 1, 1, 1) == 2110914558


def test_c_init_small():
    # slot 0, symbol 2, N_ID 0: 2^17 * 3 * 1
    assert dmrs.c_init(0, 2, 0, 0, 0, 0, 0) == 393216
    # n_SCID 1 selects N_ID^1 = 1: 2^17 * 3 * 3 + 2 + 1
    assert dmrs.c_init(0, 2, 0, 1, 1, 0, 0) == 1179651
    # lambda 2 adds 2^17 and keeps n_SCID
    assert dmrs.c_init(0, 2, 0, 0, 0, 2, 1) == 524288
    # without cdm scrambling lambda has no effect
    assert dmrs.c_init(0, 2, 0, 0, 0, 2, 0) == 393216
    # lambda 1 without n_SCID picks N_ID^1 and adds n_SCID bar 1
    assert dmrs.c_init(0, 0, 7, 5, 0, 1, 1) == 2 ** 17 * 11 + 11


def _py3gpp_bits(cinit, start, length):
    return np.asarray(nrPRBS(int(cinit), start + length), dtype=np.uint8)[start:]


def test_gold_against_py3gpp():
    rng = np.random.default_rng(1)
    cases = [(0, 0, 64), (1, 0, 64), ((1 << 31) - 1, 0, 64), (2110914559, 0, 128)]
    # largest carrier CRB for type 1 and type 2
    cases.append((2110914559, 12 * (2199 + 272), 12))
    cases.append((dmrs.c_init(19, 13, 65535, 65535, 1, 2, 1), 8 * (2199 + 272), 8))
    for _ in range(24):
        cases.append((int(rng.integers(0, 1 << 31)), int(rng.integers(0, 4000)),
                      int(rng.integers(1, 300))))
    for slot in (0, 19):
        for symbol in (0, 13):
            for nscid in (0, 1):
                for group in (0, 1, 2):
                    cinit = dmrs.c_init(slot, symbol, 65535, 1234, nscid, group, 1)
                    cases.append((cinit, 12 * 2199, 24))
    for cinit, start, length in cases:
        assert np.array_equal(dmrs.gold(cinit, start, length),
                              _py3gpp_bits(cinit, start, length)), (cinit, start)


def test_pilot_subcarriers():
    assert dmrs.cdm_group_subcarriers(0, 0) == [0, 2, 4, 6, 8, 10]
    assert dmrs.cdm_group_subcarriers(0, 1) == [1, 3, 5, 7, 9, 11]
    assert dmrs.cdm_group_subcarriers(1, 0) == [0, 1, 6, 7]
    assert dmrs.cdm_group_subcarriers(1, 1) == [2, 3, 8, 9]
    assert dmrs.cdm_group_subcarriers(1, 2) == [4, 5, 10, 11]
