# Stimulus and expected files of the solver benches


def flags_word(job):
    return (job["gap"] << 4) | (job["aborted"] << 3) | (job["duplicate"] << 2) | \
        (job["few"] << 1) | int(job["overflow"])


def register_writes(entries):
    # Take the register writes of one solve trace, cycles counted from the accepted job
    writes = []
    for item in entries:
        if item["dst_kind"] == "reg":
            writes.append((item["cycle"] + item["latency"] - 1, 0 if item["unit"] == "main" else 1,
                           item["dst"], item["result"]))
    writes.sort()
    return writes


def write_expected(handle, words, writes):
    # Write the record words and engine writes that the bench compares
    handle.write(" ".join(f"{word:x}" for word in words) + f" {len(writes)}\n")
    for cycle, unit, dst, value in writes:
        handle.write(f"{unit} {cycle} {dst} {value:x}\n")


def verdict(path, program, kind, rules):
    # Fail on any case whose record breaks its rule, or on a missing or unreadable list
    lines = path.read_text().splitlines() if path.exists() else []
    if not lines:
        print(f"{program}: no {kind} verdicts in {path}")
        return 1
    failed = [line for line in lines if not line.startswith("PASS ")]
    for line in lines:
        print(f"{program}: {line}")
    print(f"{program}: {len(lines) - len(failed)} of {len(lines)} cases meet {rules}")
    return 1 if failed else 0
