# Cases with mode changes, commits, resets and output stalls

import copy
import json
import pathlib

import numpy as np

from . import assoc, cases, frontend, record, regmap, signal, solver, trace

T_FIX = 20000
FIX_DEPTH = 16
EPOCHS = 16
ENABLE_COUNTS = 16

# A mode change written after frame F reaches the block while frame F - 1 is still in the pipeline,
# so messages from F - 1 on see the new mode. Messages from the frames before that may land on either
# side of the change, so a case must keep arrivals, window opens and closes out of that stretch.
IN_FLIGHT = 1
UNSURE_FRAMES = 12

# A job closed this many frames before a commit may still hold its bank
SOLVE_FRAMES = 12
SOLVE_UNSURE_FRAMES = 40

# Cycles to wait before reading counters ahead of a reset, so frames still in the pipeline are counted
DRAIN_WAIT_CYCLES = 5000

CNT_STOPPED = 1
CNT_LATE = 8


def uses_timeline(definition):
    return any(key in definition for key in ("events", "muted_channels", "sink_stall"))


def quantized_geometry(entry):
    geom = [[signal.quantize_coordinate(v) for v in h] for h in entry["hydrophones"]]
    speed = int(round(float(entry["sound_speed"]) * signal.Q16))
    aperture = int(round(float(entry["aperture"]) * signal.Q16))
    return geom, speed, aperture


class Segment:
    """Frames between two block resets, with the mode changes inside them."""

    def __init__(self, number, first, end, stopped_frames):
        self.number = number
        self.first = first
        self.end = end
        self.stopped_frames = stopped_frames
        self.events = []
        self.jobs = []
        self.records = []
        self.counters = {}
        self.messages = []


