#!/usr/bin/env python3
"""Sample files and their truth for the Kriens-GNSS testbench.

Band files hold 40.92 Msps front-end samples, snapshot files hold 4.096 or 16.384 Msps
snapshot samples. Both use one byte per sample, I code in bits [3:0] and Q code in bits
[7:4]. The truth is written beside each file as JSON.
"""

import argparse
import json
import sys

import numpy as np

BAND_RATE = 40.92e6
SNAPSHOT_RATES = {4096: 4.096e6, 16384: 16.384e6}
CA_CHIP_RATE = 1.023e6
CA_LENGTH = 1023
L1_HZ = 1575.42e6
L5_CHIP_RATE = 10.23e6
L5_LENGTH = 10230
L5_HZ = 1176.45e6
BIT_CODE_PERIODS = 20

# G2 phase-select stages of each C/A satellite
CA_PHASE_SELECT = {
    1: (2, 6), 2: (3, 7), 3: (4, 8), 4: (5, 9), 5: (1, 9), 6: (2, 10), 7: (1, 8), 8: (2, 9),
    9: (3, 10), 10: (2, 3), 11: (3, 4), 12: (5, 6), 13: (6, 7), 14: (7, 8), 15: (8, 9),
    16: (9, 10), 17: (1, 4), 18: (2, 5), 19: (3, 6), 20: (4, 7), 21: (5, 8), 22: (6, 9),
    23: (1, 3), 24: (4, 6), 25: (5, 7), 26: (6, 8), 27: (7, 9), 28: (8, 10), 29: (1, 6),
    30: (2, 7), 31: (3, 8), 32: (4, 9),
}
G1_TAPS = (3, 10)
G2_TAPS = (2, 3, 6, 8, 9, 10)

# L5 codes: XA short-cycled after 8,190 chips, XB from a state of its own, both 13 stages
L5_XA_TAPS = (9, 10, 12, 13)
L5_XB_TAPS = (1, 3, 4, 6, 7, 8, 12, 13)
L5_XA_SHORT = 8190


def lfsr_outputs(taps, outputs, length, steps, state=None):
    """Fibonacci register, all ones at the start unless a state is given (stage k in bit
    k-1), stage 1 fed by the XOR of the taps."""
    if state is None:
        stages = [1] * (length + 1)
    else:
        stages = [0] + [(state >> k) & 1 for k in range(length)]
    chips = np.zeros(steps, dtype=np.uint8)
    for n in range(steps):
        value = 0
        for stage in outputs:
            value ^= stages[stage]
        chips[n] = value
        feedback = 0
        for stage in taps:
            feedback ^= stages[stage]
        stages[2:] = stages[1:length]
        stages[1] = feedback
    return chips


def ca_chips(prn):
    """C/A chips of a satellite as 0 and 1 (0 stands for +1)."""
    g1 = lfsr_outputs(G1_TAPS, (10,), 10, CA_LENGTH)
    g2 = lfsr_outputs(G2_TAPS, CA_PHASE_SELECT[prn], 10, CA_LENGTH)
    return g1 ^ g2


def l5_chips(xb_state):
    """Chips of the L5-style code with the XB initial state xb_state, as 0 and 1."""
    xa = lfsr_outputs(L5_XA_TAPS, (13,), 13, L5_XA_SHORT)
    xb = lfsr_outputs(L5_XB_TAPS, (13,), 13, L5_LENGTH, xb_state)
    return xa[np.arange(L5_LENGTH) % L5_XA_SHORT] ^ xb


def code_of(sat):
    """Chips, chip rate and carrier frequency of a satellite: C/A by prn, or an L5-style code
    when l5 gives the XB state."""
    if sat.get("l5") is not None:
        return l5_chips(int(sat["l5"])), L5_CHIP_RATE, L5_HZ
    return ca_chips(int(sat["prn"])), CA_CHIP_RATE, L1_HZ


def quantize(x, levels_per_unit=1.0):
    """Level x (in units of the code levels 2c+1) to the code c, saturating at -8 and +7."""
    return np.clip(np.floor(x * levels_per_unit / 2.0), -8, 7).astype(np.int16)


def pack(i_codes, q_codes):
    return ((i_codes & 0xF) | ((q_codes & 0xF) << 4)).astype(np.uint8)


def parse_pairs(text):
    values = {}
    for item in text.split(","):
        key, _, value = item.partition("=")
        values[key.strip()] = float(value)
    return values


