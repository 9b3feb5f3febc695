#!/usr/bin/env python3
"""Correlator test vectors and expected beats."""

import argparse
import pathlib
import random
import sys

import numpy as np

TAG_MOD = 1 << 60
INDEX_MOD = 1 << 48
SAMPLE_BITS = 24
ACC_BITS = 35
CHIP_BITS = 512
FULL_SCALE = 1 << (SAMPLE_BITS - 1)
NO_RESET = 0xFFFFFFFF

SIZES = {
    "full": {"n_ch": 8, "n_codes": 8, "max_taps": 2044, "min_reads": 256},
    "proof": {"n_ch": 2, "n_codes": 2, "max_taps": 8, "min_reads": 64},
}

# name: size, code lengths to draw from, samples per phase, phases, sample mode,
# input gaps, output stall percent, rate check
CASES = {
    "full_mixed": ("full", [1, 2, 63, 127, 511, 0], 2300, 1, "random", True, 30, False),
    "full_rate_extreme": ("full", [511], 2100, 1, "extreme", False, 0, True),
    "full_short_reset": ("full", [1, 2, 63, 127, 0], 1000, 4, "random", True, 50, False),
    "full_floor_rate": ("full", [0, 1, 2], 400, 1, "random", False, 0, True),
    "proof_mixed": ("proof", [0, 1, 2], 600, 12, "random", True, 50, False),
    "proof_unequal": ("proof", [1, 2], 400, 16, "random", True, 30, False),
    "proof_rate_extreme": ("proof", [2], 300, 1, "extreme", False, 0, True),
}


def reads_per_sample(size, lengths):
    return max(4 * max(lengths), size["min_reads"])


def draw_lengths(rng, choices, n_codes):
    lengths = [rng.choice(choices) for _ in range(n_codes)]
    # Make sure the longest and the empty code of the list both appear
    lengths[0] = max(choices)
    if 0 in choices and n_codes > 1:
        lengths[-1] = 0
    elif n_codes > 1:
        lengths[-1] = min(choices)
    return lengths


def draw_chips(rng, code, mode):
    if mode == "extreme" and code % 3 == 0:
        return [0] * CHIP_BITS
    if mode == "extreme" and code % 3 == 1:
        return [1] * CHIP_BITS
    return [rng.getrandbits(1) for _ in range(CHIP_BITS)]


def draw_part(rng, mode, ch):
    if mode == "extreme":
        # Hold one extreme per channel so sums reach their widest values
        return -FULL_SCALE if ch % 2 == 0 else FULL_SCALE - 1
    pick = rng.random()
    if pick < 0.6:
        return rng.randrange(-FULL_SCALE, FULL_SCALE)
    if pick < 0.8:
        return rng.choice([-FULL_SCALE, FULL_SCALE - 1])
    return rng.randrange(-100, 101)


def draw_channel(rng, n_ch):
    # Favour channel 0 so its line fills and wraps within a short run
    if n_ch == 1 or rng.random() < 0.8:
        return 0
    return rng.randrange(1, n_ch)


def draw_gap(rng, gaps):
    if not gaps:
        return 0
    pick = rng.random()
    if pick < 0.7:
        return 0
    if pick < 0.98:
        return rng.randrange(1, 50)
    return rng.randrange(500, 3000)


def draw_tag(rng):
    pick = rng.random()
    if pick < 0.1:
        return rng.randrange(0, 1 << 20)
    if pick < 0.2:
        return TAG_MOD - rng.randrange(1, 1 << 20)
    return rng.getrandbits(60)


