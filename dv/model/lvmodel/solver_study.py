# Solver studies over random, moved and near-singular fields

import argparse
import math
import multiprocessing
import sys
import time

import numpy as np

from . import solver

LIMIT = 0.005
FRAC = 4096
SPEED = 1500.0
RATE = 192000.0
SCALE = (1500 * 65536 * 2**25 + 192000) // 384000
CHANNELS = 8
FRAMES = ("original", "translated", "rotated", "reference")
CHUNK = 100
SAMPLE = 41

# Geometry limits of the solver program. A degenerate set turned and rounded to Q20.12 counts as exactly
# coplanar from an rms extent of 1 m, where its flatness stays below ROUNDED_FLATNESS.
FLAT, SOLVED_FLATNESS = solver.flatness_limits()
ROUNDED_FLATNESS = 2.0**-24
ROUNDED_EXTENT = 1.0
DEGENERATE = ("coplanar", "collinear", "rounded")

# Fixes and hydrophones of every frame stay inside the coordinate range of the 5 mm target
COORDINATE_RANGE = 2.0**14
TRANSLATION = COORDINATE_RANGE - 2048.0

FRAME_CHECKS = {
    "original": "the accuracy rule (5 mm from float64 unless flagged, inside the solved geometry never SINGULAR "
                "and 5 mm unless AMBIGUOUS, a fix without a status bit within 5 mm of the target) and the "
                "status rules",
    "translated": f"the accuracy and status rules, moved by up to {TRANSLATION:,.0f} m on each axis with the "
                  "nearest hydrophone as reference",
    "rotated": "the accuracy and status rules, turned about a random axis and rounded to Q20.12",
    "reference": "the SINGULAR decision and no NaN only, because the block always takes the earliest arrival as "
                 "reference and the last iteration relies on it",
}


# Batched binary32 engine
#
# Steps one operation list over many jobs at once with NumPy. Add, multiply, divide and square root
# of binary32 arrays round exactly as softfloat does. FMA rounds the exact float64 sum to odd before
# the cast to binary32, which avoids double rounding. Every NaN result is the default NaN, as in
# softfloatpy. The study still steps flagged, failing and sampled jobs through the model to check it.

DEFAULT_NAN = np.uint32(0x7FC00000)
SIGN = np.uint32(0x80000000)


def _f32(bits):
    return bits.view(np.float32)


def _bits(values):
    bits = np.asarray(values, dtype=np.float32).view(np.uint32).copy()
    bits[np.isnan(values)] = DEFAULT_NAN
    return bits


def _fma(a, b, c):
    product = _f32(a).astype(np.float64) * _f32(b).astype(np.float64)
    addend = _f32(c).astype(np.float64)
    total = product + addend

    # Round the float64 sum to odd with its exact error from TwoSum
    back = total - product
    error = (product - (total - back)) + (addend - back)
    finite = np.isfinite(total)
    raw = total.view(np.int64).copy()
    inexact = finite & (error != 0.0) & ((raw & 1) == 0)
    away = (error > 0.0) == (total > 0.0)
    raw[inexact] += np.where(away[inexact], 1, -1)
    return _bits(raw.view(np.float64).astype(np.float32))


def run_batch(document, ext_values, count):
    """Results and predicates of `count` jobs; ext_values(kind, index) returns one int per job."""
    regs = np.zeros((solver.REGISTERS, count), dtype=np.uint32)
    preds = np.zeros((solver.PREDICATES, count), dtype=bool)
    pending = {}
    cache = {}
    with np.errstate(all="ignore"):
        for entry in sorted(document["cycles"], key=lambda item: item["cycle"]):
            cycle = entry["cycle"]
            for when in sorted(t for t in pending if t <= cycle):
                for kind, target, value in pending.pop(when):
                    (regs if kind == "reg" else preds)[target] = value
            main = entry.get("main")
            if main is not None and main["op"] != "NOP":
                name = main["op"]
                a, b, c = regs[main["src_a"]], regs[main["src_b"]], regs[main["src_c"]]
                a_in = a ^ SIGN if main["neg_a"] else a
                if name in ("CVT", "LDX"):
                    key = (main["ext"]["kind"], main["ext"]["index"])
                    if key not in cache:
                        cache[key] = np.array(ext_values(*key), dtype=np.int64)
                    ext = cache[key]
                if name == "FMA":
                    result = _fma(a_in, b, c ^ SIGN if main["neg_c"] else c)
                elif name == "ADD":
                    result = _bits(_f32(a_in) + _f32(b ^ SIGN if main["neg_c"] else b))
                elif name == "MUL":
                    result = _bits(_f32(a_in) * _f32(b))
                elif name == "CVT":
                    signed = (ext & 0xFFFFFFFF).astype(np.uint32).view(np.int32)
                    result = _bits(signed.astype(np.float64).astype(np.float32) * np.float32(2.0 ** -main["scale"]))
                elif name == "LDX":
                    result = (ext & 0xFFFFFFFF).astype(np.uint32)
                elif name == "CMP":
                    kind = main["cmp"]
                    if kind == "LT":
                        flag = _f32(a) < _f32(b)
                    elif kind == "LE":
                        flag = _f32(a) <= _f32(b)
                    elif kind == "EQ":
                        flag = _f32(a) == _f32(b)
                    else:
                        flag = (a & np.uint32(0x7F800000)) == np.uint32(0x7F800000)
                    if main["sticky"]:
                        flag = flag | preds[main["pred"]]
                    pending.setdefault(cycle + solver.MAIN_LATENCY, []).append(("pred", main["pred"], flag))
                    result = None
                elif name == "SEL":
                    result = np.where(preds[main["pred"]], a, b)
                elif name == "ABS":
                    result = a & ~SIGN
                elif name == "NEG":
                    result = a ^ SIGN
                elif name == "CPYS":
                    result = (a & ~SIGN) | (b & SIGN)
                elif name == "MOV":
                    result = a.copy()
                else:
                    raise ValueError(f"unknown main operation {name}")
                if result is not None:
                    pending.setdefault(cycle + solver.MAIN_LATENCY, []).append(("reg", main["dst"], result))
            long = entry.get("long")
            if long is not None and long["op"] != "NOP":
                a = _f32(regs[long["src_a"]])
                if long["op"] == "DIV":
                    result = _bits(a / _f32(regs[long["src_b"]]))
                elif long["op"] == "SQRT":
                    result = _bits(np.sqrt(a))
                else:
                    raise ValueError(f"unknown long operation {long['op']}")
                pending.setdefault(cycle + solver.LONG_LATENCY, []).append(("reg", long["dst"], result))
        for when in sorted(pending):
            for kind, target, value in pending.pop(when):
                (regs if kind == "reg" else preds)[target] = value
    return regs, preds


