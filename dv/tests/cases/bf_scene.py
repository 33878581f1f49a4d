import argparse
import math
import sys

import numpy as np

RATE = 16000
SOUND_SPEED = 343.0            # m/s
MIC_SPACING = 0.010            # m, front to rear in one ear
EAR_SPACING = 0.18             # m
TALKER_DBFS = -30.0            # RMS, full scale taken as 1.0
FAR_EAR_DB = -6.0              # noise at the right ear against the left
SEED = 0x5CE7E0B1
SECONDS = 4
FULL_SCALE = 1 << 15

EARS = ("left", "right")
MICS = ("front", "rear")

MIC_DELAY = MIC_SPACING / SOUND_SPEED * RATE          # 0.4665 ticks
INTERAURAL_DELAY = EAR_SPACING / SOUND_SPEED * RATE   # 8.3965 ticks

# SPEECH SHAPE
# Long-term speech spectrum, by power: a first-order rise to 100 Hz, flat to
# 500 Hz, then 9 dB per octave down.
SPEECH_LOW_HZ = 100.0
SPEECH_KNEE_HZ = 500.0
SPEECH_SLOPE = 1.5

# FIXED BEAM
BEAM_TAPS = 16
BEAM_FRAC = 14                 # Q2.14
BEAM_BULK = 7                  # ticks of delay in the front response
EQ_CORNER_HZ = 1000.0          # first-order high-pass of the equalized front response
BEAM_BAND_HZ = (50.0, 7600.0)
BEAM_POINTS = 600
REAR_WEIGHT = 1.0


def round_half_up(values):
    return np.floor(np.asarray(values, dtype=np.float64) + 0.5).astype(np.int64)


def speech_power(frequency):
    low = (frequency / SPEECH_LOW_HZ) ** 2
    return low / (1.0 + low) / (1.0 + (frequency / SPEECH_KNEE_HZ) ** 2) ** SPEECH_SLOPE


def delayed(spectrum, delay, ticks):
    """The periodic signal of spectrum, delayed by delay ticks (fractional, exact)."""
    bins = np.arange(spectrum.size)
    return np.fft.irfft(spectrum * np.exp(-2j * math.pi * bins * delay / ticks), ticks)


def band_limited_spectrum(rng, ticks, shape=None):
    """Spectrum of Gaussian noise over one period, zero at DC and Nyquist, optionally shaped."""
    spectrum = np.fft.rfft(rng.standard_normal(ticks))
    spectrum[0] = 0.0
    if ticks % 2 == 0:
        spectrum[-1] = 0.0
    if shape is not None:
        frequency = np.fft.rfftfreq(ticks, 1.0 / RATE)
        spectrum = spectrum * np.sqrt(shape(np.maximum(frequency, 1e-9)))
    return spectrum


def scaled_to(spectrum, ticks, dbfs):
    rms = math.sqrt(np.mean(np.fft.irfft(spectrum, ticks) ** 2))
    return spectrum * (10.0 ** (dbfs / 20.0) / rms)


def quantize(signal):
    return np.clip(round_half_up(signal * FULL_SCALE), -FULL_SCALE, FULL_SCALE - 1)


# BEAM DESIGN
def beam_design():
    """h_f, h_r in Q2.14 for a delay-and-subtract cardioid with its equalizer.

    One least-squares fit over both filters: a source straight ahead must give
    the target response (a first-order high-pass at EQ_CORNER_HZ, delayed by
    BEAM_BULK ticks), and a source straight behind must give nothing. The plain
    cardioid's front response rises 6 dB per octave over the whole band, and
    the equalizer limits that rise to the band below the corner.
    """
    frequency = np.linspace(*BEAM_BAND_HZ, BEAM_POINTS)
    omega = 2.0 * math.pi * frequency / RATE
    basis = np.exp(-1j * np.outer(omega, np.arange(BEAM_TAPS)))
    rear_lag = np.exp(-1j * omega * MIC_DELAY)[:, None]
    target = (1j * frequency / EQ_CORNER_HZ) / (1.0 + 1j * frequency / EQ_CORNER_HZ)
    target = target * np.exp(-1j * omega * BEAM_BULK)
    front_rows = np.hstack([basis, basis * rear_lag])
    rear_rows = math.sqrt(REAR_WEIGHT) * np.hstack([basis * rear_lag, basis])
    rows = np.vstack([front_rows, rear_rows])
    wanted = np.concatenate([target, np.zeros_like(target)])
    solution, *_ = np.linalg.lstsq(np.vstack([rows.real, rows.imag]),
                                   np.concatenate([wanted.real, wanted.imag]), rcond=None)
    coefficients = round_half_up(solution * (1 << BEAM_FRAC))
    limit = 1 << (BEAM_FRAC + 1)
    if np.any(coefficients < -limit) or np.any(coefficients >= limit):
        raise ValueError("a beam coefficient is outside Q2.14")
    return [int(value) for value in coefficients[:BEAM_TAPS]], [int(value) for value in coefficients[BEAM_TAPS:]]


