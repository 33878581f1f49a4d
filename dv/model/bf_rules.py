"""Bit-exact fixed-point rules of the Lintel-BF binaural beamformer.

The fixed-point model, the tests and the generator of rtl/lntl_bf_rs_pkg.sv
import this module. Every rounding is half up: add half an LSB, then shift right
arithmetically.
"""

import math
import zlib

SAMPLE_W = 16
BEAM_TAPS = 16
BEAM_COEF_FRAC = 14  # Q2.14
BEAM_SUM_W = 40
TAPS = 64
COEF_W = 32
FILTER_COEF_W = 18
FILTER_COEF_SHIFT = 14  # Q2.30 to Q2.16
ACC_W = 40
ACC_SHIFT = 16  # Q3.31 to Q1.15
POWER_W = 38
DELTA_W = 32
DEN_W = 39
RECIP_INDEX_W = 6
RECIP_W = 16
STEP_SCALE = 16
STEP_BIAS = 30
STEP_SHIFT_MAX = 32

RS_PHASES = 64
RS_TAPS = 8
RS_CENTER = 3  # tap j sits at j - 3 from the integer part of the read position
RS_SHIFT = 15
RS_CUTOFF = 0.9
RS_BETA = 6.0
RS_HALF_SPAN = 4.0

MIX_SHIFT = 8  # ETA is Q0.8
FADE_TICKS = 32
FADE_SHIFT = 5

FRAME_TICKS = 32
FRAME_SHIFT = 5
SEQ_W = 16
TICK_W = 24
TIME_W = 32
TIME_FRAC = 8
THETA_W = 48
THETA_FRAC = 24
EPSILON_W = 24
COUNT_W = 16  # cycles since the last microphone transfer
RECIP_SCALE = 16  # frac = (c * TICK_RECIP) >> 16
CORRECTION_MAX = 1 << 22  # a quarter tick in units of 2^-24
EPSILON_MAX = 1 << 22  # 2^-10 tick per tick in units of 2^-32
EPSILON_SHIFT = 8  # epsilon (2^-32) to theta (2^-24)
MEAS_SHIFT = 15  # (a - b) in 2^-8 to theta_meas = (a - b) / 2 in 2^-24
TOL_SHIFT = 16  # tolerance in 2^-8 to theta units
EPOCH_W = 16
JBUF_SLOTS = 256
RESTART_SPAN = 8

MASK16 = 0xFFFF
MASK24 = 0xFFFFFF
MASK32 = 0xFFFFFFFF
MASK48 = (1 << 48) - 1

PACKET_VERSION = 1
HEADER_WORDS = 8
PAYLOAD_WORDS = 16
PACKET_WORDS = HEADER_WORDS + PAYLOAD_WORDS + 1  # 25
PACKET_WORDS_REDUNDANT = PACKET_WORDS + PAYLOAD_WORDS  # 41

LINK_OFF = 0
LINK_ACQUIRE = 1
LINK_LOCKED = 2
LINK_LOST = 3

MODE_LOCAL = 0
MODE_BINAURAL = 1
MODE_BYPASS = 2


# BASIC OPERATIONS
def sat(value, bits):
    """Clamp to the signed range of `bits` bits."""
    high = (1 << (bits - 1)) - 1
    low = -(1 << (bits - 1))
    return high if value > high else low if value < low else value


def saturates(value, bits):
    return sat(value, bits) != value


def rnd(value, shift):
    """Round half up and shift right by `shift` (a left shift when not positive)."""
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << -shift


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def clamp(value, low, high):
    return low if value < low else high if value > high else value


def serial_diff(a, b, bits):
    """(a - b) mod 2^bits read as signed."""
    return to_signed(a - b, bits)


def newer(a, b, bits):
    """Serial comparison: a is newer than b."""
    return 1 <= ((a - b) & ((1 << bits) - 1)) <= (1 << (bits - 1)) - 1


def not_older(a, b, bits):
    """a equals b or is newer (the 'T or later' test of an apply point)."""
    return ((a - b) & ((1 << bits) - 1)) < (1 << (bits - 1))


# FIXED BEAM
def beam_sum(h_front, h_rear, x_front, x_rear):
    """Exact sum of the 32 products; x lists are newest first (x[n - k] at k)."""
    return sum(map(int.__mul__, h_front, x_front)) + sum(map(int.__mul__, h_rear, x_rear))


