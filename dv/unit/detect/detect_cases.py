#!/usr/bin/env python3
"""Stimulus and expected messages for the detector testbench.

The detector arithmetic follows the Detector section of the Levee-TDOA datapath
specification, and the phase that every arrival carries in the phase build
follows the section Carrier phase of the Levee-USBL datapath specification.
Each case writes beats, configuration changes and resets to stim.txt and the
arrivals and markers they must produce to expect.txt.
"""

import argparse
import math
import pathlib
import random
import re
import sys

TAG_MASK = (1 << 60) - 1
ACC_MASK = (1 << 35) - 1
RUN_LEN_MAX = 65535
CELL_MANT_W = 33
CFAR_GUARD = 8
CFAR_CELLS = 32
CANDIDATES = 4
FIRST_PATH_NUM = 4135
FIRST_PATH_DEN = 65536
SAMPLE_TAG = 32768
BIAS_SHIFT = 4
BIAS_ENTRY = re.compile(r"(\d+)'d(\d+):\s*return\s*(-?)\d+'sd(\d+);")
ROOT = pathlib.Path(__file__).resolve().parents[3]

sys.path.insert(0, str(ROOT / "dv" / "unit" / "cordic"))
from cordic_model import specified_phase  # noqa: E402


def read_bias(path):
    """Correction table B from the generated include, indexed by |delta| >> 4."""
    table = {}
    for match in BIAS_ENTRY.finditer(path.read_text()):
        value = int(match.group(4))
        table[int(match.group(2))] = -value if match.group(3) else value
    if sorted(table) != list(range((2048 >> BIAS_SHIFT) + 1)):
        raise SystemExit(f"detect_cases: {path} does not hold 129 bias entries")
    return [table[k] for k in sorted(table)]


def cell_value(power):
    exponent = max(0, power.bit_length() - CELL_MANT_W)
    return (power >> exponent) << exponent


def interpolate(a, b, c, bias):
    numerator = c - a
    denominator = 2 * b - a - c
    quotient = (4096 * abs(numerator) + denominator) // (2 * denominator)
    delta = -quotient if numerator < 0 else quotient
    if delta == 0:
        return 0
    sign = 1 if delta > 0 else -1
    return delta - sign * bias[abs(delta) >> BIAS_SHIFT]


class Detector:
    def __init__(self, epoch):
        self.epoch = epoch
        self.history = []
        self.updates = 0
        self.mode = "idle"
        self.width = 0
        self.holdoff = 0
        self.cands = []
        self.overflow = False
        self.newest_phase = 0


