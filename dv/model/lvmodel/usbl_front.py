# Levee-USBL front end, association and unwrap, bit for bit

import copy
import math

import numpy as np

from . import assoc, cases, frontend, timeline, usbl_source

# CORDIC
CORDIC_STAGES = 16
ANGLE_BITS = 20
TURN_BITS = 16
ACC_BITS = 35
CORDIC_KEEP = 24

# Unwrap
FINE_BITS = 32
FINE_FRAC = 20
MARGIN_LIMIT_DEFAULT = 0x4000
MIN_ARRIVALS = 3


def cordic_table():
    return [int(round(math.atan(2.0 ** -i) / (2.0 * math.pi) * 2 ** ANGLE_BITS)) for i in range(CORDIC_STAGES)]


def bit_length(values):
    # Exact for the 34-bit magnitudes here, because float64 holds them exactly
    _, exponent = np.frexp(values.astype(np.float64))
    return np.where(values > 0, exponent, 0).astype(np.int64)


def cordic_phase(ci, cq):
    """Phase of every correlation sample in turns * 2**16, as lv_cordic gives it."""
    i = np.asarray(ci, dtype=np.int64)
    q = np.asarray(cq, dtype=np.int64)
    zero = (i == 0) & (q == 0)

    # Normalize so the larger magnitude fills the top of 35 bits, then keep 24 bits
    magnitude = (i ^ (i >> 63)) | (q ^ (q >> 63))
    shift = ACC_BITS - 1 - bit_length(magnitude)
    x = (i << shift) >> (ACC_BITS - CORDIC_KEEP)
    y = (q << shift) >> (ACC_BITS - CORDIC_KEEP)

    # Turn the left half-plane by half a turn
    z = np.full(i.shape, 8, dtype=np.int64)
    left = x < 0
    x = np.where(left, -x, x)
    y = np.where(left, -y, y)
    z = np.where(left, z + (1 << (ANGLE_BITS - 1)), z)

    # Rotate towards the +I axis
    for stage, angle in enumerate(cordic_table()):
        up = y >= 0
        x, y, z = (np.where(up, x + (y >> stage), x - (y >> stage)),
                   np.where(up, y - (x >> stage), y + (x >> stage)),
                   np.where(up, z + angle, z - angle) & ((1 << ANGLE_BITS) - 1))
    return np.where(zero, 0, z >> (ANGLE_BITS - TURN_BITS))


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def unwrap(job, mask, trim, nco_fword, cable, margin_limit, channels=usbl_source.ELEMENTS):
    """Fine differences F (signed Q12.20 cycles) and MARGIN of one job, from its bank's mask and trims."""
    reference = job["ref_ch"]
    psi = []
    coarse = []
    for ch in range(channels):
        cable_term = ((cable[ch] * nco_fword + (1 << 23)) >> 24) % (1 << ANGLE_BITS)
        psi.append((job["phase"][ch] * 16 + cable_term + trim[ch] * 16) % (1 << ANGLE_BITS))
        coarse.append(wrap((job["dt"][ch] * nco_fword + (1 << 23)) >> 24, FINE_BITS))

    taking = job["mask"] & mask
    fine = [0] * channels
    error = [0] * channels
    margin = False
    for ch in range(channels):
        if not (taking >> ch) & 1 or ch == reference:
            continue
        measured = (psi[reference] - psi[ch]) % (1 << ANGLE_BITS)
        error[ch] = wrap(measured - coarse[ch], ANGLE_BITS)
        fine[ch] = wrap(coarse[ch] + error[ch], FINE_BITS)
        if abs(error[ch]) > margin_limit * 16:
            margin = True
    return {
        "arrival_mask": job["mask"],
        "arrival_count": job["count"],
        "mask": taking,
        "count": bin(taking).count("1"),
        "fine": fine,
        "error": error,
        "coarse": coarse,
        "psi": psi,
        "margin": margin,
    }


def fine_cycles(value):
    return value / float(1 << FINE_FRAC)


# Geometry banks

def bank_registers(entry):
    """The shadowed registers of a commit, from scene-style keys in metres, m/s and turns."""
    elements = [[float(v) for v in e] for e in entry["elements"]]
    elements += [[0.0, 0.0, 0.0]] * (usbl_source.ELEMENTS - len(elements))
    array = entry.get("array", {})
    mask = int(array.get("mask", (1 << len(entry["elements"])) - 1))
    trims = [float(v) for v in entry.get("phase_trim", [])]
    trims += [0.0] * (usbl_source.ELEMENTS - len(trims))
    aperture = float(entry.get("aperture", usbl_source.aperture_of(elements, mask)))
    return {
        "elements": [[usbl_source.quantize_element(v) for v in e] for e in elements],
        "sound_speed": int(round(float(entry["sound_speed"]) * 65536)),
        "aperture": int(round(aperture * 65536)),
        "mask": mask,
        "planar": bool(array.get("planar", False)),
        "below": bool(array.get("below", False)),
        "trim": [usbl_source.quantize_trim(v) for v in trims],
    }


