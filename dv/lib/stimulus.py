import os
import random
from pathlib import Path

import make_cases

ZERO_BYTE = 0x40
CASES = Path(os.environ.get("LNTL_CASES_DIR", Path(__file__).resolve().parents[1] / "tests" / "cases"))


def weights_image(name):
    path = CASES / f"weights_{name}.gen.bin"
    if not path.exists():
        raise FileNotFoundError(f"weight case {path.name} missing; run make_cases.py")
    return make_cases.read_weights(path)


def features(name):
    path = CASES / f"features_{name}.gen.txt"
    if not path.exists():
        raise FileNotFoundError(f"feature case {path.name} missing; run make_cases.py")
    return make_cases.read_features(path)


def silent_frame():
    return bytes([ZERO_BYTE] * 64)


def noise_frames(seed, count):
    """Random positive LNS8 features over a range similar to the tone sets."""
    rng = random.Random(seed)
    return [bytes(rng.randint(-24, 48) & 0x7F for _ in range(64)) for _ in range(count)]
