from collections import deque
from dataclasses import dataclass

import numpy as np

import afc_regs as regs
import afc_rules as rules

TAPS = rules.TAPS
CHANNELS = rules.CHANNELS
DEPTH = rules.HIST_DEPTH
COEF_MAX = (1 << (rules.COEF_W - 1)) - 1
COEF_MIN = -(1 << (rules.COEF_W - 1))
FQ_MAX = (1 << (rules.FILTER_COEF_W - 1)) - 1
FQ_HALF = 1 << (rules.FILTER_COEF_SHIFT - 1)
FQ_CLIP = COEF_MAX + 1 - FQ_HALF  # 0x7FFFE000 rounds to +2.0
COUNT_MAX = rules.MASK32
INTERVAL_MAX = 0xFFFF
BANK_WORDS = 2 * CHANNELS * TAPS
COUNTER_NAMES = {
    regs.TICKS: "TICKS",
    regs.UNDERRUN: "UNDERRUN",
    regs.DIVERGE0: "DIVERGE0",
    regs.DIVERGE1: "DIVERGE1",
    regs.SAT: "SAT",
    regs.CLIP: "CLIP",
}
DIVERGE_IRQ = (regs.IRQ_DIVERGE0, regs.IRQ_DIVERGE1)
DIVERGE_COUNTER = ("DIVERGE0", "DIVERGE1")
RESTORE_SHIFT = 4
CTRL_MODE = regs.CTRL_EN | regs.CTRL_PROBE | regs.CTRL_ADAPT
CTRL_SNAPSHOT = regs.CTRL_EN | regs.CTRL_ADAPT
IRQ_ALL = regs.IRQ_UNDERRUN | regs.IRQ_DIVERGE0 | regs.IRQ_DIVERGE1
SHIFT_FIELD = 0x1F


@dataclass
class TickRecord:
    n: int
    y: tuple
    e: tuple
    u: int
    g: int
    w: int
    r: int
    level: int
    took: bool            # a forward sample was taken
    underrun: bool
    clip: bool
    mantissa: tuple
    shift: int
    restore: tuple        # flags of this tick's pass
    snapshot: tuple
    sat: int              # saturated updates of this pass
    diverge: tuple        # decisions of this tick's monitor, for the next pass
    snapshot_due: tuple
    interval_end: bool
    events: int           # IRQ_STATUS bits raised by this tick


