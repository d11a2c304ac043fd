#!/usr/bin/env python3
"""Snapshot generator and floating-point model of the acquisition search."""

import argparse
import json
import math

import numpy as np

FS = {0: 4.096e6, 1: 16.384e6}
RATE_SCALE = {0: 8796093022, 1: 2199023256}
CA_G2_TAPS = {1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8),
              8: (2, 9)}


def ca_code(prn):
    g1 = [1] * 10
    g2 = [1] * 10
    first, second = CA_G2_TAPS[prn]
    chips = []
    for _ in range(1023):
        out1 = g1[9]
        out2 = g2[first - 1] ^ g2[second - 1]
        chips.append(out1 ^ out2)
        g1 = [g1[2] ^ g1[9]] + g1[:9]
        g2 = [g2[1] ^ g2[2] ^ g2[5] ^ g2[7] ^ g2[8] ^ g2[9]] + g2[:9]
    return np.array(chips, dtype=np.int64)


def code_samples(prn, n, period=1023):
    index = (np.arange(n, dtype=np.int64) * period) >> int(math.log2(n))
    return ca_code(prn)[index % period]


def trig_table():
    k = np.arange(256)
    def rnd(v):
        return np.sign(v) * np.floor(np.abs(v) + 0.5)
    return (rnd(127 * np.cos(2 * np.pi * k / 256)).astype(np.int64),
            rnd(127 * np.sin(2 * np.pi * k / 256)).astype(np.int64))


def wrap32(v):
    return int(v) & 0xFFFFFFFF


def increments(bins, spacing, rate):
    r = RATE_SCALE[rate]
    d0 = wrap32(((1 - bins) * spacing * r + (1 << 23)) >> 24)
    step = wrap32((2 * spacing * r + (1 << 23)) >> 24)
    return d0, step


def wipe(levels, increment):
    cos_t, sin_t = trig_table()
    n = levels.shape[0]
    phase = (np.arange(n, dtype=np.int64) * increment) & 0xFFFFFFFF
    t = phase >> 24
    i = levels.real.astype(np.int64)
    q = levels.imag.astype(np.int64)
    return (i * cos_t[t] + q * sin_t[t]) + 1j * (q * cos_t[t] - i * sin_t[t])


