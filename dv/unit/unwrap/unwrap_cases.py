#!/usr/bin/env python3
"""Unwrap unit test cases and their expected outputs, from the unwrap model."""

import argparse
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from unwrap_model import MAX_CH, PHASE_BITS, unwrap, wrap  # noqa: E402

SAMPLE = 4096
RATE = 192000
TURN = 1 << PHASE_BITS
HALF = 1 << (PHASE_BITS - 1)


def fword_of(carrier):
    return int(round(carrier / RATE * 2**32)) & 0xFFFFFFFF


class Group:
    """Settings shared by a run of jobs, with the driver's pacing."""

    def __init__(self, name, rng, n_ch):
        self.name = name
        self.fword = fword_of(rng.uniform(18000, 32000))
        self.cable = [rng.randrange(0, 8 * SAMPLE) for _ in range(MAX_CH)]
        self.limit = 0x4000
        self.elem_mask = [(1 << n_ch) - 1, (1 << n_ch) - 1]
        self.trim = [[rng.randrange(-300, 300) for _ in range(MAX_CH)] for _ in range(2)]
        self.gap_percent = 30
        self.stall_percent = 30
        self.scramble = 0
        self.jobs = []


class Cases:
    def __init__(self, n_ch, seed):
        self.n_ch = n_ch
        self.rng = random.Random(seed)
        self.groups = []
        self.close = 1000

    def group(self, name):
        g = Group(name, self.rng, self.n_ch)
        self.groups.append(g)
        return g

    def job(self, g, bank, ref, mask, dt, theta, flags=None):
        rng = self.rng
        self.close += rng.randrange(8, 40)
        g.jobs.append({
            "code": rng.randrange(8),
            "bank": bank,
            "t_ref": rng.getrandbits(60),
            "ref_ch": ref,
            "mask": mask,
            "count": bin(mask).count("1"),
            "flags": rng.getrandbits(5) if flags is None else flags,
            "close_cycle": self.close & 0xFFFFFFFF,
            "dt": [d & 0xFFFFFFFF for d in dt],
            "dt_signed": list(dt),
            "theta": list(theta),
        })

    def psi(self, g, bank, theta, i):
        cable_term = ((g.cable[i] * g.fword + (1 << 23)) >> 24) % TURN
        return (theta * 16 + cable_term + g.trim[bank][i] * 16) % TURN

    def coarse(self, g, dt):
        return wrap((dt * g.fword + (1 << 23)) >> 24, 32)

    def plane_job(self, g, bank, mask=None, noise=0.01, ref=None, jitter=0.3):
        """Arrivals of a plane wave across a small array, phases consistent with dt."""
        rng = self.rng
        n = self.n_ch
        mask = rng.randrange(1, 1 << n) if mask is None else mask
        present = [i for i in range(n) if (mask >> i) & 1]
        delay = [rng.uniform(0, 64) for _ in range(n)]
        if ref is None:
            ref = min(present, key=lambda i: delay[i])
        f = g.fword / 2**32
        dt = [0] * MAX_CH
        theta = [0] * MAX_CH
        for i in range(MAX_CH):
            if i < n and (mask >> i) & 1:
                d = delay[i] - delay[ref]
                dt[i] = 0 if i == ref else int(round((d + rng.uniform(-jitter, jitter)) * SAMPLE))
                phase = -f * (delay[i] + g.cable[i] / SAMPLE) - g.trim[bank][i] / 65536
                phase += rng.gauss(0, noise)
                theta[i] = int(round(phase * 65536)) % 65536
            else:
                # Absent elements carry values the unwrap must ignore
                dt[i] = rng.randrange(-2**31, 2**31)
                theta[i] = rng.randrange(65536)
        self.job(g, bank, ref, mask, dt, theta)

    def exact_job(self, g, bank, ref, targets):
        """Job whose elements hit the given disagreements e (2**-20 cycles) exactly."""
        rng = self.rng
        mask = (1 << self.n_ch) - 1
        dt = [0] * MAX_CH
        theta = [0] * MAX_CH
        theta[ref] = rng.randrange(65536)
        psi_ref = self.psi(g, bank, theta[ref], ref)
        for i in range(self.n_ch):
            if i == ref:
                continue
            target = targets[i % len(targets)]
            # Draw dt until the wanted psi is reachable with 16-bit theta
            for _ in range(10000):
                d = rng.randrange(-80 * SAMPLE, 80 * SAMPLE)
                c = self.coarse(g, d)
                cable_term = ((g.cable[i] * g.fword + (1 << 23)) >> 24) % TURN
                want = (psi_ref - c - target - cable_term - g.trim[bank][i] * 16) % TURN
                if want % 16 == 0:
                    dt[i] = d
                    theta[i] = want // 16
                    break
            else:
                raise RuntimeError("no dt reaches the target")
        self.job(g, bank, ref, mask, dt, theta)

    def random_job(self, g, bank):
        """Any field values at all."""
        rng = self.rng
        dt = [rng.randrange(-2**31, 2**31) for _ in range(MAX_CH)]
        theta = [rng.randrange(65536) for _ in range(MAX_CH)]
        ref = rng.randrange(self.n_ch)
        dt[ref] = 0
        self.job(g, bank, ref, rng.randrange(1, 1 << self.n_ch) | (1 << ref), dt, theta)

    def build(self):
        n = self.n_ch
        rng = self.rng
        full = (1 << n) - 1

        g = self.group("plane")
        for _ in range(60):
            self.plane_job(g, rng.randrange(2))

        g = self.group("half_cycle")
        g.gap_percent = 0
        g.stall_percent = 0
        for ref in range(n):
            self.exact_job(g, 0, ref, [-HALF, HALF, HALF - 1, -HALF + 1])

        g = self.group("margin_edge")
        g.limit = rng.randrange(0x100, 0x7000)
        edge = g.limit * 16
        for _ in range(4):
            self.exact_job(g, 1, rng.randrange(n), [edge, -edge])
        for _ in range(4):
            self.exact_job(g, 1, rng.randrange(n), [edge + 1])
        for _ in range(4):
            self.exact_job(g, 1, rng.randrange(n), [-edge - 1])

        g = self.group("margin_limits")
        g.limit = 0x8000
        self.exact_job(g, 0, 0, [-HALF])
        g = self.group("margin_zero")
        g.limit = 0
        self.exact_job(g, 0, n - 1, [1])
        self.exact_job(g, 0, n - 1, [0])

        g = self.group("element_mask")
        g.elem_mask = [rng.randrange(1 << n), rng.randrange(1 << n)]
        for ref in range(n):
            self.plane_job(g, ref % 2, mask=full, ref=ref)
        g.elem_mask[0] &= ~1
        for _ in range(6):
            self.plane_job(g, 0, ref=0, mask=full)
            self.plane_job(g, 1)

        g = self.group("reference_masked")
        g.elem_mask = [full & ~(1 << (n - 1)), full & ~1]
        self.plane_job(g, 0, mask=full, ref=n - 1)
        self.plane_job(g, 1, mask=full, ref=0)

        g = self.group("absent")
        for _ in range(20):
            self.plane_job(g, rng.randrange(2), mask=rng.randrange(1, 1 << n))
        self.plane_job(g, 0, mask=1, ref=0)

        g = self.group("extremes")
        g.fword = 0xFFFFFFFF
        g.cable = [0xFFFFF if i % 2 else 0 for i in range(MAX_CH)]
        g.trim = [[0x7FFF if i % 2 else -0x8000 for i in range(MAX_CH)],
                  [-0x8000 if i % 2 else 0x7FFF for i in range(MAX_CH)]]
        g.limit = 0xFFFF
        for dt_value in (2**31 - 1, -2**31, -1, 1, -(2**30), 2**30 + 12345):
            mirror = 2**31 - 1 if dt_value == -2**31 else -dt_value
            dt = [dt_value if i % 2 else mirror for i in range(MAX_CH)]
            ref = rng.randrange(n)
            dt[ref] = 0
            theta = [rng.choice((0, 0xFFFF, 0x8000, rng.randrange(65536))) for _ in range(MAX_CH)]
            self.job(g, rng.randrange(2), ref, full, dt, theta)

        for fword in (0, 1, 0x80000000):
            g = self.group("fword_%x" % fword)
            g.fword = fword
            for _ in range(4):
                self.random_job(g, rng.randrange(2))

        g = self.group("negative_dt")
        for _ in range(10):
            dt = [-rng.randrange(1, 70 * SAMPLE) for _ in range(MAX_CH)]
            dt[0] = 0
            theta = [rng.randrange(65536) for _ in range(MAX_CH)]
            self.job(g, rng.randrange(2), 0, full, dt, theta)

        g = self.group("back_to_back")
        g.gap_percent = 0
        g.stall_percent = 0
        for _ in range(40):
            self.plane_job(g, rng.randrange(2))

        g = self.group("backpressure")
        g.gap_percent = 0
        g.stall_percent = 90
        for _ in range(40):
            self.plane_job(g, rng.randrange(2), noise=0.2)

        g = self.group("static_after_take")
        g.scramble = 1
        for _ in range(20):
            self.plane_job(g, rng.randrange(2))

        g = self.group("random")
        g.elem_mask = [rng.randrange(1 << n), rng.randrange(1 << n)]
        g.limit = rng.randrange(0x10000)
        g.trim = [[rng.randrange(-0x8000, 0x8000) for _ in range(MAX_CH)] for _ in range(2)]
        g.cable = [rng.randrange(1 << 20) for _ in range(MAX_CH)]
        g.fword = rng.getrandbits(32)
        for _ in range(300):
            self.random_job(g, rng.randrange(2))

    def expect(self, g, job):
        trim = [t for t in g.trim[job["bank"]]]
        mask, count, fine, margin = unwrap(
            {"ref_ch": job["ref_ch"], "mask": job["mask"], "dt": job["dt_signed"],
             "theta": job["theta"]},
            g.fword, g.cable, trim, g.elem_mask[job["bank"]], g.limit, self.n_ch)
        return mask, count, fine, margin

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        jobs = 0
        margins = 0
        halves = 0
        with open(out / "stim.txt", "w") as stim, open(out / "expect.txt", "w") as expect:
            for g in self.groups:
                stim.write("G %s %x %s %x %x %x %s %s %d %d %d %d\n" % (
                    g.name, g.fword, " ".join("%x" % c for c in g.cable), g.limit,
                    g.elem_mask[0], g.elem_mask[1],
                    " ".join("%x" % (t & 0xFFFF) for t in g.trim[0]),
                    " ".join("%x" % (t & 0xFFFF) for t in g.trim[1]),
                    g.gap_percent, g.stall_percent, g.scramble, len(g.jobs)))
                for job in g.jobs:
                    stim.write("J %x %x %x %x %x %x %x %x %s %s\n" % (
                        job["code"], job["bank"], job["t_ref"], job["ref_ch"], job["mask"],
                        job["count"], job["flags"], job["close_cycle"],
                        " ".join("%x" % d for d in job["dt"]),
                        " ".join("%x" % t for t in job["theta"])))
                    mask, count, fine, margin = self.expect(g, job)
                    expect.write("%x %x %s %x\n" % (
                        mask, count, " ".join("%x" % (f & 0xFFFFFFFF) for f in fine), margin))
                    jobs += 1
                    margins += margin
                    halves += self.half_count(g, job)
        print("unwrap cases: %d groups, %d jobs, %d with MARGIN, %d elements at e = -1/2" % (
            len(self.groups), jobs, margins, halves))

    def half_count(self, g, job):
        ref = job["ref_ch"]
        count = 0
        psi_ref = self.psi(g, job["bank"], job["theta"][ref], ref)
        for i in range(self.n_ch):
            c = self.coarse(g, job["dt_signed"][i])
            e = wrap((psi_ref - self.psi(g, job["bank"], job["theta"][i], i)) - c, PHASE_BITS)
            count += i != ref and e == -HALF
        return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--channels", type=int, default=MAX_CH)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    cases = Cases(args.channels, args.seed)
    cases.build()
    cases.write(args.out)


if __name__ == "__main__":
    main()
