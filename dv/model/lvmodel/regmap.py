# Register map cases and interrupt checks

import json
import pathlib

from . import cases, record

FULL = 0xFFFFFFFF
STATIC = "static"
LIVE = "live"
SHADOW = "shadow"
READ_ONLY = "ro"

REG_IRQ_ENABLE = 0x014
REG_IRQ_THRESHOLD = 0x018
REG_VERSION = 0x01C

# Release 1.0, major in [15:8] and minor in [7:0]
RELEASE_MAJOR = 1
RELEASE_MINOR = 0
VERSION = RELEASE_MAJOR << 8 | RELEASE_MINOR

IRQ_QUEUE = 1 << 0
IRQ_ALL = 0x3F
CTRL_RUN = 1 << 0
CTRL_COMMIT = 1 << 1
CHIP_WORDS = 16
CNT_STOPPED = 1
CNT_LATE = 8
COUNTER_COUNT = 9
EPOCHS = 16
RESET_CYCLES = 16

# Wait before reading counters, because a frame is counted some cycles after its handshake
COUNTER_SETTLE_CYCLES = 5000
# Frames after which FRAMES is read as soon as the frame is accepted; the read's setup phase then
# comes two cycles after the handshake
COUNT_PROBES = (8, 12)

# Writes of these registers have side effects, so they get their own steps
SPECIAL = {"CTRL", "IRQ_STATUS"}


class Register:
    def __init__(self, name, address, kind, reset, mask):
        self.name = name
        self.address = address
        self.kind = kind
        self.reset = reset
        self.mask = mask


def register_table():
    table = [
        Register("ID", cases.REG_ID, READ_ONLY, cases.BLOCK_ID, FULL),
        Register("CTRL", cases.REG_CTRL, LIVE, 0, CTRL_RUN),
        Register("STATUS", cases.REG_STATUS, READ_ONLY, 0, FULL),
        Register("CODE_EN", cases.REG_CODE_EN, LIVE, 0, (1 << cases.CODES) - 1),
        Register("IRQ_STATUS", cases.REG_IRQ_STATUS, "w1c", 0, IRQ_ALL),
        Register("IRQ_ENABLE", REG_IRQ_ENABLE, LIVE, 0, IRQ_ALL),
        Register("IRQ_THRESHOLD", REG_IRQ_THRESHOLD, LIVE, 1, 0x1F),
        Register("VERSION", REG_VERSION, READ_ONLY, VERSION, FULL),
        Register("NCO_FWORD", cases.REG_NCO_FWORD, STATIC, 0, FULL),
        Register("DDC_SHIFT", cases.REG_DDC_SHIFT, STATIC, 17, 0x1F),
        Register("W_DET", cases.REG_W_DET, STATIC, 384, 0xFFF),
        Register("HOLDOFF", cases.REG_HOLDOFF, STATIC, 2428, 0xFFFF),
        Register("CFAR_ALPHA", cases.REG_CFAR_ALPHA, LIVE, 2048, 0xFFFF),
        Register("CFAR_FLOOR", cases.REG_CFAR_FLOOR, LIVE, 0, 0x3FFFFF),
        Register("GATE_SHIFT", cases.REG_GATE_SHIFT, LIVE, 4, 0x3F),
    ]
    for code in range(cases.CODES):
        table.append(Register(f"CODE_LEN{code}", cases.REG_CODE_LEN + 4 * code, STATIC, 0, 0x1FF))
    for ch in range(cases.CHANNELS):
        table.append(Register(f"CABLE_DELAY{ch}", cases.REG_CABLE_DELAY + 4 * ch, STATIC, 0, 0xFFFFF))
    for axis, base in (("X", cases.REG_GEOM_X), ("Y", cases.REG_GEOM_Y), ("Z", cases.REG_GEOM_Z)):
        for ch in range(cases.CHANNELS):
            table.append(Register(f"GEOM_{axis}{ch}", base + 4 * ch, SHADOW, 0, FULL))
    table.append(Register("SOUND_SPEED", cases.REG_SOUND_SPEED, SHADOW, 0, 0x7FFFFFF))
    table.append(Register("APERTURE", cases.REG_APERTURE, SHADOW, 0, 0x7FFFFFF))
    for slot in range(COUNTER_COUNT):
        table.append(Register(f"COUNTER{slot}", cases.REG_COUNTERS + 4 * slot, READ_ONLY, 0, FULL))
    for code in range(cases.CODES):
        for word in range(CHIP_WORDS):
            address = cases.REG_CODE_CHIPS + 64 * code + 4 * word
            table.append(Register(f"CODE_CHIPS{code}_{word}", address, STATIC, 0, FULL))
    return table


