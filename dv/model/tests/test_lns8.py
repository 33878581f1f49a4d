import math
import pathlib
import random
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import lns8  # noqa: E402

ZEROS = [code for code in range(256) if lns8.decode(code)[1] == lns8.EXP_MIN]
NONZERO = [code for code in range(256) if code not in ZEROS]


def value(code):
    sign, exp = lns8.decode(code)
    if exp == lns8.EXP_MIN:
        return 0.0
    return (-1.0) ** sign * 2.0 ** (exp / 8.0)


# ZERO IS ZERO
def test_zero_codes_are_both_signs():
    assert ZEROS == [0x40, 0xC0]
    assert all(lns8.lin(code) == 0 for code in ZEROS)


@pytest.mark.parametrize("zero", [0x40, 0xC0])
def test_zero_operand_gives_zero_product(zero):
    for code in range(256):
        assert lns8.mul(zero, code) == lns8.ZERO
        assert lns8.mul(code, zero) == lns8.ZERO
        assert lns8.lin(lns8.mul(code, zero)) == 0


def test_zero_padded_band_adds_nothing():
    row = [random.Random(1).randrange(256) for _ in range(64)]
    feat = [lns8.encode(0, 8)] * 32 + [lns8.ZERO] * 32
    assert lns8.dot(row, feat) == lns8.dot(row[:32], feat[:32])
    assert lns8.dot(row, [lns8.ZERO] * 64) == 0


def test_relu_zero_code_times_large_weight_is_zero():
    # a ReLU output of zero against a weight of e = +8
    u = lns8.relu_from_lin(-5)
    assert u == lns8.ZERO
    assert lns8.mul(u, lns8.encode(0, 8)) == lns8.ZERO


def test_underflowed_product_is_zero():
    for ea in range(-63, 0):
        for eb in range(-63, 0):
            product = lns8.mul(lns8.encode(0, ea), lns8.encode(1, eb))
            if ea + eb < -63:
                assert product == lns8.ZERO
            else:
                assert lns8.decode(product) == (1, ea + eb)


def test_underflowed_softmax_weight_is_zero():
    peak = 10
    far = (peak - 9) << lns8.SCORE_SHIFT   # 2^-9 is below 2^-7.875
    assert lns8.weight_code(far, peak) == lns8.ZERO
    assert lns8.lin(lns8.weight_code(far, peak)) == 0


def test_linear_zero_converts_to_zero_code():
    assert lns8.from_lin(0) == lns8.ZERO
    assert lns8.relu_from_lin(0) == lns8.ZERO
    assert lns8.sat32(12345 + lns8.lin(lns8.ZERO)) == 12345


def test_zero_dividend_and_divisor():
    assert lns8.divide(0, 1 << 16) == lns8.ZERO
    assert lns8.divide(1 << 16, 0) == lns8.ZERO


def test_rmsnorm_all_zero_is_zero():
    gain = [lns8.encode(0, 0)] * 64
    assert lns8.rmsnorm([0] * 64, gain) == [lns8.ZERO] * 64


def test_rmsnorm_zero_elements_stay_zero():
    x = [0] * 64
    x[5] = 3 << 16
    x[9] = -(1 << 16)
    out = lns8.rmsnorm(x, [lns8.encode(0, 0)] * 64)
    assert all(out[i] == lns8.ZERO for i in range(64) if i not in (5, 9))
    assert lns8.decode(out[5])[0] == 0 and lns8.decode(out[9])[0] == 1


def test_rmsnorm_zero_gain_is_zero():
    x = [(i + 1) << 14 for i in range(64)]
    gain = [lns8.ZERO if i % 2 else lns8.encode(0, 0) for i in range(64)]
    out = lns8.rmsnorm(x, gain)
    assert all(out[i] == lns8.ZERO for i in range(1, 64, 2))


def test_attend_without_valid_value_is_zero():
    blocks = [[(1 << 18, True, [lns8.encode(0, 8)] * 16, False)]]
    assert lns8.attend(blocks) == [lns8.ZERO] * 16


def test_attend_zero_values_are_zero():
    blocks = [[(3 << 18, True, [lns8.ZERO] * 16, True), (1 << 18, True, [0xC0] * 16, True)]]
    assert lns8.attend(blocks) == [lns8.ZERO] * 16


# SOFTMAX LIMITS
def test_equal_scores_large_values_do_not_clip():
    # 128 equal scores with v = 4: the sum is 512, beyond 2^7.875, before the division
    four = lns8.encode(0, 16)
    blocks = [[(7 << 18, True, [four] * 16, True) for _ in range(16)] for _ in range(8)]
    assert lns8.attend(blocks) == [four] * 16


def test_equal_scores_largest_value():
    top = lns8.encode(0, 63)
    blocks = [[(0, True, [top] * 16, True) for _ in range(17)]]
    assert lns8.attend(blocks) == [top] * 16


def test_equal_scores_across_blocks_with_rising_maximum():
    v = [lns8.encode(i % 2, 3 * i - 20) for i in range(16)]
    low = [(-(5 << 18), True, v, True) for _ in range(16)]
    high = [(9 << 18, True, v, True) for _ in range(16)]
    out = lns8.attend([low, high])
    for code, ref in zip(out, v):
        # the low block is 2^-14 of the high one and shifts out
        assert abs(value(code) - value(ref)) <= abs(value(ref)) * (2 ** (1 / 16) - 1) * 1.01


def test_large_scores_saturate_nothing():
    v = [lns8.encode(0, 8)] * 16
    blocks = [[((1 << 31) - 1, True, v, True), (-(1 << 31), True, v, True)]]
    assert lns8.attend(blocks) == v


