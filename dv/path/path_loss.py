#!/usr/bin/env python3
"""Post-correlation loss of the target 1 satellite, stage by stage along the sample path."""

import argparse
import json
import math
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "units", "acq"))
import acq_model as model  # noqa: E402

BAND_RATE = 40.92e6
SNAP_RATE = 4.096e6
BAND_STEP = 10230.0 / 1024.0
BAND_PERIOD = 40920.0
CA_RATE = 1.023e6
L1_HZ = 1575.42e6
PRN = 1
CN0 = 40.0
DOPPLER = 3200.0
# a code phase of 1,000 snapshot samples for a capture whose first sample is 102,316
DELAY = 30475.734375
NOISE = 3.07
SAMPLES = 770000
MS = 16
BINS = 77
SPACING = 263
MS_SEARCH = 4
CFAR = 6.0
# replica offsets in chips that measure the correlation floor
FLOOR_OFFSETS = (101.0, 211.0, 307.0, 401.0, 503.0, 601.0, 709.0, 809.0)
# early and late replicas half a chip either side of the truth measure the peak's delay
HALF_CHIP = 0.5


def ca_signs(prn):
    return 1.0 - 2.0 * model.ca_code(prn).astype(np.float64)


def replica(positions, rate, delay, chip_offset, phase):
    """The satellite's code and carrier at sample positions of a stream at rate, delay in the
    same units, as the generator forms them."""
    code_rate = CA_RATE * (1.0 + DOPPLER / L1_HZ)
    chips = (positions - delay) / rate * code_rate - chip_offset
    signs = ca_signs(PRN)[np.mod(np.floor(chips).astype(np.int64), 1023)]
    carrier = np.exp(1j * (2.0 * np.pi * DOPPLER * positions / rate + phase))
    return signs * carrier


def correlate(samples, positions, rate, delay, per_ms, phase=0.0):
    """Coherent 1 ms sums at the truth, early and late, and at the floor offsets."""
    blocks = len(samples) // per_ms
    x = samples[:blocks * per_ms]
    p = positions[:blocks * per_ms]

    def sums(chip_offset):
        r = replica(p, rate, delay, chip_offset, phase)
        return (x * np.conj(r)).reshape(blocks, per_ms).sum(axis=1)

    prompt = sums(0.0)
    early = sums(-HALF_CHIP)
    late = sums(HALF_CHIP)
    floor = float(np.mean([np.mean(np.abs(sums(o)) ** 2) for o in FLOOR_OFFSETS]))
    return {"prompt": prompt, "early": early, "late": late, "floor": floor, "blocks": blocks}


class Stage:
    def __init__(self, name, chip_samples):
        self.name = name
        self.chip_samples = chip_samples
        self.coherent = 0.0
        self.floor = 0.0
        self.early = 0.0
        self.late = 0.0
        self.trials = 0

    def add(self, result):
        m = result["blocks"]
        self.coherent += abs(np.sum(result["prompt"])) ** 2 / m ** 2 - result["floor"] / m
        self.floor += result["floor"]
        self.early += abs(np.sum(result["early"])) / m
        self.late += abs(np.sum(result["late"])) / m
        self.trials += 1

    def snr_db(self):
        snr = self.coherent / self.floor
        return 10.0 * math.log10(snr) if snr > 0 else float("nan")

    def delay(self):
        """Delay of the correlation peak against the truth, in snapshot samples."""
        offset = self.chip_samples * (self.late - self.early) / (2.0 * (self.late + self.early))
        return offset * SNAP_RATE / (self.chip_samples * CA_RATE)


def analog_file(gen, directory, seed, noise, cn0):
    path = os.path.join(directory, "analog-%d.bin" % seed)
    subprocess.run([sys.executable, gen, "analog", "--out", path, "--samples", str(SAMPLES), "--seed",
                    str(seed), "--noise", str(noise), "--sat",
                    "prn=%d,cn0=%g,doppler=%g,delay=%g" % (PRN, cn0, DOPPLER, DELAY)],
                   check=True, stdout=subprocess.DEVNULL)
    with open(path + ".json") as handle:
        return path, json.load(handle)


def ideal_file(gen, directory, seed, cn0):
    path = os.path.join(directory, "ideal-%d.bin" % seed)
    subprocess.run([sys.executable, gen, "snapshot", "--out", path, "--rate", "4096", "--ms", str(MS),
                    "--seed", str(seed), "--sat",
                    "prn=%d,cn0=%g,doppler=%g,delay=1000" % (PRN, cn0, DOPPLER)],
                   check=True, stdout=subprocess.DEVNULL)
    return path


def levels_of(codes):
    data = codes.astype(np.int64)
    ci = np.where((data & 0xF) >= 8, (data & 0xF) - 16, data & 0xF)
    cq = np.where((data >> 4) >= 8, (data >> 4) - 16, data >> 4)
    return (2 * ci + 1) + 1j * (2 * cq + 1)


def pairs(path, dtype):
    values = np.fromfile(path, dtype=dtype).astype(np.float64)
    return values[0::2] + 1j * values[1::2]


