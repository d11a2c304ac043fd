#!/usr/bin/env python3
"""C/N0 estimates of one satellite at 35 dB-Hz alone, at -5,000, 0 and +5,000 Hz, over ten
generator seeds each, through the model's lanes and tracking arithmetic: the estimate of the
first 128-dump window against the moments of the same prompts in double precision."""

import argparse
import os
import re
import statistics
import subprocess
import sys
import tempfile

DOPPLERS = (-5000, 0, 5000)
SEEDS = range(201, 211)
LOCK_DBHZ = 32.0
ESTIMATE = re.compile(r"ch 0 .*: mean code error ([-+0-9.]+) chips .* C/N0 ([0-9.]+) dB-Hz, lock 0x([0-9a-f]+)")
WINDOW = re.compile(r"ch 0 window of dumps .*: m2 (\d+) m4 (\d+) .* double precision ([-0-9.]+) dB-Hz")


def run(model, generator, doppler, seed, folder):
    band = os.path.join(folder, f"band_{doppler}_{seed}.bin")
    subprocess.run([sys.executable, generator, "track", "--out", band, "--samples", "5600000", "--seed", str(seed),
                    "--sat", f"prn=1,cn0=35,doppler={doppler},delay=7919,phase=0.1,data=1,bit_offset=0"],
                   check=True)
    text = subprocess.run([model, "--band", band, "--cn0-log2", "7"], capture_output=True, text=True).stdout
    for suffix in ("", ".json", ".sats"):
        os.remove(band + suffix)
    estimate, window = ESTIMATE.search(text), WINDOW.search(text)
    if not estimate or not window:
        raise RuntimeError(f"no estimate for {doppler} Hz, seed {seed}")
    return float(estimate.group(1)), float(estimate.group(2)), int(window.group(1)), float(window.group(3))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--model", required=True)
    parser.add_argument("--generator", required=True)
    args = parser.parse_args()

    with tempfile.TemporaryDirectory() as folder:
        for doppler in DOPPLERS:
            rows = [run(args.model, args.generator, doppler, seed, folder) for seed in SEEDS]
            estimates = [row[1] for row in rows]
            exact = [row[3] for row in rows]
            print(f"cn0_study: {doppler:+5d} Hz: estimates {' '.join(f'{e:.2f}' for e in estimates)}, "
                  f"{sum(e < LOCK_DBHZ for e in estimates)} of {len(rows)} below {LOCK_DBHZ} dB-Hz, "
                  f"m2 {min(row[2] for row in rows)} to {max(row[2] for row in rows)}, double precision "
                  f"{statistics.mean(exact):.2f} dB-Hz mean (sd {statistics.stdev(exact):.2f}), largest mean code "
                  f"error {max(abs(row[0]) for row in rows):.4f} chips")
    return 0


if __name__ == "__main__":
    sys.exit(main())
