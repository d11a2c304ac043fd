"""Canceller unit tests: stimulus, and the check of a log against the canceller model."""

import math
import os
import sys

import numpy as np

import ic_model as m

WINDOW = 0x400  # the testbench instance is band 1
REQ_CTRL = 0x000
REQ_TARGET = 0x004
REQ_SCALE = 0x008
NOTCH_ENGAGE = 0x020
NOTCH_RELEASE = 0x024
NOTCH_HOLD = 0x028
NOTCH_SETTLE = 0x02C
NOTCH = [0x040, 0x050]
CTRL, FREQ, DEPTH, STATUS = 0x0, 0x4, 0x8, 0xC
RW_OFFSETS = (REQ_CTRL, REQ_TARGET, REQ_SCALE, NOTCH_ENGAGE, NOTCH_RELEASE, NOTCH_HOLD,
              NOTCH_SETTLE, NOTCH[0], NOTCH[1])
GAP, SAT, BLANK, SETTLE = m.GAP, m.SAT, m.BLANK, m.SETTLE
RATE = 40.92e6
# reads of FREQ wait this long after the last sample
FREQ_WAIT = 48


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Requantizer:
    """Requantizer of the interface specification."""

    RESET = 32 << 12

    def __init__(self):
        self.acc = self.RESET
        self.shift = 8
        self.freeze = False
        self.target = 128

    def write(self, offset, value):
        if offset == REQ_CTRL:
            self.shift = value & 15
            self.freeze = bool(value >> 8 & 1)
        elif offset == REQ_TARGET:
            self.target = value & 0xFFFF
        elif offset == REQ_SCALE:
            self.acc = (value & 0xFFF) << 12

    def step(self, yi, yq, flags):
        scale = self.acc >> 12
        zi, zq = yi * scale, yq * scale
        codes = [max(-8, min(7, z >> 9)) for z in (zi, zq)]
        if not self.freeze and not flags & (GAP | BLANK):
            d = (self.target << 4) - (abs(zi) + abs(zq))
            self.acc = max(0, min((1 << 24) - 1, self.acc + (d >> self.shift)))
        return codes


class Canceller:
    """Both notches, their shared registers and the requantizer."""

    def __init__(self):
        self.shared = m.Shared()
        self.notches = [m.Notch(), m.Notch()]
        self.floor = m.Floor()
        self.requant = Requantizer()

    def band_reset(self):
        self.requant.acc = Requantizer.RESET
        self.floor.clear()
        for notch in self.notches:
            notch.clear()

    def write(self, offset, value):
        if offset in (REQ_CTRL, REQ_TARGET, REQ_SCALE):
            self.requant.write(offset, value)
        elif offset == NOTCH_ENGAGE:
            self.shared.engage = to_signed(value, 10)
        elif offset == NOTCH_RELEASE:
            self.shared.release = to_signed(value, 10)
        elif offset == NOTCH_HOLD:
            self.shared.hold = value & 0xFFFF
        elif offset == NOTCH_SETTLE:
            self.shared.settle = value & 0xFFFFF
        else:
            self.notches[NOTCH.index(offset)].write_ctrl(value)

    def read(self, offset):
        words = {REQ_CTRL: self.requant.shift | (self.requant.freeze << 8),
                 REQ_TARGET: self.requant.target, REQ_SCALE: self.requant.acc >> 12,
                 NOTCH_ENGAGE: self.shared.engage & 0x3FF,
                 NOTCH_RELEASE: self.shared.release & 0x3FF,
                 NOTCH_HOLD: self.shared.hold, NOTCH_SETTLE: self.shared.settle}
        if offset in words:
            return words[offset]
        for n, base in enumerate(NOTCH):
            notch = self.notches[n]
            if offset == base + CTRL:
                return notch.ctrl_word()
            if offset == base + FREQ:
                return m.frequency_hz(notch.zi >> 7, notch.zq >> 7) & 0xFFFFFFFF
            if offset == base + DEPTH:
                return notch.depth & 0xFFFFFFFF
            if offset == base + STATUS:
                return notch.status_word()
        return 0

    def step(self, xi, xq, flags):
        """one sample: output, codes and the events as (bits, cycles after the output)"""
        events = []
        first, second = self.notches
        oi, oq, si, sq, flags = first.step_sample(xi, xq, flags)
        xi, xq, si, sq, flags = second.step_sample(si, sq, flags, oi, oq)
        floor_log = self.floor.step(si, sq, flags)
        ev = first.decide(floor_log, self.shared)
        if any(ev):
            events.append((ev[0] | ev[1] << 1, 2))
        allowed = first.engaged or first.bypass or not first.enable
        ev = second.decide(floor_log, self.shared, allowed)
        if any(ev):
            events.append((ev[0] | ev[1] << 1, 3))
        codes = self.requant.step(xi, xq, flags)
        return xi, xq, flags, codes, events


