#!/usr/bin/env python3
"""Target 4 snapshots from the models: the satellite's loss under the tone and the search."""

import argparse
import json
import math
import os
import subprocess
import sys

import numpy as np

import acq_model as model

N = 4096
MS_TOTAL = 16
FS = 4.096e6
BAND_STEP = 10230.0 / 1024.0
BAND_PERIOD = 40920.0
DOPPLER = 3200.0
DELAY = 30459.7
TONE_HZ = 1300000
TONE_DB = 40
NOISE = 0.0707
BINS = 77
SPACING = 263
MS_SEARCH = 4
CFAR = 6.0
DWELL_FACTOR = 0x30
# a converter code spans two level units, so full scale is 16 level units
FULL_SCALE = 16.0
# lags at least this far from the satellite measure the floor
FLOOR_DISTANCE = 16


def analog(gen, directory, seed, tone):
    path = os.path.join(directory, "analog-%d-%s.bin" % (seed, "tone" if tone else "clear"))
    command = [sys.executable, gen, "analog", "--out", path, "--samples", "770000", "--seed",
               str(seed), "--noise", str(NOISE), "--sat",
               "prn=1,cn0=40,doppler=%g,delay=%g" % (DOPPLER, DELAY)]
    if tone:
        command += ["--cw", "freq=%d,db=%d" % (TONE_HZ, TONE_DB)]
    subprocess.run(command, check=True, stdout=subprocess.DEVNULL)
    with open(path + ".json") as handle:
        truth = json.load(handle)
    return path, truth


def snapshot(tool, analog_path, out, extra):
    text = subprocess.run([tool, "--analog", analog_path, "--out", out] + extra, check=True,
                          capture_output=True, text=True).stdout
    info = json.loads(text)
    data = np.fromfile(out, dtype=np.uint8).astype(np.int64)
    ci = np.where((data & 0xF) >= 8, (data & 0xF) - 16, data & 0xF)
    cq = np.where((data >> 4) >= 8, (data >> 4) - 16, data >> 4)
    return (2 * ci + 1) + 1j * (2 * cq + 1), info


def truth_phase(info):
    return ((DELAY - info["origin"] + 4 * BAND_PERIOD) % BAND_PERIOD) / BAND_STEP


def correlation_power(levels, phase):
    """Coherent signal power per 1 ms correlation and the floor beside it."""
    code = 1.0 - 2.0 * model.code_samples(1, N)
    code_f = np.conj(np.fft.fft(code))
    k = np.arange(N * MS_TOTAL)
    wiped = levels * np.exp(-2j * np.pi * DOPPLER * k / FS)
    corr = np.array([np.fft.ifft(np.fft.fft(wiped[m * N:(m + 1) * N]) * code_f) * N
                     for m in range(MS_TOTAL)])
    lags = np.arange(N)
    distance = np.abs(lags - phase)
    distance = np.minimum(distance, N - distance)
    away = distance >= FLOOR_DISTANCE
    floor = float(np.mean(np.abs(corr[:, away]) ** 2))
    best = 0.0
    for lag in (int(math.floor(phase)) % N, int(math.ceil(phase)) % N):
        coherent = abs(np.sum(corr[:, lag])) ** 2 / MS_TOTAL ** 2 - floor / MS_TOTAL
        best = max(best, coherent)
    # the same estimate at the lags away from the satellite, whose spread is its own noise
    spread = float(np.var(np.abs(np.sum(corr[:, away], axis=0)) ** 2 / MS_TOTAL ** 2))
    return best, floor, spread


