# Float64 Levee-USBL reference

import math

import numpy as np

from . import float_frontend, frontend, signal, usbl_source

MATCH_LIMIT_SAMPLES = float_frontend.MATCH_LIMIT_US * 1e-6 * signal.SAMPLE_RATE
FLAT = 2.0 ** -19
RESIDUAL_LIMIT = 0.125
NORM_LIMIT = 0.05


def wrap_half(value):
    return (np.asarray(value, dtype=float) + 0.5) % 1.0 - 0.5


def nco_rate(config):
    return config.nco_fword / 2.0 ** 32


class RelativeFrontEnd(float_frontend.FloatFrontEnd):
    def corr_time(self, position, ch, code):
        # Count from base_index, because float64 rounds absolute times near 2**48 to 1/16 sample
        whole = frontend.signed(self.ingest.index[position] - self.base_index, 48)
        delay = self.config.cable[ch] / frontend.FRAC + frontend.DDC_DELAY + 32 * self.config.code_len[code] - 4
        return whole - delay


def front_arrivals(indices, samples, config, base_index):
    """Arrivals of the float64 front end, each with its time in samples from base_index and its phase in turns."""
    front = RelativeFrontEnd(indices, samples, config, base_index, phase=True)
    return front.arrivals()


def ping_arrivals(arrivals, truth, channels):
    # Take, for every ping and element, the arrival of its code nearest the direct path or the echo
    table = [[None] * channels for _ in truth]
    for arrival in arrivals:
        ch = arrival["ch"]
        best = None
        for number, ping in enumerate(truth):
            if ping["code"] != arrival["code"]:
                continue
            for path in ("from_start", "echo_from_start"):
                if path not in ping:
                    continue
                error = arrival["time"] - ping[path][ch]
                if abs(error) <= MATCH_LIMIT_SAMPLES and (best is None or abs(error) < abs(best[1])):
                    best = (number, error, path)
        if best is None:
            continue
        number, error, path = best
        previous = table[number][ch]
        if previous is None or abs(error) < abs(previous["error"]):
            table[number][ch] = dict(arrival, error=error, path="direct" if path == "from_start" else "echo")
    return table


def unwrap(times, phases, mask, trim_turns, cable_samples, rate):
    """Float64 unwrap of one ping: reference, participating mask and F_i in cycles.

    times and phases hold None for elements without an arrival. The reference is the earliest arrival,
    also outside the mask, and takes part only when its own bit is set.
    """
    heard = [ch for ch, time in enumerate(times) if time is not None]
    if not heard:
        return None
    reference = min(heard, key=lambda ch: (times[ch], ch))
    psi = {ch: phases[ch] + cable_samples[ch] * rate + trim_turns[ch] for ch in heard}
    taking = 0
    fine = [0.0] * len(times)
    error = [0.0] * len(times)
    for ch in heard:
        if not (mask >> ch) & 1:
            continue
        taking |= 1 << ch
        if ch == reference:
            continue
        coarse = (times[ch] - times[reference]) * rate
        error[ch] = float(wrap_half((psi[reference] - psi[ch]) - coarse))
        fine[ch] = coarse + error[ch]
    return {"ref_ch": reference, "mask": taking, "count": bin(taking).count("1"), "fine": fine, "error": error}


def solve(fine, mask, elements, speed, rate, planar=False, below=False, residual_limit=RESIDUAL_LIMIT,
          norm_limit=NORM_LIMIT, reference=None):
    """Centred least-squares direction from F_i in cycles over the elements in mask, F against reference."""
    chosen = [ch for ch in range(len(fine)) if (mask >> ch) & 1]
    wavelength = speed / (rate * signal.SAMPLE_RATE)
    b = np.asarray([elements[ch] for ch in chosen], dtype=float).reshape(-1, 3)
    if planar:
        b[:, 2] = 0.0
    r = wavelength * np.asarray([fine[ch] for ch in chosen], dtype=float)
    out = {"u": [math.nan] * 3, "v": [math.nan] * 3, "norm": math.nan, "rho": math.nan, "clamped": False,
           "singular": False, "few": len(chosen) < (3 if planar else 4), "residual": False}
    if len(chosen) < 2:
        out["singular"] = True
        return out
    db = b - b.mean(axis=0)
    dr = r - r.mean()

    # Judge flatness by the smallest eigenvalue against the trace and the reference's squared
    # distance from the mean, in the plane for a planar array
    axes = 2 if planar else 3
    normal = db[:, :axes].T @ db[:, :axes]
    g = db[:, :axes].T @ dr
    eigenvalues = np.linalg.eigvalsh(normal)
    offset = 0.0
    if reference is not None:
        offset = float(np.sum((b.mean(axis=0) - np.asarray(elements[reference], dtype=float))[:axes] ** 2))
    if eigenvalues[0] <= FLAT * (float(np.trace(normal)) + offset):
        out["singular"] = True
        return out

    # Solve N u = -g
    x = np.linalg.solve(normal, -g)
    if planar:
        radicand = 1.0 - float(x @ x)
        out["clamped"] = radicand < 0.0
        z = math.sqrt(max(radicand, 0.0))
        u = np.array([x[0], x[1], -z if below else z])
    else:
        out["v"] = [float(value) for value in x]
        out["norm"] = float(np.linalg.norm(x))
        u = x / out["norm"]

    # Residual against the fitted plane wave, in cycles
    residual = (dr + db @ u) / wavelength
    out["u"] = [float(value) for value in u]
    out["rho"] = float(math.sqrt(np.mean(residual ** 2)))
    out["residual"] = out["rho"] > residual_limit or (not planar and abs(out["norm"] - 1.0) > norm_limit)
    return out


