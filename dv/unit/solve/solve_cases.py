#!/usr/bin/env python3
"""Solver unit test cases and their expected records, from the model."""

import argparse
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from lvmodel import record, solver, solver_study  # noqa: E402
from solver_bench import flags_word, register_writes, verdict, write_expected  # noqa: E402

SPEED = 1500.0
RATE = 192000.0
FRAC = 4096
SCALE = (int(SPEED * 65536) * 2**25 + 192000) // 384000
CHANNELS = 8
T_REF = 0x0123456789ABCDE


class Bank:
    def __init__(self, geom):
        self.geom = geom


def range_diffs(coords, present, target):
    # Q20.12 TDOAs at 1500 m/s, scaled to Q11.20 metres as association does
    dist = np.linalg.norm(coords / FRAC - target, axis=1)
    ref = min(present, key=lambda ch: dist[ch])
    diffs = [0] * CHANNELS
    dts = [0] * CHANNELS
    for ch in present:
        dt = int(round((dist[ch] - dist[ref]) / SPEED * RATE * FRAC))
        dts[ch] = dt & 0xFFFFFFFF
        diffs[ch] = ((dt * SCALE + 2**31) >> 32) & 0xFFFFFFFF
    return ref, diffs, dts


def make_case(name, coords, present, target, rng, expect=None, **extra):
    ref, diffs, dts = range_diffs(coords, present, target)
    mask = sum(1 << ch for ch in present)
    job = {"code": int(rng.integers(0, 8)), "bank": int(rng.integers(0, 2)), "ref_ch": ref,
           "mask": mask, "count": len(present), "t_ref": T_REF + int(rng.integers(0, 1 << 40)),
           "dt": dts, "range_diff": diffs, "gap": False, "aborted": False, "duplicate": False,
           "few": len(present) < 5, "overflow": False,
           "close_cycle": int(rng.integers(0, 1 << 32)), "ready_delay": 0}
    job.update(extra)
    geom = [[int(v) & 0xFFFFFFFF for v in coords[ch]] for ch in range(CHANNELS)]
    return {"name": name, "job": job, "geom": geom, "target": target, "expect": expect}


def random_field(rng, spread, width=1000.0):
    origin = rng.uniform(-500, 500, 2)
    base = rng.uniform(-40, -5)
    xy = origin + rng.uniform(0, width, (CHANNELS, 2))
    z = base - rng.uniform(0, spread, CHANNELS)
    coords = np.round(np.column_stack([xy, z]) * FRAC).astype(np.int64)
    return coords, origin, base


def random_target(rng, origin, base, spread, width=1000.0):
    return np.array([*(origin + rng.uniform(0.1 * width, 0.9 * width, 2)),
                     rng.uniform(base - spread - 5, base + 5)])


def former_failures(asm, rng):
    # Replay the accuracy runs that gave wrong or flagged five-arrival fixes
    out = []
    for seed, spread, counts, picks in ((22, 2.0, (5, 6, 7), (224, 580, 633, 885, 913)),
                                        (23, 20.0, (5, 6, 7, 8), (317, 393, 640, 821, 987))):
        replay = np.random.default_rng(seed)
        for k in range(max(picks) + 1):
            count = counts[int(replay.integers(0, len(counts)))]
            job, target = asm.make_job(replay, spread, count)
            if k not in picks:
                continue
            base = np.array(job["ref"])
            coords = np.zeros((CHANNELS, 3), dtype=np.int64)
            present = []
            for slot in range(CHANNELS):
                if slot == 0 or any(job["rel"][slot]):
                    present.append(slot)
                    coords[slot] = base + np.array(job["rel"][slot])
                else:
                    coords[slot] = np.round(rng.uniform(-500, 500, 3) * FRAC)
            out.append(make_case(f"former_{seed}_{k}", coords, present, target, rng))
    return out