def generate(args):
    rng = np.random.default_rng(args.seed)
    rate = getattr(args, "rate", 0)
    fs = FS[rate]
    n = 4096 if rate == 0 else 16384
    total = 65536
    k = np.arange(total)
    sigma = 1.0
    x = sigma * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
    for sat in args.signals:
        if "cw" in sat:
            # a CW tone of the given amplitude in noise standard deviations
            x += sat["amplitude"] * np.exp(2j * np.pi * sat["cw"] * k / fs)
            continue
        prn, phase, doppler, cn0 = sat["prn"], sat["phase"], sat["doppler"], sat["cn0"]
        amp = math.sqrt(2 * sigma ** 2 * 10 ** (cn0 / 10) / fs)
        chips = code_samples(prn, n)
        code = 1 - 2 * chips[(k - phase) % n]
        if sat.get("flip_at") is not None:
            code = code * np.where(k >= sat["flip_at"], -1, 1)
        x += amp * code * np.exp(2j * np.pi * doppler * k / fs + 1j * sat.get("theta", 0.3))
    step = sigma / 2.0
    ci = np.clip(np.floor(x.real / step), -8, 7).astype(np.int64)
    cq = np.clip(np.floor(x.imag / step), -8, 7).astype(np.int64)
    byte = (ci & 0xF) | ((cq & 0xF) << 4)
    with open(args.out, "w") as handle:
        for word in range(total // 16):
            value = 0
            for s in range(16):
                value |= int(byte[word * 16 + s]) << (8 * s)
            handle.write("%032x\n" % value)
    if getattr(args, "levels", True):
        np.save(args.out + ".npy", (2 * ci + 1) + 1j * (2 * cq + 1))


def write_snapshot(path, ci, cq, levels=True):
    byte = (ci & 0xF) | ((cq & 0xF) << 4)
    with open(path, "w") as handle:
        for word in range(byte.shape[0] // 16):
            value = 0
            for s in range(16):
                value |= int(byte[word * 16 + s]) << (8 * s)
            handle.write("%032x\n" % value)
    if levels:
        np.save(path + ".npy", (2 * ci + 1) + 1j * (2 * cq + 1))


def generate_levels(seed, out, prn, noise, amplitude, ms=16):
    """A 4,096 Msps snapshot of one C/A code at a random code phase and Doppler, with noise and
    signal given in level units (the sample levels 2c+1 are odd integers from -15 to 15).
    Returns the code phase in samples and the Doppler in Hz."""
    rng = np.random.default_rng(seed)
    n = 4096
    total = ms * n
    k = np.arange(total)
    phase = int(rng.integers(0, n))
    doppler = float(rng.uniform(-200.0, 200.0))
    theta = float(rng.uniform(0.0, 2 * np.pi))
    chips = code_samples(prn, n)
    code = 1 - 2 * chips[(k - phase) % n]
    x = noise * (rng.standard_normal(total) + 1j * rng.standard_normal(total))
    x += amplitude * code * np.exp(2j * np.pi * doppler * k / FS[0] + 1j * theta)
    ci = np.clip(np.floor(x.real / 2), -8, 7).astype(np.int64)
    cq = np.clip(np.floor(x.imag / 2), -8, 7).astype(np.int64)
    write_snapshot(out, ci, cq)
    return phase, doppler


# a bin whose sum exceeds the smallest by more than this power of two times its largest cell is
# taken as raised by interference
EXCESS_SHIFT = 7


def search(levels, prn, bins, spacing, ms_count, rate=0, period=1023):
    n = 4096 if rate == 0 else 16384
    d0, step = increments(bins, spacing, rate)
    code = 1.0 - 2.0 * code_samples(prn, n, period)
    code_f = np.conj(np.fft.fft(code))
    surface = np.zeros((bins, n))
    for b in range(bins):
        inc = wrap32(d0 + b * step)
        for m in range(ms_count):
            x = wipe(levels[m * n:(m + 1) * n], inc)
            corr = np.fft.ifft(np.fft.fft(x) * code_f) * n
            surface[b] += np.abs(corr) ** 2
    profile = surface.max(axis=0)
    bin_sums = surface.sum(axis=1)
    # each bin's largest cell over its own bin sum; ties go to the lower bin. A bin whose sum
    # stands more than 2^EXCESS_SHIFT times its largest cell above the smallest bin sum so far
    # is left out, and the chosen bin is refused against the smallest of all.
    best = surface.argmax(axis=1)
    best_value = surface[np.arange(bins), best]
    running = np.minimum.accumulate(bin_sums)
    excluded = bin_sums > running + best_value * 2.0 ** EXCESS_SHIFT
    ratios = best_value / np.where(bin_sums > 0, bin_sums, 1)
    ratios = np.where((bin_sums > 0) & ~excluded, ratios, -1)
    peak_bin = int(np.argmax(ratios))
    peak_phase = int(best[peak_bin])
    peak = surface[peak_bin, peak_phase]
    refused = bool(bin_sums[peak_bin] > bin_sums.min() + peak * 2.0 ** EXCESS_SHIFT)
    others = np.delete(ratios, peak_bin)
    excl = -(-n // period)
    dist = np.abs(np.arange(n) - peak_phase)
    dist = np.minimum(dist, n - dist)
    outside = dist >= excl
    second_phase = int(np.argmax(np.where(outside, profile, -1)))
    return {
        "peak_phase": peak_phase,
        "peak_bin": peak_bin,
        "second_phase": second_phase,
        "second_over_peak": float(profile[second_phase] / peak),
        "floor_over_peak": float(bin_sums[peak_bin] / n / peak),
        # the CFAR ratio against the peak's own bin
        "cfar_ratio": float(peak * n / bin_sums[peak_bin]),
        "bin_ratio": float(bin_sums[peak_bin] / bin_sums.min()),
        "bin_over_peak": float(bin_sums[peak_bin] / peak),
        # the next bin's ratio over the peak's, how close the choice of the bin was
        "runner_up": float(others.max() / ratios[peak_bin]) if bins > 1 else 0.0,
        "surface_ratio": float(peak / surface.mean()),
        "excluded": int(excluded.sum()),
        "refused": refused,
        # the peak bin's excess over the smallest bin sum in units of the peak
        "excess_over_peak": float((bin_sums[peak_bin] - bin_sums.min()) / peak),
    }


def dwell(levels, prn, increment, peak_phase, ms_first, rate=0, period=1023):
    n = 4096 if rate == 0 else 16384
    code = 1 - 2 * code_samples(prn, n, period)
    powers = {}
    energy = 0
    ms_energy = []
    for lag in (peak_phase, peak_phase - 1, peak_phase + 1):
        total = 0
        for m in (ms_first, ms_first + 1):
            x = wipe(levels[m * n:(m + 1) * n], increment)
            c = np.sum(x * code[(np.arange(n) - lag) % n])
            q = lambda v: int(np.clip(math.floor((v + 512) / 1024), -32768, 32767))
            total += q(c.real) ** 2 + q(c.imag) ** 2
        powers[lag % n] = total
    for m in (ms_first, ms_first + 1):
        x = wipe(levels[m * n:(m + 1) * n], increment)
        ms_energy.append(int(np.sum(x.real.astype(np.int64) ** 2 + x.imag.astype(np.int64) ** 2)))
    energy = (ms_energy[0] >> 20) + (ms_energy[1] >> 20)
    best = max(powers.items(), key=lambda item: item[1])
    order = [peak_phase % n, (peak_phase - 1) % n, (peak_phase + 1) % n]
    best_lag = [lag for lag in order if powers[lag] == best[1]][0]
    return {"power": powers[best_lag], "lag": best_lag, "energy": energy}


# target 1: C/A at 40 dB-Hz, 3,200 Hz, code phase 1,000 samples
TARGET1_SIGNAL = {"prn": 1, "phase": 1000, "doppler": 3200.0, "cn0": 40.0}


def trials(args):
    with open(args.dir + "/trials.txt", "w") as listing:
        if args.cn0:
            # signal trials only, one per level
            for i, cn0 in enumerate(float(v) for v in args.cn0.split(",")):
                seed = args.first + i
                path = "%s/signal_%03d.hex" % (args.dir, i)
                signals = [dict(TARGET1_SIGNAL, cn0=cn0, theta=float(seed % 628) / 100.0)]
                generate(argparse.Namespace(seed=seed, out=path, levels=False, signals=signals))
                listing.write("%s signal %d\n" % (path, i))
            return
        for i in range(args.count):
            for kind in ("signal", "noise"):
                seed = args.first + 2 * i + (0 if kind == "signal" else 1)
                path = "%s/%s_%03d.hex" % (args.dir, kind, i)
                signals = [dict(TARGET1_SIGNAL, theta=float(seed % 628) / 100.0)]
                generate(argparse.Namespace(seed=seed, out=path, levels=False,
                                            signals=signals if kind == "signal" else []))
                listing.write("%s %s %d\n" % (path, kind, i))


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("generate")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--out", required=True)
    gen.add_argument("--signals", type=json.loads, default=[])
    gen.add_argument("--rate", type=int, default=0)
    per = sub.add_parser("period")
    per.add_argument("--seeds", required=True, help="comma-separated snapshot seeds")
    per.add_argument("--prn", type=int, required=True)
    per.add_argument("--noise", type=float, required=True, help="noise per part, level units")
    per.add_argument("--amplitude", type=float, required=True, help="signal, level units")
    per.add_argument("--dir", required=True)
    tri = sub.add_parser("trials")
    tri.add_argument("--count", type=int, default=20)
    tri.add_argument("--first", type=int, default=100)
    tri.add_argument("--dir", required=True)
    tri.add_argument("--cn0", help="comma-separated C/N0 levels of signal-only trials")
    args = parser.parse_args()
    if args.command == "generate":
        generate(args)
    elif args.command == "period":
        with open(args.dir + "/period.txt", "w") as listing:
            for seed in (int(v) for v in args.seeds.split(",")):
                path = "%s/period_%d.hex" % (args.dir, seed)
                phase, doppler = generate_levels(seed, path, args.prn, args.noise, args.amplitude)
                listing.write("%s %d %d %.6f\n" % (path, seed, phase, doppler))
    else:
        trials(args)


if __name__ == "__main__":
    main()
