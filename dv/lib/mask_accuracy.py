import math

import numpy as np

from float_model import FloatModel
from lntl_model import Weights

DB_PER_CODE = 20.0 * math.log10(2.0) / 8.0
RMS_TARGET_DB = 0.5
MAX_TARGET_DB = 2.0
WINDOW_PAGES = 8
LPAGE_MOD = 1 << 12


class FloatReference:
    """Runs every input frame through the float32 model.

    The window of a frame is every earlier frame since the last flush whose logical
    page is the frame's own or one of the seven before it, as an error-free cache
    would hold it, for every layer and head.
    """

    def __init__(self, image):
        self.model = FloatModel(Weights.from_image(image))
        self.seen = []

    def flush(self):
        self.seen = []

    def window(self, seq):
        page = seq >> 4
        frames = [f for f in self.seen if (page - (f >> 4)) % LPAGE_MOD < WINDOW_PAGES and f != seq]
        return [[list(frames) for _ in range(4)] for _ in range(4)]

    def frame(self, seq, features):
        seq &= 0xFFFF
        mask_db = self.model.frame(seq, features, self.window(seq))
        self.seen = [f for f in self.seen if f != seq] + [seq]
        return mask_db


def mask_db(mask):
    return np.array(mask.codes(), dtype=np.float64) * DB_PER_CODE


def frame_error(mask, reference_db):
    """(RMS, max) of the band errors of one mask in dB."""
    error = mask_db(mask) - reference_db
    return float(np.sqrt(np.mean(error ** 2))), float(np.max(np.abs(error)))


def set_error(errors):
    """(RMS, max) over many frames' band errors, given as arrays."""
    if not errors:
        raise ValueError("no frame was measured")
    joined = np.concatenate(errors)
    return float(np.sqrt(np.mean(joined ** 2))), float(np.max(np.abs(joined)))
