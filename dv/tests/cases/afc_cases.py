import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import afc_regs as regs    # noqa: E402
import afc_rules as rules  # noqa: E402

RATE = 16000
TAPS = rules.TAPS
FULL_SCALE = 1 << (rules.SAMPLE_W - 1)
SAMPLE_MAX = FULL_SCALE - 1

# SOUND AND FORWARD PATH
SOUND_RMS = 10.0 ** (-40.0 / 20.0)  # -40 dBFS RMS, full scale taken as 1.0
TONE_HZ = 1000.0
FORWARD_GAIN = 10.0 ** (30.0 / 20.0)
FORWARD_DELAY = 96  # P, 6 ms

# FEEDBACK PATHS
DELAY = 8
PATH_TAPS = 48
PATH_ENERGY = 10.0 ** (-20.0 / 10.0)
PATH_RISE = 2.0  # taps
PATH_DECAY = 12.0  # taps
PATH_FRAC = rules.COEF_FRAC  # taps are held on the Q2.30 grid
SOUND_FRAC = PATH_FRAC + rules.SAMPLE_W - 1  # x in units of 2^-45, the grid of tap times u

PATH_PAIRS = {"a": 301, "b": 302, "c": 303}

# The seed of a set draws its noise or its tone's phase and is also the set's PROBE_SEED.
SETS = {
    "white_a": {"sound": "white", "paths": "a", "seed": 0x5EED0A01},
    "white_b": {"sound": "white", "paths": "b", "seed": 0x5EED0B01},
    "white_c": {"sound": "white", "paths": "c", "seed": 0x5EED0C01},
    "tone_a": {"sound": "tone", "paths": "a", "seed": 0x5EED0A02},
    "tone_b": {"sound": "tone", "paths": "b", "seed": 0x5EED0B02},
    "tone_c": {"sound": "tone", "paths": "c", "seed": 0x5EED0C02},
}

# PROBE LEVEL
# The follower rides near the peaks of |g| (attack 2^-4, release 2^-10), so the
# ratio is set from its mean square on Gaussian g rather than from the RMS of g.
# PROBE_RATIO is the value calibrate_probe_ratio() returns, rounded to the Q0.16
# grid. Run this file with --calibrate to compute it again.
ATTACK = 4
RELEASE = 10
PROBE_TO_FORWARD_DB = -20.0
CALIBRATION_SEED = 0xCA1B
CALIBRATION_SETTLE = RATE
CALIBRATION_TICKS = 10 * RATE
PROBE_RATIO = 0x167A

# DELTA, PROBE_MIN and PROBE_MAX are written with their reset values, and the
# monitor, divergence and snapshot settings are left at reset. PREFILL is 1, so
# the tick that follows a push takes that sample and u[n] carries g[n].
CTRL_CANCEL = regs.CTRL_EN | regs.CTRL_PROBE | regs.CTRL_ADAPT


def round_half_up(values):
    return np.floor(np.asarray(values, dtype=np.float64) + 0.5).astype(np.int64)


def forward_samples(sound):
    """g = sat16(round(G x 32768)) of the sound as given."""
    return np.clip(round_half_up(FORWARD_GAIN * sound * FULL_SCALE), -FULL_SCALE, SAMPLE_MAX)


def feedback_path(rng):
    """One path of 48 non-zero taps on the Q2.30 grid, as tap integers over the 64-tap window."""
    start = int(rng.integers(0, TAPS - PATH_TAPS + 1))
    index = np.arange(PATH_TAPS)
    shape = np.exp(-index / PATH_DECAY) * (1.0 - np.exp(-(index + 1) / PATH_RISE))
    taps = rng.standard_normal(PATH_TAPS) * shape
    taps *= math.sqrt(PATH_ENERGY / np.sum(taps ** 2))
    window = np.zeros(TAPS, dtype=np.int64)
    window[start:start + PATH_TAPS] = round_half_up(taps * (1 << PATH_FRAC))
    if np.count_nonzero(window) != PATH_TAPS:
        raise ValueError("a path tap rounded to zero")
    return window


def path_pair(name):
    rng = np.random.default_rng(PATH_PAIRS[name])
    return [feedback_path(rng) for _ in range(rules.CHANNELS)]


