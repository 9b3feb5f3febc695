# Association model

from .frontend import FRAC, TAG_MOD, signed, tag_diff

RATE = 192000
WINDOW_MAX = (1 << 20) - 1
CABLE_RANGE = 256
# The close rule reads a marker this far before t_a as early, and anything else as late
CLOSE_EARLY = 1 << 34


def bank_window(aperture, speed):
    if speed == 0:
        return WINDOW_MAX
    return min(WINDOW_MAX, -((-aperture * RATE) // speed))


def phase_window(window):
    return window + (window >> 4) + 2


def bank_scale(speed):
    return (speed * (1 << 25) + RATE) // (2 * RATE)


def close_offset(time, t_a):
    offset = (time - t_a) % TAG_MOD
    return offset - TAG_MOD if offset >= TAG_MOD - CLOSE_EARLY else offset


class Bank:
    def __init__(self, number, geom, aperture, speed):
        self.number = number
        self.geom = geom
        self.aperture = aperture
        self.speed = speed
        self.window = bank_window(aperture, speed)
        self.scale = bank_scale(speed)


class Window:
    def __init__(self, code, t_a, bank):
        self.code = code
        self.t_a = t_a
        self.bank = bank
        self.tags = {}
        self.phases = {}
        self.gap = False
        self.duplicate = False
        self.overflow = False
        self.due = False


class Association:
    # The carrier phase build widens the window, counts FEW from fewer arrivals and puts phases in the job
    phase_build = False
    min_arrivals = 5

    def __init__(self, config, bank, run=True):
        self.config = config
        self.bank = bank
        self.run = run
        self.windows = {}
        self.last_disc = None
        self.jobs = []
        self.due = []
        self.counts = [0] * config.codes
        self.arr_dropped = 0
        self.duplicates = 0

    def span(self, bank):
        return phase_window(bank.window) if self.phase_build else bank.window

    def guard(self, code):
        return (4 * self.config.code_len[code] + self.config.w_det + 2) * 8 + CABLE_RANGE

    def overlaps(self, window, gap_lo, gap_hi):
        # Read all three differences as unsigned, so a gap near 2**47 samples before t_a is not taken as
        # lying after it
        length = self.config.code_len[window.code]
        before = (window.t_a - gap_lo) % TAG_MOD
        after = (gap_lo - window.t_a) % TAG_MOD
        width = (gap_hi - gap_lo) % TAG_MOD
        reach = (self.span(window.bank) + 32 * length + CABLE_RANGE) * FRAC
        return before <= self.guard(window.code) * FRAC + width or after <= reach

    def close_margin(self, window):
        length = self.config.code_len[window.code]
        return (self.span(window.bank) + 64 * length + 8 * self.config.w_det + 320) * FRAC

    def make_due(self, window, aborted, position):
        window.due = True
        self.due.append((window, aborted, position))

    def leave(self):
        # Let the due closes leave in the order in which they became due
        while self.due:
            window, aborted, position = self.due.pop(0)
            del self.windows[window.code]
            self.close(window, aborted, position)

    def wait_for_close(self, code):
        window = self.windows.get(code)
        if window is not None and window.due:
            self.leave()

    def on_arrival(self, message):
        code = message["code"]
        self.wait_for_close(code)
        enabled = (self.config.code_en >> code) & 1
        current = message["epoch"] == self.config.epoch and message["count"] == self.counts[code]
        if not self.run or not enabled or not current:
            self.arr_dropped += 1
            return
        window = self.windows.get(code)
        if window is None:
            window = Window(code, message["tag"], self.bank)
            self.windows[code] = window
            if self.last_disc is not None and self.overlaps(window, *self.last_disc):
                window.gap = True
        offset = tag_diff(message["tag"], window.t_a)
        if offset < -self.guard(code) * FRAC or offset > self.span(window.bank) * FRAC:
            self.arr_dropped += 1
            return
        if message["ch"] in window.tags:
            self.duplicates += 1
            window.duplicate = True
            return
        window.tags[message["ch"]] = message["tag"]
        if self.phase_build:
            window.phases[message["ch"]] = message["phase"]
        if message["cut"]:
            window.gap = True
        if message["overflow"]:
            window.overflow = True

    def on_marker(self, message):
        # Find the closes first, because a window that this marker closes takes no GAP from it
        closing = []
        for code in sorted(self.windows):
            window = self.windows[code]
            if not window.due and close_offset(message["time"], window.t_a) > self.close_margin(window):
                closing.append(window)

        # Mark the gap in the windows that stay open
        if message["disc"]:
            span = (message["gap_lo"], message["gap_hi"])
            for window in self.windows.values():
                if not window.due and window not in closing and self.overlaps(window, *span):
                    window.gap = True
            self.last_disc = span

        for window in closing:
            self.make_due(window, False, message["position"])
        self.leave()

    def close(self, window, aborted, position):
        reference = None
        for ch in sorted(window.tags):
            if reference is None or tag_diff(window.tags[ch], window.tags[reference]) < 0:
                reference = ch
        t_ref = window.tags[reference] if reference is not None else 0
        dt = [0] * self.config.channels
        diff = [0] * self.config.channels
        mask = 0
        for ch, tag in window.tags.items():
            dt[ch] = signed(tag_diff(tag, t_ref), 32)
            diff[ch] = signed((dt[ch] * window.bank.scale + (1 << 31)) >> 32, 32)
            mask |= 1 << ch
        self.jobs.append({
            "code": window.code,
            "bank": window.bank.number,
            "t_ref": t_ref,
            "ref_ch": reference if reference is not None else 0,
            "mask": mask,
            "count": len(window.tags),
            "dt": dt,
            "range_diff": diff,
            "gap": window.gap,
            "aborted": aborted,
            "duplicate": window.duplicate,
            "few": len(window.tags) < self.min_arrivals,
            "overflow": window.overflow,
            "position": position,
        })
        if self.phase_build:
            self.jobs[-1]["phase"] = [window.phases.get(ch, 0) for ch in range(self.config.channels)]

    def process(self, messages):
        for message in messages:
            if message["kind"] == "arrival":
                self.on_arrival(message)
            else:
                self.on_marker(message)
        self.leave()
        return self.jobs
