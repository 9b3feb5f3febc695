# Record latency measured from the job queue and from the ports

import json

from . import record

REG_CTRL = 0x004
REG_CODE_EN = 0x00C
T_FIX = 20000
LATE_BIT = 8




class Timing:
    """Frame acceptances, register writes, job events and resets in the order the testbench logged them.

    ``events`` names the job events that the top's monitor logs, each kept in its own list.
    """

    def __init__(self, path, events=("push",)):
        self.frames = []
        self.writes = []
        self.pushes = []
        self.closes = []
        self.solves = []
        self.segment_of_frame = []
        self.segment = 0
        lists = {"push": self.pushes, "close": self.closes, "solve": self.solves}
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
                elif parts[0] in events:
                    lists[parts[0]].append({"segment": self.segment, "cycle": int(parts[1]), "code": int(parts[2]),
                                            "aborted": bool(int(parts[3]))})
                elif parts[0] == "reset":
                    self.segment += 1
                elif parts[0] != "record":
                    raise ValueError(f"unknown event {parts[0]}")
            except (IndexError, ValueError) as error:
                raise ValueError(f"{path.name} line {number} does not parse ({error}): {line[:80]!r}") from None


def abort_write(timing, job, after_frames):
    # Find the first write after the job's frame count that stops RUN or clears its code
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


def port_event(timing, job):
    # Find the frame handshake or register write that made the close due
    if job["aborted"]:
        found = abort_write(timing, job, job["position"])
        if found is None:
            return None
        return {"kind": "write", "segment": found[0], "cycle": found[1]}
    if job["position"] >= len(timing.frames):
        return None
    return {"kind": "frame", "segment": timing.segment_of_frame[job["position"]],
            "cycle": timing.frames[job["position"]]}


def span_text(values):
    if not values:
        return "no records"
    return f"{min(values)} to {max(values)} cycles over {len(values)} record{'s' if len(values) > 1 else ''}"


class Latency:
    """Pairs each record with its queued job, its port event and the sink's hold on the record before it."""

    def __init__(self, timing, jobs, sim, entries):
        self.jobs = jobs
        self.pushes = timing.pushes
        self.offers = sim.get("first_offer_cycle", [])
        self.last_beats = sim.get("last_beat_cycle", [])
        self.count = min(len(jobs), len(self.pushes), len(self.offers))
        self.events = [port_event(timing, job) for job in jobs]

        # Find the record before each one in the same reset segment
        self.previous = []
        for number in range(self.count):
            same = number > 0 and self.pushes[number - 1]["segment"] == self.pushes[number]["segment"]
            self.previous.append(self.last_beats[number - 1] if same and number <= len(self.last_beats) else None)

        # Mark the records that may come late, behind a LATE record that is still being caught up
        self.held = []
        catching_up = False
        for number in range(self.count):
            if self.previous[number] is None:
                catching_up = False
            late = number < len(entries) and entries[number] and entries[number]["status"] >> LATE_BIT & 1
            catching_up = bool(late or (catching_up and self.offers[number] > self.due(number)))
            self.held.append(catching_up)

    def due(self, number):
        return self.pushes[number]["cycle"] + T_FIX

    def free(self, number):
        # Tell whether neither a LATE record nor the sink held this record back
        previous = self.previous[number]
        return not self.held[number] and (previous is None or previous < self.due(number))


def load(tally, folder, model, sim, kind):
    paths = [folder / "timing.txt", folder / "jobs.json"]
    if not tally.check(all(path.exists() for path in paths), "timing.txt and jobs.json are present", kind=kind):
        return None
    try:
        timing = Timing(paths[0])
        jobs = json.loads(paths[1].read_text())
    except (OSError, ValueError) as error:
        tally.check(False, f"latency input unreadable: {error}", kind=kind)
        return None
    return Latency(timing, jobs, sim, record.read_offered(folder / "records.hex", model.get("cuts")))


