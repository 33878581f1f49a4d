"""LNS8 arithmetic rules of Lintel-ATTN, bit-exact.

The transaction-level model, every test and the generator of the RTL
constant tables import this module. Integers only: no float enters a result.
"""

import math

# FORMAT
EXP_MIN = -64            # reserved for zero
EXP_SAT = 63
ZERO = 0x40              # canonical zero byte: sign 0, exponent -64
FRAC_BITS = 16           # linear values carry 16 fraction bits
ONE = 1 << FRAC_BITS
ACC_MIN = -(1 << 31)
ACC_MAX = (1 << 31) - 1
SCORE_SHIFT = 18         # score s = q.k / 4 with 16 fraction bits
MASK_FLOOR = -8          # gain 0.5
NET_DIM = 64
HEADS = 4
HEAD_DIM = 16
FFN_DIM = 128
LAYERS = 4

# CONSTANT TABLES
# 2^(f/8) with 16 fraction bits
EXP_TABLE = [round((2.0 ** (f / 8.0)) * ONE) for f in range(8)]
# rounding thresholds 2^((k+0.5)/8), fraction part only, 16 bits
ROUND_TABLE = [round((2.0 ** ((k + 0.5) / 8.0)) * ONE) - ONE for k in range(8)]


def _sigmoid_thresholds():
    table = []
    for code in range(-7, 1):
        level = 2.0 ** ((code - 0.5) / 8.0)
        logit = math.log(level / (1.0 - level))
        table.append(math.ceil(logit * ONE))
    return table


# z >= SIGMOID_TABLE[i] raises the mask code above -8 + i
SIGMOID_TABLE = _sigmoid_thresholds()


# BYTE FIELDS
def decode(byte):
    """Return (sign, exponent); exponent -64 means zero."""
    byte &= 0xFF
    sign = byte >> 7
    exp = byte & 0x7F
    if exp >= 64:
        exp -= 128
    return sign, exp


def encode(sign, exp):
    if exp == EXP_MIN:
        return ZERO
    assert -63 <= exp <= 63
    return ((sign & 1) << 7) | (exp & 0x7F)


def is_zero(byte):
    return decode(byte)[1] == EXP_MIN


def saturate(sign, exp):
    """Wide exponent to LNS8: above 63 saturates, below -63 is zero."""
    if exp > EXP_SAT:
        return encode(sign, EXP_SAT)
    if exp < -EXP_SAT:
        return ZERO
    return encode(sign, exp)


# MULTIPLY
def mul(a, b):
    sa, ea = decode(a)
    sb, eb = decode(b)
    if ea == EXP_MIN or eb == EXP_MIN:
        return ZERO
    return saturate(sa ^ sb, ea + eb)


# LOG TO LINEAR
def exp_to_lin(exp):
    """Magnitude of 2^(exp/8) with 16 fraction bits, for any integer exp."""
    whole = exp >> 3
    frac = exp & 7
    if whole >= 0:
        return EXP_TABLE[frac] << whole
    return EXP_TABLE[frac] >> (-whole)


def lin(byte):
    sign, exp = decode(byte)
    if exp == EXP_MIN:
        return 0
    mag = exp_to_lin(exp)
    return -mag if sign else mag


# LINEAR TO LOG
def wide_exp(value):
    """Rounded log2 of |value| in eighths, unsaturated.

    value is a linear integer with 16 fraction bits and must be nonzero.
    Returns (sign, exponent).
    """
    assert value != 0
    sign = 1 if value < 0 else 0
    mag = -value if sign else value
    lead = mag.bit_length() - 1
    if lead >= 16:
        mant = (mag >> (lead - 16)) & 0xFFFF
    else:
        mant = (mag << (16 - lead)) & 0xFFFF
    frac = sum(1 for threshold in ROUND_TABLE if mant >= threshold)
    return sign, 8 * (lead - FRAC_BITS) + frac


def from_lin(value):
    if value == 0:
        return ZERO
    sign, exp = wide_exp(value)
    return saturate(sign, exp)


