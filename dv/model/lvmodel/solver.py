# Solver models: binary32 program stepping and float64 reference

import importlib.util
import math
import pathlib
import struct

import numpy as np
import softfloatpy as sf

from . import record

MAIN_LATENCY = 6
LONG_LATENCY = 16
REGISTERS = 128
PREDICATES = 8
SIGN = 0x80000000
MASK32 = 0xFFFFFFFF

# Registers each main operation reads, in operand order
MAIN_SOURCES = {
    "FMA": ("src_a", "src_b", "src_c"),
    "ADD": ("src_a", "src_b"),
    "MUL": ("src_a", "src_b"),
    "CMP": ("src_a", "src_b"),
    "SEL": ("src_a", "src_b"),
    "ABS": ("src_a",),
    "NEG": ("src_a",),
    "CPYS": ("src_a", "src_b"),
    "MOV": ("src_a",),
}


def to_f32(bits):
    return sf.Float32.from_bytes((bits & MASK32).to_bytes(4, "big"))


def from_f32(value):
    return int.from_bytes(value.to_bytes(), "big")


def bits_to_float(bits):
    return struct.unpack(">f", (bits & MASK32).to_bytes(4, "big"))[0]


def is_finite(bits):
    return (bits >> 23) & 0xFF != 0xFF


def convert(ext, scale):
    # Convert then scale by an exact power of two
    value = ext & MASK32
    if value >> 31:
        value -= 1 << 32
    result = from_f32(sf.i32_to_f32(sf.Int32.from_bytes(struct.pack(">i", value))))
    if result & 0x7FFFFFFF == 0 or scale == 0:
        return result
    exponent = (result >> 23) & 0xFF
    if exponent - scale <= 0:
        raise ValueError("CVT scale drops the value below the normal range")
    return (result & ~(0xFF << 23)) | (exponent - scale) << 23


class Fpe:
    """Register file and predicates, stepped cycle by cycle from an operation list."""

    def __init__(self, trace=None):
        self.regs = [0] * REGISTERS
        self.preds = [False] * PREDICATES
        self.pending = {}
        self.cycle = 0
        self.trace = trace

    def advance(self, cycle):
        # Retire every write due by this cycle, oldest first
        for when in sorted(t for t in self.pending if t <= cycle):
            for kind, target, value in self.pending.pop(when):
                if kind == "reg":
                    self.regs[target] = value
                else:
                    self.preds[target] = value
        self.cycle = cycle

    def schedule(self, latency, kind, target, value):
        self.pending.setdefault(self.cycle + latency, []).append((kind, target, value))

    def record(self, unit, op, sources, dst, dst_kind, result, latency):
        # Log one issue with the operand values it read
        if self.trace is None:
            return
        self.trace.append({
            "program_cycle": self.cycle,
            "unit": unit,
            "op": op["op"],
            "neg_a": int(op.get("neg_a", 0)),
            "neg_c": int(op.get("neg_c", 0)),
            "dst": dst,
            "dst_kind": dst_kind,
            "srcs": [None if kind == "ext" else index for kind, index in sources],
            "src_kinds": [kind for kind, _ in sources],
            "operands": [self.preds[index] & 1 if kind == "pred" else
                         (index if kind == "ext" else self.regs[index]) for kind, index in sources],
            "result": int(result) & MASK32,
            "latency": latency,
        })

    def main(self, op, ext):
        name = op["op"]
        if name == "NOP":
            return
        a = self.regs[op["src_a"]]
        b = self.regs[op["src_b"]]
        c = self.regs[op["src_c"]]
        a_in = a ^ SIGN if op["neg_a"] else a
        if name == "FMA":
            c_in = c ^ SIGN if op["neg_c"] else c
            result = from_f32(sf.f32_mul_add(to_f32(a_in), to_f32(b), to_f32(c_in)))
        elif name == "ADD":
            b_in = b ^ SIGN if op["neg_c"] else b
            result = from_f32(sf.f32_add(to_f32(a_in), to_f32(b_in)))
        elif name == "MUL":
            result = from_f32(sf.f32_mul(to_f32(a_in), to_f32(b)))
        elif name == "CVT":
            result = convert(ext, op["scale"])
        elif name == "LDX":
            result = ext & MASK32
        if name in ("CVT", "LDX"):
            sources = [("ext", ext & MASK32)]
        else:
            sources = [("reg", op[key]) for key in MAIN_SOURCES[name]]
            if name == "CMP" and op["cmp"] == "NONFINITE":
                sources = sources[:1]
            if name == "SEL" or (name == "CMP" and op["sticky"]):
                sources.append(("pred", op["pred"]))
        if name == "CMP":
            kind = op["cmp"]
            if kind == "LT":
                flag = sf.f32_lt_quiet(to_f32(a), to_f32(b))
            elif kind == "LE":
                flag = sf.f32_le_quiet(to_f32(a), to_f32(b))
            elif kind == "EQ":
                flag = sf.f32_eq(to_f32(a), to_f32(b))
            else:
                flag = not is_finite(a)
            if op["sticky"]:
                flag = flag or self.preds[op["pred"]]
            self.record("main", op, sources, op["pred"], "pred", bool(flag), MAIN_LATENCY)
            self.schedule(MAIN_LATENCY, "pred", op["pred"], bool(flag))
            return
        elif name == "SEL":
            result = a if self.preds[op["pred"]] else b
        elif name == "ABS":
            result = a & ~SIGN
        elif name == "NEG":
            result = a ^ SIGN
        elif name == "CPYS":
            result = (a & ~SIGN) | (b & SIGN)
        elif name == "MOV":
            result = a
        elif name not in ("FMA", "ADD", "MUL", "CVT", "LDX"):
            raise ValueError(f"unknown main operation {name}")
        self.record("main", op, sources, op["dst"], "reg", result, MAIN_LATENCY)
        self.schedule(MAIN_LATENCY, "reg", op["dst"], result)

    def long(self, op):
        name = op["op"]
        if name == "NOP":
            return
        a = to_f32(self.regs[op["src_a"]])
        if name == "DIV":
            result = from_f32(sf.f32_div(a, to_f32(self.regs[op["src_b"]])))
            sources = [("reg", op["src_a"]), ("reg", op["src_b"])]
        elif name == "SQRT":
            result = from_f32(sf.f32_sqrt(a))
            sources = [("reg", op["src_a"])]
        else:
            raise ValueError(f"unknown long operation {name}")
        self.record("long", op, sources, op["dst"], "reg", result, LONG_LATENCY)
        self.schedule(LONG_LATENCY, "reg", op["dst"], result)