def known_offset(offset):
    return offset in RW_OFFSETS or any(
        base <= offset < base + 16 and offset % 4 == 0 for base in NOTCH)


# stimulus

class Stimulus:
    def __init__(self, name):
        self.rng = np.random.default_rng(sum(map(ord, name)))
        self.lines = []
        self.marks = {}
        self.count = 0
        self.truth = {}

    def samples(self, signal, flags=None, quantize=False):
        """complex samples in output units; flagged gap and blank samples are zero"""
        if quantize:
            parts = [np.clip(16 * np.floor(p / 16.0) + 8, -120, 120) for p in
                     (signal.real, signal.imag)]
        else:
            parts = [np.clip(np.round(p), -127, 127) for p in (signal.real, signal.imag)]
        flags = np.zeros(len(signal), dtype=int) if flags is None else flags
        for k in range(len(signal)):
            si, sq = int(parts[0][k]), int(parts[1][k])
            if flags[k] & (GAP | BLANK):
                si = sq = 0
            spacing = 8 + int(self.rng.integers(0, 6))
            self.lines.append(f"S {si & 255:02x} {sq & 255:02x} {flags[k]:x} {spacing}")
            self.count += 1

    def mark(self, name):
        self.marks[name] = self.count
        self.lines.append(f"# {name}")

    def write(self, offset, value):
        self.lines.append(f"W {WINDOW + offset:x} {value:x}")

    def read(self, offset):
        self.lines.append(f"R {WINDOW + offset:x}")

    def report(self):
        self.lines.append(f"D {FREQ_WAIT}")
        for base in NOTCH:
            for reg in (CTRL, FREQ, DEPTH, STATUS):
                self.read(base + reg)

    def band_reset(self, cycles=5):
        self.lines.append(f"B {cycles}")
        self.count = 0

    def noise(self, count, sigma):
        return sigma * (self.rng.standard_normal(count) + 1j * self.rng.standard_normal(count))

    def tone(self, count, freq, amplitude, rate=0.0):
        k = np.arange(count)
        phase = 2 * np.pi * (freq * k + 0.5 * rate * k * k / RATE) / RATE
        return amplitude * np.exp(1j * (phase + self.rng.uniform(0, 2 * np.pi)))

    def save(self, folder):
        with open(os.path.join(folder, "stim.txt"), "w") as f:
            f.write("\n".join(self.lines) + "\n")
        if self.truth:
            np.savez(os.path.join(folder, "truth.npz"), **self.truth)


def ctrl_word(enable=1, freeze=0, bypass=0, pole=6, step=4):
    return enable | freeze << 1 | bypass << 2 | pole << 4 | step << 8


def enable_both(st):
    for base in NOTCH:
        st.write(base, ctrl_word())


def gen_requant(st):
    for base in NOTCH:
        st.report()
        st.write(base + FREQ, 1)
    st.lines += [f"R {WINDOW + 0x0FC:x}", f"R {WINDOW + 0x042:x}", f"R {WINDOW + 0x030:x}",
                 f"P {WINDOW + REQ_TARGET:x} 99", f"P {WINDOW + NOTCH[1]:x} 0",
                 f"R {WINDOW + REQ_CTRL:x}", f"R {WINDOW + REQ_TARGET:x}",
                 f"R {WINDOW + REQ_SCALE:x}", f"W {WINDOW + REQ_CTRL:x} 4"]
    for offset, value in ((NOTCH_ENGAGE, 0x3FF), (NOTCH_RELEASE, 0x201), (NOTCH_HOLD, 0x1FFFF),
                          (NOTCH_SETTLE, 0xFFFFFFFF), (NOTCH[0], 0xFFFF)):
        st.write(offset, value)
        st.read(offset)
    st.write(NOTCH_ENGAGE, m.ENGAGE_RESET & 0x3FF)
    st.write(NOTCH_RELEASE, m.RELEASE_RESET & 0x3FF)
    st.write(NOTCH_HOLD, 256)
    st.write(NOTCH_SETTLE, 2048)
    enable_both(st)
    count = 6000
    sigma = np.where(np.arange(count) < 3000, 25.0, 9.0)
    flags = np.zeros(count, dtype=int)
    for start in range(500, count, 1300):
        flags[start:start + 30] = BLANK
    for start in range(900, count, 1700):
        flags[start:start + 12] = GAP
    flags[st.rng.random(count) < 0.01] |= SAT
    signal = sigma * (st.rng.standard_normal(count) + 1j * st.rng.standard_normal(count))
    for lo, hi, action in ((0, 2000, None), (2000, 2500, (REQ_TARGET, 0xA0)),
                           (2500, 2700, (REQ_SCALE, 0x40)), (2700, 2900, (REQ_CTRL, 0x104)),
                           (2900, 4000, (REQ_CTRL, 3)), (4000, count, "reset")):
        if action == "reset":
            st.band_reset()
        elif action:
            st.write(*action)
        st.samples(signal[lo:hi], flags[lo:hi])
    st.read(REQ_SCALE)
    st.report()


