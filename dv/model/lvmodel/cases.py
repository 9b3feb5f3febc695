# Top-level case builder

import argparse
import json
import pathlib
import sys

import numpy as np

from . import assoc, frontend, record, signal, solver, trace

REPO = pathlib.Path(__file__).resolve().parents[3]
CASES = REPO / "dv" / "tests" / "cases"

BLOCK_ID = 0x4C565444
CODES = 8
CHANNELS = 8
# The first commit fills the bank that is not current after reset
FIRST_BANK = 1
TAIL_FRAMES = 256
CLOSE_MARGIN_FRAMES = 64
DRAIN_CYCLES = 40000
# The testbench watchdog allows this many cycles a frame before the drain time
WATCHDOG_FRAME_CYCLES = 800

REG_ID = 0x000
REG_CTRL = 0x004
REG_STATUS = 0x008
REG_CODE_EN = 0x00C
REG_IRQ_STATUS = 0x010
REG_NCO_FWORD = 0x020
REG_DDC_SHIFT = 0x024
REG_W_DET = 0x028
REG_HOLDOFF = 0x02C
REG_CFAR_ALPHA = 0x030
REG_CFAR_FLOOR = 0x034
REG_GATE_SHIFT = 0x038
REG_CODE_LEN = 0x040
REG_CABLE_DELAY = 0x060
REG_GEOM_X = 0x080
REG_GEOM_Y = 0x0A0
REG_GEOM_Z = 0x0C0
REG_SOUND_SPEED = 0x0E0
REG_APERTURE = 0x0E4
REG_COUNTERS = 0x100
REG_CODE_CHIPS = 0x400

CNT_FRAMES = 0
CNT_GAPS = 2
CNT_STALE = 3
CNT_WRAPS = 4
CNT_ARR_DROPPED = 5
CNT_DUPLICATES = 6
CNT_RECORDS = 7

IRQ_STALE = 1 << 1
IRQ_GAP = 1 << 2
IRQ_LATE = 1 << 3
IRQ_DROP = 1 << 4
IRQ_SLVERR = 1 << 5
IRQ_STICKY = IRQ_STALE | IRQ_GAP | IRQ_LATE | IRQ_DROP | IRQ_SLVERR
CABLE_LIMIT = 1 << 20

STATUS_RUN = 1 << 0
STATUS_PENDING = 1 << 1
STATUS_BANK_SHIFT = 2
STATUS_EPOCH_SHIFT = 16
STATUS_EPOCH_MASK = 0xF << STATUS_EPOCH_SHIFT


def case_names():
    return sorted(path.stem for path in CASES.glob("*.json"))


def load_definition(name):
    path = CASES / f"{name}.json"
    if not path.exists():
        raise FileNotFoundError(f"no case definition {path.name}")
    return json.loads(path.read_text())


def make_config(definition, scene):
    registers = definition.get("registers", {})
    config = frontend.Config(CHANNELS, CODES)
    config.nco_fword = int(round(scene.carrier_hz / signal.SAMPLE_RATE * 2**32)) % 2**32
    config.ddc_shift = int(registers.get("ddc_shift", 17))
    config.cable = [scene.cable_register(ch) for ch in range(CHANNELS)]
    config.w_det = int(registers.get("w_det", 64))
    config.holdoff = int(registers.get("holdoff", 4 * 63 + 64))
    config.alpha = int(registers.get("cfar_alpha", 2048))
    floor = registers.get("cfar_floor", [1, 40])
    config.floor_mant = int(floor[0])
    config.floor_exp = int(floor[1])
    config.gate_shift = int(registers.get("gate_shift", 4))
    config.chips = [np.zeros(0, dtype=np.uint8)] * CODES
    for slot, chips in scene.codes.items():
        config.code_len[slot] = len(chips)
        config.chips[slot] = chips
    config.code_en = 0
    for slot in scene.codes:
        config.code_en |= 1 << slot
    config.code_en = int(definition.get("code_en", config.code_en))
    config.epoch = 1
    return config