def run_program(document, ext_value, trace=None):
    """Steps every issued cycle of an operation list and returns the engine after the last write."""
    engine = Fpe(trace)
    for entry in sorted(document["cycles"], key=lambda item: item["cycle"]):
        engine.advance(entry["cycle"])
        main = entry.get("main")
        if main is not None:
            ext = main.get("ext")
            engine.main(main, ext_value(ext["kind"], ext["index"]) if ext else 0)
        if entry.get("long") is not None:
            engine.long(entry["long"])
    engine.advance(max(engine.pending, default=engine.cycle))
    return engine


def reference_solve(positions, mask, ref, diffs):
    """The program's algorithm in float64, with the reference at the origin."""
    positions = np.asarray(positions, dtype=float)
    diffs = np.asarray(diffs, dtype=float)
    present = [ch for ch in range(len(positions)) if (mask >> ch) & 1]
    others = [ch for ch in present if ch != ref]
    count = len(present)
    result = {"singular": False, "neg_radicand": False, "diverged": False, "ambiguous": False,
              "few": count < 5}
    if len(others) < 4:
        result["fix"] = None
        return result
    rel = [[0.0, 0.0, 0.0]] + [list(positions[ch] - positions[ref]) for ch in others]
    solved = assembler().solve_float64(rel, [0.0] + [float(diffs[ch]) for ch in others], count)
    result.update({key: solved[key] for key in ("singular", "neg_radicand", "diverged", "ambiguous")})
    if "fix" not in solved:
        result["fix"] = None
        return result
    result["chan"] = solved["start"] + positions[ref]
    result["fix"] = solved["fix"] + positions[ref]
    result["range"] = solved["range"]
    result["cost"] = solved["cost"]
    return result


def flatness(points):
    """Smallest eigenvalue over the trace of the centred moment matrix of the points (metres)."""
    return assembler().flatness(points)


def flatness_limits():
    """SINGULAR threshold and the solved-geometry bound on flatness."""
    module = assembler()
    return dict(module.CONSTS)["FLAT"], module.SOLVED_FLATNESS


def distance_mm(fix, reference):
    return 1000.0 * math.sqrt(sum((float(a) - float(b)) ** 2 for a, b in zip(fix, reference)))


_MODULE = []
_DOCUMENT = []