class Model:
    """One detector per code and channel, stepped as the specification orders it."""

    def __init__(self, n_ch, n_codes, bias):
        self.n_ch = n_ch
        self.n_codes = n_codes
        self.bias = bias
        self.cfg = {"run": 0, "code_en": 0, "w_det": 384, "holdoff": 2428, "alpha": 2048,
                    "floor_mant": 0, "floor_exp": 0, "gate": 4}
        self.code_len = [0] * n_codes
        self.detectors = {}
        self.enable_count = [0] * n_codes

    def reset(self):
        self.detectors.clear()
        self.enable_count = [0] * self.n_codes

    def configure(self, key, value):
        if key == "run" and value and not self.cfg["run"]:
            self.detectors.clear()
        if key == "code_en":
            for code in range(self.n_codes):
                if not (value >> code) & 1:
                    for ch in range(self.n_ch):
                        self.detectors.pop((code, ch), None)
                    if (self.cfg["code_en"] >> code) & 1:
                        self.enable_count[code] = (self.enable_count[code] + 1) % 16
        if key.startswith("code_len"):
            self.code_len[int(key[len("code_len"):])] = value
        else:
            self.cfg[key] = value

    def channel_sample(self, beats, held_time):
        out = []
        for beat in beats:
            if (self.cfg["code_en"] >> beat["code"]) & 1:
                out += self.update(beat)
        last = beats[-1]
        run_len = last["run_len"]
        if run_len == 0:
            time = (last["gap_lo"] * 4096) & TAG_MASK
        elif run_len < 8:
            time = held_time
        else:
            time = (last["index"] * 4096) & TAG_MASK
        out.append(("M", last["ch"], time, last["epoch"], int(run_len == 0),
                    (last["gap_lo"] * 4096) & TAG_MASK, (last["index"] * 4096) & TAG_MASK))
        return out

    def update(self, beat):
        code, ch = beat["code"], beat["ch"]
        det = self.detectors.get((code, ch))
        if det is None or det.epoch != beat["epoch"]:
            det = Detector(beat["epoch"])
            self.detectors[(code, ch)] = det
        length = self.code_len[code]
        cfg = self.cfg
        value = cell_value(beat["i"] ** 2 + beat["q"] ** 2)
        history = det.history
        ref_sum = sum(history[CFAR_GUARD:CFAR_CELLS])
        crossed = (value * 4096 > cfg["alpha"] * ref_sum
                   and value > cfg["floor_mant"] << cfg["floor_exp"]
                   and (cfg["gate"] >= 32 or value << cfg["gate"] >= 4 * length * beat["energy"]))
        clean = beat["run_len"] >= 32 * length + 54
        armed = beat["run_len"] >= 32 * length + 310 and det.updates >= CFAR_CELLS
        out = []

        def arrival(cut):
            first = det.cands[0]
            return ("A", code, ch, first[1], beat["epoch"], int(cut), int(det.overflow), first[2],
                    self.enable_count[code])

        if not clean:
            if det.mode == "window" and det.cands:
                out.append(arrival(True))
            det.mode = "idle"
        else:
            was_holdoff = det.mode == "holdoff"
            if det.mode == "window":
                a, b, c = history[1], history[0], value
                if a < b >= c:
                    delta = interpolate(a, b, c, self.bias)
                    self.offer(det, (b, (beat["tag"] - SAMPLE_TAG + 8 * delta) & TAG_MASK,
                                     det.newest_phase))
                if det.width == 4 * length + cfg["w_det"]:
                    if det.cands:
                        out.append(arrival(False))
                    det.mode = "holdoff"
                    det.holdoff = cfg["holdoff"]
                else:
                    det.width += 1
            if was_holdoff:
                if det.holdoff == 0:
                    det.mode = "idle"
                else:
                    det.holdoff -= 1
            if det.mode == "idle" and armed and crossed:
                det.mode = "window"
                det.width = 1
                det.cands = []
                det.overflow = False
        history.insert(0, value)
        del history[CFAR_CELLS:]
        det.newest_phase = specified_phase(beat["i"], beat["q"])
        det.updates += 1
        return out

    @staticmethod
    def offer(det, entry):
        cands = det.cands
        if not cands:
            cands.append(entry)
            return
        if entry[0] <= cands[-1][0]:
            return
        if len(cands) < CANDIDATES:
            cands.append(entry)
        else:
            cands[-1] = entry
            det.overflow = True
        while cands[0] is not entry and cands[0][0] * FIRST_PATH_DEN < entry[0] * FIRST_PATH_NUM:
            cands.pop(0)


