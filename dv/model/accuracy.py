import argparse
import json
import pathlib
import sys
import zlib

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import float_model    # noqa: E402
import lntl_model     # noqa: E402
import make_cases     # noqa: E402

# requirement figures
TARGET_RMS_DB = 0.5
TARGET_MAX_DB = 2.0

# weight set, feature set
PAIRS = [("a", "tones_a"), ("b", "tones_b"), ("a", "steady")]


def measure(image, frames):
    """Per band-frame dB error of the network's mask against float32."""
    engine = lntl_model.Engine()
    if not engine.finish_load(image, zlib.crc32(image)):
        raise RuntimeError("weight load failed")
    floats = float_model.FloatModel(lntl_model.Weights.from_image(image))
    errors = []
    masks = []
    for seq, feat in enumerate(frames):
        out = engine.frame(seq, feat)
        if out.fallback:
            raise RuntimeError(f"frame {seq} fell back")
        reference = floats.frame(seq, feat, out.window)
        errors.append(float_model.code_to_db(out.net_codes) - reference)
        masks.append(reference)
    return np.array(errors), np.array(masks), floats.worst_db


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", type=pathlib.Path, default=make_cases.CASES)
    parser.add_argument("--frames", type=int, default=300)
    args = parser.parse_args()
    manifest = json.loads((args.cases / "cases.gen.json").read_text())
    all_errors = []
    print(f"{'weights':8} {'features':9} {'frames':>6} {'rms dB':>7} {'max dB':>7} {'floor %':>7} "
          f"{'rms above floor':>15} {'onnx-np dB':>10}")
    for weight_name, feature_name in PAIRS:
        image = make_cases.read_weights(args.cases / manifest["weights"][weight_name]["file"])
        frames = make_cases.read_features(args.cases / manifest["features"][feature_name]["file"])
        frames = frames[:args.frames]
        errors, masks, agree = measure(image, frames)
        all_errors.append(errors.ravel())
        # band-frames where the float32 mask sits on the floor agree by construction
        above = masks > float_model.code_to_db(-8) + 1e-3
        floor = 100.0 * (1.0 - np.mean(above))
        print(f"{weight_name:8} {feature_name:9} {len(frames):6d} {np.sqrt(np.mean(errors ** 2)):7.3f} "
              f"{np.max(np.abs(errors)):7.3f} {floor:7.1f} {np.sqrt(np.mean(errors[above] ** 2)):15.3f} "
              f"{agree:10.2e}")
    errors = np.concatenate(all_errors)
    rms = float(np.sqrt(np.mean(errors ** 2)))
    worst = float(np.max(np.abs(errors)))
    print(f"all: {errors.size} band-frames, rms {rms:.3f} dB (target {TARGET_RMS_DB}), "
          f"max {worst:.3f} dB (target {TARGET_MAX_DB})")
    if rms > TARGET_RMS_DB or worst > TARGET_MAX_DB:
        print("FAIL: mask error above target")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