def search_figures(levels, phase):
    result = model.search(levels, PRN, BINS, SPACING, MS_SEARCH)
    distance = abs(result["peak_phase"] - phase)
    distance = min(distance, 4096 - distance)
    return result["cfar_ratio"], distance <= 1


def responses():
    """The prefilter's and the Farrow interpolator's responses from their definitions."""
    f = np.linspace(-BAND_RATE / 2, BAND_RATE / 2, 40921)
    prefilter = np.abs(np.sum([np.exp(-2j * np.pi * f * t / BAND_RATE) for t in range(10)], axis=0)) / 10.0
    rate = BAND_RATE / 5.0
    power = np.zeros_like(f)
    mus = (np.arange(64) + 0.5) / 64.0
    for mu in mus:
        # cubic Lagrange weights of x(i - 1) to x(i + 2) at i + mu
        weights = [-mu * (mu - 1) * (mu - 2) / 6, (mu + 1) * (mu - 1) * (mu - 2) / 2,
                   -(mu + 1) * mu * (mu - 2) / 2, (mu + 1) * mu * (mu - 1) / 6]
        h = sum(w * np.exp(-2j * np.pi * f * (n - 1 - mu) / rate) for n, w in enumerate(weights))
        power += np.abs(h) ** 2 / len(mus)
    farrow = np.sqrt(power)
    return f, prefilter, farrow


