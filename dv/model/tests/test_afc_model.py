import pathlib
import random
import sys
from fractions import Fraction

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import afc_model  # noqa: E402
import afc_regs as regs  # noqa: E402

EN = regs.CTRL_EN
PROBE = regs.CTRL_PROBE
ADAPT = regs.CTRL_ADAPT
CANCEL = EN | PROBE | ADAPT
RESTORE = (regs.CTRL_RESTORE0, regs.CTRL_RESTORE1)
MASK32 = 0xFFFFFFFF


# SPECIFICATION FORMULAS, kept apart from the rules module
def rnd(value, shift):
    if shift <= 0:
        return value * 2 ** -shift
    return (value + 2 ** (shift - 1)) // 2 ** shift


def sat(value, bits):
    return max(-2 ** (bits - 1), min(2 ** (bits - 1) - 1, value))


def recip(index):
    return int(Fraction(2 ** 23, 129 + 2 * index) + Fraction(1, 2))


def step(e, pw, delta, mu_shift):
    den = pw + (delta if delta else 1)
    bits = format(den, "b")
    index = int((bits[1:] + "000000")[:6], 2)
    mantissa = rnd(e * recip(index), 16)
    return mantissa, min(mu_shift + len(bits) - 1 - 30, 32)


def xorshift(x):
    x = (x ^ (x << 13)) % 2 ** 32
    x = x ^ (x >> 17)
    return (x ^ (x << 5)) % 2 ** 32


def upper_signed(state):
    top = state >> 16
    return top - 2 ** 16 if top >= 2 ** 15 else top


def yhat_from(coefs, u_at, n, delay):
    """yhat of tick n, formed by the pass of tick n-1 from u[n-D-k]."""
    acc = sum(sat(rnd(coefs[k], 14), 18) * u_at(n - delay - k) for k in range(64))
    return sat(rnd(acc, 16), 16)


# HELPERS
def model_with(ctrl=0, **settings):
    model = afc_model.AfcModel()
    for name, value in settings.items():
        assert not model.write(getattr(regs, name), value), name
    assert not model.write(regs.CTRL, ctrl)
    return model


def write_bank(model, addr, values):
    assert not model.write(regs.COEF_ADDR, addr)
    for value in values:
        assert not model.write(regs.COEF_DATA, value & MASK32)


def history(values):
    return lambda i: values[i] if 0 <= i < len(values) else 0


# PASSTHROUGH AND PROBE
def test_passthrough_gives_e_y_and_u_g():
    rng = random.Random(1)
    model = model_with(ctrl=PROBE | ADAPT, PREFILL=0)
    write_bank(model, 0, [rng.randrange(-2 ** 30, 2 ** 30) for _ in range(128)])
    before = model.live.copy()
    for _ in range(500):
        g = rng.randrange(-32768, 32768)
        y = (rng.randrange(-32768, 32768), rng.randrange(-32768, 32768))
        model.fwd_push(g)
        assert model.tick(*y) == (y[0], y[1], g)
        assert model.last.w == 0 and model.last.mantissa == (0, 0)
    assert (model.live == before).all()
    assert model.counters["CLIP"] == 0
    assert model.yhat != [0, 0]


def test_probe_follows_envelope_and_stays_within_level():
    rng = random.Random(2)
    model = model_with(ctrl=EN | PROBE, PREFILL=0, PROBE_MIN=40, PROBE_MAX=3000)
    env = 0
    state = 1
    for n in range(3000):
        g = int(rng.gauss(0, 2000 if n < 1500 else 200))
        g = sat(g, 16)
        model.fwd_push(g)
        _, _, u = model.tick(0, 0)
        state = xorshift(state)
        r = upper_signed(state)
        level = min(max(env * 0x3000 >> 24, 40), 3000)
        w = rnd(level * r, 15)
        assert (model.last.r, model.last.level, model.last.w) == (r, level, w)
        assert abs(w) <= level
        assert u == sat(g + w, 16)
        a = abs(g) * 256
        env = env + ((a - env) >> 4) if a > env else env - ((env - a) >> 10)
        assert model.env == env


