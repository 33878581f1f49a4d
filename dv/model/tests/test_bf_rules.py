import math
import pathlib
import random
import subprocess
import sys
import zlib
from fractions import Fraction

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import bf_rules as rules  # noqa: E402

GENERATOR = pathlib.Path(__file__).resolve().parents[1] / "bf_gen_tables.py"


# ROUNDING AND SATURATION
@pytest.mark.parametrize("value, shift, expected", [
    (5, 1, 3),      # 2.5
    (-3, 1, -1),    # -1.5
    (-5, 1, -2),    # -2.5
    (-7, 2, -2),    # -1.75
    (-1, 1, 0),     # -0.5
    (7, 0, 7),
    (-3, -4, -48),  # left shift
])
def test_rnd_half_up(value, shift, expected):
    assert rules.rnd(value, shift) == expected


def test_rnd_matches_floor_of_half_up():
    rng = random.Random(3)
    for _ in range(2000):
        value = rng.randint(-(1 << 40), 1 << 40)
        shift = rng.randint(1, 20)
        assert rules.rnd(value, shift) == math.floor(Fraction(value, 1 << shift) + Fraction(1, 2))


def test_sat_clamps_never_wraps():
    assert rules.sat(1 << 15, 16) == 32767
    assert rules.sat(-(1 << 15) - 1, 16) == -32768
    assert rules.sat(12345, 16) == 12345
    assert rules.saturates(1 << 31, 32)
    assert not rules.saturates(-(1 << 31), 32)


# SERIAL COMPARISON
@pytest.mark.parametrize("a, b, expected", [
    (1, 0, True),
    (0, 1, False),
    (0, 0xFFFF, True),          # across the wrap
    (0x7FFF, 0, True),          # 2^15 - 1 ahead is the farthest newer
    (0x8000, 0, False),         # half the range is neither newer nor older
    (0, 0x8000, False),
    (5, 5, False),
    (0x0003, 0xFFFC, True),
])
def test_serial_newer_16(a, b, expected):
    assert rules.newer(a, b, 16) == expected


def test_serial_diff_at_the_wrap():
    assert rules.serial_diff(0, 0xFFFF, 16) == 1
    assert rules.serial_diff(0xFFFF, 0, 16) == -1
    assert rules.serial_diff(0x10, 0xFFFFF0, 24) == 0x20
    assert rules.not_older(5, 5, 16)
    assert rules.not_older(2, 0xFFFE, 16)
    assert not rules.not_older(0xFFFE, 2, 16)


# FIXED BEAM
def test_fixed_beam_against_float():
    rng = random.Random(5)
    for _ in range(300):
        h_f = [rng.randint(-32768, 32767) for _ in range(16)]
        h_r = [rng.randint(-32768, 32767) for _ in range(16)]
        x_f = [rng.randint(-32768, 32767) for _ in range(16)]
        x_r = [rng.randint(-32768, 32767) for _ in range(16)]
        total = rules.beam_sum(h_f, h_r, x_f, x_r)
        exact = sum(Fraction(h, 1 << 14) * Fraction(x, 1 << 15) for h, x in zip(h_f + h_r, x_f + x_r))
        expected = max(-32768, min(32767, math.floor(exact * (1 << 15) + Fraction(1, 2))))
        assert rules.beam_output(total) == expected
        assert not rules.saturates(total, rules.BEAM_SUM_W)


def test_fixed_beam_worst_case_needs_37_bits():
    worst = 32 * (-(1 << 15)) * (-(1 << 15))
    assert worst.bit_length() + 1 == 37
    assert not rules.saturates(worst, rules.BEAM_SUM_W)


# RESAMPLER TABLE
def _kaiser_numpy(t):
    return np.i0(6.0 * np.sqrt(1.0 - (t / 4.0) ** 2)) / np.i0(6.0)


def test_rs_table_against_numpy_prototype():
    for p in range(64):
        t = np.arange(8) - 3 - p / 64.0
        g = 0.9 * np.sinc(0.9 * t) * _kaiser_numpy(t)
        g = g / g.sum()
        expected = np.clip(np.floor(g * 32768 + 0.5), -32768, 32767).astype(int)
        assert rules.RS_TABLE[p] == expected.tolist(), p


def test_rs_phase_sums_are_one_within_rounding():
    for p, row in enumerate(rules.RS_TABLE):
        assert abs(sum(row) - 32768) <= 4, (p, sum(row))
        assert all(-32768 <= value <= 32767 for value in row)