class UsblBank(assoc.Bank):
    def __init__(self, number, registers):
        super().__init__(number, registers["elements"], registers["aperture"], registers["sound_speed"])
        self.registers = registers
        self.mask = registers["mask"]
        self.planar = registers["planar"]
        self.below = registers["below"]
        self.trim = registers["trim"]
        self.phase_window = assoc.phase_window(self.window)


# Timeline of the phase build

class PhaseFrontEnd(timeline.TimelineFrontEnd):
    def __init__(self, indices, samples, config, positions, starts):
        super().__init__(indices, samples, config, positions, starts)
        self.phase = cordic_phase(self.corr.ci, self.corr.cq)

    def sample_phase(self, code, local):
        # Hand each sample's phase to its detector
        return int(self.phase[code, local])


class PhaseAssociation(timeline.TimelineAssociation):
    phase_build = True
    min_arrivals = MIN_ARRIVALS

    def commit_bank(self, number, commit):
        return UsblBank(number, bank_registers(commit))


class PhaseTimeline(timeline.Timeline):
    def make_front_end(self, indices, samples, config, positions, starts):
        return PhaseFrontEnd(indices, samples, config, positions, starts)

    def make_association(self, config, first_bank):
        return PhaseAssociation(config, first_bank, self)


def unwrap_job(job, config):
    bank = job["geometry"]
    out = dict(job)
    out.update(unwrap(job, bank.mask, bank.trim, config.nco_fword, config.cable,
                      getattr(config, "margin_limit", MARGIN_LIMIT_DEFAULT), config.channels))
    return out


JOB_KEYS = ("code", "bank", "t_ref", "ref_ch", "mask", "count", "arrival_mask", "arrival_count", "dt", "phase",
            "fine", "margin", "gap", "aborted", "duplicate", "few", "overflow", "position", "segment")


def job_entry(job):
    """A job after the unwrap as plain values, with the registers of its bank, for a JSON trace."""
    entry = {key: job[key] for key in JOB_KEYS}
    entry["margin"] = bool(entry["margin"])
    entry["registers"] = job["geometry"].registers
    return entry


def run_jobs(indices, samples, config, first_bank, events=(), frames=None):
    """Jobs after the unwrap, in close order over every reset segment, and the timeline that made them.

    config is a frontend.Config with an optional margin_limit, first_bank a UsblBank (bank 1, the one the
    first COMMIT fills), events the Levee-TDOA timeline events, with commits given in scene keys.
    """
    frames = len(indices) if frames is None else int(frames)
    line = PhaseTimeline({"events": list(events)}, None, config, frames)
    jobs = []
    for segment in line.segments:
        line.run_segment(segment, indices, samples, first_bank)
        for job in segment.jobs:
            job["segment"] = segment.number
            jobs.append(unwrap_job(job, config))
    return jobs, line


def model_config(definition, scene):
    config = cases.make_config(definition, scene)
    config.margin_limit = int(definition.get("registers", {}).get("margin_limit", MARGIN_LIMIT_DEFAULT))
    return config


def model_case(definition):
    """Synthesize a scene definition and run it through the phase build to unwrapped jobs."""
    scene = usbl_source.Scene(definition)
    config = model_config(definition, scene)
    bank = UsblBank(cases.FIRST_BANK, scene.bank())
    fixed_frames = definition.get("frames")
    if fixed_frames is None:
        view = copy.copy(bank)
        view.window = bank.phase_window
        scene.frame_count = cases.provisional_frames(scene, config, view)
    else:
        scene.frame_count = int(fixed_frames)
    print(f"synthesizing {scene.frame_count} frames, {len(scene.pings)} pings", flush=True)
    indices, samples = scene.synthesize()
    print("running the phase-build front end", flush=True)
    jobs, line = run_jobs(indices, samples, config, bank, definition.get("events", []), scene.frame_count)

    # Trim the tail as the Levee-TDOA case writer does
    frames = scene.frame_count
    last_close = max((job["position"] for job in jobs), default=0)
    if fixed_frames is None:
        frames = min(frames, last_close + cases.TAIL_FRAMES)
        if line.segments[-1].open_at_end:
            raise ValueError(f"{line.segments[-1].open_at_end} windows are still open at the end of the frames")
    elif jobs and last_close > frames - cases.CLOSE_MARGIN_FRAMES and not jobs[-1]["aborted"]:
        raise ValueError(f"the last window closes at frame {last_close}, too near the end")
    for segment in line.segments[:-1]:
        for job in segment.jobs:
            if job["position"] >= segment.end - timeline.UNSURE_FRAMES:
                line.problems.append(f"a window of code {job['code']} closes at frame {job['position']}, "
                                     f"too near the reset at frame {segment.end}")
    for text in line.problems:
        print(f"case problem: {text}", flush=True)
    if line.problems:
        raise ValueError(f"{len(line.problems)} problems in the case timeline")
    for number, job in enumerate(jobs):
        print(f"  job {number} code {job['code']} bank {job['bank']} closed at frame {job['position']}: "
              f"mask {job['mask']:02x} ref {job['ref_ch']} margin {int(job['margin'])}", flush=True)
    return {
        "scene": scene,
        "config": config,
        "bank": bank,
        "indices": indices[:frames],
        "samples": samples[:frames],
        "timeline": line,
        "jobs": jobs,
        "frames": frames,
    }