def print_responses():
    f, prefilter, farrow = responses()
    both = prefilter * farrow
    rows = []
    for hz in (0.0, 511.5e3, 1.023e6, 1.5e6, 2.048e6):
        k = int(np.argmin(np.abs(f - hz)))
        rows.append("%.3f MHz %.2f/%.2f dB" % (hz / 1e6, 20 * math.log10(prefilter[k]), 20 * math.log10(farrow[k])))
    print("  response of the prefilter and the Farrow interpolator (RMS over mu): " + ", ".join(rows))
    chip = np.sinc(f / CA_RATE) ** 2
    lobe = np.abs(f) <= CA_RATE
    kept = np.sum(chip[lobe] * both[lobe] ** 2) / np.sum(chip[lobe])
    inside = np.abs(f) < SNAP_RATE / 2
    folded = np.sum(both[~inside] ** 2) / np.sum(both ** 2)
    print("  C/A main lobe power kept by both %.2f dB; %.1f%% of the white noise they pass lies beyond "
          "2.048 MHz and folds into the snapshot" % (10 * math.log10(kept), 100 * folded))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--tool", required=True)
    parser.add_argument("--gen", required=True)
    parser.add_argument("--dir", required=True)
    parser.add_argument("--first", type=int, default=1)
    parser.add_argument("--count", type=int, default=20)
    parser.add_argument("--scale", type=lambda text: int(text, 0), default=0x220)
    parser.add_argument("--cn0", type=float, default=CN0, help="the satellite's C/N0 in dB-Hz")
    parser.add_argument("--noise", type=float, default=NOISE, help="noise sigma at gain 32, level units")
    parser.add_argument("--extra", default="", help="further options of the stage tool")
    args = parser.parse_args()
    if args.count < 1:
        print("path_loss: FAIL, no trials to measure")
        return 1
    os.makedirs(args.dir, exist_ok=True)

    band_chip = BAND_RATE / CA_RATE
    snap_chip = SNAP_RATE / CA_RATE
    names = [("analog", "analog levels at 40.92 Msps, unquantized", band_chip),
             ("adc", "converter codes at the AGC's gain", band_chip),
             ("fe", "front end, DC removal", band_chip),
             ("ic", "canceller, notches enabled, no tone", band_chip),
             ("x", "mixer and prefilter, 8.184 Msps", BAND_RATE / 5 / CA_RATE),
             ("v0", "Farrow interpolator, before the requantizer", snap_chip),
             ("snap", "snapshot codes (requantizer)", snap_chip),
             ("ideal", "generator's ideal snapshot (other noise)", snap_chip)]
    stages = {key: Stage(text, chip) for key, text, chip in names}
    detections = {"snap": [0, 0], "ideal": [0, 0]}
    info_rows = []
    sigma = {"adc": [], "snap": [], "ideal": [], "v0": []}

    for seed in range(args.first, args.first + args.count):
        analog, truth = analog_file(args.gen, args.dir, seed, args.noise, args.cn0)
        phase = truth["satellites"][0]["carrier_phase_rad"]
        prefix = os.path.join(args.dir, "stages-%d" % seed)
        command = [args.tool, "--analog", analog, "--out", prefix, "--scale", str(args.scale)]
        command += args.extra.split()
        info = json.loads(subprocess.run(command, check=True, capture_output=True, text=True).stdout)
        info_rows.append(info)
        first = info["first"]
        origin = info["origin"]

        raw = np.fromfile(analog, dtype=np.float32).astype(np.float64)
        count = len(np.fromfile(prefix + ".adc", dtype=np.int8)) // 2
        band = raw[2 * first:2 * (first + count):2] + 1j * raw[2 * first + 1:2 * (first + count):2]
        band_positions = first + np.arange(count, dtype=np.float64)
        per_ms = int(BAND_RATE / 1000)
        streams = {"analog": band, "adc": pairs(prefix + ".adc", np.int8),
                   "fe": pairs(prefix + ".fe", np.int16), "ic": pairs(prefix + ".ic", np.int16)}
        for key, samples in streams.items():
            stages[key].add(correlate(samples, band_positions, BAND_RATE, DELAY, per_ms, phase))
        sigma["adc"].append(np.std(streams["adc"].real))

        x = pairs(prefix + ".x", np.int32)
        x_positions = first + 4.5 + 5.0 * np.arange(len(x), dtype=np.float64)
        stages["x"].add(correlate(x[:16 * 8184], x_positions[:16 * 8184], BAND_RATE, DELAY, 8184, phase))

        snap_positions = origin + np.arange(65536, dtype=np.float64) * BAND_STEP
        v0 = pairs(prefix + ".v0", np.int32)
        snap = levels_of(np.fromfile(prefix + ".snap", dtype=np.uint8))
        stages["v0"].add(correlate(v0, snap_positions, BAND_RATE, DELAY, 4096, phase))
        stages["snap"].add(correlate(snap, snap_positions, BAND_RATE, DELAY, 4096, phase))
        sigma["v0"].append(np.std(v0.real) * args.scale / 65536.0)
        sigma["snap"].append(np.std(snap.real))
        truth_phase = ((DELAY - origin + 4 * BAND_PERIOD) % BAND_PERIOD) / BAND_STEP
        ratio, within = search_figures(snap, truth_phase)
        detections["snap"][0] += within and ratio >= CFAR
        detections["snap"][1] += within and ratio >= 0.75 * CFAR

        ideal_path = ideal_file(args.gen, args.dir, seed, args.cn0)
        ideal = levels_of(np.fromfile(ideal_path, dtype=np.uint8))
        with open(ideal_path + ".json") as handle:
            ideal_phase = json.load(handle)["satellites"][0]["carrier_phase_rad"]
        ideal_positions = np.arange(65536, dtype=np.float64)
        stages["ideal"].add(correlate(ideal, ideal_positions, SNAP_RATE, 1000.0, 4096, ideal_phase))
        sigma["ideal"].append(np.std(ideal.real))
        ratio, within = search_figures(ideal, 1000.0)
        detections["ideal"][0] += within and ratio >= CFAR
        detections["ideal"][1] += within and ratio >= 0.75 * CFAR

        for suffix in (".adc", ".fe", ".ic", ".x", ".v0", ".snap"):
            os.remove(prefix + suffix)
        for path in (analog, ideal_path):
            os.remove(path)
            os.remove(path + ".json")

    theory = 10.0 * math.log10(10.0 ** (args.cn0 / 10.0) * 1e-3)
    print("path_loss: %d trials (seeds %d to %d), satellite %d at %.0f dB-Hz, %.0f Hz, noise %.2f level "
          "units at gain 32, SCALE0 0x%x; 1 ms post-correlation SNR at the true code phase and Doppler, "
          "%.2f dB in theory" % (args.count, args.first, args.first + args.count - 1, PRN, args.cn0, DOPPLER, args.noise,
                                 args.scale, theory))
    previous = None
    reference = stages["analog"].snr_db()
    for key, text, _ in names:
        stage = stages[key]
        snr = stage.snr_db()
        step = "" if previous is None or key == "ideal" else ", stage loss %5.2f dB" % (previous - snr)
        # the intermediate rate is exactly 8 samples a chip, so the chip edges of signal and
        # replica fall on the same grid and the early-late delay is not resolved there
        delay = "peak delay not resolved" if key == "x" else "peak delay %+.3f samples" % stage.delay()
        print("  %-5s %-52s SNR %6.2f dB, loss %5.2f dB from the analog levels%s, %s"
              % (key, text, snr, reference - snr, step, delay))
        if key != "ideal":
            previous = snr
    print_responses()
    gains = sorted({row["gain_low"] for row in info_rows} | {row["gain_high"] for row in info_rows})
    print("  gain words in the captures %s; converter sigma %.2f level units; v0 sigma %.2f and snapshot sigma "
          "%.2f level units (ideal %.2f); %d parts clipped in all; %d complex samples saturated in all"
          % (gains, np.mean(sigma["adc"]), np.mean(sigma["v0"]), np.mean(sigma["snap"]), np.mean(sigma["ideal"]),
             sum(row["clip_count"] for row in info_rows), sum(row["saturated"] for row in info_rows)))
    print("  notch status words seen: %s" % sorted({(row["notch0"], row["notch1"]) for row in info_rows}))
    for key in ("snap", "ideal"):
        print("  search model on the %s snapshots: %d within one sample at the CFAR factor, %d at three "
              "quarters of it" % ("path" if key == "snap" else "ideal", detections[key][0], detections[key][1]))
    print("path_loss: total loss %.2f dB from the analog levels to the snapshot, %.2f dB against the ideal "
          "snapshot" % (reference - stages["snap"].snr_db(), stages["ideal"].snr_db() - stages["snap"].snr_db()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
