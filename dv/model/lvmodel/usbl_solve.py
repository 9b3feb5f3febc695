# Levee-USBL direction solve and record model

import importlib.util
import math
import pathlib

import numpy as np

from . import record, solver

QNAN = record.QNAN
BEATS = record.BEATS
MASK32 = record.MASK32
CHANNELS = 8
T_UFIX = 10000
FINE_SCALE = 1 << 20
ELEM_SCALE = 1 << 24
RESIDUAL_LIMIT_DEFAULT = 0x3E000000
NORM_LIMIT_DEFAULT = 0x3D4CCCCD

STATUS_BITS = {
    "VALID": 0,
    "SINGULAR": 1,
    "CLAMPED": 2,
    "FEW": 3,
    "RESIDUAL": 4,
    "GAP": 5,
    "ABORTED": 6,
    "DUPLICATE": 7,
    "LATE": 8,
    "CAND_OVERFLOW": 9,
    "NONFINITE": 10,
    "MARGIN": 11,
}

INVALIDATING = ("SINGULAR", "FEW", "GAP", "ABORTED", "NONFINITE")


def status_word(names):
    word = 0
    for name in names:
        word |= 1 << STATUS_BITS[name]
    return word


def status_names(word):
    return [name for name, bit in STATUS_BITS.items() if (word >> bit) & 1]


_MODULE = []
_DOCUMENT = []


def assembler():
    # Import the direction solve assembler once
    if not _MODULE:
        path = pathlib.Path(__file__).resolve().parents[3] / "scripts" / "lv_usbl_dir_asm.py"
        if not path.exists():
            raise FileNotFoundError(f"{path.name} is missing, so the direction program is unknown")
        spec = importlib.util.spec_from_file_location("lv_usbl_dir_asm", path)
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
        _MODULE.append(module)
    return _MODULE[0]


def operation_list():
    if not _DOCUMENT:
        document = assembler().ops()
        if document.get("format") != "lv_usbl_dir operation list 1":
            raise ValueError(f"unknown operation list format {document.get('format')!r}")
        _DOCUMENT.append(document)
    return _DOCUMENT[0]


class Bank:
    """The shadowed registers of one bank, with the static and live values that a solve reads."""

    def __init__(self, number, elements, sound_speed, mask, planar=False, below=False, trim=None,
                 aperture=0):
        self.number = number
        self.elements = [[int(v) for v in entry] for entry in elements]
        self.sound_speed = int(sound_speed)
        self.mask = int(mask)
        self.planar = bool(planar)
        self.below = bool(below)
        self.trim = list(trim or [0] * CHANNELS)
        self.aperture = int(aperture)

    @classmethod
    def from_dict(cls, number, values):
        return cls(number, values["elements"], values["sound_speed"], values["mask"], values.get("planar", False),
                   values.get("below", False), values.get("trim"), values.get("aperture", 0))

    def to_dict(self):
        return {"number": self.number, "elements": self.elements, "sound_speed": self.sound_speed,
                "mask": self.mask, "planar": self.planar, "below": self.below, "trim": self.trim,
                "aperture": self.aperture}


def ext_source(job, bank, nco_fword, limits, document):
    constants = {entry["index"]: int(entry["bits"], 16) for entry in document["constants"]}
    ref = job["ref_ch"]

    def slot_channel(index):
        if index >= CHANNELS:
            return None
        ch = (ref + index) % CHANNELS
        return ch if (job["mask"] >> ch) & 1 else None

    def value(kind, index):
        if kind == "NONE":
            return 0
        if kind == "CONST":
            return constants[index]
        if kind == "COUNT":
            return job["count"]
        if kind == "SPEED":
            return bank.sound_speed
        if kind == "NCO":
            return solver.wrap32(nco_fword)
        if kind == "PLANAR":
            return 1 if bank.planar else 0
        if kind == "SIDE":
            return -1 if bank.below else 1
        if kind == "RESIDUAL_LIMIT":
            return limits["residual"] & MASK32
        if kind == "NORM_LIMIT":
            return limits["norm"] & MASK32
        ch = slot_channel(index)
        if ch is None:
            return 0
        if kind in ("REL_X", "REL_Y", "REL_Z"):
            if kind == "REL_Z" and bank.planar:
                return 0
            axis = "XYZ".index(kind[-1])
            return solver.wrap32(bank.elements[ch][axis] - bank.elements[ref][axis])
        if kind == "FINE":
            return solver.wrap32(job["fine"][ch])
        raise ValueError(f"unknown ext kind {kind}")

    return value