def cmd_loss(args):
    settings = [("no tone, AGC at reset", False, [])]
    settings.append(("tone, AGC LEVEL %d SETPOINT %d" % (args.level, args.setpoint), True,
                     ["--level", str(args.level), "--setpoint", str(args.setpoint)]))
    peaks = [float(p) for p in args.peaks.split(",")]
    for peak in peaks:
        settings.append(("tone, peak %.3f of full scale" % peak, True, (peak, False)))
    # the other rule for saturated samples, erasure, on the peaks where the crests saturate
    for peak in peaks:
        if peak >= args.erase_from:
            settings.append(("tone, peak %.3f, erased" % peak, True, (peak, True)))
    signal = [0.0] * len(settings)
    floor = [0.0] * len(settings)
    spread = [0.0] * len(settings)
    saturated = [0] * len(settings)
    span = [0] * len(settings)
    engaged = [0] * len(settings)
    held = []
    for seed in range(args.first, args.first + args.count):
        paths = {}
        for tone in (False, True):
            paths[tone] = analog(args.gen, args.dir, seed, tone)
        for index, (_, tone, extra) in enumerate(settings):
            path, truth = paths[tone]
            if isinstance(extra, tuple):
                peak, erase = extra
                amplitude = truth["interference"][0]["amplitude_levels"]
                extra = ["--manual", "32", "--amplitude", "%.6f" % (peak * FULL_SCALE / amplitude)]
                extra += ["--erase-saturated"] if erase else []
            levels, info = snapshot(args.tool, path, os.path.join(args.dir, "loss.bin"), extra)
            power, noise, variance = correlation_power(levels, truth_phase(info))
            signal[index] += power
            floor[index] += noise
            spread[index] += variance
            saturated[index] += info["saturated"]
            span[index] += info["span"]
            engaged[index] += bool((info["notch0"] | info["notch1"]) & 1)
            if index == 1:
                amplitude = truth["interference"][0]["amplitude_levels"]
                gains = [info["gain_low"], info["gain_high"]]
                held.append([amplitude * 10 ** ((g - 32) / 40.0) / FULL_SCALE for g in gains])
        for tone in (False, True):
            os.remove(paths[tone][0])
            os.remove(paths[tone][0] + ".json")
    reference = signal[0] / floor[0]
    if reference <= 0:
        print("acq_tone loss: FAIL, no signal measured in the trials without the tone")
        return 1
    print("acq_tone loss: %d trials (seeds %d to %d), post-correlation SNR of 1 ms at the true "
          "code phase and Doppler" % (args.count, args.first, args.first + args.count - 1))
    print("  the loss is given where the SNR stands above twice the noise of its own estimate, "
          "and bounded below elsewhere; saturated samples and trials with a notch engaged at "
          "the end of the capture follow")
    rows = []
    for index, (name, _, _) in enumerate(settings):
        snr = signal[index] / floor[index]
        least = 2 * math.sqrt(spread[index]) / floor[index]
        share = 100.0 * saturated[index] / span[index]
        if snr <= least:
            print("  %-36s SNR below %7.2f dB, loss above %6.2f dB, %5.1f%% saturated, "
                  "%2d engaged" % (name, 10 * math.log10(least),
                                   10 * math.log10(reference / least), share, engaged[index]))
            continue
        loss = 10 * math.log10(reference / snr)
        rows.append((name, snr, loss))
        print("  %-36s SNR %7.2f dB, loss %6.2f dB, %5.1f%% saturated, %2d engaged"
              % (name, 10 * math.log10(snr), loss, share, engaged[index]))
    low = min(h[0] for h in held)
    high = max(h[1] for h in held)
    print("  the AGC held the tone's peak between %.2f and %.2f of full scale during the captures"
          % (low, high))
    swept = [row for row in rows if row[0].startswith("tone, peak") and
             not row[0].endswith("erased")]
    if swept:
        best = min(swept, key=lambda row: row[2])
        print("  least loss of the sweep: %s, %.2f dB" % (best[0], best[2]))
    return 0


def detect(levels, result):
    """The CFAR test and the dwell at the reset factor, or the second-chance dwell at twice it."""
    ratio = result["cfar_ratio"]
    if result["refused"] or ratio < 0.75 * CFAR:
        return False
    d0, step = model.increments(BINS, SPACING, 0)
    increment = model.wrap32(d0 + result["peak_bin"] * step)
    dwell = model.dwell(levels, 1, increment, result["peak_phase"], 4)
    scale = 16 if ratio >= CFAR else 8
    return scale * dwell["power"] >= DWELL_FACTOR * dwell["energy"]


