#!/usr/bin/env python3
"""Checks the directed testbench's search and handoff records against the model."""

import argparse
import sys

import numpy as np

import acq_model as model
import chirp_model

N = 4096
LOG2N = 12
BINS = 5
SPACING = 500
MS = 2
CFAR = 0x40
DWELL = 0x30
LEAD = 3
PERIOD = 1023
CODE_RATE = 107374182
CODE_AID = 4467
CARR_SCALE = 6878665

# label: code descriptor (the satellite is descriptor plus one), dwell enabled, CFAR factor,
# DWELL_FACTOR and the window the model must place the peak in (None when not asked for)
SEARCHES = {
    "queue": (0, True, CFAR, DWELL, None),
    "search_edge": (0, True, CFAR, DWELL, None),
    "search_wrap": (1, True, CFAR, DWELL, None),
    "search_flip": (2, False, CFAR, DWELL, None),
    "search_16k": (3, True, CFAR, DWELL, None),
    "handoff_accept": (0, True, CFAR, DWELL, None),
    "handoff_timeline": (0, True, CFAR, DWELL, None),
    "handoff_busy": (0, True, CFAR, DWELL, None),
    "handoff_generation": (0, True, CFAR, DWELL, None),
    "reacq_generation": (0, True, CFAR, DWELL, None),
    "reacq_generation_match": (0, True, CFAR, DWELL, None),
    "second_chance_reject": (3, True, 0x80, DWELL, "second"),
    "second_chance_confirm": (3, True, 0x80, 0x1C, "second"),
    "second_chance_below": (3, True, 0xA0, DWELL, "below"),
    "second_chance_off": (3, False, 0x80, DWELL, "second"),
    "search_wide": (0, True, CFAR, DWELL, None),
    "tone_raised": (0, True, CFAR, DWELL, "raised"),
    "tone_kept": (1, True, CFAR, DWELL, None),
    "tone_satellite": (0, True, CFAR, DWELL, "found"),
    "search_single": (0, True, CFAR, DWELL, None),
}

# searches of the tone snapshots
TONE_SEARCHES = ("tone_raised", "tone_kept")
LINE_SEARCHES = ("tone_satellite",)
# a next bin this close to the peak's bin, relative to their own floors, is reported
RUNNER_UP_LIMIT = 0.98
# satellite 1 of the line snapshot
LINE_PHASE = 1500
LINE_BIN = 0

# bin counts other than BINS
BIN_COUNTS = {"search_wide": 16, "search_single": 16}

# search milliseconds other than MS
SEARCH_MS = {"search_single": 1}

# chirp runs: code descriptor, snapshot rate and the true Doppler in Hz
CHIRPS = {
    "chirp_dwell": (0, 0, 730.0),
    "chirp_nodwell": (0, 0, 730.0),
    "chirp_flip": (1, 0, -310.0),
    "chirp_handoff": (0, 0, 730.0),
    "chirp_16k": (3, 1, 500.0),
    "chirp_long": (0, 0, 730.0),
    "chirp_flip_all": (1, 0, -310.0),
}

# search milliseconds other than MS
CHIRP_MS = {"chirp_long": 8, "chirp_flip_all": 16}

# chirp runs for a code the snapshot does not hold
CHIRP_ABSENT = ("chirp_absent",)

# the flip of the chirp snapshot's second signal falls in millisecond 9, boundary 3 or 4 of
# the window; chirp_flip_all searches all sixteen milliseconds, both beside the boundary
CHIRP_FLIPPED = ("chirp_flip", "chirp_flip_all")
CHIRP_SQNR_DB = 60.0
CHIRP_ERROR_HZ = 10.0

# descriptor period runs: descriptor 5 holds satellite 6's C/A code, one bin at the centre, one
# search millisecond, CFAR 6.0, CODE_PERIOD(b) at 10,230. The dwell run has the dwell, the chirp
# run the dwell and the chirp stage, the nodwell run the chirp stage alone, and the band 1 run
# (large build) the dwell with CODE_PERIOD(1) at its reset value.
PERIOD_PRN = 6
PERIOD_KINDS = ("period_dwell", "period_chirp", "period_nodwell", "period_band1")
PERIOD_CFAR = 0x60
PERIOD_EXCLUSION = 5

