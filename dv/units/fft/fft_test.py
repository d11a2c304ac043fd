#!/usr/bin/env python3
"""Stimulus, expected beats and SQNR check for the FFT engine testbench.

gen SCENARIO LOG2_MAX SEED DIR writes DIR/stim.hex (one line a cycle), DIR/expect.hex (one
line an output beat, from the fixed-point model) and DIR/transforms.npz (the inputs, for
the SQNR check). check DIR reads DIR/out.hex, the beats the testbench saw, and compares
every transform with NumPy's double precision transform.
"""

import math
import os
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import fft_model  # noqa: E402

LANES = fft_model.LANES
FULL = (1 << 21) - 256
SQNR_MIN_DB = 65.0


def pack_beat(re, im):
    word = 0
    for lane in range(LANES - 1, -1, -1):
        sample = ((int(im[lane]) & 0x3FFFFF) << 22) | (int(re[lane]) & 0x3FFFFF)
        word = (word << 44) | sample
    return word


def unpack_beat(word):
    re = []
    im = []
    for lane in range(LANES):
        sample = (word >> (44 * lane)) & ((1 << 44) - 1)
        re.append(_signed(sample & 0x3FFFFF))
        im.append(_signed(sample >> 22))
    return re, im


def _signed(value):
    return value - (1 << 22) if value & (1 << 21) else value