def solve_batch(items):
    """Binary32 results of many (coords, job) pairs, in the form solver.solve_binary32 gives."""
    document = solver.operation_list()
    sources = [solver.ext_source(job, Bank([[int(v) for v in row] for row in coords]), document)
               for coords, job in items]
    regs, preds = run_batch(document, lambda kind, index: [source(kind, index) for source in sources],
                            len(items))
    out = []
    for k in range(len(items)):
        got = {key: int(regs[register, k]) for key, register in document["result_regs"].items()}
        got["flags"] = [name for key, name in (("singular", "SINGULAR"), ("ambiguous", "AMBIGUOUS"),
                                               ("neg_radicand", "NEG_RADICAND"), ("diverged", "DIVERGED"),
                                               ("nonfinite", "NONFINITE"))
                        if key in document["preds"] and preds[document["preds"][key], k]]
        out.append(got)
    return out


class Bank:
    def __init__(self, geom):
        self.geom = geom


def make_job(coords, present, target, ref=None):
    # Quantize TDOAs to Q20.12 samples and scale them to Q11.20 metres as association does
    dist = np.linalg.norm(coords / FRAC - target, axis=1)
    if ref is None:
        ref = min(present, key=lambda ch: dist[ch])
    diffs = [0] * CHANNELS
    for ch in present:
        dt = int(round((dist[ch] - dist[ref]) / SPEED * RATE * FRAC))
        diffs[ch] = (dt * SCALE + 2**31) >> 32
    return {"ref_ch": int(ref), "mask": sum(1 << ch for ch in present), "count": len(present),
            "range_diff": diffs}


def geometry(coords, present, turned=False):
    """Spread of the hydrophones that take part, from their centred moment matrix in exact integers."""
    points = [[int(v) for v in coords[ch]] for ch in present]
    count = len(points)
    sums = [sum(p[k] for p in points) for k in range(3)]
    moment = [[count * sum(p[i] * p[j] for p in points) - sums[i] * sums[j] for j in range(3)]
              for i in range(3)]
    det = (moment[0][0] * (moment[1][1] * moment[2][2] - moment[1][2] * moment[2][1])
           - moment[0][1] * (moment[1][0] * moment[2][2] - moment[1][2] * moment[2][0])
           + moment[0][2] * (moment[1][0] * moment[2][1] - moment[1][1] * moment[2][0]))
    minors = [moment[i][k] * moment[j][l] - moment[i][l] * moment[j][k]
              for i in range(3) for j in range(i + 1, 3) for k in range(3) for l in range(k + 1, 3)]
    trace = sum(moment[k][k] for k in range(3))
    flatness = max(solver.assembler().flatness_of(moment), 0.0)
    extent = math.sqrt(trace / count**2) / FRAC

    # A turned and rounded degenerate set counts as exactly coplanar only from an rms extent of 1 m
    if not any(minors):
        kind = "collinear"
    elif det == 0:
        kind = "coplanar"
    elif turned and extent >= ROUNDED_EXTENT:
        kind = "rounded"
    elif flatness >= SOLVED_FLATNESS:
        kind = "solved"
    else:
        kind = "band"
    return {"kind": kind, "flatness": flatness, "extent": extent}