# labels whose dwell power must fall between the dwell factor and twice the factor, so that
# only the doubled factor of the second chance refuses them
BETWEEN_FACTORS = ("second_chance_reject",)


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, what):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            print("FAIL", what)


def check_dwell_words(tally, label, words, dwell):
    """Dwell power, energy and lag of result words 12 to 14 against the model's dwell."""
    tally.check(words[12] == dwell["power"],
                "%s: dwell power %d, model %d" % (label, words[12], dwell["power"]))
    tally.check(words[13] == dwell["energy"],
                "%s: dwell energy %d, model %d" % (label, words[13], dwell["energy"]))
    tally.check(words[14] & 0xFFFF == dwell["lag"],
                "%s: dwell lag %d, model %d" % (label, words[14] & 0xFFFF, dwell["lag"]))


def signed32(value):
    return value - (1 << 32) if value & (1 << 31) else value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--snap", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--snap16")
    parser.add_argument("--snapchirp")
    parser.add_argument("--snaptone")
    parser.add_argument("--snapline")
    parser.add_argument("--large", type=int, default=1)
    parser.add_argument("--name", default="acq_directed_model")
    parser.add_argument("--period", help="list of the descriptor period snapshots")
    args = parser.parse_args()
    snapshots = {0: np.load(args.snap)}
    if args.snap16:
        snapshots[1] = np.load(args.snap16)
    chirp_levels = np.load(args.snapchirp) if args.snapchirp else None
    tone_levels = np.load(args.snaptone) if args.snaptone else None
    line_levels = np.load(args.snapline) if args.snapline else None
    tally = Tally()
    records = []
    handoffs = {}
    chirp_y = {}
    chirp_z = {}
    chirp_exp = {}
    with open(args.results) as handle:
        for line in handle:
            parts = line.split()
            if parts[0] == "chirp_y":
                chirp_y.setdefault(parts[1], []).append([int(v) for v in parts[2:5]])
            elif parts[0] == "chirp_z":
                chirp_z.setdefault(parts[1], []).append([int(v) for v in parts[2:5]])
            elif parts[0] == "chirp_exp":
                chirp_exp.setdefault(parts[1], []).append(int(parts[2]))
            elif parts[0] == "result":
                records.append([parts[1], [int(w, 16) for w in parts[2:18]], None])
            elif parts[0] == "bins" and records:
                records[-1][2] = int(parts[2], 16)
            elif parts[0] == "handoff":
                handoffs[parts[1]] = parts[2:]
    cache = {}
    searched = 0
    tones = 0
    lines = 0
    for label, words, bin_sum in records:
        if label not in SEARCHES or (words[0] >> 16) & 7 != 0:
            continue
        code, dwell_enabled, cfar, dwell_factor, window = SEARCHES[label]
        rate = (words[1] >> 8) & 1
        n = 4096 << (2 * rate)
        bins = 3 if rate else BIN_COUNTS.get(label, BINS)
        source = "tone" if label in TONE_SEARCHES else "line" if label in LINE_SEARCHES else rate
        levels = {"tone": tone_levels, "line": line_levels}.get(source, snapshots.get(rate))
        if levels is None:
            continue
        tone = source in ("tone", "line")
        tones += source == "tone"
        lines += source == "line"
        ms = SEARCH_MS.get(label, MS)
        if (code, source, bins, ms) not in cache:
            cache[(code, source, bins, ms)] = model.search(levels, code + 1, bins, SPACING, ms,
                                                           rate=rate)
        expect = cache[(code, source, bins, ms)]
        searched += 1
        peak_phase = words[2] & 0xFFFF
        second_phase = words[2] >> 16
        peak_bin = words[1] >> 24
        tally.check(peak_phase == expect["peak_phase"],
                    "%s: peak phase %d, model %d" % (label, peak_phase, expect["peak_phase"]))
        tally.check(peak_bin == expect["peak_bin"],
                    "%s: peak bin %d, model %d" % (label, peak_bin, expect["peak_bin"]))
        if expect["second_over_peak"] < 0.8:
            tally.check(second_phase == expect["second_phase"],
                        "%s: second phase %d, model %d" % (label, second_phase,
                                                             expect["second_phase"]))
        doppler = (2 * peak_bin - bins + 1) * SPACING * 128
        tally.check(signed32(words[3]) == doppler, "%s: coarse Doppler word" % label)
        peak, second, floor = words[5], words[6], words[7]
        tally.check(abs(second / peak / expect["second_over_peak"] - 1) < 0.02,
                    "%s: second/peak %.5f, model %.5f" % (label, second / peak,
                                                         expect["second_over_peak"]))
        tally.check(abs(floor / peak / expect["floor_over_peak"] - 1) < 0.01,
                    "%s: floor/peak %.5f, model %.5f" % (label, floor / peak,
                                                        expect["floor_over_peak"]))
        tally.check(bin_sum is not None and abs(bin_sum / peak / expect["bin_over_peak"] - 1) < 0.01,
                    "%s: peak bin sum/peak %s, model %.2f" % (
                        label, "missing" if bin_sum is None else "%.2f" % (bin_sum / peak),
                        expect["bin_over_peak"]))
        tally.check(bin_sum is not None and words[7] == bin_sum >> (LOG2N + 2 * rate),
                    "%s: noise floor word %d against the peak's bin sum" % (label, words[7]))
        if expect["runner_up"] >= RUNNER_UP_LIMIT:
            print("%s: the model's next bin stands at %.3f of the peak's bin" % (
                label, expect["runner_up"]))
        refused = expect["refused"]
        above = expect["cfar_ratio"] >= cfar / 16
        cfar_model = above and not refused
        second_chance = not refused and not above and expect["cfar_ratio"] >= 0.75 * cfar / 16
        tally.check(abs(expect["excess_over_peak"] / 2 ** model.EXCESS_SHIFT - 1) > 0.03,
                    "%s: model bin excess %.1f times the peak too close to the refusal's %d" % (
                        label, expect["excess_over_peak"], 2 ** model.EXCESS_SHIFT))
        if window == "raised":
            tally.check(expect["bin_ratio"] > 1.25,
                        "%s: model bin ratio %.3f, wanted the peak in a bin raised by more than a "
                        "quarter" % (label, expect["bin_ratio"]))
        elif window == "found":
            tally.check(expect["peak_phase"] == LINE_PHASE and expect["peak_bin"] == LINE_BIN and
                        cfar_model and expect["excluded"] > 0,
                        "%s: model peak %d in bin %d, ratio %.2f, %d bins left out, wanted the "
                        "satellite with a raised bin left out" % (
                            label, expect["peak_phase"], expect["peak_bin"],
                            expect["cfar_ratio"], expect["excluded"]))
        elif window is not None:
            inside = "second" if second_chance else ("below" if not cfar_model else "above")
            tally.check(inside == window, "%s: model peak ratio %.3f is %s the second-chance "
                        "window, wanted %s" % (label, expect["cfar_ratio"], inside, window))
        tally.check(((words[14] >> 16) & 1) == int(cfar_model), "%s: CFAR decision" % label)
        tally.check((words[0] >> 21) & 7 == ((words[0] >> 23) & 1) << 2 and words[4] == 0,
                    "%s: no chirp stage without its enable bit" % label)
        exponent = 2 * (9 + 2 + 3) + 62 if rate else 2 * (7 + (2 if tone else 0) + 1) + 62
        tally.check(words[8] & 0xFF == exponent, "%s: exponent" % label)
        tally.check(((words[0] >> 23) & 1) == int(rate == 1 and dwell_enabled),
                    "%s: reused search data bit" % label)
        tally.check(((words[14] >> 17) & 1) == int(dwell_enabled and (cfar_model or second_chance)),
                    "%s: dwell ran" % label)
        if dwell_enabled and (cfar_model or second_chance):
            d0, step = model.increments(bins, SPACING, rate)
            increment = model.wrap32(d0 + peak_bin * step)
            dwell = model.dwell(levels, code + 1, increment, peak_phase, 0 if rate else 4,
                                rate=rate)
            check_dwell_words(tally, label, words, dwell)
            factor = 2 * dwell_factor if second_chance else dwell_factor
            confirm = 16 * dwell["power"] >= factor * dwell["energy"]
            tally.check(((words[0] >> 20) & 1) == int(confirm), "%s: dwell decision" % label)
            if label in BETWEEN_FACTORS:
                tally.check(dwell_factor * dwell["energy"] <= 16 * dwell["power"] < factor *
                            dwell["energy"], "%s: dwell power not between the factors" % label)
        if dwell_enabled and (cfar_model or second_chance):
            detected = confirm
        else:
            detected = cfar_model and not dwell_enabled
        tally.check(((words[0] >> 19) & 1) == int(detected), "%s: detected bit" % label)
        if label in handoffs:
            fields = handoffs[label]
            block = int(fields[4], 16)
            code_phase = int(fields[5], 16)
            code_rate = int(fields[6], 16)
            carr_phase = int(fields[7], 16)
            carr_rate = int(fields[8], 16)
            count = int(fields[10], 16)
            origin = (words[10] << 16) | ((words[11] & 0xFFFF) << 48) | (words[11] >> 16)
            tally.check(block in ((count >> 11) + LEAD, (count >> 11) + LEAD - 1),
                        "%s: start block %d near %d" % (label, block, (count >> 11) + LEAD))
            tally.check(words[15] == block & 0xFFFFFFFF, "%s: result start block" % label)
            want_carr_rate = (doppler * CARR_SCALE + (1 << 23)) >> 24
            want_code_rate = (CODE_RATE + ((doppler * CODE_AID + (1 << 23)) >> 24)) & 0xFFFFFFFF
            delta = (block << 27) - origin
            phi0 = (((N - peak_phase) % N) * PERIOD) << (32 - LOG2N)
            phi = phi0 + ((want_code_rate * delta + (1 << 15)) >> 16)
            want_phase = (((phi >> 32) % PERIOD) << 32) | (phi & 0xFFFFFFFF)
            want_carr_phase = ((want_carr_rate * delta + (1 << 15)) >> 16) & 0xFFFFFFFF
            tally.check(carr_rate == want_carr_rate & 0xFFFFFFFF,
                        "%s: carrier rate %08x, model %08x" % (label, carr_rate,
                                                              want_carr_rate & 0xFFFFFFFF))
            tally.check(code_rate == want_code_rate,
                        "%s: code rate %08x, model %08x" % (label, code_rate, want_code_rate))
            tally.check(code_phase == want_phase,
                        "%s: code phase %012x, model %012x" % (label, code_phase, want_phase))
            tally.check(carr_phase == want_carr_phase,
                        "%s: carrier phase %08x, model %08x" % (label, carr_phase,
                                                               want_carr_phase))
    chirped = check_chirps(tally, records, handoffs, chirp_y, chirp_z, chirp_exp, snapshots,
                           chirp_levels)
    if chirp_levels is not None:
        tally.check(chirped >= 6 + (1 if args.snap16 and args.large else 0),
                    "chirp records found (%d)" % chirped)
    if args.period:
        check_periods(tally, records, chirp_y, args.period, args.large)
    tally.check(searched >= 7 + (1 if args.snap16 and args.large else 0),
                "searched records found (%d)" % searched)
    if tone_levels is not None:
        tally.check(tones == len(TONE_SEARCHES), "tone searches found (%d)" % tones)
    if line_levels is not None:
        tally.check(lines == len(LINE_SEARCHES), "line searches found (%d)" % lines)
    tally.check("handoff_accept" in handoffs, "accepted handoff logged")
    tally.check("handoff_timeline" not in handoffs, "no command after a timeline change")
    tally.check("reacq_generation" in handoffs and "reacq_generation_match" in handoffs,
                "reacquisition handoffs logged")
    print("%s: %d passed, %d failed" % (args.name, tally.passed, tally.failed))
    return 1 if tally.failed else 0