class Case:
    """Frames in index order, one channel-sample each for channels below N_CH."""

    def __init__(self, name, n_ch, n_codes, bias, seed, backpressure=0, offer=100):
        self.name = name
        self.n_ch = n_ch
        self.n_codes = n_codes
        self.rng = random.Random(seed)
        self.model = Model(n_ch, n_codes, bias)
        self.stim = [f"T {name} {backpressure} {offer}"]
        self.expect = [f"T {name}"]
        self.next_index = 1000
        self.last_index = None
        self.run_len = 0
        self.restart = True
        self.epoch = 0
        self.held = 0
        self.run_gap_lo = 0
        self.noise = 1000
        self.energy = 0
        self.cable = [37 * ch for ch in range(n_ch)]
        self.counts = [0] * n_ch
        self.signals = {}
        self.arrivals = 0

    def configure(self, key, value):
        self.stim.append(f"C {key} {value}")
        self.model.configure(key, value)

    def setup(self, code_len=2, w_det=16, holdoff=20, alpha=2048, floor=(0, 0), gate=40,
              code_en=None):
        for code in range(self.n_codes):
            self.configure(f"code_len{code}", code_len)
        self.configure("w_det", w_det)
        self.configure("holdoff", holdoff)
        self.configure("alpha", alpha)
        self.configure("floor_mant", floor[0])
        self.configure("floor_exp", floor[1])
        self.configure("gate", gate)
        self.configure("code_en", (1 << self.n_codes) - 1 if code_en is None else code_en)
        self.configure("run", 1)

    def at(self, code, ch, offset, values):
        """Place values on the offset-th and later channel-samples of ch from now."""
        for k, value in enumerate(values):
            self.signals[(code, ch, self.counts[ch] + offset + k)] = value

    def gap(self, frames):
        # The held marker time comes from the frame that starts the run, so that
        # frame must carry a channel-sample below N_CH.
        self.next_index += frames
        while self.next_index % 8 >= self.n_ch:
            self.next_index += 1
        self.restart = True

    def new_epoch(self):
        self.epoch = (self.epoch + 1) % 16
        self.restart = True

    def frames(self, count):
        for _ in range(count):
            self.frame()

    def frame(self):
        index = self.next_index
        self.next_index += 1
        if self.restart:
            self.run_len = 0
            gap_lo = index - 1 if self.last_index is None else self.last_index
            self.run_gap_lo = gap_lo
            self.held = (gap_lo * 4096) & TAG_MASK
            self.restart = False
        else:
            self.run_len = min(self.run_len + 1, RUN_LEN_MAX)
            gap_lo = index - 1
        self.last_index = index
        ch = index % 8
        if ch >= self.n_ch:
            return
        beats = []
        for code in range(self.n_codes):
            value = self.signals.pop((code, ch, self.counts[ch]), None)
            if value is None:
                value = (self.rng.randint(-self.noise, self.noise),
                         self.rng.randint(-self.noise, self.noise))
            elif isinstance(value, int):
                value = (value, 0)
            energy = value[2] if len(value) > 2 else self.energy
            length = self.model.code_len[code]
            tag = (index * 4096 - self.cable[ch] - 31 * 4096 - (32 * length - 4) * 4096) & TAG_MASK
            beats.append({"code": code, "ch": ch, "i": value[0], "q": value[1], "energy": energy,
                          "index": index, "tag": tag, "run_len": self.run_len,
                          "epoch": self.epoch, "gap_lo": gap_lo,
                          "last": int(code == self.n_codes - 1)})
        self.counts[ch] += 1
        for beat in beats:
            self.stim.append("B {code} {ch} {i:x} {q:x} {energy:x} {index:x} {tag:x} {run_len:x} "
                             "{epoch:x} {gap_lo:x} {last}".format(
                                 **dict(beat, i=beat["i"] & ACC_MASK, q=beat["q"] & ACC_MASK)))
        for message in self.model.channel_sample(beats, self.held):
            if message[0] == "A":
                self.arrivals += 1
                self.expect.append("A {} {} {:x} {} {} {} {:x} {}".format(*message[1:]))
            else:
                self.expect.append("M {} {:x} {} {} {:x} {:x}".format(*message[1:]))

    def toggle(self, mask, cycles, at_arrival=False):
        """Clear the enables of mask for a few cycles, after a drain or as an arrival leaves."""
        self.stim.append(f"K {mask} {cycles} {int(at_arrival)}")
        enabled = self.model.cfg["code_en"]
        self.model.configure("code_en", enabled & ~mask)
        self.model.configure("code_en", enabled)

    def frames_until_arrival(self, code, limit):
        """Step frames until the model sends an arrival of code."""
        for _ in range(limit):
            start = len(self.expect)
            self.frame()
            if any(line.startswith(f"A {code} ") for line in self.expect[start:]):
                return
        raise SystemExit(f"detect_cases: {self.name}: no arrival of code {code}")

    def reset_now(self, cycles):
        """Reset the block a number of cycles after the beats so far were queued."""
        self.stim.append(f"X {cycles}")
        self.expect.append("X")
        self.model.reset()
        self.last_index = None
        self.restart = True

    def finish(self):
        self.stim.append("E")
        self.expect.append("E")


# Cases. Detector (0, 0) carries the pulses unless a case says otherwise. With
# code length 2 a detector is armed from run length 374, which is channel-sample
# 47 of channel 0 after a restart.
ARM = 48