def evaluate(coords, job, target, got, check=False):
    """Compare one binary32 result with the float64 solve and the target."""
    bank = Bank([[int(v) for v in row] for row in coords])
    positions, diffs = solver.job_inputs(job, bank)
    reference = solver.reference_solve(positions, job["mask"], job["ref_ch"], diffs)
    fix = np.array([solver.bits_to_float(got[key]) for key in ("x", "y", "z")])
    to_float64 = math.inf if reference.get("fix") is None else float(np.linalg.norm(fix - reference["fix"]))
    far = not to_float64 <= LIMIT or not float(np.linalg.norm(fix - target)) <= LIMIT

    # Step flagged, distant and sampled jobs through the model, which decides when the two differ
    mismatch = False
    checked = bool(check or got["flags"] or far)
    if checked:
        model = solver.solve_binary32(job, bank)
        mismatch = (any(model[key] != got[key] for key in ("x", "y", "z", "range"))
                    or set(model["flags"]) != set(got["flags"]))
        got = model
        fix = np.array([solver.bits_to_float(got[key]) for key in ("x", "y", "z")])
        to_float64 = math.inf if reference.get("fix") is None else float(np.linalg.norm(fix - reference["fix"]))
    # Keep AMBIGUOUS only beside a fix, as the record does
    valid = "SINGULAR" not in got["flags"] and "NONFINITE" not in got["flags"]
    flags = [name for name in got["flags"] if valid or name != "AMBIGUOUS"]
    finite = all(solver.is_finite(got[key]) for key in ("x", "y", "z", "range"))
    float64_truth = math.inf if reference.get("fix") is None else float(np.linalg.norm(reference["fix"] - target))
    float64_flags = [name for key, name in (("singular", "SINGULAR"), ("ambiguous", "AMBIGUOUS"),
                                            ("neg_radicand", "NEG_RADICAND"), ("diverged", "DIVERGED"))
                     if reference.get(key)]
    present = [ch for ch in range(CHANNELS) if (job["mask"] >> ch) & 1]
    reach = max(float(np.max(np.abs(coords[present]))) / FRAC, float(np.max(np.abs(target))))
    return {"flags": flags, "singular": "SINGULAR" in flags, "valid": valid, "finite": finite, "reach": reach,
            "to_float64": to_float64, "to_truth": float(np.linalg.norm(fix - target)),
            "float64_truth": float64_truth, "float64_flags": float64_flags, "ref_ch": job["ref_ch"],
            "checked": checked, "mismatch": mismatch}


def solve(coords, job, target):
    # One job through the model alone
    bank = Bank([[int(v) for v in row] for row in coords])
    return evaluate(coords, job, target, solver.solve_binary32(job, bank))


def rotation(axis, angle):
    axis = np.asarray(axis, dtype=float) / np.linalg.norm(axis)
    cross = np.array([[0.0, -axis[2], axis[1]], [axis[2], 0.0, -axis[0]], [-axis[1], axis[0], 0.0]])
    return np.eye(3) + math.sin(angle) * cross + (1.0 - math.cos(angle)) * cross @ cross


def random_axis(rng):
    axis = rng.normal(size=3)
    return axis / np.linalg.norm(axis)


def original_field(asm, seed, number, five):
    # Same draws as the assembler's accuracy check, so the fields are the same
    rng = np.random.default_rng([seed, number])
    spread = float(np.exp(rng.uniform(np.log(2.0), np.log(200.0))))
    width = float(rng.uniform(100.0, 1000.0))
    arrivals = 5 if number < five else int(rng.integers(6, 9))
    packed, target = asm.make_job(rng, spread, arrivals, width)

    # Unpack its slots as channels with the reference on channel 0
    base = np.array(packed["ref"], dtype=np.int64)
    coords = np.tile(base, (CHANNELS, 1))
    present = [0]
    for slot in range(1, CHANNELS):
        if any(packed["rel"][slot]):
            present.append(slot)
            coords[slot] = base + np.array(packed["rel"][slot], dtype=np.int64)
    job = {"ref_ch": 0, "mask": sum(1 << ch for ch in present), "count": packed["count"],
           "range_diff": [int(v) for v in packed["d"]]}
    return {"coords": coords, "present": present, "target": target, "job": job, "spread": spread,
            "width": width, "arrivals": arrivals}


def moved_frame(field, frame, rng):
    coords, present, target = field["coords"], field["present"], field["target"]
    positions = coords / FRAC
    if frame == "reference":
        ref = field["job"]["ref_ch"]
        other = int(rng.choice([ch for ch in present if ch != ref]))
        return coords, make_job(coords, present, target, other), target
    if frame == "translated":
        shift = rng.uniform(-TRANSLATION, TRANSLATION, 3)
        moved = positions + shift
        target = target + shift
    else:
        turn = rotation(random_axis(rng), rng.uniform(0.0, 2 * math.pi))
        centre = positions[present].mean(axis=0)
        moved = centre + (positions - centre) @ turn.T
        target = centre + (target - centre) @ turn.T
    coords = np.round(moved * FRAC).astype(np.int64)
    return coords, make_job(coords, present, target), target


