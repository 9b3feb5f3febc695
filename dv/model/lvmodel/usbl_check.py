# Levee-USBL simulation result checker

import argparse
import json
import math
import pathlib
import sys


from . import latency, record, signal, trace, usbl_solve
from .check import (Tally, check_cuts, compare_beats, expected_sequence, nearest_ping, read_sim,
                    record_expect)

RATE = 192000.0
FINE_SCALE = float(1 << 20)
TAG_BITS = 60


def true_fine(ping, ref_ch, carrier_hz):
    tau = ping["tau"]
    return [carrier_hz / RATE * (tau[ch] - tau[ref_ch]) for ch in range(len(tau))]


def read_engine(path):
    """Every issue, write-back and predicate change of the engine, keyed by reset segment and cycle."""
    issues = {}
    main_writes = {}
    long_writes = {}
    preds = {}
    segment = -1
    for number, line in enumerate(path.read_text().splitlines(), 1):
        parts = line.split()
        if not parts:
            continue
        try:
            kind = parts[0]
            cycle = int(parts[1])
            # Start a segment at each reset mark, also where nothing ran before the reset
            if kind == "R":
                segment += 1
                continue
            if segment < 0:
                raise ValueError("an engine event before the first reset mark")
            if kind == "J":
                continue
            if kind == "P":
                preds.setdefault(segment, []).append((cycle, int(parts[2], 16)))
            elif kind in ("M", "L"):
                issues.setdefault((segment, cycle), []).append(trace.parse_issue(kind, cycle, parts))
            elif kind == "W":
                main_writes[(segment, cycle)] = (int(parts[2]), int(parts[3], 16))
            elif kind == "V":
                long_writes[(segment, cycle)] = (int(parts[2]), int(parts[3], 16))
            else:
                raise ValueError(f"unknown event {kind}")
        except (IndexError, ValueError, KeyError) as error:
            raise ValueError(f"{path.name} line {number} does not parse ({error}): {line[:80]!r}") from None
    return issues, main_writes, long_writes, preds


def pred_at(preds, segment, cycle):
    value = None
    for when, bits in preds.get(segment, []):
        if when > cycle:
            break
        value = bits
    return value


def compare_solve(number, want, engine, segment, start):
    # Return the first difference between the model's issues and the engine's, or None
    issues, main_writes, long_writes, preds = engine
    for expected in want:
        cycle = start + expected["cycle"]
        where = f"job {number} program cycle {expected['program_cycle']} {expected['unit']} {expected['op']}"
        found = [item for item in issues.get((segment, cycle), []) if item["unit"] == expected["unit"]]
        if not found:
            return f"{where}: nothing issued on the {expected['unit']} port at cycle {cycle}"
        got = found[0]
        if got["op"] != expected["op"]:
            return f"{where}: issued {got['op']} instead"
        flags = [name for name in ("neg_a", "neg_c") if got["unit"] == "main" and got["fields"][name] != expected[name]]
        indices, values = trace.seen_sources(got, expected)
        destination = trace.seen_destination(got, expected)
        if expected["dst_kind"] == "pred":
            bits = pred_at(preds, segment, cycle + expected["latency"])
            result = None if bits is None else bits >> expected["dst"] & 1
        else:
            writes = long_writes if got["unit"] == "long" else main_writes
            write = writes.get((segment, cycle + expected["latency"] - 1))
            result = write[1] if write and write[0] == expected["dst"] else None
        if (flags or indices != expected["srcs"] or values != expected["operands"]
                or destination != expected["dst"] or result != expected["result"]):
            return (f"{where}: expected "
                    f"{trace.describe(expected['op'], expected['srcs'], expected['operands'], expected['result'])} "
                    f"into {expected['dst_kind']} {expected['dst']}, seen "
                    f"{trace.describe(got['op'], indices, values, result)} into {destination}"
                    + (f", {' and '.join(flags)} differ" if flags else ""))
    return None