def test_rs_table_is_mirror_symmetric():
    for p in range(1, 64):
        assert rules.RS_TABLE[p] == rules.RS_TABLE[64 - p][::-1], p
    row = rules.RS_TABLE[0]
    assert row[:7] == row[:7][::-1]
    assert row[3] < 32768 and row[2] > 0 and row[1] < 0  # not a plain delay


def test_rs_center_phase_is_symmetric_halfway():
    row = rules.RS_TABLE[32]
    assert row == row[::-1]
    assert row[3] == row[4]


def test_resample_interpolates_a_slow_sine():
    # A tone at 0.05 of the sample rate is read within 0.2 % of full scale at every phase.
    amplitude = 20000
    for p in range(0, 64, 3):
        position = 100 + p / 64
        samples = [round(amplitude * math.sin(2 * math.pi * 0.05 * (97 + j))) for j in range(8)]
        expected = amplitude * math.sin(2 * math.pi * 0.05 * position)
        assert abs(rules.resample(p, samples) - expected) < 0.002 * 32768, p


def test_rs_phase_is_upper_six_fraction_bits():
    assert rules.rs_phase(0) == 0
    assert rules.rs_phase((1 << 18) - 1) == 0
    assert rules.rs_phase(1 << 18) == 1
    assert rules.rs_phase(rules.MASK24) == 63


def test_generated_package_is_current():
    result = subprocess.run([sys.executable, str(GENERATOR), "--check"], capture_output=True, text=True)
    assert result.returncode == 0, result.stderr


# STEP
def test_recip_table_is_middle_reciprocal():
    for i, value in enumerate(rules.RECIP_TABLE):
        middle = 1 + (i + 0.5) / 64
        assert abs(value - 2 ** 16 / middle) <= 0.5
        assert value == math.floor(Fraction(1 << 23, 129 + 2 * i) + Fraction(1, 2))


@pytest.mark.parametrize("den, lead, index", [
    (1, 0, 0),
    (2, 1, 0),
    (3, 1, 32),
    (0x7F, 6, 63),
    (0x40, 6, 0),
    ((1 << 38) | (0x2A << 32), 38, 0x2A),
])
def test_recip_index(den, lead, index):
    assert rules.recip_index(den) == (lead, index)


def test_step_against_exact_quotient():
    # m 2^-t against 2^-MU z / den: the table's middle reciprocal is within 1/128 relative,
    # and rounding m adds at most half an LSB of m.
    rng = random.Random(11)
    for _ in range(3000):
        z = rng.randint(-32768, 32767)
        power = rng.randint(0, (1 << 37) - 1) >> rng.randint(0, 36)
        delta = rng.choice([0, 1, 0x10000, rng.randint(0, (1 << 32) - 1)])
        mu = rng.randint(0, 15)
        mantissa, shift = rules.step(z, power, delta, mu)
        if shift == rules.STEP_SHIFT_MAX:
            continue
        den = power + (delta or 1)
        # the step on the update scale: d = m b 2^-t stands for 2^-MU z b / den in Q2.30
        exact = Fraction(z, 1) / den * Fraction(1 << 30, 1 << mu)
        got = Fraction(mantissa) / Fraction(2) ** shift
        lsb = Fraction(1) / Fraction(2) ** shift
        assert abs(got - exact) <= abs(exact) / 128 + lsb / 2 + Fraction(1, 1 << 40), (z, den, mu)


def test_step_shift_range_and_zero_delta():
    assert rules.denominator(0, 0) == 1
    assert rules.step(100, 0, 0, 0) == (rules.rnd(100 * rules.RECIP_TABLE[0], 16), -30)
    # MU_SHIFT is 4 bits and q at most 38, so the largest shift is 23 and the limit of 32
    # is never reached by a legal setting
    _, shift = rules.step(100, (1 << 38) - 1, (1 << 32) - 1, 15)
    assert shift == 23


def test_update_saturates_and_leaks():
    high = (1 << 31) - 1
    assert rules.update(high - 5, 1, 0, 100, 0) == (high, True)
    assert rules.update(-(1 << 31), -1, 0, 1, 0) == (-(1 << 31), True)
    assert rules.update(1 << 20, 0, 3, 0, 4) == ((1 << 20) - (1 << 16), False)
    assert rules.update(-(1 << 20), 0, 3, 0, 4) == (-(1 << 20) + (1 << 16), False)
    assert rules.tap_delta(3, 1, 1) == 2   # 1.5 rounds up
    assert rules.tap_delta(-3, 1, 1) == -1  # -1.5 rounds up
    assert rules.tap_delta(3, -2, 5) == 60


