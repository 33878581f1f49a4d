import pathlib
import random
import sys
from itertools import combinations

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import secded  # noqa: E402

WORDS = [0, (1 << 64) - 1, 0x0123456789ABCDEF, 0x8000000000000001] + \
    [random.Random(9).getrandbits(64) for _ in range(4)]


def flip(word, check, position):
    """Flip codeword bit position: 0..63 data, 64..71 check."""
    if position < 64:
        return word ^ (1 << position), check
    return word, check ^ (1 << (position - 64))


def test_columns_are_distinct_odd_and_not_unit():
    assert len(set(secded.COLUMNS)) == 64
    for column in secded.COLUMNS:
        assert bin(column).count("1") in (3, 5)
    assert 0 not in secded.COLUMNS


def test_zero_word_has_zero_check():
    assert secded.encode(0) == 0


@pytest.mark.parametrize("word", WORDS)
def test_clean_word_decodes_ok(word):
    assert secded.decode(word, secded.encode(word)) == (secded.OK, word)


@pytest.mark.parametrize("word", WORDS)
def test_every_single_error_is_corrected(word):
    check = secded.encode(word)
    for position in range(72):
        bad_word, bad_check = flip(word, check, position)
        status, fixed = secded.decode(bad_word, bad_check)
        assert status == secded.CORRECTED, position
        assert fixed == word, position


@pytest.mark.parametrize("word", WORDS[:4])
def test_every_double_error_is_detected(word):
    check = secded.encode(word)
    for first, second in combinations(range(72), 2):
        bad_word, bad_check = flip(word, check, first)
        bad_word, bad_check = flip(bad_word, bad_check, second)
        status, _ = secded.decode(bad_word, bad_check)
        assert status == secded.UNCORRECTABLE, (first, second)


def test_line_round_trip():
    rng = random.Random(2)
    for _ in range(50):
        words = [rng.getrandbits(64) for _ in range(4)]
        data, check = secded.encode_line(words)
        assert data.bit_length() <= 256 and check.bit_length() <= 32
        parts = secded.split_line(data, check)
        assert [w for w, _ in parts] == words
        assert [c for _, c in parts] == [secded.encode(w) for w in words]


def test_line_word_check_positions():
    words = [0, 1 << 5, 0, 0]
    data, check = secded.encode_line(words)
    assert data == 1 << (64 + 5)
    assert check == secded.encode(1 << 5) << 8
