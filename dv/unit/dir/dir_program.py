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
DIRECTION_FLATNESS = 2.0 ** -10
SCOPES = (("flatness >= 2**-10", DIRECTION_FLATNESS),
          ("2**-17 <= flatness < 2**-10", SOLVED_FLATNESS), ("flatness < 2**-17", 0.0))
TILTS = 6


def config_of(bank, carrier):
    return {"banks": [bank, bank], "nco": cases.nco_word(carrier),
            "residual_limit": cases.RESIDUAL_LIMIT, "norm_limit": cases.NORM_LIMIT}


def job_of(bank, carrier, u, present):
    group = {"banks": [bank, bank], "nco": cases.nco_word(carrier), "jobs": []}
    rng = np.random.default_rng(0)
    cases.add_job(group, rng, "check", 0, u, present=present)
    return group["jobs"][0]["job"]


def accuracy_one(seed, number):
    # One random noise-free array and direction through the operation list
    rng = np.random.default_rng([seed, number])
    planar = number % 2 == 1
    count = int(rng.integers(3 if planar else 4, model.CHANNELS + 1))
    carrier = float(rng.uniform(18000.0, 32000.0))
    below = bool(rng.integers(0, 2))
    points = cases.array_planar(rng, least_flatness=0.0) if planar else \
        cases.array_3d(rng, least_flatness=0.0)
    bank = cases.make_bank(points, planar, below)
    present = sorted(rng.choice(model.CHANNELS, count, replace=False))
    u = cases.direction(rng, below)
    job = job_of(bank, carrier, u, present)
    config = config_of(bank, carrier)
    entry = model.build_record(job, config)
    reference = model.float64_solve(job, config)
    names = model.status_names(entry["status"])
    kept = np.array(bank["coords"], dtype=float)[present] / model.ELEM_ONE
    flat = model.flatness(kept, 2 if planar else 3)
    item = {"number": number, "planar": planar, "count": count, "flatness": flat,
            "names": names, "to_float64": math.inf, "to_truth": math.inf}
    if "VALID" in names:
        got = model.direction_of(entry)
        item["to_truth"] = model.angle_deg(got, u)
        if reference["u"] is not None:
            item["to_float64"] = model.angle_deg(got, reference["u"])
    return item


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


def _accuracy_chunk(args):
    seed, numbers = args
    return [accuracy_one(seed, n) for n in numbers]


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
    parser.add_argument("--arrays", type=int, default=4000)
    parser.add_argument("--sets", type=int, default=400)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--seed", type=int, default=5)
    args = parser.parse_args()
    failed = 0 if check_timing() else 1

    # Accuracy against float64 over random arrays
    chunks = [(args.seed, list(range(k, min(k + 200, args.arrays))))
              for k in range(0, args.arrays, 200)]
    results = []
    with multiprocessing.Pool(max(1, args.jobs)) as pool:
        for part in pool.imap(_accuracy_chunk, chunks):
            results.extend(part)
            print(f"dir_program: {len(results)} of {args.arrays} arrays", flush=True)
    bins = {}
    for item in results:
        scope = next(name for name, least in SCOPES if item["flatness"] >= least)
        key = ("planar" if item["planar"] else "3D", scope)
        entry = bins.setdefault(key, {"count": 0, "valid": 0, "worst": 0.0, "truth": 0.0,
                                      "misses": 0, "singular": 0})
        entry["count"] += 1
        entry["singular"] += "SINGULAR" in item["names"]
        if "VALID" in item["names"]:
            entry["valid"] += 1
            entry["worst"] = max(entry["worst"], item["to_float64"])
            entry["truth"] = max(entry["truth"], item["to_truth"])
        problems = []
        if item["flatness"] >= DIRECTION_FLATNESS and not item["to_float64"] <= ANGLE_LIMIT:
            entry["misses"] += 1
            problems.append(f"{item['to_float64']:.4f} deg from float64")
        if item["flatness"] >= SOLVED_FLATNESS and "SINGULAR" in item["names"]:
            problems.append("SINGULAR at flatness 2**-17 or more")
        if problems:
            failed += 1
            print(f"dir_program: FAIL array {item['number']}, "
                  f"{'planar' if item['planar'] else '3D'}, {item['count']} elements, flatness "
                  f"{item['flatness']:.2e}: {', '.join(problems)}, status "
                  f"{' '.join(item['names'])}", flush=True)
    for mode in ("3D", "planar"):
        for scope, _ in SCOPES:
            entry = bins.get((mode, scope))
            if entry is None:
                continue
            print(f"dir_program: {mode}, {scope}: {entry['count']} arrays, {entry['valid']} VALID, "
                  f"{entry['singular']} SINGULAR, worst {entry['worst']:.5f} deg from float64 and "
                  f"{entry['truth']:.5f} deg from the truth, {entry['misses']} beyond "
                  f"{ANGLE_LIMIT} deg", flush=True)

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
