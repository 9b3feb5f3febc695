# Levee-USBL case builder

import json
import math
import pathlib
import struct
import sys

from . import cases, record, timeline, usbl_front, usbl_solve

REPO = pathlib.Path(__file__).resolve().parents[3]
CASES = REPO / "dv" / "tests" / "cases"
PREFIX = "usbl_"

BLOCK_ID = 0x4C565553
VERSION = 0x0001
CHANNELS = 8
CODES = 8
RECORD_DEPTH = 16

REG_VERSION = 0x01C
REG_MARGIN_LIMIT = 0x03C
REG_ELEM_X = 0x080
REG_ELEM_Y = 0x0A0
REG_ELEM_Z = 0x0C0
REG_SOUND_SPEED = 0x0E0
REG_APERTURE = 0x0E4
REG_ARRAY = 0x0E8
REG_RESIDUAL_LIMIT = 0x0EC
REG_NORM_LIMIT = 0x0F0
REG_PHASE_TRIM = 0x140

MASK16 = 0xFFFF


def case_names():
    return sorted(path.stem for path in CASES.glob(f"{PREFIX}*.json"))


load_definition = cases.load_definition


def float_bits(value):
    return int.from_bytes(struct.pack(">f", float(value)), "big")


def live_limits(definition):
    registers = definition.get("registers", {})
    residual = registers.get("residual_limit")
    norm = registers.get("norm_limit")
    return {
        "residual": usbl_solve.RESIDUAL_LIMIT_DEFAULT if residual is None else float_bits(residual),
        "norm": usbl_solve.NORM_LIMIT_DEFAULT if norm is None else float_bits(norm),
    }


def bank_writes(write, registers, after):
    # Write one bank's shadowed registers, ahead of its COMMIT
    for ch in range(CHANNELS):
        x, y, z = registers["elements"][ch]
        write(after, REG_ELEM_X + 4 * ch, x)
        write(after, REG_ELEM_Y + 4 * ch, y)
        write(after, REG_ELEM_Z + 4 * ch, z)
        write(after, REG_PHASE_TRIM + 4 * ch, registers["trim"][ch] & MASK16)
    write(after, REG_SOUND_SPEED, registers["sound_speed"])
    write(after, REG_APERTURE, registers["aperture"])
    write(after, REG_ARRAY, registers["mask"] | int(registers["planar"]) << 8 | int(registers["below"]) << 9)