def calibrate_probe_ratio(seed=CALIBRATION_SEED, settle=CALIBRATION_SETTLE, ticks=CALIBRATION_TICKS):
    """PROBE_RATIO (real) that puts w 20 dB below Gaussian g in power.

    The fixed-point follower runs on g of a white set's level. With r uniform,
    w has the power E[level^2] / 3, and level is env times the ratio.
    """
    rng = np.random.default_rng(seed)
    g = forward_samples(SOUND_RMS * rng.standard_normal(settle + ticks))
    env = 0
    env_square = 0.0
    for n, sample in enumerate(g.tolist()):
        env = rules.envelope(env, sample, ATTACK, RELEASE)
        if n >= settle:
            env_square += (env / (1 << (rules.ENV_W - 1))) ** 2
    env_square /= ticks
    forward_power = np.mean((g[settle:] / FULL_SCALE) ** 2)
    level_square = 3.0 * forward_power * 10.0 ** (PROBE_TO_FORWARD_DB / 10.0)
    return math.sqrt(level_square / env_square)


class OpenLoop:
    def __init__(self, name, ticks):
        if name not in SETS:
            raise KeyError(f"no open-loop set {name}")
        params = SETS[name]
        self.name = name
        self.ticks = ticks
        self.seed = params["seed"]
        rng = np.random.default_rng(self.seed)

        # sound from tick -P on, so g is live from tick 0
        if params["sound"] == "white":
            sound = SOUND_RMS * rng.standard_normal(FORWARD_DELAY + ticks)
        else:
            phase = rng.uniform(0.0, 2.0 * math.pi)
            n = np.arange(-FORWARD_DELAY, ticks)
            sound = SOUND_RMS * math.sqrt(2.0) * np.sin(2.0 * math.pi * TONE_HZ / RATE * n + phase)
        self.x = sound[FORWARD_DELAY:]
        self.g = forward_samples(sound[:ticks]).tolist()

        # paths over lags 0 .. D+63, exact y in units of 2^-45
        self.path_taps = path_pair(params["paths"])
        self.paths = np.zeros((rules.CHANNELS, DELAY + TAPS))
        self.paths[:, DELAY:] = np.array(self.path_taps, dtype=np.float64) / (1 << PATH_FRAC)
        self._sound = round_half_up(self.x * (1 << SOUND_FRAC)).tolist()
        self._lags = [[(DELAY + k, int(tap)) for k, tap in enumerate(taps) if tap]
                      for taps in self.path_taps]

        self.settings = {
            regs.DELAY: DELAY,
            regs.MU_SHIFT: 10,
            regs.DELTA: regs.SETTINGS[regs.DELTA][1],
            regs.PROBE_SEED: self.seed,
            regs.PROBE_RATIO: PROBE_RATIO,
            regs.PROBE_MIN: regs.SETTINGS[regs.PROBE_MIN][1],
            regs.PROBE_MAX: regs.SETTINGS[regs.PROBE_MAX][1],
            regs.ENV_SHIFT: (RELEASE << regs.ENV_RELEASE_SHIFT) | (ATTACK << regs.ENV_ATTACK_SHIFT),
            regs.PREFILL: 1,
            regs.CTRL: CTRL_CANCEL,
        }

    def true_coefficients(self):
        """The paths in the canceller's window, as real coefficient values (Q2.30 value / 2^30)."""
        return self.paths[:, DELAY:].copy()

    def microphone(self, n, u_history):
        """(y0, y1) of tick n from the receiver samples u[0..n-1]."""
        samples = []
        for lags in self._lags:
            total = self._sound[n]
            for lag, tap in lags:
                if lag <= n:
                    total += tap * u_history[n - lag]
            samples.append(rules.sat(rules.rnd_shift(total, PATH_FRAC), rules.SAMPLE_W))
        return samples[0], samples[1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--calibrate", action="store_true", help="compute PROBE_RATIO again")
    args = parser.parse_args()
    if args.calibrate:
        ratio = calibrate_probe_ratio()
        code = int(math.floor(ratio * (1 << rules.RATIO_W) + 0.5))
        print(f"PROBE_RATIO {ratio:.6f} = 0x{code:04X} (in use 0x{PROBE_RATIO:04X})")
        return 0 if code == PROBE_RATIO else 1
    for name, params in SETS.items():
        case = OpenLoop(name, RATE)
        energy = 10.0 * np.log10(np.sum(case.paths ** 2, axis=1))
        print(f"{name:8} {params['sound']:5} paths {params['paths']} seed 0x{params['seed']:08X} "
              f"path energy {energy[0]:.2f} {energy[1]:.2f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
