#!/usr/bin/env python3
"""Writes the descriptor and code memory contents, the generator cases and their expected
beats for the code generator unit test."""
import argparse
import os

import numpy as np

import cg_model

CA = {"length": 10}
L5_XA = {"length": 13, "taps": cg_model.mask_of((9, 10, 12, 13)), "short": 8190,
         "init": 0x1FFF, "mask": cg_model.mask_of((13,))}
L5_XB_TAPS = cg_model.mask_of((1, 3, 4, 6, 7, 8, 12, 13))


def ca_descriptor(prn):
    g1 = {"length": 10, "taps": cg_model.mask_of((3, 10)), "short": 0, "init": 0x3FF,
          "mask": cg_model.mask_of((10,))}
    g2 = {"length": 10, "taps": cg_model.mask_of((2, 3, 6, 8, 9, 10)), "short": 0,
          "init": 0x3FF, "mask": cg_model.mask_of(cg_model.CA_PHASE_SELECT[prn - 1])}
    return cg_model.descriptor(period=1023, g1=g1, g2=g2)


def l5_descriptor(xb_state):
    g2 = {"length": 13, "taps": L5_XB_TAPS, "short": 0, "init": xb_state,
          "mask": cg_model.mask_of((13,))}
    return cg_model.descriptor(period=10230, g1=L5_XA, g2=g2)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    codemem_words = [int(v) for v in rng.integers(0, 1 << 32, 512, dtype=np.uint64)]
    codemem_bits = [(codemem_words[n >> 5] >> (n & 31)) & 1 for n in range(16384)]

    descriptors = {}
    reference = {}
    for prn in range(1, 33):
        descriptors[prn - 1] = ca_descriptor(prn)
        reference[prn - 1] = cg_model.ca_code(prn)
    # XB initial states drawn by the test, not the per-PRN assignment of the signal document
    for n in range(8):
        state = int(rng.integers(1, 1 << 13))
        descriptors[32 + n] = l5_descriptor(state)
        reference[32 + n] = cg_model.l5_code([(state >> k) & 1 for k in range(13)])
    overlay7 = int(rng.integers(0, 1 << 7))
    descriptors[40] = cg_model.descriptor(kind=1, boc=1, period=5000, first=16000,
                                          overlay=overlay7, overlay_len=7)
    generic = lambda length: {"length": length, "taps": int(rng.integers(1, 1 << 16)),
                              "short": int(rng.integers(0, 300)),
                              "init": int(rng.integers(1, 1 << 16)),
                              "mask": int(rng.integers(1, 1 << 16))}
    descriptors[41] = cg_model.descriptor(period=777, g1=generic(7), g2=generic(12),
                                          overlay=int(rng.integers(0, 1 << 20)), overlay_len=20)
    descriptors[42] = cg_model.descriptor(kind=1, period=0, first=77)
    descriptors[43] = cg_model.descriptor(period=20000, g1=generic(16), g2=generic(9),
                                          overlay=0x5, overlay_len=27)
    descriptors[44] = cg_model.descriptor(kind=1, boc=1, period=1023, first=300)
    # an overlay longer than its 20 bits: periods 20 to 24 read zero bits
    descriptors[45] = cg_model.descriptor(period=1023, g1=generic(10), g2=generic(10),
                                          overlay=0xFFFFF, overlay_len=25)

    cases = []
    for prn in range(1, 33):
        cases.append({"desc": prn - 1, "rate": 0, "phase": 0, "beats": 1024, "ready": 100})
    for n in range(8):
        cases.append({"desc": 32 + n, "rate": 1, "phase": 0, "beats": 4096,
                      "ready": 100 if n % 2 else 70})
    cases.append({"desc": 40, "rate": 0, "phase": (123 << 32) | 0x9ABCDEF0, "beats": 3 * 1024,
                  "ready": 50, "pre_desc": 41, "pre_beats": 100})
    cases.append({"desc": 41, "rate": 1, "phase": (900 << 32) | 0x40000000, "beats": 2048,
                  "ready": 60})
    cases.append({"desc": 42, "rate": 0, "phase": 0, "beats": 64, "ready": 100})
    cases.append({"desc": 43, "rate": 1, "phase": (10000 << 32) | 0x80000000, "beats": 4196,
                  "ready": 90})
    cases.append({"desc": 44, "rate": 1, "phase": 500 << 32, "beats": 2 * 4096, "ready": 80,
                  "pre_desc": 40, "pre_beats": 3})
    cases.append({"desc": 45, "rate": 0, "phase": 0, "beats": 27 * 1024, "ready": 100})

    with open(os.path.join(args.out, "writes.hex"), "w") as handle:
        for index in range(64):
            words = descriptors.get(index, [int(v) for v in rng.integers(0, 1 << 32, 8)])
            for word, value in enumerate(words):
                handle.write(f"{(index << 5) | (word << 2):03x}{value & 0xFFFFFFFF:08x}\n")
        for word, value in enumerate(codemem_words):
            handle.write(f"{0x800 | (word << 2):03x}{value:08x}\n")

    offset = 0
    case_lines = []
    with open(os.path.join(args.out, "expected.hex"), "w") as handle:
        for case in cases:
            words = descriptors[case["desc"]]
            model_chips = cg_model.descriptor_chips(words, codemem_bits)
            if case["desc"] in reference:
                if not np.array_equal(model_chips, reference[case["desc"]]):
                    raise SystemExit(f"descriptor {case['desc']} disagrees with its reference")
                chips = reference[case["desc"]]
            else:
                chips = model_chips
            n = 16384 if case["rate"] else 4096
            samples = cg_model.acquisition_samples(words, chips, case["rate"], case["phase"],
                                                   4 * case["beats"])
            for beat in range(case["beats"]):
                value = 0
                for lane in range(4):
                    value |= int(samples[4 * beat + lane]) << lane
                if (4 * beat + 3) % n == n - 1:
                    value |= 16
                handle.write(f"{value:02x}\n")
            case_lines.append([case["desc"], case["rate"], case["phase"], case["beats"],
                               case["ready"], case.get("pre_desc", 0), case.get("pre_beats", 0),
                               offset])
            offset += case["beats"]
    with open(os.path.join(args.out, "cases.hex"), "w") as handle:
        handle.write(f"{len(case_lines):016x}\n")
        for line in case_lines:
            for value in line:
                handle.write(f"{value:016x}\n")


if __name__ == "__main__":
    main()
