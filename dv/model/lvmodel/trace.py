# Engine operation trace against the model

import json
import types

import softfloatpy as sf

from . import record, solver

MAIN_OPS = ("NOP", "FMA", "ADD", "MUL", "CVT", "LDX", "CMP", "SEL", "ABS", "NEG", "CPYS", "MOV")
CMP_KINDS = ("LT", "LE", "EQ", "NONFINITE")
LONG_OPS = ("NOP", "DIV", "SQRT")

MAIN_FIELDS = ("neg_a", "neg_c", "dst", "src_a", "src_b", "src_c", "cmp", "sticky", "pred", "scale")
LONG_FIELDS = ("dst", "src_a", "src_b")
REGISTER_FIELDS = ("src_a", "src_b", "src_c")
REGISTER_VALUES = ("a", "b", "c")
CHAN_VALUES = ("start0", "start1", "start2")
REF_VALUES = ("ref_x", "ref_y", "ref_z")
DIVERGED_BIT = 4


def job_entry(job, bank):
    # Keep what a solve reads, so the checker can step the program again
    keys = ("code", "bank", "ref_ch", "mask", "count", "range_diff", "aborted", "position")
    return {**{key: job[key] for key in keys}, "geometry": bank.geom}


def write_jobs(path, pairs):
    path.write_text(json.dumps([job_entry(job, bank) for job, bank in pairs]))


def named_results(trace):
    # Map the operation list's value names to the last result of that name
    document = solver.operation_list()
    names = {}
    for item in document["cycles"]:
        for unit in ("main", "long"):
            if item.get(unit):
                names[(item["cycle"], unit)] = item[unit]["value"]
    out = {}
    for entry in trace:
        name = names.get((entry["program_cycle"], entry["unit"]))
        if name is not None:
            out[name] = entry["result"]
    return out


def chan_fix(trace):
    # The Chan fix plus the reference coordinates, added as the engine adds them, and any names not found
    values = named_results(trace)
    missing = [name for name in CHAN_VALUES + REF_VALUES if name not in values]
    if missing:
        return None, missing
    return [solver.from_f32(sf.f32_add(solver.to_f32(values[chan]), solver.to_f32(values[ref])))
            for chan, ref in zip(CHAN_VALUES, REF_VALUES)], []


def expected_trace(entry):
    # Step the scheduled program for one job, as the engine should see it
    return solver.solve_trace(entry, types.SimpleNamespace(geom=entry["geometry"]))


class Seen:
    """One job's issues and write-backs as the testbench logged them."""

    def __init__(self, cycle, code, aborted, preds):
        self.cycle = cycle
        self.code = code
        self.aborted = aborted
        self.issues = []
        self.main_writes = {}
        self.long_writes = {}
        self.preds = [(cycle, preds)]

    def pred_at(self, cycle):
        value = None
        for when, bits in self.preds:
            if when > cycle:
                break
            value = bits
        return value


def parse_issue(kind, cycle, parts):
    # Decode one main (M) or long (L) issue line of the engine trace
    if kind == "M":
        values = [int(value) for value in parts[2:13]]
        fields = dict(zip(MAIN_FIELDS, values[1:]))
        fields["cmp"] = CMP_KINDS[fields["cmp"]]
        a, b, c, ext = (int(value, 16) for value in parts[13:17])
        bits = int(parts[17], 16)
        operands = {"a": a, "b": b, "c": c, "ext": ext, "pred": bits >> fields["pred"] & 1}
        return {"cycle": cycle, "unit": "main", "op": MAIN_OPS[values[0]], "fields": fields, "operands": operands}
    values = [int(value) for value in parts[2:6]]
    fields = dict(zip(LONG_FIELDS, values[1:]))
    operands = {"a": int(parts[6], 16), "b": int(parts[7], 16)}
    return {"cycle": cycle, "unit": "long", "op": LONG_OPS[values[0]], "fields": fields, "operands": operands}


def read_seen(path):
    jobs = []
    preds = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        parts = line.split()
        if not parts:
            continue
        try:
            kind = parts[0]
            cycle = int(parts[1])
            if kind == "R":
                continue
            if kind == "J":
                jobs.append(Seen(cycle, int(parts[2]), bool(int(parts[3])), preds))
            elif kind == "P":
                preds = int(parts[2], 16)
                if jobs:
                    jobs[-1].preds.append((cycle, preds))
            elif not jobs:
                raise ValueError("an engine event before the first job")
            elif kind in ("M", "L"):
                jobs[-1].issues.append(parse_issue(kind, cycle, parts))
            elif kind == "W":
                jobs[-1].main_writes[cycle] = (int(parts[2]), int(parts[3], 16))
            elif kind == "V":
                jobs[-1].long_writes[cycle] = (int(parts[2]), int(parts[3], 16))
            else:
                raise ValueError(f"unknown event {kind}")
        except (IndexError, ValueError, KeyError) as error:
            raise ValueError(f"{path.name} line {number} does not parse ({error}): {line[:80]!r}") from None
    return jobs