def beam_output(total):
    return sat(rnd(total, BEAM_COEF_FRAC), SAMPLE_W)


# RESAMPLER TABLE
def bessel_i0(x):
    """Modified Bessel function of the first kind, order 0, by its power series."""
    term = 1.0
    total = 1.0
    half = x / 2.0
    k = 0
    while term > 1e-17 * total:
        k += 1
        term *= (half / k) ** 2
        total += term
    return total


def kaiser(t):
    ratio = t / RS_HALF_SPAN
    if abs(ratio) > 1.0:
        return 0.0
    return bessel_i0(RS_BETA * math.sqrt(1.0 - ratio * ratio)) / bessel_i0(RS_BETA)


def sinc(x):
    if x == 0.0:
        return 1.0
    return math.sin(math.pi * x) / (math.pi * x)


def rs_prototype(t):
    return RS_CUTOFF * sinc(RS_CUTOFF * t) * kaiser(t)


def rs_phase_float(p):
    """The 8 values of phase p, scaled to sum to 1, before quantization."""
    offset = p / RS_PHASES
    values = [rs_prototype(j - RS_CENTER - offset) for j in range(RS_TAPS)]
    total = sum(values)
    return [value / total for value in values]


def quantize_q15(value):
    return sat(math.floor(value * (1 << RS_SHIFT) + 0.5), SAMPLE_W)


RS_TABLE = [[quantize_q15(value) for value in rs_phase_float(p)] for p in range(RS_PHASES)]


def rs_phase(fraction):
    """Phase of a 24-bit read position fraction: its upper 6 bits."""
    return (fraction >> (THETA_FRAC - 6)) & (RS_PHASES - 1)


def resample(phase, samples):
    """v = sat16(rnd(sum RS[p][j] r_j, 15)) over the 8 samples of the window."""
    total = sum(map(int.__mul__, RS_TABLE[phase], samples))
    return sat(rnd(total, RS_SHIFT), SAMPLE_W)


# BLOCKING SIGNAL AND FILTER
def blocking(y_delayed, v):
    return sat(y_delayed - v, SAMPLE_W)


def filter_coef(w):
    """Q2.30 coefficient rounded and saturated to Q2.16."""
    return sat(rnd(w, FILTER_COEF_SHIFT), FILTER_COEF_W)


def filter_output(y_delayed, acc):
    return sat(y_delayed - rnd(acc, ACC_SHIFT), SAMPLE_W)


# STEP
def _recip_entry(index):
    # 2^23 / (129 + 2i), rounded half up
    divisor = 129 + 2 * index
    return ((1 << 24) + divisor) // (2 * divisor)


RECIP_TABLE = [_recip_entry(i) for i in range(1 << RECIP_INDEX_W)]


def denominator(power, delta):
    """P_b + DELTA, with a DELTA of zero taken as 1."""
    return power + (delta if delta else 1)


def recip_index(den):
    """(q, i): leading-one position and the 6 bits below it."""
    lead = den.bit_length() - 1
    return lead, ((den << RECIP_INDEX_W) >> lead) & ((1 << RECIP_INDEX_W) - 1)


def step(z, power, delta, mu_shift):
    """(mantissa m, shift t) of the step formed from z[n] and P_b[n]."""
    lead, index = recip_index(denominator(power, delta))
    mantissa = rnd(z * RECIP_TABLE[index], STEP_SCALE)
    shift = min(mu_shift + lead - STEP_BIAS, STEP_SHIFT_MAX)
    return mantissa, shift


def tap_delta(mantissa, shift, b):
    """d_k = rnd(m b, t) for t > 0, m b 2^-t otherwise."""
    return rnd(mantissa * b, shift)


def leak(w, leak_shift):
    return w >> leak_shift if leak_shift else 0


def update(w, mantissa, shift, b, leak_shift):
    """(new w_k, saturated) for one tap of an allowed step."""
    total = w + tap_delta(mantissa, shift, b) - leak(w, leak_shift)
    return sat(total, COEF_W), saturates(total, COEF_W)


# MIX AND CROSSFADE
def mix(base, x_delayed, eta):
    return sat(base + rnd(eta * (x_delayed - base), MIX_SHIFT), SAMPLE_W)


def crossfade(o_from, o_to, k):
    """Output at step k = 1..32 of a fade, and o_to from 32 on."""
    if k >= FADE_TICKS:
        return o_to
    return sat(o_from + rnd((o_to - o_from) * k, FADE_SHIFT), SAMPLE_W)