def gen_tones(st):
    """a 40 dB tone near DC, in mid band, and near both band edges"""
    enable_both(st)
    st.write(NOTCH_HOLD, 128)
    for n, freq in enumerate((31e3, 5.3e6, -12.7e6, 20.1e6, -20.3e6)):
        if n:
            st.band_reset(3 + n)
        count = 7000
        signal = st.noise(count, 0.7)
        signal[1000:] += st.tone(count - 1000, freq, 96)
        st.mark(f"tone {freq:.0f}")
        st.samples(signal, quantize=True)
        st.report()


def gen_two_tones(st):
    enable_both(st)
    count = 16000
    signal = st.noise(count, 4.0)
    signal[500:] += st.tone(count - 500, 3.1e6, 70)
    signal[500:] += st.tone(count - 500, -8.4e6, 35)
    st.mark("two tones 3100000 -8400000")
    st.samples(signal)
    st.report()


EQUAL_PAIRS = ((2.3e6, 3.3e6), (-4.1e6, -3.9e6))
EQUAL_ONSET = 1000
EQUAL_LENGTH = 30000
EQUAL_TAIL = 14000


def equal_segment(pair):
    return f"equal tones {pair[0]:.0f} {pair[1]:.0f}"


def gen_equal_tones(st):
    """two tones of equal power, together 40 dB over the noise, 1 MHz and 200 kHz apart; one
    tone of the first pair then vanishes, and both of the second"""
    enable_both(st)
    for n, pair in enumerate(EQUAL_PAIRS):
        if n:
            st.band_reset()
        count = EQUAL_LENGTH + EQUAL_TAIL
        signal = st.noise(count, 0.6)
        for k, freq in enumerate(pair):
            end = count if (n == 0 and k == 0) else EQUAL_LENGTH
            signal[EQUAL_ONSET:end] += st.tone(end - EQUAL_ONSET, freq, 60)
        st.mark(equal_segment(pair))
        st.samples(signal[:EQUAL_LENGTH])
        st.report()
        st.mark("vanished " + equal_segment(pair))
        st.samples(signal[EQUAL_LENGTH:])
        st.report()


def gen_sweep(st):
    """a tone sweeping through 30 MHz of the band at 20 MHz per millisecond, then gone"""
    enable_both(st)
    sweep = 62400
    tail = 8000
    signal = st.noise(sweep + tail, 6.0)
    rate = 20e6 / 1e-3
    signal[1000:sweep] += st.tone(sweep - 1000, -15e6, 80, rate)
    st.mark("sweep")
    st.samples(signal[:sweep])
    st.report()
    st.mark("vanished")
    st.samples(signal[sweep:])
    st.report()


