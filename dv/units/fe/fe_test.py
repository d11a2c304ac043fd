"""Front-end unit tests: stimulus and command files, and the check of a testbench log."""

import math
import os
import sys

import numpy as np

import fe_model as m

FE_NOMINAL_HALF = 12.219  # ns, 40.92 MHz

# test name: (samples, front-end half period in ns, burst on, burst off)
TESTS = {
    "pipeline": (5000, FE_NOMINAL_HALF, 1, 0),
    "random_init": (5000, FE_NOMINAL_HALF, 1, 0),
    "overflow": (8000, 2.5, 160, 700),
    "overlong": (95000, 2.5, 1, 0),
    "fe_reset": (4000, FE_NOMINAL_HALF, 1, 0),
    "fe_reset_short": (4000, FE_NOMINAL_HALF, 1, 0),
    "core_reset": (4000, FE_NOMINAL_HALF, 1, 0),
}

DC_TEST = (1 | (6 << 8))
BLANK_TEST = (1 | (20 << 8))
HOLDOFF_TEST = 12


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
            if len(self.notes) < 20:
                self.notes.append(what)

    def finish(self):
        for note in self.notes:
            print("  mismatch: " + note)
        print(f"{self.name}: {self.passed} passed, {self.failed} failed")
        return 0 if self.failed == 0 else 1


def stimulus(name, count, seed):
    rng = np.random.default_rng(seed)
    x = rng.normal(1.3, 3.0, count)
    y = rng.normal(-0.7, 3.0, count)
    if name in ("pipeline", "random_init", "overflow", "fe_reset", "fe_reset_short"):
        # pulse bursts well above full scale, and short strong blips
        for start in range(400, count - 60, 900):
            length = int(rng.integers(10, 40))
            phase = rng.uniform(0, 2 * np.pi, length)
            x[start:start + length] += 22 * np.cos(phase)
            y[start:start + length] += 22 * np.sin(phase)
        for start in range(650, count, 1100):
            x[start] += 13
    return m.quantize(x), m.quantize(y)


# AGC runs: start gain; the loop is set to a 2^13-sample window on level 11 so that it
# converges within the run, with the set-point for one saturated sample in 10^5
AGC_TESTS = {"agc_low": 12, "agc_mid": 32, "agc_high": 52}
AGC_SAMPLES = 500000
AGC_SIGMA = 3.067
AGC_WINDOW = 13
AGC_LEVEL = 11
AGC_LOOP_GAIN = 16


# long runs with the reset values of the loop (window 2^16, level 13, set-point 12, gain 16):
# Gaussian noise from a low and a high start gain, and a dominant tone of 5 level units at
# gain 32 with noise 23 dB (agc_tone) or 40 dB (agc_tone40) below it, from the reset gain
RESET_WINDOW = (m.RESET_VALUES[m.AGC_CTRL] >> 8) & 0x1F
RESET_SETPOINT = m.RESET_VALUES[m.AGC_SETPOINT]
RESET_LOOP_GAIN = m.RESET_VALUES[m.AGC_LOOP] & 0xFF
RESET_LEVEL = (m.RESET_VALUES[m.AGC_LOOP] >> 16) & 0xF
AGC_DEFAULT_TESTS = {"agc_default_low": 20, "agc_default_high": 44}
AGC_DEFAULT_WINDOWS = 40
AGC_TONE_WINDOWS = 48
TONE_AMPLITUDE = 5.0
TONE_NOISE = {"agc_tone": 0.25, "agc_tone40": 5.0 / math.sqrt(2.0 * 1e4)}
TONE_FREQ = 0.01234567
TONE_TESTS = tuple(TONE_NOISE)
# the held tone peak within 1 dB of the peak the specification derives from the noise on the
# crests, and below the saturation threshold at 14
CREST_LEVEL = 12.0
TONE_PEAK_TOL_DB = 1.0
SAT_THRESHOLD = 14.0