class AfcModel:
    def __init__(self):
        self.reset()

    # STATE AFTER RESET AND CLEAR WALK
    def reset(self):
        self.settings = {addr: reset for addr, (_, reset) in regs.SETTINGS.items()}
        self.ctrl = 0
        self.host_restore = 0
        self.irq_status = 0
        self.counters = {name: 0 for name in COUNTER_NAMES.values()}

        self.fifo = deque()
        self.prefill = True

        # Sample i of a history sits at (-i) mod 128 and again 128 higher, so a window
        # of 64 in tap order is one ascending slice.
        self.hist_u = np.zeros(2 * DEPTH, dtype=np.int64)
        self.hist_w = np.zeros(2 * DEPTH, dtype=np.int64)
        self._live = np.zeros((CHANNELS, TAPS), dtype=np.int64)
        self._bound = 0  # at least max |f| of the live bank, None when unknown
        self._w_peak = 0  # max |w| written since reset
        self.snap = np.zeros((CHANNELS, TAPS), dtype=np.int64)
        self.yhat = [0, 0]
        self.pw = 0
        self._mantissa = np.zeros((CHANNELS, 1), dtype=np.int64)

        self.state = 0
        self.reseed = True
        self.env = 0

        self.py = [0, 0]
        self.pe = [0, 0]
        self.hold = [0, 0]
        self.clean = [True, True]
        self.interval = 0
        self.diverge_pending = [False, False]
        self.snapshot_pending = [False, False]

        self.n = 0
        self.last = None

    @property
    def live(self):
        # Read-only, because the pass keeps a bound on the bank's values. A test changes
        # the bank through the window or by assigning a whole new one.
        view = self._live.view()
        view.flags.writeable = False
        return view

    @live.setter
    def live(self, value):
        bank = np.array(value, dtype=np.int64).reshape(CHANNELS, TAPS)
        assert COEF_MIN <= bank.min() and bank.max() <= COEF_MAX
        self._live = bank
        self._bound = None

    def history(self, i):
        """u[i] and w[i] of one of the last 128 ticks."""
        assert self.n - DEPTH <= i < self.n
        position = -i % DEPTH
        return int(self.hist_u[position]), int(self.hist_w[position])

    # FORWARD PATH
    def fwd_push(self, g):
        assert len(self.fifo) < rules.FWD_DEPTH, "forward FIFO full"
        self.fifo.append(rules.to_signed(g, rules.SAMPLE_W))

    def fwd_level(self):
        return len(self.fifo)

    def _forward(self):
        level = len(self.fifo)
        if self.prefill:
            if level and level >= self.settings[regs.PREFILL]:
                self.prefill = False
                return self.fifo.popleft(), True, False
            return 0, False, False
        if level:
            return self.fifo.popleft(), True, False
        self.prefill = True
        return 0, False, True

    # PROBE
    def _probe(self, active):
        settings = self.settings
        self.state = rules.xorshift32(rules.seed_state(settings[regs.PROBE_SEED]) if self.reseed else self.state)
        self.reseed = False
        r = rules.probe_uniform(self.state)
        level = rules.probe_level(self.env, settings[regs.PROBE_RATIO], settings[regs.PROBE_MIN],
                                  settings[regs.PROBE_MAX])
        w = rules.probe_sample(level, r) if active else 0
        return w, r, level

    # TICK
    def tick(self, y0, y1):
        y = (rules.to_signed(y0, rules.SAMPLE_W), rules.to_signed(y1, rules.SAMPLE_W))
        settings = self.settings
        ctrl = self.ctrl
        enabled = bool(ctrl & regs.CTRL_EN)
        probing = enabled and bool(ctrl & regs.CTRL_PROBE)
        adapting = probing and bool(ctrl & regs.CTRL_ADAPT)
        n = self.n
        events = 0

        # error
        if enabled:
            e = (rules.error_sample(y[0], self.yhat[0]), rules.error_sample(y[1], self.yhat[1]))
            clip = e[0] != y[0] - self.yhat[0] or e[1] != y[1] - self.yhat[1]
        else:
            e = y
            clip = False

        # receiver sample and histories
        w, r, level = self._probe(probing)
        g, took, underrun = self._forward()
        if underrun:
            self._count("UNDERRUN")
            events |= regs.IRQ_UNDERRUN
        u = rules.receiver_sample(g, w)
        clip = clip or u != g + w
        position = -n % DEPTH
        self.hist_u[position] = self.hist_u[position + DEPTH] = u
        self.hist_w[position] = self.hist_w[position + DEPTH] = w
        if abs(w) > self._w_peak:
            self._w_peak = abs(w)

        # step
        restore = (bool(self.host_restore & 1) or self.diverge_pending[0],
                   bool(self.host_restore & 2) or self.diverge_pending[1])
        snapshot = (self.snapshot_pending[0] and not restore[0],
                    self.snapshot_pending[1] and not restore[1])
        self.host_restore = 0
        delta = settings[regs.DELTA]
        mu_shift = settings[regs.MU_SHIFT]
        mantissa = [0, 0]
        if adapting:
            for c in range(CHANNELS):
                m, shift = rules.step(e[c], self.pw, delta, mu_shift)
                if not restore[c]:
                    mantissa[c] = m
        else:
            shift = rules.step(0, self.pw, delta, mu_shift)[1]

        # pass
        sat = self._pass(n, settings[regs.DELAY], mantissa, shift, restore, snapshot)
        if sat:
            self._count("SAT", sat)

        # envelope
        env_shift = settings[regs.ENV_SHIFT]
        self.env = rules.envelope(self.env, g, (env_shift >> regs.ENV_ATTACK_SHIFT) & SHIFT_FIELD,
                                  (env_shift >> regs.ENV_RELEASE_SHIFT) & SHIFT_FIELD)

        # monitor
        diverge, snapshot_due, interval_end, monitor_events = self._monitor(y, e, ctrl)
        events |= monitor_events

        self._count("TICKS")
        if clip:
            self._count("CLIP")
        self.irq_status |= events
        self.n = n + 1
        self.last = TickRecord(n=n, y=y, e=e, u=u, g=g, w=w, r=r, level=level, took=took,
                               underrun=underrun, clip=clip, mantissa=tuple(mantissa), shift=shift,
                               restore=restore, snapshot=snapshot, sat=sat, diverge=diverge,
                               snapshot_due=snapshot_due, interval_end=interval_end, events=events)
        return e[0], e[1], u

    def _pass(self, n, delay, mantissa, shift, restore, snapshot):
        # windows in tap order, u and w at n+1-D-k for the sums, w[n-D-k] for the update
        read = (delay - n - 1) % DEPTH
        u_window = self.hist_u[read:read + TAPS]
        w_next = self.hist_w[read:read + TAPS]
        w_window = self.hist_w[read + 1:read + TAPS + 1]

        # update
        # |m| < 2^15 and |w| < 2^15, so |m w| < 2^30, and a left shift of at most 30
        # (t >= -30) keeps every term and its sum with f below 2^61 in int64.
        live = self._live
        bound = self._bound
        if bound is None:
            bound = int(np.abs(live).max())
        sat = 0
        if mantissa[0] or mantissa[1]:
            column = self._mantissa
            column[0, 0] = mantissa[0]
            column[1, 0] = mantissa[1]
            coef = column * w_window
            if shift > 0:
                coef += 1 << (shift - 1)
                coef >>= shift
            else:
                coef <<= -shift
            coef += live
            bound += rules.rnd_shift(max(abs(mantissa[0]), abs(mantissa[1])) * self._w_peak, shift)
            if bound > COEF_MAX:
                outside = coef - COEF_MIN
                outside >>= rules.COEF_W
                if np.count_nonzero(outside):
                    total = coef
                    coef = np.minimum(np.maximum(total, COEF_MIN), COEF_MAX)
                    sat = int(np.count_nonzero(coef != total))
                bound = None
        elif restore[0] or restore[1]:
            coef = live.copy()
        else:
            coef = live
        for c in range(CHANNELS):
            if restore[c]:
                coef[c] = self.snap[c]
                bound = None
            elif snapshot[c]:
                self.snap[c] = coef[c]
        self._live = coef

        # filter
        # bound tracks max |f| from above, as rnd(x, t) <= rnd(|x|, t) in magnitude. A
        # coefficient of 0x7FFFE000 or more is the only one whose fq clips, because -2^31
        # rounds to exactly -2^17. With |fq| <= 2^17 and |u| <= 2^15 each product is below
        # 2^32 and the sum of 64 below 2^38.
        fq = coef + FQ_HALF
        fq >>= rules.FILTER_COEF_SHIFT
        if bound is None or bound >= FQ_CLIP:
            np.minimum(fq, FQ_MAX, out=fq)
        self._bound = bound
        acc = fq.dot(u_window)
        acc0, acc1 = acc.tolist()
        self.yhat = [rules.filter_output(acc0), rules.filter_output(acc1)]
        self.pw = int(w_next.dot(w_next))
        return sat

    def _monitor(self, y, e, ctrl):
        settings = self.settings
        pow_shift = settings[regs.POW_SHIFT]
        div_shift = settings[regs.DIV_SHIFT]
        floor = settings[regs.DIV_FLOOR]
        hold_limit = settings[regs.DIV_HOLD] or 1
        events = 0
        diverge = [False, False]
        for c in range(CHANNELS):
            self.py[c] = rules.power_average(self.py[c], y[c], pow_shift)
            self.pe[c] = rules.power_average(self.pe[c], e[c], pow_shift)
            if rules.divergence_condition(self.pe[c], self.py[c], div_shift, floor):
                self.hold[c] += 1
                self.clean[c] = False
            else:
                self.hold[c] = 0
            if self.hold[c] >= hold_limit:
                diverge[c] = True
                self.pe[c] = self.py[c]
                self.hold[c] = 0
                self._count(DIVERGE_COUNTER[c])
                events |= DIVERGE_IRQ[c]

        # snapshot interval
        snapshot_due = [False, False]
        self.interval = min(self.interval + 1, INTERVAL_MAX)
        period = settings[regs.SNAP_INTERVAL]
        interval_end = bool(period) and self.interval >= period
        if interval_end:
            self.interval = 0
            running = (ctrl & CTRL_SNAPSHOT) == CTRL_SNAPSHOT
            for c in range(CHANNELS):
                snapshot_due[c] = running and self.clean[c] and self.pe[c] <= self.py[c]
            self.clean = [True, True]

        self.diverge_pending = diverge
        self.snapshot_pending = snapshot_due
        return tuple(diverge), tuple(snapshot_due), interval_end, events

    def _count(self, name, amount=1):
        self.counters[name] = min(self.counters[name] + amount, COUNT_MAX)

    # INTERRUPT
    def irq(self):
        return bool(self.irq_status & self.settings[regs.IRQ_ENABLE])

    # HOST COEFFICIENT WINDOW
    def _window(self):
        addr = self.settings[regs.COEF_ADDR]
        self.settings[regs.COEF_ADDR] = (addr + 1) % BANK_WORDS
        if addr & regs.COEF_SNAPSHOT:
            bank = self.snap
        else:
            bank = self._live
            self._bound = None
        channel = 1 if addr & regs.COEF_CHANNEL else 0
        return bank[channel], addr & regs.COEF_TAP_MASK

    # APB
    def write(self, addr, data):
        addr &= regs.ADDR_MASK
        data &= rules.MASK32
        if addr == regs.CTRL:
            self.ctrl = data & CTRL_MODE
            self.host_restore |= (data >> RESTORE_SHIFT) & 0x3
            return False
        if addr == regs.IRQ_STATUS:
            self.irq_status &= ~data & IRQ_ALL
            return False
        if addr == regs.COEF_DATA:
            row, tap = self._window()
            row[tap] = rules.to_signed(data, rules.COEF_W)
            return False
        if addr not in regs.SETTINGS:
            return True
        mask, _ = regs.SETTINGS[addr]
        value = data & mask
        if addr in regs.RANGES:
            low, high = regs.RANGES[addr]
            if not low <= value <= high:
                return True
        self.settings[addr] = value
        if addr == regs.PROBE_SEED:
            self.reseed = True
        return False

    def read(self, addr):
        addr &= regs.ADDR_MASK
        if addr == regs.ID:
            return regs.ID_VALUE, False
        if addr == regs.CTRL:
            return self.ctrl | (self.host_restore << RESTORE_SHIFT), False
        if addr == regs.STATUS:
            status = len(self.fifo) << regs.STATUS_FWD_LEVEL_SHIFT
            return status | (regs.STATUS_PREFILL if self.prefill else 0), False
        if addr == regs.IRQ_STATUS:
            return self.irq_status, False
        if addr == regs.COEF_DATA:
            row, tap = self._window()
            return int(row[tap]) & rules.MASK32, False
        if addr in COUNTER_NAMES:
            return self.counters[COUNTER_NAMES[addr]], False
        if addr in regs.AVERAGES:
            channel = (addr - regs.PY0) // 8
            return (self.pe if (addr - regs.PY0) % 8 else self.py)[channel], False
        if addr in regs.SETTINGS:
            return self.settings[addr], False
        return 0, True
