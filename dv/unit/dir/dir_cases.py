#!/usr/bin/env python3
"""Direction solve unit cases and their expected records, from the operation list."""

import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import dir_model as model  # noqa: E402

CHANNELS = model.CHANNELS
SPEED = 1500.0
CARRIERS = (18000.0, 25000.0, 32000.0)
RESIDUAL_LIMIT = 0x3E000000
NORM_LIMIT = 0x3D4CCCCD
ANGLE_LIMIT = 0.05


def nco_word(carrier):
    return int(round(carrier / model.RATE * 2 ** 32))


def speed_word(speed):
    return int(round(speed * model.SPEED_ONE))


def quantize(points):
    return np.round(np.asarray(points) * model.ELEM_ONE).astype(np.int64)


def array_3d(rng, count=CHANNELS, least_flatness=2.0 ** -6):
    # Elements in a ball of 0.1 to 0.25 m radius, clear of any plane
    while True:
        radius = rng.uniform(0.05, 0.25)
        points = rng.normal(size=(count, 3))
        points = points / np.linalg.norm(points, axis=1)[:, None] * radius
        points *= rng.uniform(0.4, 1.0, (count, 1))
        points += rng.uniform(-0.4, 0.4, 3)
        spread = max(np.linalg.norm(a - b) for a in points for b in points)
        if 0.1 <= spread <= 0.5 and model.flatness(points) >= least_flatness:
            return points


def array_planar(rng, count=CHANNELS, least_flatness=2.0 ** -5):
    # Elements in a disc in z = 0, clear of any line
    while True:
        radius = rng.uniform(0.05, 0.25)
        angles = rng.uniform(0, 2 * math.pi, count)
        reach = radius * np.sqrt(rng.uniform(0.2, 1.0, count))
        points = np.column_stack([reach * np.cos(angles), reach * np.sin(angles), np.zeros(count)])
        points[:, :2] += rng.uniform(-0.4, 0.4, 2)
        spread = max(np.linalg.norm(a - b) for a in points for b in points)
        if 0.1 <= spread <= 0.5 and model.flatness(points, 2) >= least_flatness:
            return points


def array_flattened(rng, count, flatness, planar):
    # A clear array with its thinnest axis squeezed to the given flatness, turned and moved
    dims = 2 if planar else 3
    while True:
        base = array_planar(rng, count, 2.0 ** -4) if planar else array_3d(rng, count, 2.0 ** -4)
        centred = base[:, :dims] - base[:, :dims].mean(axis=0)
        moments, axes = np.linalg.eigh(centred.T @ centred)
        along = centred @ axes
        along[:, 0] *= math.sqrt(flatness * moments[1:].sum() / (moments[0] * (1.0 - flatness)))
        points = np.zeros((count, 3))
        if planar:
            points[:, :2] = along @ axes.T @ rotation_z(rng.uniform(0, 2 * math.pi))[:2, :2].T
            points[:, :2] += rng.uniform(-0.4, 0.4, 2)
        else:
            points = along @ axes.T @ rotation(rng).T + rng.uniform(-0.4, 0.4, 3)
        spread = max(np.linalg.norm(a - b) for a in points for b in points)
        if 0.1 <= spread <= 0.5:
            return points


def rotation(rng):
    q = rng.normal(size=4)
    q /= np.linalg.norm(q)
    w, x, y, z = q
    return np.array([[1 - 2 * (y * y + z * z), 2 * (x * y - z * w), 2 * (x * z + y * w)],
                     [2 * (x * y + z * w), 1 - 2 * (x * x + z * z), 2 * (y * z - x * w)],
                     [2 * (x * z - y * w), 2 * (y * z + x * w), 1 - 2 * (x * x + y * y)]])


def direction(rng, below, most=60.0):
    theta = math.radians(rng.uniform(0.0, most))
    phi = rng.uniform(0.0, 2 * math.pi)
    side = -1.0 if below else 1.0
    return np.array([math.sin(theta) * math.cos(phi), math.sin(theta) * math.sin(phi),
                     side * math.cos(theta)])


def make_bank(points, planar=False, below=False, speed=SPEED):
    coords = quantize(points)
    return {"coords": [[int(v) for v in row] for row in coords], "planar": planar, "below": below,
            "speed": speed_word(speed)}


def make_group(name, banks, carrier, residual_limit=RESIDUAL_LIMIT, norm_limit=NORM_LIMIT):
    return {"name": name, "banks": banks, "nco": nco_word(carrier) if carrier else 0,
            "residual_limit": residual_limit, "norm_limit": norm_limit, "jobs": []}