def satellite_signal(sat, count, rate, noise_sigma, rng):
    """Complex baseband of one satellite; noise_sigma is per component, in level units."""
    prn = int(sat.get("prn", 0))
    cn0_db = sat.get("cn0", 45.0)
    doppler = sat.get("doppler", 0.0)
    delay = sat.get("delay", 0.0)
    phase = sat.get("phase", 0.0)
    chips, chip_rate, carrier_hz = code_of(sat)
    length = len(chips)
    code_rate = chip_rate * (1.0 + doppler / carrier_hz)

    # C/N0 against a white noise floor of 2 sigma^2 over the sample rate
    amplitude = np.sqrt(10.0 ** (cn0_db / 10.0) * 2.0 * noise_sigma ** 2 / rate)

    k = np.arange(count, dtype=np.float64)
    chips_elapsed = (k - delay) / rate * code_rate
    chip_index = np.floor(chips_elapsed).astype(np.int64)
    code = chips[np.mod(chip_index, length)]
    sign = 1.0 - 2.0 * code.astype(np.float64)

    bits = None
    if sat.get("data", 0.0):
        bit_offset = int(sat.get("bit_offset", 0))
        periods = np.floor_divide(chip_index, length) + bit_offset
        bit_index = np.floor_divide(periods, BIT_CODE_PERIODS)
        first = int(bit_index.min())
        bits = rng.integers(0, 2, int(bit_index.max()) - first + 1)
        sign = sign * (1.0 - 2.0 * bits[bit_index - first])
        bits = {"first_index": first, "values": bits.tolist(), "bit_offset_periods": bit_offset}

    # one sign change at the start of code period flip, counted from the code's first period
    flip = sat.get("flip")
    if flip is not None:
        periods = np.floor_divide(chip_index, length)
        sign = sign * np.where(periods >= int(flip), -1.0, 1.0)

    carrier = np.exp(1j * (2.0 * np.pi * doppler * k / rate + phase))
    # a signal that appears at a sample is zero before it
    start = int(sat.get("start", 0))
    if start > 0:
        carrier[:start] = 0
    truth = {
        "prn": prn,
        "cn0_dbhz": cn0_db,
        "doppler_hz": doppler,
        "delay_samples": delay,
        "code_rate_chips_per_s": code_rate,
        "carrier_phase_rad": phase,
        "amplitude_levels": amplitude,
        "code_length_chips": length,
        "first_chips": "".join(str(int(c)) for c in chips[:32]),
    }
    if sat.get("l5") is not None:
        truth["l5_xb_state"] = int(sat["l5"])
    if start > 0:
        truth["start_sample"] = start
    if bits is not None:
        truth["data_bits"] = bits
    if flip is not None:
        truth["flip_period"] = int(flip)
        truth["flip_sample"] = delay + int(flip) * length * rate / code_rate
    return amplitude * sign * carrier, truth


def interference(args, count, rate, noise_sigma):
    k = np.arange(count, dtype=np.float64)
    signal = np.zeros(count, dtype=np.complex128)
    truth = []
    for text in args.cw or []:
        cw = parse_pairs(text)
        # power relative to the noise power 2 sigma^2 of the sampled band
        amplitude = np.sqrt(2.0 * noise_sigma ** 2 * 10.0 ** (cw.get("db", 0.0) / 10.0))
        start = int(cw.get("start", 0))
        stop = int(cw.get("stop", count))
        tone = amplitude * np.exp(1j * (2.0 * np.pi * cw["freq"] * k / rate + cw.get("phase", 0.0)))
        tone[:start] = 0
        tone[stop:] = 0
        signal += tone
        truth.append({"kind": "cw", "freq_hz": cw["freq"], "db_over_noise": cw.get("db", 0.0),
                      "amplitude_levels": amplitude, "start": start, "stop": stop})
    for text in args.pulse or []:
        pulse = parse_pairs(text)
        period = int(pulse["period"])
        width = int(pulse["width"])
        start = int(pulse.get("start", 0))
        amplitude = pulse.get("amplitude", 20.0)
        on = ((k - start) >= 0) & (np.mod(k - start, period) < width)
        signal += np.where(on, amplitude * (1 + 1j) / np.sqrt(2.0), 0)
        truth.append({"kind": "pulse", "period": period, "width": width, "start": start,
                      "amplitude_levels": amplitude})
    return signal, truth


