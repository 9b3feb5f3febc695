#!/usr/bin/env python3
"""Direction solve program check: T_DIR, accuracy against float64, and the flatness rule."""

import argparse
import math
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import dir_cases as cases  # noqa: E402
import dir_model as model  # noqa: E402

ANGLE_LIMIT = 0.05
SOLVED_FLATNESS = 2.0 ** -17
SINGULAR_FLATNESS = 2.0 ** -20
SCOPES = (("phi >= 2**-10", 2.0 ** -10), ("2**-17 <= phi < 2**-10", SOLVED_FLATNESS),
          ("2**-20 < phi < 2**-17", SINGULAR_FLATNESS * (1 + 2.0 ** -20)), ("phi <= 2**-20", 0.0))
TILTS = 6
SWEEP_STEPS = [0.5 * k for k in range(-40, -1)]
MOST_FLATNESS = {False: 0.3, True: 0.45}


def config_of(bank, carrier):
    return {"banks": [bank, bank], "nco": cases.nco_word(carrier),
            "residual_limit": cases.RESIDUAL_LIMIT, "norm_limit": cases.NORM_LIMIT}


def job_of(bank, carrier, u, present, taking=None):
    group = {"banks": [bank, bank], "nco": cases.nco_word(carrier), "jobs": []}
    rng = np.random.default_rng(0)
    cases.add_job(group, rng, "check", 0, u, present=present, taking=taking)
    return group["jobs"][0]["job"]


def judge(bank, carrier, u, present, taking, planar, label):
    # Solve one noise-free job by the operation list and in float64
    job = job_of(bank, carrier, u, present, taking)
    config = config_of(bank, carrier)
    entry = model.build_record(job, config)
    reference = model.float64_solve(job, config)
    names = model.status_names(entry["status"])
    item = {"label": label, "planar": planar, "count": job["count"],
            "masked": job["ref_ch"] not in taking, "flatness": reference.get("flatness", 0.0),
            "phi": reference.get("solve_flatness", 0.0), "names": names,
            "to_float64": math.inf, "to_truth": math.inf}
    if "VALID" in names:
        got = model.direction_of(entry)
        item["to_truth"] = model.angle_deg(got, u)
        if reference["u"] is not None:
            item["to_float64"] = model.angle_deg(got, reference["u"])
    return item


def accuracy_one(seed, number):
    # One random noise-free array and direction
    rng = np.random.default_rng([seed, number])
    planar = number % 2 == 1
    count = int(rng.integers(3 if planar else 4, model.CHANNELS + 1))
    carrier = float(rng.uniform(18000.0, 32000.0))
    below = bool(rng.integers(0, 2))
    points = cases.array_planar(rng, least_flatness=0.0) if planar else \
        cases.array_3d(rng, least_flatness=0.0)
    bank = cases.make_bank(points, planar, below)
    present = sorted(rng.choice(model.CHANNELS, count, replace=False))
    return judge(bank, carrier, cases.direction(rng, below), present, present, planar,
                 f"array {number}")