H_FRONT, H_REAR = beam_design()


def beam_response(degrees, frequency, h_front=None, h_rear=None):
    """Complex response of the fixed beam to a plane wave from degrees (0 ahead, 180 behind)."""
    h_front = np.asarray(H_FRONT if h_front is None else h_front) / float(1 << BEAM_FRAC)
    h_rear = np.asarray(H_REAR if h_rear is None else h_rear) / float(1 << BEAM_FRAC)
    omega = 2.0 * math.pi * np.asarray(frequency, dtype=np.float64) / RATE
    basis = np.exp(-1j * np.outer(omega, np.arange(BEAM_TAPS)))
    # the front microphone leads the rear by cos(angle) times the spacing
    lead = MIC_DELAY * math.cos(math.radians(degrees))
    return basis @ h_front * np.exp(1j * omega * lead / 2.0) + basis @ h_rear * np.exp(-1j * omega * lead / 2.0)


# SCENE
class Scene:
    """Two ears in free field, talker straight ahead, white noise at 90 degrees left.

    Every microphone signal is formed from one period of each source in the
    frequency domain, so every fractional delay is an exact phase shift of a
    periodic band-limited signal. talker and noise hold the float components
    (full scale 1.0), mic the Q1.15 samples of their sum.
    """

    def __init__(self, seconds=SECONDS, seed=SEED):
        self.ticks = int(seconds * RATE)
        self.seed = seed
        rng = np.random.default_rng(seed)
        talker = scaled_to(band_limited_spectrum(rng, self.ticks, speech_power), self.ticks, TALKER_DBFS)
        noise = scaled_to(band_limited_spectrum(rng, self.ticks), self.ticks, TALKER_DBFS)

        # the talker reaches both front microphones together, the noise the left ear first
        talker_delay = {"front": 0.0, "rear": MIC_DELAY}
        noise_delay = {"left": 0.0, "right": INTERAURAL_DELAY}
        noise_gain = {"left": 1.0, "right": 10.0 ** (FAR_EAR_DB / 20.0)}
        self.talker = {ear: {mic: delayed(talker, talker_delay[mic], self.ticks) for mic in MICS}
                       for ear in EARS}
        self.noise = {ear: {mic: noise_gain[ear] * delayed(noise, noise_delay[ear], self.ticks) for mic in MICS}
                      for ear in EARS}
        self.mic = {ear: {mic: quantize(self.talker[ear][mic] + self.noise[ear][mic]) for mic in MICS}
                    for ear in EARS}
        self.h_front = list(H_FRONT)
        self.h_rear = list(H_REAR)

    def words(self, ear):
        """Microphone words as the stream carries them: x_f in bits 15:0, x_r in bits 31:16."""
        front = self.mic[ear]["front"] & 0xFFFF
        rear = self.mic[ear]["rear"] & 0xFFFF
        return (front | (rear << 16)).tolist()

    def snr_db(self, ear, mic="front", span=None):
        span = slice(None) if span is None else span
        talker = np.mean(self.talker[ear][mic][span] ** 2)
        noise = np.mean(self.noise[ear][mic][span] ** 2)
        return 10.0 * math.log10(talker / noise)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seconds", type=float, default=SECONDS)
    args = parser.parse_args()
    scene = Scene(args.seconds)
    print(f"mic delay {MIC_DELAY:.4f} ticks, interaural delay {INTERAURAL_DELAY:.4f} ticks, seed 0x{SEED:08X}")
    print("h_f " + " ".join(str(value) for value in scene.h_front))
    print("h_r " + " ".join(str(value) for value in scene.h_rear))
    frequencies = np.array([125.0, 250.0, 500.0, 1000.0, 2000.0, 4000.0, 7000.0])
    front = np.abs(beam_response(0.0, frequencies))
    for degrees in (0.0, 90.0, 180.0):
        response = 20.0 * np.log10(np.abs(beam_response(degrees, frequencies)))
        print(f"beam at {degrees:5.1f} deg " + " ".join(f"{f:.0f}:{r:6.1f}" for f, r in zip(frequencies, response)))
    side = 20.0 * np.log10(np.abs(beam_response(90.0, frequencies)) / front)
    print("side against front " + " ".join(f"{f:.0f}:{r:5.1f}" for f, r in zip(frequencies, side)))
    for ear in EARS:
        levels = " ".join(f"{mic} talker {10 * math.log10(np.mean(scene.talker[ear][mic] ** 2)):6.2f} "
                          f"noise {10 * math.log10(np.mean(scene.noise[ear][mic] ** 2)):6.2f}" for mic in MICS)
        print(f"{ear:5} dBFS {levels}, front SNR {scene.snr_db(ear):5.2f} dB")
    return 0


if __name__ == "__main__":
    sys.exit(main())