def relu_from_lin(value):
    return from_lin(value) if value > 0 else ZERO


def divide(num, den):
    """num / den, both linear, through unsaturated exponents."""
    if num == 0 or den == 0:
        return ZERO
    sign_n, exp_n = wide_exp(num)
    sign_d, exp_d = wide_exp(den)
    return saturate(sign_n ^ sign_d, exp_n - exp_d)


# ACCUMULATE
def sat32(value):
    return max(ACC_MIN, min(ACC_MAX, value))


def dot(a_bytes, b_bytes):
    """Linear sum of LNS8 products, as the MAC accumulates it."""
    total = 0
    for a, b in zip(a_bytes, b_bytes):
        total += lin(mul(a, b))
    assert ACC_MIN <= total <= ACC_MAX
    return total


def matvec(matrix_rows, vector):
    return [dot(row, vector) for row in matrix_rows]


# RMSNORM
def rmsnorm(x, gain):
    """h = x / rms(x) * g, x linear (signed 32-bit), g and h LNS8."""
    exps = [None if v == 0 else wide_exp(v) for v in x]
    present = [e for e in exps if e is not None]
    if not present:
        return [ZERO] * len(x)
    top = max(e for _, e in present)
    total = 0
    for item in present:
        diff = 2 * (item[1] - top)
        total += exp_to_lin(diff)
    _, exp_sum = wide_exp(total)
    rms2 = 2 * top + exp_sum - 48      # twice log2(rms) in eighths, 64 = 2^6
    out = []
    for item, g in zip(exps, gain):
        sign_g, exp_g = decode(g)
        if item is None or exp_g == EXP_MIN:
            out.append(ZERO)
            continue
        sign_x, exp_x = item
        exp_h = (2 * exp_x + 2 * exp_g - rms2 + 1) >> 1
        out.append(saturate(sign_x ^ sign_g, exp_h))
    return out


# SOFTMAX2 AND VALUE SUM
def ceil_score(score):
    """Integer part, rounded up, of score / 2^18."""
    return -((-score) >> SCORE_SHIFT)


def weight_code(score, peak):
    """LNS8 code of 2^(s - m) for a score and the integer running maximum."""
    diff = score - (peak << SCORE_SHIFT)
    exp = (diff + (1 << 14)) >> 15
    if exp < -EXP_SAT:
        return ZERO
    return encode(0, exp)


def attend(blocks):
    """Online softmax2 over page blocks for one head.

    blocks: list of lists of (score, key_ok, value_bytes[16], value_ok).
    The running maximum covers every score whose key decoded (key_ok); the
    sums take a slot only when its value decoded too. Returns o[16] in LNS8.
    """
    peak = None
    num = [0] * HEAD_DIM
    den = 0
    for block in blocks:
        scores = [s for s, key_ok, _, _ in block if key_ok]
        if scores:
            block_peak = max(ceil_score(s) for s in scores)
            if peak is None:
                peak = block_peak
            elif block_peak > peak:
                shift = min(block_peak - peak, 31)
                num = [n >> shift for n in num]
                den >>= shift
                peak = block_peak
        for score, key_ok, value, value_ok in block:
            if not (key_ok and value_ok):
                continue
            weight = weight_code(score, peak)
            den += lin(weight)
            for j in range(HEAD_DIM):
                num[j] += lin(mul(weight, value[j]))
    assert 0 <= den <= ACC_MAX
    return [divide(n, den) for n in num]


# MASK
def sigmoid_code(z):
    """Mask exponent for a linear logit: sigmoid with the floor at -8."""
    return MASK_FLOOR + sum(1 for threshold in SIGMOID_TABLE if z >= threshold)


def mask_byte(code):
    return encode(0, code)


def bypass_step(code):
    """One frame of the bypass decay towards unity."""
    return min(code + 1, 0)


def fade_in(previous, network, frame_index):
    """Output code on the frame_index-th network frame after recovery (1-based)."""
    reach = 8 - frame_index
    if reach <= 0:
        return network
    return max(network - reach, min(network + reach, previous))
