import pathlib
import sys
from fractions import Fraction

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import afc_rules as rules  # noqa: E402

Q30_MAX = (1 << 31) - 1
Q30_MIN = -(1 << 31)


# ROUNDING
@pytest.mark.parametrize("value, shift, expected", [
    (5, 1, 3),      # 2.5
    (-3, 1, -1),    # -1.5
    (-5, 1, -2),    # -2.5
    (-6, 2, -1),    # -1.5
    (-7, 2, -2),    # -1.75
    (-5, 2, -1),    # -1.25
    (-1, 1, 0),     # -0.5
    (-2, 1, -1),
    (7, 0, 7),
    (-3, -4, -48),  # left shift
])
def test_rnd_half_up(value, shift, expected):
    assert rules.rnd_shift(value, shift) == expected


def test_sat_clamps_never_wraps():
    assert rules.sat(1 << 15, 16) == 32767
    assert rules.sat(-(1 << 15) - 1, 16) == -32768
    assert rules.sat(12345, 16) == 12345
    assert rules.saturates(1 << 31, 32)
    assert not rules.saturates(Q30_MIN, 32)


def test_error_and_receiver_samples_saturate():
    assert rules.error_sample(-32768, 1) == -32768
    assert rules.error_sample(32767, -1) == 32767
    assert rules.error_sample(100, 300) == -200
    assert rules.receiver_sample(32000, 1000) == 32767
    assert rules.receiver_sample(-32000, -1000) == -32768


# FILTER
@pytest.mark.parametrize("coef, expected", [
    (0x7FFFE000, 131071),          # rounds to +2.0, clamped instead of wrapping
    (0x7FFFFFFF, 131071),
    (0x7FFFDFFF, 131071),          # rounds down to the largest code without clamping
    (0x7FFF6000, 131070),          # 131069.5
    (Q30_MIN, -131072),
    (Q30_MIN + 0x2000, -131071),   # -131071.5 rounds up
    (Q30_MIN + 0x1FFF, -131072),
    (-0x2000, 0),                  # -0.5 LSB rounds up to zero
    (0x2000, 1),
])
def test_filter_coef(coef, expected):
    assert rules.filter_coef(coef) == expected


@pytest.mark.parametrize("acc, expected", [
    ((1 << 31) - (1 << 15) - 1, 32767),
    ((1 << 31) - (1 << 15), 32767),   # 32767.5 rounds to 32768 and clamps
    (1 << 31, 32767),
    ((1 << 39) - 1, 32767),
    (-(1 << 31) - (1 << 15), -32768),
    (-(1 << 31) - (1 << 15) - 1, -32768),
    (-(1 << 39), -32768),
    (3 << 15, 2),                     # 1.5
    (-(3 << 15), -1),                 # -1.5
])
def test_filter_output(acc, expected):
    assert rules.filter_output(acc) == expected


# STEP
def test_recip_table_is_middle_reciprocal():
    assert len(rules.RECIP_TABLE) == 64
    for index, entry in enumerate(rules.RECIP_TABLE):
        middle = 1 + Fraction(2 * index + 1, 128)
        exact = Fraction(1 << 16) / middle
        assert abs(entry - exact) <= Fraction(1, 2)
        assert 0 < entry < 1 << 16
        # within one LSB of 2^16 / m for every m of the interval
        low = 1 + Fraction(index, 64)
        high = 1 + Fraction(index + 1, 64)
        assert Fraction(1 << 16) / high - 1 <= entry <= Fraction(1 << 16) / low + 1
    assert rules.RECIP_TABLE[0] == 65028    # 8388608 / 129 = 65027.97
    assert rules.RECIP_TABLE[16] == 52103   # 8388608 / 161 = 52103.15
    assert rules.RECIP_TABLE[63] == 32897   # 8388608 / 255 = 32896.50


def test_step_with_zero_delta_and_zero_power():
    # den = 1, p = 0, index 0, t = MU_SHIFT - 30
    assert rules.denominator(0, 0) == 1
    assert rules.step(1000, 0, 0, 10) == (992, -20)       # 992.25
    assert rules.step(-1000, 0, 0, 10) == (-992, -20)     # -992.25
    assert rules.step(-32768, 0, 0, 10) == (-32514, -20)  # -32514 exactly, fits 16 bits
    assert rules.step(32767, 0, 0, 0) == (32513, -30)     # 32513.008
    assert rules.step(0, 0, 0, 10) == (0, -20)


def test_step_index_below_bit_zero():
    # den = 5 = 0b101, p = 2, bits 01 then zeros, index 0b010000
    assert rules.denominator(4, 1) == 5
    assert rules.step(3, 4, 1, 10) == ((3 * 52103 + 32768) >> 16, -18)
    # den = 0b1_101101_110, p = 9, index 45
    den = (1 << 9) | (45 << 3) | 6
    mantissa, shift = rules.step(1 << 14, den - 7, 7, 5)
    assert mantissa == (rules.RECIP_TABLE[45] + 2) >> 2
    assert shift == 5 + 9 - 30


def test_shift_clamp():
    pw = (1 << 37) | (45 << 31)
    assert rules.step(100, pw, 5, 31)[1] == 32   # 31 + 37 - 30 = 38
    assert rules.step(100, pw, 5, 25)[1] == 32   # exactly 32
    assert rules.step(100, pw, 5, 24)[1] == 31
    assert rules.step(100, pw, 5, 0)[1] == 7
    # at the clamp every product gives zero
    largest = 32513 * 32767
    for product in (largest, -largest, (1 << 30) - 1, -(1 << 30)):
        assert rules.rnd_shift(product, 32) == 0