def default_limits():
    return {"residual": RESIDUAL_LIMIT_DEFAULT, "norm": NORM_LIMIT_DEFAULT}


def solve_binary32(job, bank, nco_fword, limits=None, document=None):
    document = document or operation_list()
    engine = solver.run_program(document, ext_source(job, bank, nco_fword, limits or default_limits(), document))
    out = {key: engine.regs[register] for key, register in document["result_regs"].items()}
    out["preds"] = {key: bool(engine.preds[index]) for key, index in document["preds"].items()}
    return out


def solve_trace(job, bank, nco_fword, limits=None):
    """Every engine issue of one direction solve, in issue order, with cycles from the job's acceptance."""
    if job.get("aborted"):
        return []
    document = operation_list()
    entries = []
    solver.run_program(document, ext_source(job, bank, nco_fword, limits or default_limits(), document),
                       trace=entries)
    offset = document["issue_offset"]
    for entry in entries:
        entry["cycle"] = entry["program_cycle"] + offset
    return entries


def few_limit(planar):
    return 3 if planar else 4


def build_record(job, bank, nco_fword, limits=None, late=False):
    """The record that the direction solve hands to the queue, before its sequence number."""
    names = set()
    for key, name in (("gap", "GAP"), ("aborted", "ABORTED"), ("duplicate", "DUPLICATE"), ("few", "FEW"),
                      ("overflow", "CAND_OVERFLOW"), ("margin", "MARGIN")):
        if job.get(key):
            names.add(name)
    if job["count"] < few_limit(bank.planar):
        names.add("FEW")
    entry = {key: job[key] for key in ("code", "ref_ch", "mask", "count", "t_ref")}
    entry["bank"] = bank.number
    entry["planar"] = int(bank.planar)
    entry["fine"] = [int(v) for v in job["fine"]]
    values = {"ux": QNAN, "uy": QNAN, "uz": QNAN, "rho": QNAN}
    preds = {}
    if not job["aborted"]:
        solved = solve_binary32(job, bank, nco_fword, limits)
        preds = solved["preds"]
        if preds["singular"]:
            names.add("SINGULAR")
        if preds["nonfinite"]:
            names.add("NONFINITE")
        values = {key: solved[key] for key in values}
    if late:
        names.add("LATE")
    if not names.intersection(INVALIDATING):
        names.add("VALID")
        if bank.planar and preds.get("clamped"):
            names.add("CLAMPED")
        if preds.get("residual"):
            names.add("RESIDUAL")
    else:
        values = {key: QNAN for key in values}
    entry.update(values)
    entry["status"] = status_word(names)
    return entry


def pack(entry, sequence):
    words = [entry["ux"], entry["uy"], entry["uz"], entry["rho"]]
    return record.pack_beats(entry, sequence, words, entry["fine"], planar=entry["planar"])


def unpack(beats):
    fields, words, fine = record.unpack_beats(beats, planar=True)
    fields.update(zip(("ux", "uy", "uz", "rho"), words))
    fields["fine"] = fine
    fields["reserved"] = beats[1] >> 60
    return fields


def direction_of(entry):
    return [solver.bits_to_float(entry[key]) for key in ("ux", "uy", "uz")]


def angle_deg(a, b):
    a = np.asarray(a, dtype=float)
    b = np.asarray(b, dtype=float)
    norms = float(np.linalg.norm(a) * np.linalg.norm(b))
    if not norms or not np.all(np.isfinite(a)):
        return float("inf")
    # Take the angle from the cross and dot products, which keeps its precision near zero
    return math.degrees(math.atan2(float(np.linalg.norm(np.cross(a, b))), float(np.dot(a, b))))