def test_generator_steps_in_every_mode_and_reseeds():
    model = model_with()
    model.tick(0, 0)
    assert model.last.r == 4               # upper half of 0x00042021
    model.tick(0, 0)
    assert model.last.r == 0x0408          # upper half of 0x04080601
    assert model.last.w == 0
    assert not model.write(regs.PROBE_SEED, 1)
    model.tick(0, 0)
    assert model.last.r == 4
    assert not model.write(regs.PROBE_SEED, 0)
    model.tick(0, 0)
    assert model.last.r == upper_signed(xorshift(0x9E3779B9))
    model.tick(0, 0)
    assert model.last.r == upper_signed(xorshift(xorshift(0x9E3779B9)))


def test_probe_min_above_max_gives_max():
    model = model_with(ctrl=EN | PROBE, PROBE_MIN=500, PROBE_MAX=100)
    for _ in range(50):
        model.tick(0, 0)
        assert model.last.level == 100


# FORWARD PATH
def test_prefill_and_underrun():
    model = model_with(PREFILL=4, IRQ_ENABLE=regs.IRQ_UNDERRUN)
    assert model.read(regs.STATUS) == (regs.STATUS_PREFILL, False)
    for g in (11, 12, 13):
        model.fwd_push(g)
    assert model.tick(0, 0)[2] == 0
    assert model.fwd_level() == 3 and not model.last.took
    model.fwd_push(14)
    assert model.read(regs.STATUS) == (regs.STATUS_PREFILL | (4 << 8), False)
    assert [model.tick(0, 0)[2] for _ in range(4)] == [11, 12, 13, 14]
    assert model.read(regs.STATUS) == (0, False)

    # empty while running
    assert model.tick(0, 0)[2] == 0
    assert model.last.underrun
    assert model.counters["UNDERRUN"] == 1
    assert model.irq_status == regs.IRQ_UNDERRUN and model.irq()
    assert model.read(regs.STATUS)[0] & regs.STATUS_PREFILL

    # back in prefill an empty FIFO is no underrun
    model.tick(0, 0)
    model.fwd_push(21)
    model.tick(0, 0)
    assert not model.last.underrun and model.last.g == 0
    assert model.counters["UNDERRUN"] == 1
    assert [model.history(i)[0] for i in range(model.n)] == [0, 11, 12, 13, 14, 0, 0, 0]
    for g in (22, 23, 24):
        model.fwd_push(g)
    assert model.tick(0, 0)[2] == 21
    assert not model.write(regs.IRQ_STATUS, regs.IRQ_UNDERRUN)
    assert model.irq_status == 0 and not model.irq()


def test_prefill_zero_waits_for_one_sample():
    model = model_with(PREFILL=0)
    model.tick(0, 0)
    assert model.last.g == 0 and not model.last.underrun
    assert model.read(regs.STATUS)[0] & regs.STATUS_PREFILL
    model.fwd_push(5)
    assert model.tick(0, 0)[2] == 5


def test_forward_fifo_holds_64():
    model = model_with()
    for g in range(64):
        model.fwd_push(g)
    with pytest.raises(AssertionError):
        model.fwd_push(64)
    assert model.read(regs.STATUS)[0] >> 8 == 64


def test_clip_counts_once_per_tick():
    model = model_with(ctrl=EN, PREFILL=0)
    write_bank(model, 0, [1 << 30])       # tap 0 of channel 0 at +1.0
    model.fwd_push(32767)
    model.tick(0, 0)
    for _ in range(7):
        model.fwd_push(0)
        model.tick(0, 0)
    assert model.yhat[0] == 32767
    model.fwd_push(0)
    assert model.tick(-32768, 0) == (-32768, 0, 0)
    assert model.last.clip and model.counters["CLIP"] == 1