class Stream:
    """Cycle-by-cycle stimulus with the expected output beats of each transform."""

    def __init__(self, log2_max, rng):
        self.log2_max = log2_max
        self.rng = rng
        self.cycles = []
        self.expect = []
        self.transforms = []

    def idle(self, count, reset=False):
        for _ in range(count):
            self.cycles.append((int(reset), 0, 0, 0, 0, 0, 0, 0))

    def flush(self):
        self.cycles.append((0, 0, 0, 0, 0, 1, 0, 0))

    def samples(self, kind, size):
        re = np.zeros(size, dtype=np.int64)
        im = np.zeros(size, dtype=np.int64)
        if kind == "random":
            re, im = self._disk(size)
        elif kind == "impulse":
            where = int(self.rng.integers(size))
            a, b = self._disk(1)
            re[where] = a[0]
            im[where] = b[0]
        elif kind == "padded":
            a, b = self._disk(size // 16)
            re[: size // 16] = a
            im[: size // 16] = b
        else:
            raise ValueError(kind)
        return re, im

    def _disk(self, count):
        radius = FULL * np.sqrt(self.rng.random(count))
        angle = 2.0 * math.pi * self.rng.random(count)
        re = np.floor(radius * np.cos(angle) + 0.5).astype(np.int64)
        im = np.floor(radius * np.sin(angle) + 0.5).astype(np.int64)
        return re, im

    def transform(self, kind, log2_size, inverse, gap=0.0, cut=None, counted=True):
        """Feed one transform; with cut, only the first cut beats, then flush."""
        size = 1 << log2_size
        beats = size // LANES
        re, im = self.samples(kind, size)
        if kind == "random":
            sched = (1 << log2_size) - 1
        elif kind == "impulse":
            sched = 0
        else:
            sched = ((1 << log2_size) - 1) & ~0xF
        sched |= int(self.rng.integers(1 << 14)) & ~((1 << log2_size) - 1)
        size_bit = 1 if log2_size == 14 else 0
        if self.log2_max == 12:
            size_bit = int(self.rng.integers(2))
        fed = beats if cut is None else cut
        if cut is not None:
            re[cut * LANES:] = 0
            im[cut * LANES:] = 0
        for beat in range(fed):
            while gap and self.rng.random() < gap:
                self.idle(1)
            word = pack_beat(re[beat * LANES:(beat + 1) * LANES],
                             im[beat * LANES:(beat + 1) * LANES])
            self.cycles.append((0, 1, int(beat == 0), size_bit, inverse, 0, sched, word))
        if cut is not None:
            self.flush()
        if not counted:
            return
        out_re, out_im, exponent = fft_model.transform(re, im, log2_size, inverse, sched)
        self.transforms.append((log2_size, inverse, kind, re, im))
        for beat in range(beats):
            index = [int(fft_model.output_index(beat, lane, log2_size)) for lane in range(LANES)]
            word = pack_beat([out_re[i] for i in index], [out_im[i] for i in index])
            self.expect.append((int(beat == 0), int(beat == beats - 1), exponent, index, word))

    def write(self, folder):
        with open(os.path.join(folder, "stim.hex"), "w", encoding="ascii") as handle:
            for reset, valid, first, size, inverse, flush, sched, word in self.cycles:
                handle.write(f"{reset:x} {valid:x} {first:x} {size:x} {inverse:x} {flush:x} "
                             f"{sched:04x} {word:044x}\n")
        with open(os.path.join(folder, "expect.hex"), "w", encoding="ascii") as handle:
            for first, last, exponent, index, word in self.expect:
                indices = " ".join(f"{i:04x}" for i in index)
                handle.write(f"{first:x} {last:x} {exponent:02x} {indices} {word:044x}\n")
        np.savez(os.path.join(folder, "transforms.npz"),
                 log2_size=np.array([t[0] for t in self.transforms]),
                 inverse=np.array([t[1] for t in self.transforms]),
                 kind=np.array([t[2] for t in self.transforms]),
                 **{f"re{n}": t[3] for n, t in enumerate(self.transforms)},
                 **{f"im{n}": t[4] for n, t in enumerate(self.transforms)})


def scenario_main(stream, log2_max):
    """Both directions, every input kind, size changes, gaps, back to back and a flush."""
    sizes = [12, 14] if log2_max == 14 else [12]
    stream.idle(4, reset=True)
    stream.idle(3)
    stream.transform("random", sizes[-1], 0)
    for log2_size in sizes:
        stream.transform("random", log2_size, 0)
        stream.transform("random", log2_size, 1)
        stream.transform("impulse", log2_size, 0, gap=0.05)
        stream.transform("padded", log2_size, 1)
        stream.transform("padded", log2_size, 0, gap=0.02)
        stream.transform("impulse", log2_size, 1)
    stream.transform("random", 12, 0)
    stream.idle(200)
    stream.transform("random", sizes[-1], 1, gap=0.1)
    stream.transform("random", 12, 0, cut=300)
    stream.idle(1024 - 300 + 2)
    stream.transform("padded", 12, 1)


def scenario_reset(stream, log2_max):
    """Reset with one transform in flight and the next half fed, from a random start state.

    The reset comes before the first output beat, so every beat the testbench sees belongs
    to a transform started after it.
    """
    sizes = [12, 14] if log2_max == 14 else [12]
    stream.idle(4, reset=True)
    stream.idle(2)
    if log2_max == 14:
        stream.transform("random", 12, 0, counted=False)
        stream.transform("random", 14, 1, counted=False)
        del stream.cycles[-2000:]
    else:
        stream.transform("random", 12, 1, counted=False)
        del stream.cycles[-100:]
    stream.idle(3, reset=True)
    stream.idle(1)
    stream.transform("random", 12, 1)
    stream.transform("impulse", sizes[-1], 0)
    stream.transform("random", 12, 0, gap=0.2)


SCENARIOS = {"main": scenario_main, "reset": scenario_reset}


def generate(name, log2_max, seed, folder):
    os.makedirs(folder, exist_ok=True)
    stream = Stream(log2_max, np.random.default_rng(seed))
    SCENARIOS[name](stream, log2_max)
    stream.write(folder)
    print(f"{name}: {len(stream.cycles)} stimulus cycles, {len(stream.transforms)} transforms, "
          f"{len(stream.expect)} output beats expected")


def check(folder, report):
    data = np.load(os.path.join(folder, "transforms.npz"))
    beats = []
    with open(os.path.join(folder, "out.hex"), encoding="ascii") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 8:
                raise SystemExit(f"unparsed line in out.hex: {line!r}")
            beats.append((int(fields[0], 16), int(fields[1], 16), int(fields[2], 16),
                          [int(f, 16) for f in fields[3:7]], int(fields[7], 16)))
    passed = 0
    failed = 0
    figures = {}
    position = 0
    for number in range(len(data["log2_size"])):
        log2_size = int(data["log2_size"][number])
        inverse = int(data["inverse"][number])
        kind = str(data["kind"][number])
        size = 1 << log2_size
        count = size // LANES
        label = f"transform {number} ({size} points, {'inverse' if inverse else 'forward'}, {kind})"
        chunk = beats[position:position + count]
        position += count
        problems = []
        if len(chunk) != count:
            problems.append(f"{len(chunk)} of {count} beats")
        else:
            if not chunk[0][0] or not chunk[-1][1]:
                problems.append("first or last flag missing")
            exponents = {beat[2] for beat in chunk}
            if len(exponents) != 1:
                problems.append("exponent changes within the transform")
            out_re = np.zeros(size, dtype=np.int64)
            out_im = np.zeros(size, dtype=np.int64)
            seen = np.zeros(size, dtype=np.int64)
            for beat in chunk:
                re, im = unpack_beat(beat[4])
                for lane in range(LANES):
                    index = beat[3][lane]
                    if index >= size:
                        problems.append(f"index {index} out of range")
                        continue
                    seen[index] += 1
                    out_re[index] = re[lane]
                    out_im[index] = im[lane]
            if not np.all(seen == 1):
                problems.append("indices are not a permutation")
            sqnr = fft_model.sqnr_db(out_re, out_im, chunk[0][2], data[f"re{number}"],
                                     data[f"im{number}"], inverse)
            key = (size, "inverse" if inverse else "forward")
            figures.setdefault(key, []).append(sqnr)
            if sqnr < SQNR_MIN_DB:
                problems.append(f"SQNR {sqnr:.1f} dB below {SQNR_MIN_DB} dB")
            print(f"{label}: SQNR {sqnr:.2f} dB")
        if problems:
            failed += 1
            print(f"FAIL {label}: " + "; ".join(problems))
        else:
            passed += 1
    if position < len(beats):
        failed += 1
        print(f"FAIL {len(beats) - position} output beats beyond the last transform")
    for (size, direction), values in sorted(figures.items()):
        print(f"SQNR {size} points {direction}: minimum {min(values):.2f} dB over "
              f"{len(values)} transforms")
    print(f"{report}: {passed} passed, {failed} failed")
    return failed == 0


def main():
    if len(sys.argv) == 6 and sys.argv[1] == "gen":
        generate(sys.argv[2], int(sys.argv[3]), int(sys.argv[4]), sys.argv[5])
    elif len(sys.argv) == 4 and sys.argv[1] == "check":
        sys.exit(0 if check(sys.argv[2], sys.argv[3]) else 1)
    else:
        raise SystemExit("usage: fft_test.py gen SCENARIO LOG2_MAX SEED DIR | check DIR NAME")


if __name__ == "__main__":
    main()