def check_trace(tally, folder, jobs, timing):
    """Compares every engine operation of every solved job with the model."""
    print("engine operations against the model", flush=True)
    trace_path = folder / "trace.txt"
    if not tally.check(trace_path.exists(), "trace.txt is present", kind="trace"):
        return
    try:
        engine = read_engine(trace_path)
    except (OSError, ValueError) as error:
        tally.check(False, f"trace input unreadable: {error}", kind="trace")
        return
    solves = timing.solves
    tally.check(len(solves) == len(jobs), f"{len(solves)} jobs reached the direction solve, {len(jobs)} in the model",
                kind="trace")
    operations = 0
    expected_total = 0
    for number, (entry, solve) in enumerate(zip(jobs, solves)):
        if entry["aborted"] or solve["aborted"]:
            tally.check(entry["aborted"] == solve["aborted"], f"job {number} aborted in the model {entry['aborted']} "
                        f"and in the block {solve['aborted']}", kind="trace")
            continue
        bank = usbl_solve.Bank.from_dict(entry["bank"], entry["bank_values"])
        want = usbl_solve.solve_trace(entry, bank, entry["nco_fword"], entry.get("limits"))
        problem = compare_solve(number, want, engine, solve["segment"], solve["cycle"])
        operations += len(want)
        expected_total += len(want)
        tally.check(problem is None, problem or f"job {number} code {entry['code']}: {len(want)} engine operations "
                    "equal to the model", kind="trace")
    seen_total = sum(len(items) for items in engine[0].values())
    tally.check(seen_total == expected_total, f"the engine issued {seen_total} operations in all, the model "
                f"{expected_total}", kind="trace")
    print(f"measured {operations} engine operations compared with the model", flush=True)


def check_latency(tally, jobs, sim, timing, offered):
    """Checks that each record is offered exactly T_UFIX cycles after association queued its job."""
    print("latency from the window close to the first beat", flush=True)
    pushes = timing.pushes
    offers = sim.get("first_offer_cycle", [])
    last_beats = sim.get("last_beat_cycle", [])
    tally.check(len(pushes) == len(jobs), f"{len(pushes)} jobs queued by association, {len(jobs)} in the model",
                kind="latency")
    tally.check(len(timing.closes) == len(jobs), f"{len(timing.closes)} jobs taken from the association queue, "
                f"{len(jobs)} in the model", kind="latency")
    wrong = [number for number, (job, push) in enumerate(zip(jobs, pushes))
             if job["code"] != push["code"] or job["aborted"] != push["aborted"]]
    tally.check(not wrong, "every queued job has the model's code and ABORTED flag" if not wrong else
                f"job {wrong[0]} queued as code {pushes[wrong[0]]['code']} aborted {pushes[wrong[0]]['aborted']}, "
                f"the model has code {jobs[wrong[0]]['code']} aborted {jobs[wrong[0]]['aborted']}", kind="latency")

    # Compare the close stamp that each job carries with its push, and show the wait in the queue
    stamps = sim.get("close_cycle", [])
    differ = [number for number, (stamp, push) in enumerate(zip(stamps, pushes)) if stamp != push["cycle"] % 2**32]
    tally.check(not differ and len(stamps) == len(pushes), "every job's close stamp is the cycle of its push"
                if not differ else f"job {differ[0]} carries close stamp {stamps[differ[0]]}, pushed at "
                f"{pushes[differ[0]]['cycle']} ({len(differ)} jobs)", kind="latency")
    waits = [close["cycle"] - push["cycle"] for push, close in zip(pushes, timing.closes)]
    if waits:
        print(f"measured push to handshake on the job link {min(waits)} to {max(waits)} cycles", flush=True)

    count = min(len(pushes), len(offers))
    spans = []
    held = False
    for number in range(count):
        due = pushes[number]["cycle"] + usbl_solve.T_UFIX
        offer = offers[number]
        same = number > 0 and pushes[number - 1]["segment"] == pushes[number]["segment"]
        previous = last_beats[number - 1] if same and number <= len(last_beats) else None
        entry = offered[number] if number < len(offered) else None
        late = bool(entry and entry["status"] >> usbl_solve.STATUS_BITS["LATE"] & 1)
        held = bool(late or (held and same and offer > due))
        if held:
            earliest = max(due, previous + 1) if previous is not None else due
            tally.check(offer >= earliest, f"record {number} offered {offer - due} cycles after its time, behind a "
                        "LATE record", kind="latency")
        elif previous is not None and previous >= due:
            tally.check(offer == previous + 1, f"record {number} offered {offer - due} cycles after its time, the "
                        "cycle after the sink took the record before", kind="latency")
        else:
            spans.append(offer - pushes[number]["cycle"])
            tally.check(offer == due, f"record {number} offered {spans[-1]} cycles after its close "
                        f"(limit {usbl_solve.T_UFIX})", kind="latency")
    if spans:
        print(f"measured close to first beat {min(spans)} to {max(spans)} cycles over {len(spans)} records",
              flush=True)