# UPDATE
def test_update_rounding_and_left_shift():
    assert rules.update(0, 1, 1, 1) == (1, False)      # 0.5 rounds up
    assert rules.update(0, -1, 1, 1) == (0, False)     # -0.5 rounds up
    assert rules.update(0, -3, 1, 1) == (-1, False)    # -1.5
    assert rules.update(10, 3, -4, 5) == (250, False)
    assert rules.update(0, 1, -30, 1) == (1 << 30, False)


def test_update_saturates_both_ways():
    assert rules.update(Q30_MAX - 1000, 1000, 0, 1) == (Q30_MAX, False)
    assert rules.update(Q30_MAX - 1000, 1001, 0, 1) == (Q30_MAX, True)
    assert rules.update(Q30_MAX, 1, 0, 1) == (Q30_MAX, True)
    assert rules.update(Q30_MIN + 10, -10, 0, 1) == (Q30_MIN, False)
    assert rules.update(Q30_MIN + 10, -11, 0, 1) == (Q30_MIN, True)
    assert rules.update(Q30_MIN, 5, 0, -1) == (Q30_MIN, True)
    assert rules.update(0, 32513, -30, 32767) == (Q30_MAX, True)
    assert rules.update(0, -32514, -30, 32767) == (Q30_MIN, True)


# PROBE
def test_xorshift32_known_values():
    # from 1: x ^= x << 13 gives 0x2001, x >> 17 is 0, x ^= x << 5 gives 0x2001 ^ 0x40020
    assert rules.xorshift32(1) == 0x00042021
    # from 0x42021: 0x84042000 ^ 0x42021 = 0x84000021, ^ 0x4200 = 0x84004221,
    # ^ (0x84004221 << 5 masked = 0x80084420) = 0x04080601
    assert rules.xorshift32(0x00042021) == 0x04080601
    # the top bit shifted out by << 13 and << 5
    assert rules.xorshift32(0x80000000) == 0x80084000
    # first output of Marsaglia's published example seed
    assert rules.xorshift32(2463534242) == 723471715


def test_probe_uniform_is_signed_upper_half():
    assert rules.probe_uniform(0x00042021) == 4
    assert rules.probe_uniform(0x04080601) == 0x0408
    assert rules.probe_uniform(0x80084000) == 0x8008 - 0x10000
    assert rules.probe_uniform(0xFFFF0000) == -1


def test_seed_zero_replaced():
    assert rules.seed_state(0) == 0x9E3779B9
    assert rules.seed_state(1 << 32) == 0x9E3779B9
    assert rules.seed_state(7) == 7
    assert rules.seed_state(0xFFFFFFFF) == 0xFFFFFFFF


def test_envelope_attack_and_release():
    # attack: |g| 1000 is 256000 in Q1.23, a sixteenth of the way
    assert rules.envelope(0, 1000, 4, 10) == 16000
    assert rules.envelope(0, -1000, 4, 10) == 16000
    assert rules.envelope(0, -32768, 0, 10) == 1 << 23
    # release by 1/1024, rounded down
    assert rules.envelope(16000, 0, 4, 10) == 16000 - 15
    assert rules.envelope(16000, 10, 4, 10) == 16000 - ((16000 - 2560) >> 10)
    # a difference below one step moves nothing either way
    assert rules.envelope(1023, 0, 4, 10) == 1023
    assert rules.envelope(256000 - 15, 1000, 4, 10) == 256000 - 15
    assert rules.envelope(256000, 1000, 4, 10) == 256000


def test_probe_level_clamp():
    full = 1 << 23
    assert rules.probe_level(full, 0x3000, 32, 0x2000) == 6144     # 0.1875
    assert rules.probe_level(0, 0x3000, 32, 0x2000) == 32
    assert rules.probe_level(full, 0xFFFF, 32, 0x2000) == 0x2000
    assert rules.probe_level(full - 1, 0xFFFF, 0, 0x7FFF) == 32767  # floor of 32767.496
    # PROBE_MAX wins over a larger PROBE_MIN
    assert rules.probe_level(0, 0x3000, 100, 50) == 50
    assert rules.probe_level(full, 0x3000, 100, 50) == 50


def test_probe_sample_rounding():
    assert rules.probe_sample(32, -512) == 0       # -0.5
    assert rules.probe_sample(32, -513) == -1
    assert rules.probe_sample(32, 512) == 1        # 0.5
    assert rules.probe_sample(32767, -32768) == -32767
    assert rules.probe_sample(32767, 32767) == 32766


# MONITOR
def test_power_average_rounds_down():
    assert rules.power_average(10, 0, 2) == 7      # -2.5 goes to -3
    assert rules.power_average(0, 3, 2) == 2       # 2.25
    assert rules.power_average(100, 7, 0) == 49
    assert rules.power_average(0, -32768, 0) == 1 << 30
    assert rules.power_average(1, 0, 31) == 0      # -1 >> 31 is -1


def test_divergence_condition():
    assert rules.divergence_condition(401, 100, 2, 99)
    assert not rules.divergence_condition(400, 100, 2, 99)
    assert not rules.divergence_condition(401, 100, 2, 100)
    assert rules.divergence_condition(101, 100, 0, 0)