# MODES
def test_pass_keeps_yhat_current_while_disabled():
    rng = random.Random(4)
    delay = 5
    model = model_with(ctrl=EN, PREFILL=0, DELAY=delay, DIV_FLOOR=0x7FFFFFFF)
    coefs = [[rng.randrange(-2 ** 28, 2 ** 28) for _ in range(64)] for _ in range(2)]
    write_bank(model, 0, coefs[0] + coefs[1])
    sent = []
    u_at = history(sent)

    def run(ticks, ctrl, spread):
        assert not model.write(regs.CTRL, ctrl)
        for _ in range(ticks):
            g = rng.randrange(-spread, spread)
            y = (rng.randrange(-3000, 3000), rng.randrange(-3000, 3000))
            model.fwd_push(g)
            n = len(sent)
            e0, e1, u = model.tick(*y)
            sent.append(u)
            yield n, y, (e0, e1)

    for n, y, e in run(200, EN, 20000):
        assert e == tuple(sat(y[c] - yhat_from(coefs[c], u_at, n, delay), 16) for c in range(2))
    stale = list(model.yhat)
    for n, y, e in run(4000, 0, 3000):
        assert e == y
        assert model.yhat == [yhat_from(coefs[c], u_at, n + 1, delay) for c in range(2)]
    assert model.yhat != stale
    for n, y, e in run(1, EN, 3000):
        assert e == tuple(sat(y[c] - yhat_from(coefs[c], u_at, n, delay), 16) for c in range(2))


@pytest.mark.parametrize("start, delta", [("reset", 0x5555), ("reset", 0), ("probe", 0x5555), ("probe", 0)])
def test_probe_start_after_silence_gives_bounded_steps(start, delta):
    rng = random.Random(5)
    mu_shift = 10
    delay = 8
    model = model_with(ctrl=EN | ADAPT if start == "probe" else CANCEL, PREFILL=0, DELTA=delta,
                       SNAP_INTERVAL=0, DIV_FLOOR=0x7FFFFFFF)
    ws = []
    w_at = history(ws)
    first = None
    for n in range(600):
        if start == "probe" and n == 300:
            assert not model.write(regs.CTRL, CANCEL)
        pw = sum(w_at(n - delay - k) ** 2 for k in range(64))
        assert model.pw == pw
        before = model.live.copy()
        model.fwd_push(rng.randrange(-8000, 8000))
        e = model.tick(rng.randrange(-6000, 6000), rng.randrange(-6000, 6000))[:2]
        ws.append(model.last.w)
        change = model.live - before
        if not pw:
            assert not change.any()
            continue
        first = n if first is None else first
        if n - first > 128:
            continue
        den = pw + (delta or 1)
        for c in range(2):
            for k in range(64):
                w = w_at(n - delay - k)
                limit = 2 ** (30 - mu_shift) * abs(w) / den * (abs(e[c]) * 1.01 + 1) + 1
                assert abs(change[c][k]) <= limit
        if n == first:
            k = next(k for k in range(64) if w_at(n - delay - k))
            w = w_at(n - delay - k)
            assert pw == w * w
            if delta == 0:
                for c in range(2):
                    ideal = 2 ** (30 - mu_shift) * e[c] * w / (w * w + 1)
                    if abs(e[c]) >= 1000 and abs(ideal) < 2 ** 30:
                        assert 0.98 <= change[c][k] / ideal <= 1.02
    assert first is not None
    # with DELTA = 0 a first w of a few LSB may give a step of mu e / w beyond the range
    if delta:
        assert model.counters["SAT"] == 0


# RESTORE AND SNAPSHOT
def test_host_restore():
    rng = random.Random(6)
    model = model_with(ctrl=CANCEL, PREFILL=0, SNAP_INTERVAL=0, DIV_FLOOR=0x7FFFFFFF)
    saved = [rng.randrange(-2 ** 29, 2 ** 29) for _ in range(128)]
    write_bank(model, regs.COEF_SNAPSHOT, saved)
    for _ in range(100):
        model.fwd_push(rng.randrange(-8000, 8000))
        model.tick(rng.randrange(-3000, 3000), rng.randrange(-3000, 3000))
    assert (model.live != 0).any()
    other = model.live[1].copy()

    assert not model.write(regs.CTRL, CANCEL | regs.CTRL_RESTORE0)
    assert not model.write(regs.CTRL, CANCEL)   # writing 0 leaves the request
    assert model.read(regs.CTRL) == (CANCEL | regs.CTRL_RESTORE0, False)
    model.fwd_push(1000)
    model.tick(2000, 2000)
    assert model.last.restore == (True, False)
    assert model.last.mantissa[0] == 0 and model.last.mantissa[1] != 0
    assert list(model.live[0]) == saved[:64]
    assert list(model.snap[0]) == saved[:64]
    assert (model.live[1] != other).any()
    assert model.read(regs.CTRL) == (CANCEL, False)
    model.fwd_push(1000)
    model.tick(0, 0)
    assert not model.last.restore[0]