def study_fields(asm, seed, numbers, five):
    # Build every frame of every field, solve them as one batch, then judge each one
    plans = []
    for number in numbers:
        field = original_field(asm, seed, number, five)
        rng = np.random.default_rng([seed, number, 1])
        frames = {}
        for frame in FRAMES:
            if frame == "original":
                frames[frame] = (field["coords"], field["job"], field["target"])
            else:
                frames[frame] = moved_frame(field, frame, rng)
        plans.append((number, field, frames))
    results = solve_batch([(coords, job) for _, _, frames in plans for coords, job, _ in frames.values()])
    out = []
    index = 0
    for number, field, frames in plans:
        item = {"number": number, "arrivals": field["arrivals"], "spread": field["spread"],
                "width": field["width"], "frames": {}}
        for position, (frame, (coords, job, target)) in enumerate(frames.items()):
            sampled = (number * len(FRAMES) + position) % SAMPLE == 0
            result = evaluate(coords, job, target, results[index], check=sampled)
            result.update(geometry(coords, field["present"]))
            item["frames"][frame] = result
            index += 1
        kinds = {result["kind"] for result in item["frames"].values()}
        item["kind"] = kinds.pop() if len(kinds) == 1 else "band"
        out.append(item)
    return out


def plane_field(rng, tilt, heading, width=700.0, scale=1000):
    # Eight Q20.12 points exactly on an integer plane n . (p - c) = 0 of the given tilt and heading
    tilt, heading = math.radians(tilt), math.radians(heading)
    unit = np.array([math.sin(tilt) * math.cos(heading), math.sin(tilt) * math.sin(heading), math.cos(tilt)])
    normal = [int(round(v * scale)) for v in unit]
    solved = int(np.argmax(np.abs(normal)))
    first, second = [axis for axis in range(3) if axis != solved]
    modulus = abs(normal[solved])
    while math.gcd(normal[first], modulus) != 1:
        normal[first] += 1
    inverse = pow(normal[first], -1, modulus)

    # Spread the points in the plane, then move one free coordinate by under one modulus of LSBs
    across = np.cross(unit, [1.0, 0.0, 0.0] if abs(unit[0]) < 0.9 else [0.0, 1.0, 0.0])
    across /= np.linalg.norm(across)
    along = np.cross(unit, across)
    centre = np.round(np.array([*rng.uniform(-300.0, 300.0, 2), -30.0]) * FRAC).astype(np.int64)
    spread = rng.uniform(-0.5 * width, 0.5 * width, (CHANNELS, 2))
    coords = np.zeros((CHANNELS, 3), dtype=np.int64)
    for ch in range(CHANNELS):
        local = [int(v) for v in np.round((spread[ch, 0] * across + spread[ch, 1] * along) * FRAC)]
        rest = -normal[second] * local[second] - normal[first] * local[first]
        local[first] += (rest % modulus) * inverse % modulus
        rest = -normal[second] * local[second] - normal[first] * local[first]
        assert rest % normal[solved] == 0
        local[solved] = rest // normal[solved]
        coords[ch] = centre + np.array(local, dtype=np.int64)
    return coords, centre / FRAC, unit, across, along


def line_field(rng, step, width=700.0, count=CHANNELS):
    # Q20.12 points exactly on one line with an integer step
    start = np.round(np.array([*rng.uniform(-300.0, 300.0, 2), -30.0]) * FRAC).astype(np.int64)
    reach = int(width * FRAC / np.linalg.norm(step))
    picks = sorted(int(t) for t in rng.choice(reach, count, replace=False))
    return np.array([start + t * np.array(step, dtype=np.int64) for t in picks])


def degenerate_set(seed, number):
    # An exactly coplanar or collinear set at a random tilt, and a target off it
    rng = np.random.default_rng([seed, 11, number])
    width = float(rng.uniform(100.0, 1000.0))
    present = sorted(int(ch) for ch in rng.choice(CHANNELS, int(rng.integers(5, 9)), replace=False))
    if number % 3 == 2:
        step = [0, 0, 0]
        while not any(step):
            step = [int(v) for v in rng.integers(-60, 61, 3)]
        coords = line_field(rng, step, width)
        target = coords[present].mean(axis=0) / FRAC + rng.uniform(-0.3 * width, 0.3 * width, 3)
        return coords, present, target, "collinear"
    coords, centre, normal, across, along = plane_field(rng, rng.uniform(0.0, 90.0), rng.uniform(0.0, 360.0),
                                                       width)
    target = (centre + rng.uniform(-50.0, 50.0) * normal + rng.uniform(-0.3 * width, 0.3 * width) * across
              + rng.uniform(-0.3 * width, 0.3 * width) * along)
    return coords, present, target, "coplanar"


