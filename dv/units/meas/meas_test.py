"""Measurement unit tests: stimulus with the correlator and tracking unit's answers, the
model's expected outputs, and the check of a testbench log against them.

usage: meas_test.py gen TEST DIR | check TEST DIR
"""

import heapq
import json
import os
import random
import sys

import meas_model as mm

CYCLE_PS = 2222


class Bench:
    """Drives the model cycle by cycle and answers its epochs as the correlator would."""

    def __init__(self, bands, seed, cycles, spacing=(8, 14)):
        self.rng = random.Random(seed)
        # code period counts come from a stream of their own, so the scenario stays the same
        self.count_rng = random.Random(seed + 1000)
        # monitor words come from a stream of their own, so the scenarios keep their draws
        self.mon_rng = random.Random(seed + 2000)
        self.bands = bands
        self.cycles = cycles
        self.spacing = spacing
        self.model = mm.MeasModel(bands)
        self.lines = {}
        self.inputs = {}
        self.band_rst = [set() for _ in range(bands)]
        self.silent = [set() for _ in range(bands)]
        self.core_reset = set()
        self.bus_queue = []
        self.bus_seq = 0
        self.bus_free = 0
        self.latch_used = set()
        self.mark_level = 0
        self.marks = {}
        self.stat = {c: (0, 0, 0) for c in range(64)}
        self.chan_band = {}
        self.chan_gen = {}
        self.epochs = []
        self.band_mode = lambda band, number: "normal"
        self.report_span = (20, 3000)
        self.hooks = {}
        self.coverage = {}
        self.count = [self.rng.randrange(1 << 47) | (1 << 40) for _ in range(bands)]
        self.next_sample = [self.rng.randrange(5, 15) for _ in range(bands)]
        self.coincide = []
        self.stray_at_epoch = set()
        self.late_delay = 0
        self.reset_delay = 2000

    # stimulus lines and model inputs of a cycle
    def line(self, t, text):
        self.lines.setdefault(t, []).append(text)

    def inp(self, t):
        return self.inputs.setdefault(t, {})

    def hook(self, t, action):
        self.hooks.setdefault(t, []).append(action)

    def note(self, what):
        self.coverage[what] = self.coverage.get(what, 0) + 1

    # band streams, one sample every few cycles, restarting at zero after a band reset
    def stream(self, t, entry):
        valid = {}
        rst = set()
        for b in range(self.bands):
            if t in self.band_rst[b]:
                rst.add(b)
                if t - 1 not in self.band_rst[b]:
                    self.line(t, f"R {b} 1")
                self.count[b] = 0
                self.next_sample[b] = max(self.next_sample[b], t + 1)
                continue
            if t - 1 in self.band_rst[b]:
                self.line(t, f"R {b} 0")
            if t == self.next_sample[b]:
                if t not in self.silent[b]:
                    valid[b] = self.count[b]
                    self.line(t, f"V {b} {self.count[b]:x}")
                    self.count[b] += 1
                self.next_sample[b] = t + self.rng.randrange(self.spacing[0],
                                                             self.spacing[1] + 1)
        entry["valid"] = valid
        entry["band_rst"] = rst
        # a time mark taken in the cycle of the next armed reference sample
        if self.coincide and 0 in valid:
            ref = 0
            idle = not self.model.opened and not self.model.held
            if self.count[ref] == self.model.armed and self.model.ctrl & 1 and idle:
                hit = self.next_sample[ref]
                offset = self.coincide.pop(0)
                self.note(f"mark {offset} after a periodic epoch")
                self.mark(hit - 2 + offset, 1)
                self.mark(hit + 10 + offset, 0)

    def hold_band_reset(self, band, first, last):
        self.band_rst[band].update(range(first, last))

    def hold_silent(self, band, first, last):
        self.silent[band].update(range(first, last))

    def add_core_reset(self, first, last, offset_ps):
        self.core_reset.update(range(first, last))
        self.line(first, f"X {offset_ps}")
        self.line(last, "Y")

    # register bus
    def bus(self, write, addr, data=0, strobe=0xF, at=0, first=False):
        self.bus_seq += 1
        order = -self.bus_seq if first else self.bus_seq
        heapq.heappush(self.bus_queue, (at, order, write, addr, data, strobe))

    # time mark: a level change a random time into cycle t
    def mark(self, t, level):
        self.marks[t] = level
        self.line(t, f"M {self.rng.randrange(300, 1900)} {level}")

    def pulse_mark(self, t, high=None):
        high = high if high is not None else self.rng.randrange(2, 40)
        self.mark(t, 1)
        self.mark(t + high, 0)

    # channels
    def start(self, t, chan, band):
        gen = (self.chan_gen.get(chan, self.rng.randrange(256)) + 1) & 0xFF
        self.chan_gen[chan] = gen
        self.hook(t, lambda: self.chan_band.__setitem__(chan, band))
        self.line(t, f"S {chan} {gen} {band}")
        self.inp(t)["start"] = (chan, gen, band)

    def set_stat(self, t, chan, cn0, lock, mon):
        self.line(t, f"C {chan} {cn0:x} {lock:x} {mon:x}")
        self.hook(t, lambda: self.stat.__setitem__(chan, (cn0, lock, mon)))

    # correlator: one report a cycle, then the band's done in the cycle after its last one
    def free_latch(self, t):
        while t in self.latch_used or t in self.core_reset:
            t += 1
        self.latch_used.add(t)
        return t

    def report(self, t, chan, status):
        t = self.free_latch(t)
        if status == mm.LATCH_OK:
            values = (self.rng.randrange(1 << 48), self.rng.randrange(1 << 64),
                      self.rng.randrange(1 << 32), self.rng.randrange(1 << 32),
                      self.count_rng.randrange(1 << 32))
        else:
            values = (0, 0, 0, 0, 0)
        code, carr, code_rate, carr_rate, periods = values
        self.line(t, f"L {chan} {status} {code:x} {carr:x} {code_rate:x} {carr_rate:x} "
                  f"{periods:x}")
        self.inp(t)["latch_pending"] = (chan, status, code, carr, code_rate, carr_rate, periods)
        return t

    def done(self, t, band):
        while t in self.core_reset:
            t += 1
        entry = self.inp(t)
        entry["done"] = entry.get("done", 0) | (1 << band)
        return t

    def answer_epoch(self, e, number):
        if number in self.stray_at_epoch and self.chan_band:
            # a report in the cycle the epoch is sent still belongs to the last one, and one
            # in the next cycle to the new one
            chans = sorted(self.chan_band)
            for t in (e, e + 1):
                if t not in self.latch_used:
                    self.note(f"report at epoch +{t - e}")
                    self.report(t, self.rng.choice(chans), mm.LATCH_STOPPED)
        owed = {b: sorted(c for c, band in self.chan_band.items() if band == b)
                for b in range(self.bands)}
        for b in range(self.bands):
            mode = self.band_mode(b, number)
            self.note(f"band mode {mode}")
            t = e + 3
            last = None
            if mode == "never":
                continue
            if mode == "reset":
                # the band resets while its collection is open
                self.hold_band_reset(b, e + self.reset_delay, e + self.reset_delay + 300)
                t = e + self.reset_delay + 300
            for chan in owed[b]:
                if mode == "dead":
                    status = mm.LATCH_BAND_DEAD
                    t += 1
                elif mode == "reset":
                    status = mm.LATCH_BAND_RESET
                    t = max(t, e + self.reset_delay + 300) + 1
                elif mode == "late":
                    status = mm.LATCH_DEADLINE
                    t = e + self.late_delay + self.rng.randrange(0, 200)
                else:
                    status = self.rng.choice([mm.LATCH_OK] * 6 + [mm.LATCH_STOPPED,
                                                                 mm.LATCH_DEADLINE])
                    t = e + self.rng.randrange(*self.report_span)
                self.note(f"status {status}")
                last = max(last or 0, self.report(t, chan, status))
            if last is None:
                last = max(t, e + (self.late_delay if mode == "late" else 3))
            self.done(last + 1, b)

    def issue_bus(self, t):
        if not self.bus_queue or t < self.bus_free or self.bus_queue[0][0] > t:
            return
        if t in self.core_reset:
            return
        _, _, write, addr, data, strobe = heapq.heappop(self.bus_queue)
        self.line(t, f"Q {int(write)} {addr:x} {data:x} {strobe:x}")
        self.inp(t)["req"] = (int(write), addr, data, strobe)
        self.bus_free = t + 3

    def run(self):
        reset_seen = False
        for t in range(self.cycles):
            for action in self.hooks.pop(t, []):
                action()
            if t in self.marks:
                self.mark_level = self.marks[t]
            entry = self.inp(t)
            if t in self.core_reset:
                if not reset_seen:
                    # the correlator shares the reset: its reports and channels are gone
                    for c in [c for c in self.inputs if c >= t]:
                        for key in ("latch_pending", "done"):
                            self.inputs[c].pop(key, None)
                    for c in list(self.lines):
                        if c >= t:
                            self.lines[c] = [x for x in self.lines[c]
                                             if not x.startswith(("L ", "D "))]
                    self.chan_band.clear()
                    reset_seen = True
                entry["reset"] = True
                self.stream(t, entry)
                self.model.step(t, entry)
                continue
            reset_seen = False
            self.issue_bus(t)
            self.stream(t, entry)
            entry["mark"] = self.mark_level
            if "latch_pending" in entry:
                latch = entry.pop("latch_pending")
                entry["latch"] = latch
                entry["stat"] = self.stat[latch[0]]
            if entry.get("done"):
                self.line(t, f"D {entry['done']}")
            self.model.step(t, entry)
            for kind, value in self.model.out.get(t + 1, []):
                if kind == "E":
                    self.epochs.append(t + 1)
                    self.answer_epoch(t + 1, len(self.epochs))
        self.line(self.cycles, "END")

    def write(self, folder):
        with open(os.path.join(folder, "stim.txt"), "w") as f:
            for t in sorted(self.lines):
                for text in self.lines[t]:
                    f.write(f"{t} {text}\n")
        coverage = dict(self.coverage)
        coverage.update(self.model.stats)
        expected = {"E": [], "V": {}, "M": [], "B": [], "cycles": self.cycles,
                    "coverage": coverage}
        for t in sorted(self.model.out):
            for kind, value in self.model.out[t]:
                if kind == "E":
                    expected["E"].append([t, list(value)])
                elif kind == "V":
                    expected["V"][str(t)] = expected["V"].get(str(t), 0) | value
                elif kind == "M":
                    expected["M"].append([t, value])
                elif kind == "B":
                    expected["B"].append([t, value[0], value[1]])
        with open(os.path.join(folder, "expected.json"), "w") as f:
            json.dump(expected, f)