def test_numerator_above_range_before_division():
    big = lns8.encode(0, 60)
    entries = [(0, True, [big] * 16, True) for _ in range(100)]
    out = lns8.attend([entries])
    assert out == [big] * 16
    # the sum alone would saturate
    num = sum(lns8.lin(lns8.mul(lns8.weight_code(0, 0), big)) for _ in range(100))
    assert lns8.from_lin(num) == lns8.encode(0, 63)


def test_attend_matches_float_on_random_blocks():
    rng = random.Random(7)
    for _ in range(200):
        blocks = []
        for _ in range(rng.randint(1, 8)):
            block = []
            for _ in range(rng.randint(1, 17)):
                # within 6 of each other, so that no weight underflows 2^-7.875
                score = rng.randint(-(3 << 18), 3 << 18)
                block.append((score, True, [rng.choice(NONZERO) for _ in range(16)], True))
            blocks.append(block)
        out = lns8.attend(blocks)
        flat = [e for b in blocks for e in b]
        weights = [2.0 ** (s / 2 ** 18) for s, _, _, _ in flat]
        total = sum(weights)
        for j in range(16):
            ref = sum(w * value(e[2][j]) for w, e in zip(weights, flat)) / total
            spread = sum(w * abs(value(e[2][j])) for w, e in zip(weights, flat)) / total
            # weights and products each round by up to 2^(1/16), the output once more
            assert abs(value(out[j]) - ref) <= 0.1 * spread + 0.05 * abs(ref) + 2 ** -7


# CONVERTERS AT THEIR ROUNDING BOUNDS
def test_lin_against_float():
    for code in NONZERO:
        ref = value(code) * lns8.ONE
        whole = lns8.decode(code)[1] >> 3
        # the table rounds to 16 fraction bits before the shift
        assert abs(lns8.lin(code) - ref) <= 0.5 * 2 ** max(whole, 0) + 1.0


@pytest.mark.parametrize("whole", [-7, -3, 0, 1, 5, 7])
def test_from_lin_rounding_bounds(whole):
    for k in range(8):
        threshold = lns8.ONE + lns8.ROUND_TABLE[k]
        shift = whole
        at = threshold << shift if shift >= 0 else None
        if at is None:
            continue
        # exactly on the bound rounds up, one below rounds down
        assert lns8.wide_exp(at)[1] == 8 * whole + k + 1
        assert lns8.wide_exp(at - (1 << shift))[1] == 8 * whole + k


def test_round_table_matches_float_bounds():
    for k in range(8):
        bound = 2.0 ** ((k + 0.5) / 8.0) * lns8.ONE - lns8.ONE
        assert abs(lns8.ROUND_TABLE[k] - bound) <= 0.5


def test_from_lin_against_float():
    rng = random.Random(3)
    for _ in range(20000):
        v = rng.randint(1, (1 << 31) - 1) >> rng.randint(0, 30)
        if v == 0:
            continue
        sign = rng.randint(0, 1)
        exact = 8.0 * math.log2(v / lns8.ONE)
        got_sign, got = lns8.wide_exp(-v if sign else v)
        assert got_sign == sign
        # 16 bits below the leading one: at most 2^-12 eighths beyond the half step
        assert abs(got - exact) <= 0.5 + 8.0 * math.log2(1 + 2.0 ** -16) + 1e-9


def test_from_lin_saturates():
    assert lns8.from_lin((1 << 31) - 1) == lns8.encode(0, 63)
    assert lns8.from_lin(-(1 << 31)) == lns8.encode(1, 63)
    assert lns8.from_lin(1) == lns8.ZERO                # 2^-16 is below 2^-7.875
    assert lns8.from_lin(lns8.exp_to_lin(-63)) == lns8.encode(0, -63)


def test_mul_saturates_high():
    assert lns8.mul(lns8.encode(0, 40), lns8.encode(1, 40)) == lns8.encode(1, 63)


def test_weight_code_against_float():
    rng = random.Random(5)
    for _ in range(5000):
        peak = rng.randint(-20, 20)
        score = (peak << 18) - rng.randint(0, 10 << 18)
        code = lns8.weight_code(score, peak)
        exact = 8.0 * (score / 2 ** 18 - peak)
        if exact < -63.5:
            assert code == lns8.ZERO
        elif code != lns8.ZERO:
            assert abs(lns8.decode(code)[1] - exact) <= 0.5 + 2 ** -14


def test_sigmoid_code_bounds():
    for i, threshold in enumerate(lns8.SIGMOID_TABLE):
        assert lns8.sigmoid_code(threshold) == lns8.MASK_FLOOR + i + 1
        assert lns8.sigmoid_code(threshold - 1) == lns8.MASK_FLOOR + i


def test_sigmoid_code_against_float():
    for z in range(-8 << 16, 12 << 16, 997):
        gain = max(1.0 / (1.0 + math.exp(-z / lns8.ONE)), 0.5)
        exact = 8.0 * math.log2(gain)
        assert abs(lns8.sigmoid_code(z) - exact) <= 0.5 + 1e-4
    assert lns8.sigmoid_code(0) == lns8.MASK_FLOOR
    assert lns8.sigmoid_code(1 << 30) == 0


# BYPASS AND FADE
def test_bypass_reaches_unity_in_eight_steps():
    for start in range(-8, 1):
        code = start
        for _ in range(8):
            step = lns8.bypass_step(code)
            assert 0 <= step - code <= 1
            code = step
        assert code == 0
    # one code is below 1 dB
    assert 20 * math.log10(2) / 8 < 1.0


def test_fade_in_moves_one_code_and_lands():
    for previous in range(-8, 1):
        for network in range(-8, 1):
            code = previous
            for k in range(1, 9):
                nxt = lns8.fade_in(code, network, k)
                assert abs(nxt - code) <= 1
                code = nxt
            assert code == network
            assert lns8.fade_in(code, network, 9) == network
