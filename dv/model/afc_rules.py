"""Bit-exact fixed-point rules of the Lintel-AFC feedback canceller.

The fixed-point model, the tests and the generator of rtl/lntl_afc_tab_pkg.sv
import this module. Every rounding is half up: add half an LSB, then shift right
arithmetically.
"""

CHANNELS = 2
TAPS = 64
HIST_DEPTH = 128
SAMPLE_W = 16
COEF_W = 32
COEF_FRAC = 30
FILTER_COEF_W = 18
FILTER_COEF_SHIFT = COEF_W - FILTER_COEF_W  # Q2.30 to Q2.16
ACC_W = 40
ACC_SHIFT = 16  # Q3.31 sum of products to Q1.15
POWER_W = 38
DEN_W = 39
RECIP_INDEX_W = 6
RECIP_W = 16
STEP_SCALE = 16  # step mantissa is e * recip >> 16
STEP_BIAS = 30  # right shift of the update is MU_SHIFT + p - 30
STEP_SHIFT_MAX = 32  # a larger right shift gives the same zero
ENV_W = 24
ENV_EXTRA = 8  # envelope fraction bits below Q1.15
LEVEL_W = 15
RATIO_W = 16
LEVEL_SHIFT = ENV_W  # env (Q1.23) times ratio (Q0.16) to level (Q0.15)
PROBE_SHIFT = 15  # level (Q0.15) times r (Q1.15) to w (Q1.15)
AVG_W = 31
FWD_DEPTH = 64
SEED_ZERO = 0x9E3779B9  # stands in for a zero seed
MASK32 = 0xFFFFFFFF


# BASIC OPERATIONS
def sat(value, bits):
    """Clamp to the signed range of `bits` bits."""
    high = (1 << (bits - 1)) - 1
    low = -(1 << (bits - 1))
    return high if value > high else low if value < low else value


def saturates(value, bits):
    return sat(value, bits) != value


def rnd_shift(value, shift):
    """Round half up and shift right by `shift` (a left shift when negative)."""
    if shift > 0:
        return (value + (1 << (shift - 1))) >> shift
    return value << -shift


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


# SAMPLES
def error_sample(y, yhat):
    """e = sat16(y - yhat)."""
    return sat(y - yhat, SAMPLE_W)


def receiver_sample(g, w):
    """u = sat16(g + w)."""
    return sat(g + w, SAMPLE_W)


# FILTER
def filter_coef(f):
    """Upper 18 bits of a Q2.30 coefficient, rounded and saturated (Q2.16)."""
    return sat(rnd_shift(f, FILTER_COEF_SHIFT), FILTER_COEF_W)


def filter_output(acc):
    """Q3.31 sum of 64 products rounded to Q1.15 and saturated."""
    return sat(rnd_shift(acc, ACC_SHIFT), SAMPLE_W)


# STEP
def _recip_entry(index):
    # 2^16 / (1 + (index + 0.5) / 64), rounded half up
    divisor = 129 + 2 * index
    return (2 * (1 << 23) + divisor) // (2 * divisor)


RECIP_TABLE = [_recip_entry(i) for i in range(1 << RECIP_INDEX_W)]


def denominator(pw, delta):
    """P_w + delta, with a delta of zero taken as one LSB."""
    return pw + (delta if delta else 1)


def step(e, pw, delta, mu_shift):
    """Step of one channel: (mantissa, right shift)."""
    den = denominator(pw, delta)
    lead = den.bit_length() - 1
    index = ((den << RECIP_INDEX_W) >> lead) & ((1 << RECIP_INDEX_W) - 1)
    mantissa = rnd_shift(e * RECIP_TABLE[index], STEP_SCALE)
    shift = min(mu_shift + lead - STEP_BIAS, STEP_SHIFT_MAX)
    return mantissa, shift


def update(f, mantissa, shift, w):
    """f + s * w, saturated at the Q2.30 limits: (new f, saturated)."""
    total = f + rnd_shift(mantissa * w, shift)
    return sat(total, COEF_W), saturates(total, COEF_W)


# PROBE
def xorshift32(state):
    state ^= (state << 13) & MASK32
    state ^= state >> 17
    state ^= (state << 5) & MASK32
    return state


def seed_state(seed):
    return seed & MASK32 if seed & MASK32 else SEED_ZERO


def probe_uniform(state):
    """Upper 16 bits of the generator state as a signed Q1.15 value."""
    return to_signed(state >> 16, SAMPLE_W)


def envelope(env, g, attack_shift, release_shift):
    """One step of the follower of |g| (Q1.23, unsigned)."""
    target = abs(g) << ENV_EXTRA
    if target > env:
        return env + ((target - env) >> attack_shift)
    return env - ((env - target) >> release_shift)


def probe_level(env, ratio, level_min, level_max):
    """clamp(env * ratio, PROBE_MIN, PROBE_MAX) in Q0.15; the maximum applies last."""
    raw = (env * ratio) >> LEVEL_SHIFT
    return min(max(raw, level_min), level_max)


def probe_sample(level, r):
    return rnd_shift(level * r, PROBE_SHIFT)


# MONITOR
def power_average(average, x, shift):
    """First-order average of x^2 (Q2.30), floor of the arithmetic shift."""
    return average + ((x * x - average) >> shift)


def divergence_condition(pe, py, div_shift, floor):
    return pe > (py << div_shift) and py > floor