# register traffic that every test carries: reads of every register and refused accesses
def background(bench, first, last, every=400):
    nb = bench.bands
    reads = [mm.CTRL, mm.PERIOD, mm.EPOCH_COUNT, mm.REFUSED, mm.STATUS, mm.TM_COUNT,
             mm.LATE, mm.TIMEOUT, mm.TIMEOUTS]
    for b in range(nb):
        reads += [mm.TM_BASE + 8 * b, mm.TM_BASE + 8 * b + 4,
                  mm.EPOCH_BASE + 8 * b, mm.EPOCH_BASE + 8 * b + 4]
    bad_reads = [0x002, mm.TM_BASE + 8 * nb, mm.EPOCH_BASE + 8 * nb, 0x064, 0x100, 0xFFC,
                 0x021]
    t = first
    while t < last:
        roll = bench.rng.random()
        if roll < 0.8:
            addr = bench.rng.choice(reads)
            bench.bus(0, addr, at=t)
            if mm.TM_BASE <= addr < mm.EPOCH_BASE + 8 * nb and addr % 8 == 0:
                bench.bus(0, addr + 4, at=t)
        elif roll < 0.9:
            bench.bus(0, bench.rng.choice(bad_reads), at=t)
        else:
            # refused writes: read-only, short period or time-out, partial strobe
            choice = bench.rng.randrange(5)
            if choice == 0:
                bench.bus(1, mm.EPOCH_COUNT, 5, at=t)
            elif choice == 1:
                bench.bus(1, mm.PERIOD, bench.rng.choice([0, 1, 8191]), at=t)
            elif choice == 2:
                bench.bus(1, mm.TIMEOUT, bench.rng.choice([0, 0x1FFFF]), at=t)
            elif choice == 3:
                bench.bus(1, mm.PERIOD, 9000, strobe=0x7, at=t)
            else:
                bench.bus(1, 0x0D0, 1, at=t)
        t += bench.rng.randrange(every // 2, every * 3 // 2)


def channels(bench, t, count, restart_until=None):
    chans = bench.rng.sample(range(16 if bench.bands == 1 else 64), count)
    for i, chan in enumerate(chans):
        bench.start(t + i, chan, bench.rng.randrange(bench.bands))
    if restart_until:
        # restarts later on, some on the other band
        for k in range(count // 2):
            at = bench.rng.randrange(t + 1000, restart_until)
            while "start" in bench.inp(at):
                at += 1
            bench.start(at, bench.rng.choice(chans), bench.rng.randrange(bench.bands))
    return chans


def stat_changes(bench, chans, first, last, count):
    for _ in range(count):
        at = bench.rng.randrange(first, last)
        bench.set_stat(at, bench.rng.choice(chans), bench.rng.randrange(1 << 16),
                       bench.rng.randrange(256), bench.mon_rng.randrange(1 << mm.MON_STAT_W))


def marks(bench, first, last, count):
    for k in range(count):
        t = first + (last - first) * k // count + bench.rng.randrange(0, 200)
        bench.pulse_mark(t)


def setup(bench, period, timeout=None, ctrl=1, at=40):
    bench.add_core_reset(0, 20, 500)
    bench.bus(1, mm.PERIOD, period, at=at)
    if timeout is not None:
        bench.bus(1, mm.TIMEOUT, timeout, at=at)
    bench.bus(1, mm.CTRL, ctrl, at=at)


def test_periodic(bench):
    nb = bench.bands
    bench.stray_at_epoch = {2, 3}
    period = 8192 + bench.rng.randrange(1000)
    setup(bench, period)
    chans = channels(bench, 30, 12 if nb == 1 else 24, restart_until=bench.cycles - 5000)
    stat_changes(bench, chans, 50, bench.cycles, 400)
    marks(bench, 2000, bench.cycles - 2000, 6)
    background(bench, 60, bench.cycles - 200)
    # a new period, a change of reference band and, in a one-band build, its refusal
    mid = bench.cycles // 2
    bench.bus(1, mm.PERIOD, period + 777, at=mid)
    bench.bus(1, mm.CTRL, 5, at=mid + 10)
    # reports and done notices with no collection open
    for k in range(3):
        at = bench.rng.randrange(1000, bench.cycles - 1000)
        chan = bench.rng.choice(chans)
        bench.hook(at, lambda at=at, chan=chan: bench.report(
            at + 1, chan, mm.LATCH_OK) if not bench.model.opened else None)
        bench.done(at + 50, bench.rng.randrange(nb))


def test_refused(bench):
    period = 8192
    setup(bench, period, ctrl=3)
    bench.report_span = (200, 150000)
    chans = channels(bench, 30, 20 if bench.bands > 1 else 12)
    stat_changes(bench, chans, 50, bench.cycles, 100)
    marks(bench, 5000, bench.cycles - 2000, 12)
    background(bench, 60, bench.cycles - 200, every=900)


def test_timemark(bench):
    period = 8192 + 300
    setup(bench, period, ctrl=3)
    chans = channels(bench, 30, 10)
    stat_changes(bench, chans, 50, bench.cycles, 100)
    bench.report_span = (20, 8000)
    # periodic epochs alone first, then time marks, some of them in pairs 1,000 cycles
    # apart so that the second meets an open collection
    late = bench.cycles * 5 // 7
    marks(bench, late, bench.cycles - 3000, 8)
    for k in range(4):
        at = late + 5000 + 20000 * k
        bench.pulse_mark(at)
        bench.pulse_mark(at + 1000)
    background(bench, 60, bench.cycles - 200, every=700)

    # a mark rising with a periodic epoch: the mark is refused
    # and one a cycle later, while the periodic epoch is being sent
    bench.hook(1000, lambda: setattr(bench, "coincide", [0, 1, -1]))
    # time marks alone, then timestamps only
    bench.bus(1, mm.CTRL, 2, at=bench.cycles * 5 // 6)
    bench.bus(1, mm.CTRL, 0, at=bench.cycles * 13 // 14)


def test_dead_band(bench):
    period = 8192
    setup(bench, period)
    chans = channels(bench, 30, 16)
    stat_changes(bench, chans, 50, bench.cycles, 100)
    background(bench, 60, bench.cycles - 200)
    half = bench.cycles // 2
    # band 1 in reset for the first half, silent for the second
    bench.hold_band_reset(1, 10, half)
    bench.hold_silent(1, half, bench.cycles)
    bench.band_mode = lambda band, number: "dead" if band == 1 else "normal"


def test_band_reset(bench):
    period = 8192
    setup(bench, period)
    chans = channels(bench, 30, 16)
    stat_changes(bench, chans, 50, bench.cycles, 100)
    background(bench, 60, bench.cycles - 200)
    bench.report_span = (20, 20000)
    # band 1 resets in the second collection, the reference band in the fourth
    bench.band_mode = lambda band, number: (
        "reset" if (number, band) in ((2, 1), (4, 0)) else "normal")


def test_timeout(bench):
    period = 8192
    timeout = 0x20000
    setup(bench, period, timeout=timeout)
    chans = channels(bench, 30, 12)
    stat_changes(bench, chans, 50, bench.cycles, 100)
    background(bench, 60, bench.cycles - 200, every=1500)
    bench.late_delay = timeout + 30000

    def mode(band, number):
        if band == 1 and number == 1:
            return "late"
        if band == 1 and number == 3:
            return "never"
        return "normal"

    bench.band_mode = mode


def test_core_reset(bench):
    period = 8192
    setup(bench, period, ctrl=1)
    bench.report_span = (20, 30000)
    chans = channels(bench, 30, 16)
    stat_changes(bench, chans, 50, bench.cycles, 100)
    marks(bench, 2000, bench.cycles - 2000, 6)
    background(bench, 60, bench.cycles - 200, every=300)

    # resets in mid-collection, each followed by an access in the first cycle after release,
    # a new set-up and new starts
    def reset_at(first):
        length = bench.rng.randrange(3, 40)
        release = first + length
        bench.add_core_reset(first, release, bench.rng.randrange(300, 1900))

        def after():
            # the request in flight is lost with the reset
            bench.bus_free = first
            bench.bus(0, mm.EPOCH_COUNT, at=release, first=True)
            bench.bus(0, mm.STATUS, at=release, first=True)
            bench.bus(1, mm.PERIOD, period, at=release + 3)
            bench.bus(1, mm.CTRL, 1, at=release + 3)
            for i, chan in enumerate(chans):
                bench.start(release + 10 + i, chan, bench.rng.randrange(bench.bands))

        bench.hook(first, after)

    def on_epoch(e, number, original=bench.answer_epoch):
        original(e, number)
        if number in (2, 4, 5):
            reset_at(e + bench.rng.randrange(100, 20000))

    bench.answer_epoch = on_epoch


TESTS = {
    # name: (function, bands, cycles, spacing)
    "periodic": (test_periodic, 2, 560000, (8, 14)),
    "refused": (test_refused, 2, 520000, (8, 14)),
    "timemark": (test_timemark, 2, 420000, (8, 14)),
    "dead_band": (test_dead_band, 2, 420000, (8, 14)),
    "band_reset": (test_band_reset, 2, 480000, (8, 14)),
    "timeout": (test_timeout, 2, 900000, (8, 9)),
    "core_reset": (test_core_reset, 2, 520000, (8, 14)),
    "random_init": (test_periodic, 2, 300000, (8, 14)),
    "small": (test_periodic, 1, 420000, (8, 14)),
}


def generate(name, folder):
    function, bands, cycles, spacing = TESTS[name]
    seed = sum(ord(c) for c in name) * 7919
    bench = Bench(bands, seed, cycles, spacing)
    function(bench)
    bench.run()
    bench.write(folder)


class Result:
    def __init__(self, name):
        self.name = name
        self.passed = 0
        self.failed = 0
        self.notes = []

    def check(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            if len(self.notes) < 25:
                self.notes.append(what)

    def finish(self):
        for note in self.notes:
            print("  mismatch: " + note)
        print(f"meas_{self.name}: {self.passed} passed, {self.failed} failed")
        return 0 if self.failed == 0 else 1


# what each test must have exercised, from the model's own run
NEEDS = {
    "periodic": [("status 0", 1), ("status 1", 1), ("status 3", 1), ("epochs", 4),
                 ("late", 1), ("refused writes", 1), ("report at epoch +0", 2),
                 ("report at epoch +1", 2)],
    "refused": [("refused periodic", 1), ("refused mark", 1), ("epochs", 3)],
    "timemark": [("mark epochs", 2), ("mark 0 after a periodic epoch", 1),
                 ("mark 1 after a periodic epoch", 1), ("mark -1 after a periodic epoch", 1),
                 ("refused mark", 3), ("refused periodic", 1),
                 ("epochs", 5)],
    "dead_band": [("band mode dead", 3), ("status 4", 1), ("epochs", 4)],
    "band_reset": [("status 2", 2), ("epochs", 4)],
    "timeout": [("timeouts", 2), ("late", 1), ("epochs", 4), ("refused periodic", 1)],
    "core_reset": [("epochs", 5), ("resets", 4)],
    "random_init": [("epochs", 2)],
    "small": [("epochs", 4), ("refused writes", 1)],
}


def check(name, folder):
    result = Result(name)
    with open(os.path.join(folder, "expected.json")) as f:
        expected = json.load(f)
    seen = {"E": [], "P": [], "V": {}, "M": [], "B": []}
    end = None
    with open(os.path.join(folder, "log.txt")) as f:
        for text in f:
            parts = text.split()
            if not parts:
                continue
            try:
                kind = parts[0]
                t = int(parts[1])
                if kind == "E":
                    seen["E"].append([t, [int(x, 16) for x in parts[2:]]])
                elif kind == "P":
                    seen["P"].append(t)
                elif kind == "V":
                    seen["V"][str(t)] = int(parts[2])
                elif kind == "M":
                    seen["M"].append([t, int(parts[2], 16)])
                elif kind == "B":
                    seen["B"].append([t, int(parts[2]), int(parts[3], 16)])
                elif kind == "T":
                    end = t
                else:
                    result.check(False, f"unknown log line {text.strip()}")
            except ValueError:
                result.check(False, f"unparsed log line {text.strip()}")
    result.check(end == expected["cycles"] + 1, f"the log ends at cycle {end}")

    # epochs and the epoch pulse
    want = {t: idx for t, idx in expected["E"]}
    got = {t: idx for t, idx in seen["E"]}
    for t in sorted(set(want) | set(got)):
        result.check(want.get(t) == got.get(t),
                     f"epoch at {t}: expected {want.get(t)}, seen {got.get(t)}")
    result.check(sorted(seen["P"]) == sorted(want), "epoch_pulse cycles differ from the epochs")
    result.check(len(seen["P"]) == len(set(seen["P"])), "epoch pulse repeated")

    # events
    for t in sorted(set(expected["V"]) | set(seen["V"]), key=int):
        result.check(expected["V"].get(t) == seen["V"].get(t),
                     f"evt at {t}: expected {expected['V'].get(t)}, seen {seen['V'].get(t)}")

    # register answers
    want = {t: (e, d) for t, e, d in expected["B"]}
    got = {t: (e, d) for t, e, d in seen["B"]}
    for t in sorted(set(want) | set(got)):
        result.check(want.get(t) == got.get(t),
                     f"register answer at {t}: expected {want.get(t)}, seen {got.get(t)}")

    # records, field by field
    want = {t: fields for t, fields in expected["M"]}
    got = {t: value for t, value in seen["M"]}
    for t in sorted(set(want) | set(got)):
        if t not in got or t not in want:
            result.check(False, f"record at {t}: expected {t in want}, seen {t in got}")
            continue
        fields, spare = mm.record_fields(got[t])
        result.check(spare == 0, f"record at {t}: reserved bits set {spare:x}")
        for field, _, _, _ in mm.RECORD_FIELDS:
            result.check(want[t][field] is not None and fields[field] == want[t][field],
                         f"record at {t} field {field}: expected {want[t][field]}, "
                         f"seen {fields[field]}")

    # the scenario reached what the test is for
    coverage = expected["coverage"]
    for label, least in NEEDS[name]:
        result.check(coverage.get(label, 0) >= least,
                     f"scenario reached '{label}' {coverage.get(label, 0)} times, "
                     f"needs {least}")
    return result.finish()


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in ("gen", "check") or sys.argv[2] not in TESTS:
        print(__doc__)
        return 2
    os.makedirs(sys.argv[3], exist_ok=True)
    if sys.argv[1] == "gen":
        generate(sys.argv[2], sys.argv[3])
        return 0
    return check(sys.argv[2], sys.argv[3])


if __name__ == "__main__":
    sys.exit(main())