@pytest.mark.parametrize("w, expected", [
    (0x7FFFE000, 131071),
    (-(1 << 31), -131072),
    (0x2000, 1),
    (-0x2000, 0),
    (0x1FFF, 0),
])
def test_filter_coef(w, expected):
    assert rules.filter_coef(w) == expected


def test_filter_output_rounds_and_saturates():
    assert rules.filter_output(0, 3 << 15) == -2     # 0 - 1.5 rounded half up
    assert rules.filter_output(-32768, 1 << 20) == -32768
    assert rules.filter_output(32767, -(1 << 20)) == 32767


# MIX AND CROSSFADE
def test_mix_against_fraction():
    rng = random.Random(13)
    for _ in range(1000):
        base = rng.randint(-32768, 32767)
        x = rng.randint(-32768, 32767)
        eta = rng.randint(0, 255)
        exact = base + Fraction(eta * (x - base), 256)
        expected = max(-32768, min(32767, math.floor(exact + Fraction(1, 2))))
        assert rules.mix(base, x, eta) == expected


def test_crossfade_ends_on_target():
    rng = random.Random(17)
    for _ in range(200):
        o_from = rng.randint(-32768, 32767)
        o_to = rng.randint(-32768, 32767)
        values = [rules.crossfade(o_from, o_to, k) for k in range(1, 34)]
        assert values[31] == o_to and values[32] == o_to
        for k, value in enumerate(values[:31], start=1):
            exact = o_from + Fraction((o_to - o_from) * k, 32)
            assert value == math.floor(exact + Fraction(1, 2))


# TIME BASE
@pytest.mark.parametrize("cycles, recip, expected", [
    (0, 504, 0),
    (33312, 504, 255),        # a whole period clamps at 255
    (16656, 504, 128),        # (16656 * 504) >> 16 = 128.09
    (65535, 504, 255),
    (100000, 504, 255),       # c saturates
    (130, 0xFFFF, 129),
])
def test_fraction(cycles, recip, expected):
    assert rules.fraction(cycles, recip) == expected


def test_local_time_packs_tick_and_fraction():
    assert rules.local_time(0x123456, 0x78) == 0x12345678
    assert rules.local_time(-1, 0) == 0xFFFFFF00


def test_theta_meas_from_constructed_timestamps():
    # local = remote + offset, symmetric latency
    rng = random.Random(19)
    for _ in range(500):
        offset = rng.randint(-(1 << 20), 1 << 20)  # 2^-8 tick
        latency = rng.randint(0, 64 << 8)
        remote_tx = rng.randint(0, (1 << 32) - 1)  # remote sends P at remote time
        local_tx = rng.randint(0, (1 << 32) - 1)   # local sent the echoed packet
        rx_prev = (remote_tx + offset + latency) & rules.MASK32
        echo_rx = (local_tx - offset + latency) & rules.MASK32
        a, b, theta_meas, lat = rules.measurement(rx_prev, remote_tx, echo_rx, local_tx)
        assert a == offset + latency and b == latency - offset
        assert rules.to_signed(theta_meas, 48) == offset << 16  # 2^-8 to 2^-24 units
        assert lat == latency


def test_theta_meas_odd_difference_and_wrap():
    # a - b odd: half a 2^-8 step stays exact in 2^-24 units
    a_b = rules.measurement(5, 0, 2, 0)
    assert a_b[:2] == (5, 2) and a_b[2] == 3 << 15 and a_b[3] == 3
    # timestamps across the 2^32 wrap
    a_b = rules.measurement(0x10, 0xFFFFFFF0, 0x00000000, 0xFFFFFFE0)
    assert a_b[0] == 0x20 and a_b[1] == 0x20 and a_b[2] == 0 and a_b[3] == 0x20
    # 33-bit difference of extreme a and b
    _, _, theta_meas, latency = rules.measurement(0x7FFFFFFF, 0, 0x80000000, 0)
    assert rules.to_signed(theta_meas, 48) == ((1 << 31) - 1 + (1 << 31)) << 15
    assert latency == -1  # (2^31 - 1 - 2^31) >> 1