def check_fields(tally, model, entries):
    # Check the record rules that hold for every record
    print("record fields", flush=True)
    for number, entry in enumerate(entries):
        problems = []
        if entry["reserved"]:
            problems.append("beat 1 bits 63:60 are not 0")
        if entry["fine"][entry["ref_ch"]] != 0:
            problems.append("the reference element has a nonzero F")
        absent = [ch for ch in range(usbl_solve.CHANNELS) if not entry["mask"] >> ch & 1 and entry["fine"][ch]]
        if absent:
            problems.append(f"elements {absent} do not take part and have a nonzero F")
        if bin(entry["mask"]).count("1") != entry["count"]:
            problems.append(f"count {entry['count']} differs from the mask {entry['mask']:02x}")
        if not entry["status"] & 1:
            nan = [key for key in ("ux", "uy", "uz", "rho") if entry[key] != usbl_solve.QNAN]
            if nan:
                problems.append(f"{', '.join(nan)} not the quiet NaN without VALID")
        tally.check(not problems, f"record {number} fields: {'; '.join(problems) or 'as specified'}", kind="fields")


def fine_error(entry, ping, carrier_hz):
    truth = true_fine(ping, entry["ref_ch"], carrier_hz)
    out = {}
    for ch in range(usbl_solve.CHANNELS):
        if entry["mask"] >> ch & 1 and ch != entry["ref_ch"]:
            out[ch] = entry["fine"][ch] / FINE_SCALE - truth[ch]
    return out


def check_truth(tally, model, entries, pings):
    # Integers, fine phase and direction against the plane-wave truth
    carrier = model["carrier_hz"]
    expect = model["expect"]
    print("records against the plane-wave truth", flush=True)
    worst_fine = 0.0
    worst_angle = 0.0
    worst_arrival = 0.0
    wrong_integers = 0
    elements = 0
    angles = []
    for number, entry in enumerate(entries):
        want = record_expect(expect, number)
        ping = nearest_ping(pings, entry)
        if ping is None:
            tally.check(False, f"record {number} code {entry['code']} matches no ping", kind="pings")
            continue
        if want.get("mask") is not None:
            tally.check(entry["mask"] == want["mask"], f"record {number} element mask {entry['mask']:02x}, "
                        f"expected {want['mask']:02x}", kind="mask")
        arrival_us = signal.tag_error(entry["t_ref"], ping["arrival"][entry["ref_ch"]]) / RATE * 1e6
        worst_arrival = max(worst_arrival, abs(arrival_us))
        errors = fine_error(entry, ping, carrier)
        slips = [ch for ch, error in errors.items() if round(error) != 0]
        elements += len(errors)
        wrong_integers += len(slips)
        worst = max((abs(error) for error in errors.values()), default=0.0)
        worst_fine = max(worst_fine, worst)
        if want.get("integers", False):
            tally.check(not slips, f"record {number} ping {ping['ping']}: {len(slips)} wrong integers "
                        f"{'on elements ' + str(slips) if slips else ''} (limit 0)", kind="integer")
        if want.get("fine_cycles") is not None:
            tally.check(worst <= want["fine_cycles"], f"record {number} ping {ping['ping']} worst F error "
                        f"{worst:.6f} cycles (limit {want['fine_cycles']})", kind="fine")
        if entry["status"] & 1:
            angle = usbl_solve.angle_deg(usbl_solve.direction_of(entry), ping["direction"])
            angles.append(angle)
            worst_angle = max(worst_angle, angle)
            if want.get("direction_deg") is not None:
                tally.check(angle <= want["direction_deg"], f"record {number} ping {ping['ping']} direction error "
                            f"{angle:.5f} deg (limit {want['direction_deg']})", kind="direction")
        elif want.get("direction_deg") is not None:
            tally.check(False, f"record {number} ping {ping['ping']} has no direction to compare, status "
                        f"{'|'.join(usbl_solve.status_names(entry['status']))} (limit VALID)", kind="direction")
    print(f"measured worst F error {worst_fine:.6f} cycles over {elements} elements, {wrong_integers} wrong "
          f"integers", flush=True)
    print(f"measured worst reference arrival error {worst_arrival:.3f} us", flush=True)
    if angles:
        rms = math.sqrt(sum(a * a for a in angles) / len(angles))
        print(f"measured direction error worst {worst_angle:.5f} deg, rms {rms:.5f} deg over {len(angles)} records",
              flush=True)
    return wrong_integers, elements