def exact_frame(coords, present, target, frame, rng):
    # Move a set without rounding: integer shifts, signed axis permutations and another reference
    if frame == "original":
        return coords, make_job(coords, present, target), target
    if frame == "reference":
        nearest = make_job(coords, present, target)["ref_ch"]
        other = int(rng.choice([ch for ch in present if ch != nearest]))
        return coords, make_job(coords, present, target, other), target
    if frame == "translated":
        shift = rng.integers(-int(TRANSLATION) * FRAC, int(TRANSLATION) * FRAC, 3)
        moved, target = coords + shift, target + shift / FRAC
    elif frame == "rounded":
        turn = rotation(random_axis(rng), rng.uniform(0.0, 2 * math.pi))
        centre = coords[present].mean(axis=0) / FRAC
        target = centre + (target - centre) @ turn.T
        moved = np.round((centre + (coords / FRAC - centre) @ turn.T) * FRAC).astype(np.int64)
    else:
        turn = np.zeros((3, 3), dtype=np.int64)
        turn[np.arange(3), rng.permutation(3)] = rng.choice([-1, 1], 3)
        if round(np.linalg.det(turn)) < 0:
            turn[0] = -turn[0]
        moved, target = coords @ turn.T, target @ turn.T
    return moved, make_job(moved, present, target), target


def study_degenerate(seed, numbers):
    plans = []
    for number in numbers:
        coords, present, target, kind = degenerate_set(seed, number)
        rng = np.random.default_rng([seed, 11, number, 1])
        plans.append((number, kind, present, {frame: exact_frame(coords, present, target, frame, rng)
                                              for frame in FRAMES + ("rounded",)}))
    results = solve_batch([(coords, job) for *_, frames in plans for coords, job, _ in frames.values()])
    out = []
    index = 0
    for number, kind, present, frames in plans:
        item = {"number": number, "kind": kind, "arrivals": len(present), "frames": {}}
        for frame, (coords, job, target) in frames.items():
            result = evaluate(coords, job, target, results[index])
            result.update(geometry(coords, present, turned=frame == "rounded"))
            item["frames"][frame] = result
            index += 1
        out.append(item)
    return out


def singular_function(positions, present, target):
    # Determinant of the five-arrival step-1 rows, zero where the fourth pivot vanishes
    dist = np.linalg.norm(positions - target, axis=1)
    ref = min(present, key=lambda ch: dist[ch])
    others = [ch for ch in present if ch != ref]
    rows = np.column_stack([positions[others] - positions[ref], dist[others] - dist[ref]])
    return float(np.linalg.det(rows)), ref


def near_singular_target(seed, number):
    rng = np.random.default_rng([seed, 7, number])
    while True:
        item = near_singular_attempt(rng)
        if item is not None:
            return item


def near_singular_attempt(rng, chords=30):
    spread = float(np.exp(rng.uniform(np.log(2.0), np.log(200.0))))
    width = float(rng.uniform(100.0, 1000.0))
    base = rng.uniform(-40.0, -5.0)
    local = np.column_stack([rng.uniform(0.0, width, (CHANNELS, 2)), base - rng.uniform(0.0, spread, CHANNELS)])
    present = sorted(int(ch) for ch in rng.choice(CHANNELS, 5, replace=False))

    # Tilt about a horizontal axis, then turn about the vertical
    tilt = float(rng.uniform(0.0, 0.5 * math.pi))
    heading = float(rng.uniform(0.0, 2 * math.pi))
    azimuth = rng.uniform(0.0, 2 * math.pi)
    turn = rotation([0.0, 0.0, 1.0], heading) @ rotation([math.cos(azimuth), math.sin(azimuth), 0.0], tilt)
    centre = local[present].mean(axis=0)
    origin = np.array([*rng.uniform(-500.0, 500.0, 2), 0.0])

    def place(points):
        return centre + (points - centre) @ turn.T + origin

    coords = np.round(place(local) * FRAC).astype(np.int64)
    positions = coords / FRAC
    low_box = np.array([0.1 * width, 0.1 * width, base - spread - 5.0])
    high_box = np.array([0.9 * width, 0.9 * width, base + 5.0])

    # Find a sign change of the determinant along a random chord, then bisect it
    for _ in range(chords):
        start = rng.uniform(low_box, high_box)
        direction = random_axis(rng)
        steps = np.linspace(-0.4 * width, 0.4 * width, 41)
        points = [start + s * direction for s in steps]
        points = [p for p in points if np.all(p >= low_box) and np.all(p <= high_box)]
        values = [singular_function(positions, present, place(p)) for p in points]
        pairs = [k for k in range(len(values) - 1)
                 if values[k][1] == values[k + 1][1] and values[k][0] * values[k + 1][0] < 0.0]
        if not pairs:
            continue
        k = pairs[int(rng.integers(0, len(pairs)))]
        low, high = place(points[k]), place(points[k + 1])
        f_low, ref = values[k]
        for _ in range(100):
            middle = 0.5 * (low + high)
            f_middle, r_middle = singular_function(positions, present, middle)
            if r_middle != ref:
                break
            if (f_middle < 0.0) == (f_low < 0.0):
                low = middle
            else:
                high = middle
        else:
            surface = 0.5 * (low + high)
            step = 1e-3
            gradient = np.array([
                singular_function(positions, present, surface + step * e)[0]
                - singular_function(positions, present, surface - step * e)[0] for e in np.eye(3)]) / (2 * step)
            normal = gradient / np.linalg.norm(gradient)
            offset = float(10.0 ** rng.uniform(-6.0, 0.0)) * float(rng.choice([-1.0, 1.0]))
            target = surface + offset * normal
            if singular_function(positions, present, target)[1] != ref:
                continue
            return {"coords": coords, "present": present, "target": target, "offset": offset,
                    "tilt": math.degrees(tilt), "heading": math.degrees(heading), "spread": spread,
                    "width": width}
    return None