def diverging_model(hold):
    model = model_with(ctrl=EN, PREFILL=0, DIV_FLOOR=0, DIV_HOLD=hold, POW_SHIFT=0, DIV_SHIFT=0,
                       SNAP_INTERVAL=0, IRQ_ENABLE=regs.IRQ_DIVERGE0 | regs.IRQ_DIVERGE1)
    write_bank(model, 0, [1 << 29])
    write_bank(model, 64, [-(1 << 29)])
    return model


def test_divergence_restores_both_channels():
    model = diverging_model(3)
    ticks = []
    for n in range(40):
        model.fwd_push(16000)
        model.tick(100, 100)
        ticks.append(model.last)
        if model.last.diverge != (False, False):
            break
    # yhat is first non-zero at tick D = 8, so the condition holds at ticks 8, 9 and 10
    assert n == 10 and model.last.diverge == (True, True)
    assert model.counters["DIVERGE0"] == model.counters["DIVERGE1"] == 1
    assert model.irq_status == regs.IRQ_DIVERGE0 | regs.IRQ_DIVERGE1 and model.irq()
    assert model.read(regs.PE0)[0] == model.read(regs.PY0)[0] == 100 * 100
    assert model.read(regs.PE1)[0] == model.read(regs.PY1)[0] == 100 * 100
    assert (model.live[0] != 0).any()
    model.fwd_push(16000)
    model.tick(100, 100)
    assert model.last.restore == (True, True)
    assert not model.live.any()
    assert not model.write(regs.IRQ_STATUS, regs.IRQ_DIVERGE0)
    assert model.irq_status == regs.IRQ_DIVERGE1


def test_divergence_hold_zero_counts_as_one():
    model = diverging_model(0)
    for _ in range(9):
        model.fwd_push(16000)
        model.tick(100, 100)
    assert model.last.n == 8 and model.last.diverge == (True, True)


def test_snapshot_at_interval_end():
    rng = random.Random(7)
    model = model_with(ctrl=CANCEL, PREFILL=0, SNAP_INTERVAL=100, DIV_FLOOR=0x7FFFFFFF)
    write_bank(model, 0, [1 << 29])
    write_bank(model, 64, [1 << 29])
    for n in range(250):
        model.fwd_push(rng.randrange(-16000, 16000))
        # channel 0 tracks its estimate closely, channel 1 hears nothing, so Pe1 > Py1
        y0 = sat(model.yhat[0] + rng.randrange(-50, 50), 16)
        before = model.live.copy()
        model.tick(y0, 0)
        record = model.last
        assert record.interval_end == (n % 100 == 99)
        assert record.snapshot_due == ((True, False) if n % 100 == 99 else (False, False))
        if n % 100 == 0 and n:
            assert record.snapshot == (True, False)
            assert record.mantissa[0] != 0 and (model.live[0] != before[0]).any()
            assert (model.snap[0] == model.live[0]).all()
            assert not model.snap[1].any()
        else:
            assert record.snapshot == (False, False)


def test_no_snapshot_after_condition_or_without_adapt():
    model = diverging_model(1000)
    assert not model.write(regs.SNAP_INTERVAL, 20)
    assert not model.write(regs.CTRL, EN | ADAPT)
    for n in range(40):
        model.fwd_push(16000 if n < 10 else 0)
        model.tick(100, 100)
        if n == 19:
            assert model.last.interval_end and model.last.snapshot_due == (False, False)
        if n == 39:
            # the averages settled with g = 0, so the second interval is clean
            assert model.last.interval_end and model.last.snapshot_due == (True, True)
    assert not model.write(regs.CTRL, EN)
    for n in range(20):
        model.fwd_push(0)
        model.tick(100, 100)
    assert model.last.interval_end and model.last.snapshot_due == (False, False)