def cmd_search(args):
    """The search model on target 4 snapshots and on the same trials without the tone."""
    wrong = right = raised = above = refused = 0
    clear_wrong = clear_right = 0
    wrong_ratio = 0.0
    clear_excess = 0.0
    for seed in range(args.first, args.first + args.count):
        outcome = {}
        for tone in (True, False):
            path, truth = analog(args.gen, args.dir, seed, tone)
            levels, info = snapshot(args.tool, path, os.path.join(args.dir, "search.bin"),
                                    ["--level", str(args.level), "--setpoint", str(args.setpoint)])
            os.remove(path)
            os.remove(path + ".json")
            result = model.search(levels, 1, BINS, SPACING, MS_SEARCH)
            result["detected"] = detect(levels, result)
            phase = truth_phase(info)
            distance = abs(result["peak_phase"] - phase)
            outcome[tone] = (result, phase, min(distance, N - distance))
        result, phase, distance = outcome[True]
        raised += result["bin_ratio"] > 1.25
        wrong += result["detected"] and distance > 1
        right += result["detected"] and distance <= 1
        above += result["cfar_ratio"] >= CFAR and not result["refused"] and distance > 1
        refused += result["refused"]
        if distance > 1:
            wrong_ratio = max(wrong_ratio, result["cfar_ratio"])
        clear, _, clear_distance = outcome[False]
        clear_wrong += clear["detected"] and clear_distance > 1
        clear_right += clear["detected"] and clear_distance <= 1
        if clear_distance <= 1:
            clear_excess = max(clear_excess, clear["excess_over_peak"])
        print("  seed %d: peak %d in bin %d (truth %.1f), peak over its bin's mean %.2f, bin sum "
              "over the smallest %.3f, %d bins left out%s; without the tone peak %d, %.2f and "
              "%.3f, %d bins left out, excess over the peak %.1f"
              % (seed, result["peak_phase"], result["peak_bin"], phase, result["cfar_ratio"],
                 result["bin_ratio"], result["excluded"],
                 ", refused" if result["refused"] else "", clear["peak_phase"],
                 clear["cfar_ratio"], clear["bin_ratio"], clear["excluded"],
                 clear["excess_over_peak"]))
    print("acq_tone search: %d trials, %d detections away from the satellite, %d peaks away from "
          "it passed the CFAR test at the full factor (largest ratio away from it %.2f); %d peaks "
          "in a bin more than a quarter above the quietest, %d peak bins refused; %d detections "
          "within one sample of the satellite" % (args.count, wrong, above, wrong_ratio, raised,
                                                  refused, right))
    print("acq_tone search: the same trials without the tone: %d detections within one sample "
          "of the satellite and %d away from it; a peak on the satellite stood at most %.1f times "
          "its own value above the smallest bin sum, against the refusal's %d"
          % (clear_right, clear_wrong, clear_excess, 2 ** model.EXCESS_SHIFT))
    ok = wrong == 0 and clear_wrong == 0
    print("acq_tone search: no detection away from the satellite with or without the tone: %s"
          % ("pass" if ok else "FAIL"))
    return 0 if ok else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    for name in ("loss", "search"):
        p = sub.add_parser(name)
        p.add_argument("--tool", required=True)
        p.add_argument("--gen", required=True)
        p.add_argument("--dir", required=True)
        p.add_argument("--first", type=int, default=2001)
        p.add_argument("--count", type=int, default=20)
        p.add_argument("--level", type=int, default=13)
        p.add_argument("--setpoint", type=int, default=12)
        if name == "loss":
            # the sweep of the tone's peak, finer about the decision levels of the converter at
            # 10, 12 and 14 level units, and from 0.9 to 2 times full scale, where the crests
            # saturate
            p.add_argument("--peaks", default="0.6,0.615,0.625,0.635,0.65,0.7,0.73,0.74,0.745,"
                           "0.75,0.755,0.76,0.77,0.8,0.85,0.865,0.875,0.885,0.9,0.925,0.95,"
                           "0.975,1.0,1.025,1.05,1.075,1.1,1.15,1.2,1.3,1.4,1.5,1.6,1.7,1.8,"
                           "1.9,2.0")
            p.add_argument("--erase-from", type=float, default=0.9)
    args = parser.parse_args()
    os.makedirs(args.dir, exist_ok=True)
    return cmd_loss(args) if args.command == "loss" else cmd_search(args)


if __name__ == "__main__":
    sys.exit(main())