def add_job(group, rng, name, bank, u, present=None, true_speed=None, slip=None, expect="clean",
            taking=None, **extra):
    # Fine differences of a plane wave from u against the earliest element
    config = group["banks"][bank]
    present = list(range(CHANNELS)) if present is None else list(present)
    taking = present if taking is None else list(taking)
    coords = np.array(config["coords"], dtype=float) / model.ELEM_ONE
    if config["planar"]:
        coords[:, 2] = 0.0
    speed = config["speed"] / model.SPEED_ONE if true_speed is None else true_speed
    carrier = group["nco"] / 2.0 ** 32 * model.RATE
    wavelength = speed / carrier if carrier else 1.0
    lead = coords @ u
    ref = max(present, key=lambda ch: lead[ch])
    fine = [0] * CHANNELS
    for ch in taking:
        if ch != ref:
            fine[ch] = int(round((lead[ref] - lead[ch]) / wavelength * model.FINE_ONE))
    # A slip on the reference moves every other element the other way
    if slip is not None and slip != ref:
        fine[slip] += model.FINE_ONE
    elif slip is not None:
        fine = [v - model.FINE_ONE if ch in taking and ch != ref else v
                for ch, v in enumerate(fine)]
    mask = sum(1 << ch for ch in taking)
    job = {"code": int(rng.integers(0, 8)), "bank": bank, "ref_ch": ref, "mask": mask,
           "count": len(taking), "fine": [v & 0xFFFFFFFF for v in fine], "gap": False,
           "aborted": False, "duplicate": False, "few": len(present) < 3, "overflow": False,
           "margin": False, "close_cycle": int(rng.integers(0, 1 << 32)),
           "t_ref": int(rng.integers(0, 1 << 60)), "ready_delay": 0, "idle": 0}
    job.update(extra)
    group["jobs"].append({"name": name, "job": job, "u": u, "expect": expect})


def traffic(job, rng):
    # Back-to-back jobs, with a refused first offer on about a third of them
    job["idle"] = int(rng.choice([0, 0, 0, 1, 5]))
    job["ready_delay"] = int(rng.choice([0, 0, 1, 3, 40]))