def unmapped_addresses(table):
    # Holes between registers, the first word past each array, the top word, and unaligned offsets
    mapped = {entry.address for entry in table}
    holes = [0x03C, 0x0E8, 0x0FC, 0x124, 0x200, 0x3FC, 0x600, 0x800, 0xFFC]
    holes = [address for address in holes if address not in mapped]
    unaligned = [0x001, 0x002, 0x003, 0x005, 0x00A, 0x013, 0x021, 0x082, 0x0E7, 0x101, 0x402, 0x5FF]
    return holes + unaligned


def merge_strobe(old, data, strobe):
    value = old
    for byte in range(4):
        if (strobe >> byte) & 1:
            lane = 0xFF << (8 * byte)
            value = (value & ~lane) | (data & lane)
    return value & FULL


def pattern(address):
    # A value that differs at every address, so an aliased write shows up on read-back
    return (address * 0x9E3779B1 + 0x5A5A0F0F) & FULL


class Script:
    def __init__(self):
        self.lines = []
        self.after = 0

    def write(self, address, value):
        self.lines.append(f"{self.after} W {address:03x} {value & FULL:08x}")

    def strobe(self, address, value, strobe):
        self.lines.append(f"{self.after} S {address:03x} {value & FULL:08x} {strobe:x}")

    def refused_write(self, address, value, strobe=0xF):
        self.lines.append(f"{self.after} E {address:03x} {value & FULL:08x} {strobe:x}")

    def refused_read(self, address):
        self.lines.append(f"{self.after} F {address:03x}")

    def read(self, address, value, mask=FULL):
        self.lines.append(f"{self.after} R {address:03x} {value & FULL:08x} {mask & FULL:08x}")

    def irq(self, level):
        # The irq output is registered, so it shows a change one cycle later
        self.lines.append(f"{self.after} I 1")
        self.lines.append(f"{self.after} Q {int(bool(level))}")

    def poll(self):
        self.lines.append(f"{self.after} P")

    def idle(self, cycles):
        self.lines.append(f"{self.after} I {cycles}")

    def reset(self, cycles):
        self.lines.append(f"{self.after} X {cycles}")


def status_word(run, bank, epoch, pending=0, records=0):
    return (run | pending << 1 | bank << cases.STATUS_BANK_SHIFT | records << 8
            | epoch << cases.STATUS_EPOCH_SHIFT)


