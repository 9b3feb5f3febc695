# Direction solve reference: operation list through softfloat, float64 solve

import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "unit" / "solve"))

from lvmodel import solver, usbl_solve  # noqa: E402
from solver_bench import register_writes  # noqa: E402

CHANNELS = 8
SLOTS = 8
QNAN = 0x7FC00000
T_UFIX = 10000
ELEM_ONE = 1 << 24
FINE_ONE = 1 << 20
SPEED_ONE = 1 << 16
RATE = 192000.0
STATUS = {"VALID": 0, "SINGULAR": 1, "CLAMPED": 2, "FEW": 3, "RESIDUAL": 4, "GAP": 5,
          "ABORTED": 6, "DUPLICATE": 7, "LATE": 8, "CAND_OVERFLOW": 9, "NONFINITE": 10,
          "MARGIN": 11}

assembler = usbl_solve.assembler
document = usbl_solve.operation_list


_UNREFINED = []


def unrefined_document():
    # The same program without its refinement passes, to measure the first solve
    if not _UNREFINED:
        _UNREFINED.append(assembler().ops(passes=0))
    return _UNREFINED[0]


def wrap32(value):
    return solver.wrap32(value)


def status_names(status):
    return [name for name, bit in STATUS.items() if (status >> bit) & 1]


def solve_inputs(job, config):
    # Give the bank, carrier and limits of a job as the direction solve reads them
    bank = config["banks"][job["bank"]]
    shadow = usbl_solve.Bank(job["bank"], bank["coords"], bank["speed"], (1 << CHANNELS) - 1,
                             bank["planar"], bank["below"])
    limits = {"residual": config["residual_limit"], "norm": config["norm_limit"]}
    return shadow, config["nco"], limits


def run(job, config, doc=None):
    solved = usbl_solve.solve_binary32(job, *solve_inputs(job, config), document=doc)
    out = {key: value for key, value in solved.items() if key != "preds"}
    out.update(solved["preds"])
    return out


def engine_writes(job, config):
    # Register writes of one solve, cycles counted from the accepted job
    if job["aborted"]:
        return []
    return register_writes(usbl_solve.solve_trace(job, *solve_inputs(job, config)))


def build_record(job, config):
    # Status and direction fields of the record, by the status rules
    bank = config["banks"][job["bank"]]
    planar = bool(bank["planar"])
    solved = not job["aborted"]
    got = run(job, config) if solved else {}
    few = job["few"] or job["count"] < (3 if planar else 4)
    singular = solved and got["singular"]
    nonfinite = solved and got["nonfinite"]
    valid = not (singular or nonfinite or few or job["gap"] or job["aborted"])
    bits = {"VALID": valid, "SINGULAR": singular, "CLAMPED": valid and got.get("clamped", False),
            "FEW": few, "RESIDUAL": valid and got.get("residual", False), "GAP": job["gap"],
            "ABORTED": job["aborted"], "DUPLICATE": job["duplicate"],
            "CAND_OVERFLOW": job["overflow"], "NONFINITE": nonfinite, "MARGIN": job["margin"]}
    status = sum(1 << STATUS[name] for name, on in bits.items() if on)
    fields = {key: (got[key] if valid else QNAN) for key in ("ux", "uy", "uz", "rho")}
    return {"status": status, **fields}


def inputs(job, config):
    # Relative coordinates and range differences of the elements that take part, float64
    bank = config["banks"][job["bank"]]
    speed = bank["speed"] / SPEED_ONE
    carrier = wrap32(config["nco"]) / 2.0 ** 32 * RATE
    wavelength = speed / carrier
    ref = job["ref_ch"]
    rows, ranges = [], []
    for ch in range(CHANNELS):
        if not (job["mask"] >> ch) & 1:
            continue
        rel = [wrap32(bank["coords"][ch][k] - bank["coords"][ref][k]) / ELEM_ONE for k in range(3)]
        if bank["planar"]:
            rel[2] = 0.0
        rows.append(rel)
        fine = 0 if ch == ref else wrap32(job["fine"][ch])
        ranges.append(wavelength * fine / FINE_ONE)
    return np.array(rows, dtype=float).reshape(-1, 3), np.array(ranges, dtype=float), wavelength


def flatness(points, dims=3):
    points = np.asarray(points, dtype=float)[:, :dims]
    if len(points) < 2:
        return 0.0
    centred = points - points.mean(axis=0)
    moments = centred.T @ centred
    trace = float(np.trace(moments))
    if trace <= 0.0:
        return 0.0
    return float(np.linalg.eigvalsh(moments)[0]) / trace


def solve_flatness(rows, dims=3):
    # Smallest eigenvalue over the trace plus the squared distance of the
    # origin (the reference element) from the mean, the quantity of the test
    rows = np.asarray(rows, dtype=float)[:, :dims]
    if len(rows) < 2:
        return 0.0
    mean = rows.mean(axis=0)
    moments = (rows - mean).T @ (rows - mean)
    scale = float(np.trace(moments) + mean @ mean)
    if scale <= 0.0:
        return 0.0
    return float(np.linalg.eigvalsh(moments)[0]) / scale


def float64_solve(job, config):
    # The program's algorithm in float64 on the same inputs, solved also when
    # SINGULAR so that a set in the band can be compared either way
    bank = config["banks"][job["bank"]]
    planar = bool(bank["planar"])
    rows, ranges, wavelength = inputs(job, config)
    dims = 2 if planar else 3
    result = {"singular": True, "u": None}
    if len(rows) < dims + 1:
        return result
    centred = rows - rows.mean(axis=0)
    r_centred = ranges - ranges.mean()
    normal = centred[:, :dims].T @ centred[:, :dims]
    rhs = centred[:, :dims].T @ r_centred
    result["flatness"] = flatness(rows, dims)
    result["solve_flatness"] = solve_flatness(rows, dims)
    result["singular"] = result["solve_flatness"] <= assembler().CONSTS[1][1]
    try:
        x = np.linalg.solve(normal, rhs)
    except np.linalg.LinAlgError:
        return result
    if planar:
        radicand = 1.0 - x @ x
        uz = math.copysign(math.sqrt(max(radicand, 0.0)), -1.0 if bank["below"] else 1.0)
        u = np.array([-x[0], -x[1], uz])
        result["clamped"] = radicand < 0.0
        result["norm"] = 1.0
    else:
        norm = float(np.linalg.norm(x))
        u = -x / norm
        result["norm"] = norm
    fit = r_centred + centred @ u
    result["rho"] = math.sqrt(fit @ fit / len(rows)) / wavelength
    result["u"] = u
    return result


def angle_deg(a, b):
    a = np.asarray(a, dtype=float)
    b = np.asarray(b, dtype=float)
    cosine = float(a @ b) / (np.linalg.norm(a) * np.linalg.norm(b))
    return math.degrees(math.acos(max(-1.0, min(1.0, cosine))))


def direction_of(entry):
    return np.array([solver.bits_to_float(entry[key]) for key in ("ux", "uy", "uz")])