def setup_lines(config, scene, definition, after):
    # Identify the block, write static and live registers, commit the first bank and run
    lines = []

    def write(frame, address, value):
        lines.append(f"{frame} W {address:03x} {value & 0xFFFFFFFF:08x}")

    def read(frame, address, value, mask=0xFFFFFFFF):
        lines.append(f"{frame} R {address:03x} {value & 0xFFFFFFFF:08x} {mask:08x}")

    read(after, cases.REG_ID, BLOCK_ID)
    read(after, REG_VERSION, VERSION)
    write(after, cases.REG_NCO_FWORD, config.nco_fword)
    write(after, cases.REG_DDC_SHIFT, config.ddc_shift)
    write(after, cases.REG_W_DET, config.w_det)
    write(after, cases.REG_HOLDOFF, config.holdoff)
    write(after, cases.REG_CFAR_ALPHA, config.alpha)
    write(after, cases.REG_CFAR_FLOOR, config.floor_exp << 16 | config.floor_mant)
    write(after, cases.REG_GATE_SHIFT, config.gate_shift)
    write(after, REG_MARGIN_LIMIT, config.margin_limit)
    limits = live_limits(definition)
    write(after, REG_RESIDUAL_LIMIT, limits["residual"])
    write(after, REG_NORM_LIMIT, limits["norm"])
    for code in range(CODES):
        if config.code_len[code]:
            write(after, cases.REG_CODE_LEN + 4 * code, config.code_len[code])
    for ch in range(CHANNELS):
        write(after, cases.REG_CABLE_DELAY + 4 * ch, config.cable[ch])
    for code in range(CODES):
        chips = config.chips[code]
        for word in range((len(chips) + 31) // 32):
            value = 0
            for bit, chip in enumerate(chips[32 * word:32 * word + 32]):
                value |= int(chip) << bit
            write(after, cases.REG_CODE_CHIPS + 64 * code + 4 * word, value)

    bank_writes(write, scene.bank(), after)
    write(after, cases.REG_CTRL, 2)
    lines.append(f"{after} P")
    read(after, cases.REG_STATUS, cases.FIRST_BANK << cases.STATUS_BANK_SHIFT,
         cases.STATUS_PENDING | cases.STATUS_RUN | 1 << cases.STATUS_BANK_SHIFT | cases.STATUS_EPOCH_MASK)
    write(after, cases.REG_CODE_EN, config.code_en)
    write(after, cases.REG_CTRL, 1)
    read(after, cases.REG_STATUS, cases.STATUS_RUN | config.epoch << cases.STATUS_EPOCH_SHIFT,
         cases.STATUS_RUN | cases.STATUS_EPOCH_MASK)
    return lines


def apb_script(line, config, scene, definition, frames):
    def setup(after):
        return setup_lines(config, scene, definition, after)

    def reset_reads(read, start):
        read(start, cases.REG_ID, BLOCK_ID)
        read(start, cases.REG_STATUS, 0)
        read(start, cases.REG_CODE_EN, 0)
        read(start, cases.REG_W_DET, 384)
        read(start, cases.REG_HOLDOFF, 2428)
        read(start, cases.REG_DDC_SHIFT, 17)
        read(start, REG_MARGIN_LIMIT, usbl_front.MARGIN_LIMIT_DEFAULT)
        read(start, REG_RESIDUAL_LIMIT, usbl_solve.RESIDUAL_LIMIT_DEFAULT)
        read(start, REG_NORM_LIMIT, usbl_solve.NORM_LIMIT_DEFAULT)
        read(start, REG_ELEM_X, 0)
        read(start, REG_ARRAY, 0)

    def commit_writes(write, event, after):
        bank_writes(write, event["_bank"].registers, after)

    lines = timeline.segment_script(line, frames, setup, reset_reads, commit_writes, usbl_solve.T_UFIX,
                                    block_id=BLOCK_ID)
    return timeline.irq_lines(lines, definition.get("irq_checks"), line.segments, frames)


def solve_bank(bank):
    return usbl_solve.Bank(bank.number, bank.registers["elements"], bank.registers["sound_speed"],
                           bank.registers["mask"], bank.registers["planar"], bank.registers["below"],
                           bank.registers["trim"], bank.registers["aperture"])


def trim_counters(segment, frames):
    # Count only the frames that the case sends, because the model ran past the trimmed end
    positions = segment.front.positions
    ingest = segment.front.ingest
    for slot, values in ((cases.CNT_FRAMES, ingest.source), (cases.CNT_GAPS, ingest.gaps),
                         (cases.CNT_STALE, ingest.stale), (cases.CNT_WRAPS, ingest.wraps)):
        if slot in segment.counters:
            segment.counters[slot] = sum(1 for local in values if positions[local] < frames)


def job_entry(job, bank, config, limits):
    # Keep what the direction solve reads, so the checker can step the program again
    keys = ("code", "ref_ch", "mask", "count", "fine", "aborted", "gap", "few", "duplicate", "overflow", "margin",
            "position", "segment", "t_ref")
    entry = {key: job[key] for key in keys}
    entry.update({"bank": bank.number, "bank_values": bank.to_dict(), "nco_fword": config.nco_fword,
                  "limits": limits, "arrival_mask": job["arrival_mask"], "phase": job["phase"], "dt": job["dt"]})
    return entry


def late_records(definition):
    # With the sink stalled, the queue fills and the next finished record finds it full
    if definition.get("late_from_stall"):
        return {RECORD_DEPTH}
    return {int(number) for number in definition.get("late_records", [])}


def plain(value):
    # Turn NumPy values into what JSON can hold
    if isinstance(value, dict):
        return {key: plain(item) for key, item in value.items()}
    if isinstance(value, (list, tuple)):
        return [plain(item) for item in value]
    if hasattr(value, "tolist"):
        return value.tolist()
    return value


def float64_references(definition, result):
    # Run the float64 model of the same algorithm on the same samples, one entry per ping
    if not definition.get("float_reference"):
        return None
    from . import usbl_float
    print("running the float64 model", flush=True)
    return plain(usbl_float.reference(result))


def build(name, out_dir):
    definition = load_definition(name)
    out = pathlib.Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)

    result = usbl_front.model_case(definition)
    scene = result["scene"]
    config = result["config"]
    line = result["timeline"]
    frames = result["frames"]
    limits = live_limits(definition)
    late = late_records(definition)

    # Solve every job, segment by segment, as the direction solve and the record queue would
    print(f"solving {len(result['jobs'])} jobs", flush=True)
    all_records = []
    jobs_out = []
    entries_all = []
    for segment in line.segments:
        segment.records = []
        for number, job in enumerate(job for job in result["jobs"] if job["segment"] == segment.number):
            bank = solve_bank(job["geometry"])
            entry = usbl_solve.build_record(job, bank, config.nco_fword, limits, number in late)
            segment.records.append(entry)
            entries_all.append(entry)
            jobs_out.append(job_entry(job, bank, config, limits))
            names = "|".join(usbl_solve.status_names(entry["status"]))
            print(f"  job {len(jobs_out) - 1} code {job['code']} bank {bank.number} closed at frame "
                  f"{job['position']}: {names}", flush=True)
        segment.counters = timeline.segment_counters(segment)
        if segment.number + 1 == len(line.segments):
            trim_counters(segment, frames)
        all_records.append([usbl_solve.pack(entry, sequence) for sequence, entry in enumerate(segment.records)])

    # Keep only the beats that the sink takes of a record cut by a reset
    cuts = []
    for cut, frame in timeline.cut_records(line.segments, line.resets, all_records):
        cuts.append(cut)
        print(f"  record {cut['record']} cut by the reset at frame {frame} after {cut['beats']} beats", flush=True)

    cases.write_frames(out / "frames.hex", result["indices"], result["samples"])
    lines = apb_script(line, config, scene, definition, frames)
    (out / "apb.txt").write_text("\n".join(lines) + "\n")
    beats = [entry for group in all_records for entry in group]
    record.write_beats(out / "expected.hex", beats)
    (out / "jobs.json").write_text(json.dumps(jobs_out))
    whole = [entry for entry in beats if len(entry) == usbl_solve.BEATS]

    cases.write_settings(out / "case.txt", definition, frames, len(whole), scene.seed,
                         cases.drain_cycles(definition, frames), cuts)

    truth = scene.truth()
    (out / "truth.json").write_text(json.dumps({"pings": truth}, indent=1))
    expect = dict({"status": ["VALID"]}, **definition.get("expect", {}))
    model = {
        "case": name,
        "carrier_hz": scene.carrier_hz,
        "channels": CHANNELS,
        "expect": expect,
        "t_ufix": usbl_solve.T_UFIX,
        "real_pacing": definition.get("pacing") == "real",
        "segments": [len(segment.records) - bool(timeline.cut_beats(reset))
                     for segment, reset in zip(line.segments, line.resets + [{}])],
        "records": [usbl_solve.unpack(entry) for entry in whole],
    }
    if cuts:
        model["cuts"] = cuts
    reference = float64_references(definition, result)
    if reference is not None:
        model["float64"] = reference
    (out / "model.json").write_text(json.dumps(model, indent=1))

    # Print the model's own figures against the truth
    figures(model, truth, entries_all)
    print(f"wrote {out}: {frames} frames, {len(whole)} whole records and {len(cuts)} cut", flush=True)
    return 0


def figures(model, pings, entries):
    from . import usbl_check
    worst_fine = 0.0
    worst_angle = 0.0
    slips = 0
    for entry in entries:
        ping = usbl_check.nearest_ping(pings, entry)
        if ping is None:
            continue
        errors = usbl_check.fine_error(entry, ping, model["carrier_hz"])
        slips += sum(1 for error in errors.values() if round(error) != 0)
        worst_fine = max([worst_fine] + [abs(error) for error in errors.values()])
        if entry["status"] & 1:
            worst_angle = max(worst_angle, usbl_solve.angle_deg(usbl_solve.direction_of(entry), ping["direction"]))
    if not math.isfinite(worst_angle):
        worst_angle = float("inf")
    print(f"model worst F error {worst_fine:.6f} cycles, {slips} wrong integers, worst direction error "
          f"{worst_angle:.5f} deg", flush=True)


def main(argv=None):
    return cases.case_main(argv, "Build a Levee-USBL case folder from its definition.", build, case_names)


if __name__ == "__main__":
    sys.exit(main())