# LOOP
def test_loop_update_clamps():
    theta, eps = rules.loop_update(0, 0, 1 << 40, 3, 11)
    assert theta == 1 << 22 and eps == 1 << 22
    theta, eps = rules.loop_update(5, 0, -(1 << 40), 3, 11)
    assert theta == (5 - (1 << 22)) & rules.MASK48 and eps == -(1 << 22)
    theta, eps = rules.loop_update(0, 100, 1000, 3, 11)
    assert theta == 125 and eps == 100 + ((1000 << 8) >> 11)
    theta, eps = rules.loop_update(0, 0, -1, 5, 15)
    assert theta == rules.MASK48 and eps == -1  # arithmetic shifts floor


def test_gear_bounds():
    # ACQ_COUNT 160: bounds 20, 40 and 80, m counted after its increment
    for count, expected in ((1, 0), (20, 0), (21, 1), (40, 1), (41, 2), (80, 2), (81, 3), (160, 3), (255, 3)):
        assert rules.gear(count, 160) == expected, count
    # ACQ_COUNT 8: bounds 1, 2, 4
    assert [rules.gear(count, 8) for count in range(1, 7)] == [0, 1, 2, 2, 3, 3]
    # ACQ_COUNT 4: bounds 0, 1, 2, so gear 0 is never used
    assert [rules.gear(count, 4) for count in range(1, 5)] == [1, 2, 3, 3]
    # ACQ_COUNT 2 starts in gear 2, 1 and 0 run every measurement at the tracking gains
    assert [rules.gear(count, 2) for count in range(1, 3)] == [2, 3]
    assert rules.gear(1, 1) == 3 and rules.gear(1, 0) == 3
    # odd counts: 255 gives bounds 31, 63, 127
    assert [rules.gear(count, 255) for count in (31, 32, 63, 64, 127, 128)] == [0, 1, 1, 2, 2, 3]


def test_gear_gains_step_and_cap():
    # the reset LOOP_GAINS: KP_ACQ 3, KI_ACQ 11, KP 5, KI 16
    assert [rules.gear_gains(g, 3, 11, 5, 16) for g in range(4)] == [(3, 11), (4, 13), (5, 15), (5, 16)]
    # capped by the tracking pair
    assert [rules.gear_gains(g, 5, 15, 5, 16) for g in range(4)] == [(5, 15), (5, 16), (5, 16), (5, 16)]
    # the sums are not wrapped to 5 bits
    assert [rules.gear_gains(g, 30, 30, 31, 31) for g in range(4)] == [(30, 30), (31, 31), (31, 31), (31, 31)]
    # a tracking pair wider than the acquisition pair takes over from gear 1
    assert [rules.gear_gains(g, 6, 17, 5, 16) for g in range(4)] == [(6, 17), (5, 16), (5, 16), (5, 16)]


def test_theta_tick_and_read_position():
    assert rules.theta_tick(0, 128) == 1
    assert rules.theta_tick(0, 127) == 0
    assert rules.theta_tick(0, -129) == rules.MASK48  # -1 after rounding
    read_int, read_frac = rules.read_position(300, 128, 0)
    assert (read_int, read_frac) == (172, 0)
    theta = (1 << 24) + (1 << 23)  # 1.5 ticks
    assert rules.read_position(300, 128, theta) == (170, 1 << 23)
    assert rules.read_position(5, 128, 0) == ((5 - 128) & rules.MASK24, 0)


def test_read_position_advances_zero_to_two():
    rng = random.Random(23)
    theta = rng.randint(0, rules.MASK48)
    eps = rules.EPSILON_MAX
    previous = rules.read_position(1000, 128, theta)[0]
    for n in range(1001, 1400):
        theta = rules.theta_tick(theta, eps)
        for _ in range(2):
            theta, _ = rules.loop_update(theta, eps, rng.choice([1, -1]) << 45, 0, 31)
        now = rules.read_position(n, 128, theta)[0]
        assert 0 <= (now - previous) & rules.MASK24 <= 2
        previous = now


def test_expected_frame_and_restart_span():
    theta = (7 << 24) + 5
    latency = 40 << 8
    # remote sends frame k at remote tick 32k + 32, arriving 40 ticks later
    k = 1000
    rx_local = 32 * k + 32 + 40 + 7
    expected = rules.expected_frame(rx_local << 8, theta, latency)
    assert expected == k
    assert not rules.restart_suspect(k & 0xFFFF, expected)
    assert not rules.restart_suspect((k + 8) & 0xFFFF, expected)
    assert rules.restart_suspect((k + 9) & 0xFFFF, expected)
    assert rules.restart_suspect((k - 9) & 0xFFFF, expected)


def test_expected_frame_at_the_tick_wrap():
    theta = 0
    latency = 0
    assert rules.expected_frame(0, theta, latency) == rules.MASK24  # frame -1 on 24 bits
    assert not rules.restart_suspect(0xFFFF, rules.expected_frame(0, theta, latency))