# TIME BASE
def fraction(cycles, tick_recip):
    """frac = min(255, (c TICK_RECIP) >> 16), with c saturated at 65,535."""
    cycles = min(cycles, (1 << COUNT_W) - 1)
    return min((1 << TIME_FRAC) - 1, (cycles * tick_recip) >> RECIP_SCALE)


def local_time(last_tick, frac):
    """The 32-bit local time {n_last, frac}."""
    return ((last_tick & MASK24) << TIME_FRAC) | frac


def time_diff(later, earlier):
    """Difference of two 32-bit times, modulo 2^32, read as signed."""
    return to_signed(later - earlier, TIME_W)


def measurement(rx_prev, prev_tx_time, echo_rx_time, tx_echo):
    """(a, b, theta_meas, latency) from the four timestamps of a measurement."""
    a = time_diff(rx_prev, prev_tx_time)
    b = time_diff(echo_rx_time, tx_echo)
    theta_meas = ((a - b) << MEAS_SHIFT) & MASK48
    latency = (a + b) >> 1
    return a, b, theta_meas, latency


# LOOP
def theta_error(theta_meas, theta):
    return to_signed(theta_meas - theta, THETA_W)


def is_outlier(error, unlock_tol):
    return abs(error) > (unlock_tol << TOL_SHIFT)


def within_lock(error, lock_tol):
    return abs(error) <= (lock_tol << TOL_SHIFT)


GEAR_SHIFTS = (3, 2, 1)  # the gear bounds are ACQ_COUNT >> 3, >> 2 and >> 1
GEAR_TRACKING = len(GEAR_SHIFTS)


def gear(count, acq_count):
    """Gear of a measurement: how many of the bounds its count m (already incremented) exceeds."""
    return sum(count > (acq_count >> shift) for shift in GEAR_SHIFTS)


def gear_gains(gear_index, kp_acq, ki_acq, kp, ki):
    """(kp, ki) of a gear. Gears 1 and 2 step from the acquisition pair and are capped by the tracking pair."""
    if gear_index == 0:
        return kp_acq, ki_acq
    if gear_index >= GEAR_TRACKING:
        return kp, ki
    return min(kp_acq + gear_index, kp), min(ki_acq + 2 * gear_index, ki)


def loop_update(theta, epsilon, error, kp, ki):
    """(theta, epsilon) after one fed measurement."""
    correction = clamp(error >> kp, -CORRECTION_MAX, CORRECTION_MAX)
    theta = (theta + correction) & MASK48
    epsilon = clamp(epsilon + ((error << EPSILON_SHIFT) >> ki), -EPSILON_MAX, EPSILON_MAX)
    return theta, epsilon


def theta_tick(theta, epsilon):
    """The per-tick step of the loop while SNAPPED."""
    return (theta + rnd(epsilon, EPSILON_SHIFT)) & MASK48


def read_position(n, delay, theta):
    """(I, f) of rho[n] = (n - D) 2^24 - theta modulo 2^48."""
    rho = ((((n - delay) & MASK24) << THETA_FRAC) - theta) & MASK48
    return rho >> THETA_FRAC, rho & MASK24


def expected_frame(rx_time, theta, latency):
    """k_exp of the restart check, on 24 bits."""
    t_int = (rx_time >> TIME_FRAC) & MASK24
    theta_int = theta >> THETA_FRAC
    latency_int = latency >> TIME_FRAC
    return ((((t_int - theta_int - latency_int) & MASK24) >> FRAME_SHIFT) - 1) & MASK24


def restart_suspect(seq, k_exp):
    return abs(serial_diff(seq, k_exp, SEQ_W)) > RESTART_SPAN


def nearest_frame(seq, read_int):
    """The 19-bit frame number nearest to I >> 5 whose low 16 bits are SEQ."""
    base = read_int >> FRAME_SHIFT
    return (base + serial_diff(seq, base, SEQ_W)) & ((1 << (TICK_W - FRAME_SHIFT)) - 1)


# SETTINGS AND EPOCHS
def settings_fields(word):
    """(MODE, ADAPT, MU_SHIFT, LEAK_SHIFT, ETA) of a settings word."""
    return word & 3, (word >> 2) & 1, (word >> 4) & 0xF, (word >> 8) & 0x1F, (word >> 16) & 0xFF