def singular_surface(rng, spread, offset):
    # A five-arrival target placed offset metres from where step 1 is square and singular
    def det_g(coords, present, target):
        pos = coords / FRAC
        dist = np.linalg.norm(pos - target, axis=1)
        ref = min(present, key=lambda ch: dist[ch])
        others = [ch for ch in present if ch != ref]
        rows = np.column_stack([pos[others] - pos[ref], dist[others] - dist[ref]])
        return np.linalg.det(rows), ref

    while True:
        coords, origin, base = random_field(rng, spread)
        present = sorted(int(ch) for ch in rng.choice(CHANNELS, 5, replace=False))
        for _ in range(20):
            low = random_target(rng, origin, base, spread)
            high = low + rng.normal(0, 30, 3)
            f_low, r_low = det_g(coords, present, low)
            f_high, r_high = det_g(coords, present, high)
            if r_low != r_high or np.sign(f_low) == np.sign(f_high):
                continue
            for _ in range(60):
                mid = (low + high) / 2
                f_mid, r_mid = det_g(coords, present, mid)
                if r_mid != r_low:
                    break
                if np.sign(f_mid) == np.sign(f_low):
                    low = mid
                else:
                    high = mid
            else:
                step = (high - low) / np.linalg.norm(high - low)
                return coords, present, low + step * offset * rng.choice([-1.0, 1.0])


def tilted_field(rng, spread, tilt, heading, width=600.0):
    # A random field turned about its centroid, and a target inside it
    coords, origin, base = random_field(rng, spread, width)
    target = random_target(rng, origin, base, spread, width)
    positions = coords / FRAC
    centre = positions.mean(axis=0)
    azimuth = rng.uniform(0.0, 2 * math.pi)
    turn = solver_study.rotation([0.0, 0.0, 1.0], math.radians(heading)) @ solver_study.rotation(
        [math.cos(azimuth), math.sin(azimuth), 0.0], math.radians(tilt))
    coords = np.round((centre + (positions - centre) @ turn.T) * FRAC).astype(np.int64)
    return coords, centre + (target - centre) @ turn.T


# Five-arrival targets whose fix lay metres off with no status bit: an untilted 2 m field and a
# tilted field inside the solved geometry
SILENT_TARGETS = {
    "near_singular_silent": (
        [[11016, 3513288, -140255], [2566519, 1095842, -134548], [2441012, 1138720, -134417],
         [-1004075, 1212035, -139347], [-364952, 356677, -140019], [370696, 814951, -136920],
         [1311167, 3372412, -134562], [1138050, 1733464, -135003]],
        [0, 3, 4, 5, 7], [186.67003196574362, 392.87263587363634, -34.73889679053026]),
    "near_singular_tilted_silent": (
        [[-1706522, 149715, -1080660], [-1624622, -260422, -762715], [-809083, -824970, 170140],
         [-1169121, -258901, -431748], [-159776, -156500, 151057], [-1145247, 263564, -783306],
         [-480037, -314323, 55038], [-341657, -751976, 429091]],
        [0, 2, 3, 6, 7], [-266.8793364121195, -24.349186624394026, -118.51668796532695]),
}

# A band field whose binary32 step 1 lies nearer the mirror root of the range start, from the review
# of the range-start test
BAND_MIRROR_ROOT = (
    [[0, 0, 0], [-1137042, -965260, 982019], [-522837, -274600, 692689], [-1217923, -1840034, -177054],
     [-1043213, -504305, 1485112], [-1216244, -2550547, -1241273], [0, 0, 0], [0, 0, 0]],
    [0, 1, 2, 3, 4, 5], [-12.99221219, -257.08864995, -393.11699083])

# An exactly coplanar turned set that gave a VALID fix 91 m off with no status bit
COPLANAR_SILENT = (
    [[1171590, -623504, -958833], [731314, -428656, -684431], [24148, -95344, 606364],
     [-950729, 348593, 1735975], [-1694556, 599296, -1078932], [-1997378, 770724, 672581],
     [-2011229, 740275, -846786], [-1723805, 650677, 544899]],
    [0, 1, 2, 3, 4, 5, 6], [1.6447440837756346, -71.97744520821573, 107.49191765877073])