def study_near(seed, numbers):
    items = [near_singular_target(seed, number) for number in numbers]
    jobs = [make_job(item["coords"], item["present"], item["target"]) for item in items]
    results = solve_batch([(item["coords"], job) for item, job in zip(items, jobs)])
    out = []
    for number, item, job, got in zip(numbers, items, jobs, results):
        result = evaluate(item["coords"], job, item["target"], got, check=number % SAMPLE == 0)
        result.update(geometry(item["coords"], item["present"]))
        result.update(number=number, offset=item["offset"], tilt=item["tilt"], heading=item["heading"],
                      spread=item["spread"], width=item["width"])
        out.append(result)
    return out


def _field_chunk(args):
    seed, numbers, five = args
    return study_fields(solver.assembler(), seed, numbers, five)


def _near_chunk(args):
    seed, numbers = args
    return study_near(seed, numbers)


def _degenerate_chunk(args):
    seed, numbers = args
    return study_degenerate(seed, numbers)


def symmetric_field(asm):
    packed, target = asm.symmetric_job()
    base = np.array(packed["ref"], dtype=np.int64)
    coords = np.array([base + np.array(rel, dtype=np.int64) for rel in packed["rel"]])
    job = {"ref_ch": 0, "mask": 0xFF, "count": 8, "range_diff": [int(v) for v in packed["d"]]}
    return solve(coords, job, target)


def millimetres(value, missing="no float64 fix"):
    return f"{value * 1000:.3f} mm" if math.isfinite(value) else missing


def describe(result):
    flags = " ".join(result["flags"]) or "no status bit"
    against = f"{millimetres(result['to_float64'])} from float64" if math.isfinite(result["to_float64"]) \
        else "no float64 fix"
    return (f"{flags}, {against}, "
            f"{millimetres(result['to_truth'], 'no finite fix')} from the target "
            f"(float64 {millimetres(result['float64_truth'], 'none')}), "
            f"flatness 2**{math.log2(result['flatness']) if result['flatness'] > 0 else -math.inf:.1f}")


def unflagged_miss(result):
    # A float64 solve without a fix gives no distance, and the target decides alone
    return not result["flags"] and math.isfinite(result["to_float64"]) and not result["to_float64"] <= LIMIT


def wrong_valid(result):
    return result["valid"] and not result["flags"] and not result["to_truth"] <= LIMIT


def accuracy_problems(result):
    # The solver specification's accuracy rule, judged in the frame's own geometry
    out = []
    inside = result["kind"] == "solved"
    if unflagged_miss(result):
        out.append("beyond 5 mm from float64 with no status bit")
    if inside and result["singular"]:
        out.append("SINGULAR inside the solved geometry")
    elif inside and not result["to_float64"] <= LIMIT and "AMBIGUOUS" not in result["flags"]:
        out.append("beyond 5 mm from float64 inside the solved geometry without AMBIGUOUS")
    if wrong_valid(result):
        out.append("VALID with no status bit beyond 5 mm from the target")
    return out


def status_problems(result):
    # NONFINITE follows the reported values wherever the geometry test lets the solve through
    if result["singular"]:
        return []
    if ("NONFINITE" in result["flags"]) == (not result["finite"]):
        return []
    return ["NONFINITE does not match the reported values"]


def nan_problems(result):
    if result["singular"] or (result["finite"] and "NONFINITE" not in result["flags"]):
        return []
    return ["a NaN or infinity in a fix that is not SINGULAR"]


def frame_problems(frame, result):
    if frame == "reference":
        problems = nan_problems(result)
        if result["kind"] == "solved" and result["singular"]:
            problems.append("SINGULAR inside the solved geometry")
        return problems
    return accuracy_problems(result) + status_problems(result)


def run_fields(seed, fixes, five, jobs):
    asm = solver.assembler()
    chunks = [(seed, list(range(k, min(k + CHUNK, fixes))), five) for k in range(0, fixes, CHUNK)]
    fields = []
    started = time.time()
    with multiprocessing.Pool(max(1, jobs)) as pool:
        for part in pool.imap(_field_chunk, chunks):
            fields.extend(part)
            for item in part:
                for frame, result in item["frames"].items():
                    problems = frame_problems(frame, result)
                    distant = math.isfinite(result["to_float64"]) and result["to_float64"] > LIMIT
                    if problems or (distant and frame != "reference") or not result["finite"]:
                        state = "FAIL" if problems else "flagged"
                        print(f"study: {state} field {item['number']} {frame}, {item['arrivals']} arrivals, "
                              f"{item['width']:.0f} m, {item['spread']:.1f} m spread, {result['kind']}: "
                              f"{', '.join(problems + [describe(result)])}", flush=True)
            print(f"study: {len(fields)} of {fixes} random fields in {len(FRAMES)} frames, "
                  f"{time.time() - started:.0f} s", flush=True)
    symmetric = symmetric_field(asm)
    return fields, symmetric