class Timeline:
    def __init__(self, definition, scene, config, frames):
        self.definition = definition
        self.scene = scene
        self.config = config
        self.frames = frames
        self.segments = []
        self.problems = []
        self.split()

    def split(self):
        events = sorted(self.definition.get("events", []), key=lambda event: event["frame"])
        first = 0
        stopped = 0
        current = []
        for event in events:
            if "reset" in event:
                self.segments.append(self.make_segment(first, event["frame"], stopped, current))
                first = event["frame"]
                stopped = int(event.get("offer_frames", 0))
                current = []
            else:
                current.append(event)
        self.segments.append(self.make_segment(first, self.frames, stopped, current))
        self.resets = [event for event in events if "reset" in event]

        # Check that a chained write has a write of the same frame to follow it
        for event, following in zip(events, events[1:] + [{}]):
            if event.get("chain") and not (following.get("frame") == event["frame"]
                                           and any(key in following for key in ("run", "code_en"))):
                self.problems.append(f"the chained write at frame {event['frame']} has no CTRL or CODE_EN "
                                     "write of its frame after it")

    def make_segment(self, first, end, stopped, events):
        segment = Segment(len(self.segments), first, end, stopped)
        segment.events = events
        return segment

    # Decide RUN, epoch and code enables of every frame in a segment
    def schedule(self, segment):
        run_at = {}
        enables_at = {}
        for event in segment.events:
            if "run" in event:
                run_at.setdefault(event["frame"], []).append(int(event["run"]))
            if "code_en" in event:
                enables_at.setdefault(event["frame"], []).append(int(event["code_en"]))
        run_at.setdefault(segment.first + segment.stopped_frames, [1])
        run = 0
        epoch = 0
        code_en = self.config.code_en
        cleared = 0
        count = [0] * self.config.codes
        accepted = []
        epochs = []
        starts = []
        enables = []
        resets = []
        counts = []
        stopped = []
        rising = False
        for position in range(segment.first, segment.end):
            # Writes between two frames act in order, so a bit cleared and set again still restarts
            for value in run_at.get(position, []):
                if value and not run:
                    epoch = (epoch + 1) % EPOCHS
                    rising = True
                run = value

            # The detector side of a code change lands one frame early, like association
            for value in enables_at.get(position + IN_FLIGHT, []):
                cleared |= code_en & ~value

                # Advance the enable count of every cleared code
                for code in range(self.config.codes):
                    if (code_en & ~value) >> code & 1:
                        count[code] = (count[code] + 1) % ENABLE_COUNTS
                code_en = value
            if not run:
                stopped.append(position)
                continue
            accepted.append(position)
            epochs.append(epoch)
            starts.append(rising)
            enables.append(code_en)
            resets.append(cleared)
            counts.append(tuple(count))
            rising = False
            cleared = 0
        return accepted, epochs, starts, enables, resets, counts, stopped

    def make_front_end(self, indices, samples, config, positions, starts):
        return TimelineFrontEnd(indices, samples, config, positions, starts)

    def make_association(self, config, first_bank):
        return TimelineAssociation(config, first_bank, self)

    def run_segment(self, segment, indices, samples, first_bank):
        accepted, epochs, starts, enables, resets, counts, stopped = self.schedule(segment)
        segment.stopped = stopped
        config = copy.copy(self.config)
        sub_indices = [indices[p] for p in accepted]
        sub_samples = samples[accepted] if accepted else np.zeros((0, config.channels), dtype=np.int64)
        front = self.make_front_end(sub_indices, sub_samples, config, accepted, starts)
        messages = front.timeline_messages(epochs, enables, resets, counts)
        segment.front = front
        segment.messages = messages

        # Associate with the changes placed between frames
        association = self.make_association(config, first_bank)
        changes = []
        for event in sorted(segment.events, key=lambda e: e["frame"]):
            if any(key in event for key in ("run", "code_en", "commit")):
                changes.append((event["frame"], event))
        association.run = True
        association.config.epoch = 1
        pending = sorted(changes, key=lambda item: item[0])
        for message in messages:
            while pending and message["position"] >= pending[0][0] - IN_FLIGHT:
                association.apply(pending.pop(0)[1])
            if message["kind"] == "arrival":
                association.on_arrival(message)
            else:
                association.on_marker(message)
        while pending:
            association.apply(pending.pop(0)[1])
        association.leave()
        segment.association = association
        segment.jobs = association.jobs
        segment.open_at_end = len(association.windows)
        self.check_unsure(segment, association)
        return association

    def check_unsure(self, segment, association):
        # Flag any message that could land on either side of a mode change
        marks = association.marks
        for event in segment.events:
            if not any(key in event for key in ("run", "code_en", "commit")):
                continue
            frame = event["frame"]
            low = frame - UNSURE_FRAMES
            for kind, position, code in marks:
                if not low <= position <= frame - 1 - IN_FLIGHT:
                    continue
                touched = True
                if "code_en" in event and kind == "arrival":
                    changed = (event["code_en"] ^ event.get("_previous_en", event["code_en"])) >> code & 1
                    touched = bool(changed)
                if "commit" in event and kind != "open":
                    touched = False
                if touched:
                    self.problems.append(f"{kind} of code {code} at frame {position} is too near the change at "
                                         f"frame {frame}")
            for kind, position, code in marks:
                if position == frame - IN_FLIGHT and kind in ("close", "open") and "commit" not in event:
                    self.problems.append(f"{kind} of code {code} at frame {position} is in flight at the change at "
                                         f"frame {frame}")
                if position == frame - IN_FLIGHT and kind == "open" and "commit" in event:
                    self.problems.append(f"window of code {code} opens at frame {position}, in flight at the commit")
                if (position == frame - IN_FLIGHT and kind == "arrival" and "run" in event
                        and not event.get("in_flight_arrival", False)):
                    self.problems.append(f"arrival of code {code} at frame {position} is in flight at the change "
                                         f"at frame {frame}")


