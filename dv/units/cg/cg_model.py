"""Models of the code generator, written from the code descriptor and code generator sections
of the interface, and independent reference codes built from plain shift registers."""
import numpy as np

# standard G2 phase-select stages of the C/A code, PRN 1 to 32
CA_PHASE_SELECT = [
    (2, 6), (3, 7), (4, 8), (5, 9), (1, 9), (2, 10), (1, 8), (2, 9), (3, 10), (2, 3), (3, 4),
    (5, 6), (6, 7), (7, 8), (8, 9), (9, 10), (1, 4), (2, 5), (3, 6), (4, 7), (5, 8), (6, 9),
    (1, 3), (4, 6), (5, 7), (6, 8), (7, 9), (8, 10), (1, 6), (2, 7), (3, 8), (4, 9),
]
PERIOD_MAX = 10230


def shift_register(stages, feedback_taps, outputs, count, reload_after=None):
    """A register of stages 1..n as a list; returns the output bit before each shift."""
    initial = list(stages)
    reg = list(stages)
    out = []
    since = 0
    for _ in range(count):
        bit = 0
        for stage in outputs:
            bit ^= reg[stage - 1]
        out.append(bit)
        feedback = 0
        for stage in feedback_taps:
            feedback ^= reg[stage - 1]
        reg = [feedback] + reg[:-1]
        since += 1
        if reload_after and since == reload_after:
            reg = list(initial)
            since = 0
    return np.array(out, dtype=np.int64)


def ca_code(prn):
    g1 = shift_register([1] * 10, (3, 10), (10,), 1023)
    g2 = shift_register([1] * 10, (2, 3, 6, 8, 9, 10), CA_PHASE_SELECT[prn - 1], 1023)
    return g1 ^ g2


def l5_code(xb_initial):
    """xb_initial lists stages 1..13 of XB."""
    xa = shift_register([1] * 13, (9, 10, 12, 13), (13,), 10230, reload_after=8190)
    xb = shift_register(list(xb_initial), (1, 3, 4, 6, 7, 8, 12, 13), (13,), 10230)
    return xa ^ xb


def mask_of(stages):
    value = 0
    for stage in stages:
        value |= 1 << (stage - 1)
    return value


def descriptor(kind=0, boc=0, period=1023, g1=None, g2=None, first=0, overlay=0, overlay_len=0):
    """Eight words; g1 and g2 are dicts of length, taps, short, init, mask."""
    g1 = g1 or {"length": 1, "taps": 0, "short": 0, "init": 0, "mask": 0}
    g2 = g2 or {"length": 1, "taps": 0, "short": 0, "init": 0, "mask": 0}
    words = [0] * 8
    words[0] = kind | (boc << 1) | ((g1["length"] - 1) << 4) | ((g2["length"] - 1) << 8) | (
        (period & 0xFFFF) << 16)
    words[1] = g1["taps"] | (g1["short"] << 16)
    words[2] = g2["taps"] | (g2["short"] << 16)
    words[3] = g1["init"] | (g2["init"] << 16)
    words[4] = g1["mask"] | (g2["mask"] << 16)
    words[5] = first
    words[6] = overlay | (overlay_len << 20)
    return words


def field(words, word, low, width):
    return (words[word] >> low) & ((1 << width) - 1)


def lfsr_chips(length, taps, short, init, out_mask, period):
    keep = (1 << length) - 1
    taps &= keep
    out_mask &= keep
    state = init
    count = 0
    out = []
    for _ in range(period):
        out.append(bin(state & out_mask).count("1") & 1)
        feedback = bin(state & taps).count("1") & 1
        count += 1
        if short and count == short:
            state = init
            count = 0
        else:
            state = ((state << 1) | feedback) & 0xFFFF
    return np.array(out, dtype=np.int64)


def effective_period(words):
    period = field(words, 0, 16, 16)
    return 1 if period == 0 else min(period, PERIOD_MAX)


def descriptor_chips(words, codemem_bits):
    period = effective_period(words)
    if field(words, 0, 0, 1):
        first = field(words, 5, 0, 14)
        return np.array([codemem_bits[(first + n) % 16384] for n in range(period)],
                        dtype=np.int64)
    a = lfsr_chips(field(words, 0, 4, 4) + 1, field(words, 1, 0, 16), field(words, 1, 16, 16),
                   field(words, 3, 0, 16), field(words, 4, 0, 16), period)
    b = lfsr_chips(field(words, 0, 8, 4) + 1, field(words, 2, 0, 16), field(words, 2, 16, 16),
                   field(words, 3, 16, 16), field(words, 4, 16, 16), period)
    return a ^ b


def acquisition_samples(words, chips, rate, phase, count):
    """Sample values k = 0 .. count-1 by the rule X(k) = W + F/2^32 + k L / N."""
    period = effective_period(words)
    log2n = 14 if rate else 12
    whole = (phase >> 32) & 0xFFFF
    fraction = phase & 0xFFFFFFFF
    if whole >= period:
        whole = 0
    boc = field(words, 0, 1, 1)
    overlay = field(words, 6, 0, 20)
    overlay_len = field(words, 6, 20, 5)
    values = np.zeros(count, dtype=np.int64)
    # X(k) in units of 2^-(32 + log2n) chips, exact
    start = (whole << (32 + log2n)) + (fraction << log2n)
    step = period << 32
    for k in range(count):
        x = start + k * step
        chip_position = x >> (32 + log2n)
        p = chip_position // period
        index = chip_position - p * period
        half = (x >> (31 + log2n)) & 1
        value = int(chips[index])
        if overlay_len:
            value ^= (overlay >> (p % overlay_len)) & 1
        value ^= boc & half
        values[k] = value
    return values


def periodic_autocorrelation(chips):
    signs = 1 - 2 * np.asarray(chips, dtype=np.int64)
    spectrum = np.fft.fft(signs)
    return np.rint(np.real(np.fft.ifft(spectrum * np.conj(spectrum)))).astype(np.int64)
