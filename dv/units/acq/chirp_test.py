#!/usr/bin/env python3
"""Chirp stage unit test: writes the decimated input cases and checks the chirp testbench's
outputs against the bit-exact model and its chirp path against SciPy's czt."""

import argparse
import math
import sys

import numpy as np

import chirp_model as model

FULL = 243840
SQNR_DB = 60.0
CYCLE_LIMIT = 40000
COARSE = 3156 * 256
PER_MS = model.PER_MS
# noise of one part of a decimated sample, and the tone amplitudes at which a millisecond sum
# has the signal to noise ratio of a 45 and a 40 dB-Hz signal (31.6 and 10)
NOISE = 6000
NOISE_45 = NOISE * math.sqrt(31.6 / 32)
NOISE_40 = NOISE * math.sqrt(10 / 32)
# millisecond sums of bit length 23, so that the flip test shifts by 9 and a sum of -EXTREME
# becomes -2^14 and one of EXTREME 2^14 - 1; HALF becomes -2^13
EXTREME = (1 << 23) - 1
HALF = 1 << 22
X = EXTREME
EXTREME_SUMS = {
    "extreme_low_10ms": [(-HALF, -HALF)] * 3 + [(-X, -X)] * 2 + [(-HALF, -HALF)] * 5,
    "extreme_flip_10ms": [(X, X)] * 5 + [(-X, -X)] * 5,
    "extreme_mixed_10ms": [(-X, X), (-X, X), (X, -X), (X, -X), (-X, -X), (-X, -X), (X, X), (X, X),
                           (-X, X), (X, -X)],
    "extreme_low_4ms": [(-HALF, -HALF), (-X, -X), (-X, -X), (-HALF, -HALF)],
    "extreme_flip_4ms": [(X, X), (X, X), (-X, -X), (-X, -X)],
    "extreme_mixed_4ms": [(-X, X), (-X, X), (X, -X), (-X, -X)],
}
# boundary the flip test must give on the extreme sums, with the steps of a steady phase
# positive and the one across the sign change negative
EXTREME_BOUNDARY = {"extreme_low_10ms": 0, "extreme_flip_10ms": 5, "extreme_low_4ms": 0,
                    "extreme_flip_4ms": 2}


def tone(count, frequency, amplitude, rng):
    n = np.arange(count)
    phase = 2 * np.pi * frequency * n / 64000.0 + rng.uniform(0, 2 * np.pi)
    return amplitude * np.cos(phase), amplitude * np.sin(phase)