def check_float64(tally, model, entries, pings):
    # Compare the block's direction and integers with the float64 model on the same samples, ping by ping
    reference = model.get("float64")
    expect = model["expect"]
    if reference is None:
        if expect.get("rms_ratio") is not None or expect.get("slips_not_above_float64"):
            tally.check(False, "model.json holds no float64 model to compare with (limit 1 model)", kind="float64")
        return
    print("records against the float64 model", flush=True)
    carrier = model["carrier_hz"]
    block_angles, float_angles = [], []
    block_slips = float_slips = elements = float_elements = 0
    for number, entry in enumerate(entries):
        ping = nearest_ping(pings, entry)
        if ping is None or ping["ping"] >= len(reference):
            continue
        ours = reference[ping["ping"]]
        errors = fine_error(entry, ping, carrier)
        slipped = sum(1 for error in errors.values() if round(error) != 0)
        block_slips += slipped
        elements += len(errors)
        if ours is None:
            print(f"  record {number}: ping {ping['ping']} has no float64 result", flush=True)
            continue
        float_slips += int(ours.get("slips", 0))
        float_elements += max(0, int(ours.get("count", 0)) - 1)
        block_angle = None
        if entry["status"] & 1:
            block_angle = usbl_solve.angle_deg(usbl_solve.direction_of(entry), ping["direction"])
        float_angle = ours.get("direction_error_deg")
        if block_angle is not None and float_angle is not None and math.isfinite(float_angle):
            block_angles.append(block_angle)
            float_angles.append(float_angle)
        shown_block = "none" if block_angle is None else f"{block_angle:.5f} deg"
        shown_float = "none" if float_angle is None else f"{float_angle:.5f} deg"
        print(f"  record {number} ping {ping['ping']}: direction error block {shown_block}, float64 {shown_float}; "
              f"slips block {slipped}, float64 {ours.get('slips')}", flush=True)
    if block_angles:
        block_rms = math.sqrt(sum(a * a for a in block_angles) / len(block_angles))
        float_rms = math.sqrt(sum(a * a for a in float_angles) / len(float_angles))
        print(f"measured rms direction error {block_rms:.5f} deg in the block, {float_rms:.5f} deg in the float64 "
              f"model over {len(block_angles)} pings", flush=True)
        limit = expect.get("rms_ratio")
        if limit is not None:
            ratio = block_rms / float_rms if float_rms > 0 else (1.0 if block_rms == 0 else float("inf"))
            tally.check(ratio <= limit, f"rms direction error ratio block to float64 {ratio:.3f} (limit {limit})",
                        kind="rms_ratio")
    elif expect.get("rms_ratio") is not None:
        tally.check(False, "no ping with a direction in both the block and the float64 model (limit 1 ping)",
                    kind="rms_ratio")
    print(f"measured slipped integers {block_slips} of {elements} elements in the block, {float_slips} of "
          f"{float_elements} in the float64 model", flush=True)
    if expect.get("slips_not_above_float64"):
        tally.check(block_slips <= float_slips, f"block slips {block_slips} integers, the float64 model "
                    f"{float_slips} (limit {float_slips})", kind="slips")