def test_nearest_frame():
    assert rules.nearest_frame(100, 100 << 5) == 100
    assert rules.nearest_frame(0xFFFF, 0x10000 << 5) == 0xFFFF
    assert rules.nearest_frame(0x0001, 0xFFFF << 5) == 0x10001
    assert rules.nearest_frame(5, ((1 << 19) - 1) << 5) == 5  # wraps the 19-bit frame number


# PACKETS
def test_crc_matches_zlib_little_endian():
    words = [0x12345678, 0x9ABCDEF0, 0]
    data = bytes([0x78, 0x56, 0x34, 0x12, 0xF0, 0xDE, 0xBC, 0x9A, 0, 0, 0, 0])
    assert rules.crc32_words(words) == zlib.crc32(data)
    assert rules.crc32_words([]) == 0


def test_packet_round_trip_and_checks():
    header = rules.header_words(1, 0, 1, 2, 0xBEEF, 128, (0xBEEE, 0x11223344), (0x0102, 0x55667788),
                                (0x0006, 0x41), (0x0009, 0x45, 0x3000))
    payload = list(range(-16, 16))
    previous = list(range(100, 132))
    words = rules.build_packet(header, payload, previous)
    assert len(words) == rules.PACKET_WORDS_REDUNDANT
    hdr = rules.parse_header(words)
    assert hdr["seq"] == 0xBEEF and hdr["side"] == 1 and hdr["link_state"] == 2
    assert hdr["prev_valid"] and hdr["echo_valid"] and hdr["pending_valid"] and hdr["redundant"]
    assert hdr["prev_tx_time"] == 0x11223344 and hdr["prev_seq"] == 0xBEEE
    assert hdr["echo_seq"] == 0x0102 and hdr["echo_rx_time"] == 0x55667788
    assert hdr["pending_frame"] == 0x3000 and hdr["pending_epoch"] == 9 and hdr["pending_settings"] == 0x45
    assert rules.payload_samples(words[8:24]) == payload
    assert rules.payload_samples(words[24:40]) == previous
    assert words[8] == (0xFFF0 | (0xFFF1 << 16))  # earlier sample in the low half
    assert rules.check_packet(words) is None
    bad = list(words)
    bad[9] ^= 1
    assert rules.check_packet(bad) == "crc"
    assert rules.check_packet(words[:-1]) == "length"
    short = rules.build_packet(header, payload)  # REDUNDANT set in word 0 but 25 words
    assert rules.check_packet(short) == "length"


def test_invalid_fields_are_zero():
    header = rules.header_words(0, 1, 0, 1, 7, 64, None, None, (0, 0x40), None)
    assert header[0] == 1 | (1 << 5) | (1 << 7) | (7 << 16)
    assert header[1] == 64 and header[2:5] == [0, 0, 0] and header[6] == 0 and header[7] == 0


def test_version_checked_after_crc():
    header = rules.header_words(0, 0, 0, 1, 7, 64, None, None, (0, 0x40), None)
    header[0] = (header[0] & ~0xF) | 2
    words = rules.build_packet(header, [0] * 32)
    assert rules.check_packet(words) == "version"


# EPOCHS
def test_epoch_order_is_total_at_half_the_space():
    assert rules.epoch_newer(3, 2)        # left wins a tie of counters
    assert not rules.epoch_newer(2, 3)
    assert rules.epoch_newer(0x0002, 0xFFFF)
    assert rules.epoch_newer(0x8000, 0x0000) and not rules.epoch_newer(0x0000, 0x8000)
    assert rules.epoch_newer(0x8005, 0x0005) and not rules.epoch_newer(0x0005, 0x8005)
    assert not rules.epoch_newer(7, 7)
    rng = random.Random(43)
    for _ in range(2000):
        a, b = rng.randrange(1 << 16), rng.randrange(1 << 16)
        if a != b:
            assert rules.epoch_newer(a, b) != rules.epoch_newer(b, a)


def test_epoch_fields_and_counter_distance():
    epoch = rules.make_epoch(0x1234, 1)
    assert epoch == 0x2469 and rules.epoch_counter(epoch) == 0x1234 and rules.epoch_owner(epoch) == 1
    assert rules.counter_ahead(5, 3) == 2
    assert rules.counter_ahead(1, 0x7FFF) == 2
    assert rules.counter_ahead(0x2000, 0) == rules.PROPOSE_SPAN
