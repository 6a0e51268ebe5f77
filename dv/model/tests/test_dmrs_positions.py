import itertools

import pytest

import dmrs

# TS 38.211 section 6.4.1.1.3, PUSCH without intra-slot frequency hopping, written as rules
# over the duration l_d and dmrs-AdditionalPosition, apart from the model's tables.


def _single_type_a(ld, additional):
    # the last DMRS moves out with the duration; a third and fourth fill the gap
    if ld < 8 or additional == 0:
        return []
    if ld <= 9:
        return [7]
    if ld <= 12:
        if additional == 1:
            return [9]
        if additional == 2 or ld < 12:
            return [6, 9]
        return [5, 8, 11]
    return {1: [11], 2: [7, 11], 3: [5, 8, 11]}[additional]


def _single_type_b(ld, additional):
    if ld <= 4 or additional == 0:
        return []
    if ld <= 7:
        return [4]
    if ld <= 9:
        return [6] if additional == 1 else [3, 6]
    if additional == 3:
        return [3, 6, 9]
    last = 8 if ld <= 11 else 10
    return [last] if additional == 1 else [last // 2, last]


def _double_type_a(ld, additional):
    if additional == 0 or ld < 10:
        return []
    return [8] if ld <= 12 else [10]


def _double_type_b(ld, additional):
    if additional == 0 or ld < 8:
        return []
    return [5] if ld <= 9 else [7] if ld <= 11 else [9]


def reference_positions(mapping_type_b, start, count, double, additional, pos3):
    """First symbol of every DMRS position in slot numbering, or None where undefined."""
    if count < 1 or start + count > 14:
        return None
    if mapping_type_b:
        ld, l0, origin = count, 0, start
    else:
        ld, l0, origin = start + count, 3 if pos3 else 2, 0

    # entries that the tables leave empty or that the section excludes
    if double:
        if additional > 1 or ld < (5 if mapping_type_b else 4):
            return None
    elif not mapping_type_b and ld < 4:
        return None
    if not mapping_type_b and pos3 and additional == 3:
        return None

    if double:
        rule = _double_type_b if mapping_type_b else _double_type_a
    else:
        rule = _single_type_b if mapping_type_b else _single_type_a
    symbols = [origin + l0] + [origin + p for p in rule(ld, additional)]

    # every DMRS symbol, both of a pair, inside the allocation
    width = 2 if double else 1
    if any(p < start or p + width > start + count for p in symbols):
        return None
    return symbols


# rows of the two tables as printed, (l_d, additional) -> positions after l0
PRINTED_ROWS = {
    ("A", 1, 8, 1): [7], ("A", 1, 12, 1): [9], ("A", 1, 12, 3): [5, 8, 11],
    ("A", 1, 13, 2): [7, 11], ("A", 1, 11, 3): [6, 9], ("A", 1, 7, 3): [],
    ("B", 1, 5, 1): [4], ("B", 1, 7, 3): [4], ("B", 1, 9, 2): [3, 6], ("B", 1, 10, 2): [4, 8],
    ("B", 1, 12, 2): [5, 10], ("B", 1, 11, 3): [3, 6, 9], ("B", 1, 14, 1): [10],
    ("A", 2, 4, 1): [], ("A", 2, 10, 1): [8], ("A", 2, 13, 1): [10],
    ("B", 2, 5, 1): [], ("B", 2, 7, 1): [], ("B", 2, 8, 1): [5], ("B", 2, 11, 1): [7],
    ("B", 2, 12, 1): [9],
}


@pytest.mark.parametrize("row", sorted(PRINTED_ROWS))
def test_rules_give_printed_rows(row):
    mapping, width, ld, additional = row
    if mapping == "A":
        rule = _double_type_a if width == 2 else _single_type_a
    else:
        rule = _double_type_b if width == 2 else _single_type_b
    assert rule(ld, additional) == PRINTED_ROWS[row]


def _every_configuration():
    for mapping_type_b, double, additional, pos3 in itertools.product((0, 1), (0, 1), range(4),
                                                                      (0, 1)):
        for start in range(14):
            for count in range(1, 15 - start):
                yield mapping_type_b, start, count, double, additional, pos3


def test_whole_table_against_rules():
    wrong = []
    defined = 0
    for args in _every_configuration():
        expected = reference_positions(*args)
        defined += expected is not None
        got = dmrs.dmrs_positions(*args)
        if got != expected:
            wrong.append((args, got, expected))
    assert not wrong, wrong[:20]
    assert defined > 500