def correlate(history, length, chips):
    """ci, cq and energy of one code over the newest-first history."""
    if length == 0:
        return 0, 0, 0
    taps = 4 * length
    window = history[:taps]
    if len(window) < taps:
        # Taps not written since reset read as zero
        window = np.vstack([window, np.zeros((taps - len(window), 2), dtype=np.int64)])
    signs = 1 - 2 * np.asarray(chips[:length], dtype=np.int64)
    k = np.arange(taps)
    weights = signs[length - 1 - k // 4]
    ci = int(np.dot(weights, window[:, 0]))
    cq = int(np.dot(weights, window[:, 1]))
    energy = int(np.sum(window[:, 0] * window[:, 0]) + np.sum(window[:, 1] * window[:, 1]))
    return ci, cq, energy


def make_phase(rng, size, lengths, chips, count, mode, gaps):
    n_ch = size["n_ch"]
    depth = size["max_taps"]
    histories = [np.zeros((0, 2), dtype=np.int64) for _ in range(n_ch)]
    index = rng.getrandbits(48)
    samples = []
    expected = []
    for _ in range(count):
        ch = draw_channel(rng, n_ch)
        i = draw_part(rng, mode, ch)
        q = draw_part(rng, mode, ch + 1)
        index = (index + rng.choice([1, 1, 1, 2, 9])) % INDEX_MOD
        beat = {
            "gap": draw_gap(rng, gaps),
            "ch": ch,
            "i": i,
            "q": q,
            "index": index,
            "tag": draw_tag(rng),
            "run_len": rng.getrandbits(16),
            "epoch": rng.getrandbits(4),
            "gap_lo": rng.getrandbits(48),
        }
        samples.append(beat)
        histories[ch] = np.vstack([np.array([[i, q]], dtype=np.int64), histories[ch]])[:depth]
        for code, length in enumerate(lengths):
            ci, cq, energy = correlate(histories[ch], length, chips[code])
            expected.append({
                "code": code,
                "ch": ch,
                "ci": ci,
                "cq": cq,
                "energy": energy,
                "index": index,
                "tag": (beat["tag"] - (32 * length - 4) * 4096) % TAG_MOD,
                "run_len": beat["run_len"],
                "epoch": beat["epoch"],
                "gap_lo": beat["gap_lo"],
                "last": int(code == len(lengths) - 1),
            })
    return samples, expected


def chips_hex(chips):
    value = sum(bit << j for j, bit in enumerate(chips))
    return f"{value:0128x}"


def twos(value, bits):
    return value & ((1 << bits) - 1)


def write_case(name, seed, out_path):
    size_name, choices, count, phases, mode, gaps, stall, rate = CASES[name]
    size = SIZES[size_name]
    rng = random.Random(seed)
    n_codes = size["n_codes"]
    lines = [f"{n_codes:x}", f"{phases:x}"]
    all_lengths = []
    for phase in range(phases):
        # Draw a fresh code set for every phase, loaded while the block is in reset
        lengths = draw_lengths(rng, choices, n_codes)
        if phase > 0:
            rng.shuffle(lengths)
        chips = [draw_chips(rng, code, mode) for code in range(n_codes)]
        all_lengths.append(lengths)
        for code in range(n_codes):
            lines.append(f"{lengths[code]:x} {chips_hex(chips[code])}")
        samples, expected = make_phase(rng, size, lengths, chips, count, mode, gaps)
        last_phase = phase == phases - 1
        reset_after = NO_RESET if last_phase else rng.randrange(n_codes, len(expected) - n_codes)
        lines.append(f"{len(samples):x} {reset_after:x}")
        for s in samples:
            lines.append(f"{s['gap']:x} {s['ch']:x} {twos(s['i'], SAMPLE_BITS):x} "
                         f"{twos(s['q'], SAMPLE_BITS):x} {s['index']:x} {s['tag']:x} "
                         f"{s['run_len']:x} {s['epoch']:x} {s['gap_lo']:x}")
        for e in expected:
            lines.append(f"{e['code']:x} {e['ch']:x} {twos(e['ci'], ACC_BITS):x} "
                         f"{twos(e['cq'], ACC_BITS):x} {e['energy']:x} {e['index']:x} "
                         f"{e['tag']:x} {e['run_len']:x} {e['epoch']:x} {e['gap_lo']:x} "
                         f"{e['last']:x}")
    out_path.write_text("\n".join(lines) + "\n")
    reads = [reads_per_sample(size, lengths) for lengths in all_lengths]
    return {"size": size_name, "lengths": all_lengths, "reads": reads, "stall": stall,
            "rate": rate, "samples": count * phases}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    info = write_case(args.case, args.seed, args.out)
    print(f"gen: {args.case} lengths {info['lengths']} T {info['reads']} -> {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