def replica_of(sats, text, rate):
    """A second replica of satellite n (in --sat order) with the same code: at sample align its
    code lags the satellite's by lag chips and its carrier leads by phase radians, and its
    Doppler is offset by doppler Hz with the code rate that goes with it. It appears at
    sample start and has C/N0 cn0."""
    rep = parse_pairs(text)
    sat = dict(sats[int(rep.get("of", 0))])
    align = rep.get("align", rep.get("start", 0.0))
    _, chip_rate, carrier_hz = code_of(sat)
    doppler = sat.get("doppler", 0.0)
    code_rate = chip_rate * (1.0 + doppler / carrier_hz)
    chips_at_align = (align - sat.get("delay", 0.0)) / rate * code_rate
    new_doppler = doppler + rep.get("doppler", 0.0)
    new_rate = chip_rate * (1.0 + new_doppler / carrier_hz)
    sat["doppler"] = new_doppler
    sat["delay"] = align - (chips_at_align - rep.get("lag", 0.0)) * rate / new_rate
    sat["phase"] = sat.get("phase", 0.0) + rep.get("phase", 0.0) - 2.0 * np.pi * rep.get("doppler", 0.0) * align / rate
    sat["cn0"] = rep.get("cn0", sat.get("cn0", 45.0))
    sat["start"] = rep.get("start", 0.0)
    for key in ("data", "flip"):
        sat.pop(key, None)
    return sat, {"replica_of": int(rep.get("of", 0)), "lag_chips": rep.get("lag", 0.0),
                 "doppler_offset_hz": rep.get("doppler", 0.0), "phase_offset_rad": rep.get("phase", 0.0),
                 "align_sample": align}


def make_samples(args, count, rate, noise_sigma, gain_scale):
    rng = np.random.default_rng(args.seed)
    noise = noise_sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    total = noise.copy()
    sats = []
    given = [parse_pairs(text) for text in args.sat or []]
    for sat in given:
        signal, truth = satellite_signal(sat, count, rate, noise_sigma, rng)
        total += signal
        sats.append(truth)
    for text in getattr(args, "replica", None) or []:
        sat, extra = replica_of(given, text, rate)
        signal, truth = satellite_signal(sat, count, rate, noise_sigma, rng)
        truth.update(extra)
        total += signal
        sats.append(truth)
    extra, extra_truth = interference(args, count, rate, noise_sigma)
    total += extra
    total *= gain_scale
    i_codes = quantize(total.real)
    q_codes = quantize(total.imag)
    saturated = int(np.count_nonzero((i_codes == -8) | (i_codes == 7) | (q_codes == -8) | (q_codes == 7)))
    return pack(i_codes, q_codes), sats, extra_truth, saturated


def gain_law(word):
    """Amplitude gain of the front end for a 6-bit gain word, 0.5 dB per step about 32."""
    return 10.0 ** ((word - 32) * 0.5 / 20.0)


def write(path, data, truth):
    data.tofile(path)
    with open(path + ".json", "w", encoding="ascii") as handle:
        json.dump(truth, handle, indent=1)
        handle.write("\n")


def cmd_band(args):
    count = args.samples
    packed, sats, extra, saturated = make_samples(args, count, BAND_RATE, args.noise, gain_law(args.gain))
    truth = {
        "kind": "band", "rate_sps": BAND_RATE, "samples": count, "seed": args.seed,
        "gain_word": args.gain, "noise_sigma_levels": args.noise, "satellites": sats,
        "interference": extra, "saturated_samples": saturated,
    }
    write(args.out, packed, truth)


def cmd_snapshot(args):
    rate = SNAPSHOT_RATES[args.rate]
    count = args.ms * args.rate
    packed, sats, extra, saturated = make_samples(args, count, rate, args.noise, 1.0)
    truth = {
        "kind": "snapshot", "rate_sps": rate, "samples_per_ms": args.rate, "samples": count,
        "seed": args.seed, "noise_sigma_levels": args.noise, "satellites": sats,
        "interference": extra, "saturated_samples": saturated,
        "note": "doppler is relative to the centre frequency the snapshot was mixed with",
    }
    write(args.out, packed, truth)


def interference_free_cn0(levels_dbhz):
    """Thermal C/N0 of each satellite so that, with the other satellites' power counted as
    noise of density C Tc (C/A chip period Tc), each satellite sees its requested level."""
    target = 10.0 ** (np.asarray(levels_dbhz, dtype=np.float64) / 10.0)
    chip = 1.0 / CA_CHIP_RATE
    thermal = target.copy()
    for _ in range(50):
        others = thermal.sum() - thermal
        thermal = target * (1.0 + chip * others)
    return 10.0 * np.log10(thermal)


