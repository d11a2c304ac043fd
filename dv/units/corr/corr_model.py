"""Reference model of the correlator engine, written from the correlator section of the
interface document. It follows each channel sample by sample in vectorized segments."""

import math

import numpy as np

MASK32 = (1 << 32) - 1
BLOCK = 2048
TAB_COS = np.array([math.floor(31 * math.cos(2 * math.pi * k / 64) + 0.5) for k in range(64)],
                   dtype=np.int64)
TAB_SIN = np.array([math.floor(31 * math.sin(2 * math.pi * k / 64) + 0.5) for k in range(64)],
                   dtype=np.int64)


def parity(x):
    return bin(x).count("1") & 1


def signed32(x):
    x &= MASK32
    return x - (1 << 32) if x & (1 << 31) else x


class Descriptor:
    """Code descriptor: eight 32-bit words, as laid out in the code descriptor table."""

    def __init__(self, words):
        self.words = list(words)
        w = self.words
        self.kind = w[0] & 1
        self.boc = (w[0] >> 1) & 1
        self.g1_len = ((w[0] >> 4) & 15) + 1
        self.g2_len = ((w[0] >> 8) & 15) + 1
        self.period = (w[0] >> 16) & 0xFFFF
        self.g1_taps = w[1] & 0xFFFF
        self.g1_short = (w[1] >> 16) & 0xFFFF
        self.g2_taps = w[2] & 0xFFFF
        self.g2_short = (w[2] >> 16) & 0xFFFF
        self.g1_init = w[3] & 0xFFFF
        self.g2_init = (w[3] >> 16) & 0xFFFF
        self.g1_mask = w[4] & 0xFFFF
        self.g2_mask = (w[4] >> 16) & 0xFFFF
        self.first = w[5] & 0x3FFF
        self.ovl_bits = w[6] & 0xFFFFF
        self.ovl_len = (w[6] >> 20) & 0x1F

    def chips(self, code_mem):
        """Chip values (0 for +1) of one period."""
        out = np.zeros(self.period, dtype=np.int64)
        if self.kind == 1:
            for j in range(self.period):
                a = (self.first + j) % 16384
                out[j] = (code_mem[a >> 5] >> (a & 31)) & 1
            return out
        lm1 = (1 << self.g1_len) - 1
        lm2 = (1 << self.g2_len) - 1
        s1, s2, c1, c2 = self.g1_init, self.g2_init, 0, 0
        for j in range(self.period):
            out[j] = parity(s1 & self.g1_mask & lm1) ^ parity(s2 & self.g2_mask & lm2)
            c1 += 1
            c2 += 1
            if self.g1_short and c1 == self.g1_short:
                s1, c1 = self.g1_init, 0
            else:
                s1 = ((s1 << 1) | parity(s1 & self.g1_taps & lm1)) & 0xFFFF
            if self.g2_short and c2 == self.g2_short:
                s2, c2 = self.g2_init, 0
            else:
                s2 = ((s2 << 1) | parity(s2 & self.g2_taps & lm2)) & 0xFFFF
        return out

    def valid_start(self, chip):
        return 4 <= self.period <= 10230 and chip < self.period

    def rate_ok(self, rate):
        """A code period of at least one block of samples at this code rate word."""
        return (self.period << 32) >= BLOCK * (rate & 0x7FFFFFFF)


class Band:
    """Samples of one band by band sample index, with the block flag words."""

    def __init__(self, codes_i, codes_q, flags):
        self.i = np.asarray(codes_i, dtype=np.int64)
        self.q = np.asarray(codes_q, dtype=np.int64)
        self.flags = np.asarray(flags, dtype=np.int64)
        nblk = len(self.i) // BLOCK
        self.block_flags = [int(np.bitwise_or.reduce(self.flags[b * BLOCK:(b + 1) * BLOCK]))
                            for b in range(nblk)]
        # blocks with samples that never reached the ring: their values are unknown
        self.vague = set()

    def values(self, start, stop):
        ci = self.i[start:stop]
        cq = self.q[start:stop]
        ci = np.where(ci >= 8, ci - 16, ci)
        cq = np.where(cq >= 8, cq - 16, cq)
        return 2 * ci + 1, 2 * cq + 1


def update_rule(base_code, base_carr, rec):
    """The testbench's tracking stand-in: new rates from the prompt of dump k."""
    pi = rec[8]
    pq = rec[9]
    code = (base_code + ((pi >> 6) & 0x3FF) - 512) & MASK32
    carr = (base_carr + ((pq & 0xFFF) << 3) - 16384) & MASK32
    return code, carr


class Life:
    """One start of a channel until its stop."""

    def __init__(self, chan, band, gen, block, frac, chip, code_rate, carr_phase, carr_rate, code_id,
                 spc_e, spc_v):
        self.chan = chan
        self.band = band
        self.gen = gen
        self.block = block
        self.frac = frac
        self.chip = chip
        self.code_rate = code_rate
        self.carr_phase = carr_phase
        self.carr_rate = carr_rate
        self.code_id = code_id
        self.spc_e = spc_e
        self.spc_v = spc_v
        self.stop_block = None
        self.reconfigs = []
        self.upd_mode = 0
        self.stop_at = None
        self.ovl_phase = 0