def gen_weak(st):
    """noise alone, a weak satellite-like spread signal, a tone 6 dB below the noise, and
    zero samples after a band reset"""
    enable_both(st)
    count = 8000
    chips = np.repeat(st.rng.choice([-1.0, 1.0], count // 40 + 1), 40)[:count]
    signal = st.noise(count, 25.0) + 2.0 * chips
    st.mark("noise")
    st.samples(signal)
    st.report()
    signal = st.noise(count, 25.0) + st.tone(count, 2.2e6, 25.0 / math.sqrt(2.0))
    st.mark("weak tone")
    st.samples(signal)
    st.report()
    st.band_reset()
    st.mark("zeros")
    st.samples(np.zeros(count, dtype=complex))
    st.report()


def gen_late_tone(st):
    """5 ms of noise with a weak spread signal, then a tone 20 dB above the noise"""
    enable_both(st)
    count = 204600
    chips = np.repeat(st.rng.choice([-1.0, 1.0], count // 40 + 1), 40)[:count]
    st.mark("noise 5 ms")
    st.samples(st.noise(count, 20.0) + 1.5 * chips)
    st.report()
    count = 12000
    st.mark("late tone")
    st.samples(st.noise(count, 10.0) + st.tone(count, -3.3e6, 100.0))
    st.report()


def gen_held(st):
    """flags during adaptation, then a 2048-sample blanking burst against a settled notch"""
    enable_both(st)
    count = 14000
    signal = st.noise(count, 0.7) + st.tone(count, -6.6e6, 90)
    flags = np.zeros(count, dtype=int)
    for start in range(300, 3000, 410):
        flags[start:start + 25] = GAP
    for start in range(450, 3000, 530):
        flags[start:start + 40] = BLANK
    flags[st.rng.random(count) < 0.004] |= SAT
    flags[8000:8000 + 2048] = BLANK
    flags[11000:11000 + 300] = GAP
    flags[st.rng.random(count) < 0.002] |= SETTLE
    st.mark("held")
    st.samples(signal[:8000], flags[:8000], quantize=True)
    st.report()
    st.samples(signal[8000:], flags[8000:], quantize=True)
    st.report()


SAT_FREQ = 1.3e6
SAT_SETTLE = 10000
SAT_OVER = 10000
# output units of the converter's full scale (16 level units) and of its saturated codes
FULL_SCALE = 128
SAT_LEVEL = 120
SAT_PEAKS = (1.05, 1.2)


def converter_flags(signal):
    """the saturation flag of the front end on a signal quantized like its stream"""
    parts = [np.clip(16 * np.floor(p / 16.0) + 8, -SAT_LEVEL, SAT_LEVEL) for p in
             (signal.real, signal.imag)]
    return np.where((np.abs(parts[0]) == SAT_LEVEL) | (np.abs(parts[1]) == SAT_LEVEL), SAT, 0)


def sat_segment(peak):
    return f"saturated {peak:.2f}"


def gen_saturated(st):
    """a notch settled on a 40 dB tone at 0.85 of full scale, then the same tone raised past
    full scale, so that most samples carry the saturation flag"""
    enable_both(st)
    for n, peak in enumerate(SAT_PEAKS):
        if n:
            st.band_reset()
        count = SAT_SETTLE + SAT_OVER
        tone = st.tone(count, SAT_FREQ, 1.0)
        noise = st.noise(count, 0.85 * FULL_SCALE / 141.0)
        level = np.where(np.arange(count) < SAT_SETTLE, 0.85, peak) * FULL_SCALE
        signal = level * tone + noise
        st.mark("settle " + sat_segment(peak))
        st.samples(signal[:SAT_SETTLE], converter_flags(signal[:SAT_SETTLE]), quantize=True)
        st.report()
        st.mark(sat_segment(peak))
        st.truth[sat_segment(peak)] = level[SAT_SETTLE:] * tone[SAT_SETTLE:]
        st.samples(signal[SAT_SETTLE:], converter_flags(signal[SAT_SETTLE:]), quantize=True)
        st.report()


def gen_controls(st):
    """control changes and a band reset in mid-adaptation"""
    enable_both(st)
    count = 2000
    tone = st.tone(40 * count, 4.4e6, 90) + st.noise(40 * count, 1.0)
    pieces = iter(range(40))

    def run(n=1):
        for _ in range(n):
            k = next(pieces)
            st.samples(tone[k * count:(k + 1) * count], quantize=True)

    st.write(NOTCH_HOLD, 64)
    st.write(NOTCH_SETTLE, 300)
    run(2)
    st.report()
    st.write(NOTCH[0], ctrl_word(freeze=1))
    run()
    st.report()
    st.write(NOTCH[0], ctrl_word(freeze=0, step=3))
    run()
    st.write(NOTCH[0], ctrl_word(bypass=1, pole=9))
    run()
    st.report()
    st.write(NOTCH[0], ctrl_word(pole=2, step=12))
    run()
    st.write(NOTCH[0], ctrl_word(pole=13, step=0))
    run()
    st.report()
    st.write(NOTCH[0], ctrl_word(enable=0))
    st.report()
    run()
    st.report()
    st.write(NOTCH[0], ctrl_word())
    run()
    st.write(NOTCH_RELEASE, 0x3FF & -400)
    st.write(NOTCH_ENGAGE, 300)
    run()
    st.report()
    st.write(NOTCH_ENGAGE, 0x3FF & -20)
    st.write(NOTCH_RELEASE, 200)
    st.write(NOTCH_HOLD, 0)
    run()
    st.report()
    st.write(NOTCH_ENGAGE, m.ENGAGE_RESET & 0x3FF)
    st.write(NOTCH_RELEASE, m.RELEASE_RESET & 0x3FF)
    st.write(NOTCH_HOLD, 5000)
    run(2)
    st.write(NOTCH_HOLD, 10)
    st.write(NOTCH[1], ctrl_word(bypass=1))
    run()
    st.report()
    st.write(NOTCH[1], ctrl_word(enable=0))
    st.write(NOTCH[0], ctrl_word(bypass=1))
    run()
    st.write(NOTCH[1], ctrl_word())
    run(2)
    st.report()
    st.band_reset(2)
    st.write(NOTCH[0], ctrl_word())
    st.write(NOTCH_SETTLE, 0)
    run(3)
    st.report()
    st.samples(tone[:100], quantize=True)
    st.band_reset(7)
    st.report()
    st.write(NOTCH_SETTLE, 0xFFFFF)
    run(2)
    st.report()


GENERATORS = {"requant": gen_requant, "random_init": gen_requant, "tones": gen_tones,
              "two_tones": gen_two_tones, "equal_tones": gen_equal_tones, "sweep": gen_sweep, "weak": gen_weak,
              "late_tone": gen_late_tone,
              "held": gen_held, "saturated": gen_saturated, "controls": gen_controls}


def write_stimulus(name, folder):
    st = Stimulus(name)
    GENERATORS[name](st)
    st.save(folder)


# check

class Result:
    def __init__(self, name):
        self.name = name
        self.passed = 0
        self.failed = 0
        self.notes = []

    def expect(self, ok, what):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            if len(self.notes) < 20:
                self.notes.append(what)

    def finish(self):
        for note in self.notes:
            print("  mismatch: " + note)
        print(f"ic_{self.name}: {self.passed} passed, {self.failed} failed")
        return 0 if self.failed == 0 else 1


def parse_log(folder):
    outs, accesses, events, done = [], [], [], None
    with open(os.path.join(folder, "log.txt")) as f:
        for line in f:
            w = line.split()
            if w[0] == "O":
                outs.append(w[1:])
            elif w[0] == "A":
                accesses.append((w[1], int(w[2], 16), int(w[3], 16), int(w[4])))
            elif w[0] == "E":
                events.append((int(w[1], 16), int(w[2], 16), int(w[3])))
            elif w[0] == "Z":
                done = (int(w[1]), int(w[2]))
    return outs, accesses, events, done


def replay(folder, res, outs, accesses, events):
    """drives the model with the stimulus and compares every output, event and read"""
    model = Canceller()
    trace = []
    reads = []
    out_index = acc_index = 0
    expected_events = []
    count = 0
    since_sample = FREQ_WAIT
    segment = None
    with open(os.path.join(folder, "stim.txt")) as f:
        for line in f:
            w = line.split()
            if w[0] == "#":
                segment = " ".join(w[1:])
            elif w[0] == "S":
                xi, xq = to_signed(int(w[1], 16), 8), to_signed(int(w[2], 16), 8)
                flags = int(w[3], 16)
                oi, oq, oflags, codes, ev = model.step(xi, xq, flags)
                want = [f"{count:012x}", f"{oflags:x}", f"{oi & 255:02x}", f"{oq & 255:02x}",
                        f"{codes[0] & 15:x}", f"{codes[1] & 15:x}"]
                got = outs[out_index] if out_index < len(outs) else None
                res.expect(got == want, f"sample {out_index} ({segment}): got {got} "
                           f"expected {want}")
                expected_events += [(bits, count, delay) for bits, delay in ev]
                trace.append((segment, xi + 1j * xq, oi + 1j * oq, oflags,
                              [n.engaged for n in model.notches],
                              [n.flagged for n in model.notches]))
                out_index += 1
                count += 1
                since_sample = 0
            elif w[0] == "B":
                model.band_reset()
                count = 0
            elif w[0] == "D":
                since_sample += int(w[1])
            elif w[0] in ("W", "R", "P"):
                offset = int(w[1], 16) - WINDOW
                _, _, data, err = accesses[acc_index]
                acc_index += 1
                if w[0] == "W":
                    refused = offset not in RW_OFFSETS
                    res.expect(err == int(refused), f"write {offset:03x} error {err}")
                    if not refused:
                        model.write(offset, int(w[2], 16))
                elif w[0] == "P":
                    res.expect(err == 1, "partial write accepted")
                else:
                    if offset in (NOTCH[0] + FREQ, NOTCH[1] + FREQ) and since_sample < FREQ_WAIT:
                        raise RuntimeError("a FREQ read too close to a sample")
                    res.expect(err == int(not known_offset(offset)),
                               f"read {offset:03x} error {err}")
                    want = model.read(offset)
                    res.expect(data == want, f"read {offset:03x} ({segment}) got {data:x} "
                               f"expected {want:x}")
                    reads.append((segment, offset, want))
    res.expect(out_index == len(outs), f"{len(outs)} outputs for {out_index} samples")
    res.expect(acc_index == len(accesses), f"{len(accesses)} accesses logged for {acc_index}")
    res.expect(events == expected_events,
               f"events {events[:6]} expected {expected_events[:6]}")
    return trace, reads, expected_events


def last_reads(reads, segment):
    """the notch registers of the last report of a segment, by offset"""
    found = {}
    for seg, offset, value in reads:
        if seg == segment:
            found[offset] = value
    return found


def suppression_db(trace, segment, first, last):
    rows = [t for t in trace if t[0] == segment][first:last]
    rows = [t for t in rows if not t[3] & (GAP | SAT | BLANK)]
    power_in = np.mean([abs(t[1]) ** 2 for t in rows])
    power_out = np.mean([abs(t[2]) ** 2 for t in rows])
    return 10 * math.log10(power_in / max(power_out, 1e-9))


def freq_of(reads, n):
    return to_signed(reads.get(NOTCH[n] + FREQ, 0), 32)


def settled_sample(rows, n, onset):
    """the first output without the settle flag of notch n after its last engage"""
    engaged = [r[4][n] for r in rows]
    if not engaged or not engaged[-1]:
        return None
    start = len(engaged) - 1
    while start > 0 and engaged[start - 1]:
        start -= 1
    return next((k - onset for k in range(max(start + 1, onset), len(rows)) if not rows[k][5][n]),
                None)


def check_equal_tones(res, trace, reads, events, settle_limit):
    for n, pair in enumerate(EQUAL_PAIRS):
        seg = equal_segment(pair)
        separation = abs(pair[1] - pair[0])
        regs = last_reads(reads, seg)
        rows = [t for t in trace if t[0] == seg]
        got = [freq_of(regs, k) for k in (0, 1)]
        nearest = [min((0, 1), key=lambda j: abs(got[k] - pair[j])) for k in (0, 1)]
        settled = [settled_sample(rows, k, EQUAL_ONSET) for k in (0, 1)]
        supp = suppression_db(trace, seg, EQUAL_LENGTH - 8000, EQUAL_LENGTH)
        print(f"  {seg}: FREQ {got} Hz, DEPTH "
              f"{[to_signed(regs.get(NOTCH[k] + DEPTH, 0), 32) for k in (0, 1)]}, settled "
              f"{settled} samples after the onset, suppression {supp:.1f} dB")
        res.expect(all(regs.get(NOTCH[k] + STATUS, 0) & 1 for k in (0, 1)),
                   f"{seg}: both notches not engaged")
        res.expect(sorted(nearest) == [0, 1] and
                   all(abs(got[k] - pair[nearest[k]]) < 0.3 * separation for k in (0, 1)),
                   f"{seg}: notches not one on each tone, FREQ {got}")
        res.expect(all(s is not None and s < settle_limit for s in settled),
                   f"{seg}: not settled, {settled}")
        res.expect(supp > (15.0 if separation > 5e5 else 10.0),
                   f"{seg}: suppression {supp:.1f} dB")
        after = [t for t in trace if t[0] == "vanished " + seg]
        released = [next((k for k in range(len(after)) if not any(r[4][j] for r in after[k:])),
                         None) for j in (0, 1)]
        regs = last_reads(reads, "vanished " + seg)
        still = [bool(regs.get(NOTCH[k] + STATUS, 0) & 1) for k in (0, 1)]
        print(f"  vanished {seg}: engaged {still}, FREQ "
              f"{[freq_of(regs, k) for k in (0, 1)]} Hz, released {released} samples after")
        if n == 0:
            # one tone is left: one notch stays on it, the other is released
            res.expect(sum(still) == 1, f"vanished {seg}: engaged {still}")
            kept = still.index(True) if any(still) else 0
            res.expect(abs(freq_of(regs, kept) - pair[0]) < 0.3 * separation,
                       f"vanished {seg}: the notch left is not on the remaining tone")
            res.expect(not any(r[4][1 - kept] for r in after[-2000:]),
                       f"vanished {seg}: the other notch stays engaged")
        else:
            res.expect(not any(r[4][0] or r[4][1] for r in after[-4000:]),
                       f"vanished {seg}: a notch stays engaged")


def power_db(values):
    return 10 * math.log10(max(float(np.mean(np.abs(values) ** 2)), 1e-9))


def check_saturated(res, trace, reads, truth):
    """a settled notch on a tone past full scale: the notch stays engaged, and every saturated
    sample leaves with the tone taken out down to its clipping"""
    for peak in SAT_PEAKS:
        seg = sat_segment(peak)
        regs = last_reads(reads, "settle " + seg)
        res.expect(regs.get(NOTCH[0] + STATUS, 0) & 3 == 1,
                   f"{seg}: notch 0 not engaged and settled before the tone rises")
        rows = [t for t in trace if t[0] == seg]
        tone = truth.get(seg)
        if tone is None or len(tone) != len(rows):
            res.expect(False, f"{seg}: no truth of the tone for {len(rows)} samples")
            continue
        res.expect(all(r[4][0] for r in rows), f"{seg}: notch 0 released while saturated")
        saturated = np.array([bool(r[3] & SAT) for r in rows])
        share = float(np.mean(saturated))
        x = np.array([r[1] for r in rows])[saturated]
        y = np.array([r[2] for r in rows])[saturated]
        t = tone[saturated]
        # the converter's own error on these samples (clipping and quantization) is the least
        # a subtracted estimate can leave
        tone_in = power_db(t)
        residue = power_db(y)
        clipped = power_db(x - t)
        error = power_db(y - (x - t))
        print(f"  {seg}: {100 * share:.1f}% of the samples saturated; on them the tone "
              f"{tone_in:.1f} dB, input {power_db(x):.1f} dB, output {residue:.1f} dB, the "
              f"converter's error {clipped:.1f} dB, estimate error {error:.1f} dB")
        res.expect(share > 0.5, f"{seg}: only {100 * share:.1f}% of the samples saturated")
        res.expect(tone_in - error > 15.0,
                   f"{seg}: the estimate misses the tone by {error - tone_in:.1f} dB")
        res.expect(residue < clipped + 3.0,
                   f"{seg}: output {residue:.1f} dB over the converter's error {clipped:.1f} dB")


def check_properties(name, res, trace, reads, events, truth):
    """what the notches must achieve, measured on the compared outputs"""
    settle_limit = 81840
    if name == "tones":
        for freq in (31e3, 5.3e6, -12.7e6, 20.1e6, -20.3e6):
            seg = f"tone {freq:.0f}"
            regs = last_reads(reads, seg)
            status = regs.get(NOTCH[0] + STATUS, 0)
            res.expect(status & 1, f"{seg}: notch 0 not engaged")
            res.expect(abs(freq_of(regs, 0) - freq) < 2000,
                       f"{seg}: FREQ {freq_of(regs, 0)} Hz")
            supp = suppression_db(trace, seg, 5000, 7000)
            print(f"  {seg}: FREQ {freq_of(regs, 0)} Hz, DEPTH {to_signed(regs.get(NOTCH[0] + DEPTH, 0), 32)}, "
                  f"suppression {supp:.1f} dB")
            res.expect(supp > 15.0, f"{seg}: suppression {supp:.1f} dB")
            rows = [t for t in trace if t[0] == seg]
            # the first sample without the settle flag that the engaged notch filtered
            settled = next((k for k in range(1001, len(rows)) if rows[k - 1][4][0] and
                            not rows[k][3] & SETTLE and
                            all(r[4][0] for r in rows[k - 1:])), None)
            res.expect(settled is not None and settled - 1000 < settle_limit,
                       f"{seg}: not settled")
            if settled is not None:
                print(f"  {seg}: settled {settled - 1000} samples after the onset")
    elif name == "two_tones":
        regs = last_reads(reads, "two tones 3100000 -8400000")
        got = sorted([freq_of(regs, 0), freq_of(regs, 1)])
        print(f"  two tones: FREQ {got} Hz, status "
              f"{[regs.get(NOTCH[n] + STATUS, 0) & 15 for n in (0, 1)]}")
        res.expect(all(regs.get(NOTCH[n] + STATUS, 0) & 1 for n in (0, 1)),
                   "two tones: both notches not engaged")
        res.expect(abs(got[0] + 8.4e6) < 2000 and abs(got[1] - 3.1e6) < 2000,
                   f"two tones: FREQ {got}")
        supp = suppression_db(trace, "two tones 3100000 -8400000", 12000, 16000)
        print(f"  two tones: suppression {supp:.1f} dB")
        res.expect(supp > 15.0, f"two tones: suppression {supp:.1f} dB")
    elif name == "equal_tones":
        check_equal_tones(res, trace, reads, events, settle_limit)
    elif name == "sweep":
        rows = [t for t in trace if t[0] == "sweep"]
        engaged = np.mean([r[4][0] or r[4][1] for r in rows[8000:]])
        supp = suppression_db(trace, "sweep", 8000, len(rows))
        print(f"  sweep: a notch engaged on {100 * engaged:.1f}% of the sweep after 8000 samples, "
              f"suppression {supp:.1f} dB")
        res.expect(engaged > 0.99, "sweep: notch not engaged through the sweep")
        res.expect(supp > 8.0, f"sweep: suppression {supp:.1f} dB")
        after = [t for t in trace if t[0] == "vanished"]
        released = next((k for k in range(len(after)) if not any(r[4][0] or r[4][1]
                                                                  for r in after[k:])), None)
        print(f"  sweep: both notches released {released} samples after the tone vanished")
        res.expect(not any(r[4][0] or r[4][1] for r in after[6000:]),
                   "sweep: a notch stays engaged after the tone vanished")
        res.expect(not any(e[0] & 1 for e in events if e[1] >= 62400 - 1),
                   "sweep: a notch engaged after the tone vanished")
    elif name == "weak":
        res.expect(not events, f"weak: events {events[:4]}")
        for seg in ("noise", "weak tone", "zeros"):
            regs = last_reads(reads, seg)
            print(f"  {seg}: DEPTH {[to_signed(regs.get(NOTCH[n] + DEPTH, 0), 32) for n in (0, 1)]}")
        regs = last_reads(reads, "zeros")
        res.expect(all(to_signed(regs.get(NOTCH[n] + DEPTH, 0), 32) == m.DEPTH_NONE
                       for n in (0, 1)), "zeros: DEPTH not at its lowest value")
    elif name == "late_tone":
        engages = [e for e in events if e[0] & 1]
        res.expect(engages and engages[0][1] >= 204600,
                   f"late tone: engage before the tone {engages[:2]}")
        regs = last_reads(reads, "late tone")
        print(f"  late tone: first engage at sample {engages[0][1] if engages else None}, "
              f"FREQ {freq_of(regs, 0)} Hz")
        res.expect(regs.get(NOTCH[0] + STATUS, 0) & 1 and abs(freq_of(regs, 0) + 3.3e6) < 2000,
                   "late tone: notch 0 not on the tone")
        supp = suppression_db(trace, "late tone", 8000, 12000)
        print(f"  late tone: suppression {supp:.1f} dB")
        res.expect(supp > 15.0, f"late tone: suppression {supp:.1f} dB")
    elif name == "held":
        rows = [t for t in trace if t[0] == "held"]
        res.expect(all(r[4][0] for r in rows[8000:]), "held: notch 0 released during a burst")
        supp_before = suppression_db(trace, "held", 7000, 8000)
        supp_after = suppression_db(trace, "held", 8000 + 2048, 8000 + 2048 + 2048)
        supp_first = suppression_db(trace, "held", 8000 + 2048, 8000 + 2048 + 64)
        print(f"  held: suppression {supp_before:.1f} dB before the burst, {supp_after:.1f} dB "
              f"in the block after it, {supp_first:.1f} dB over its first 64 samples")
        res.expect(supp_after > 15.0 and supp_first > 15.0,
                   "held: tone residue after the blanking burst")
    elif name == "saturated":
        check_saturated(res, trace, reads, truth)
    elif name == "controls":
        res.expect(any(e[0] & 1 for e in events) and any(e[0] & 2 for e in events),
                   "controls: no engage and release events")


def check(name, folder):
    res = Result(name)
    outs, accesses, events, done = parse_log(folder)
    res.expect(done is not None and done[1] == 0, "testbench checks failed or log incomplete")
    trace, reads, expected_events = replay(folder, res, outs, accesses, events)
    path = os.path.join(folder, "truth.npz")
    truth = dict(np.load(path)) if os.path.exists(path) else {}
    check_properties(name, res, trace, reads, expected_events, truth)
    return res.finish()


def main():
    action, name, folder = sys.argv[1], sys.argv[2], sys.argv[3]
    os.makedirs(folder, exist_ok=True)
    if action == "gen":
        write_stimulus(name, folder)
        return 0
    return check(name, folder)


if __name__ == "__main__":
    sys.exit(main())