def run_near(seed, count, jobs):
    chunks = [(seed, list(range(k, min(k + CHUNK // 4, count)))) for k in range(0, count, CHUNK // 4)]
    results = []
    started = time.time()
    with multiprocessing.Pool(max(1, jobs)) as pool:
        for part in pool.imap(_near_chunk, chunks):
            results.extend(part)
            for item in part:
                problems = accuracy_problems(item) + status_problems(item)
                distant = math.isfinite(item["to_float64"]) and item["to_float64"] > LIMIT
                if problems or distant:
                    state = "FAIL" if problems else "flagged"
                    print(f"study: {state} near-singular target {item['number']}, {item['offset']:+.2e} m off, "
                          f"tilt {item['tilt']:.1f} deg, {item['width']:.0f} m, {item['spread']:.1f} m spread, "
                          f"{item['kind']}: {', '.join(problems + [describe(item)])}", flush=True)
            print(f"study: {len(results)} of {count} near-singular targets, {time.time() - started:.0f} s",
                  flush=True)
    return results


def degenerate_problems(result):
    problems = []
    if result["kind"] not in DEGENERATE:
        problems.append(f"taken as {result['kind']}")
    if not result["singular"]:
        problems.append("not SINGULAR")
    if result["kind"] == "rounded" and not result["flatness"] < ROUNDED_FLATNESS:
        problems.append("rounded flatness not below 2**-24")
    return problems


def run_degenerate(seed, count, jobs):
    chunks = [(seed, list(range(k, min(k + CHUNK, count)))) for k in range(0, count, CHUNK)]
    results = []
    with multiprocessing.Pool(max(1, jobs)) as pool:
        for part in pool.imap(_degenerate_chunk, chunks):
            results.extend(part)
            for item in part:
                for frame, result in item["frames"].items():
                    problems = degenerate_problems(result)
                    if problems:
                        print(f"study: FAIL {item['kind']} set {item['number']} {frame}, {item['arrivals']} "
                              f"arrivals: {', '.join(problems)}; {describe(result)}", flush=True)
            print(f"study: {len(results)} of {count} degenerate sets", flush=True)
    return results


def accuracy_counts(title, group):
    # Print the accuracy table's columns for one group of fixes and return its failures
    inside = [result for result in group if result["kind"] == "solved"]
    failed = sum(1 for result in group if accuracy_problems(result) or status_problems(result))
    near = sum(1 for result in group if result["to_float64"] <= LIMIT)
    near_inside = sum(1 for result in inside if result["to_float64"] <= LIMIT)
    bits = {name: sum(1 for result in group if name in result["flags"]) for name in STATUS_NAMES}
    worst = max((result["to_float64"] for result in group if not result["flags"]
                 and math.isfinite(result["to_float64"])), default=0.0)
    worst_truth = max((result["to_truth"] for result in group if not result["flags"]), default=0.0)
    print(f"study: {title}: {near} of {len(group)} within 5 mm of float64, {near_inside} of {len(inside)} inside "
          f"the solved geometry; " + ", ".join(f"{name} {count}" for name, count in bits.items())
          + f"; worst without a status bit {worst * 1000:.3f} mm from float64, {worst_truth * 1000:.3f} mm from "
          f"the target; {failed} failed")
    return failed


STATUS_NAMES = ("SINGULAR", "AMBIGUOUS", "NEG_RADICAND", "DIVERGED", "NONFINITE")


def summarize(fields, symmetric, near, degenerate):
    failures = 0

    # Batched engine against the model
    every = ([result for item in fields + degenerate for result in item["frames"].values()] + list(near))
    checked = sum(1 for result in every if result["checked"])
    mismatched = sum(1 for result in every if result["mismatch"])
    print(f"study: {checked} of {len(every)} fixes also stepped through the model, {mismatched} differ from the "
          f"batched engine")
    failures += mismatched

    # Coordinate range of the 5 mm target
    reach = max(result["reach"] for result in every)
    outside = sum(1 for result in every if not result["reach"] < COORDINATE_RANGE)
    print(f"study: largest hydrophone or target coordinate {reach:.1f} m, {outside} fixes outside {COORDINATE_RANGE:,.0f} m")
    failures += outside

    # Accuracy of the original fields, the accuracy check's own fields
    five = sum(1 for item in fields if item["arrivals"] == 5)
    kinds = {kind: sum(1 for item in fields if item["frames"]["original"]["kind"] == kind)
             for kind in ("solved", "band") + DEGENERATE}
    print(f"study: random fields {len(fields)}, {five} with exactly five arrivals, {kinds['solved']} inside the "
          f"solved geometry, {kinds['band']} in the band, {sum(kinds[kind] for kind in DEGENERATE)} degenerate")
    for frame in ("original", "translated", "rotated"):
        failures += accuracy_counts(f"{frame} frame", [item["frames"][frame] for item in fields])
    symmetric_ok = not symmetric["flags"] and symmetric["to_truth"] <= LIMIT
    print(f"study: symmetric field {millimetres(symmetric['to_truth'])} from the target, "
          f"flags {' '.join(symmetric['flags']) or 'none'}" + ("" if symmetric_ok else ", FAIL"))
    failures += 0 if symmetric_ok else 1

    # Another channel as the reference, judged on its SINGULAR decision and NaN alone
    group = [item["frames"]["reference"] for item in fields]
    nan = sum(1 for result in group if nan_problems(result))
    singular = sum(1 for result in group if result["singular"])
    beyond = sum(1 for result in group if unflagged_miss(result) or wrong_valid(result))
    print(f"study: reference frame: {singular} SINGULAR, {nan} with a NaN or infinity outside SINGULAR; "
          f"{beyond} beyond 5 mm with no status bit, which this frame does not judge")
    failures += nan

    # SINGULAR inside the solved geometry, and missing on degenerate sets
    flagged = [(item, frame) for item in fields for frame, result in item["frames"].items()
               if result["kind"] == "solved" and result["singular"]]
    for item, frame in flagged:
        print(f"study: FAIL field {item['number']} {frame} inside the solved geometry is SINGULAR: "
              f"{describe(item['frames'][frame])}")
    missed = [(item, frame) for item in fields for frame, result in item["frames"].items()
              if result["kind"] in DEGENERATE and not result["singular"]]
    print(f"study: SINGULAR fixes inside the solved geometry: {len(flagged)} over all frames; "
          f"degenerate fixes without SINGULAR: {len(missed)}")
    failures += len([entry for entry in flagged if entry[1] == "reference"]) + len(missed)

    # SINGULAR decisions that follow the frame
    changed = [item for item in fields if item["kind"] != "band"
               and len({result["singular"] for result in item["frames"].values()}) > 1]
    for item in changed:
        decisions = ", ".join(f"{frame} {int(result['singular'])}" for frame, result in item["frames"].items())
        print(f"study: FAIL field {item['number']} ({item['kind']}) SINGULAR changes with the frame: {decisions}")
    band = [item for item in fields if item["kind"] == "band"]
    band_changed = sum(1 for item in band if len({result["singular"] for result in item["frames"].values()}) > 1)
    print(f"study: SINGULAR decisions that change with the frame: {len(changed)} of {len(fields) - len(band)} "
          f"fields outside the band, {band_changed} of {len(band)} in the band")
    failures += len(changed)

    # Exactly coplanar and collinear sets
    if degenerate:
        every = [result for item in degenerate for result in item["frames"].values()]
        missed = sum(1 for result in every if degenerate_problems(result))
        coplanar = sum(1 for item in degenerate if item["kind"] == "coplanar")
        rounded = [item["frames"]["rounded"] for item in degenerate]
        largest = max(result["flatness"] for result in rounded)
        print(f"study: degenerate sets {len(degenerate)} ({coplanar} coplanar, {len(degenerate) - coplanar} "
              f"collinear) in {len(FRAMES)} exact frames and turned with rounding, {missed} of {len(every)} fixes "
              f"fail (not SINGULAR, or rounded to 2**-24 or more); largest rounded flatness "
              f"2**{math.log2(largest) if largest > 0 else -math.inf:.1f}")
        failures += missed

    # Near-singular targets
    if near:
        kinds = {kind: sum(1 for item in near if item["kind"] == kind) for kind in ("solved", "band")}
        with_bits = sum(1 for item in near if item["flags"] and not item["to_float64"] <= LIMIT)
        print(f"study: near-singular targets {len(near)}, {kinds['solved']} inside the solved geometry, "
              f"{kinds['band']} in the band, {with_bits} beyond 5 mm from float64 with a status bit")
        failures += accuracy_counts("near-singular targets", near)
        lone = sum(1 for item in near if not item["flags"] and not math.isfinite(item["to_float64"]))
        print(f"study: near-singular fixes without a status bit where float64 gives no fix: {lone}")
    return failures


def main(argv=None):
    parser = argparse.ArgumentParser(description="Solve random, moved and near-singular fields through the "
                                     "solver program and compare them with float64.")
    parser.add_argument("--fixes", type=int, default=20000, help="random fields")
    parser.add_argument("--five", type=int, default=5000, help="random fields with exactly five arrivals")
    parser.add_argument("--near", type=int, default=1200, help="targets near the five-arrival singular surface")
    parser.add_argument("--degenerate", type=int, default=600, help="exactly coplanar or collinear sets")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args(argv)
    print(f"study: {args.fixes} random fields in {len(FRAMES)} frames, {args.degenerate} degenerate sets, "
          f"{args.near} near-singular targets, {args.jobs} processes", flush=True)
    for frame in FRAMES:
        print(f"study: the {frame} frame checks {FRAME_CHECKS[frame]}", flush=True)
    fields, symmetric = run_fields(args.seed, args.fixes, args.five, args.jobs)
    degenerate = run_degenerate(args.seed, args.degenerate, args.jobs) if args.degenerate else []
    near = run_near(args.seed, args.near, args.jobs) if args.near else []
    failures = summarize(fields, symmetric, near, degenerate)
    print(f"study: {'PASS' if failures == 0 else 'FAIL'}, {failures} failed")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