def check_chirps(tally, records, handoffs, chirp_y, chirp_z, chirp_exp, snapshots, chirp_levels):
    """Chirp records against the bit-exact model, and the chirp outputs against SciPy's czt."""
    chirped = 0
    for label, words, _ in records:
        if label in CHIRP_ABSENT:
            detected = (words[0] >> 19) & 1
            tally.check(((words[0] >> 21) & 1) == detected and (detected or words[4] == 0),
                        "%s: fine Doppler only with a detection" % label)
            continue
        if label not in CHIRPS:
            continue
        code, rate, truth = CHIRPS[label]
        tally.check((words[0] >> 16) & 7 == 0, "%s: completed" % label)
        levels = snapshots[rate] if rate else chirp_levels
        if levels is None or (words[0] >> 16) & 7 != 0:
            continue
        chirped += 1
        n = 4096 << (2 * rate)
        bins = 3 if rate else BINS
        peak_phase = words[2] & 0xFFFF
        peak_bin = words[1] >> 24
        dwell_ran = (words[14] >> 17) & 1
        delay = words[14] & 0xFFFF if dwell_ran else peak_phase
        d0, step = model.increments(bins, SPACING, rate)
        increment = model.wrap32(d0 + peak_bin * step)
        chips = model.code_samples(code + 1, n)
        word4, boundary, result = chirp_model.fine_doppler(levels, rate, increment, delay, chips,
                                                           words[3])
        re, im, k, _ = chirp_model.window(levels, rate, increment, delay)
        sign = 1 - 2 * chips[(k - delay) % n]
        y_re, y_im = chirp_model.decimate((re * sign) + 1j * (im * sign), rate)
        got_y = np.array(sorted(chirp_y.get(label, [])), dtype=np.int64).reshape(-1, 3)
        tally.check(len(got_y) == len(y_re) and np.array_equal(got_y[:, 1], y_re) and
                    np.array_equal(got_y[:, 2], y_im),
                    "%s: decimated samples (%d) against the model" % (label, len(got_y)))
        got_z = np.array(sorted(chirp_z.get(label, [])), dtype=np.int64).reshape(-1, 3)
        tally.check(len(got_z) == chirp_model.OUTPUTS and
                    np.array_equal(got_z[:, 1], result["re"]) and
                    np.array_equal(got_z[:, 2], result["im"]),
                    "%s: chirp outputs (%d) against the model" % (label, len(got_z)))
        exps = chirp_exp.get(label, [])
        tally.check(tuple(exps) == result["exps"],
                    "%s: block exponents %s, model %s" % (label, exps, result["exps"]))
        tally.check(((words[0] >> 22) & 1) == int(boundary != 0),
                    "%s: flip flag %d, model boundary %d" % (label, (words[0] >> 22) & 1,
                                                             boundary))
        tally.check((boundary != 0) == (label in CHIRP_FLIPPED),
                    "%s: model flip boundary %d" % (label, boundary))
        tally.check(words[4] == word4, "%s: fine Doppler %08x, model %08x" % (label, words[4],
                                                                            word4))
        error = signed32(words[4]) / 256.0 - truth
        tally.check(abs(error) <= CHIRP_ERROR_HZ,
                    "%s: fine Doppler %.2f Hz off the truth" % (label, error))
        ms = CHIRP_MS.get(label, MS)
        reused = (rate == 1) or (dwell_ran and ms > 4) or (ms > 6)
        tally.check(((words[0] >> 23) & 1) == int(reused), "%s: reused search data bit" % label)
        if len(got_z) == chirp_model.OUTPUTS and len(exps) == 3 and len(got_y) == len(y_re):
            measured = dict(result, re=got_z[:, 1], im=got_z[:, 2], exp=sum(exps))
            f_re, f_im = result["corrected"]
            sqnr = chirp_model.sqnr_db(measured, f_re, f_im)
            print("%s: chirp path SQNR %.1f dB against czt, fine Doppler error %.2f Hz"
                  % (label, sqnr, error))
            tally.check(sqnr >= CHIRP_SQNR_DB, "%s: chirp path SQNR %.1f dB" % (label, sqnr))
        if label in handoffs:
            fine = signed32(words[4])
            carr_rate = int(handoffs[label][8], 16)
            want = ((fine * CARR_SCALE + (1 << 23)) >> 24) & 0xFFFFFFFF
            tally.check(carr_rate == want, "%s: handoff carrier rate %08x from the fine Doppler, "
                        "model %08x" % (label, carr_rate, want))
    return chirped