def seen_result(job, issue, want):
    # Registers are written in the cycle before they can be read, a predicate shows from its ready cycle
    if want["dst_kind"] == "pred":
        bits = job.pred_at(issue["cycle"] + want["latency"])
        return None if bits is None else bits >> want["dst"] & 1
    writes = job.long_writes if issue["unit"] == "long" else job.main_writes
    write = writes.get(issue["cycle"] + want["latency"] - 1)
    return write[1] if write and write[0] == want["dst"] else None


def seen_sources(issue, want):
    # Read the operands that the model names, in its order, from the logged fields
    registers = iter(zip(REGISTER_FIELDS, REGISTER_VALUES))
    indices = []
    values = []
    for kind in want["src_kinds"]:
        if kind == "reg":
            field, value = next(registers)
            indices.append(issue["fields"][field])
            values.append(issue["operands"][value])
        elif kind == "pred":
            indices.append(issue["fields"]["pred"])
            values.append(issue["operands"]["pred"])
        else:
            indices.append(None)
            values.append(issue["operands"]["ext"])
    return indices, values


def seen_destination(issue, want):
    return issue["fields"]["pred"] if want["dst_kind"] == "pred" else issue["fields"]["dst"]


def describe(op, indices, values, result):
    operands = " ".join(f"{'ext' if index is None else index}={value:08x}" for index, value in zip(indices, values))
    shown = "nothing written" if result is None else f"{result:08x}"
    return f"{op}({operands}) -> {shown}"


def compare_job(number, want, seen):
    # Return the first difference in issue order, or None
    issues = sorted(seen.issues, key=lambda item: (item["cycle"], item["unit"] != "main"))
    for index in range(max(len(want), len(issues))):
        if index >= len(issues):
            return f"job {number}: the engine issued {len(issues)} operations, the model {len(want)}"
        got = issues[index]
        cycle = got["cycle"] - seen.cycle
        if index >= len(want):
            return f"job {number} cycle {cycle} after the job: extra {got['unit']} operation {got['op']}"
        expected = want[index]
        where = (f"job {number} code {seen.code} program cycle {expected['program_cycle']} "
                 f"{expected['unit']} {expected['op']}")
        if cycle != expected["cycle"] or got["unit"] != expected["unit"] or got["op"] != expected["op"]:
            return f"{where}: issued {cycle - expected['cycle']:+d} cycles from its place as {got['unit']} {got['op']}"
        flags = [name for name in ("neg_a", "neg_c") if got["unit"] == "main" and got["fields"][name] != expected[name]]
        indices, values = seen_sources(got, expected)
        destination = seen_destination(got, expected)
        result = seen_result(seen, got, expected)
        if (flags or indices != expected["srcs"] or values != expected["operands"]
                or destination != expected["dst"] or result != expected["result"]):
            return (f"{where}: expected {describe(expected['op'], expected['srcs'], expected['operands'], expected['result'])}"
                    f" into {expected['dst_kind']} {expected['dst']}, seen {describe(got['op'], indices, values, result)} "
                    f"into {destination}" + (f", {' and '.join(flags)} differ" if flags else ""))
    return None


def check(tally, folder, model):
    """Compares every engine operation of every solved job with the model, one by one."""
    jobs_path = folder / "jobs.json"
    trace_path = folder / "trace.txt"
    print("engine operations against the model", flush=True)
    if not tally.check(jobs_path.exists() and trace_path.exists(), "jobs.json and trace.txt are present",
                       kind="trace"):
        return
    try:
        jobs = json.loads(jobs_path.read_text())
        seen = read_seen(trace_path)
    except (OSError, ValueError) as error:
        tally.check(False, f"trace input unreadable: {error}", kind="trace")
        return
    received = record.read_offered(folder / "records.hex", model.get("cuts"))
    tally.check(len(seen) == len(jobs), f"{len(seen)} jobs reached the solver, {len(jobs)} in the model",
                kind="trace")
    operations = 0
    for number, (entry, got) in enumerate(zip(jobs, seen)):
        if entry["aborted"] or got.aborted:
            tally.check(entry["aborted"] == got.aborted and not got.issues,
                        f"job {number} aborted in the model {entry['aborted']} and the block {got.aborted}, "
                        f"{len(got.issues)} engine operations", kind="trace")
            continue
        want = expected_trace(entry)
        problem = compare_job(number, want, got)
        operations += len(want)
        tally.check(problem is None, problem or f"job {number} code {entry['code']}: {len(want)} engine "
                    "operations equal to the model", kind="trace")
        # Only a VALID record reports the Chan fix, because an invalid one holds NaN in its position fields
        diverged = number < len(received) and received[number] and received[number]["status"] >> DIVERGED_BIT & 1
        if diverged and received[number]["status"] & 1:
            fix, missing = chan_fix(want)
            seen_fix = [received[number][key] for key in ("x", "y", "z")]
            if missing:
                # Fail rather than skip, because the Chan fix cannot be found without these names
                tally.check(False, f"record {number} with DIVERGED: the solver operation list names no "
                            f"{', '.join(missing)}, so the Chan fix cannot be taken from the model's trace",
                            kind="diverged_chan")
                continue
            tally.check(fix == seen_fix, f"record {number} with DIVERGED reports the Chan fix "
                        f"{' '.join(f'{v:08x}' for v in fix)}, seen {' '.join(f'{v:08x}' for v in seen_fix)}",
                        kind="diverged_chan")
    print(f"measured {operations} engine operations compared with the model")
