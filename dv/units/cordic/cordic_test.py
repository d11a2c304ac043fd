#!/usr/bin/env python3
"""Stimulus and expected results for the CORDIC testbench.

gen SCENARIO SEED DIR writes DIR/stim.hex (one line a cycle: reset, valid, rotate, x, y,
angle, tag) and DIR/expect.txt (one line an expected output, in order). Each expected line
holds the bit-exact result of a fixed-point model written from the CORDIC section of the
tracking interface specification, the exact result in double precision and the error
bounds that the algorithm guarantees against it.
"""

import math
import os
import sys

import numpy as np

DW = 24
ITER = 20
TW = 8
TURN = 1 << 32
LIMIT = 1 << (DW - 3)

# gain and angle table of the iterations
GAIN = math.prod(math.sqrt(1.0 + 2.0 ** (-2 * i)) for i in range(ITER))
ATAN = [int(round(math.atan(2.0 ** -i) / (2 * math.pi) * TURN)) for i in range(ITER)]
# residual angle after the last iteration, in radians and in angle units with the rounding
# of every table entry
RESIDUAL = math.atan(2.0 ** -(ITER - 1))
RESIDUAL_UNITS = RESIDUAL / (2 * math.pi) * TURN + 0.5 * ITER
# truncation of the shifts: each iteration adds less than one unit to x and y, and the
# later iterations grow that error at most by the gain
TRUNCATION = math.sqrt(2.0) * ITER * GAIN + 1.0


def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def fixed_point(rotate, x, y, angle):
    """Bit-exact result (x, y, angle) of the pipeline for one operation."""
    if rotate:
        flip = ((angle >> 31) ^ (angle >> 30)) & 1
        z = (angle + (1 << 31)) % TURN if flip else angle
    else:
        flip = 1 if x < 0 else 0
        z = (1 << 31) if flip else 0
    if flip:
        x, y = wrap(-x, DW), wrap(-y, DW)
    for i in range(ITER):
        up = (z >> 31) == 0 if rotate else y < 0
        x_shift = x >> i
        y_shift = y >> i
        if up:
            x, y, z = wrap(x - y_shift, DW), wrap(y + x_shift, DW), (z - ATAN[i]) % TURN
        else:
            x, y, z = wrap(x + y_shift, DW), wrap(y - x_shift, DW), (z + ATAN[i]) % TURN
    return x, y, z


def exact(rotate, x, y, angle):
    """Double-precision result and the bounds (xy units, angle units, angle checked)."""
    size = math.hypot(x, y)
    if rotate:
        theta = angle / TURN * 2 * math.pi
        ideal_x = GAIN * (x * math.cos(theta) - y * math.sin(theta))
        ideal_y = GAIN * (x * math.sin(theta) + y * math.cos(theta))
        bound_xy = GAIN * size * RESIDUAL + TRUNCATION
        return ideal_x, ideal_y, 0.0, bound_xy, RESIDUAL_UNITS, 1
    ideal_x = GAIN * size
    ideal_angle = (math.atan2(y, x) / (2 * math.pi) * TURN) % TURN
    bound_xy = GAIN * size * RESIDUAL + TRUNCATION
    check_angle = 1 if GAIN * size > 4 * TRUNCATION else 0
    slack = TRUNCATION / (GAIN * size - TRUNCATION) if check_angle else 0.0
    bound_angle = (RESIDUAL + math.asin(min(1.0, slack))) / (2 * math.pi) * TURN + 0.5 * ITER
    return ideal_x, 0.0, ideal_angle, bound_xy, bound_angle, check_angle