class TimelineFrontEnd(frontend.FrontEnd):
    """The front end over the frames taken while RUN is high, with forced run starts."""

    def __init__(self, indices, samples, config, positions, starts):
        super().__init__(indices, samples, config)
        self.positions = positions
        ingest = self.ingest

        # Restart the contiguous run on the first frame after every rise of RUN
        run_len = 0
        for local in range(len(ingest.index)):
            if starts[local] or ingest.run_len[local] == 0:
                run_len = 0
            else:
                run_len = min(run_len + 1, frontend.RUN_LEN_MAX)
            ingest.run_len[local] = run_len

    def sample_phase(self, code, local):
        # The Levee-TDOA detector carries no phase
        return None

    def timeline_messages(self, epochs, enables, resets, counts):
        config = self.config
        ingest = self.ingest
        out = []
        run_start_lo = None
        for local in range(self.ddc.frames):
            ch = int(self.ddc.channel[local])
            run_len = ingest.run_len[local]
            index = ingest.index[local]
            position = self.positions[ingest.source[local]]
            if run_len == 0:
                run_start_lo = ingest.gap_lo[local]

            # Reset every channel of a code that was disabled, also when it is enabled again at once
            for code in range(config.codes):
                if (resets[local] >> code) & 1:
                    for detector in self.detectors[code]:
                        detector.reset(None)

            for code in range(config.codes):
                detector = self.detectors[code][ch]
                if not (enables[local] >> code) & 1:
                    if detector.epoch is not None or detector.updates:
                        detector.reset(None)
                    continue
                if detector.epoch != epochs[local]:
                    detector.reset(epochs[local])
                ci = int(self.corr.ci[code, local])
                cq = int(self.corr.cq[code, local])
                value = frontend.cell_value(ci * ci + cq * cq)
                energy = int(self.corr.energy[code, local])
                arrival = detector.update(value, energy, self.corr_tag(local, code), run_len, config,
                                          self.sample_phase(code, local))
                if arrival is not None:
                    arrival["kind"] = "arrival"
                    arrival["position"] = position
                    arrival["count"] = counts[local][code]
                    out.append(arrival)
            held = run_len < 8
            out.append({
                "kind": "marker",
                "ch": ch,
                "position": position,
                "disc": run_len == 0,
                "gap_lo": ingest.gap_lo[local] * frontend.FRAC % frontend.TAG_MOD,
                "gap_hi": index * frontend.FRAC % frontend.TAG_MOD,
                "time": (run_start_lo if held else index) * frontend.FRAC % frontend.TAG_MOD,
                "epoch": epochs[local],
            })
        return out


class TimelineAssociation(assoc.Association):
    """Association with RUN, code enables and commits changed between frames."""

    def __init__(self, config, bank, timeline):
        super().__init__(config, bank)
        self.timeline = timeline
        self.marks = []
        self.waiting = None
        self.freed_at = None

    def take_waiting(self, position):
        # A commit that waits for open windows applies once the job of the last one has been solved
        if self.waiting is None or self.freed_at is None:
            return
        if position >= self.freed_at + SOLVE_UNSURE_FRAMES:
            self.bank = self.waiting
            self.waiting = None
        else:
            self.timeline.problems.append(f"window opening at frame {position} is too near the close at frame "
                                          f"{self.freed_at}, which frees the bank of a waiting commit")

    def on_arrival(self, message):
        self.wait_for_close(message["code"])
        if message["code"] not in self.windows:
            self.take_waiting(message["position"])
        before = set(self.windows)
        dropped = self.arr_dropped
        super().on_arrival(message)
        self.marks.append(("arrival", message["position"], message["code"]))
        if message["code"] in self.windows and message["code"] not in before:
            self.marks.append(("open", message["position"], message["code"]))
            self.windows[message["code"]].opened = message["position"]
        message["dropped"] = self.arr_dropped != dropped

    def close(self, window, aborted, position):
        super().close(window, aborted, position)
        # Keep the bank object, because a later commit may refill the same bank number
        self.jobs[-1]["geometry"] = window.bank
        if not aborted:
            self.marks.append(("close", position, window.code))
        waiting = self.waiting
        # The window that closes may still be listed as open here
        if waiting is not None and not any(other is not window and other.bank.number == waiting.number
                                           for other in self.windows.values()):
            self.freed_at = position
            waiting.event["_freed_at"] = position
            waiting.event["_freed_by"] = len(self.jobs) - 1

    def abort(self, codes, position):
        for code in sorted(codes):
            window = self.windows.get(code)
            if window is not None and not window.due:
                self.make_due(window, True, position)

    def bank_in_use(self, number, position):
        if any(window.bank.number == number for window in self.windows.values()):
            return True
        for job in self.jobs:
            if job["bank"] != number:
                continue
            age = position - job["position"]
            if age < SOLVE_FRAMES:
                return True
            if age < SOLVE_UNSURE_FRAMES:
                self.timeline.problems.append(f"job of code {job['code']} closed {age} frames before a commit, "
                                              "so its bank may or may not be free")
        return False

    def commit_bank(self, number, commit):
        geom, speed, aperture = quantized_geometry(commit)
        return assoc.Bank(number, geom, aperture, speed)

    def apply(self, event):
        position = event["frame"]
        if "run" in event:
            if int(event["run"]):
                self.run = True
                self.config.epoch = (self.config.epoch + 1) % EPOCHS
            else:
                self.abort(list(self.windows), position)
                self.run = False
        elif "code_en" in event:
            event["_previous_en"] = self.config.code_en
            disabled = self.config.code_en & ~int(event["code_en"])
            self.abort([code for code in self.windows if (disabled >> code) & 1], position)

            # Drop later arrivals that left their detector before the clear
            for code in range(self.config.codes):
                if (disabled >> code) & 1:
                    self.counts[code] = (self.counts[code] + 1) % ENABLE_COUNTS
            self.config.code_en = int(event["code_en"])
        elif "commit" in event:
            target = 1 - self.bank.number
            event["_pending"] = self.bank_in_use(target, position)
            bank = self.commit_bank(target, event["commit"])
            event["_bank"] = bank
            if any(window.bank.number == target for window in self.windows.values()):
                bank.event = event
                self.waiting = bank
                self.freed_at = None
            else:
                self.bank = bank

        # Hold the aborts of a chained write until the write after it, which follows at once
        if not event.get("chain"):
            self.leave()