def assembler():
    # Import the assembler once
    if not _MODULE:
        path = pathlib.Path(__file__).resolve().parents[3] / "scripts" / "lv_asm.py"
        if not path.exists():
            raise FileNotFoundError(f"{path.name} is missing, so the solver program is unknown")
        spec = importlib.util.spec_from_file_location("lv_asm", path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        _MODULE.append(module)
    return _MODULE[0]


def operation_list():
    # Keep the scheduled operation list of the assembler
    if not _DOCUMENT:
        _DOCUMENT.append(assembler().ops())
    return _DOCUMENT[0]


def wrap32(value):
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


def job_inputs(job, bank):
    positions = np.array(bank.geom, dtype=float) / 4096.0
    diffs = np.array(job["range_diff"], dtype=float) / 2.0**20
    return positions, diffs


def ext_source(job, bank, document):
    constants = {entry["index"]: int(entry["bits"], 16) for entry in document["constants"]}
    ref = job["ref_ch"]
    channels = len(bank.geom)

    def slot_channel(index):
        ch = (ref + index) % channels
        return ch if (job["mask"] >> ch) & 1 else None

    def value(kind, index):
        if kind == "NONE":
            return 0
        if kind == "CONST":
            return constants[index]
        if kind == "COUNT":
            return job["count"]
        if kind.startswith("REF_"):
            return wrap32(bank.geom[ref]["XYZ".index(kind[-1])])
        ch = slot_channel(index)
        if ch is None:
            return 0
        if kind.startswith("REL_"):
            axis = "XYZ".index(kind[-1])
            return wrap32(bank.geom[ch][axis] - bank.geom[ref][axis])
        diff = job["range_diff"][ch]
        if kind == "D":
            return diff
        if kind == "D_HI":
            return wrap32(diff & ~0xFF)
        if kind == "D_LO":
            return diff & 0xFF
        raise ValueError(f"unknown ext kind {kind}")

    return value


def solve_binary32(job, bank):
    document = operation_list()
    engine = run_program(document, ext_source(job, bank, document))
    out = {key: engine.regs[register] for key, register in document["result_regs"].items()}
    flags = []
    for key, name in (("singular", "SINGULAR"), ("neg_radicand", "NEG_RADICAND"), ("diverged", "DIVERGED"),
                      ("nonfinite", "NONFINITE"), ("ambiguous", "AMBIGUOUS")):
        if engine.preds[document["preds"][key]]:
            flags.append(name)
    out["flags"] = flags
    return out


def solve_trace(job, bank):
    """Every engine issue of one solve, in issue order.

    Cycles count from the cycle in which lv_solve accepts the job. ``cycle`` is
    the cycle the operation is on the issue port (lv_fpe_if main_op or long_op),
    ``write_cycle`` the cycle its write enable (main_we or long_we inside lv_fpe)
    is high, and ``ready_cycle`` the first cycle an issue can read the result.
    For a CMP, ``dst`` is a predicate index and ``result`` is 0 or 1. Source
    kinds are ``reg`` (a register index, operand its value), ``pred`` (a
    predicate index, operand 0 or 1) and ``ext`` (index None, operand the
    value on ``ext_data``). Operands are the values read, before neg_a or neg_c.
    An ABORTED job issues nothing and gives an empty list.
    """
    if job.get("aborted"):
        return []
    document = operation_list()
    entries = []
    run_program(document, ext_source(job, bank, document), trace=entries)
    offset = document["issue_offset"]
    for entry in entries:
        entry["cycle"] = entry["program_cycle"] + offset
        entry["write_cycle"] = entry["cycle"] + entry["latency"] - 1
        entry["ready_cycle"] = entry["cycle"] + entry["latency"]
    return entries


def build_record(job, bank, binary32=True):
    flags = []
    for key, name in (("gap", "GAP"), ("aborted", "ABORTED"), ("duplicate", "DUPLICATE"), ("few", "FEW"),
                      ("overflow", "CAND_OVERFLOW")):
        if job[key]:
            flags.append(name)
    entry = {key: job[key] for key in ("code", "bank", "ref_ch", "mask", "count", "t_ref", "dt")}
    entry.update({"x": record.QNAN, "y": record.QNAN, "z": record.QNAN, "range": record.QNAN})
    if not job["aborted"]:
        positions, diffs = job_inputs(job, bank)
        reference = reference_solve(positions, job["mask"], job["ref_ch"], diffs)
        if reference.get("fix") is not None:
            entry["float64"] = [float(v) for v in reference["fix"]] + [reference["range"]]
        if binary32:
            solved = solve_binary32(job, bank)
            flags.extend(solved["flags"])
            entry.update({key: solved[key] for key in ("x", "y", "z", "range")})
    entry["status"] = record.finish_status(flags)

    # Drop the fix, and AMBIGUOUS with it, from a record without VALID
    if not entry["status"] & 1:
        entry["status"] &= ~(1 << record.STATUS_BITS["AMBIGUOUS"])
        entry.update({"x": record.QNAN, "y": record.QNAN, "z": record.QNAN, "range": record.QNAN})
    return entry
