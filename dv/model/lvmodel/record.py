# Fix record layout

import pathlib
import string

QNAN = 0x7FC00000
BEATS = 8
MASK32 = 0xFFFFFFFF
HEX_DIGITS = frozenset(string.hexdigits)

STATUS_BITS = {
    "VALID": 0,
    "SINGULAR": 1,
    "NEG_RADICAND": 2,
    "FEW": 3,
    "DIVERGED": 4,
    "GAP": 5,
    "ABORTED": 6,
    "DUPLICATE": 7,
    "LATE": 8,
    "CAND_OVERFLOW": 9,
    "NONFINITE": 10,
    "AMBIGUOUS": 11,
}

INVALIDATING = ("SINGULAR", "FEW", "GAP", "ABORTED", "NONFINITE")


def status_word(names):
    word = 0
    for name in names:
        word |= 1 << STATUS_BITS[name]
    return word


def status_names(word):
    return [name for name, bit in STATUS_BITS.items() if (word >> bit) & 1]


def finish_status(flags):
    # Set VALID from the invalidating flags
    names = set(flags)
    names.discard("VALID")
    if not names.intersection(INVALIDATING):
        names.add("VALID")
    return status_word(names)


def pack_beats(entry, sequence, words, tail, planar=0):
    # Pack the header, t_ref, four result words and eight per-channel words of a record
    beat0 = (entry["status"] & 0xFFF) | (entry["count"] & 0xF) << 12 | (entry["code"] & 0x7) << 16
    beat0 |= (entry["bank"] & 1) << 19 | (entry["ref_ch"] & 0x7) << 20 | (planar & 1) << 23
    beat0 |= (entry["mask"] & 0xFF) << 24 | (sequence & MASK32) << 32
    beat1 = entry["t_ref"] & ((1 << 60) - 1)
    beat2 = (words[0] & MASK32) | (words[1] & MASK32) << 32
    beat3 = (words[2] & MASK32) | (words[3] & MASK32) << 32
    tail = [value & MASK32 for value in tail] + [0] * (8 - len(tail))
    beats = [beat0, beat1, beat2, beat3]
    for pair in range(4):
        beats.append(tail[2 * pair] | tail[2 * pair + 1] << 32)
    return beats


def unpack_beats(beats, planar=False):
    # Give the header fields, the four result words and the signed per-channel words
    beat0 = beats[0]
    tail = []
    for pair in range(4):
        for half in range(2):
            value = (beats[4 + pair] >> (32 * half)) & MASK32
            tail.append(value - (1 << 32) if value >> 31 else value)
    fields = {
        "status": beat0 & 0xFFF,
        "count": (beat0 >> 12) & 0xF,
        "code": (beat0 >> 16) & 0x7,
        "bank": (beat0 >> 19) & 1,
        "ref_ch": (beat0 >> 20) & 0x7,
    }
    if planar:
        fields["planar"] = (beat0 >> 23) & 1
    fields.update({
        "mask": (beat0 >> 24) & 0xFF,
        "sequence": beat0 >> 32,
        "t_ref": beats[1] & ((1 << 60) - 1),
    })
    words = [beats[2] & MASK32, beats[2] >> 32, beats[3] & MASK32, beats[3] >> 32]
    return fields, words, tail


def pack(record, sequence):
    if record["status"] & 1:
        words = [record["x"], record["y"], record["z"], record["range"]]
    else:
        words = [QNAN] * 4
    return pack_beats(record, sequence, words, record["dt"])


def unpack(beats):
    fields, words, dt = unpack_beats(beats)
    fields.update(zip(("x", "y", "z", "range"), words))
    fields["dt"] = dt
    return fields


def read_beats(path):
    values = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text:
                continue
            if len(text) != 16 or any(char not in HEX_DIGITS for char in text):
                raise ValueError(f"{pathlib.Path(path).name} line {number} is not a 64-bit hex beat: {text[:40]!r}")
            values.append(int(text, 16))
    return values


def write_beats(path, records):
    with open(path, "w") as handle:
        for beats in records:
            for beat in beats:
                handle.write(f"{beat:016x}\n")


def split_cuts(beats, cuts):
    # Set apart the records that a reset cut, each given by its number among the records offered and
    # the beats taken before the reset. The order lists each record's place among the whole ones, or None.
    taken = {int(cut["record"]): int(cut["beats"]) for cut in cuts or []}
    whole = []
    parts = {}
    order = []
    position = 0
    number = 0
    while position < len(beats):
        if number in taken:
            parts[number] = beats[position:position + taken[number]]
            position += taken[number]
            order.append(None)
        else:
            order.append(len(whole) // BEATS)
            whole.extend(beats[position:position + BEATS])
            position += BEATS
        number += 1
    return whole, parts, order


def read_offered(path, cuts):
    # Decode every record offered, with None for one cut by a reset
    beats = read_beats(path) if pathlib.Path(path).exists() else []
    whole, _, order = split_cuts(beats, cuts)
    out = []
    for entry in order:
        start = None if entry is None else entry * BEATS
        if start is None or start + BEATS > len(whole):
            out.append(None)
        else:
            out.append(unpack(whole[start:start + BEATS]))
    return out
