# Record latency measured from the ports

import json

from . import record

REG_CTRL = 0x004
REG_CODE_EN = 0x00C
CLOSE_SPACING = 8
T_FIX = 20000
LATE_BIT = 8


def read_records(path):
    beats = record.read_beats(path) if path.exists() else []
    return [record.unpack(beats[n:n + record.BEATS]) for n in range(0, len(beats) - record.BEATS + 1, record.BEATS)]


class Timing:
    """Frame acceptances, register writes and resets in the order the testbench logged them."""

    def __init__(self, path):
        self.frames = []
        self.writes = []
        self.segment_of_frame = []
        self.segment = 0
        for number, line in enumerate(path.read_text().splitlines(), 1):
            parts = line.split()
            if not parts:
                continue
            try:
                if parts[0] == "frame":
                    self.frames.append(int(parts[1]))
                    self.segment_of_frame.append(self.segment)
                elif parts[0] == "write":
                    self.writes.append((self.segment, len(self.frames), int(parts[1]), int(parts[2], 16),
                                        int(parts[3], 16), int(parts[4], 16)))
                elif parts[0] == "reset":
                    self.segment += 1
                elif parts[0] != "record":
                    raise ValueError(f"unknown event {parts[0]}")
            except (IndexError, ValueError) as error:
                raise ValueError(f"{path.name} line {number} does not parse ({error}): {line[:80]!r}") from None


def abort_write(timing, job, after_frames):
    # The first write after the change's frame count that stops RUN or clears the job's code
    run = None
    enables = None
    current = 0
    for segment, frames, cycle, address, data, strobes in timing.writes:
        if segment != current:
            run, enables, current = None, None, segment
        if address == REG_CTRL and strobes & 1:
            stopped = run and not data & 1
            run = bool(data & 1)
        elif address == REG_CODE_EN and strobes & 1:
            stopped = enables is not None and enables >> job["code"] & 1 and not data >> job["code"] & 1
            enables = data
        else:
            continue
        if frames >= after_frames and stopped:
            return segment, cycle
    return None


def events(timing, jobs):
    # The port event that makes each close due, and the close slot that it takes
    out = []
    for number, job in enumerate(jobs):
        position = job["position"]
        if job["aborted"]:
            found = abort_write(timing, job, position)
            if found is None:
                out.append(None)
                continue
            segment, cycle = found
            kind = "write"
        else:
            if position >= len(timing.frames):
                out.append(None)
                continue
            segment, cycle = timing.segment_of_frame[position], timing.frames[position]
            kind = "frame"
        earlier = [entry for entry in out if entry and entry["segment"] == segment]
        # A close takes the first slot at or after its event that is 8 cycles past the slot before
        slot = max(cycle, earlier[-1]["slot"] + CLOSE_SPACING) if earlier else cycle
        out.append({"kind": kind, "segment": segment, "cycle": cycle, "slot": slot, "first_in_segment": not earlier})
    return out


def check(tally, folder, model, sim):
    """Checks that each record is offered a fixed time after the port event that closed its window."""
    print("latency from the closing frame or write to the first beat", flush=True)
    paths = [folder / "timing.txt", folder / "jobs.json"]
    if not tally.check(all(path.exists() for path in paths), "timing.txt and jobs.json are present",
                       kind="latency"):
        return
    try:
        timing = Timing(paths[0])
        jobs = json.loads(paths[1].read_text())
    except (OSError, ValueError) as error:
        tally.check(False, f"latency input unreadable: {error}", kind="latency")
        return
    offers = sim.get("first_offer_cycle", [])
    last_beats = sim.get("last_beat_cycle", [])
    tally.check(len(offers) >= len(jobs), f"{len(offers)} records offered for {len(jobs)} jobs", kind="latency")
    found = events(timing, jobs)
    rows = []
    for number, event in enumerate(found):
        if event is None:
            tally.check(False, f"record {number}: no port event closes its window", kind="latency")
        elif number < len(offers):
            rows.append((number, event, offers[number] - event["slot"]))

    # Mark the records that may come late, behind a LATE record that is still being caught up
    entries = read_records(folder / "records.hex")
    catching_up = False
    held = {}
    for number, event, span in rows:
        if event["first_in_segment"]:
            catching_up = False
        late = number < len(entries) and entries[number]["status"] >> LATE_BIT & 1
        catching_up = late or (catching_up and offers[number] > event["slot"] + T_FIX)
        held[number] = catching_up

    # Measure the time from the close slot where neither the sink nor the queue held the record
    free = {"frame": [], "write": []}
    for number, event, span in rows:
        previous = last_beats[number - 1] if 0 < number <= len(last_beats) else None
        if not held[number] and (previous is None or offers[number] > previous + 1 or event["first_in_segment"]):
            free[event["kind"]].append(span)
    for kind, values in free.items():
        if values:
            print(f"measured {kind} to first beat {min(values)} to {max(values)} cycles over {len(values)} records "
                  f"(from the close slot)", flush=True)
            tally.check(min(values) == max(values), f"every record closed by a {kind} is offered the same time "
                        f"after it ({min(values)} to {max(values)} cycles)", kind="latency")

    # Every record leaves on time, just after the sink takes the one before, or later behind a LATE record
    for number, event, span in rows:
        due = event["slot"] + T_FIX
        previous = last_beats[number - 1] if 0 < number <= len(last_beats) and not event["first_in_segment"] else None
        if held[number]:
            earliest = max(due, previous + 1) if previous is not None else due
            tally.check(offers[number] >= earliest, f"record {number} offered {offers[number] - due} cycles after its "
                        "time, behind a LATE record", kind="latency")
        elif previous is not None and previous >= due:
            tally.check(offers[number] == previous + 1, f"record {number} offered {offers[number] - due} cycles "
                        f"after its time, the cycle after the sink took the record before", kind="latency")
        else:
            tally.check(offers[number] == due, f"record {number} offered {span} cycles after its close slot, "
                        f"{event['slot'] - event['cycle']} cycles after its {event['kind']} ({T_FIX} wanted)",
                        kind="latency")