def mute(samples, channels):
    # Silence hydrophones that hear nothing, as a dead or buried sensor would
    out = samples.copy()
    for ch in channels:
        out[:, ch] = 0
    return out


def segment_script(timeline, frames, setup, reset_reads, commit_writes, record_latency, block_id=cases.BLOCK_ID):
    # Register script of a case in segments, with its events, commits and resets. The top level
    # gives its set-up lines, its reset-value reads, its commit writes, its record latency and its ID.
    lines = []

    def write(after, address, value):
        lines.append(f"{after} W {address:03x} {value & 0xFFFFFFFF:08x}")

    def read(after, address, value, mask=0xFFFFFFFF):
        lines.append(f"{after} R {address:03x} {value & 0xFFFFFFFF:08x} {mask:08x}")

    def chained(after, address, value):
        lines.append(f"{after} C {address:03x} {value & 0xFFFFFFFF:08x}")

    def status(after, run, epoch):
        mask = cases.STATUS_RUN | cases.STATUS_EPOCH_MASK
        read(after, cases.REG_STATUS, (cases.STATUS_RUN if run else 0) | epoch << cases.STATUS_EPOCH_SHIFT, mask)

    def counters(after, segment):
        for slot, value in sorted(segment.counters.items()):
            read(after, cases.REG_COUNTERS + 4 * slot, value)

    records_before = 0
    beats_before = 0
    deferred = []
    for segment in timeline.segments:
        start = segment.first
        if segment.number > 0:
            # The first accesses after reset check the reset values
            reset_reads(read, start)
        lines.extend(setup(start + segment.stopped_frames))
        run = True
        epoch = 1
        for event in segment.events:
            after = event["frame"]
            if "wait_records" in event:
                lines.append(f"{after} D {records_before + int(event['wait_records'])}")
            if "idle" in event:
                lines.append(f"{after} I {int(event['idle'])}")
            # Give a chained write no read-back, so the next write's access phase follows at once
            if "code_en" in event:
                if event.get("chain"):
                    chained(after, cases.REG_CODE_EN, int(event["code_en"]))
                else:
                    write(after, cases.REG_CODE_EN, int(event["code_en"]))
                    read(after, cases.REG_CODE_EN, int(event["code_en"]))
            if "run" in event:
                run = bool(int(event["run"]))
                if run:
                    epoch = (epoch + 1) % EPOCHS
                if event.get("chain"):
                    chained(after, cases.REG_CTRL, int(run))
                else:
                    write(after, cases.REG_CTRL, int(run))
                    status(after, run, epoch)
            if "commit" in event:
                commit_writes(write, event, after)
                write(after, cases.REG_CTRL, int(run) | 2)
                if event["_pending"]:
                    read(after, cases.REG_STATUS, cases.STATUS_PENDING, cases.STATUS_PENDING)
                bank = event["_bank"].number
                # A commit that waits for a window to close is polled later, because frames are held
                # back while a poll runs
                poll = int(event.get("poll_frame", after))
                freed = event.get("_freed_at")
                if poll != after and (freed is None or poll < freed + SOLVE_FRAMES):
                    raise ValueError(f"the poll at frame {poll} comes before the commit of frame {after} can apply")
                polled = [f"{poll} P", f"{poll} R {cases.REG_STATUS:03x} {bank << cases.STATUS_BANK_SHIFT:08x} "
                          f"{cases.STATUS_PENDING | 1 << cases.STATUS_BANK_SHIFT:08x}"]
                if poll == after:
                    lines.extend(polled)
                else:
                    deferred.extend(polled)
        if segment.number + 1 < len(timeline.segments):
            reset = timeline.resets[segment.number]
            cut = cut_beats(reset)
            if cut:
                # Let every record but the last leave, then reset once the sink has taken part of the last
                if not segment.records:
                    raise ValueError(f"the reset at frame {segment.end} cuts a record, but its segment gives none")
                if reset.get("read_id"):
                    raise ValueError(f"the reset at frame {segment.end} cuts a record and cannot follow a read of ID")
                # The last record may be finished up to one record latency after the whole ones have
                # left, and the counters must include it
                whole = len(segment.records) - 1
                lines.append(f"{segment.end} D {records_before + whole}")
                lines.append(f"{segment.end} I {record_latency + DRAIN_WAIT_CYCLES}")
                counters(segment.end, segment)
                beats_before += whole * record.BEATS + cut
                records_before += whole
                lines.append(f"{segment.end} B {beats_before} {int(reset['reset'])} "
                             f"{int(reset.get('offer_frames', 0))}")
                continue
            records_before += len(segment.records)
            beats_before += len(segment.records) * record.BEATS
            if reset.get("drain", True):
                # Let every record of the segment leave before the reset
                lines.append(f"{segment.end} D {records_before}")
                lines.append(f"{segment.end} I {DRAIN_WAIT_CYCLES}")
                counters(segment.end, segment)
            elif segment.records:
                raise ValueError(f"the reset at frame {segment.end} does not wait for the pipeline to drain, "
                                 "so its segment must give no record")
            else:
                # Reset while the last frames are still in the pipeline
                if int(reset.get("delay", 0)):
                    lines.append(f"{segment.end} I {int(reset['delay'])}")
            if reset.get("read_id"):
                # Leave ID on prdata as the reset comes, two cycles after the read's access phase
                read(segment.end, cases.REG_ID, block_id)
            lines.append(f"{segment.end} X {int(reset['reset'])} {int(reset.get('offer_frames', 0))}")
        else:
            counters(frames, segment)
    return regmap.merge_lines(lines, deferred)