def test_restore_wins_over_snapshot():
    model = model_with(ctrl=EN | ADAPT, SNAP_INTERVAL=10, DIV_FLOOR=0x7FFFFFFF)
    write_bank(model, 0, [111])
    write_bank(model, 64, [222])
    write_bank(model, 64 | regs.COEF_SNAPSHOT, [333])
    for _ in range(10):
        model.tick(100, 100)
    assert model.last.snapshot_due == (True, True)
    assert not model.write(regs.CTRL, EN | ADAPT | regs.CTRL_RESTORE1)
    model.tick(100, 100)
    assert model.last.restore == (False, True) and model.last.snapshot == (True, False)
    assert model.snap[0][0] == 111 and model.snap[1][0] == 333
    assert model.live[0][0] == 111 and model.live[1][0] == 333


def test_host_and_divergence_restore_are_one():
    model = diverging_model(3)
    for _ in range(11):
        model.fwd_push(16000)
        model.tick(100, 100)
    assert model.last.diverge == (True, True)
    assert not model.write(regs.CTRL, EN | regs.CTRL_RESTORE0)
    model.fwd_push(16000)
    model.tick(100, 100)
    assert model.last.restore == (True, True)
    assert model.counters["DIVERGE0"] == 1
    assert model.read(regs.CTRL) == (EN, False)
    assert not model.live.any()


def test_interval_count_saturates_and_ends_when_set():
    model = model_with(ctrl=EN | ADAPT, SNAP_INTERVAL=0)
    model.interval = 0xFFFE
    model.tick(0, 0)
    model.tick(0, 0)
    assert model.interval == 0xFFFF
    assert not model.write(regs.SNAP_INTERVAL, 1600)
    model.tick(0, 0)
    assert model.last.interval_end and model.interval == 0


# HOST WINDOW AND REGISTERS
def test_window_auto_increment_and_wrap():
    model = model_with()
    write_bank(model, 254, [0x11, -5, 0x7FFFFFFF, -(1 << 31)])
    assert model.read(regs.COEF_ADDR) == (2, False)
    assert model.snap[1][62] == 0x11 and model.snap[1][63] == -5
    assert model.live[0][0] == 0x7FFFFFFF and model.live[0][1] == -(1 << 31)
    assert not model.write(regs.COEF_ADDR, 254)
    values = [model.read(regs.COEF_DATA) for _ in range(4)]
    assert values == [(0x11, False), (0xFFFFFFFB, False), (0x7FFFFFFF, False), (0x80000000, False)]
    assert model.read(regs.COEF_ADDR) == (2, False)
    assert not model.write(regs.COEF_ADDR, 0x1C0)
    assert model.read(regs.COEF_ADDR) == (0xC0, False)


RESET_VALUES = {
    regs.ID: 0x41460100, regs.CTRL: 0, regs.STATUS: regs.STATUS_PREFILL, regs.DELAY: 8,
    regs.MU_SHIFT: 10, regs.DELTA: 0x5555, regs.PROBE_SEED: 1, regs.PROBE_RATIO: 0x3000,
    regs.PROBE_MIN: 32, regs.PROBE_MAX: 0x2000, regs.ENV_SHIFT: 0xA04, regs.PREFILL: 32,
    regs.POW_SHIFT: 7, regs.DIV_SHIFT: 2, regs.DIV_FLOOR: 0x4000, regs.DIV_HOLD: 64,
    regs.SNAP_INTERVAL: 1600, regs.IRQ_STATUS: 0, regs.IRQ_ENABLE: 0, regs.COEF_ADDR: 0,
    regs.TICKS: 0, regs.UNDERRUN: 0, regs.DIVERGE0: 0, regs.DIVERGE1: 0, regs.SAT: 0, regs.CLIP: 0,
    regs.PY0: 0, regs.PE0: 0, regs.PY1: 0, regs.PE1: 0,
}


def test_reset_values():
    model = model_with()
    for addr, value in RESET_VALUES.items():
        assert model.read(addr) == (value, False), hex(addr)


def test_pslverr_cases():
    model = model_with()
    state = {addr: model.read(addr) for addr in RESET_VALUES}
    for addr in (0x054, 0x058, 0x05C, 0x078, 0x07C, 0x090, 0x100, 0xFFC):
        assert model.read(addr) == (0, True)
        assert model.write(addr, 0xFFFFFFFF)
    for addr in (regs.ID, regs.STATUS) + regs.COUNTERS + regs.AVERAGES:
        assert model.write(addr, 0x55)
    for addr, value in ((regs.DELAY, 0), (regs.DELAY, 65), (regs.DELAY, 127), (regs.PREFILL, 65),
                        (regs.PREFILL, 127)):
        assert model.write(addr, value)
    assert {addr: model.read(addr) for addr in RESET_VALUES} == state
    for addr, value in ((regs.DELAY, 1), (regs.DELAY, 64), (regs.PREFILL, 0), (regs.PREFILL, 64)):
        assert not model.write(addr, value)
        assert model.read(addr) == (value, False)