def check_periods(tally, records, chirp_y, listing, large):
    """Descriptor period runs against the model, which takes the dwell's and the chirp
    window's code samples and the second peak's exclusion from the descriptor's period."""
    snapshots = {}
    with open(listing) as handle:
        for line in handle:
            path, seed, phase, doppler = line.split()
            snapshots[int(seed)] = (path, int(phase), float(doppler))
    seen = 0
    for label, words, _ in records:
        kind, _, seed = label.rpartition("_")
        if kind not in PERIOD_KINDS or not seed.isdigit() or int(seed) not in snapshots:
            continue
        seen += 1
        path, truth, doppler = snapshots[int(seed)]
        levels = np.load(path + ".npy")
        tally.check((words[0] >> 16) & 7 == 0, "%s: completed" % label)
        expect = model.search(levels, PERIOD_PRN, 1, SPACING, 1, period=PERIOD)
        peak_phase = words[2] & 0xFFFF
        second_phase = words[2] >> 16
        tally.check(peak_phase == expect["peak_phase"] == truth,
                    "%s: code phase %d, model %d, snapshot %d" % (label, peak_phase,
                                                                  expect["peak_phase"], truth))
        cfar = expect["cfar_ratio"] >= PERIOD_CFAR / 16 and not expect["refused"]
        tally.check(cfar, "%s: model peak passes CFAR %.1f (ratio %.1f)" % (
            label, PERIOD_CFAR / 16, expect["cfar_ratio"]))
        tally.check(((words[14] >> 16) & 1) == int(cfar), "%s: CFAR decision" % label)
        increment = model.wrap32(model.increments(1, SPACING, 0)[0])
        dwell_enabled = kind != "period_nodwell"
        tally.check(((words[14] >> 17) & 1) == int(dwell_enabled), "%s: dwell ran" % label)
        confirm = True
        if dwell_enabled:
            confirm = check_period_dwell(tally, label, words, levels, increment, peak_phase)
        tally.check(((words[0] >> 19) & 1) == int(cfar and confirm), "%s: detected bit %d" % (
            label, (words[0] >> 19) & 1))
        distance = abs(second_phase - peak_phase)
        distance = min(distance, N - distance)
        tally.check(distance >= PERIOD_EXCLUSION,
                    "%s: second peak %d samples from the peak, E is %d" % (
                        label, distance, PERIOD_EXCLUSION))
        tally.check(second_phase == expect["second_phase"],
                    "%s: second phase %d, model %d" % (label, second_phase, expect["second_phase"]))
        tally.check(abs(words[6] / words[5] / expect["second_over_peak"] - 1) < 0.02 if words[5] else
                    False, "%s: second/peak %.5f, model %.5f" % (
                        label, words[6] / words[5] if words[5] else 0.0, expect["second_over_peak"]))
        if kind not in ("period_chirp", "period_nodwell"):
            tally.check((words[0] >> 21) & 1 == 0, "%s: no chirp stage" % label)
            continue
        tally.check((words[0] >> 21) & 1 == 1, "%s: fine Doppler valid" % label)
        delay = words[14] & 0xFFFF if dwell_enabled else peak_phase
        chips = model.code_samples(PERIOD_PRN, N, PERIOD)
        word4, boundary, _ = chirp_model.fine_doppler(levels, 0, increment, delay, chips, words[3])
        re, im, k, _ = chirp_model.window(levels, 0, increment, delay)
        sign = 1 - 2 * chips[(k - delay) % N]
        y_re, y_im = chirp_model.decimate((re * sign) + 1j * (im * sign), 0)
        got_y = np.array(sorted(chirp_y.get(label, [])), dtype=np.int64).reshape(-1, 3)
        tally.check(len(got_y) == len(y_re) and np.array_equal(got_y[:, 1], y_re) and
                    np.array_equal(got_y[:, 2], y_im),
                    "%s: decimated samples (%d) against the model" % (label, len(got_y)))
        tally.check(((words[0] >> 22) & 1) == int(boundary != 0), "%s: flip flag" % label)
        tally.check(words[4] == word4, "%s: fine Doppler %08x, model %08x" % (label, words[4], word4))
        error = signed32(words[4]) / 256.0 - doppler
        tally.check(abs(error) <= CHIRP_ERROR_HZ,
                    "%s: fine Doppler %.2f Hz off the snapshot's" % (label, error))
    want = len(snapshots) * (4 if large else 3)
    tally.check(seen == want, "descriptor period records found (%d of %d)" % (seen, want))


def check_period_dwell(tally, label, words, levels, increment, peak_phase):
    """Dwell words 12 to 14 and the decision of a descriptor period run against the model;
    returns the model's decision."""
    dwell = model.dwell(levels, PERIOD_PRN, increment, peak_phase, 4, period=PERIOD)
    check_dwell_words(tally, label, words, dwell)
    confirm = 16 * dwell["power"] >= DWELL * dwell["energy"]
    tally.check(confirm, "%s: model dwell confirms (16 Q / W = %.1f)" % (
        label, 16 * dwell["power"] / max(dwell["energy"], 1)))
    tally.check(((words[0] >> 20) & 1) == int(confirm), "%s: dwell decision" % label)
    return confirm


if __name__ == "__main__":
    sys.exit(main())