def apb_script(timeline, config, scene, frames):
    base = cases.apb_lines(config, scene, 0, {})

    def setup(after):
        return [f"{after} {line.split(' ', 1)[1]}" for line in base]

    def reset_reads(read, start):
        read(start, cases.REG_ID, cases.BLOCK_ID)
        read(start, cases.REG_STATUS, 0)
        read(start, cases.REG_CODE_EN, 0)
        read(start, cases.REG_W_DET, 384)
        read(start, cases.REG_HOLDOFF, 2428)
        read(start, cases.REG_DDC_SHIFT, 17)
        read(start, cases.REG_GEOM_X, 0)

    def commit_writes(write, event, after):
        geom, speed, aperture = quantized_geometry(event["commit"])
        for ch in range(len(geom)):
            write(after, cases.REG_GEOM_X + 4 * ch, geom[ch][0])
            write(after, cases.REG_GEOM_Y + 4 * ch, geom[ch][1])
            write(after, cases.REG_GEOM_Z + 4 * ch, geom[ch][2])
        write(after, cases.REG_SOUND_SPEED, speed)
        write(after, cases.REG_APERTURE, aperture)

    lines = segment_script(timeline, frames, setup, reset_reads, commit_writes, T_FIX)
    return irq_lines(lines, timeline.definition.get("irq_checks"), timeline.segments, frames)


def irq_lines(lines, settings, segments, frames):
    # Add the interrupt checks of a single-segment case
    if not settings:
        return lines
    if len(segments) != 1:
        raise ValueError("interrupt checks need a case without resets")
    extra, problems = regmap.queue_lines(settings, segments[0], frames)
    for text in problems:
        print(f"case problem: {text}", flush=True)
    if problems:
        raise ValueError(f"{len(problems)} problems in the interrupt checks")
    return regmap.merge_lines(lines, extra)


def cut_beats(reset):
    # Beats of the segment's last record that the sink takes before the reset, 0 for none
    beats = int(reset.get("cut_beats", 0))
    if not 0 <= beats < record.BEATS:
        raise ValueError(f"a reset can cut a record after 1 to {record.BEATS - 1} beats, not {beats}")
    return beats