def test_fields_ignore_unlisted_bits():
    model = model_with()
    assert not model.write(regs.MU_SHIFT, 0xFFFFFFFF)
    assert model.read(regs.MU_SHIFT) == (0x1F, False)
    assert not model.write(regs.DELAY, 0x108)        # field value 8
    assert model.read(regs.DELAY) == (8, False)
    assert not model.write(regs.CTRL, 0xFFFFFFFF)
    assert model.read(regs.CTRL) == (0x37, False)
    assert not model.write(regs.IRQ_ENABLE, 0xFF)
    assert model.read(regs.IRQ_ENABLE) == (0x7, False)


def test_counters_saturate():
    model = model_with()
    model.counters["TICKS"] = MASK32 - 1
    model.tick(0, 0)
    model.tick(0, 0)
    assert model.read(regs.TICKS) == (MASK32, False)


def test_reset_returns_to_initial_state():
    model = model_with(ctrl=CANCEL, PREFILL=0)
    write_bank(model, 0x80, [123] * 10)
    for _ in range(50):
        model.fwd_push(4000)
        model.tick(1000, -1000)
    model.reset()
    fresh = afc_model.AfcModel()
    for addr in RESET_VALUES:
        assert model.read(addr) == fresh.read(addr)
    assert not model.live.any() and not model.snap.any()
    assert (model.n, model.pw, model.yhat, model.py, model.pe, model.env) == (0, 0, [0, 0], [0, 0], [0, 0], 0)
    model.tick(0, 0)
    assert model.last.r == 4


# REFERENCE PASS
class ReferencePass:
    """Plain loops over the taps, from the formulas of the specification."""

    def __init__(self):
        self.u = {}
        self.w = {}
        self.live = [[0] * 64 for _ in range(2)]
        self.snap = [[0] * 64 for _ in range(2)]
        self.yhat = [0, 0]
        self.pw = 0
        self.n = 0

    def window_write(self, addr, value):
        bank = self.snap if addr & 0x80 else self.live
        bank[(addr >> 6) & 1][addr & 0x3F] = value - 2 ** 32 if value >= 2 ** 31 else value

    def tick(self, y, g, w, ctrl, delay, delta, mu_shift, restore, snapshot):
        n = self.n
        enabled = bool(ctrl & EN)
        adapting = (ctrl & CANCEL) == CANCEL
        e = [sat(y[c] - self.yhat[c], 16) if enabled else y[c] for c in range(2)]
        u = sat(g + w, 16)
        self.u[n] = u
        self.w[n] = w
        u_at = lambda i: self.u.get(i, 0)  # noqa: E731
        w_at = lambda i: self.w.get(i, 0)  # noqa: E731

        saturated = 0
        for c in range(2):
            mantissa, shift = step(e[c], self.pw, delta, mu_shift)
            if not adapting or restore[c]:
                mantissa = 0
            for k in range(64):
                if restore[c]:
                    self.live[c][k] = self.snap[c][k]
                    continue
                total = self.live[c][k] + rnd(mantissa * w_at(n - delay - k), shift)
                self.live[c][k] = sat(total, 32)
                saturated += self.live[c][k] != total
                if snapshot[c]:
                    self.snap[c][k] = self.live[c][k]
            self.yhat[c] = yhat_from(self.live[c], u_at, n + 1, delay)
        self.pw = sum(w_at(n + 1 - delay - k) ** 2 for k in range(64))
        self.n += 1
        return e, u, saturated


def random_coef(rng, mild):
    if mild:
        return rng.randrange(-2 ** 27, 2 ** 27) % 2 ** 32
    return rng.choice([
        rng.randrange(-2 ** 31, 2 ** 31),
        rng.randrange(-2 ** 27, 2 ** 27),
        rng.choice([0x7FFFE000, 0x7FFFDFFF, 0x7FFFFFFF, -2 ** 31, -2 ** 31 + 0x2000]) + rng.randrange(-3, 4),
    ]) % 2 ** 32