def check_resets(tally, model, sim):
    if "reset_violations" in sim:
        tally.check(sim["reset_violations"][0] == 0,
                    f"{sim['reset_violations'][0]} cycles in reset with a port offering or accepting a transfer",
                    kind="reset")
    if len(model.get("segments", [])) > 1:
        resets = sim.get("resets", [0])[0]
        tally.check(resets == len(model["segments"]) - 1, f"{resets} block resets in mid-traffic", kind="reset")
    stall = model["expect"].get("input_stall_min")
    if stall is not None:
        seen = sim.get("longest_input_stall", [0])[0]
        tally.check(seen >= stall, f"input held off for {seen} cycles at most, at least {stall} wanted",
                    kind="stall")
        print(f"measured longest input stall {seen} cycles")
    if model.get("real_pacing"):
        late = sim.get("late_frames", [0])[0]
        tally.check(late == 0, f"{late} frames late at the digitizers' rate (limit 0)", kind="late_frames")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a simulated Levee-USBL case against the model and truth.")
    parser.add_argument("folder")
    parser.add_argument("--netlist", action="store_true",
                        help="the case ran on the gate netlist, which has no engine trace")
    args = parser.parse_args(argv)
    folder = pathlib.Path(args.folder)
    tally = Tally()
    print(f"checking {folder}", flush=True)

    needed = ["expected.hex", "records.hex", "sim.txt", "truth.json", "model.json", "timing.txt"]
    missing = [name for name in needed if not (folder / name).exists()]
    if missing:
        tally.check(False, f"missing {', '.join(missing)}", kind="inputs")
        print(f"{tally.passed} passed, {tally.failed} failed")
        tally.write(folder / "failed_checks.txt")
        return 1
    try:
        expected = record.read_beats(folder / "expected.hex")
        received = record.read_beats(folder / "records.hex")
        sim = read_sim(folder / "sim.txt")
        truth = json.loads((folder / "truth.json").read_text())
        model = json.loads((folder / "model.json").read_text())
        timing = latency.Timing(folder / "timing.txt", events=("close", "solve", "push"))
        expect = model["expect"]
        pings = truth["pings"]
    except (OSError, ValueError, KeyError, TypeError) as error:
        tally.check(False, f"unreadable input: {error}", kind="inputs")
        print(f"{tally.passed} passed, {tally.failed} failed")
        tally.write(folder / "failed_checks.txt")
        return 1
    beats = usbl_solve.BEATS

    # Set aside the records that a reset cut
    cuts = model.get("cuts", [])
    if cuts:
        expected, received = check_cuts(tally, expected, received, cuts, sim, kind="records")

    print("testbench summary", flush=True)
    reported = sim["records"][0]
    tally.check(reported == len(received) // beats, f"testbench counted {reported} records", kind="summary")
    tally.check(sim["mismatches"][0] == 0, f"testbench found {sim['mismatches'][0]} beat mismatches", kind="summary")
    tally.check(sim["apb_errors"][0] == 0, f"testbench found {sim['apb_errors'][0]} APB errors", kind="apb")

    print("records against the model", flush=True)
    tally.check((len(expected) > 0 or not pings) and len(expected) % beats == 0,
                f"{len(expected) // beats} whole records expected", kind="records")
    tally.check(len(received) == len(expected),
                f"{len(received) // beats} records received, {len(expected) // beats} expected", kind="records")
    compare_beats(tally, expected, received, kind="records")
    entries = [usbl_solve.unpack(received[n * beats:(n + 1) * beats]) for n in range(len(received) // beats)]

    print("status", flush=True)
    for number, entry in enumerate(entries):
        want = record_expect(expect, number)
        names = usbl_solve.status_names(entry["status"])
        if want.get("status") is not None:
            tally.check(entry["status"] == usbl_solve.status_word(want["status"]),
                        f"record {number} status {'|'.join(names) or 'none'}, expected {'|'.join(want['status'])}",
                        kind="status")
        # Bits that the specification fixes, where the rest depend on the arithmetic of the solve
        for name in want.get("status_has", []):
            tally.check(name in names, f"record {number} status {'|'.join(names) or 'none'} holds {name}",
                        kind="status")
        for name in want.get("status_lacks", []):
            tally.check(name not in names, f"record {number} status {'|'.join(names) or 'none'} lacks {name}",
                        kind="status")
        tally.check(entry["sequence"] == expected_sequence(model, number),
                    f"record {number} sequence number {entry['sequence']}", kind="sequence")
        if "bank" in want:
            tally.check(entry["bank"] == want["bank"], f"record {number} geometry bank {entry['bank']}, expected "
                        f"{want['bank']}", kind="bank")

    check_fields(tally, model, entries)
    check_truth(tally, model, entries, pings)
    check_float64(tally, model, entries, pings)

    print("pings against the records", flush=True)
    for ping in pings:
        if ping["ping"] in expect.get("unreported_pings", []):
            continue
        matched = sum(1 for entry in entries if nearest_ping(pings, entry) is ping)
        tally.check(matched == 1, f"ping {ping['ping']} code {ping['code']} reported by {matched} records",
                    kind="pings")

    # Decode every record offered, with None for one cut by a reset
    offered_entries = []
    whole, _, order = record.split_cuts(record.read_beats(folder / "records.hex"), cuts)
    for place in order:
        if place is None or (place + 1) * beats > len(whole):
            offered_entries.append(None)
        else:
            offered_entries.append(usbl_solve.unpack(whole[place * beats:(place + 1) * beats]))
    try:
        jobs = json.loads((folder / "jobs.json").read_text())
    except (OSError, ValueError) as error:
        tally.check(False, f"jobs.json unreadable: {error}", kind="inputs")
        jobs = []
    check_latency(tally, jobs, sim, timing, offered_entries)
    if args.netlist:
        # The engine's write-backs are internal to a unit of the netlist, so no trace can be logged
        print("engine operations against the model", flush=True)
        print("  SKIP  [trace] not compared on the gate netlist, which gives no engine trace; the records are "
              "compared bit for bit", flush=True)
    else:
        check_trace(tally, folder, jobs, timing)
    check_resets(tally, model, sim)

    print(f"{tally.passed} passed, {tally.failed} failed")
    tally.write(folder / "failed_checks.txt")
    return 1 if tally.failed else 0


if __name__ == "__main__":
    sys.exit(main())
