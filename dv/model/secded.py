"""(72,64) SECDED code of Lintel-ATTN memories, bit-exact with the RTL.

Odd-weight (Hsiao) columns: the 56 weight-3 bytes in ascending order, then
the 8 smallest weight-5 bytes. Check bit j has the unit column 1 << j.
"""

from itertools import combinations

DATA_BITS = 64
CHECK_BITS = 8


def _columns():
    weight3 = sorted(sum(1 << b for b in combo) for combo in combinations(range(8), 3))
    weight5 = sorted(sum(1 << b for b in combo) for combo in combinations(range(8), 5))
    return weight3 + weight5[:8]


COLUMNS = _columns()
# row masks over the 64 data bits, one per check bit
ROW_MASKS = [sum(1 << i for i in range(DATA_BITS) if (COLUMNS[i] >> j) & 1) for j in range(CHECK_BITS)]

OK = 0
CORRECTED = 1
UNCORRECTABLE = 2


def encode(data):
    check = 0
    for j, mask in enumerate(ROW_MASKS):
        check |= (bin(data & mask).count("1") & 1) << j
    return check


def decode(data, check):
    """Return (status, corrected data)."""
    syndrome = encode(data) ^ check
    if syndrome == 0:
        return OK, data
    if bin(syndrome).count("1") == 1:
        return CORRECTED, data
    if syndrome in COLUMNS:
        return CORRECTED, data ^ (1 << COLUMNS.index(syndrome))
    return UNCORRECTABLE, data


def encode_line(words):
    """Four 64-bit words to (256-bit data, 32-bit check)."""
    data = 0
    check = 0
    for w, word in enumerate(words):
        data |= word << (64 * w)
        check |= encode(word) << (8 * w)
    return data, check


def split_line(data, check):
    return [((data >> (64 * w)) & ((1 << 64) - 1), (check >> (8 * w)) & 0xFF) for w in range(4)]