# Mild settings keep the coefficients away from the limits, where the model skips its
# saturation check. The others reach saturation, negative and clamped shifts, restores
# and snapshots.
@pytest.mark.parametrize("seed, mild", [(0, False), (1, False), (2, False), (3, False), (4, True), (5, True)])
def test_vectorized_pass_matches_reference(seed, mild):
    rng = random.Random(100 + seed)
    model = afc_model.AfcModel()
    ref = ReferencePass()
    settings = {addr: reset for addr, (_, reset) in regs.SETTINGS.items()}
    ctrl = 0

    def write(addr, value):
        nonlocal ctrl
        assert not model.write(addr, value)
        if addr == regs.CTRL:
            ctrl = value & CANCEL
        elif addr in settings:
            settings[addr] = value

    write(regs.PREFILL, rng.randrange(0, 8))
    requested = [False, False]
    for n in range(400):
        # settings
        if rng.random() < 0.1:
            restore = rng.choice([0, 0, 0, regs.CTRL_RESTORE0, regs.CTRL_RESTORE1, 0x30])
            requested = [requested[c] or bool(restore & RESTORE[c]) for c in range(2)]
            write(regs.CTRL, rng.choice([CANCEL, CANCEL, CANCEL, EN, EN | PROBE, EN | ADAPT, 0]) | restore)
        if rng.random() < 0.05:
            write(regs.DELAY, rng.randrange(1, 65))
        if rng.random() < 0.05:
            write(regs.MU_SHIFT, rng.choice([8, 10, 12] if mild else [0, 2, 6, 10, 10, 14, 24, 31]))
        if rng.random() < 0.05:
            write(regs.DELTA, rng.choice([0, 1, 0x5555, rng.randrange(0, 2 ** 32)]))
        if rng.random() < 0.05:
            write(regs.PROBE_MIN, rng.choice([0, 1, 32, 2000, 0x7FFF]))
            write(regs.PROBE_MAX, rng.choice([1, 0x2000, 0x7FFF]))
            write(regs.PROBE_RATIO, rng.randrange(0, 2 ** 16))
        if rng.random() < 0.05:
            write(regs.SNAP_INTERVAL, rng.randrange(0, 40))
            write(regs.DIV_HOLD, rng.randrange(0, 5))
            write(regs.DIV_FLOOR, 0x7FFFFFFF if mild else rng.choice([0, 0x4000, 0x7FFFFFFF]))
            write(regs.DIV_SHIFT, rng.randrange(0, 8))
            write(regs.POW_SHIFT, rng.randrange(0, 8))
        if rng.random() < 0.1:
            addr = rng.randrange(256)
            write(regs.COEF_ADDR, addr)
            for _ in range(rng.randrange(1, 4)):
                value = random_coef(rng, mild)
                write(regs.COEF_DATA, value)
                ref.window_write(addr, value)
                addr = (addr + 1) % 256

        # tick
        spread = 8000 if mild else 32768
        if rng.random() < 0.9 and model.fwd_level() < 64:
            model.fwd_push(rng.choice([rng.randrange(-spread, spread), rng.randrange(-500, 500)]))
        y = tuple(rng.choice([rng.randrange(-spread, spread), rng.randrange(-300, 300)]) for _ in range(2))
        sat_before = model.counters["SAT"]
        e0, e1, u = model.tick(*y)
        record = model.last
        assert all(record.restore[c] for c in range(2) if requested[c])
        requested = [False, False]
        e, ref_u, saturated = ref.tick(y, record.g, record.w, ctrl, settings[regs.DELAY],
                                       settings[regs.DELTA], settings[regs.MU_SHIFT], record.restore,
                                       record.snapshot)
        assert (e0, e1, u) == (e[0], e[1], ref_u), n
        assert model.counters["SAT"] - sat_before == saturated, n
        assert model.live.tolist() == ref.live, n
        assert model.snap.tolist() == ref.snap, n
        assert model.yhat == ref.yhat, n
        assert model.pw == ref.pw, n
    assert mild or model.counters["SAT"] > 0