def map_script(frames_running, frames_stopped):
    table = register_table()
    by_name = {entry.name: entry for entry in table}
    writable = [entry for entry in table if entry.kind in (STATIC, LIVE, SHADOW) and entry.name not in SPECIAL]
    static = [entry for entry in table if entry.kind == STATIC]
    read_only = [entry for entry in table if entry.kind == READ_ONLY]
    script = Script()
    value = {entry.address: entry.reset for entry in table}

    def put(entry, data):
        script.write(entry.address, data)
        value[entry.address] = data & entry.mask

    def check(entry):
        script.read(entry.address, value[entry.address])

    # Check reset values, unused bits included
    for entry in table:
        check(entry)
    script.irq(0)

    # Write all ones, all zeros and walking ones
    for entry in writable:
        for data in [FULL, 0] + [1 << bit for bit in range(32)]:
            if entry.kind == STATIC and entry.name.startswith("CODE_CHIPS") and data not in (FULL, 0):
                continue
            put(entry, data)
            check(entry)

    # Write a different value everywhere, then read it all back
    for entry in writable:
        put(entry, pattern(entry.address))
    for entry in table:
        if entry.name not in SPECIAL:
            check(entry)

    # Commit three times, the first into bank 1
    bank = 0
    check(by_name["CTRL"])
    for _ in range(3):
        script.write(cases.REG_CTRL, CTRL_COMMIT)
        script.poll()
        bank ^= 1
        script.read(cases.REG_STATUS, status_word(0, bank, 0))
        check(by_name["CTRL"])
    for name in ("GEOM_X0", "GEOM_Z7", "SOUND_SPEED", "APERTURE"):
        check(by_name[name])

    # Write bytes under strobes
    for name, strobes in (("NCO_FWORD", (0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0)), ("CFAR_FLOOR", (0x4, 0x3, 0x8)),
                          ("CABLE_DELAY3", (0x4, 0x1)), ("GEOM_Y5", (0x8, 0x6)), ("CODE_CHIPS2_7", (0x2, 0xC)),
                          ("IRQ_ENABLE", (0x0, 0xE)), ("HOLDOFF", (0x2, 0x1)), ("APERTURE", (0x8, 0x4))):
        entry = by_name[name]
        put(entry, 0x11223344)
        for strobe in strobes:
            data = 0xA5C30F96 ^ (strobe * 0x01010101)
            script.strobe(entry.address, data, strobe)
            value[entry.address] = merge_strobe(value[entry.address], data, strobe) & entry.mask
            check(entry)
    put(by_name["IRQ_ENABLE"], 0)

    # Keep RUN and COMMIT off under strobes that miss byte 0
    script.strobe(cases.REG_CTRL, CTRL_RUN | CTRL_COMMIT, 0xE)
    script.read(cases.REG_STATUS, status_word(0, bank, 0))

    # Raise SLVERR by refused accesses and clear it by writing 1
    put(by_name["IRQ_THRESHOLD"], 1)
    script.read(cases.REG_IRQ_STATUS, 0)
    script.refused_read(0x03C)
    script.read(cases.REG_IRQ_STATUS, cases.IRQ_SLVERR)
    script.irq(0)
    put(by_name["IRQ_ENABLE"], cases.IRQ_SLVERR)
    script.irq(1)
    put(by_name["IRQ_ENABLE"], IRQ_ALL & ~cases.IRQ_SLVERR)
    script.irq(0)
    put(by_name["IRQ_ENABLE"], cases.IRQ_SLVERR)
    script.irq(1)
    for data, strobe in ((0, 0xF), (IRQ_ALL & ~cases.IRQ_SLVERR, 0xF), (cases.IRQ_SLVERR, 0xE)):
        script.strobe(cases.REG_IRQ_STATUS, data, strobe)
        script.read(cases.REG_IRQ_STATUS, cases.IRQ_SLVERR)
        script.irq(1)
    script.write(cases.REG_IRQ_STATUS, cases.IRQ_SLVERR)
    script.read(cases.REG_IRQ_STATUS, 0)
    script.irq(0)
    script.refused_write(cases.REG_ID, 0)
    script.read(cases.REG_IRQ_STATUS, cases.IRQ_SLVERR)
    script.irq(1)
    script.write(cases.REG_IRQ_STATUS, IRQ_ALL)
    script.read(cases.REG_IRQ_STATUS, 0)
    script.irq(0)

    # With a threshold of 0 an empty queue already meets it
    put(by_name["IRQ_ENABLE"], IRQ_QUEUE)
    put(by_name["IRQ_THRESHOLD"], 0)
    script.read(cases.REG_IRQ_STATUS, IRQ_QUEUE)
    script.irq(1)
    put(by_name["IRQ_THRESHOLD"], 1)
    script.read(cases.REG_IRQ_STATUS, 0)
    script.irq(0)
    put(by_name["IRQ_ENABLE"], 0)

    # Load a quiet configuration before RUN, because static registers are locked afterwards
    put(by_name["CODE_EN"], 0)
    for entry in static:
        put(entry, entry.reset)
    for code in range(cases.CODES):
        put(by_name[f"CODE_LEN{code}"], 63)

    # Raise RUN and check the static lock
    script.write(cases.REG_CTRL, CTRL_RUN)
    epoch = 1
    script.read(cases.REG_STATUS, status_word(1, bank, epoch))
    script.read(cases.REG_CTRL, CTRL_RUN)
    for entry in static:
        script.refused_write(entry.address, ~value[entry.address])
        check(entry)
    for entry in static[::9]:
        script.refused_write(entry.address, ~value[entry.address], 0x2)
        check(entry)

    # Write live and shadowed registers while running
    for name in ("CFAR_ALPHA", "CFAR_FLOOR", "GATE_SHIFT", "IRQ_THRESHOLD", "GEOM_X0", "GEOM_Y7", "SOUND_SPEED",
                 "APERTURE"):
        entry = by_name[name]
        put(entry, pattern(entry.address) ^ 0x00FF00FF)
        check(entry)
    put(by_name["IRQ_THRESHOLD"], 1)

    # Refuse writes to read-only registers and every access to unmapped addresses
    value[cases.REG_STATUS] = status_word(1, bank, epoch)
    for entry in read_only:
        script.refused_write(entry.address, ~value[entry.address])
        check(entry)
    for address in unmapped_addresses(table):
        script.refused_read(address)
        script.refused_write(address, FULL)
    script.read(cases.REG_IRQ_STATUS, cases.IRQ_SLVERR)
    script.write(cases.REG_IRQ_STATUS, cases.IRQ_SLVERR)
    script.read(cases.REG_IRQ_STATUS, 0)

    # Commit while running
    script.write(cases.REG_CTRL, CTRL_RUN | CTRL_COMMIT)
    script.poll()
    bank ^= 1
    script.read(cases.REG_STATUS, status_word(1, bank, epoch))
    script.read(cases.REG_CTRL, CTRL_RUN)

    # Read FRAMES right after a handshake, which must miss that frame and hold the one before it
    for probe in (frame for frame in COUNT_PROBES if frame < frames_running):
        script.after = probe
        script.read(cases.REG_COUNTERS + 4 * cases.CNT_FRAMES, probe - 1)
        script.idle(COUNTER_SETTLE_CYCLES)
        script.read(cases.REG_COUNTERS + 4 * cases.CNT_FRAMES, probe)

    # Count frames while running
    script.after = frames_running
    script.idle(COUNTER_SETTLE_CYCLES)
    counters = {cases.CNT_FRAMES: frames_running, CNT_STOPPED: 0, cases.CNT_STALE: 0, cases.CNT_WRAPS: 0,
                cases.CNT_ARR_DROPPED: 0, cases.CNT_DUPLICATES: 0, cases.CNT_RECORDS: 0, CNT_LATE: 0}
    for slot, count in counters.items():
        script.read(cases.REG_COUNTERS + 4 * slot, count)
    script.write(cases.REG_CTRL, 0)
    script.read(cases.REG_STATUS, status_word(0, bank, epoch))

    # Count frames while stopped, once the block has drained
    script.after = frames_running + frames_stopped
    script.read(cases.REG_COUNTERS + 4 * CNT_STOPPED, frames_stopped)

    # Whether the first frame after RUN rises raises GAP is not stated, so that bit is left out
    script.read(cases.REG_IRQ_STATUS, 0, IRQ_ALL & ~cases.IRQ_GAP)

    # Raise RUN until the epoch wraps to 0
    for _ in range(EPOCHS - 1):
        script.write(cases.REG_CTRL, CTRL_RUN)
        script.write(cases.REG_CTRL, 0)
        epoch = (epoch + 1) % EPOCHS
    script.read(cases.REG_STATUS, status_word(0, bank, epoch))

    # Reset, then check every reset value from the first cycle after it
    script.reset(RESET_CYCLES)
    for entry in table:
        script.read(entry.address, entry.reset)
    script.irq(0)
    return script.lines