# overload runs with the same loop from gain 32: noise at the regulated level for 8 windows,
# then the same noise 12 dB stronger (agc_overload) or a tone 15 dB above the noise joining it
# (agc_tone_arrival), for 16 more windows
OVERLOAD_TESTS = ("agc_overload", "agc_tone_arrival")
OVERLOAD_BEFORE = 8
OVERLOAD_AFTER = 16
OVERLOAD_JUMP_DB = 12.0
ARRIVAL_TONE_DB = 15.0
# the window of the change ends the overload, fewer than one sample in a hundred saturates
# from the second window after it, and the one-step rule then brings the gain to 12 dB below
# its value before the change within 12 more windows
OVERLOAD_SHIFT = 3
OVERLOAD_SAT_FRACTION = 0.01
OVERLOAD_SETTLE_WINDOWS = 12
OVERLOAD_GAIN_TOL = 2.0


def agc_setpoint():
    p = math.erfc((AGC_LEVEL - 1) / AGC_SIGMA / math.sqrt(2))
    return round(2 * (1 << AGC_WINDOW) * p)


def loop_of(name):
    """window, set-point, loop gain, level and start gain of an AGC run"""
    if name in AGC_TESTS:
        return AGC_WINDOW, agc_setpoint(), AGC_LOOP_GAIN, AGC_LEVEL, AGC_TESTS[name]
    if name in OVERLOAD_TESTS:
        return AGC_WINDOW, agc_setpoint(), AGC_LOOP_GAIN, AGC_LEVEL, m.RESET_VALUES[m.AGC_MANUAL]
    start = AGC_DEFAULT_TESTS.get(name, m.RESET_VALUES[m.AGC_MANUAL])
    return RESET_WINDOW, RESET_SETPOINT, RESET_LOOP_GAIN, RESET_LEVEL, start


def samples_of(name):
    if name in AGC_TESTS:
        return AGC_SAMPLES
    if name in OVERLOAD_TESTS:
        return (OVERLOAD_BEFORE + OVERLOAD_AFTER) << AGC_WINDOW
    windows = AGC_TONE_WINDOWS if name in TONE_TESTS else AGC_DEFAULT_WINDOWS
    return windows << RESET_WINDOW


def sat_probability(gain):
    sigma = AGC_SIGMA * m.gain_amplitude(gain)
    # codes -8 and +7: either tail beyond 14 level units, in I or in Q
    p = math.erfc(14 / sigma / math.sqrt(2))
    return 1 - (1 - p) ** 2


def tone_stimulus(name, rng, count):
    """the tone and its noise in level units at gain 32"""
    phase = 2 * np.pi * TONE_FREQ * np.arange(count)
    tone = TONE_AMPLITUDE * np.stack([np.cos(phase), np.sin(phase)], axis=1)
    return tone + TONE_NOISE[name] * rng.standard_normal((count, 2))


def overload_stimulus(name, rng, count):
    """noise at the regulated level, then the stronger noise or the tone, in level units"""
    x = AGC_SIGMA * rng.standard_normal((count, 2))
    change = OVERLOAD_BEFORE << AGC_WINDOW
    if name == "agc_overload":
        x[change:] *= 10 ** (OVERLOAD_JUMP_DB / 20)
    else:
        peak = math.sqrt(2 * AGC_SIGMA ** 2 * 10 ** (ARRIVAL_TONE_DB / 10))
        phase = 2 * np.pi * TONE_FREQ * np.arange(count - change)
        x[change:, 0] += peak * np.cos(phase)
        x[change:, 1] += peak * np.sin(phase)
    return x


def held_peak(name, window, setpoint):
    """the peak p at which the noise carries the crests past 12 level units at the set-point
    rate, 2^(W+1) r(p) = set-point, solved by bisection"""
    ratio = TONE_NOISE[name] / TONE_AMPLITUDE
    theta = np.linspace(0.0, np.pi, 4001)

    def tail(z):
        return 0.5 * np.array([math.erfc(v / math.sqrt(2.0)) for v in z])

    def rate(peak):
        sigma = ratio * peak
        crest = peak * np.cos(theta)
        return float(np.mean(tail((CREST_LEVEL - crest) / sigma) +
                             tail((CREST_LEVEL + crest) / sigma)))

    target = setpoint / float(2 << window)
    low, high = 1.0, 14.0
    for _ in range(50):
        mid = 0.5 * (low + high)
        low, high = (mid, high) if rate(mid) < target else (low, mid)
    return 0.5 * (low + high)