SETTINGS_MASK = 0x00FF1FF7


def epoch_newer(a, b):
    """Total order of distinct epochs: serial on 16 bits, and at half the space bit 15 decides."""
    d = (a - b) & MASK16
    return 1 <= d <= 0x7FFF or (d == 0x8000 and bool(a & 0x8000))


def counter_ahead(a, b):
    """How far counter a is ahead of counter b, serial on 15 bits."""
    return to_signed(a - b, 15)


PROPOSE_SPAN = 1 << 13  # a PROPOSE is refused when the active counter is this far ahead of the peer's


def epoch_counter(epoch):
    return (epoch >> 1) & 0x7FFF


def epoch_owner(epoch):
    """Side bit of an epoch (1 left)."""
    return epoch & 1


def make_epoch(counter, side):
    return ((counter & 0x7FFF) << 1) | (side & 1)


# PACKETS
def crc32_words(words):
    data = b"".join((word & MASK32).to_bytes(4, "little") for word in words)
    return zlib.crc32(data) & MASK32


def payload_words(samples):
    """16 words of a frame of 32 samples, the earlier sample in the low half."""
    return [(samples[2 * j] & MASK16) | ((samples[2 * j + 1] & MASK16) << 16) for j in range(PAYLOAD_WORDS)]


def payload_samples(words):
    samples = []
    for word in words:
        samples.append(to_signed(word, 16))
        samples.append(to_signed(word >> 16, 16))
    return samples


def header_words(side, fresh, redundant, link_state, seq, delay, prev, echo, active, pending):
    """The 8 header words.

    prev is (seq, tx_time) or None, echo is (seq, rx_time) or None, active is
    (epoch, settings) and pending is (epoch, settings, frame) or None.
    """
    word0 = (PACKET_VERSION | (side & 1) << 4 | (fresh & 1) << 5 | (redundant & 1) << 6
             | (link_state & 3) << 7 | (prev is not None) << 9 | (echo is not None) << 10
             | (pending is not None) << 11 | (seq & MASK16) << 16)
    word1 = (delay & 0xFF) | ((pending[2] & MASK16) << 16 if pending else 0)
    word2 = prev[1] & MASK32 if prev else 0
    word3 = (prev[0] & MASK16 if prev else 0) | ((echo[0] & MASK16) << 16 if echo else 0)
    word4 = echo[1] & MASK32 if echo else 0
    word5 = active[1] & MASK24
    word6 = (active[0] & MASK16) | ((pending[0] & MASK16) << 16 if pending else 0)
    word7 = pending[1] & MASK24 if pending else 0
    return [word0, word1, word2, word3, word4, word5, word6, word7]


def build_packet(header, payload, redundant_payload=None):
    words = list(header) + payload_words(payload)
    if redundant_payload is not None:
        words += payload_words(redundant_payload)
    return words + [crc32_words(words)]


def parse_header(words):
    """Header fields of a packet as a dict."""
    w0, w1, w2, w3, w4, w5, w6, w7 = words[:HEADER_WORDS]
    return {
        "version": w0 & 0xF,
        "side": (w0 >> 4) & 1,
        "fresh": (w0 >> 5) & 1,
        "redundant": (w0 >> 6) & 1,
        "link_state": (w0 >> 7) & 3,
        "prev_valid": (w0 >> 9) & 1,
        "echo_valid": (w0 >> 10) & 1,
        "pending_valid": (w0 >> 11) & 1,
        "seq": w0 >> 16,
        "delay": w1 & 0xFF,
        "pending_frame": w1 >> 16,
        "prev_tx_time": w2,
        "prev_seq": w3 & MASK16,
        "echo_seq": w3 >> 16,
        "echo_rx_time": w4,
        "active_settings": w5 & MASK24,
        "active_epoch": w6 & MASK16,
        "pending_epoch": w6 >> 16,
        "pending_settings": w7 & MASK24,
    }


def check_packet(words):
    """None for a good packet, else the failed check: 'length', 'crc' or 'version'."""
    if not words:
        return "length"
    redundant = (words[0] >> 6) & 1
    if len(words) != (PACKET_WORDS_REDUNDANT if redundant else PACKET_WORDS):
        return "length"
    if crc32_words(words[:-1]) != (words[-1] & MASK32):
        return "crc"
    if words[0] & 0xF != PACKET_VERSION:
        return "version"
    return None