def run_life(life, band, desc, code_mem, horizon, latch_samples):
    """Dumps and latches of one life up to sample horizon (exclusive).

    Returns (dumps, latches, stop_block_by_request). Each dump is a list of 16 words. The
    counts K of the dumps that hold a sample of a vague block of the band are left in
    life.vague_k."""
    period = desc.period
    seq = desc.chips(code_mem)
    ovl = [(desc.ovl_bits >> k) & 1 for k in range(max(desc.ovl_len, 1))]
    length = period << 32
    # the period of the start chip has overlay index ovl_phase, taken as 0 from the length on
    first = life.ovl_phase if life.ovl_phase < desc.ovl_len else 0

    def chip_of(jidx):
        p = np.floor_divide(jidx, period)
        j = jidx - p * period
        c = seq[j]
        if desc.ovl_len:
            o = np.array(ovl, dtype=np.int64)[np.mod(p + first, desc.ovl_len)]
            c = c ^ o
        return c

    e_sp = min(life.spc_e, 24)
    v_sp = min(life.spc_v, 24)
    offsets = [v_sp, e_sp, 0, -e_sp, -v_sp]

    s = life.block * BLOCK
    end = horizon
    if life.stop_block is not None:
        end = min(end, life.stop_block * BLOCK)
    phi = (life.chip << 32) | life.frac
    acc = (life.carr_phase & MASK32)
    code_word = life.code_rate
    carr_word = life.carr_rate
    periods = 0
    spc = offsets
    accs = np.zeros(10, dtype=np.int64)
    dflags = 0
    pending = []
    late_store = None
    dumps = []
    latches = {}
    stop_req_block = None
    reconfigs = sorted(life.reconfigs)
    rec_idx = 0
    in_force_code = code_word
    in_force_carr = carr_word
    life.vague_k = set()
    vague = False

    while s < end:
        r = code_word & 0x7FFFFFFF
        rho = signed32(carr_word)
        target = (periods + 1) * length
        next_epoch = s + (-(-(target - phi) // r)) if r else end + 1
        next_cfg = reconfigs[rec_idx][0] * BLOCK if rec_idx < len(reconfigs) else end + 1
        seg_end = min(next_epoch, next_cfg, end, (s // BLOCK + 1) * BLOCK)
        n = seg_end - s
        k = np.arange(n, dtype=np.int64)
        phis = phi + k * r
        carrs = acc + k * rho
        vi, vq = band.values(s, seg_end)
        idx = np.mod(np.right_shift(np.bitwise_and(carrs, MASK32) + (1 << 25), 26), 64)
        cos = TAB_COS[idx]
        sin = TAB_SIN[idx]
        wi = vi * cos + vq * sin
        wq = vq * cos - vi * sin
        for t, d in enumerate(spc):
            tap = phis + (d << 28)
            jidx = np.right_shift(tap, 32)
            chip = chip_of(jidx)
            if desc.boc:
                chip = chip ^ (np.right_shift(np.bitwise_and(tap, MASK32), 31) & 1)
            sign = 1 - 2 * chip
            accs[2 * t] += int(np.sum(sign * wi))
            accs[2 * t + 1] += int(np.sum(sign * wq))
        dflags |= band.block_flags[s // BLOCK]
        vague = vague or (s // BLOCK) in band.vague
        for ls in latch_samples:
            if s <= ls < seg_end:
                ph = int(phis[ls - s]) - periods * length
                latches[ls] = (ph, int(carrs[ls - s]) & ((1 << 64) - 1), code_word, carr_word,
                               periods & MASK32)
        phi += n * r
        acc += n * rho
        s = seg_end
        in_force_code, in_force_carr = code_word, carr_word
        if s >= end:
            break

        if s == next_epoch:
            periods += 1
            rec = [0] * 16
            late_flag = 0
            due = [u for u in pending if u[0] == periods]
            if due:
                late_flag = due[0][3]
            rec[0] = (2 | (life.chan << 8) | (life.band << 14) | (life.gen << 16) | (dflags << 24)
                      | (late_flag << 29))
            rec[1] = periods & MASK32
            rec[2] = (s // BLOCK) & MASK32
            rec[3] = s % BLOCK
            for t in range(10):
                rec[4 + t] = int(accs[t]) & MASK32
            rec[14] = in_force_code
            rec[15] = in_force_carr
            dumps.append(rec)
            if vague:
                life.vague_k.add(periods)
            vague = False
            accs[:] = 0
            dflags = 0
            if life.stop_at is not None and periods == life.stop_at:
                stop_req_block = s // BLOCK + 1
                end = min(end, stop_req_block * BLOCK)
            if life.upd_mode == 0:
                code, carr = update_rule(life.code_rate, life.carr_rate, rec)
                pending.append((periods + 1, code, carr, 0))
            elif life.upd_mode == 1:
                if late_store is not None:
                    code, carr = update_rule(life.code_rate, life.carr_rate, late_store)
                    pending.append((periods + 1, code, carr, 1))
                late_store = rec
        if rec_idx < len(reconfigs) and s == reconfigs[rec_idx][0] * BLOCK:
            _, code_word, carr_word, e_new, v_new = reconfigs[rec_idx]
            spc = [min(v_new, 24), min(e_new, 24), 0, -min(e_new, 24), -min(v_new, 24)]
            rec_idx += 1
        if s == next_epoch:
            due = [u for u in pending if u[0] == periods]
            if due:
                _, code_word, carr_word, _ = due[0]
            pending = [u for u in pending if u[0] != periods]
    return dumps, latches, stop_req_block
