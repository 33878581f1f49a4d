import numpy as np

TAPS = 64
BEAM_FRAC = 14
DELAY_RESET = 128
MU_SHIFT_RESET = 4
DELTA_RESET = 0x00010000
DELTA_SCALE = 2.0 ** -30
ETA_SCALE = 2.0 ** -8


def fixed_beam(h_front, h_rear, front, rear):
    """y[n] = sum h_f[k] x_f[n-k] + h_r[k] x_r[n-k] in float, Q2.14 coefficients, zero history."""
    ticks = len(front)
    scale = float(1 << BEAM_FRAC)
    front_part = np.convolve(np.asarray(front, dtype=np.float64), np.asarray(h_front) / scale)[:ticks]
    rear_part = np.convolve(np.asarray(rear, dtype=np.float64), np.asarray(h_rear) / scale)[:ticks]
    return front_part + rear_part


def delayed(signal, delay):
    out = np.zeros_like(signal)
    if delay < len(signal):
        out[delay:] = signal[:len(signal) - delay]
    return out


def windows(signal):
    """Rows n of [signal[n], signal[n-1], .., signal[n-63]], zero before the start."""
    padded = np.concatenate([np.zeros(TAPS), signal])
    return np.lib.stride_tricks.sliding_window_view(padded, TAPS)[1:, ::-1]


class FloatBeamformer:
    """The signal path of one ear in float64 with ideal alignment.

    The remote beam arrives delayed by exactly D ticks on the local clock, with
    no resampler and no quantization anywhere. v is valid from valid_from, the
    mode is binaural from binaural_from (local before it, with no crossfade),
    and the NLMS step is that of the fixed-point path: the update with the
    previous tick's step, then the filter, then the new step from z and P_b
    over 64 ticks. Every signal is in units of full scale.
    """

    def __init__(self, h_front, h_rear, delay=DELAY_RESET, mu_shift=MU_SHIFT_RESET, delta=DELTA_RESET,
                 leak_shift=0, eta=0, adapt=True):
        self.h_front = list(h_front)
        self.h_rear = list(h_rear)
        self.delay = delay
        self.mu = 2.0 ** -mu_shift
        self.delta = (delta or 1) * DELTA_SCALE
        self.leak = 2.0 ** -leak_shift if leak_shift else 0.0
        self.eta = eta * ETA_SCALE
        self.adapt = adapt
        self.coefficients = np.zeros(TAPS)

    def paths(self, local, remote, valid_from):
        """y_d, x_d and b of one component: local and remote are (front, rear) pairs."""
        y_local = fixed_beam(self.h_front, self.h_rear, *local)
        y_remote = fixed_beam(self.h_front, self.h_rear, *remote)
        y_delayed = delayed(y_local, self.delay)
        x_delayed = delayed(np.asarray(local[0], dtype=np.float64), self.delay)
        v = delayed(y_remote, self.delay)
        b = y_delayed - v
        b[:valid_from] = 0.0
        return y_delayed, x_delayed, b

    def run(self, local, remote, valid_from, binaural_from):
        """Outputs of the sum and of each component through the same time-varying filter.

        local and remote map a component name to its (front, rear) pair. The
        filter adapts on the sum of the components.
        """
        names = list(local)
        parts = {name: self.paths(local[name], remote[name], valid_from) for name in names}
        ticks = len(parts[names[0]][0])
        y_delayed = sum(parts[name][0] for name in names)
        x_delayed = sum(parts[name][1] for name in names)
        b = sum(parts[name][2] for name in names)

        valid = np.zeros(ticks, dtype=bool)
        valid[valid_from:] = True
        window_valid = np.convolve(valid, np.ones(TAPS))[:ticks] >= TAPS
        power = np.convolve(b * b, np.ones(TAPS))[:ticks]
        binaural = np.zeros(ticks, dtype=bool)
        binaural[binaural_from:] = True
        allowed = (binaural & window_valid & self.adapt).tolist()

        # NLMS over the sum, recording the coefficients each tick filters with
        history = windows(b)
        trajectory = np.zeros((ticks, TAPS))
        w = self.coefficients
        step = 0.0
        stepped = False
        y_list = y_delayed.tolist()
        power_list = power.tolist()
        for n in range(ticks):
            if stepped:
                w = w * (1.0 - self.leak) + step * history[n - 1]
            trajectory[n] = w
            z = y_list[n] - float(w @ history[n])
            stepped = allowed[n]
            step = self.mu * z / (power_list[n] + self.delta) if stepped else 0.0
        self.coefficients = w

        outputs = {}
        for name, (part_delayed, part_x, part_b) in list(parts.items()) + [("total", (y_delayed, x_delayed, b))]:
            z = part_delayed - np.einsum("nk,nk->n", trajectory, windows(part_b))
            base = np.where(binaural, z, part_delayed)
            outputs[name] = base + self.eta * (part_x - base)
        return outputs