def build_groups(seed):
    rng = np.random.default_rng(seed)
    groups = []

    # Sweeps over carrier, array mode and direction, with missing elements
    for carrier in CARRIERS:
        below = bool(rng.integers(0, 2))
        banks = [make_bank(array_3d(rng)), make_bank(array_planar(rng), True, below)]
        group = make_group(f"sweep_{int(carrier / 1000)}k", banks, carrier)
        for k in range(10):
            bank = k % 2
            side = banks[bank]["below"] if bank else bool(rng.integers(0, 2))
            add_job(group, rng, f"{'planar' if bank else 'spatial'}_{k}", bank,
                    direction(rng, side))
        for k in range(4):
            bank = k % 2
            side = banks[bank]["below"] if bank else bool(rng.integers(0, 2))
            keep = sorted(rng.choice(CHANNELS, int(rng.integers(4 - bank, 8)), replace=False))
            add_job(group, rng, f"missing_{'planar' if bank else 'spatial'}_{k}", bank,
                    direction(rng, side), present=keep)
        # Reference element outside the element mask
        u = direction(rng, False)
        lead = np.array(banks[0]["coords"]) @ u
        first = int(np.argmax(lead))
        add_job(group, rng, "reference_outside", 0, u,
                taking=[ch for ch in range(CHANNELS) if ch != first])
        for item in group["jobs"]:
            traffic(item["job"], rng)
        groups.append(group)

    # Coplanar spatial sets at several tilts, collinear planar sets
    for pair in ((0.0, 17.0), (45.0, 73.0), (90.0, 131.0)):
        banks = []
        for tilt in pair:
            flat = array_planar(rng)
            flat[:, :2] -= flat[:, :2].mean(axis=0)
            turn = math.radians(tilt)
            axis = rotation(rng) if tilt else np.eye(3)
            tilted = flat @ np.array([[1, 0, 0], [0, math.cos(turn), -math.sin(turn)],
                                      [0, math.sin(turn), math.cos(turn)]]).T @ axis.T
            banks.append(make_bank(tilted + rng.uniform(-0.3, 0.3, 3)))
        group = make_group(f"coplanar_{int(pair[0])}", banks, 25000.0)
        for k in range(4):
            add_job(group, rng, f"coplanar_{int(pair[k % 2])}_{k}", k % 2, direction(rng, False),
                    expect="singular")
        groups.append(group)
    lines = []
    for heading in (0.0, 38.0, 90.0, 151.0):
        t = np.linspace(-0.2, 0.2, CHANNELS) * rng.uniform(0.5, 1.0)
        turn = math.radians(heading)
        lines.append(np.column_stack([t * math.cos(turn), t * math.sin(turn), np.zeros(CHANNELS)])
                     + np.array([*rng.uniform(-0.3, 0.3, 2), 0.0]))
    for pair in ((0, 1), (2, 3)):
        banks = [make_bank(lines[k], True, bool(k % 2)) for k in pair]
        group = make_group(f"collinear_{pair[0]}", banks, 32000.0)
        for k in range(4):
            add_job(group, rng, f"collinear_{pair[k % 2]}_{k}", k % 2,
                    direction(rng, banks[k % 2]["below"]), expect="singular")
        groups.append(group)

    # Clamped radicand: the sound speed register 4 % above the water's
    banks = [make_bank(array_planar(rng), True, False, SPEED * 1.04),
             make_bank(array_planar(rng), True, True, SPEED * 1.04)]
    group = make_group("clamped", banks, 25000.0)
    for k in range(4):
        u = direction(rng, banks[k % 2]["below"], most=0.0)
        turn = math.radians(80.0 + 2.0 * k)
        u = np.array([math.sin(turn), 0.0, math.copysign(math.cos(turn), u[2])]) \
            @ rotation_z(rng.uniform(0, 2 * math.pi)).T
        add_job(group, rng, f"clamped_{k}", k % 2, u, true_speed=SPEED, expect="clamped")
    groups.append(group)

    # One-cycle slip on each element of redundant arrays
    for carrier in (18000.0, 32000.0):
        banks = [make_bank(array_3d(rng, least_flatness=2.0 ** -4)),
                 make_bank(array_planar(rng, least_flatness=2.0 ** -4), True, False)]
        group = make_group(f"slip_{int(carrier / 1000)}k", banks, carrier)
        for ch in range(CHANNELS):
            bank = ch % 2
            add_job(group, rng, f"slip_{int(carrier / 1000)}k_{'planar' if bank else 'spatial'}_{ch}",
                    bank,
                    direction(rng, False), slip=ch, expect="residual")
        for item in group["jobs"]:
            traffic(item["job"], rng)
        groups.append(group)

    # Norm test: sound speed register 10 % off in 3D mode
    banks = [make_bank(array_3d(rng), speed=SPEED * 1.1), make_bank(array_3d(rng))]
    group = make_group("norm", banks, 25000.0)
    add_job(group, rng, "norm_high", 0, direction(rng, False), true_speed=SPEED, expect="residual")
    add_job(group, rng, "norm_clean", 1, direction(rng, True))
    groups.append(group)

    # Status paths: ABORTED, FEW, copied flags, a NaN limit, no carrier
    banks = [make_bank(array_3d(rng)), make_bank(array_planar(rng), True, True)]
    group = make_group("status", banks, 18000.0, residual_limit=0x7FC00000, norm_limit=0x7FC00000)
    add_job(group, rng, "aborted", 0, direction(rng, False), aborted=True, expect="aborted")
    add_job(group, rng, "aborted_back_to_back", 1, direction(rng, True), aborted=True,
            expect="aborted", ready_delay=2)
    add_job(group, rng, "few_spatial", 0, direction(rng, False), present=[1, 4, 6], expect="few")
    add_job(group, rng, "few_planar", 1, direction(rng, True), present=[0, 5], expect="few")
    add_job(group, rng, "few_flag", 0, direction(rng, False), few=True, expect="few")
    add_job(group, rng, "flags", 1, direction(rng, True), gap=True, duplicate=True, overflow=True,
            margin=True, expect="gap")
    add_job(group, rng, "margin_only", 0, direction(rng, False), margin=True, duplicate=True)
    add_job(group, rng, "nan_limit_slip", 0, direction(rng, False), slip=3, expect="any")
    for item in group["jobs"]:
        item["job"]["idle"] = 0
    groups.append(group)
    group = make_group("no_carrier", banks, None)
    add_job(group, rng, "no_carrier", 0, direction(rng, False), expect="nonfinite")
    add_job(group, rng, "no_carrier_planar", 1, direction(rng, True), expect="nonfinite")
    groups.append(group)
    return groups


def rotation_z(angle):
    return np.array([[math.cos(angle), -math.sin(angle), 0.0],
                     [math.sin(angle), math.cos(angle), 0.0], [0.0, 0.0, 1.0]])