def write_agc_files(name, folder):
    rng = np.random.default_rng(sum(map(ord, name)))
    window, setpoint, loop_gain, level, start = loop_of(name)
    count = samples_of(name)
    if name in TONE_TESTS:
        np.savetxt(os.path.join(folder, "stim.txt"), tone_stimulus(name, rng, count), fmt="%.6f")
        scale = 1.0
    elif name in OVERLOAD_TESTS:
        np.savetxt(os.path.join(folder, "stim.txt"), overload_stimulus(name, rng, count),
                   fmt="%.6f")
        scale = 1.0
    else:
        np.savetxt(os.path.join(folder, "stim.txt"), rng.standard_normal((count, 2)),
                   fmt="%.6f")
        scale = AGC_SIGMA
    cmd = [f"W {m.AGC_MANUAL:x} {start:x}", "D 200"]
    if name in AGC_TESTS or name in OVERLOAD_TESTS:
        cmd += [f"W {m.AGC_SETPOINT:x} {setpoint:x}",
                f"W {m.AGC_LOOP:x} {loop_gain | (level << 16):x}"]
    cmd += [f"W {m.AGC_CTRL:x} {1 | (window << 8):x}", "S", f"N {count}", "H",
            "Q 2000", "D 200"]
    cmd += [f"R {a:x}" for a in (m.AGC_GAIN, m.AGC_COUNT, m.SATS, m.DROPS, m.COUNT_LO)]
    cmd += ["X"]
    with open(os.path.join(folder, "cmd.txt"), "w") as f:
        f.write("\n".join(cmd) + "\n")
    with open(os.path.join(folder, "args.txt"), "w") as f:
        f.write(f"+agc +agc_sigma={scale} +fe_half={FE_NOMINAL_HALF}\n")