def case_peak_positive(case):
    case.setup()
    case.at(0, 0, ARM + 2, [300000, 900000, 1000000, 950000, 200000])
    case.frames(8 * (ARM + 40))


def case_peak_negative(case):
    case.setup()
    case.at(0, 0, ARM + 2, [300000, 950000, 1000000, 900000, 200000])
    case.frames(8 * (ARM + 40))


def case_half_sample(case):
    # b == c gives +0.5 exactly, and a just below b rounds to -0.5
    case.setup()
    case.at(0, 0, ARM + 2, [300000, 1000000, 1000000, 200000])
    case.at(1, 0, ARM + 2, [300000, 999999, 1000000, 2000])
    case.frames(8 * (ARM + 40))


def case_flat_top(case):
    case.setup()
    case.at(0, 0, ARM + 2, [300000, 800000, 800000, 800000, 100000])
    case.at(0, 1, ARM + 2, [300000, (600000, 800000), (800000, 600000), 1000000, 100000])
    case.frames(8 * (ARM + 40))


def case_last_sample(case):
    # Window of 4*2 + 16 = 24 samples from the crossing at ARM + 2
    case.setup()
    rising = [200000 + 20000 * k for k in range(24)]
    case.at(0, 0, ARM + 2, rising + [100000])
    case.at(1, 0, ARM + 2, [400000, 300000] + [200000 + 10000 * k for k in range(23)] + [900000])
    case.frames(8 * (ARM + 50))


def case_echo(case):
    # 10 dB stronger echo keeps the direct path, 15 dB stronger replaces it
    case.setup()
    case.at(0, 0, ARM + 2, [300000, 400000, 100000])
    case.at(0, 0, ARM + 12, [300000, 1264911, 200000])
    case.at(1, 0, ARM + 2, [300000, 400000, 100000])
    case.at(1, 0, ARM + 12, [300000, 2249444, 200000])
    case.frames(8 * (ARM + 40))


def case_overflow(case):
    case.setup()
    peaks = []
    for k in range(6):
        peaks += [10000, 400000 + 90000 * k]
    case.at(0, 0, ARM + 2, [300000] + peaks + [10000])
    case.at(1, 0, ARM + 2, [300000] + [10000, 400000] + [10000, 300000] * 3 + [10000])
    case.frames(8 * (ARM + 40))


def case_threshold(case):
    # Constant background of 2**20 per cell; alpha 0.75 puts the threshold at 2 * 3072**2
    case.noise = 0
    case.setup(alpha=3072)
    for code in range(case.n_codes):
        for ch in range(case.n_ch):
            case.at(code, ch, 0, [1024] * (ARM + 60))
    case.at(0, 0, ARM + 2, [(3072, 3072)])
    case.at(1, 0, ARM + 2, [(3072, 3073)])
    case.frames(8 * (ARM + 50))


def case_floor(case):
    case.noise = 0
    case.setup(alpha=0, floor=(9, 21))
    case.at(0, 0, ARM + 2, [(3072, 3072)])
    case.at(1, 0, ARM + 2, [(3072, 3073)])
    case.frames(8 * (ARM + 40))


def case_gate(case):
    # Gate shift 4 and L = 2 pass a cell when 16 V >= 8 E
    case.setup(gate=4)
    power = 3000 ** 2 + 4000 ** 2
    case.at(0, 0, ARM + 2, [(3000, 4000, 2 * power + 1)])
    case.at(1, 0, ARM + 2, [(3000, 4000, 2 * power)])
    case.at(0, 0, ARM + 40, [(3000, 4000, 2 * power)])
    case.frames(8 * (ARM + 80))


def case_holdoff(case):
    case.setup(holdoff=20)
    case.at(0, 0, ARM + 2, [600000, 100000])
    case.at(0, 0, ARM + 30, [600000, 100000])
    case.at(0, 0, ARM + 47, [600000, 100000])
    case.at(1, 0, ARM + 2, [600000, 100000])
    case.frames(8 * (ARM + 80))