def apb_lines(config, scene, frames, counters, irq=None):
    lines = []

    def write(address, value, after=0):
        lines.append(f"{after} W {address:03x} {value & 0xFFFFFFFF:08x}")

    def read(address, value, mask=0xFFFFFFFF, after=0):
        lines.append(f"{after} R {address:03x} {value & 0xFFFFFFFF:08x} {mask:08x}")

    # Check identity
    read(REG_ID, BLOCK_ID)

    # Write static registers
    write(REG_NCO_FWORD, config.nco_fword)
    write(REG_DDC_SHIFT, config.ddc_shift)
    write(REG_W_DET, config.w_det)
    write(REG_HOLDOFF, config.holdoff)
    write(REG_CFAR_ALPHA, config.alpha)
    write(REG_CFAR_FLOOR, config.floor_exp << 16 | config.floor_mant)
    write(REG_GATE_SHIFT, config.gate_shift)
    for code in range(CODES):
        if config.code_len[code]:
            write(REG_CODE_LEN + 4 * code, config.code_len[code])
    for ch in range(CHANNELS):
        write(REG_CABLE_DELAY + 4 * ch, config.cable[ch])

    # Load code chips
    for code in range(CODES):
        chips = config.chips[code]
        for word in range((len(chips) + 31) // 32):
            value = 0
            for bit, chip in enumerate(chips[32 * word:32 * word + 32]):
                value |= int(chip) << bit
            write(REG_CODE_CHIPS + 64 * code + 4 * word, value)

    # Write geometry and commit
    for ch in range(CHANNELS):
        write(REG_GEOM_X + 4 * ch, scene.geom[ch][0])
        write(REG_GEOM_Y + 4 * ch, scene.geom[ch][1])
        write(REG_GEOM_Z + 4 * ch, scene.geom[ch][2])
    write(REG_SOUND_SPEED, scene.sound_speed_reg)
    write(REG_APERTURE, scene.aperture_reg)
    write(REG_CTRL, 2)
    lines.append("0 P")
    committed = FIRST_BANK << STATUS_BANK_SHIFT
    read(REG_STATUS, committed, STATUS_PENDING | STATUS_RUN | 1 << STATUS_BANK_SHIFT | STATUS_EPOCH_MASK)

    # Enable codes and run
    write(REG_CODE_EN, config.code_en)
    write(REG_CTRL, 1)
    read(REG_STATUS, STATUS_RUN | config.epoch << STATUS_EPOCH_SHIFT, STATUS_RUN | STATUS_EPOCH_MASK)

    # Read counters at the end
    for slot, value in counters.items():
        read(REG_COUNTERS + 4 * slot, value, after=frames)
    if irq is not None:
        read(REG_IRQ_STATUS, irq[0], irq[1], after=frames)
    return lines


def solve_records(jobs, bank):
    records = []
    for number, job in enumerate(jobs):
        records.append(solver.build_record(job, bank))
        names = "|".join(record.status_names(records[-1]["status"]))
        print(f"  job {number} code {job['code']}: {names}", flush=True)
    return records


def provisional_frames(scene, config, bank):
    # Run past the latest close that the pings can cause, anchored on any channel
    last = 0.0
    for ping in scene.pings:
        first = float(np.max(scene.arrivals(ping))) - scene.start_index
        if ping.echo:
            first += float(ping.echo["delay_ms"]) * 1e-3 * signal.SAMPLE_RATE
        length = config.code_len[ping.code]
        margin = bank.window + 64 * length + 8 * config.w_det + 320
        last = max(last, first + margin)
    return int(last) + 2 * TAIL_FRAMES


def anchor_tags(messages):
    # The first arrival of each code opens its window
    anchors = {}
    for message in messages:
        if message["kind"] == "arrival" and message["code"] not in anchors:
            anchors[message["code"]] = message["tag"]
    return anchors


def place_tags(definition, scene, bank, messages):
    # Move a channel's tag by its CABLE_DELAY register alone, so the samples and the emission order stay
    anchors = anchor_tags(messages)
    tags = {}
    for message in messages:
        if message["kind"] == "arrival":
            tags.setdefault((message["code"], message["ch"]), message["tag"])
    wanted = {}
    for entry in definition.get("place_tags", []):
        code = int(entry.get("code", 0))
        ch = int(entry["ch"])
        if (code, ch) not in tags or code not in anchors:
            raise ValueError(f"code {code} channel {ch} gives no arrival to place")
        if entry.get("edge") == "high":
            offset = bank.window * frontend.FRAC + int(entry.get("beyond", 0))
        elif "shift" in entry:
            offset = frontend.tag_diff(tags[(code, ch)], anchors[code]) + int(entry["shift"] * frontend.FRAC)
        else:
            offset = int(entry["offset"])
        target = (anchors[code] + offset) % frontend.TAG_MOD
        change = frontend.tag_diff(tags[(code, ch)], target)
        register = scene.cable_register(ch) + change
        if not 0 <= register < CABLE_LIMIT:
            raise ValueError(f"channel {ch} needs CABLE_DELAY {register}, outside 0 to {CABLE_LIMIT - 1}")
        scene.register_offset[ch] += change
        wanted[(code, ch)] = offset
        print(f"  channel {ch} placed at anchor {offset:+d} by a register offset of {change:+d}", flush=True)
    return wanted


def run_front(definition, scene, indices, samples):
    config = make_config(definition, scene)
    print("running the front end", flush=True)
    front = frontend.FrontEnd(indices, samples, config)
    return config, front, front.messages()


def model_case(definition):
    scene = signal.Scene(definition)
    config = make_config(definition, scene)
    bank = assoc.Bank(FIRST_BANK, scene.geom, scene.aperture_reg, scene.sound_speed_reg)
    fixed_frames = definition.get("frames")
    if fixed_frames is None:
        scene.frame_count = provisional_frames(scene, config, bank)
    else:
        scene.frame_count = int(fixed_frames)

    print(f"synthesizing {scene.frame_count} frames, {len(scene.pings)} pings", flush=True)
    indices, samples = scene.synthesize()
    config, front, messages = run_front(definition, scene, indices, samples)

    # Place tags, then run again with the new registers and confirm where they landed
    if definition.get("place_tags"):
        print("placing tags", flush=True)
        wanted = place_tags(definition, scene, bank, messages)
        config, front, messages = run_front(definition, scene, indices, samples)
        anchors = anchor_tags(messages)
        for message in messages:
            key = (message.get("code"), message["ch"])
            if message["kind"] == "arrival" and key in wanted:
                landed = frontend.tag_diff(message["tag"], anchors[key[0]])
                if landed != wanted.pop(key):
                    raise ValueError(f"channel {key[1]} landed at anchor {landed:+d}")
        if wanted:
            raise ValueError(f"no arrival after placing {sorted(wanted)}")
    print("associating", flush=True)
    association = assoc.Association(config, bank)
    jobs = association.process(messages)
    last_close = max((job["position"] for job in jobs), default=0)
    if fixed_frames is None:
        frames = min(scene.frame_count, last_close + TAIL_FRAMES)
    else:
        frames = scene.frame_count
        if jobs and last_close > frames - CLOSE_MARGIN_FRAMES:
            raise ValueError(f"the last window closes at frame {last_close}, too near the end")
    open_windows = len(association.windows)
    if fixed_frames is None and open_windows:
        raise ValueError(f"{open_windows} windows are still open at the end of the frames")
    return {
        "scene": scene,
        "config": config,
        "bank": bank,
        "indices": indices[:frames],
        "samples": samples[:frames],
        "front": front,
        "messages": [m for m in messages if m["position"] < frames],
        "association": association,
        "jobs": jobs,
        "frames": frames,
    }


def write_frames(path, indices, samples):
    mask = (1 << 24) - 1
    with open(path, "w") as handle:
        for index, row in zip(indices, samples):
            fields = [f"{index:012x}"] + [f"{int(value) & mask:06x}" for value in row]
            handle.write(" ".join(fields) + "\n")


def arrival_errors(messages, truth):
    # Compare every emitted arrival with the nearest ping of its code
    out = []
    for message in messages:
        if message["kind"] != "arrival":
            continue
        best = None
        for ping in truth:
            if ping["code"] != message["code"]:
                continue
            error = signal.tag_error(message["tag"], ping["arrival"][message["ch"]])
            if best is None or abs(error) < abs(best):
                best = error
        if best is not None:
            out.append(best / signal.SAMPLE_RATE * 1e6)
    return out


def drain_cycles(definition, frames):
    # A case slower than the watchdog allows carries the difference in its drain time
    cycles = int(definition.get("drain_cycles", DRAIN_CYCLES))
    per_frame = int(definition.get("frame_cycles", WATCHDOG_FRAME_CYCLES))
    return cycles + frames * max(0, per_frame - WATCHDOG_FRAME_CYCLES)


def write_settings(path, definition, frames, records, seed, drain, cuts=()):
    # Write the testbench settings of a case, with its sink stalls and the beats taken before each cut
    settings = [
        ("frames", frames),
        ("records", records),
        ("pacing", definition.get("pacing", "fast")),
        ("drain_cycles", drain),
        ("sink_ready_pct", int(definition.get("sink_ready_pct", 100))),
        ("seed", seed),
    ]
    for start, length in definition.get("sink_stall", []):
        settings.append(("sink_stall", f"{int(start)} {int(length)}"))
    for cut in cuts:
        settings.append(("reset_cut", cut["taken"]))
    path.write_text("".join(f"{key} {value}\n" for key, value in settings))


def build(name, out_dir):
    definition = load_definition(name)

    # The register map case sends quiet frames and checks registers only
    if definition.get("kind") == "register_map":
        from . import regmap
        status = regmap.build(name, definition, out_dir)
        trace.write_jobs(pathlib.Path(out_dir) / "jobs.json", [])
        return status

    # Cases with mode changes, resets or output stalls take the timeline model
    from . import timeline
    if timeline.uses_timeline(definition):
        return timeline.build(name, definition, out_dir)

    out = pathlib.Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)
    result = model_case(definition)
    scene = result["scene"]
    config = result["config"]
    bank = result["bank"]
    jobs = result["jobs"]
    frames = result["frames"]

    print(f"solving {len(jobs)} jobs", flush=True)
    records = solve_records(jobs, bank)
    beats = [record.pack(entry, sequence) for sequence, entry in enumerate(records)]

    ingest = result["front"].ingest
    counters = {
        CNT_FRAMES: sum(1 for position in ingest.source if position < frames),
        CNT_GAPS: sum(1 for position in ingest.gaps if position < frames),
        CNT_STALE: sum(1 for position in ingest.stale if position < frames),
        CNT_WRAPS: sum(1 for position in ingest.wraps if position < frames),
        CNT_RECORDS: len(records),
        CNT_ARR_DROPPED: result["association"].arr_dropped,
        CNT_DUPLICATES: result["association"].duplicates,
    }
    irq = None
    if definition.get("check_irq"):
        association = result["association"]
        value = (IRQ_STALE if counters[CNT_STALE] else 0) | (IRQ_GAP if counters[CNT_GAPS] else 0)
        value |= IRQ_DROP if association.arr_dropped else 0
        mask = IRQ_STICKY
        # Whether a duplicate alone raises DROP is not stated, so leave the bit out then
        if association.duplicates and not association.arr_dropped:
            mask &= ~IRQ_DROP
        irq = (value, mask)
    lines = apb_lines(config, scene, frames, counters, irq)

    write_frames(out / "frames.hex", result["indices"], result["samples"])
    (out / "apb.txt").write_text("\n".join(lines) + "\n")
    record.write_beats(out / "expected.hex", beats)
    trace.write_jobs(out / "jobs.json", [(job, bank) for job in jobs])
    write_settings(out / "case.txt", definition, frames, len(records), scene.seed, drain_cycles(definition, frames))

    truth = scene.truth()
    (out / "truth.json").write_text(json.dumps({"pings": truth}, indent=1))
    expect = definition.get("expect", {})
    model = {
        "case": name,
        "geometry": scene.geom,
        "sound_speed": scene.sound_speed_reg,
        "scale": bank.scale,
        "channels": CHANNELS,
        "expect": {
            "status": expect.get("status", ["VALID"]),
            "mask": expect.get("mask", (1 << CHANNELS) - 1),
            "arrival_us": None if expect.get("arrival_us", 2.0) is None else float(expect.get("arrival_us", 2.0)),
            "fix_mm": expect.get("fix_mm"),
            "records": expect.get("records", []),
            "unreported_pings": expect.get("unreported_pings", []),
            "frame_latency_cycles": expect.get("frame_latency_cycles"),
        },
        "records": [record.unpack(entry) for entry in beats],
        "float64": [entry.get("float64") for entry in records],
        "arrival_errors_us": arrival_errors(result["messages"], truth),
    }
    if definition.get("fraction_sweep"):
        model["sweep_fractions"] = scene.sweep_fractions()
    if definition.get("float_reference"):
        from . import float_frontend
        model["float_reference"] = float_frontend.reference(definition, result)
    (out / "model.json").write_text(json.dumps(model, indent=1))

    worst = max((abs(e) for e in model["arrival_errors_us"]), default=float("nan"))
    print(f"wrote {out}: {frames} frames, {len(records)} records", flush=True)
    print(f"model worst arrival error {worst:.3f} us over {len(model['arrival_errors_us'])} arrivals")

    # Compare the binary32 fixes with the float64 solve of the same job
    fix_errors = []
    for entry in records:
        if entry["status"] & 1 and entry.get("float64"):
            fix = [solver.bits_to_float(entry[key]) for key in ("x", "y", "z")]
            fix_errors.append(solver.distance_mm(fix, entry["float64"][:3]))
    if fix_errors:
        print(f"model worst fix error {max(fix_errors):.4f} mm against float64 over {len(fix_errors)} fixes")
    return 0


def case_main(argv, description, build_case, names):
    # Build one case folder, or list the case names, from the command line
    parser = argparse.ArgumentParser(description=description)
    parser.add_argument("--case", help="case name, a file in dv/tests/cases without .json")
    parser.add_argument("--out", help="output folder")
    parser.add_argument("--list", action="store_true", help="print the case names")
    args = parser.parse_args(argv)
    if args.list:
        for name in names():
            print(name)
        return 0
    if not args.case or not args.out:
        parser.error("--case and --out are required")
    return build_case(args.case, args.out)


def main(argv=None):
    return case_main(argv, "Build a top-level case folder from its definition.", build, case_names)


if __name__ == "__main__":
    sys.exit(main())