def cut_records(segments, resets, all_records):
    # Keep only the beats that the sink takes of a record cut by a reset, giving each cut with its reset frame
    cuts = []
    offered = 0
    taken = 0
    for segment in segments:
        offered += len(segment.records)
        taken += len(segment.records) * record.BEATS
        if segment.number + 1 < len(segments):
            beats = cut_beats(resets[segment.number])
            if beats:
                all_records[segment.number][-1] = all_records[segment.number][-1][:beats]
                taken += beats - record.BEATS
                cuts.append(({"record": offered - 1, "beats": beats, "taken": taken}, segment.end))
    return cuts


def commit_checks(timeline):
    # For each commit that waited for a window, the job that freed its bank and the first record that used it
    if len(timeline.segments) != 1:
        return []
    segment = timeline.segments[0]
    out = []
    commits = [event for event in segment.events if "commit" in event]
    for number, event in enumerate(commits, 1):
        if "_freed_by" not in event:
            continue
        users = [index for index, job in enumerate(segment.jobs) if job["geometry"] is event["_bank"]]
        out.append({
            "commit": number,
            "frame": event["frame"],
            "freed_by": event["_freed_by"],
            "first_record": users[0] if users else None,
            "bank": event["_bank"].number,
        })
    return out


def segment_counters(segment):
    ingest = segment.front.ingest
    association = segment.association
    toggled = segment.stopped_frames > 0 or any("run" in event for event in segment.events)
    values = {
        cases.CNT_STALE: len(ingest.stale),
        cases.CNT_WRAPS: len(ingest.wraps),
        cases.CNT_RECORDS: len(segment.records),
        cases.CNT_ARR_DROPPED: association.arr_dropped,
        cases.CNT_DUPLICATES: association.duplicates,
        CNT_STOPPED: len(segment.stopped),
        CNT_LATE: sum(1 for entry in segment.records if entry["status"] >> record.STATUS_BITS["LATE"] & 1),
    }
    # Whether frames dropped while RUN is low count as accepted frames or gaps is not stated, so those
    # two counters are read only where no frame was dropped that way
    if not toggled:
        values[cases.CNT_FRAMES] = len(ingest.source)
        values[cases.CNT_GAPS] = len(ingest.gaps)
    return values