def overlay_signs(sat, count, rate):
    """Overlay of the code periods counted from the first chip after the delay: period p is
    inverted when bit (p mod length) of the overlay is one."""
    length = int(sat.get("overlay_length", 0))
    if length == 0:
        return 1.0
    bits = int(sat.get("overlay", 0))
    code_rate = CA_CHIP_RATE * (1.0 + sat.get("doppler", 0.0) / L1_HZ)
    k = np.arange(count, dtype=np.float64)
    periods = np.floor_divide(np.floor((k - sat.get("delay", 0.0)) / rate * code_rate).astype(np.int64), CA_LENGTH)
    return 1.0 - 2.0 * ((bits >> np.mod(periods, length)) & 1).astype(np.float64)


def cmd_track(args):
    """A band file whose satellites' C/N0 values count the other satellites as noise of density
    C Tc, with an optional overlay per satellite; the truth also goes to a text table, one
    satellite a line."""
    sats = [parse_pairs(text) for text in args.sat or []]
    thermal = interference_free_cn0([sat.get("cn0", 45.0) for sat in sats])
    count = args.samples
    rng = np.random.default_rng(args.seed)
    noise = args.noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    total = noise.copy()
    truths = []
    for sat, cn0 in zip(sats, thermal):
        signal, truth = satellite_signal(dict(sat, cn0=float(cn0)), count, BAND_RATE, args.noise, rng)
        total += signal * overlay_signs(sat, count, BAND_RATE)
        truth["cn0_with_others_dbhz"] = sat.get("cn0", 45.0)
        if sat.get("overlay_length", 0):
            truth["overlay_bits"] = int(sat.get("overlay", 0))
            truth["overlay_length"] = int(sat["overlay_length"])
        truths.append(truth)
    extra, extra_truth = interference(args, count, BAND_RATE, args.noise)
    total = (total + extra) * gain_law(args.gain)
    i_codes = quantize(total.real)
    q_codes = quantize(total.imag)
    saturated = int(np.count_nonzero((i_codes == -8) | (i_codes == 7) | (q_codes == -8) | (q_codes == 7)))
    truth = {
        "kind": "band", "rate_sps": BAND_RATE, "samples": count, "seed": args.seed,
        "gain_word": args.gain, "noise_sigma_levels": args.noise, "satellites": truths,
        "interference": extra_truth, "saturated_samples": saturated,
        "note": "cn0_with_others_dbhz counts the other satellites as noise of density C Tc; "
                "the overlay index of a code period counts periods from the first chip after the delay",
    }
    write(args.out, pack(i_codes, q_codes), truth)
    with open(args.out + ".sats", "w", encoding="ascii") as handle:
        handle.write("# prn cn0_with_others_dbhz doppler_hz delay_samples code_rate_chips_per_s carrier_phase_rad\n")
        for item in truths:
            handle.write(f"{item['prn']} {item['cn0_with_others_dbhz']!r} {item['doppler_hz']!r} "
                         f"{item['delay_samples']!r} {item['code_rate_chips_per_s']!r} "
                         f"{item['carrier_phase_rad']!r}\n")


def sweep_signal(args, count, rate, noise_sigma):
    """Tones whose frequency moves linearly from f0 to f1 between start and stop, then vanish."""
    k = np.arange(count, dtype=np.float64)
    signal = np.zeros(count, dtype=np.complex128)
    truth = []
    for text in args.sweep or []:
        sweep = parse_pairs(text)
        amplitude = np.sqrt(2.0 * noise_sigma ** 2 * 10.0 ** (sweep.get("db", 0.0) / 10.0))
        start = int(sweep.get("start", 0))
        stop = int(sweep.get("stop", count))
        f0 = sweep["f0"]
        f1 = sweep["f1"]
        span = max(stop - start, 1)
        t = np.clip(k - start, 0, span)
        # phase is the integral of the linear frequency law
        cycles = (f0 * t + 0.5 * (f1 - f0) * t * t / span) / rate
        tone = amplitude * np.exp(1j * 2.0 * np.pi * cycles)
        tone[:start] = 0
        tone[stop:] = 0
        signal += tone
        truth.append({"kind": "sweep", "f0_hz": f0, "f1_hz": f1, "db_over_noise": sweep.get("db", 0.0),
                      "amplitude_levels": amplitude, "start": start, "stop": stop})
    return signal, truth