def degenerate_cases(seed):
    rng = np.random.default_rng([seed, 2])
    cases = []

    # Exactly coplanar sets at several tilts and headings
    for tilt, heading, arrivals in ((10, 30, 8), (35, 200, 6), (60, 110, 5), (80, 300, 7), (90, 45, 8)):
        coords, centre, normal, across, along = solver_study.plane_field(rng, tilt, heading)
        present = sorted(int(ch) for ch in rng.choice(CHANNELS, arrivals, replace=False))
        target = centre - 25.0 * normal + rng.uniform(-150.0, 150.0) * across + rng.uniform(-150.0, 150.0) * along
        cases.append(make_case(f"coplanar_tilt_{tilt}", coords, present, target, rng, expect="singular"))

    geom, present, target = COPLANAR_SILENT
    cases.append(make_case("coplanar_silent", np.array(geom, dtype=np.int64), present, np.array(target), rng,
                           expect="singular"))

    # Exactly collinear set along a turned line
    coords = solver_study.line_field(rng, [37, -21, 13])
    target = coords.mean(axis=0) / FRAC + np.array([40.0, 90.0, -15.0])
    cases.append(make_case("collinear_rotated", coords, list(range(CHANNELS)), target, rng, expect="singular"))

    # Tilted fields inside the solved geometry
    for name, spread, tilt, heading, arrivals in (("inscope_tilted", 40.0, 30.0, 130.0, 8),
                                                   ("inscope_tilted_steep", 60.0, 65.0, 250.0, 6)):
        coords, target = tilted_field(rng, spread, tilt, heading)
        present = sorted(int(ch) for ch in rng.choice(CHANNELS, arrivals, replace=False))
        shape = solver_study.geometry(coords, present)
        assert shape["kind"] == "solved", (name, shape)
        cases.append(make_case(name, coords, present, target, rng, expect="clean"))

    # Band field near the range-start threshold
    geom, present, target = BAND_MIRROR_ROOT
    cases.append(make_case("band_mirror_root", np.array(geom, dtype=np.int64), present, np.array(target), rng,
                           expect="no_silent_miss"))

    # Near-singular targets that had no status bit
    for name, (geom, present, target) in SILENT_TARGETS.items():
        coords = np.array(geom, dtype=np.int64)
        cases.append(make_case(name, coords, present, np.array(target), rng, expect="no_silent_miss"))
    return cases


def build_cases(seed, count):
    asm = solver.assembler()
    rng = np.random.default_rng(seed)
    cases = former_failures(asm, rng)

    # Targets near the five-arrival singular surface
    for k in range(12):
        spread = (2.0, 10.0, 50.0, 200.0)[k % 4]
        offset = 10.0 ** rng.uniform(-3, 0)
        coords, present, target = singular_surface(rng, spread, offset)
        cases.append(make_case(f"near_singular_{k}", coords, present, target, rng))

    # Degenerate fields
    coords, origin, base = random_field(rng, 0.0)
    cases.append(make_case("flat_coplanar", coords, list(range(CHANNELS)),
                           random_target(rng, origin, base, 0.0), rng))
    coords, origin, base = random_field(rng, 0.0)
    tilt = np.round(coords[:, 0] * 0.05 + coords[:, 1] * 0.02).astype(np.int64)
    coords[:, 2] += tilt
    cases.append(make_case("tilted_coplanar", coords, [0, 1, 2, 4, 6, 7],
                           random_target(rng, origin, base, 40.0), rng))
    line = np.outer(np.linspace(0, 1, CHANNELS), [800.0, 300.0, -20.0]) + [-300.0, 100.0, -10.0]
    coords = np.round(line * FRAC).astype(np.int64)
    cases.append(make_case("collinear", coords, list(range(CHANNELS)),
                           np.array([100.0, 500.0, -15.0]), rng))

    # Ring with alternating heights and the target at its centre, so every d is 0
    angles = np.arange(CHANNELS) * 2 * np.pi / CHANNELS
    ring = np.column_stack([500 * np.cos(angles), 500 * np.sin(angles),
                            -20 + np.where(np.arange(CHANNELS) % 2, 1.0, -1.0)])
    coords = np.round(ring * FRAC).astype(np.int64)
    cases.append(make_case("ring_centre", coords, list(range(CHANNELS)),
                           np.array([0.0, 0.0, -20.0]), rng))

    # Target on an interior hydrophone, five arrivals
    coords, origin, base = random_field(rng, 20.0)
    coords[3] = np.round(np.array([*(origin + 500.0), base - 10.0]) * FRAC)
    cases.append(make_case("target_on_hydrophone", coords, [0, 2, 3, 5, 6],
                           coords[3] / FRAC, rng))

    # Status paths that do not solve, or solve with flags copied from the job
    coords, origin, base = random_field(rng, 20.0)
    target = random_target(rng, origin, base, 20.0)
    cases.append(make_case("aborted", coords, list(range(CHANNELS)), target, rng, aborted=True))
    cases.append(make_case("few", coords, [0, 3, 5, 6], target, rng))
    cases.append(make_case("gap_duplicate_late", coords, [1, 2, 3, 5, 6, 7], target, rng,
                           gap=True, duplicate=True, overflow=True, ready_delay=5))

    # Random targets, five to eight arrivals, the rest to make up the count
    k = 0
    while len(cases) < count:
        spread = (2.0, 10.0, 50.0, 200.0, 20.0)[k % 5]
        arrivals = 5 if k % 2 == 0 else int(rng.integers(6, 9))
        coords, origin, base = random_field(rng, spread)
        present = sorted(int(ch) for ch in rng.choice(CHANNELS, arrivals, replace=False))
        target = random_target(rng, origin, base, spread)
        delay = int(rng.integers(1, 4)) if k % 7 == 3 else 0
        cases.append(make_case(f"random_{k}", coords, present, target, rng, ready_delay=delay))
        k += 1
    return cases + degenerate_cases(seed)