def operations(rng, count):
    """Random operations, with the corners of the input range first."""
    corners = []
    for rotate in (0, 1):
        for x, y in ((LIMIT, 0), (-LIMIT, 0), (0, LIMIT), (0, -LIMIT), (LIMIT, LIMIT),
                     (-LIMIT, -LIMIT), (LIMIT, -LIMIT), (-LIMIT, LIMIT), (0, 0), (1, 0),
                     (-1, 0), (0, 1), (0, -1), (-LIMIT, 1), (-LIMIT, -1)):
            for angle in ((0,) if not rotate else (0, 1 << 30, (1 << 30) - 1, 1 << 31,
                                                     (1 << 31) - 1, 3 << 30, (3 << 30) - 1,
                                                     TURN - 1)):
                corners.append((rotate, x, y, angle))
    ops = list(corners)
    for _ in range(count):
        rotate = int(rng.integers(0, 2))
        scale = int(rng.integers(4, DW - 2))
        span = min(LIMIT, 1 << scale)
        x = int(rng.integers(-span, span + 1))
        y = int(rng.integers(-span, span + 1))
        angle = int(rng.integers(0, TURN)) if rotate else 0
        ops.append((rotate, x, y, angle))
    return ops


class Stream:
    def __init__(self):
        self.cycles = []
        self.expect = []
        self.tag = 0

    def idle(self, count, reset=0):
        for _ in range(count):
            self.cycles.append((reset, 0, 0, 0, 0, 0, 0))

    def issue(self, op, kept=True):
        rotate, x, y, angle = op
        self.cycles.append((0, 1, rotate, x & ((1 << DW) - 1), y & ((1 << DW) - 1), angle,
                            self.tag))
        if kept:
            out_x, out_y, out_angle = fixed_point(rotate, x, y, angle)
            ideal = exact(rotate, x, y, angle)
            self.expect.append((self.tag, out_x & ((1 << DW) - 1), out_y & ((1 << DW) - 1),
                                out_angle) + ideal)
        self.tag = (self.tag + 1) % (1 << TW)


def generate(scenario, seed, folder):
    rng = np.random.default_rng(seed)
    stream = Stream()
    stream.idle(4, reset=1)
    stream.idle(3)
    ops = operations(rng, 3000)
    if scenario == "main":
        # back to back, then with random gaps
        for op in ops[:1500]:
            stream.issue(op)
        for op in ops[1500:]:
            stream.idle(int(rng.integers(0, 3)))
            stream.issue(op)
    elif scenario == "reset":
        # operations in flight when the reset comes are dropped, and none is taken in reset
        for op in ops[:400]:
            stream.issue(op)
        stream.idle(ITER + 2)
        for op in ops[400:410]:
            stream.issue(op, kept=False)
        stream.idle(3, reset=1)
        for op in ops[410:420]:
            stream.cycles.append((1, 1, op[0], op[1] & ((1 << DW) - 1),
                                  op[2] & ((1 << DW) - 1), op[3], 0))
        stream.idle(2)
        for op in ops[420:900]:
            stream.issue(op)
    else:
        raise SystemExit(f"unknown scenario {scenario}")
    stream.idle(ITER + 8)
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "stim.hex"), "w") as handle:
        for reset, valid, rotate, x, y, angle, tag in stream.cycles:
            handle.write(f"{reset:x} {valid:x} {rotate:x} {x:06x} {y:06x} {angle:08x} "
                         f"{tag:02x}\n")
    with open(os.path.join(folder, "expect.txt"), "w") as handle:
        for row in stream.expect:
            tag, out_x, out_y, out_angle, ideal_x, ideal_y, ideal_angle, bound_xy, \
                bound_angle, check_angle = row
            handle.write(f"{tag:02x} {out_x:06x} {out_y:06x} {out_angle:08x} {ideal_x:.6f} "
                         f"{ideal_y:.6f} {ideal_angle:.3f} {bound_xy:.6f} {bound_angle:.3f} "
                         f"{check_angle}\n")
    print(f"{scenario}: {len(stream.cycles)} stimulus cycles, {len(stream.expect)} results "
          f"expected; gain {GAIN:.6f}, residual {RESIDUAL_UNITS:.1f} angle units, "
          f"truncation {TRUNCATION:.1f}")


def main():
    if len(sys.argv) == 5 and sys.argv[1] == "gen":
        generate(sys.argv[2], int(sys.argv[3]), sys.argv[4])
    else:
        raise SystemExit("usage: cordic_test.py gen SCENARIO SEED DIR")


if __name__ == "__main__":
    main()