def cases(seed):
    """Name, rate and the block sums of each case."""
    rng = np.random.default_rng(seed)
    out = []
    for rate, count in ((0, 640), (1, 256)):
        scale = 4 if rate else 1
        ms = count // 64
        name = "%dms" % ms
        re = rng.integers(-FULL, FULL + 1, count)
        im = rng.integers(-FULL, FULL + 1, count)
        out.append(("random_full_" + name, rate, re * scale, im * scale))
        re = np.where(rng.integers(0, 2, count) == 1, FULL, -FULL)
        im = np.where(rng.integers(0, 2, count) == 1, FULL, -FULL)
        out.append(("corners_" + name, rate, re * scale, im * scale))
        re = np.clip(np.round(rng.standard_normal(count) * 6000), -FULL, FULL)
        im = np.clip(np.round(rng.standard_normal(count) * 6000), -FULL, FULL)
        out.append(("gauss_" + name, rate, re * scale, im * scale))
        t_re, t_im = tone(count, 237.3, FULL / math.sqrt(2), rng)
        out.append(("tone_" + name, rate, np.round(t_re) * scale, np.round(t_im) * scale))
        t_re, t_im = tone(count, -412.0, 6000, rng)
        n_re = rng.standard_normal(count) * 6000
        n_im = rng.standard_normal(count) * 6000
        out.append(("tone_noise_" + name, rate, np.round(t_re + n_re) * scale,
                    np.round(t_im + n_im) * scale))
        re = rng.integers(-3, 4, count)
        im = rng.integers(-3, 4, count)
        out.append(("small_" + name, rate, re * scale, im * scale))
    t_re, t_im = tone(640, 61.5, 20000, rng)
    flip = np.where(np.arange(640) >= 4 * 64 + 17, -1, 1)
    re = np.round(t_re * flip + rng.standard_normal(640) * 6000)
    im = np.round(t_im * flip + rng.standard_normal(640) * 6000)
    out.append(("flip_10ms", 0, re, im))
    # a flip on each millisecond boundary of both windows with the tone at the noise level of
    # a 45 dB-Hz signal, and windows without a flip at the level of a 40 dB-Hz signal
    for rate, count in ((0, 640), (1, 256)):
        ms = count // 64
        scale = 4 if rate else 1
        for boundary in range(1, ms):
            t_re, t_im = tone(count, 40.0 + 23.5 * boundary, NOISE_45, rng)
            flip = np.where(np.arange(count) >= 64 * boundary, -1, 1)
            re = np.round(t_re * flip + rng.standard_normal(count) * NOISE)
            im = np.round(t_im * flip + rng.standard_normal(count) * NOISE)
            out.append(("flipms%d_%dms" % (boundary, ms), rate, re * scale, im * scale))
        for k in range(3):
            t_re, t_im = tone(count, -150.0 + 140.0 * k, NOISE_40, rng)
            re = np.round(t_re + rng.standard_normal(count) * NOISE)
            im = np.round(t_im + rng.standard_normal(count) * NOISE)
            out.append(("noflip%d_%dms" % (k, ms), rate, re * scale, im * scale))
    # the sums of the 16,384 rate carry a remainder of 0 to 3 below four times the sample, so
    # that the rounding is seen; the sample stays within full scale
    result = []
    for name, rate, re, im in out:
        re = np.asarray(re, dtype=np.int64)
        im = np.asarray(im, dtype=np.int64)
        if rate:
            re = 4 * np.clip(re // 4, -(FULL - 1), FULL - 1) + rng.integers(0, 4, len(re))
            im = 4 * np.clip(im // 4, -(FULL - 1), FULL - 1) + rng.integers(0, 4, len(im))
        result.append((name, rate, re, im))
    # decimated samples of the extreme sums, each sum spread evenly over its millisecond; the
    # 16,384 rate adds a remainder of 0 or 1, which the rounding drops
    for name, sums in EXTREME_SUMS.items():
        rate = 1 if len(sums) == 4 else 0
        re = np.concatenate([spread(z_re) for z_re, _ in sums])
        im = np.concatenate([spread(z_im) for _, z_im in sums])
        if rate:
            re = 4 * re + rng.integers(0, 2, len(re))
            im = 4 * im + rng.integers(0, 2, len(im))
        result.append((name, rate, re, im))
    return result


def spread(total):
    base = total // PER_MS
    rest = total - base * PER_MS
    return base + (np.arange(PER_MS) < rest).astype(np.int64)


def decimated(rate, sums_re, sums_im):
    if rate:
        return (sums_re + 2) >> 2, (sums_im + 2) >> 2
    return sums_re, sums_im


def generate(args):
    with open(args.cases, "w") as handle:
        for name, rate, re, im in cases(args.seed):
            handle.write("%s %d %d %d\n" % (name, rate, len(re), COARSE))
            for a, b in zip(re, im):
                handle.write("%d %d\n" % (a, b))


def check(args):
    passed = 0
    failed = 0

    def expect(condition, what):
        nonlocal passed, failed
        if condition:
            passed += 1
        else:
            failed += 1
            print("FAIL", what)

    z = {}
    exps = {}
    results = {}
    words = {}
    with open(args.results) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == "z":
                z.setdefault(parts[1], []).append([int(v) for v in parts[2:5]])
            elif parts[0] == "exp":
                exps.setdefault(parts[1], []).append(int(parts[2]))
            elif parts[0] in ("w", "t"):
                words.setdefault((parts[0], parts[1]), []).append([int(v) for v in parts[2:5]])
            elif parts[0] == "result":
                results[parts[1]] = (int(parts[2], 16), int(parts[3]), int(parts[4]))
    lowest = {}
    for name, rate, sums_re, sums_im in cases(args.seed):
        if name not in results:
            expect(False, "%s: no result" % name)
            continue
        y_re, y_im = decimated(rate, sums_re, sums_im)
        boundary, _ = model.flip_test(y_re, y_im)
        result = model.chirp_path(y_re, y_im, boundary)
        power = model.powers(result["re"], result["im"])
        peak, delta = model.interpolate(power)
        word4 = (COARSE + model.DOPPLER_STEP * (peak - model.CENTRE) +
                 ((125 * delta + 16) >> 5)) & 0xFFFFFFFF
        got = np.array(sorted(z.get(name, [])), dtype=np.int64).reshape(-1, 3)
        exact = (len(got) == model.OUTPUTS and np.array_equal(got[:, 1], result["re"]) and
                 np.array_equal(got[:, 2], result["im"]))
        expect(exact, "%s: chirp outputs (%d) against the model" % (name, len(got)))
        expect(tuple(exps.get(name, [])) == result["exps"], "%s: block exponents %s, model %s"
               % (name, exps.get(name), result["exps"]))
        w_re, w_im = model.flip_steps(y_re, y_im)
        _, test, across, _, _ = model.flip_sums(y_re, y_im)
        boundaries = np.arange(1, len(w_re) + 1)
        want = np.stack([boundaries, w_re, w_im], axis=1).tolist()
        expect(words.get(("w", name)) == want, "%s: phase steps w_m %s, model %s"
               % (name, words.get(("w", name)), want))
        want = np.stack([boundaries, test, across], axis=1).tolist()
        expect(words.get(("t", name)) == want, "%s: steps t_m and q_m %s, model %s"
               % (name, words.get(("t", name)), want))
        fine, flip, cycles = results[name]
        expect(fine == word4, "%s: fine Doppler %08x, model %08x" % (name, fine, word4))
        expect(flip == int(boundary != 0), "%s: flip %d, model boundary %d"
               % (name, flip, boundary))
        expect(cycles < CYCLE_LIMIT, "%s: %d cycles" % (name, cycles))
        if name.startswith("flipms"):
            want = int(name[6:name.index("_")])
            expect(boundary == want, "%s: model flip boundary %d, wanted %d" % (name, boundary, want))
        if name.startswith("noflip") or name.startswith("gauss"):
            expect(boundary == 0, "%s: model flip boundary %d, wanted none" % (name, boundary))
        if name in EXTREME_BOUNDARY:
            expect(boundary == EXTREME_BOUNDARY[name], "%s: model flip boundary %d, wanted %d"
                   % (name, boundary, EXTREME_BOUNDARY[name]))
        if name == "flip_10ms":
            expect(boundary in (4, 5), "%s: model flip boundary %d" % (name, boundary))
            frequency = (word4 - COARSE) / 256.0
            expect(abs(frequency - 61.5) < 10, "%s: tone at %.2f Hz, 61.5 expected"
                   % (name, frequency))
        if len(got) == model.OUTPUTS and len(exps.get(name, [])) == 3:
            measured = dict(result, re=got[:, 1], im=got[:, 2], exp=sum(exps[name]))
            sign = np.where(np.arange(len(y_re)) >= boundary * model.PER_MS, -1, 1) \
                if boundary else 1
            sqnr = model.sqnr_db(measured, y_re * sign, y_im * sign)
            kind = name.rsplit("_", 1)[1]
            lowest[kind] = min(lowest.get(kind, math.inf), sqnr)
            print("%s: SQNR %.1f dB against czt, %d cycles, flip %d" % (name, sqnr, cycles, flip))
            expect(sqnr >= SQNR_DB, "%s: SQNR %.1f dB below %.0f" % (name, sqnr, SQNR_DB))
    for kind, value in sorted(lowest.items()):
        print("lowest SQNR over the %s cases: %.1f dB" % (kind, value))
    print("acq_chirp: %d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("generate")
    gen.add_argument("--seed", type=int, default=3)
    gen.add_argument("--cases", required=True)
    chk = sub.add_parser("check")
    chk.add_argument("--seed", type=int, default=3)
    chk.add_argument("--results", required=True)
    args = parser.parse_args()
    if args.command == "generate":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