def case_holdoff_zero(case):
    # The window closes on sample ARM + 26, whose crossing must not reopen it
    case.setup(holdoff=0)
    case.at(0, 0, ARM + 2, [600000, 100000])
    case.at(0, 0, ARM + 25, [1, 900000, 1])
    case.at(0, 0, ARM + 62, [600000, 100000])
    case.frames(8 * (ARM + 100))


def case_arming(case):
    # Channel 0 is armed from its channel-sample 47 (run length 376), not at 46
    case.setup()
    case.at(0, 0, ARM - 2, [600000])
    case.at(1, 0, ARM - 1, [600000])
    case.at(2 % case.n_codes, 1, ARM + 1, [600000])
    case.frames(8 * (ARM + 40))


def case_enable(case):
    case.setup(code_en=(1 << case.n_codes) - 2)
    case.frames(8 * (ARM + 4))
    case.configure("code_en", (1 << case.n_codes) - 1)
    case.at(0, 0, 30, [600000, 100000])
    case.at(0, 0, 34, [600000, 100000])
    case.at(1, 0, 4, [600000, 100000])
    case.frames(8 * 70)


def case_disabled(case):
    case.setup(code_en=(1 << case.n_codes) - 2)
    case.at(0, 0, ARM + 2, [600000, 100000])
    case.at(0, 1, ARM + 2, [600000, 100000])
    case.at(1, 0, ARM + 2, [600000, 100000])
    case.frames(8 * (ARM + 40))
    case.configure("code_en", (1 << case.n_codes) - 1)
    case.frames(8 * 20)
    case.configure("code_en", 0)
    case.frames(8 * 10)


def case_epoch(case):
    case.setup()
    case.at(0, 0, ARM + 2, [600000, 100000])
    case.frames(8 * (ARM + 6))
    # RUN falls and rises: the open window is dropped and the run restarts
    case.configure("run", 0)
    case.configure("run", 1)
    case.new_epoch()
    case.at(0, 0, ARM + 2, [600000, 100000])
    case.frames(8 * (ARM + 40))
    # A new epoch without a restart still starts every detector afresh
    case.at(0, 0, 3, [600000, 100000])
    case.at(1, 0, 34, [600000, 100000])
    case.epoch = (case.epoch + 1) % 16
    case.frames(8 * 60)


def case_cut(case):
    case.setup()
    case.at(0, 0, ARM + 2, [300000, 600000, 100000])
    case.at(1, 0, ARM + 2, [300000, 600000, 100000])
    case.frames(8 * (ARM + 8) + 3)
    case.gap(5)
    case.frames(8 * (ARM + 20))


def case_held_marker(case):
    case.setup()
    case.frames(8 * 20)
    case.gap(3)
    case.frames(5)
    case.gap(100)
    case.frames(8 * 4)
    case.gap(2)
    case.frames(8 * 3)


def case_recur(case):
    # Channel 0 follows itself across 7-frame gaps, so one detector recurs after N_CODES updates
    case.setup()
    case.frames(8 * 10)
    for _ in range(40):
        case.frames(1)
        case.gap(7)
    case.at(0, 0, ARM + 2, [600000, 100000])
    case.frames(8 * (ARM + 40))


def case_recur_cut(case):
    # End the run on channel 0 with both its windows open, then let channel 0 follow itself across
    # 7-frame gaps with its beats back to back. At the proof size each detector comes back two
    # updates later, while its last update is still in the pipeline, and cuts its window once.
    case.setup()
    case.at(0, 0, ARM + 2, [300000, 600000, 100000])
    case.at(1, 0, ARM + 2, [300000, 400000, 700000, 100000])
    case.frames(8 * (ARM + 8) + 1)
    for _ in range(6):
        case.gap(7)
        case.frames(1)

    # Open a window in the run after the gaps
    case.at(0, 0, ARM + 2, [600000, 100000])
    case.frames(8 * (ARM + 40))


def case_backpressure(case):
    case.setup(holdoff=0, w_det=4)
    for code in range(case.n_codes):
        for ch in range(case.n_ch):
            for k in range(8):
                case.at(code, ch, ARM + 2 + 14 * k, [600000, 100000])
    case.frames(8 * (ARM + 120))