def rule_check(group, item, entry):
    # Judge the record against the status rules and the direction targets
    names = model.status_names(entry["status"])
    expect = item["expect"]
    job = item["job"]
    config = {"banks": group["banks"], "nco": group["nco"],
              "residual_limit": group["residual_limit"], "norm_limit": group["norm_limit"]}
    text = f"status {' '.join(names) or 'none'}"
    if "VALID" in names:
        got = model.direction_of(entry)
        reference = model.float64_solve(job, config)
        to_truth = model.angle_deg(got, item["u"])
        text += f", {to_truth:.5f} deg from the truth"
        if reference["u"] is not None:
            to_float64 = model.angle_deg(got, reference["u"])
            text += f", {to_float64:.5f} deg from float64"
        else:
            to_float64 = math.inf
    if expect == "clean":
        ok = set(names) - {"MARGIN", "DUPLICATE"} == {"VALID"} and to_truth <= ANGLE_LIMIT \
            and to_float64 <= ANGLE_LIMIT
        text += ", VALID alone and 0.05 deg expected"
    elif expect == "singular":
        ok = "SINGULAR" in names and "VALID" not in names
        text += ", SINGULAR expected"
    elif expect == "clamped":
        ok = "CLAMPED" in names and "VALID" in names
        text += ", CLAMPED expected"
    elif expect == "residual":
        ok = "RESIDUAL" in names and "VALID" in names
        text += ", RESIDUAL expected"
    elif expect == "aborted":
        ok = "ABORTED" in names and "VALID" not in names and not {"SINGULAR", "NONFINITE"} & set(names)
        text += ", ABORTED without solver status expected"
    elif expect == "few":
        ok = "FEW" in names and "VALID" not in names
        text += ", FEW expected"
    elif expect == "gap":
        ok = {"GAP", "DUPLICATE", "CAND_OVERFLOW", "MARGIN"} <= set(names) and "VALID" not in names
        text += ", GAP, DUPLICATE, CAND_OVERFLOW and MARGIN expected"
    elif expect == "nonfinite":
        ok = "NONFINITE" in names and "VALID" not in names
        text += ", NONFINITE expected"
    else:
        ok = "RESIDUAL" not in names
        text += ", no RESIDUAL under a NaN limit expected"
    if "VALID" not in names:
        ok = ok and all(entry[key] == model.QNAN for key in ("ux", "uy", "uz", "rho"))
    return ok, text


def flags_word(job):
    return (job["gap"] << 4) | (job["aborted"] << 3) | (job["duplicate"] << 2) | \
        (job["few"] << 1) | int(job["overflow"])


def write_files(groups, out):
    out.mkdir(parents=True, exist_ok=True)
    total = sum(len(group["jobs"]) for group in groups)
    done = 0
    with open(out / "stim.txt", "w") as stim, open(out / "expect.txt", "w") as expect, \
            open(out / "rules.txt", "w") as rules:
        for number, group in enumerate(groups):
            config = {"banks": group["banks"], "nco": group["nco"],
                      "residual_limit": group["residual_limit"], "norm_limit": group["norm_limit"]}
            for item in group["jobs"]:
                job = item["job"]
                stim.write(f"{item['name']} {number} {job['code']:x} {job['bank']:x} "
                           f"{job['ref_ch']:x} {job['mask']:x} {job['count']:x} "
                           f"{flags_word(job):x} {int(job['margin'])} {job['close_cycle']:x} "
                           f"{job['t_ref']:x} {job['ready_delay']} {job['idle']}\n")
                stim.write(" ".join(f"{v:x}" for v in job["fine"]) + "\n")
                stim.write(f"{group['nco']:x} {group['residual_limit']:x} "
                           f"{group['norm_limit']:x}\n")
                for bank in group["banks"]:
                    stim.write(f"{int(bank['planar'])} {int(bank['below'])} {bank['speed']:x}\n")
                    for row in bank["coords"]:
                        stim.write(" ".join(f"{v & 0xFFFFFFFF:x}" for v in row) + "\n")
                entry = model.build_record(job, config)
                ok, text = rule_check(group, item, entry)
                rules.write(f"{'PASS' if ok else 'FAIL'} {item['name']}: {text}\n")
                writes = model.engine_writes(job, config)
                expect.write(f"{entry['status']:x} {entry['ux']:x} {entry['uy']:x} "
                             f"{entry['uz']:x} {entry['rho']:x} {len(writes)}\n")
                for cycle, unit, dst, value in writes:
                    expect.write(f"{unit} {cycle} {dst} {value:x}\n")
                done += 1
                if done % 10 == 0 or done == total:
                    print(f"dir_cases: {done} of {total} records from the operation list", flush=True)
    return total


def verdict(path):
    # Fail on any case whose record breaks its rule, or on a missing list
    lines = path.read_text().splitlines() if path.exists() else []
    if not lines:
        print(f"dir_cases: no rule verdicts in {path}")
        return 1
    failed = [line for line in lines if not line.startswith("PASS ")]
    for line in lines:
        print(f"dir_cases: {line}")
    print(f"dir_cases: {len(lines) - len(failed)} of {len(lines)} cases meet the status rules "
          f"and direction targets")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--verdict", action="store_true",
                        help="only judge the records written before against the rules")
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()
    if args.verdict:
        return verdict(args.out / "rules.txt")
    total = write_files(build_groups(args.seed), args.out)
    print(f"dir_cases: wrote {total} jobs to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