def build(name, definition, out_dir):
    out = pathlib.Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)
    running = int(definition.get("frames_running", 16))
    stopped = int(definition.get("frames_stopped", 8))
    frames = running + stopped
    start = int(definition.get("start_index", 0))
    print(f"writing the register map script, {frames} quiet frames", flush=True)

    lines = map_script(running, stopped)
    indices = [start + position for position in range(frames)]
    samples = [[0] * cases.CHANNELS for _ in range(frames)]
    cases.write_frames(out / "frames.hex", indices, samples)
    (out / "apb.txt").write_text("\n".join(lines) + "\n")
    record.write_beats(out / "expected.hex", [])
    # Give the register map case the default pacing and sink, whatever its definition holds
    cases.write_settings(out / "case.txt", {}, frames, 0, int(definition.get("seed", 1)), 0)
    (out / "truth.json").write_text(json.dumps({"pings": []}))
    model = {
        "case": name,
        "geometry": [[0, 0, 0]] * cases.CHANNELS,
        "sound_speed": 0,
        "scale": 0,
        "channels": cases.CHANNELS,
        "expect": {"status": ["VALID"], "mask": None, "arrival_us": None, "fix_mm": None, "records": []},
        "segments": [0, 0],
        "records": [],
    }
    (out / "model.json").write_text(json.dumps(model, indent=1))
    kinds = {}
    for line in lines:
        kinds[line.split()[1]] = kinds.get(line.split()[1], 0) + 1
    summary = ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items()))
    print(f"wrote {out}: {len(lines)} script lines ({summary})", flush=True)
    return 0