def angle_deg(u, v):
    u = np.asarray(u, dtype=float)
    v = np.asarray(v, dtype=float)
    if not (np.all(np.isfinite(u)) and np.all(np.isfinite(v))):
        return math.nan
    cosine = float(np.dot(u, v) / (np.linalg.norm(u) * np.linalg.norm(v)))
    return math.degrees(math.acos(max(-1.0, min(1.0, cosine))))


def slips(fine, exact, mask, reference=None):
    """Elements in mask whose F lies nearer another integer than the truth, against the same reference."""
    count = 0
    for ch in range(len(fine)):
        if (mask >> ch) & 1 and ch != reference and abs(fine[ch] - exact[ch]) >= 0.5:
            count += 1
    return count


def ping_reference(entries, truth_entry, scene, config, bank):
    # Unwrap and solve one ping from its float64 arrivals, and judge it against the truth
    times = [None if entry is None else entry["time"] for entry in entries]
    phases = [None if entry is None else entry["phase"] for entry in entries]
    rate = nco_rate(config)
    trims = [value / usbl_source.TRIM_SCALE for value in bank["trim"]]
    cables = [value / signal.CABLE_SCALE for value in config.cable]
    result = unwrap(times, phases, bank["mask"], trims, cables, rate)
    if result is None:
        return None
    elements = [[value / usbl_source.ELEM_SCALE for value in entry] for entry in bank["elements"]]
    speed = bank["sound_speed"] / 65536.0
    result.update(solve(result["fine"], result["mask"], elements, speed, rate, bank["planar"], bank["below"],
                        reference=result["ref_ch"]))

    # Judge against the echo's own path when every element took the echo
    paths = {entries[ch]["path"] for ch in range(len(entries)) if (result["mask"] >> ch) & 1}
    result["path"] = paths.pop() if len(paths) == 1 else "mixed"
    if result["path"] == "echo":
        exact = usbl_source.true_fine(truth_entry, result["ref_ch"], scene.carrier_hz, "echo_tau")
        result["true_u"] = truth_entry["echo_direction"]
    else:
        exact = usbl_source.true_fine(truth_entry, result["ref_ch"], scene.carrier_hz)
        result["true_u"] = truth_entry["direction"]
    result["exact_fine"] = exact
    result["slips"] = slips(result["fine"], exact, result["mask"], result["ref_ch"])
    result["fine_error"] = [result["fine"][ch] - exact[ch] if (result["mask"] >> ch) & 1 else 0.0
                            for ch in range(len(exact))]
    result["direction_error_deg"] = angle_deg(result["u"], result["true_u"])
    return result


def reference(result, bank=None):
    """Float64 unwrap and direction of every ping of a usbl_front.model_case result, with its truth."""
    scene = result["scene"]
    config = result["config"]
    bank = bank or scene.bank()
    truth = scene.truth()
    print("running the float64 phase front end", flush=True)
    arrivals = [a for a in front_arrivals(result["indices"], result["samples"], config, scene.start_index)
                if a["position"] < result["frames"]]
    table = ping_arrivals(arrivals, truth, scene.channels)
    return [ping_reference(entries, entry, scene, config, bank) for entries, entry in zip(table, truth)]


def rms(values):
    values = [value for value in values if value is not None]
    if not values or any(not math.isfinite(value) for value in values):
        return math.nan
    return math.sqrt(sum(value * value for value in values) / len(values))


def summary(pings):
    """rms direction error (degrees), slipped elements and elements judged, over the pings."""
    solved = [ping for ping in pings if ping is not None]
    errors = [ping["direction_error_deg"] for ping in solved]
    slipped = sum(ping["slips"] for ping in solved)
    judged = sum(max(0, ping["count"] - ((ping["mask"] >> ping["ref_ch"]) & 1)) for ping in solved)
    return {"rms_direction_deg": rms(errors), "slips": slipped, "elements": judged,
            "missing": len(pings) - len(solved)}
