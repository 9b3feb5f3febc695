# Noise-free arrival bias over the decimation period

import argparse
import sys

import numpy as np

from . import frontend, signal

PERIOD = 8
CARRIER_HZ = 25000.0


def measure(steps=64, code_member=1, carrier_hz=CARRIER_HZ, amplitude=1 << 20, corrected=False):
    """Error of the detected arrival against the truth, for arrivals spread over one input sample
    in `steps` steps on all eight channels, so 8 * steps points over the decimation period.
    The table generator measures without the correction, so its output never depends on the table."""
    points = []
    for step in range(steps):
        definition = {
            "seed": 1,
            "carrier_hz": carrier_hz,
            "sound_speed": 1500.0,
            "aperture": 10.0,
            "hydrophones": [[0.0, 0.0, 0.0]] * PERIOD,
            "cable_delay": [0.0] * PERIOD,
            "start_index": 0,
            "frames": 9000,
            "codes": [{"slot": 0, "family": "kasami63", "member": code_member}],
            "pings": [{"code": 0, "emit": 3000.0 + step / steps, "target": [0.0, 0.0, 0.0],
                       "amplitude": amplitude, "phase": 0.7 + 0.1 * step}],
        }
        scene = signal.Scene(definition)
        indices, samples = scene.synthesize()
        config = frontend.Config()
        config.nco_fword = int(round(carrier_hz / signal.SAMPLE_RATE * 2**32))
        config.code_len[0] = 63
        config.chips = [scene.codes[0]] + [np.zeros(0, dtype=np.uint8)] * 7
        config.w_det = 64
        config.holdoff = 316
        config.floor_mant = 1
        config.floor_exp = 40
        config.code_en = 1
        truth = scene.arrivals(scene.pings[0])
        for message in frontend.FrontEnd(indices, samples, config, correct_bias=corrected).messages():
            if message["kind"] != "arrival":
                continue
            ch = message["ch"]
            estimate = message["tag"] / frontend.FRAC
            fraction = ((truth[ch] - ch) % PERIOD) / PERIOD
            points.append((fraction, estimate - truth[ch]))
    points.sort()
    return np.array(points)


def grid_offsets(points, code_len=63):
    """Fractions against the correlator tag grid, in baseband samples from -0.5, and the raw estimates."""
    offset = (31 + 32 * code_len - 4) % PERIOD
    grid = ((points[:, 0] * PERIOD + offset) % PERIOD) / PERIOD
    grid = np.where(grid >= 0.5, grid - 1.0, grid)
    order = np.argsort(grid)
    grid = grid[order]
    return grid, grid + points[order, 1] / PERIOD


def correction_table(points, shift):
    """Correction in 2**-12 baseband samples for every |delta| >> shift, subtracted with the sign of delta."""
    grid, raw = grid_offsets(points)
    entries = (2048 >> shift) + 1
    centres = np.minimum((np.arange(entries) << shift) + (1 << shift) // 2, 2048) / 4096.0
    table = np.rint(np.interp(centres, raw, raw - grid) * 4096).astype(int)
    delta = np.rint(raw * 4096).astype(int)
    corrected = (delta - np.sign(delta) * table[np.abs(delta) >> shift]) / 4096.0
    residual_us = np.abs(corrected - grid) * PERIOD / signal.SAMPLE_RATE * 1e6
    return table, float(residual_us.max())


def main(argv=None):
    parser = argparse.ArgumentParser(description="Measure the noise-free arrival bias of the detector.")
    parser.add_argument("--steps", type=int, default=16, help="steps per input sample")
    parser.add_argument("--table", type=int, metavar="SHIFT", help="also derive a correction table over |delta| >> SHIFT")
    parser.add_argument("--corrected", action="store_true", help="apply the committed correction table")
    args = parser.parse_args(argv)
    state = "with" if args.corrected else "without"
    print(f"measuring {8 * args.steps} fractional delays over one decimation period, {state} the correction",
          flush=True)
    points = measure(args.steps, corrected=args.corrected)
    error_us = points[:, 1] / signal.SAMPLE_RATE * 1e6
    for fraction, error in zip(points[:, 0], error_us):
        print(f"fraction {fraction:8.5f}  error {error:+7.3f} us")
    print(f"measured bias {np.max(np.abs(error_us)):.3f} us peak, {np.sqrt(np.mean(error_us**2)):.3f} us rms")
    if args.table is not None:
        table, residual = correction_table(points, args.table)
        print(f"correction table, {len(table)} entries over |delta| >> {args.table}:")
        print(" ".join(str(v) for v in table))
        print(f"measured residual after correction {residual:.3f} us peak")
    return 0


if __name__ == "__main__":
    sys.exit(main())