def case_reset(case):
    case.setup()
    case.at(0, 0, ARM + 2, [600000, 100000])
    case.frames(8 * (ARM + 10))
    case.reset_now(1500)
    case.at(0, 0, ARM + 2, [600000, 100000])
    case.frames(8 * (ARM + 40))


def case_random(case):
    rng = case.rng
    case.setup(w_det=12, holdoff=8, alpha=2048 + rng.randrange(2048))
    for _ in range(60):
        code = rng.randrange(case.n_codes)
        ch = rng.randrange(case.n_ch)
        start = ARM + rng.randrange(200)
        amplitudes = [rng.randrange(50000, 2000000) for _ in range(rng.randrange(1, 12))]
        case.at(code, ch, start, amplitudes)
    case.frames(8 * (ARM + 150))
    case.gap(rng.randrange(1, 30))
    case.frames(8 * 30)


def case_first_path_edge(case):
    # The earlier peak sits exactly at the first-path limit of the later one
    case.noise = 0
    case.setup()
    case.at(0, 0, ARM + 2, [60000, (128475, 1054), 60000, 511488, 60000])
    case.frames(8 * (ARM + 40))


def case_enable_count(case):
    # Code 0 is cleared for two cycles between arrivals. A cleared detector is armed again after
    # 32 updates, as the run goes on.
    case.setup()
    case.at(0, 0, ARM + 2, [600000, 100000])
    case.at(1, 0, ARM + 2, [600000, 100000])
    case.frames(8 * (ARM + 30))
    case.toggle(1, 2)
    case.at(0, 0, 34, [600000, 100000])
    case.at(1, 1, 34, [600000, 100000])
    case.frames(8 * 64)

    # Clear code 0 in the cycle its arrival leaves, which keeps the count from before
    case.at(0, 1, 10, [600000, 100000])
    case.frames_until_arrival(0, 8 * 64)
    case.toggle(1, 2, at_arrival=True)
    case.at(0, 0, 34, [600000, 100000])
    case.frames(8 * 64)

    # Count up to 15 and wrap to 0
    for _ in range(13):
        case.toggle(1, 2)
    case.at(0, 0, 34, [600000, 100000])
    case.frames(8 * 64)
    case.toggle(1, 2)
    case.at(0, 0, 34, [600000, 100000])
    case.frames(8 * 64)


def case_disabled_neighbour(case):
    # Code 0 is disabled while code 1 detects on every channel
    case.setup(code_en=(1 << case.n_codes) - 2)
    for ch in range(case.n_ch):
        case.at(1, ch, ARM + 2, [600000, 100000])
    case.frames(8 * (ARM + 40))


def rotated(amplitude, turns):
    """A correlation sample of the given amplitude and carrier phase."""
    angle = 2.0 * math.pi * turns
    return (round(amplitude * math.cos(angle)), round(amplitude * math.sin(angle)))


def case_phase_peak(case):
    # Every sample around the peak has its own phase, so a phase taken one sample off shows
    case.setup()
    case.at(0, 0, ARM + 2, [rotated(300000, 0.1), rotated(850000, 0.3), rotated(1000000, 0.62),
                            rotated(900000, 0.8), rotated(100000, 0.95)])
    case.at(1, 0, ARM + 2, [rotated(300000, 0.5), rotated(1000000, 0.5), rotated(950000, 0.25),
                            rotated(100000, 0.0)])
    case.at(0, 1, ARM + 2, [(-300000, 0), (-(1 << 33), -1), (0, -(1 << 32)), (1000, 1000)])
    case.at(1, 1, ARM + 2, [rotated(300000, 0.0), (1 << 20, 1 << 20), (-(1 << 18), 1 << 18)])
    case.frames(8 * (ARM + 40))


def case_phase_list(case):
    # Rising peaks at new phases fill the list, replace its newest entry and drop faint entries
    case.setup()
    peaks = []
    for k in range(6):
        peaks += [rotated(10000, 0.0), rotated(400000 + 250000 * k, 0.13 * k + 0.05)]
    case.at(0, 0, ARM + 2, [rotated(300000, 0.9)] + peaks + [rotated(10000, 0.0)])
    case.at(1, 0, ARM + 2, [rotated(300000, 0.4), rotated(400000, 0.7), rotated(100000, 0.2),
                            rotated(1300000, 0.45), rotated(200000, 0.6)])
    case.frames(8 * (ARM + 40))