def cmd_analog(args):
    """Band samples before quantization, float32 I and Q levels at gain 32, interleaved."""
    count = args.samples
    rate = BAND_RATE
    rng = np.random.default_rng(args.seed)
    noise = args.noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    total = noise.copy()
    sats = []
    for text in args.sat or []:
        signal, truth = satellite_signal(parse_pairs(text), count, rate, args.noise, rng)
        total += signal
        sats.append(truth)
    tones, tone_truth = interference(args, count, rate, args.noise)
    total += tones
    swept, sweep_truth = sweep_signal(args, count, rate, args.noise)
    total += swept
    data = np.empty(2 * count, dtype=np.float32)
    data[0::2] = total.real
    data[1::2] = total.imag
    truth = {
        "kind": "analog", "rate_sps": rate, "samples": count, "seed": args.seed,
        "format": "float32 I and Q levels at gain word 32, interleaved",
        "noise_sigma_levels": args.noise, "satellites": sats,
        "interference": tone_truth + sweep_truth,
    }
    write(args.out, data, truth)


def cmd_ca(args):
    chips = ca_chips(args.prn)
    sys.stdout.write("".join(str(int(c)) for c in chips) + "\n")


def self_check():
    """Periodic autocorrelation of every C/A code is 1023 at zero lag and -1, 63 or -65 elsewhere."""
    for prn in CA_PHASE_SELECT:
        values = 1 - 2 * ca_chips(prn).astype(np.int64)
        spectrum = np.fft.fft(values)
        correlation = np.rint(np.fft.ifft(spectrum * np.conj(spectrum)).real).astype(np.int64)
        if correlation[0] != CA_LENGTH or not set(correlation[1:].tolist()) <= {-1, 63, -65}:
            raise SystemExit(f"C/A code of satellite {prn} fails the Gold correlation check")
    # the first ten chips of satellite 1 are 1440 in octal, counting a chip of 1 as a one
    first = int("".join(str(int(c)) for c in ca_chips(1)[:10]), 2)
    if first != 0o1440:
        raise SystemExit("C/A code of satellite 1 does not start with 1440 octal")
    print("kg_gen self-check: 32 C/A codes pass")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    sub = parser.add_subparsers(dest="command", required=True)

    def common(p):
        p.add_argument("--out", required=True)
        p.add_argument("--seed", type=int, default=1)
        p.add_argument("--sat", action="append",
                       help="prn=N,cn0=DBHZ,doppler=HZ,delay=SAMPLES[,phase=RAD][,data=1][,bit_offset=P][,flip=P]"
                            "[,start=SAMPLE], or l5=XB_STATE in place of prn for an L5-style code")
        p.add_argument("--replica", action="append",
                       help="of=N,cn0=DBHZ,lag=CHIPS,doppler=HZ[,phase=RAD][,start=SAMPLE][,align=SAMPLE]")
        p.add_argument("--cw", action="append", help="freq=HZ,db=DB[,phase=RAD][,start=S][,stop=S]")
        p.add_argument("--pulse", action="append", help="period=S,width=S[,start=S][,amplitude=LEVELS]")

    band = sub.add_parser("band", help="40.92 Msps front-end samples")
    common(band)
    band.add_argument("--samples", type=int, default=40920)
    band.add_argument("--gain", type=int, default=32, help="6-bit gain word of the front end")
    band.add_argument("--noise", type=float, default=3.07, help="noise sigma at gain 32, level units")
    band.set_defaults(run=cmd_band)

    snap = sub.add_parser("snapshot", help="4.096 or 16.384 Msps snapshot samples")
    common(snap)
    snap.add_argument("--rate", type=int, choices=sorted(SNAPSHOT_RATES), default=4096)
    snap.add_argument("--ms", type=int, default=16)
    snap.add_argument("--noise", type=float, default=5.0, help="noise sigma, level units")
    snap.set_defaults(run=cmd_snapshot)

    track = sub.add_parser("track", help="40.92 Msps samples of several satellites for the tracking loops")
    common(track)
    track.add_argument("--samples", type=int, default=40920)
    track.add_argument("--gain", type=int, default=32, help="6-bit gain word of the front end")
    track.add_argument("--noise", type=float, default=3.07, help="noise sigma at gain 32, level units")
    track.set_defaults(run=cmd_track)

    analog = sub.add_parser("analog", help="40.92 Msps band samples before quantization, for a closed gain loop")
    common(analog)
    analog.add_argument("--samples", type=int, default=40920)
    analog.add_argument("--noise", type=float, default=3.07, help="noise sigma at gain 32, level units")
    analog.add_argument("--sweep", action="append", help="f0=HZ,f1=HZ,db=DB[,start=S][,stop=S]")
    analog.set_defaults(run=cmd_analog)

    ca = sub.add_parser("ca", help="print the C/A chips of a satellite")
    ca.add_argument("--prn", type=int, required=True)
    ca.set_defaults(run=cmd_ca)

    check = sub.add_parser("check", help="check every C/A code against the Gold correlation values")
    check.set_defaults(run=lambda _args: self_check())

    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()