def build(name, definition, out):
    scene = signal.Scene(definition)
    config = cases.make_config(definition, scene)
    if "frames" not in definition:
        raise ValueError("a timeline case gives its frame count")
    frames = int(definition["frames"])
    scene.frame_count = frames
    print(f"synthesizing {frames} frames, {len(scene.pings)} pings", flush=True)
    indices, samples = scene.synthesize()
    if definition.get("muted_channels"):
        samples = mute(samples, definition["muted_channels"])

    timeline = Timeline(definition, scene, config, frames)
    first_bank = assoc.Bank(cases.FIRST_BANK, scene.geom, scene.aperture_reg, scene.sound_speed_reg)
    all_records = []
    record_banks = []
    for segment in timeline.segments:
        print(f"segment {segment.number}: frames {segment.first} to {segment.end}", flush=True)
        association = timeline.run_segment(segment, indices, samples, first_bank)
        if segment.open_at_end and segment.number + 1 == len(timeline.segments):
            timeline.problems.append(f"{segment.open_at_end} windows are still open at the end of the frames")
        last = segment.number + 1 == len(timeline.segments)
        for job in segment.jobs:
            if not last and job["position"] >= segment.end - UNSURE_FRAMES:
                timeline.problems.append(f"a window of code {job['code']} closes at frame {job['position']}, "
                                         f"too near the reset at frame {segment.end}")
            if last and job["position"] > segment.end - cases.CLOSE_MARGIN_FRAMES and not job["aborted"]:
                timeline.problems.append(f"a window of code {job['code']} closes at frame {job['position']}, "
                                         f"too near frame {segment.end}")
        for number, job in enumerate(segment.jobs):
            bank = job["geometry"]
            entry = solver.build_record(job, bank)
            # With the sink stalled, the queue fills and the next finished record finds it full
            if definition.get("late_from_stall") and number == FIX_DEPTH:
                entry["status"] |= 1 << record.STATUS_BITS["LATE"]
            segment.records.append(entry)
            record_banks.append({"geometry": bank.geom, "scale": bank.scale})
            names = "|".join(record.status_names(entry["status"]))
            print(f"  job {number} code {job['code']} bank {job['bank']} closed at frame {job['position']}: {names}",
                  flush=True)
        segment.counters = segment_counters(segment)
        all_records.append([record.pack(entry, sequence) for sequence, entry in enumerate(segment.records)])

    # Keep only the beats that the sink takes of a record cut by a reset
    cuts = []
    for cut, frame in cut_records(timeline.segments, timeline.resets, all_records):
        del record_banks[cut["record"] - len(cuts)]
        cuts.append(cut)
        print(f"  record {cut['record']} cut by the reset at frame {frame} after {cut['beats']} beats, "
              f"{cut['taken']} beats in all", flush=True)

    for text in timeline.problems:
        print(f"case problem: {text}", flush=True)
    if timeline.problems:
        raise ValueError(f"{len(timeline.problems)} problems in the case timeline")

    out = pathlib.Path(out)
    out.mkdir(parents=True, exist_ok=True)
    cases.write_frames(out / "frames.hex", indices, samples)
    lines = apb_script(timeline, config, scene, frames)
    (out / "apb.txt").write_text("\n".join(lines) + "\n")
    beats = [entry for group in all_records for entry in group]
    record.write_beats(out / "expected.hex", beats)
    whole = [entry for entry in beats if len(entry) == record.BEATS]
    trace.write_jobs(out / "jobs.json", [(job, job["geometry"]) for segment in timeline.segments
                                         for job in segment.jobs])
    cases.write_settings(out / "case.txt", definition, frames, len(whole), scene.seed,
                         int(definition.get("drain_cycles", cases.DRAIN_CYCLES)), cuts)

    truth = scene.truth()
    (out / "truth.json").write_text(json.dumps({"pings": truth}, indent=1))
    expect = definition.get("expect", {})
    messages = [m for segment in timeline.segments for m in segment.messages]
    model = {
        "case": name,
        "geometry": scene.geom,
        "sound_speed": scene.sound_speed_reg,
        "scale": first_bank.scale,
        "channels": cases.CHANNELS,
        "expect": dict({"status": ["VALID"], "mask": (1 << cases.CHANNELS) - 1, "arrival_us": 2.0, "fix_mm": None},
                       **expect),
        "t_fix": T_FIX,
        "segments": [len(segment.records) - bool(cut_beats(reset))
                     for segment, reset in zip(timeline.segments, timeline.resets + [{}])],
        "record_banks": record_banks,
        "records": [record.unpack(entry) for entry in whole],
        "arrival_errors_us": cases.arrival_errors([m for m in messages if not m.get("dropped")], truth),
    }
    if cuts:
        model["cuts"] = cuts
    commits = commit_checks(timeline)
    if commits:
        model["commit_checks"] = commits
    (out / "model.json").write_text(json.dumps(model, indent=1))
    print(f"wrote {out}: {frames} frames, {len(whole)} whole records and {len(cuts)} cut in "
          f"{len(timeline.segments)} segments", flush=True)
    return 0


def describe(name):
    # Print where arrivals, opens and closes fall, to place the events of a new case
    definition = cases.load_definition(name)
    scene = signal.Scene(definition)
    config = cases.make_config(definition, scene)
    frames = int(definition["frames"])
    scene.frame_count = frames
    indices, samples = scene.synthesize()
    if definition.get("muted_channels"):
        samples = mute(samples, definition["muted_channels"])
    timeline = Timeline(definition, scene, config, frames)
    first_bank = assoc.Bank(cases.FIRST_BANK, scene.geom, scene.aperture_reg, scene.sound_speed_reg)
    for segment in timeline.segments:
        association = timeline.run_segment(segment, indices, samples, first_bank)
        print(f"segment {segment.number}: frames {segment.first} to {segment.end}, window {first_bank.window}")
        for kind, position, code in association.marks:
            print(f"  {position:7d} {kind:8s} code {code}")
        for job in segment.jobs:
            print(f"  job code {job['code']} bank {job['bank']} closed at {job['position']} mask {job['mask']:02x} "
                  f"aborted {job['aborted']} few {job['few']}")
        print(f"  dropped {association.arr_dropped}, duplicates {association.duplicates}, "
              f"open at end {len(association.windows)}")
    for text in timeline.problems:
        print(f"case problem: {text}")


def main(argv=None):
    import argparse
    parser = argparse.ArgumentParser(description="Show where the arrivals, opens and closes of a case fall.")
    parser.add_argument("--case", required=True, help="case name, a file in dv/tests/cases without .json")
    args = parser.parse_args(argv)
    describe(args.case)
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