def sweep_one(seed, number):
    # One array squeezed to a flatness of the sweep, the reference in or out of the mask
    rng = np.random.default_rng([seed, 2, number])
    planar = number % 2 == 1
    masked = number % 4 >= 2
    step = SWEEP_STEPS[(number // 4) % len(SWEEP_STEPS)]
    flatness = min(2.0 ** step, MOST_FLATNESS[planar])
    count = int(rng.integers(3 if planar else 4, model.CHANNELS + (0 if masked else 1)))
    carrier = float(rng.uniform(18000.0, 32000.0))
    below = bool(rng.integers(0, 2))
    u = cases.direction(rng, below)
    points = np.zeros((model.CHANNELS, 3))
    points[:count] = cases.array_flattened(rng, count, flatness, planar)
    present = list(range(count))
    if masked:
        # Put the reference ahead of the array along u, both within 1 m of the origin
        distance = float(rng.uniform(0.3, 1.5))
        points[:count] += -0.5 * distance * u - points[:count].mean(axis=0)
        points[count] = 0.5 * distance * u
        if planar:
            points[:, 2] = 0.0
            points[count] *= 0.5 * distance / max(np.linalg.norm(points[count]), 1e-9)
        present = list(range(count + 1))
    bank = cases.make_bank(points, planar, below)
    return judge(bank, carrier, u, present, list(range(count)), planar,
                 f"sweep {number} at flatness 2**{step}")


def rule_one(seed, number):
    # One degenerate or solvable set, judged in several orientations
    rng = np.random.default_rng([seed, 1, number])
    planar = number % 2 == 1
    degenerate = number % 4 < 2
    count = int(rng.integers(3 if planar else 4, model.CHANNELS + 1))
    if planar:
        base = np.zeros((count, 3))
        if degenerate:
            base[:, 0] = rng.uniform(-0.25, 0.25, count)
        else:
            base[:, :2] = cases.array_planar(rng, count, least_flatness=4 * SOLVED_FLATNESS)[:, :2]
            base[:, :2] -= base[:, :2].mean(axis=0)
    else:
        if degenerate:
            base = np.column_stack([rng.uniform(-0.25, 0.25, (count, 2)), np.zeros(count)])
        else:
            base = cases.array_3d(rng, count, least_flatness=4 * SOLVED_FLATNESS)
            base -= base.mean(axis=0)
    decisions = []
    for _ in range(TILTS):
        if planar:
            turn = rng.uniform(0, 2 * math.pi)
            points = base @ cases.rotation_z(turn).T
            points[:, :2] += rng.uniform(-0.4, 0.4, 2)
        else:
            points = base @ cases.rotation(rng).T + rng.uniform(-0.4, 0.4, 3)
        padded = np.zeros((model.CHANNELS, 3))
        padded[:count] = points
        bank = cases.make_bank(padded, planar, False)
        job = job_of(bank, 25000.0, cases.direction(rng, False), list(range(count)))
        got = model.run(job, config_of(bank, 25000.0))
        decisions.append(bool(got["singular"]))
    return {"number": number, "planar": planar, "degenerate": degenerate, "count": count,
            "decisions": decisions}


def _accuracy_chunk(seed, numbers):
    return [accuracy_one(seed, n) for n in numbers]


def _sweep_chunk(seed, numbers):
    return [sweep_one(seed, n) for n in numbers]


def _run_chunk(args):
    run, seed, numbers = args
    return run(seed, numbers)


def _rule_chunk(args):
    seed, numbers = args
    return [rule_one(seed, n) for n in numbers]


def check_timing():
    assembled = model.assembler().assemble()
    t_dir = model.assembler().t_dir(assembled)
    doc = model.document()
    expected = doc["issue_offset"] + doc["program_cycles"] + 6
    ok = t_dir == doc["t_dir"] == expected and t_dir <= model.assembler().T_DIR_MAX
    last = max(entry["cycle"] + (doc["long_latency"] if "long" in entry else doc["main_latency"])
               for entry in doc["cycles"])
    ok = ok and last <= doc["program_cycles"]
    print(f"dir_program: T_DIR {t_dir} (limit {model.assembler().T_DIR_MAX}), "
          f"{doc['program_cycles']} program cycles, last write by cycle {last}"
          + ("" if ok else ", FAIL"), flush=True)
    return ok


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--arrays", type=int, default=2000)
    parser.add_argument("--sweep", type=int, default=6, help="arrays per mode, reference kind and step")
    parser.add_argument("--sets", type=int, default=400)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    failed = 0 if check_timing() else 1

    # Accuracy against float64 over random arrays and the flatness sweep
    chunks = [(_accuracy_chunk, args.seed, list(range(k, min(k + 200, args.arrays))))
              for k in range(0, args.arrays, 200)]
    total_sweep = args.sweep * 4 * len(SWEEP_STEPS)
    chunks += [(_sweep_chunk, args.seed, list(range(k, min(k + 200, total_sweep))))
               for k in range(0, total_sweep, 200)]
    results = []
    with multiprocessing.Pool(max(1, args.jobs)) as pool:
        for part in pool.imap(_run_chunk, chunks):
            results.extend(part)
            print(f"dir_program: {len(results)} of {args.arrays + total_sweep} arrays", flush=True)
    bins = {}
    for item in results:
        scope = next(name for name, least in SCOPES if item["phi"] >= least)
        group = "masked reference" if item["masked"] else "reference taking part"
        key = ("planar" if item["planar"] else "3D", group, scope)
        entry = bins.setdefault(key, {"count": 0, "valid": 0, "worst": 0.0, "truth": 0.0,
                                      "singular": 0})
        entry["count"] += 1
        entry["singular"] += "SINGULAR" in item["names"]
        problems = []
        if "VALID" in item["names"]:
            entry["valid"] += 1
            entry["worst"] = max(entry["worst"], item["to_float64"])
            entry["truth"] = max(entry["truth"], item["to_truth"])
            if not item["to_float64"] <= ANGLE_LIMIT:
                problems.append(f"VALID {item['to_float64']:.4f} deg from float64")
        if item["phi"] >= SOLVED_FLATNESS and "SINGULAR" in item["names"]:
            problems.append("SINGULAR at phi 2**-17 or more")
        if item["phi"] <= SINGULAR_FLATNESS and "SINGULAR" not in item["names"]:
            problems.append("not SINGULAR at phi 2**-20 or less")
        if problems:
            failed += 1
            print(f"dir_program: FAIL {item['label']}, {'planar' if item['planar'] else '3D'}, "
                  f"{item['count']} elements, {group}, flatness {item['flatness']:.2e}, phi "
                  f"{item['phi']:.2e}: {', '.join(problems)}, status {' '.join(item['names'])}",
                  flush=True)
    for key in sorted(bins):
        entry = bins[key]
        print(f"dir_program: {key[0]}, {key[1]}, {key[2]}: {entry['count']} arrays, "
              f"{entry['valid']} VALID, {entry['singular']} SINGULAR, worst {entry['worst']:.5f} deg "
              f"from float64 and {entry['truth']:.5f} deg from the truth", flush=True)

    # SINGULAR decision in every orientation
    chunks = [(args.seed, list(range(k, min(k + 50, args.sets)))) for k in range(0, args.sets, 50)]
    rules = []
    with multiprocessing.Pool(max(1, args.jobs)) as pool:
        for part in pool.imap(_rule_chunk, chunks):
            rules.extend(part)
    for item in rules:
        want = item["degenerate"]
        if any(d != want for d in item["decisions"]):
            failed += 1
            kind = "collinear planar" if item["planar"] else "coplanar 3D"
            if not item["degenerate"]:
                kind = "solvable planar" if item["planar"] else "solvable 3D"
            print(f"dir_program: FAIL set {item['number']}, {kind}, {item['count']} elements: "
                  f"SINGULAR in {sum(item['decisions'])} of {TILTS} orientations", flush=True)
    for planar in (False, True):
        for degenerate in (True, False):
            group = [i for i in rules if i["planar"] == planar and i["degenerate"] == degenerate]
            agree = sum(all(d == degenerate for d in i["decisions"]) for i in group)
            kind = ("collinear" if planar else "coplanar") if degenerate else "solvable"
            print(f"dir_program: {'planar' if planar else '3D'} {kind} sets: {agree} of "
                  f"{len(group)} decided {'SINGULAR' if degenerate else 'not SINGULAR'} in all "
                  f"{TILTS} orientations", flush=True)
    total = 1 + len(results) + len(rules)
    print(f"{total - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