def check_agc(name, folder):
    res = Result(f"fe_{name}")
    log = parse_log(os.path.join(folder, "log.txt"))
    res.check(log["Z"] is not None and log["Z"][1] == 0, "testbench checks failed")
    if log["Z"] is None:
        return res.finish()
    window, setpoint, loop_gain, level, start = loop_of(name)
    codes = [(m.code_of(b & 15), m.code_of(b >> 4)) for (_, b, _, _, _) in log["I"]]
    gains = np.array([g for (_, _, _, _, g) in log["I"]])
    res.check(len(codes) == samples_of(name), f"{len(codes)} samples offered")
    agc = m.Agc(window, setpoint, loop_gain, level, start)
    sats = 0
    for ci, cq in codes:
        agc.step(ci, cq)
        sats += ci in (-8, 7) or cq in (-8, 7)
    expected = [start]
    for acc in agc.history:
        if acc >> 8 != expected[-1]:
            expected.append(acc >> 8)
    seen = [start]
    for gain in log["G"]:
        if gain != (seen[-1] if seen else None):
            seen.append(gain)
    res.check(seen == expected, f"gain words {seen[:12]} expected {expected[:12]}")
    reads = {addr: data for kind, addr, data, err in log["A"] if kind == "R"}
    res.check(reads.get(m.AGC_GAIN) == ((agc.acc >> 8) | ((agc.acc & 255) << 16)),
              f"AGC_GAIN {reads.get(m.AGC_GAIN, 0):x}, expected accumulator {agc.acc:x}")
    res.check(reads.get(m.AGC_COUNT) == agc.counts[-1], "AGC_COUNT differs")
    res.check(reads.get(m.SATS) == sats, f"SATS {reads.get(m.SATS)}, expected {sats}")
    res.check(reads.get(m.DROPS) == 0, "samples dropped")
    if name in TONE_TESTS:
        return check_tone(name, res, gains, codes)
    if name in OVERLOAD_TESTS:
        return check_overload(name, res, gains, codes)
    # convergence, and the saturation rate over the second half of the run
    half = gains[len(gains) // 2:]
    res.check(abs(np.mean(half) - 32) <= 1.0, f"mean gain {np.mean(half):.2f}, expected 32")
    rate = float(np.mean([sat_probability(g) for g in half]))
    seen_sats = sum(ci in (-8, 7) or cq in (-8, 7) for ci, cq in codes[len(codes) // 2:])
    print(f"  {name}: mean gain {np.mean(half):.2f}, saturation probability {rate:.2e}, "
          f"{seen_sats} saturated samples of {len(half)}")
    res.check(3e-6 <= rate <= 3e-5, f"saturation probability {rate:.2e} not near 1e-5")
    expected_sats = rate * len(half)
    res.check(abs(seen_sats - expected_sats) <= 4 * math.sqrt(expected_sats) + 3,
              f"{seen_sats} saturated samples, expected about {expected_sats:.1f}")
    return res.finish()


def check_tone(name, res, gains, codes):
    """the tone peak, its amplitude times the gain, over the windows of the second half"""
    size = 1 << RESET_WINDOW
    firsts = np.arange(len(gains) // 2, len(gains), size)
    peaks = TONE_AMPLITUDE * np.array([m.gain_amplitude(g) for g in gains[firsts]])
    expected = held_peak(name, RESET_WINDOW, RESET_SETPOINT)
    low = expected * 10 ** (-TONE_PEAK_TOL_DB / 20)
    high = expected * 10 ** (TONE_PEAK_TOL_DB / 20)
    median = float(np.median(peaks))
    seen_sats = sum(ci in (-8, 7) or cq in (-8, 7) for ci, cq in codes[len(codes) // 2:])
    print(f"  {name}: tone peak over {len(peaks)} windows: median {median:.2f}, "
          f"from {peaks.min():.2f} to {peaks.max():.2f} levels; "
          f"{seen_sats} saturated samples of {len(codes) - len(codes) // 2}")
    res.check(peaks.max() < SAT_THRESHOLD,
              f"tone peak reached {peaks.max():.2f}, the saturation threshold is {SAT_THRESHOLD}")
    res.check(low <= median <= high,
              f"median tone peak {median:.2f}, expected {low:.2f} to {high:.2f} (level "
              f"{expected:.2f} within {TONE_PEAK_TOL_DB} dB)")
    return res.finish()


def check_overload(name, res, gains, codes):
    """the overload ends within one window of the change, and the gain then settles"""
    size = 1 << AGC_WINDOW
    windows = len(codes) // size
    levels = [sum((ci in (-8, 7)) + (cq in (-8, 7)) for ci, cq in codes[k * size:(k + 1) * size])
              for k in range(windows)]
    samples = [sum(ci in (-8, 7) or cq in (-8, 7) for ci, cq in codes[k * size:(k + 1) * size])
               for k in range(windows)]
    starts = gains[::size][:windows]
    print(f"  {name}: gain word at each window start {starts.tolist()}")
    print(f"  {name}: saturated samples in each window {samples}")
    change = OVERLOAD_BEFORE
    threshold = size >> OVERLOAD_SHIFT
    res.check(levels[change] >= threshold,
              f"{levels[change]} saturated levels in the window of the change, no overload")
    late = [k for k in range(change + 1, windows) if levels[k] >= threshold]
    res.check(not late, f"windows {late} still overloaded")
    busy = [k for k in range(change + 2, windows) if samples[k] > OVERLOAD_SAT_FRACTION * size]
    res.check(not busy, f"windows {busy} saturate more than {OVERLOAD_SAT_FRACTION} of samples")
    if name == "agc_overload":
        before = float(np.mean(gains[:change * size]))
        target = before - 2 * OVERLOAD_JUMP_DB
        settled = change + 1 + OVERLOAD_SETTLE_WINDOWS
        after = float(np.mean(gains[settled * size:]))
        print(f"  {name}: mean gain {before:.2f} before the change, {after:.2f} from window "
              f"{settled}, expected {target:.2f}")
        res.check(abs(after - target) <= OVERLOAD_GAIN_TOL,
                  f"mean gain {after:.2f} from window {settled}, expected {target:.2f}")
    return res.finish()


def write_files(name, folder):
    if name in AGC_TESTS or name in AGC_DEFAULT_TESTS or name in TONE_TESTS or \
            name in OVERLOAD_TESTS:
        write_agc_files(name, folder)
        return
    count, half, on, off = TESTS[name]
    codes_i, codes_q = stimulus(name, count, seed=sum(map(ord, name)))
    with open(os.path.join(folder, "stim.txt"), "w") as f:
        for ci, cq in zip(codes_i, codes_q):
            f.write(f"{((int(cq) & 15) << 4) | (int(ci) & 15):02x}\n")
    cmd = []
    if name in ("pipeline", "random_init", "overflow", "fe_reset", "fe_reset_short"):
        cmd += [f"W {m.DC_CTRL:x} {DC_TEST:x}", f"W {m.BLANK_CTRL:x} {BLANK_TEST:x}",
                f"W {m.BLANK_HOLDOFF:x} {HOLDOFF_TEST:x}"]
    if name in ("overlong",):
        cmd += [f"W {m.DC_CTRL:x} 0"]
    if name in ("pipeline", "random_init"):
        cmd += [f"W {m.HIST_CTRL:x} {12 | 0x100:x}"]
    if name == "core_reset":
        cmd += [f"W {m.AGC_MANUAL:x} {28:x}", f"W {m.DC_CTRL:x} {DC_TEST:x}", "D 100"]
    cmd += ["S"]
    # the sample count right after the reset, before the first sample can arrive
    if name == "fe_reset":
        cmd += ["N 1500", "F 30", f"R {m.COUNT_LO:x}", f"R {m.COUNT_HI:x}"]
    # 500 ps, shorter than a core cycle, so no core edge samples the reset low; the count is
    # read once band_rst has been asserted, on the second core edge after the reset
    if name == "fe_reset_short":
        cmd += ["N 1500", "G 500", "D 4", f"R {m.COUNT_LO:x}", f"R {m.COUNT_HI:x}"]
    if name == "core_reset":
        cmd += ["N 1500", "C 50", f"R {m.COUNT_LO:x}", f"R {m.COUNT_HI:x}"]
    if name == "overlong":
        # a sustained overload until the gaps no longer fit a marker, then a sustainable rate
        cmd += ["N 90000", "H", "Q 2000", "B 1 9", "S"]
    cmd += [f"N {count}", "H", "Q 2000"]
    reads = [m.AGC_CTRL, m.AGC_MANUAL, m.AGC_GAIN, m.DC_CTRL, m.BLANK_CTRL, m.DC_I, m.DC_Q,
             m.HIST_STATUS, m.DROPS, m.GAPS, m.SATS, m.BLANKS, m.TIMELINE, m.COUNT_LO,
             m.COUNT_HI]
    reads += [m.HIST_I + 4 * k for k in range(16)] + [m.HIST_Q + 4 * k for k in range(16)]
    cmd += [f"R {a:x}" for a in reads]
    # refused requests: undefined offsets, a read-only register and a partial write
    cmd += ["R 0fc", "R 200", f"W {m.SATS:x} 5", f"P {m.AGC_MANUAL:x} 7",
            f"R {m.AGC_MANUAL:x}", "X"]
    with open(os.path.join(folder, "cmd.txt"), "w") as f:
        f.write("\n".join(cmd) + "\n")
    with open(os.path.join(folder, "args.txt"), "w") as f:
        f.write(f"+fe_half={half} +burst_on={on} +burst_off={off}\n")


def parse_log(path):
    log = {"I": [], "O": [], "OK": [], "A": [], "K": [], "M": [], "G": [], "V": None,
           "Z": None}
    with open(path) as f:
        for line in f:
            w = line.split()
            if not w:
                continue
            if w[0] == "I":
                log["I"].append((int(w[1]), int(w[2], 16), int(w[3]), int(w[4]), int(w[5])))
            elif w[0] == "O":
                log["O"].append((int(w[1], 16), int(w[2], 16), m.to_signed(int(w[3], 16), 8),
                                 m.to_signed(int(w[4], 16), 8)))
                log["OK"].append(len(log["K"]))
            elif w[0] == "A":
                log["A"].append((w[1], int(w[2], 16), int(w[3], 16), int(w[4])))
            elif w[0] == "K":
                log["K"].append(int(w[1]))
            elif w[0] == "M":
                log["M"].append((w[1], int(w[2])))
            elif w[0] == "G":
                log["G"].append(int(w[1]))
            elif w[0] == "V":
                log["V"] = [int(v) for v in w[1:]]
            elif w[0] == "Z":
                log["Z"] = (int(w[1]), int(w[2]))
    return log


def segments(outputs):
    """Split the output stream where the band sample count restarts."""
    segs = []
    for out in outputs:
        if not segs or out[0] != segs[-1][-1][0] + 1:
            segs.append([])
        segs[-1].append(out)
    return segs


def run_model(cfg, proc, hist, samples):
    """samples: list of (code_i, code_q, gap); returns the expected (y_i, y_q, flags)."""
    out = []
    for ci, cq, gap in samples:
        hist.step(ci, cq, gap)
        out.append(proc.step(cfg, ci, cq, gap))
    return out


def apply_commands(cfg, folder):
    with open(os.path.join(folder, "cmd.txt")) as f:
        for line in f:
            w = line.split()
            if w and w[0] == "W":
                cfg.write(int(w[1], 16), int(w[2], 16))


def check(name, folder):
    res = Result(f"fe_{name}")
    log = parse_log(os.path.join(folder, "log.txt"))
    res.check(log["Z"] is not None, "testbench log is incomplete")
    if log["Z"] is None:
        return res.finish()
    res.check(log["Z"][1] == 0, f"{log['Z'][1]} testbench checks failed")
    offered = log["I"]
    codes = [(m.code_of(b & 15), m.code_of(b >> 4)) for (_, b, _, _, _) in offered]
    outs = log["O"]
    segs = segments(outs)
    cfg = m.Config()
    apply_commands(cfg, folder)
    proc = m.Processing()
    hist = m.Histogram()
    if name in ("pipeline", "random_init"):
        hist.start(12)

    # where each segment starts in the offered stream
    starts = []
    if name in ("pipeline", "random_init", "overflow"):
        res.check(len(segs) == 1, f"{len(segs)} segments, expected one timeline")
        starts = [0]
    elif name in ("fe_reset", "fe_reset_short"):
        res.check(len(segs) == 2, f"{len(segs)} segments, expected two")
        first = [k for (k, _, rst, edge, _) in offered if not rst and edge == 4]
        res.check(len(first) == 1, "no sample offered on the fourth edge after release")
        starts = [0, first[0] if first else 0]
        res.check(log["K"] == [1], f"timeline breaks {log['K']}, expected generation 1")
    else:
        # core reset or overlong gaps: the first sample kept is found by its codes
        starts = [0] + [find_start(seg, codes) for seg in segs[1:]]
        if name == "core_reset":
            res.check(len(segs) == 2, f"{len(segs)} segments, expected two")
            res.check(log["K"] == [], "timeline break on a core reset")
        else:
            res.check(len(segs) >= 2, "the long burst did not break the timeline")
            # every restart follows a break, and several breaks may come back to back
            restarts = [n for n in range(1, len(log["O"])) if log["O"][n][0] == 0]
            res.check(all(log["OK"][n] > log["OK"][n - 1] for n in restarts),
                      "a restart without a break")
            res.check(len(restarts) == len(segs) - 1, "restarts do not match the segments")
            res.check(log["K"] == list(range(1, len(log["K"]) + 1)),
                      f"generations {log['K']}")

    gap_samples = 0
    for n, seg in enumerate(segs):
        res.check(seg[0][0] == 0, f"segment {n} starts at count {seg[0][0]}")
        start = starts[n] if n < len(starts) else None
        if start is None:
            res.check(False, f"segment {n} matches no input position")
            continue
        if n > 0 and name == "core_reset":
            cfg = m.Config()
            proc = m.Processing()
            hist = m.Histogram()
        elif n > 0:
            proc.band_reset()
        samples = []
        for count, flags, _, _ in seg:
            gap = bool(flags & m.GAP)
            k = start + count
            if k >= len(codes):
                res.check(False, f"segment {n} count {count} past the input")
                break
            samples.append((codes[k][0], codes[k][1], gap))
            gap_samples += gap
        expected = run_model(cfg, proc, hist, samples)
        for (count, flags, yi, yq), exp in zip(seg, expected):
            res.check((yi, yq, flags) == exp,
                      f"segment {n} count {count}: got {(yi, yq, flags)} expected {exp}")

    # last segment runs to the end of the input
    if segs and starts and starts[-1] is not None:
        res.check(starts[-1] + len(segs[-1]) == len(codes),
                  f"last segment ends at {starts[-1] + len(segs[-1])}, input has {len(codes)}")

    # registers
    reads = {}
    for kind, addr, data, err in log["A"]:
        if kind == "R" and err == 0:
            reads[addr] = data
    errs = [(kind, addr, err) for kind, addr, _, err in log["A"]]
    for kind, addr, err in errs:
        refused = (kind == "P") or (kind == "R" and addr in (0x0FC, 0x200)) or \
            (kind == "W" and addr == m.SATS)
        res.check(err == int(refused), f"{kind} {addr:03x} answered with error {err}")
    dc = [m.to_signed(reads.get(m.DC_I, 0), 32), m.to_signed(reads.get(m.DC_Q, 0), 32)]
    res.check(dc == proc.dc, f"DC estimates {dc}, expected {proc.dc}")
    res.check(reads.get(m.SATS) == proc.sats, f"SATS {reads.get(m.SATS)}, expected {proc.sats}")
    res.check(reads.get(m.BLANKS) == proc.blanks,
              f"BLANKS {reads.get(m.BLANKS)}, expected {proc.blanks}")
    last_count = len(segs[-1]) if segs else 0
    res.check(reads.get(m.COUNT_LO) == last_count and reads.get(m.COUNT_HI) == 0,
              f"sample count {reads.get(m.COUNT_LO)}, expected {last_count}")
    res.check(reads.get(m.AGC_MANUAL) == cfg.regs[m.AGC_MANUAL],
              "AGC_MANUAL changed by a refused partial write")
    timeline = reads.get(m.TIMELINE, -1) & 0xFF
    res.check(timeline == len(log["K"]), f"TIMELINE {timeline}, expected {len(log['K'])}")
    if name in ("overflow", "overlong"):
        res.check(reads.get(m.DROPS) == gap_samples,
                  f"DROPS {reads.get(m.DROPS)}, gap samples seen {gap_samples}")
        res.check(gap_samples > 0, "no gap was inserted")
        res.check(log["V"][1] <= reads.get(m.GAPS, 0), "gap events exceed GAPS")
    else:
        res.check(reads.get(m.DROPS) == 0 and gap_samples == 0, "unexpected gap")
    if name in ("pipeline", "random_init"):
        res.check(reads.get(m.HIST_STATUS) == 2, f"HIST_STATUS {reads.get(m.HIST_STATUS)}")
        bins = [reads.get(m.HIST_I + 4 * k) for k in range(16)]
        bins += [reads.get(m.HIST_Q + 4 * k) for k in range(16)]
        res.check(bins == hist.bins_i + hist.bins_q, "histogram bins differ")
    # events: saturation pulses, blanking starts
    if log["V"]:
        res.check(log["V"][2] == proc.sats, f"SAT events {log['V'][2]}, expected {proc.sats}")
        res.check(log["V"][3] == proc.blank_starts,
                  f"BLANK events {log['V'][3]}, expected {proc.blank_starts}")
        res.check(log["V"][0] == len(log["K"]), "BREAK events differ from breaks")
    if name in ("fe_reset", "fe_reset_short", "core_reset"):
        # the first count reads follow the reset: the write side leaves reset on the third
        # front-end clock edge, long after them
        first = {}
        for kind, addr, data, err in log["A"]:
            if kind == "R" and addr in (m.COUNT_LO, m.COUNT_HI) and addr not in first:
                first[addr] = data
        res.check(first.get(m.COUNT_LO) == 0 and first.get(m.COUNT_HI) == 0,
                  f"sample count {first} right after the reset, expected 0")
    if name == "core_reset":
        # the manual gain 28 held through the reset, then the reset value 32 came back
        res.check(log["G"][:2] == [28, 32], f"gain words {log['G']}")
        first_read = [a for a in log["A"] if a[0] == "R" and a[1] == m.AGC_MANUAL]
        res.check(bool(first_read) and first_read[0][2] == 32,
                  "register read after core release is not the reset value")
    return res.finish()


def find_start(seg, codes):
    """Input index of count 0 of a segment: the one offset at which every non-gap sample's
    raw codes are seen in the output (DC removal and blanking off, or reset values)."""
    probe = [(count, yi, yq) for count, flags, yi, yq in seg if not flags & m.GAP][:40]
    if not probe:
        return None
    found = []
    for start in range(0, len(codes) - probe[-1][0]):
        ok = True
        for count, yi, yq in probe:
            ci, cq = codes[start + count]
            if abs(yi - (16 * ci + 8)) > 2 or abs(yq - (16 * cq + 8)) > 2:
                ok = False
                break
        if ok:
            found.append(start)
    return found[0] if len(found) == 1 else None


def main():
    action, name, folder = sys.argv[1], sys.argv[2], sys.argv[3]
    os.makedirs(folder, exist_ok=True)
    if action == "gen":
        write_files(name, folder)
        return 0
    if name in AGC_TESTS or name in AGC_DEFAULT_TESTS or name in TONE_TESTS or \
            name in OVERLOAD_TESTS:
        return check_agc(name, folder)
    return check(name, folder)


if __name__ == "__main__":
    sys.exit(main())