def check_queue(tally, state):
    # Pair the pushes with the model's jobs in queue order
    jobs, pushes = state.jobs, state.pushes
    tally.check(len(pushes) == len(jobs), f"{len(pushes)} jobs queued by association, {len(jobs)} in the model",
                kind="latency")
    tally.check(len(state.offers) >= len(jobs), f"{len(state.offers)} records offered for {len(jobs)} jobs",
                kind="latency")
    wrong = [number for number, (job, push) in enumerate(zip(jobs, pushes))
             if job["code"] != push["code"] or job["aborted"] != push["aborted"]]
    tally.check(not wrong, "every queued job has the model's code and ABORTED flag" if not wrong else
                f"job {wrong[0]} queued as code {pushes[wrong[0]]['code']} aborted {pushes[wrong[0]]['aborted']}, "
                f"the model has code {jobs[wrong[0]]['code']} aborted {jobs[wrong[0]]['aborted']} "
                f"({len(wrong)} jobs differ)", kind="latency")

    # Check that no push comes before the port event that made its close due
    spreads = {"frame": [], "write": []}
    early = []
    for number, (event, push) in enumerate(zip(state.events, pushes)):
        if event is None:
            tally.check(False, f"job {number}: no frame or register write at the ports closes its window",
                        kind="latency")
            continue
        if event["segment"] != push["segment"] or push["cycle"] < event["cycle"]:
            early.append(number)
        else:
            spreads[event["kind"]].append(push["cycle"] - event["cycle"])
    for kind, values in spreads.items():
        if values:
            print(f"measured closing {kind} to job queued {span_text(values)}", flush=True)
    tally.check(not early, "every job is queued at or after its closing frame or write" if not early else
                f"job {early[0]} queued before its closing {state.events[early[0]]['kind']} "
                f"({len(early)} jobs)", kind="latency")


def check(tally, folder, model, sim):
    """Checks that each record is offered exactly T_FIX cycles after association queued its job."""
    print("latency from the job queued to the first beat", flush=True)
    state = load(tally, folder, model, sim, "latency")
    if state is None:
        return
    check_queue(tally, state)

    # Check each record leaves on time, after the sink takes the one before, or later behind a LATE record
    spans = []
    for number in range(state.count):
        due = state.due(number)
        offer = state.offers[number]
        previous = state.previous[number]
        if state.held[number]:
            earliest = max(due, previous + 1) if previous is not None else due
            tally.check(offer >= earliest, f"record {number} offered {offer - due} cycles after its time, "
                        "behind a LATE record", kind="latency")
        elif previous is not None and previous >= due:
            tally.check(offer == previous + 1, f"record {number} offered {offer - due} cycles after its time, "
                        "the cycle after the sink took the record before", kind="latency")
        else:
            spans.append(offer - state.pushes[number]["cycle"])
            tally.check(offer == due, f"record {number} offered {spans[-1]} cycles after its job was queued "
                        f"({T_FIX} wanted)", kind="latency")
    print(f"measured job queued to first beat {span_text(spans)} offered on time", flush=True)

    check_frame(tally, model, state)


def check_frame(tally, model, state):
    # Measure from the closing frame or write, which adds the front end's delay to the close
    print("latency from the closing frame or write to the first beat", flush=True)
    spans = {"frame": [], "write": []}
    left_out = 0
    for number in range(state.count):
        event = state.events[number]
        if event is None:
            continue
        if state.free(number):
            spans[event["kind"]].append(state.offers[number] - event["cycle"])
        else:
            left_out += 1
    for kind, values in spans.items():
        print(f"measured closing {kind} to first beat {span_text(values)}", flush=True)
    if left_out:
        print(f"  {left_out} records held by the sink or behind a LATE record are left out", flush=True)

    # Check the fixed figure, which only a case without input backpressure gives
    limit = model.get("expect", {}).get("frame_latency_cycles")
    if limit is None:
        return
    values = spans["frame"] + spans["write"]
    tally.check(bool(values) and min(values) == max(values) <= limit,
                f"every record is offered the same time after its closing frame or write, at most {limit} cycles "
                f"({span_text(values)})", kind="latency_frame")
