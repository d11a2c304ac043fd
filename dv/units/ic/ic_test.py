"""Canceller unit tests: requantizer reference model, stimulus and the check of a log."""

import os
import sys

import numpy as np

WINDOW = 0x400  # the testbench instance is band 1
REQ_CTRL = 0x000
REQ_TARGET = 0x004
REQ_SCALE = 0x008
NOTCH = [0x040, 0x050]
GAP, SAT, BLANK = 1, 2, 4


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


def write_stimulus(name, folder):
    rng = np.random.default_rng(sum(map(ord, name)))
    lines = []
    # notch registers read zero; refused requests
    for base in NOTCH:
        lines += [f"W {WINDOW + base:x} 12345", f"R {WINDOW + base:x}",
                  f"R {WINDOW + base + 4:x}", f"R {WINDOW + base + 8:x}",
                  f"R {WINDOW + base + 12:x}"]
    lines += [f"W {WINDOW + NOTCH[0] + 4:x} 1", f"R {WINDOW + 0x0FC:x}",
              f"P {WINDOW + REQ_TARGET:x} 99", f"R {WINDOW + REQ_CTRL:x}",
              f"R {WINDOW + REQ_TARGET:x}", f"R {WINDOW + REQ_SCALE:x}",
              f"W {WINDOW + REQ_CTRL:x} 4"]
    count = 6000
    sigma = np.where(np.arange(count) < 3000, 25.0, 9.0)
    yi = np.clip(np.round(rng.normal(0, sigma)), -127, 127).astype(int)
    yq = np.clip(np.round(rng.normal(0, sigma)), -127, 127).astype(int)
    flags = np.zeros(count, dtype=int)
    for start in range(500, count, 1300):
        flags[start:start + 30] = BLANK
    for start in range(900, count, 1700):
        flags[start:start + 12] = GAP
    flags[rng.random(count) < 0.01] |= SAT
    zero = (flags & (GAP | BLANK)) != 0
    yi[zero] = 0
    yq[zero] = 0
    for n in range(count):
        if n == 2000:
            lines.append(f"W {WINDOW + REQ_TARGET:x} a0")
        if n == 2500:
            lines.append(f"W {WINDOW + REQ_SCALE:x} 40")
        if n == 2700:
            lines.append(f"W {WINDOW + REQ_CTRL:x} 104")
        if n == 2900:
            lines.append(f"W {WINDOW + REQ_CTRL:x} 3")
        if n == 4000:
            lines.append("B 5")
        spacing = 8 + int(rng.integers(0, 6))
        lines.append(f"S {yi[n] & 255:02x} {yq[n] & 255:02x} {flags[n]:x} {spacing}")
    lines += [f"R {WINDOW + REQ_SCALE:x}"]
    with open(os.path.join(folder, "stim.txt"), "w") as f:
        f.write("\n".join(lines) + "\n")


def check(name, folder):
    passed = failed = 0
    notes = []

    def expect(ok, what):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
            if len(notes) < 20:
                notes.append(what)

    model = Requantizer()
    outs = []
    accesses = []
    done = None
    with open(os.path.join(folder, "log.txt")) as f:
        for line in f:
            w = line.split()
            if w[0] == "O":
                outs.append(w[1:])
            elif w[0] == "A":
                accesses.append((w[1], int(w[2], 16), int(w[3], 16), int(w[4])))
            elif w[0] == "Z":
                done = (int(w[1]), int(w[2]))
    expect(done is not None and done[1] == 0, "testbench checks failed or log incomplete")

    out_index = 0
    acc_index = 0
    count = 0
    with open(os.path.join(folder, "stim.txt")) as f:
        for line in f:
            w = line.split()
            if w[0] == "S":
                yi, yq, flags = to_signed(int(w[1], 16), 8), to_signed(int(w[2], 16), 8), \
                    int(w[3], 16)
                ci, cq = model.step(yi, yq, flags)
                want = [f"{count:012x}", f"{flags:x}", w[1], w[2], f"{ci & 15:x}",
                        f"{cq & 15:x}"]
                got = outs[out_index] if out_index < len(outs) else None
                expect(got == want, f"sample {out_index}: got {got} expected {want}")
                out_index += 1
                count += 1
            elif w[0] == "B":
                model.acc = Requantizer.RESET
                count = 0
            elif w[0] in ("W", "R", "P"):
                addr = int(w[1], 16)
                offset = addr - WINDOW
                _, _, data, err = accesses[acc_index]
                acc_index += 1
                notch = any(b <= offset < b + 16 for b in NOTCH)
                if w[0] == "W":
                    refused = not (offset in (REQ_CTRL, REQ_TARGET, REQ_SCALE) or
                                   offset in NOTCH)
                    expect(err == int(refused), f"write {offset:03x} error {err}")
                    if not refused:
                        model.write(offset, int(w[2], 16))
                elif w[0] == "P":
                    expect(err == 1, "partial write accepted")
                else:
                    known = notch or offset in (REQ_CTRL, REQ_TARGET, REQ_SCALE)
                    expect(err == int(not known), f"read {offset:03x} error {err}")
                    want = {REQ_CTRL: model.shift | (model.freeze << 8),
                            REQ_TARGET: model.target, REQ_SCALE: model.acc >> 12}.get(offset, 0)
                    expect(data == want, f"read {offset:03x} got {data:x} expected {want:x}")
    expect(out_index == len(outs), f"{len(outs)} outputs for {out_index} samples")
    for note in notes:
        print("  mismatch: " + note)
    print(f"ic_{name}: {passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    action, name, folder = sys.argv[1], sys.argv[2], sys.argv[3]
    os.makedirs(folder, exist_ok=True)
    if action == "gen":
        write_stimulus(name, folder)
        return 0
    return check(name, folder)


if __name__ == "__main__":
    sys.exit(main())