def specification_check(case, entry):
    # Judge the model's record against the degeneracy and status rules of the solver
    names = record.status_names(entry["status"])
    solver_bits = [name for name in names if name in ("SINGULAR", "AMBIGUOUS", "NEG_RADICAND", "DIVERGED",
                                                      "NONFINITE")]
    fix = np.array([solver.bits_to_float(entry[key]) for key in ("x", "y", "z")])
    to_target = float(np.linalg.norm(fix - case["target"]))
    job = case["job"]
    positions = np.array([[solver.wrap32(v) for v in row] for row in case["geom"]], dtype=float) / FRAC
    diffs = np.array([solver.wrap32(v) for v in job["range_diff"]], dtype=float) / 2.0**20
    reference = solver.reference_solve(positions, job["mask"], job["ref_ch"], diffs)
    to_float64 = math.inf if reference["fix"] is None else float(np.linalg.norm(fix - reference["fix"]))
    status = " ".join(names) or "none"
    if case["expect"] == "singular":
        ok = "SINGULAR" in names
        text = f"status {status}, SINGULAR expected"
        if not ok:
            text = f"status {status}, {to_target * 1000:.3f} mm from the target, SINGULAR expected"
    elif case["expect"] == "clean":
        ok = not solver_bits and to_target <= 0.005 and to_float64 <= 0.005
        text = (f"status {status}, {to_float64 * 1000:.3f} mm from float64, {to_target * 1000:.3f} mm from the "
                f"target, no status bit and 5 mm expected")
    else:
        ok = bool(solver_bits) or (to_target <= 0.005 and to_float64 <= 0.005)
        text = (f"status {status}, {to_float64 * 1000:.3f} mm from float64, {to_target * 1000:.3f} mm from the "
                f"target, a status bit expected beyond 5 mm")
    return ok, text


def write_files(cases, out):
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "stim.txt", "w") as stim, open(out / "expect.txt", "w") as expect, \
            open(out / "rules.txt", "w") as rules:
        for number, case in enumerate(cases):
            job = case["job"]
            bank = Bank(case["geom"])
            other = [[(v + 0x1234567) & 0xFFFFFFFF for v in row] for row in case["geom"]]
            banks = [other, other]
            banks[job["bank"]] = case["geom"]
            stim.write(f"{case['name']} {job['code']:x} {job['bank']:x} {job['ref_ch']:x} "
                       f"{job['mask']:x} {job['count']:x} {flags_word(job):x} "
                       f"{job['close_cycle']:x} {job['t_ref']:x} {job['ready_delay']}\n")
            for ch in range(CHANNELS):
                stim.write(f"{job['range_diff'][ch]:x} {job['dt'][ch]:x}\n")
            for rows in banks:
                for row in rows:
                    stim.write(" ".join(f"{v:x}" for v in row) + "\n")
            entry = solver.build_record(job, bank)
            if case["expect"] is not None:
                ok, text = specification_check(case, entry)
                rules.write(f"{'PASS' if ok else 'FAIL'} {case['name']}: {text}\n")
            writes = register_writes(solver.solve_trace(job, bank))
            write_expected(expect, [entry[key] for key in ("status", "x", "y", "z", "range")], writes)
            if (number + 1) % 10 == 0 or number + 1 == len(cases):
                print(f"solve_cases: {number + 1} of {len(cases)} records from the model", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--verdict", action="store_true",
                        help="only judge the records written before against the specification's rules")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--count", type=int, default=60)
    args = parser.parse_args()
    if args.verdict:
        return verdict(args.out / "rules.txt", "solve_cases", "specification",
                       "the specification's rules")
    cases = build_cases(args.seed, args.count)
    write_files(cases, args.out)
    print(f"solve_cases: wrote {len(cases)} jobs to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
