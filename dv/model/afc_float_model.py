from collections import deque

import numpy as np

import afc_regs as regs
import afc_rules as rules

FULL_SCALE = float(1 << (rules.SAMPLE_W - 1))
SAMPLE_LOW = -1.0
SAMPLE_HIGH = (FULL_SCALE - 1.0) / FULL_SCALE

# adaptation references
PROBE = "probe"
RECEIVER = "receiver"


def sat_float(value):
    return np.clip(value, SAMPLE_LOW, SAMPLE_HIGH)


class FloatCanceller:
    """The canceller's signal model in float64, on settings fixed at construction.

    With reference=PROBE it is the design's NLMS without quantization. With
    reference=RECEIVER it is the contrast canceller, which adapts against u
    (step mu e u / (P_u + delta), update with u[n-D-k]) with the probe still
    added. Neither has the monitor, so no divergence restore takes place.
    fwd_push() and tick() take Q1.15 integers, tick() returns floats in units
    of full scale.
    """

    def __init__(self, settings, reference=PROBE):
        if reference not in (PROBE, RECEIVER):
            raise ValueError(f"unknown reference {reference}")
        values = {address: reset for address, (_, reset) in regs.SETTINGS.items()}
        values[regs.CTRL] = 0
        values.update(settings)
        ctrl = values[regs.CTRL]
        self.reference = reference
        self.enabled = bool(ctrl & regs.CTRL_EN)
        self.probing = self.enabled and bool(ctrl & regs.CTRL_PROBE)
        self.adapting = self.probing and bool(ctrl & regs.CTRL_ADAPT)
        self.delay = values[regs.DELAY]
        self.mu = 2.0 ** -values[regs.MU_SHIFT]
        self.delta = (values[regs.DELTA] or 1) * 2.0 ** -rules.COEF_FRAC
        self.ratio = values[regs.PROBE_RATIO] / float(1 << rules.RATIO_W)
        self.level_min = values[regs.PROBE_MIN] / FULL_SCALE
        self.level_max = values[regs.PROBE_MAX] / FULL_SCALE
        env_shift = values[regs.ENV_SHIFT]
        self.attack = 2.0 ** -((env_shift >> regs.ENV_ATTACK_SHIFT) & 0x1F)
        self.release = 2.0 ** -((env_shift >> regs.ENV_RELEASE_SHIFT) & 0x1F)
        self.state = rules.seed_state(values[regs.PROBE_SEED])

        self.coefficients = np.zeros((rules.CHANNELS, rules.TAPS))
        self.u_history = np.zeros(rules.HIST_DEPTH)
        self.w_history = np.zeros(rules.HIST_DEPTH)
        self.yhat = np.zeros(rules.CHANNELS)
        self.env = 0.0
        self.forward = deque()
        self.n = 0
        self.lags = np.arange(rules.TAPS)

    def fwd_push(self, g):
        self.forward.append(g / FULL_SCALE)

    def tick(self, y0, y1):
        """One tick on the Q1.15 microphone samples: (e0, e1, u) as floats."""
        n = self.n
        y = np.array([y0, y1], dtype=np.float64) / FULL_SCALE
        e = sat_float(y - self.yhat) if self.enabled else y
        g = self.forward.popleft() if self.forward else 0.0

        # probe from the envelope through g[n-1]
        self.state = rules.xorshift32(self.state)
        r = rules.probe_uniform(self.state) / FULL_SCALE
        level = min(max(self.env * self.ratio, self.level_min), self.level_max)
        w = level * r if self.probing else 0.0
        u = float(sat_float(g + w))
        self.u_history[n % rules.HIST_DEPTH] = u
        self.w_history[n % rules.HIST_DEPTH] = w

        # update over the window n-D-k
        window_positions = (n - self.delay - self.lags) % rules.HIST_DEPTH
        history = self.w_history if self.reference == PROBE else self.u_history
        window = history[window_positions]
        if self.adapting:
            step = self.mu * e / (window @ window + self.delta)
            self.coefficients += np.outer(step, window)

        # estimate for tick n+1
        self.yhat = self.coefficients @ self.u_history[(window_positions + 1) % rules.HIST_DEPTH]

        magnitude = abs(g)
        if magnitude > self.env:
            self.env += (magnitude - self.env) * self.attack
        else:
            self.env -= (self.env - magnitude) * self.release
        self.n += 1
        return float(e[0]), float(e[1]), u