# Interrupt checks inside a timeline case

STICKY_SETTLE_FRAMES = 8
# Checks stay clear of closes by this many frames, so no release is in doubt
CLOSE_CLEAR_FRAMES = 30
RELEASE_CHECK_FRAMES = 4
RELEASE_WAIT_CYCLES = 30000
STATUS_RECORDS_SHIFT = 8
STATUS_RECORDS_MASK = 0x1F << STATUS_RECORDS_SHIFT
STICKY_CHECKED = cases.IRQ_STALE | cases.IRQ_GAP | cases.IRQ_LATE | cases.IRQ_SLVERR
# DROP is left out, because cross-correlation of overlapping codes may drop arrivals at any time
CHECKED = IRQ_QUEUE | STICKY_CHECKED


def merge_lines(lines, extra):
    # Place each extra line after every existing line due at or before its frame
    out = list(lines)
    for line in extra:
        after = int(line.split()[0])
        spot = len(out)
        while spot > 0 and int(out[spot - 1].split()[0]) > after:
            spot -= 1
        out.insert(spot, line)
    return out


def queue_lines(settings, segment, frames):
    """Interrupt checks for a case whose sink is held off until the block has drained."""
    ingest = segment.front.ingest
    positions = segment.front.positions
    closes = sorted(job["position"] for job in segment.jobs)
    clear_frame = int(settings["clear_frame"])
    problems = []
    script = Script()

    # Enable QUEUE, STALE and GAP with a threshold of one record
    script.write(REG_IRQ_THRESHOLD, 1)
    script.write(REG_IRQ_ENABLE, IRQ_QUEUE | cases.IRQ_STALE | cases.IRQ_GAP)
    script.read(cases.REG_IRQ_STATUS, 0, CHECKED)
    script.irq(0)

    # Clear what the first frames of the run may have raised
    script.after = clear_frame
    script.write(cases.REG_IRQ_STATUS, IRQ_ALL)
    script.read(cases.REG_IRQ_STATUS, 0, CHECKED)
    script.irq(0)

    # Check each stale frame and gap, then clear it with a write of 1
    events = [(positions[p], cases.IRQ_STALE) for p in ingest.stale]
    events += [(positions[p], cases.IRQ_GAP) for p in ingest.gaps]
    events = sorted(e for e in events if e[0] > clear_frame + STICKY_SETTLE_FRAMES)
    for position, cause in events:
        frame = position + STICKY_SETTLE_FRAMES
        if any(frame - CLOSE_CLEAR_FRAMES <= close <= frame for close in closes):
            problems.append(f"sticky check at frame {frame} is too near a close")
        if any(other != position and position <= other <= frame for other, _ in events):
            problems.append(f"sticky events at frames {position} and later fall inside one check")
        other = (cases.IRQ_STALE | cases.IRQ_GAP) & ~cause
        script.after = frame
        script.irq(1)
        script.read(cases.REG_IRQ_STATUS, cause, CHECKED)
        script.write(cases.REG_IRQ_STATUS, 0)
        script.read(cases.REG_IRQ_STATUS, cause, CHECKED)
        script.write(cases.REG_IRQ_STATUS, other | IRQ_QUEUE)
        script.read(cases.REG_IRQ_STATUS, cause, CHECKED)
        script.write(cases.REG_IRQ_STATUS, cause)
        script.read(cases.REG_IRQ_STATUS, 0, CHECKED)
        script.irq(0)

    # Group closes that fall together and check the queue before and after their release
    groups = []
    for close in closes:
        if groups and close - groups[-1][-1] <= CLOSE_CLEAR_FRAMES:
            groups[-1].append(close)
        else:
            groups.append([close])
    released = 0
    for group in groups:
        last = group[-1]
        later = [close for close in closes if close > last]
        if later and later[0] - last <= CLOSE_CLEAR_FRAMES + RELEASE_CHECK_FRAMES:
            problems.append(f"the close at frame {later[0]} is too near the group closing at {last}")
        if group[-1] - group[0] > CLOSE_CLEAR_FRAMES:
            problems.append(f"closes from frame {group[0]} to {last} are too far apart to check together")
        script.after = last + RELEASE_CHECK_FRAMES
        if script.after >= frames:
            break

        # No record of the group is released yet
        script.write(REG_IRQ_THRESHOLD, released + 1)
        script.read(cases.REG_IRQ_STATUS, 0, IRQ_QUEUE)
        script.irq(0)

        # Once T_FIX has passed, every record of the group is released and waits for the sink
        script.idle(RELEASE_WAIT_CYCLES)
        released += len(group)
        script.read(cases.REG_IRQ_STATUS, IRQ_QUEUE, IRQ_QUEUE)
        script.irq(1)
        script.write(REG_IRQ_THRESHOLD, released)
        script.irq(1)
        script.write(cases.REG_IRQ_STATUS, IRQ_QUEUE)
        script.read(cases.REG_IRQ_STATUS, IRQ_QUEUE, IRQ_QUEUE)
        script.write(REG_IRQ_THRESHOLD, released + 1)
        script.read(cases.REG_IRQ_STATUS, 0, IRQ_QUEUE)
        script.irq(0)

    # After the drain every record waits in the queue
    total = len(closes)
    script.after = frames
    script.read(cases.REG_STATUS, total << STATUS_RECORDS_SHIFT, STATUS_RECORDS_MASK)
    script.write(REG_IRQ_THRESHOLD, total)
    script.read(cases.REG_IRQ_STATUS, IRQ_QUEUE, CHECKED)
    script.irq(1)
    script.write(REG_IRQ_THRESHOLD, total + 1)
    script.irq(0)
    script.write(REG_IRQ_THRESHOLD, 1)
    script.irq(1)
    script.write(REG_IRQ_ENABLE, IRQ_ALL & ~IRQ_QUEUE)
    script.irq(0)
    script.write(REG_IRQ_ENABLE, IRQ_QUEUE)
    script.irq(1)

    # The sink takes every record, which empties the queue
    script.lines.append(f"{frames} D {total}")
    script.read(cases.REG_STATUS, 0, STATUS_RECORDS_MASK)
    script.read(cases.REG_IRQ_STATUS, 0, CHECKED)
    script.irq(0)
    return script.lines, problems
