#!/usr/bin/env python3
"""Check the time records of the 2 s runs against exact rational arithmetic.

Each segment line gives the first pulse time and the period as the run wrote them; pulse k of
the segment is due at START + k * PERIOD, an exact fraction. Its record must be fired, carry
sequence number first + k, the integer part modulo 2^48 and the fraction in 2^-32 samples.
"""

import sys
from fractions import Fraction

SCALE = 2 ** 32
WRAP = 2 ** 48
SECONDS = 2
RATE = 40_920_000


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: pps_rational.py LOG")
    segments = []
    with open(sys.argv[1]) as log:
        for line in log:
            words = line.split()
            if not words:
                continue
            if words[0] == "S":
                start = Fraction(int(words[1])) + Fraction(int(words[2], 16), SCALE)
                period = Fraction(int(words[3])) + Fraction(int(words[4], 16), SCALE)
                segments.append({"start": start, "period": period, "records": []})
            elif words[0] == "R" and segments:
                segments[-1]["records"].append([int(w, 16) for w in words[1:]])
            else:
                sys.exit(f"pps_rational: unparsed line: {line.strip()}")
    passed = failed = 0
    if len(segments) != 3:
        print(f"pps_rational: {len(segments)} segments, 3 expected")
        failed += 1
    for number, segment in enumerate(segments):
        start, period = segment["start"], segment["period"]
        records = [r for r in segment["records"] if (r[0] & 0xF) == 4 and ((r[0] >> 4) & 3) != 2]
        needed = int(SECONDS * RATE / period) + 1
        if len(records) < needed:
            print(f"pps_rational: segment {number}: {len(records)} pulse records, {needed} needed for 2 s")
            failed += 1
        first = records[0][1] if records else 0
        worst = Fraction(0)
        for k, record in enumerate(records):
            due = start + k * period
            index = (due.numerator // due.denominator) % WRAP
            fraction = (due - (due.numerator // due.denominator)) * SCALE
            expected = [4, (first + k) & 0xFFFFFFFF, index & 0xFFFFFFFF, index >> 32, int(fraction),
                        int((period - int(period)) * SCALE), int(period)]
            if fraction.denominator != 1 or record != expected:
                print(f"pps_rational: segment {number} pulse {k}: record {[hex(w) for w in record]}, "
                      f"expected {[hex(w) for w in expected]}")
                failed += 1
            else:
                passed += 1
            seen = Fraction(record[2] + (record[3] << 32)) + Fraction(record[4], SCALE)
            worst = max(worst, abs(seen - (due % WRAP)))
        span = float(max(len(records) - 1, 0) * period / RATE)
        print(f"pps_rational: segment {number}: period {float(period):.10f} samples, {len(records)} pulses over "
              f"{span:.3f} s, largest difference from the exact time {float(worst)} samples")
    print(f"pps_rational: {passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