def case_phase_cut(case):
    case.setup()
    case.at(0, 0, ARM + 2, [rotated(300000, 0.3), rotated(600000, 0.71), rotated(100000, 0.2)])
    case.at(1, 0, ARM + 2, [rotated(300000, 0.6), rotated(600000, 0.07), rotated(100000, 0.9)])
    case.frames(8 * (ARM + 8) + 3)
    case.gap(5)
    case.frames(8 * (ARM + 20))


def case_phase_random(case):
    rng = case.rng
    case.setup(w_det=12, holdoff=8, alpha=2048 + rng.randrange(2048))
    for _ in range(60):
        code = rng.randrange(case.n_codes)
        ch = rng.randrange(case.n_ch)
        start = ARM + rng.randrange(200)
        turns = rng.random()
        samples = []
        for _ in range(rng.randrange(1, 12)):
            turns += rng.uniform(-0.1, 0.1)
            samples.append(rotated(rng.randrange(50000, 2000000), turns))
        case.at(code, ch, start, samples)
    case.frames(8 * (ARM + 150))
    case.gap(rng.randrange(1, 30))
    case.frames(8 * 30)


CASES = [
    ("peak_positive", case_peak_positive, 0, 100),
    ("peak_negative", case_peak_negative, 0, 100),
    ("half_sample", case_half_sample, 0, 100),
    ("flat_top", case_flat_top, 0, 100),
    ("last_sample", case_last_sample, 0, 100),
    ("echo", case_echo, 0, 100),
    ("overflow", case_overflow, 0, 100),
    ("threshold", case_threshold, 0, 100),
    ("floor", case_floor, 0, 100),
    ("gate", case_gate, 0, 100),
    ("holdoff", case_holdoff, 0, 100),
    ("holdoff_zero", case_holdoff_zero, 0, 100),
    ("arming", case_arming, 0, 100),
    ("enable", case_enable, 0, 100),
    ("disabled", case_disabled, 0, 100),
    ("epoch", case_epoch, 0, 100),
    ("cut", case_cut, 0, 100),
    ("held_marker", case_held_marker, 0, 100),
    ("recur", case_recur, 0, 100),
    ("recur_cut", case_recur_cut, 0, 100),
    ("backpressure", case_backpressure, 80, 60),
    ("reset", case_reset, 20, 90),
    ("random", case_random, 30, 70),
    ("first_path_edge", case_first_path_edge, 0, 100),
    ("disabled_neighbour", case_disabled_neighbour, 0, 100),
    ("enable_count", case_enable_count, 30, 100),
    ("phase_peak", case_phase_peak, 0, 100),
    ("phase_list", case_phase_list, 0, 100),
    ("phase_cut", case_phase_cut, 0, 100),
    ("phase_random", case_phase_random, 30, 70),
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--n-ch", type=int, default=8)
    parser.add_argument("--n-codes", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--bias", type=pathlib.Path, default=ROOT / "rtl" / "lv_detect_bias.svh",
                        help="generated bias table that the RTL includes")
    parser.add_argument("--out", type=pathlib.Path, required=True)
    args = parser.parse_args()
    bias = read_bias(args.bias)
    print(f"detect_cases: bias table from {args.bias}")
    args.out.mkdir(parents=True, exist_ok=True)
    stim, expect = [], []
    for number, (name, build, backpressure, offer) in enumerate(CASES):
        case = Case(name, args.n_ch, args.n_codes, bias, args.seed * 1000 + number, backpressure,
                    offer)
        build(case)
        case.finish()
        stim += case.stim
        expect += case.expect
        markers = sum(1 for line in case.expect if line.startswith("M"))
        print(f"detect_cases: {name}: {markers} markers, {case.arrivals} arrivals")
    (args.out / "stim.txt").write_text("\n".join(stim) + "\n")
    (args.out / "expect.txt").write_text("\n".join(expect) + "\n")
    print(f"detect_cases: wrote {len(CASES)} cases to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
