#!/usr/bin/env python3
"""Correlator engine unit tests: writes the stimulus of a test case and checks the
testbench log against the reference model.

usage: corr_test.py gen TEST DIR [--build large|small] [--seed N]
       corr_test.py check TEST DIR
"""

import argparse
from collections import Counter
import json
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import corr_model as cm  # noqa: E402

SLOT0 = 100
SLOT = 11
BLOCK = 2048
BLOCK_CYCLES = BLOCK * SLOT
BUILDS = {"large": (2, 64, 4), "small": (1, 16, 1)}
OP_START, OP_STOP, OP_RECONFIG = 1, 2, 3
EVENT_KINDS = {"W": 1, "R": 2, "HO": 3, "HOW": 4, "UPD": 5, "EPOCH": 6, "MODE": 7, "READY": 8,
               "DESC": 9, "RESET": 10, "RESETBAND": 11, "HOLD": 12, "GEN": 13,
               "HOLDW": 14, "WR": 15}


def block_done_cycle(block):
    """Cycle at which the last sample of a block reaches the ring (no breaks)."""
    return SLOT0 + SLOT * (block * BLOCK + BLOCK - 1) + 2


class Case:
    def __init__(self, name, build, seed):
        self.name = name
        self.build = build
        self.nb, self.nch, self.nlane = BUILDS[build]
        self.rng = random.Random(seed)
        self.nrng = np.random.default_rng(seed)
        self.events = []
        self.descs = [[0] * 8 for _ in range(64)]
        self.code_mem = [self.rng.getrandbits(32) for _ in range(512)]
        self.lives = []
        self.gen = [0] * 64
        self.blocks = 0
        self.slots = [[] for _ in range(self.nb)]
        self.expect = []
        self.epochs = []
        self.ready = 70
        self.timeline = [0] * self.nb
        self.era = 0
        self.dead = [None] * self.nb
        self.reset_slot = [None] * self.nb

    # stimulus pieces
    def noise_band(self, band, blocks, flag_blocks=()):
        n = blocks * BLOCK
        i = self.nrng.integers(0, 16, n)
        q = self.nrng.integers(0, 16, n)
        f = np.zeros(n, dtype=np.int64)
        for blk, bit in flag_blocks:
            f[blk * BLOCK + self.rng.randrange(BLOCK)] |= 1 << bit
        slots = [(1 << 15) | (int(f[k]) << 8) | (int(q[k]) << 4) | int(i[k]) for k in range(n)]
        self.slots[band] = slots
        self.blocks = max(self.blocks, blocks)

    def lfsr_desc(self, index, period, boc=0, short=False, overlay=0):
        g1len = self.rng.randrange(4, 16)
        g2len = self.rng.randrange(4, 16)
        w = [0] * 8
        w[0] = (period << 16) | ((g2len - 1) << 8) | ((g1len - 1) << 4) | (boc << 1)
        w[1] = self.rng.getrandbits(16) | ((self.rng.randrange(3, 60) if short else 0) << 16)
        w[2] = self.rng.getrandbits(16)
        w[3] = self.rng.getrandbits(32) | 1
        w[4] = self.rng.getrandbits(32)
        if overlay:
            w[6] = (overlay << 20) | self.rng.getrandbits(20)
        self.descs[index] = w

    def ca_desc(self, index):
        w = [0] * 8
        w[0] = (1023 << 16) | (9 << 8) | (9 << 4)
        w[1] = 0x0204
        w[2] = 0x03A6
        w[3] = 0x03FF03FF
        w[4] = (0x0022 << 16) | 0x0200
        self.descs[index] = w

    def mem_desc(self, index, period, overlay=0):
        w = [0] * 8
        w[0] = (period << 16) | 1
        w[5] = self.rng.randrange(16384)
        if overlay:
            w[6] = (overlay << 20) | self.rng.getrandbits(20)
        self.descs[index] = w

    def ev(self, cycle, kind, *args):
        self.events.append((cycle, len(self.events), kind, args))

    def host_cmd(self, cycle, chan, op, band, block, code_id=0, frac=0, chip=0, code_rate=0,
                 carr_phase=0, carr_rate=0, aiding=0, spc_e=8, spc_v=16, timeline=None,
                 ovl_phase=0):
        tl = self.timeline[band] if timeline is None else timeline
        regs = [(0x000, frac), (0x004, chip), (0x008, code_rate), (0x00C, carr_phase),
                (0x010, carr_rate), (0x014, aiding), (0x018, block & 0xFFFFFFFF),
                (0x01C, block >> 32),
                (0x020, code_id | (band << 8) | (ovl_phase << 10) | (spc_e << 16) | (spc_v << 24)),
                (0x024, tl), (0x028, chan | (op << 8))]
        for a, v in regs:
            self.ev(cycle, "W", a, v)

    def start(self, cycle, chan, band, block, code_id, code_rate, carr_rate, chip=None, frac=None,
              carr_phase=None, spc_e=8, spc_v=16, mode=0, stop_at=None, ovl_phase=0):
        period = cm.Descriptor(self.descs[code_id]).period
        chip = self.rng.randrange(period) if chip is None else chip
        frac = self.rng.getrandbits(32) if frac is None else frac
        carr_phase = self.rng.getrandbits(32) if carr_phase is None else carr_phase
        self.host_cmd(cycle, chan, OP_START, band, block, code_id, frac, chip, code_rate,
                      carr_phase, carr_rate, 0x1234, spc_e, spc_v, ovl_phase=ovl_phase)
        self.set_mode(cycle, chan, mode, stop_at)
        self.gen[chan] += 1
        life = cm.Life(chan, band, self.gen[chan] & 0xFF, block, frac, chip, code_rate, carr_phase,
                       carr_rate, code_id, spc_e, spc_v)
        life.upd_mode = mode
        life.stop_at = stop_at
        life.ovl_phase = ovl_phase
        life.aiding = 0x1234
        life.timeline = self.timeline[band]
        life.era = self.era
        self.lives.append(life)
        return life

    def set_mode(self, cycle, chan, mode, stop_at=None):
        self.ev(cycle, "MODE", chan, mode, 0xFFFFFFFF if stop_at is None else stop_at)

    def stop(self, cycle, life, block):
        self.host_cmd(cycle, life.chan, OP_STOP, life.band, block)
        life.stop_block = block
        self.gen[life.chan] += 1

    def handoff(self, cycle, chan, band, block, code_id, code_rate, carr_rate, gen=0, check=0,
                timeline=None, chip=None, frac=None, carr_phase=None, kind="HO", reg=(0, 0),
                accept=True, spc=(8, 16), aiding=0):
        period = cm.Descriptor(self.descs[code_id]).period
        chip = self.rng.randrange(period) if chip is None else chip
        frac = self.rng.getrandbits(32) if frac is None else frac
        carr_phase = self.rng.getrandbits(32) if carr_phase is None else carr_phase
        tl = self.timeline[band] if timeline is None else timeline
        self.ev(cycle, kind, chan, gen, check, band, code_id, tl, block, (chip << 32) | frac,
                code_rate, carr_phase, carr_rate, reg[0], reg[1])
        if not accept:
            return None
        self.gen[chan] += 1
        life = cm.Life(chan, band, self.gen[chan] & 0xFF, block, frac, chip, code_rate, carr_phase,
                       carr_rate, code_id, spc[0], spc[1])
        life.aiding = aiding
        life.timeline = self.timeline[band]
        life.era = self.era
        self.lives.append(life)
        return life

    def band_reset(self, band, slot, length):
        for k in range(slot, slot + length):
            self.slots[band][k] = 1 << 14
        self.reset_slot[band] = (slot, length)

    def expect_read(self, cycle, addr, value, mask=0xFFFFFFFF):
        self.ev(cycle, "R", addr)
        self.expect.append(("RB", addr, value, mask))

    def epoch(self, cycle, indices):
        idx = list(indices) + [0] * (2 - len(indices))
        self.ev(cycle, "EPOCH", idx[0], idx[1])
        self.epochs.append((cycle, idx))

    def write(self, d):
        os.makedirs(d, exist_ok=True)
        with open(os.path.join(d, "desc.hex"), "w") as f:
            for w in self.descs:
                f.write("%064x\n" % sum(v << (32 * k) for k, v in enumerate(w)))
        with open(os.path.join(d, "codemem.hex"), "w") as f:
            for w in self.code_mem:
                f.write("%08x\n" % w)
        for b in range(self.nb):
            with open(os.path.join(d, "band%d.hex" % b), "w") as f:
                f.write("\n".join("%04x" % s for s in self.slots[b]) + "\n")
        with open(os.path.join(d, "events.txt"), "w") as f:
            for cycle, _, kind, args in sorted(self.events):
                f.write("%d %s %s\n" % (cycle, kind, " ".join("%x" % a for a in args)))
        # the testbench reads the same events as sixteen 64-bit words each
        with open(os.path.join(d, "events.hex"), "w") as f:
            for cycle, _, kind, args in sorted(self.events):
                words = [cycle, EVENT_KINDS[kind]] + [a & ((1 << 64) - 1) for a in args]
                words += [0] * (16 - len(words))
                f.write("".join("%016x\n" % w for w in words))
        end = SLOT0 + SLOT * max(len(s) for s in self.slots) + 4 * BLOCK_CYCLES // 2
        end = getattr(self, "end_cycle", None) or end
        self.end = end
        with open(os.path.join(d, "args.txt"), "w") as f:
            f.write("+end=%d +ready=%d +events=%d %s%s\n" % (end, self.ready, len(self.events), " ".join(
                "+len%d=%d" % (b, len(self.slots[b])) for b in range(self.nb)),
                " +real_cg" if getattr(self, "real_cg", False) else ""))
        scen = {
            "name": self.name, "build": self.build, "end": end,
            "descs": self.descs, "code_mem": self.code_mem, "slots": self.slots,
            "lives": [life.__dict__ for life in self.lives], "resets": self.reset_slot,
            "ho": getattr(self, "ho_expect", []), "rb_err": getattr(self, "rb_err_expect", None),
            "same": getattr(self, "same", None), "switch": getattr(self, "switch", False),
            "overload": getattr(self, "overload", False), "race": getattr(self, "race", None),
            "epochs": self.epochs, "expect": self.expect,
            "ignored": getattr(self, "ignored", None), "stall": getattr(self, "stall", None),
            "real_cg": getattr(self, "real_cg", False),
            "vague_count": getattr(self, "vague_count", None),
            "band_events": getattr(self, "band_events", None),
            "no_deadline": getattr(self, "no_deadline", False),
            "first_round": getattr(self, "first_round", None),
            "restarts": getattr(self, "restarts", None),
            "sweep": getattr(self, "sweep", None),
            "scope": getattr(self, "scope", None),
            "scope_reads": getattr(self, "scope_reads", None),
            "scope_bands": getattr(self, "scope_bands", None),
            "epoch_timelines": getattr(self, "epoch_timelines", None),
            "sticky": getattr(self, "sticky", None),
            "hold": getattr(self, "hold", None),
        }
        with open(os.path.join(d, "case.json"), "w") as f:
            json.dump(scen, f)


# test cases

def case_basic(c):
    c.noise_band(0, 14, [(3, 1), (5, 0)])
    if c.nb > 1:
        c.noise_band(1, 14)
    c.ca_desc(1)
    c.lfsr_desc(2, 150, boc=1, short=True)
    c.mem_desc(3, 300, overlay=5)
    c.lfsr_desc(4, 100, overlay=3)
    c.start(200, 0, 0, 1, 2, 107374182, 104960, spc_e=8, spc_v=20)
    c.start(400, 1, 0, 2, 3, 2 * 107374182, -50000 & 0xFFFFFFFF)
    c.start(600, 2, 0, 1, 1, 107374182, 300000, chip=1, spc_e=30)
    c.start(800, 3, c.nb - 1, 2, 4, 52000000, 1000, chip=0, mode=1)
    # the fastest code rate, a shift every pair; and a rate word with bit 31 set, which is ignored
    c.lfsr_desc(5, 1100, boc=1)
    c.start(1000, 4, 0, 2, 5, 0x7FFFFF00, 777, mode=2)
    c.set_mode(1000, 4, 2)
    c.mem_desc(6, 130, overlay=25)
    c.start(1200, 5, 0, 2, 6, 0x80000000 | 107374182, 2000)
    # band status registers, an undefined offset and a band beyond the build
    c.expect_read(block_done_cycle(9) + 2000, 0x080, 10)
    c.ev(block_done_cycle(9) + 2100, "R", 0x0FC)
    c.rb_err_expect = [(0x0FC, 0)]
    if c.nb == 1:
        c.ev(block_done_cycle(9) + 2200, "R", 0x084)
        c.rb_err_expect.append((0x084, 0))


def random_code(c, index, rate):
    """A random descriptor whose period spans at least 2,100 samples at the rate."""
    min_period = max(4, -(-2100 * rate // (1 << 32)) + 1)
    period = c.rng.randrange(min_period, min_period + 400)
    kind = c.rng.randrange(4)
    if kind == 0:
        c.mem_desc(index, period, overlay=c.rng.choice([0, 0, 4, 10]))
    else:
        c.lfsr_desc(index, period, boc=c.rng.randrange(2), short=c.rng.randrange(2),
                    overlay=c.rng.choice([0, 0, 3, 20]))


def case_stress(c):
    """Every channel of the build on both bands, with random starts, stops, restarts,
    reconfigurations and tracking stop requests."""
    blocks = 24
    for b in range(c.nb):
        c.noise_band(b, blocks, [(c.rng.randrange(blocks), c.rng.randrange(4)) for _ in range(6)])
    rates = {}
    for d in range(1, 40):
        rates[d] = c.rng.choice([c.rng.randrange(60000000, 200000000), 1073741824,
                                 c.rng.randrange(200000000, 900000000)])
        random_code(c, d, rates[d])
    for ch in range(c.nch):
        band = c.rng.randrange(c.nb)
        block = c.rng.randrange(1, 6)
        code_id = c.rng.randrange(1, 40)
        mode = c.rng.choice([0, 0, 0, 1, 2])
        stop_at = c.rng.choice([None, None, None, None, 3]) if mode == 0 else None
        life = c.start(block_done_cycle(block - 1) - 3000 + 40 * ch, ch, band, block, code_id,
                       rates[code_id], c.rng.getrandbits(20) - (1 << 19) & 0xFFFFFFFF,
                       spc_e=c.rng.randrange(0, 26), spc_v=c.rng.randrange(0, 26), mode=mode,
                       stop_at=stop_at)
        if mode == 2:
            c.set_mode(0, ch, 2)
        if stop_at is not None:
            continue
        what = c.rng.randrange(5)
        b2 = c.rng.randrange(block + 3, blocks - 6)
        t2 = block_done_cycle(b2 - 2) + 500 + 40 * ch
        if what == 0:
            c.stop(t2, life, b2)
            if c.rng.randrange(2):
                # the stop holds the slot until the lane applies it at block b2
                b3 = b2 + 3
                c.start(block_done_cycle(b2 + 1) + 2000 + 40 * ch, ch, band, b3, code_id,
                        rates[code_id], c.rng.getrandbits(16), mode=0)
        elif what == 1:
            code = rates[code_id] + c.rng.randrange(-5000, 5000)
            carr = c.rng.getrandbits(18)
            e, v = c.rng.randrange(0, 26), c.rng.randrange(0, 26)
            c.host_cmd(t2, ch, OP_RECONFIG, band, b2, code_id, code_rate=code, carr_rate=carr,
                       spc_e=e, spc_v=v)
            life.reconfigs.append((b2, code, carr, e, v))


def case_epoch(c):
    """Epochs at block boundaries, at pair boundaries, within the epoch hold after the
    block completes, and too late; a channel stopped at the epoch block and one started a
    block later."""
    blocks = 18
    for b in range(c.nb):
        c.noise_band(b, blocks)
    for d in range(1, 9):
        rate = c.rng.randrange(60000000, 300000000)
        random_code(c, d, rate)
        c.rates = getattr(c, "rates", {})
        c.rates[d] = rate
    lives = []
    for ch in range(12):
        band = ch % c.nb
        d = 1 + ch % 8
        lives.append(c.start(300 + 60 * ch, ch, band, 1 + ch % 3, d, c.rates[d],
                             c.rng.getrandbits(20), mode=c.rng.choice([0, 1, 2])))
    last = c.nb - 1
    # boundaries, fired a block ahead
    c.epoch(block_done_cycle(4) + 1000, [5 * BLOCK + 2047, 5 * BLOCK])
    # pair boundaries
    c.epoch(block_done_cycle(6) + 1000, [7 * BLOCK + 1, 7 * BLOCK + 2046])
    # within the epoch hold after the block completed
    c.epoch(block_done_cycle(9) + 6, [9 * BLOCK + 1000, 9 * BLOCK + 2047])
    # a stop at the epoch block and a start one block later
    c.stop(block_done_cycle(10) + 3000, lives[0], 12)
    c.start(block_done_cycle(10) + 4000, 12, 0, 13, 1, c.rates[1], 5000)
    c.start(block_done_cycle(10) + 5000, 13, last, 12, 2, c.rates[2], 7000, chip=3)
    c.epoch(block_done_cycle(11) + 1000, [12 * BLOCK + 600, 12 * BLOCK + 11])
    # too late: the block completed long before
    c.epoch(block_done_cycle(14) + 400, [14 * BLOCK + 5, 14 * BLOCK + 5])


def some_codes(c, count):
    c.rates = {}
    for d in range(1, count + 1):
        c.rates[d] = c.rng.randrange(60000000, 300000000)
        random_code(c, d, c.rates[d])


def case_meet(c):
    """Handoff, host command and tracking update on one channel in one block, and the
    handoff refusals."""
    for b in range(c.nb):
        c.noise_band(b, 16)
    some_codes(c, 6)
    c.ho_expect = []
    c.rb_err_expect = []
    life5 = c.start(300, 5, 0, 1, 1, c.rates[1], 20000, mode=2)
    c.set_mode(300, 5, 2)
    c.start(400, 6, 0, 1, 2, c.rates[2], 30000)
    c.start(500, 7, c.nb - 1, 1, 3, c.rates[3], 40000)
    # block 5: the handoff and a host stop in the same cycle, the handoff is taken first
    t = block_done_cycle(4) + 3000
    for a, v in [(0x018, 7), (0x01C, 0), (0x020, 0), (0x024, 0)]:
        c.ev(t - 100, "W", a, v)
    c.handoff(t, 5, 0, 7, 4, c.rates[4], 12345, gen=1, check=1, kind="HOW",
              reg=(0x028, 5 | (OP_STOP << 8)), spc=(8, 16))
    c.ho_expect.append(1)
    c.rb_err_expect.append((0x028, 5 | (OP_STOP << 8)))
    # a restart replaces the channel's run without a stop notice
    life5.stop_block = 7
    life5.silent = True
    # the same block: a tracking update of the old generation, due after the restart
    c.ev(t + 200, "UPD", 5, 1, 1000, c.rates[1] + 77, 999, 0)
    # block 9: the host first, then a handoff for the same channel, refused as busy
    t = block_done_cycle(8) + 3000
    c.host_cmd(t, 6, OP_RECONFIG, 0, 11, code_rate=c.rates[2] + 1000, carr_rate=31000, spc_e=4,
               spc_v=12)
    [life for life in c.lives if life.chan == 6][0].reconfigs.append((11, c.rates[2] + 1000, 31000,
                                                                       4, 12))
    c.handoff(t, 6, 0, 11, 2, c.rates[2], 1, gen=1, check=1, accept=False)
    c.ho_expect.append(2)
    # refusals of an idle channel: generation, then timeline
    c.handoff(t + 200, 8, 0, 11, 2, c.rates[2], 1, gen=5, check=1, accept=False)
    c.ho_expect.append(4)
    c.handoff(t + 300, 8, 0, 11, 2, c.rates[2], 1, gen=0, check=1, timeline=3, accept=False)
    c.ho_expect.append(3)
    # accepted with the handoff defaults of the band
    c.ev(t + 350, "W", 0x040, (6 << 16) | (20 << 24))
    c.ev(t + 350, "W", 0x048, 0x5555)
    c.handoff(t + 400, 8, 0, 11, 5, c.rates[5], 777, gen=0, check=1, spc=(6, 20), aiding=0x5555)
    c.ho_expect.append(1)
    # a stale-generation update for a running channel changes nothing
    c.ev(t + 500, "UPD", 7, 9, 3, 5, 5, 1)
    # a tracking stop while a handoff start for a later block waits in the slot: the channel
    # stops, stays scheduled, and starts again at the handoff's block
    c.start(360, 9, 0, 1, 6, c.rates[6], 6000, mode=0, stop_at=2)
    c.gen[9] += 1
    c.handoff(block_done_cycle(1) + 9000, 9, 0, 14, 6, c.rates[6], 9000, chip=5)
    c.ho_expect.insert(0, 1)
    c.expect_read(block_done_cycle(13), 0x100 + 8 * 5, (2 << 16) | 3, 0x00FF000F)
    c.expect_read(block_done_cycle(13), 0x100 + 8 * 8, (1 << 16) | 3, 0x00FF000F)


def case_missed(c):
    """Commands for blocks already past, and a band reset with a start, a reconfigure and a
    stop pending for a block about 50 blocks ahead."""
    for b in range(c.nb):
        c.noise_band(b, 20)
    some_codes(c, 6)
    c.ho_expect = []
    c.rb_err_expect = []
    last = c.nb - 1
    c.start(300, 1, 0, 1, 1, c.rates[1], 1000)
    life2 = c.start(400, 2, last, 1, 2, c.rates[2], 2000)
    life9 = c.start(500, 9, last, 1, 1, c.rates[1], 3000)
    life10 = c.start(600, 10, last, 1, 2, c.rates[2], 4000)
    # a start for a block already past, by the host and by a handoff
    c.host_cmd(block_done_cycle(6) + 100, 3, OP_START, 0, 1, 3, code_rate=c.rates[3])
    c.handoff(block_done_cycle(7) + 100, 3, 0, 2, 3, c.rates[3], 1, accept=False)
    c.ho_expect.append(1)
    # a stop for a block the channel has passed: it keeps running
    c.host_cmd(block_done_cycle(8) + 100, 1, OP_STOP, 0, 3)
    c.expect_read(block_done_cycle(8) + 2000, 0x068, 3)
    c.expect_read(block_done_cycle(8) + 2000, 0x100 + 8 * 3, 1 << 10, 0x0000FF1F)
    # a start, a reconfigure and a stop pending on the band when it is reset: each is cleared
    # as missed, and the running channels stop with the band-reset and slip bits
    c.host_cmd(block_done_cycle(9) + 100, 4, OP_START, last, 60, 4, code_rate=c.rates[4])
    c.expect_read(block_done_cycle(9) + 400, 0x100 + 8 * 4, 0x5, 0x0000FF1F)
    c.host_cmd(block_done_cycle(9) + 600, 9, OP_RECONFIG, last, 60, code_rate=c.rates[1],
               carr_rate=3100)
    c.host_cmd(block_done_cycle(9) + 900, 10, OP_STOP, last, 60)
    c.expect_read(block_done_cycle(9) + 1200, 0x100 + 8 * 9, 0x7, 0x00001F07)
    c.expect_read(block_done_cycle(9) + 1200, 0x100 + 8 * 10, 0x7, 0x00001F07)
    reset_slot = (block_done_cycle(10) + 5000 - SLOT0) // SLOT
    c.band_reset(last, reset_slot, 60)
    for life in (life2, life9, life10):
        life.stop_block = 11
        life.forced = True
    if last == 0:
        life1 = [life for life in c.lives if life.chan == 1][0]
        life1.stop_block = 11
        life1.forced = True
    c.timeline[last] = 1
    t = SLOT0 + SLOT * (reset_slot + 60) + 3000
    c.expect_read(t, 0x068, 6)
    c.expect_read(t, 0x100 + 8 * 2, (1 << 11) | (1 << 12) | (2 << 16), 0x00FF1F07)
    c.expect_read(t, 0x100 + 8 * 4, 1 << 10, 0x00000407)
    for chan in (9, 10):
        c.expect_read(t, 0x100 + 8 * chan, (1 << 10) | (1 << 11) | (1 << 12) | (2 << 16),
                      0x00FF1F07)
    # after the reset: a start on the new timeline, a stale host start and a stale handoff
    c.start(t + 100, 5, last, 2, 5, c.rates[5], 5000)
    c.host_cmd(t + 200, 6, OP_START, last, 3, 5, code_rate=c.rates[5], timeline=0)
    c.handoff(t + 300, 6, last, 3, 5, c.rates[5], 1, timeline=0, accept=False)
    c.ho_expect.append(3)
    # a start whose whole chips are not below the period: started, then stopped at once
    period = cm.Descriptor(c.descs[6]).period
    origin = SLOT0 + SLOT * (reset_slot + 60) if last == 0 else SLOT0
    bad = c.start(t + 400, 7, 0, (t - origin) // BLOCK_CYCLES + 3, 6, c.rates[6], 1,
                  chip=period + 5)
    bad.stop_block = bad.block
    bad.forced = True
    c.expect_read(t + 100000, 0x068, 8)
    # the sticky bits clear by a write of ones
    c.ev(t + 101000, "W", 0x100 + 8 * 3, 0x1F00)
    c.expect_read(t + 101100, 0x100 + 8 * 3, 0, 0x1F00)
    c.expect_read(t + 100000, 0x100 + 8 * 7, (1 << 10) | (2 << 16), 0x00FF0403)


def case_dead(c):
    """A band that stops delivering samples during an epoch collection."""
    c.noise_band(0, 14)
    c.noise_band(1, 14)
    c.slots[1] = c.slots[1][:7 * BLOCK]
    some_codes(c, 8)
    c.ev(150, "W", 0x050, 4000)
    for ch in range(8):
        c.start(300 + 60 * ch, ch, ch // 4, 1, 1 + ch, c.rates[1 + ch], 1000 * ch)
    # band 1 dies while its block is awaited
    c.epoch(block_done_cycle(6) - 500, [6 * BLOCK + 300, 7 * BLOCK + 300])
    # and is already dead at the next epoch
    c.epoch(block_done_cycle(8) + 1000, [9 * BLOCK + 5, 9 * BLOCK + 5])
    c.expect_read(block_done_cycle(9) + 2000, 0x088, 0x8, 0xF)


def case_reset(c):
    """A core reset in mid-traffic, then new starts."""
    for b in range(c.nb):
        c.noise_band(b, 18)
    some_codes(c, 6)
    lives = [c.start(300 + 60 * ch, ch, ch % c.nb, 1, 1 + ch, c.rates[1 + ch], 100 * ch)
             for ch in range(6)]
    t = block_done_cycle(6) + 5000
    c.ev(t, "RESET", 20)
    for life in lives:
        life.stop_block = 7
        life.silent = True
    c.era = 1
    c.gen = [0] * 64
    c.ev(t + 100, "R", 0x100)
    c.expect.append(("RB", 0x100, 0, 0xFFFFFFFF))
    for ch in range(4):
        c.start(t + 300 + 60 * ch, ch + 2, ch % c.nb, 10, 1 + ch, c.rates[1 + ch], 300 * ch)


def lanes_common(c, loaded):
    blocks = 22
    c.noise_band(0, blocks)
    if c.nb > 1:
        c.noise_band(1, blocks)
    rate = 95000000
    c.lfsr_desc(1, 120, boc=1, short=True, overlay=4)
    c.start(300, 9, 0, 2, 1, rate, 54321, chip=77, frac=123456789, carr_phase=987654321)
    if not loaded:
        return
    for d in range(2, 20):
        random_code(c, d, rate)
    for ch in range(c.nch):
        if ch == 9:
            continue
        c.start(400 + 40 * ch, ch, c.rng.randrange(c.nb), c.rng.randrange(1, 4),
                c.rng.randrange(2, 20), rate, c.rng.getrandbits(16))


def case_solo(c):
    """One channel alone in the engine, the same in both builds."""
    lanes_common(c, False)
    if c.build == "small":
        c.same = ["solo-large", 9]


def case_loaded(c):
    """The same channel among every other channel of the build."""
    lanes_common(c, True)
    c.same = ["solo-" + c.build, 9]
    c.switch = True


def case_overload(c):
    """Starts taken just before their block's deadline, whose start preparation ends after
    it: the late blocks are served without samples and marked, and the channels catch up with
    exact phases."""
    blocks = 22
    c.noise_band(0, blocks)
    if c.nb > 1:
        c.noise_band(1, blocks)
    rate = 1073741824
    for d in range(1, 9):
        c.lfsr_desc(d, 10000 + d)
    lanes = c.nlane
    for ch in range(lanes):
        c.start(300 + 60 * ch, ch, 0, 1, 1 + ch % 8, rate, 1000 * ch, chip=9000 + ch)
    # a host start is taken about 40 cycles after its first register write, here some 20
    # cycles before block N + 3 completes, and its preparation takes 47 cycles
    for k in range(2 * lanes):
        ch = lanes + k
        block = 3 + 2 * k
        c.start(block_done_cycle(block + 3) - 60, ch, k % c.nb, block, 1 + ch % 8, rate, 1000 * ch,
                chip=9000 + ch)
    c.overload = True
    c.epoch(block_done_cycle(1) + 1000, [2 * BLOCK + 1000, 2 * BLOCK + 1000])
    c.expect_read(block_done_cycle(blocks - 2), 0x060, 0, 0)


def case_race(c):
    """Reconfigure commands that arrive around the cycle in which their channel is granted for
    the named block: each is either applied at that block or cleared as missed."""
    blocks = 22
    for b in range(c.nb):
        c.noise_band(b, blocks)
    some_codes(c, 6)
    lives = [c.start(300 + 60 * ch, ch, 0, 1, 1 + ch, c.rates[1 + ch], 1000 * ch) for ch in range(6)]
    c.race = []
    for blk in range(4, blocks - 3):
        ch = blk % 6
        k = 12 + (blk * 5) % 32
        code = c.rates[1 + ch] + 3000 + blk
        carr = 50000 + blk
        t = block_done_cycle(blk)
        for a, v in [(0x008, code), (0x010, carr), (0x018, blk), (0x01C, 0),
                     (0x020, (1 + ch) | (5 << 16) | (9 << 24)), (0x024, 0)]:
            c.ev(t - 400, "W", a, v)
        c.ev(t - 8 + k, "W", 0x028, ch | (OP_RECONFIG << 8))
        c.race.append((ch, blk, code, carr, 5, 9))
    c.ev(block_done_cycle(blocks - 1), "R", 0x068)


def case_overrun(c):
    """The tracking unit takes no dump until block 9: every later dump of a channel whose
    first dump still waits is an overrun, counted and offered to the host only."""
    blocks = 16
    for b in range(c.nb):
        c.noise_band(b, blocks)
    some_codes(c, 8)
    c.ready = 0
    for ch in range(8):
        c.start(300 + 60 * ch, ch, ch % c.nb, 1 + ch % 3, 1 + ch, c.rates[1 + ch], 1000 * ch,
                mode=2)
        c.set_mode(0, ch, 2)
    c.stall = block_done_cycle(9) + 5000
    c.ev(block_done_cycle(6) + 7000, "R", 0x06C)
    c.ev(c.stall, "READY", 100)
    c.ev(block_done_cycle(13), "R", 0x06C)


def case_epochign(c):
    """Epochs that find their band's collection still open are ignored for that band and
    counted, while the other band takes them."""
    blocks = 16
    for b in range(c.nb):
        c.noise_band(b, blocks)
    some_codes(c, 8)
    for ch in range(8):
        c.start(300 + 60 * ch, ch, ch % c.nb, 1, 1 + ch, c.rates[1 + ch], 3000 * ch,
                mode=c.rng.choice([0, 2]))
    c.ignored = []
    # band 0 awaits block 7, band 1 is too late for block 3 and closes at once
    c.epoch(block_done_cycle(4) + 1000, [7 * BLOCK + 100, 3 * BLOCK + 100])
    c.ignored.append([])
    # band 0 still open, band 1 takes block 8
    c.epoch(block_done_cycle(4) + 4000, [8 * BLOCK + 5, 8 * BLOCK + 900])
    c.ignored.append([0])
    # both open
    c.epoch(block_done_cycle(5) + 1000, [9 * BLOCK, 9 * BLOCK])
    c.ignored.append(list(range(c.nb)))
    # both closed again
    c.epoch(block_done_cycle(9) + 1000, [11 * BLOCK + 77, 11 * BLOCK + 2046])
    c.ignored.append([])
    c.expect_read(block_done_cycle(12), 0x070, sum(len(i) for i in c.ignored))


def case_gap(c):
    """A band restarts in the middle of block 3 after a reset and later loses samples in the
    middle of block 6: both blocks carry the gap flag into the dumps that hold them."""
    old = 6
    c.noise_band(0, old)
    slots = list(c.slots[0])
    reset_slot = len(slots)
    slots += [1 << 14] * 60
    first = 3 * BLOCK + 1008
    slots += [(1 << 13) | 4000, (1 << 13) | (first - 4000)]
    lost_at, lost = 6 * BLOCK + 496, 304
    new_blocks = 13
    n = new_blocks * BLOCK - first - lost
    i = c.nrng.integers(0, 16, n)
    q = c.nrng.integers(0, 16, n)
    fresh = [(1 << 15) | (int(q[k]) << 4) | int(i[k]) for k in range(n)]
    cut = lost_at - first
    slots += fresh[:cut] + [(1 << 13) | lost] + fresh[cut:]
    c.slots[0] = slots
    c.reset_slot[0] = (reset_slot, 60)
    if c.nb > 1:
        c.noise_band(1, len(slots) // BLOCK + 1)
    c.blocks = len(slots) // BLOCK + 1
    some_codes(c, 4)
    c.timeline[0] = 1
    t = SLOT0 + SLOT * (reset_slot + 60) + 300
    for ch, blk in enumerate([3, 4, 7]):
        c.start(t + 60 * ch, ch, 0, blk, 1 + ch, c.rates[1 + ch], 500 * ch, mode=2)
        c.set_mode(0, ch, 2)
    if c.nb > 1:
        c.start(t + 400, 5, 1, 8, 4, c.rates[4], 777, mode=2)
        c.set_mode(0, 5, 2)
    c.vague_count = 2


def case_period(c):
    """Code periods shorter than a block: refused for host commands, and stopped by the lane
    for a handoff start, a rewritten descriptor and a tracking update."""
    blocks = 14
    for b in range(c.nb):
        c.noise_band(b, blocks)
    c.ho_expect = []
    c.rb_err_expect = []
    c.lfsr_desc(1, 300)
    fast = 300 << 21
    # exactly one block per period is allowed, one more step is refused
    c.start(300, 0, 0, 1, 1, fast, 1000, mode=2)
    c.set_mode(0, 0, 2)
    c.host_cmd(500, 1, OP_START, 0, 2, 1, code_rate=fast + 1)
    c.rb_err_expect.append((0x028, 1 | (OP_START << 8)))
    # reconfigure: the channel's own descriptor counts, not the one in the staging registers
    random_code(c, 2, 150000000)
    c.lfsr_desc(6, 10000)
    period2 = cm.Descriptor(c.descs[2]).period
    life2 = c.start(700, 2, 0, 1, 2, 150000000, 2000, mode=2)
    c.set_mode(0, 2, 2)
    c.host_cmd(block_done_cycle(3) + 3000, 2, OP_RECONFIG, 0, 5, 6,
               code_rate=(period2 << 21) + 5, carr_rate=3333)
    c.rb_err_expect.append((0x028, 2 | (OP_RECONFIG << 8)))
    c.host_cmd(block_done_cycle(4) + 3000, 2, OP_RECONFIG, 0, 7, 0, code_rate=150001000,
               carr_rate=4444, spc_e=6, spc_v=12)
    life2.reconfigs.append((7, 150001000, 4444, 6, 12))
    # a handoff cannot be refused for it: the lane stops the channel at its block
    c.lfsr_desc(3, 200)
    life3 = c.handoff(900, 3, 0, 2, 3, (200 << 21) + 1000, 5000)
    c.ho_expect.append(1)
    life3.stop_block = life3.block
    life3.forced = True
    # a descriptor shortened under a running channel, still above the channel's chip
    c.lfsr_desc(4, 400)
    life4 = c.start(1100, 4, 0, 1, 4, 100 << 21, 3000, chip=10, frac=0, mode=2)
    c.set_mode(0, 4, 2)
    c.ev(block_done_cycle(4) + 8000, "DESC", 4, 0, (60 << 16) | (c.descs[4][0] & 0xFFFF))
    life4.stop_block = 5
    life4.forced = True
    # a tracking update with a rate that is too fast, due far ahead
    random_code(c, 5, 120000000)
    period5 = cm.Descriptor(c.descs[5]).period
    life5 = c.start(1300, 5, 0, 1, 5, 120000000, 4000, mode=2)
    c.set_mode(0, 5, 2)
    c.ev(block_done_cycle(6) + 8000, "UPD", 5, 1, 1000, (period5 << 21) + 1, 77, 0)
    life5.stop_block = 7
    life5.forced = True
    for life in c.lives:
        desc = cm.Descriptor(c.descs[life.code_id])
        assert desc.rate_ok(life.code_rate) == (life.chan not in (3,))
    c.expect_read(block_done_cycle(11), 0x068, 3)
    c.expect_read(block_done_cycle(11), 0x100 + 8 * 1, 0, 0x00FF0007)
    c.expect_read(block_done_cycle(11), 0x100 + 8 * 2, (1 << 16) | 3, 0x00FF0407)


def case_stresscg(c):
    """The stress case with the code generator on the lane ports."""
    case_stress(c)
    c.real_cg = True


def case_recfgstop(c):
    """Reconfigures for the block at which a tracking stop request applies: each is applied
    and sends its notice, and the channel then stops."""
    blocks = 14
    for b in range(c.nb):
        c.noise_band(b, blocks)
    some_codes(c, 4)
    lives = [c.start(300 + 100 * ch, ch, 0, 1, ch, c.rates[ch], 1000 * ch, mode=0, stop_at=3)
             for ch in (1, 2)]
    band = bands_of({"slots": c.slots})[0][0][0]
    for life, (e, v) in zip(lives, ((3, 27), (12, 20))):
        _, _, stop_block = cm.run_life(life, band, cm.Descriptor(c.descs[life.code_id]),
                                       c.code_mem, blocks * BLOCK, [])
        del life.vague_k
        code = c.rates[life.code_id] + 2000
        c.host_cmd(block_done_cycle(1) + 3000 + 100 * life.chan, life.chan, OP_RECONFIG, 0,
                   stop_block, code_rate=code, carr_rate=7777, spc_e=e, spc_v=v)
        life.reconfigs.append((stop_block, code, 7777, e, v))


def case_periodcg(c):
    """The period case with the code generator on the lane ports."""
    case_period(c)
    c.real_cg = True


def case_startrst(c):
    """Band resets asserted with the engine reset and released 300 cycles before, with and
    after it raise no event. A band reset asserting while the engine runs and a change of
    timeline generation each raise BAND_BROKEN once."""
    all_bands = (1 << c.nb) - 1
    in_reset = sum(1 << (2 * b) for b in range(c.nb))
    for t, band_len in ((1000, 100), (3000, 400), (5000, 700)):
        c.ev(t, "RESETBAND", 400, band_len)
        c.era += 1
        c.expect_read(t + 600, 0x088, in_reset if band_len > 600 else 0, 0xF)
    c.expect_read(5900, 0x088, 0, 0xF)
    c.ev(8000, "HOLD", all_bands)
    c.ev(8050, "HOLD", 0)
    c.ev(9000, "GEN", 0, 5)
    c.band_events = [(8000, 8010), (9000, 9010)]


def case_basiccg(c):
    """The basic case with the code generator on the lane ports."""
    case_basic(c)
    c.real_cg = True


def case_starts(c):
    """Every channel of the build started for one block, half on each band, with start chips
    near the end of long LFSR codes (some with short cycles and overlays): the start states
    are prepared while the commands wait, so no block misses its deadline."""
    blocks = 19
    for b in range(c.nb):
        c.noise_band(b, blocks)
    c.rates = {}
    for d in range(1, 9):
        period = c.rng.choice([10230, 10230, 10229, 8190])
        c.lfsr_desc(d, period, boc=c.rng.randrange(2), short=(d % 3 == 0),
                    overlay=c.rng.choice([0, 10, 20]))
        if d % 3 == 0:
            # a short cycle as long as most of the code, as in the L5 codes
            c.descs[d][1] = (c.descs[d][1] & 0xFFFF) | ((period - c.rng.randrange(1, 3000)) << 16)
        # 0.375 to 0.5 chips a sample, so a first dump early and a second one 10 to 14 blocks on
        c.rates[d] = c.rng.randrange(3 << 29, 1 << 31)
    block = 3
    for ch in range(c.nch):
        d = 1 + ch % 8
        period = cm.Descriptor(c.descs[d]).period
        ovl_len = (c.descs[d][6] >> 20) & 31
        c.start(block_done_cycle(block - 2) + 1000 + 60 * ch, ch, ch % c.nb, block, d, c.rates[d],
                c.rng.getrandbits(20), chip=period - 1 - c.rng.randrange(300),
                ovl_phase=c.rng.randrange(ovl_len) if ovl_len else 0, mode=0)
    c.expect_read(block_done_cycle(blocks - 1) + 1000, 0x060, 0)
    c.no_deadline = True
    # the first services follow each other in every lane from the completion of the block,
    # and no lane has served before, so every switch in that time is between two services
    c.first_round = (block_done_cycle(block), block_done_cycle(block) + 17 * 1040)


def case_overlay(c):
    """Starts in the middle of an overlay: LFSR and memory codes with overlays, started at
    each overlay phase, at chips that wrap to the period before, and at a phase beyond the
    overlay length, which is taken as zero."""
    blocks = 14
    for b in range(c.nb):
        c.noise_band(b, blocks)
    c.lfsr_desc(1, 300, overlay=10, short=True)
    c.lfsr_desc(2, 1023, overlay=20, boc=1)
    c.mem_desc(3, 400, overlay=7)
    c.lfsr_desc(4, 250, overlay=25)
    rates = {1: 300 << 20, 2: 1023 << 20, 3: 400 << 20, 4: 250 << 20}
    cases = [(1, 7, None), (1, 0, 0), (1, 9, 1), (2, 13, None), (2, 19, 0), (3, 4, 1),
             (3, 6, None), (3, 9, None), (4, 22, None), (4, 3, 0), (1, 12, None), (2, 5, 1)]
    for ch, (d, phase, chip) in enumerate(cases):
        c.start(300 + 60 * ch, ch, ch % c.nb, 1 + ch % 3, d, rates[d] + c.rng.randrange(-99999, 0),
                c.rng.getrandbits(20), chip=chip, ovl_phase=phase, mode=c.rng.choice([0, 2]))


def case_restart(c):
    """Starts of running channels that arrive around the cycle in which the channel is
    granted for the named block, one cycle apart from one attempt to the next: each is either
    applied at that block, with a state prepared for it, or cleared as missed."""
    blocks = 22
    for b in range(c.nb):
        c.noise_band(b, blocks)
    some_codes(c, 6)
    for ch in range(6):
        c.start(300 + 60 * ch, ch, 0, 1, 1 + ch, c.rates[1 + ch], 1000 * ch)
    c.restarts = []
    for n, blk in enumerate(range(4, blocks - 4)):
        ch = n % 6
        k = 10 + n
        chip = c.rng.randrange(cm.Descriptor(c.descs[1 + ch]).period)
        frac = c.rng.getrandbits(32)
        carr_phase = c.rng.getrandbits(32)
        code = c.rates[1 + ch] + 2000 + blk
        carr = 40000 + blk
        t = block_done_cycle(blk)
        for a, v in [(0x000, frac), (0x004, chip), (0x008, code), (0x00C, carr_phase),
                     (0x010, carr), (0x014, 0x1234), (0x018, blk), (0x01C, 0),
                     (0x020, (1 + ch) | (8 << 16) | (16 << 24)), (0x024, 0)]:
            c.ev(t - 400, "W", a, v)
        c.ev(t - 8 + k, "W", 0x028, ch | (OP_START << 8))
        c.restarts.append((ch, blk, frac, chip, code, carr_phase, carr))


def case_edge(c):
    """Channels at the ends of the build: the first and the last channel run side by side,
    and in a build of fewer than 64 channels a command and a status read for the first
    number past the last channel are refused and leave channel 0 as it was."""
    for b in range(c.nb):
        c.noise_band(b, 12)
    some_codes(c, 3)
    c.rb_err_expect = []
    c.start(300, 0, 0, 1, 1, c.rates[1], 15000)
    c.start(500, c.nch - 1, c.nb - 1, 1, 2, c.rates[2], -25000 & 0xFFFFFFFF)
    c.start(700, c.nch - 2, 0, 2, 3, c.rates[3], 8000)
    if c.nch < 64:
        t = block_done_cycle(3) + 2000
        c.host_cmd(t, c.nch, OP_STOP, 0, 6)
        c.rb_err_expect.append((0x028, c.nch | (OP_STOP << 8)))
        c.host_cmd(t + 200, c.nch, OP_START, 0, 7, 1, code_rate=c.rates[1], carr_rate=1)
        c.rb_err_expect.append((0x028, c.nch | (OP_START << 8)))
        c.ev(t + 400, "R", 0x100 + 8 * c.nch)
        c.rb_err_expect.append((0x100 + 8 * c.nch, 0))
    # generation, scheduled and running; the update flag follows the tracking traffic
    for chan in (0, c.nch - 1):
        c.expect_read(block_done_cycle(10), 0x100 + 8 * chan, ((c.gen[chan] & 0xFF) << 16) | 3,
                      0x00FF0007)


def case_switch(c):
    """Epochs fired a block ahead at the cycles after a block completes in which the lanes
    take their first service of the block or go from one service to the next (about 21, 1,050
    and 2,090 cycles after it in a trace of this case), every other block so that each
    collection closes before the next epoch."""
    blocks = 20
    for b in range(c.nb):
        c.noise_band(b, blocks)
    some_codes(c, 8)
    for ch in range(12):
        d = 1 + ch % 8
        c.start(300 + 60 * ch, ch, ch % c.nb, 1, d, c.rates[d], c.rng.getrandbits(20))
    for k, offset in enumerate((20, 23, 1050, 1055, 1060, 2090, 2095, 2100)):
        blk = 3 + 2 * k
        c.epoch(block_done_cycle(blk) + offset,
                [(blk + 1) * BLOCK + 100 + k, (blk + 1) * BLOCK + 1900 - k])


STATUS_MISSED = 1 << 10
STATUS_STICKY = 0x1F00
SWEEP_OFFSETS = range(-6, 11)
SWEEP_MASKS = (1 << 8, STATUS_STICKY, STATUS_MISSED)


def case_clear(c):
    """A CHAN_STATUS clear swept over the cycles around a missed handoff on the same channel,
    from six cycles before the handoff to ten after it, so that one offset meets the cycle in
    which the miss is recorded. The clear names DEADLINE only, every sticky bit, or MISSED
    only. The band's samples jump to the end of block 9 at once, so block 0 has passed for a
    channel that is not scheduled."""
    c.ca_desc(1)
    jumps = [(1 << 13) | 4095] * 5 + [(1 << 13) | 4]
    c.slots[0] = jumps + [(1 << 15) | 0x35]
    c.blocks = 10
    c.ho_expect = []
    c.rb_err_expect = []
    c.expect_read(300, 0x080, 10)
    c.expect_read(300, 0x088, 0, 1)
    chan = 2
    status = 0x100 + 8 * chan
    c.sweep = []
    t = 400
    for mask in SWEEP_MASKS:
        for offset in SWEEP_OFFSETS:
            c.ev(t, "W", status, STATUS_STICKY)
            c.ev(t + 10, "R", status)
            c.ev(t + 20, "HOW", chan, 0, 0, 0, 1, 0, 0, 0, 107374182, 0, 1000, status, mask,
                 offset & 0xFFFF)
            c.ho_expect.append(1)
            c.ev(t + 50, "R", status)
            c.ev(t + 60, "R", 0x068)
            c.sweep.append((t, chan, offset, mask))
            t += 80
    c.end_cycle = t + 100


SCOPE_TIMEOUT = 4000
SCOPE_TIMEOUT_SHORT = 1500
SCOPE_PAUSE = 1000
SCOPE_RESET = 1000
SCOPE_APPLY_SPAN = 13000
SCOPE_STATUS = {"late": 3, "later": 3, "dead": 4, "idle": 4, "reset": 2, "inreset": 4,
                "idleafter": 4, "resetafter": 2}


def case_latchscope(c):
    """Which channels an epoch reports when it arrives too late, finds its band idle or in
    reset, or is awaited when its band goes idle or is reset, before its block completes or
    after it while the lanes serve it: channels whose start waits for the epoch's block or a
    later one, running channels, channels whose stop waits, a channel stopped just before,
    and the other band's channels, whose own collections are on time. Band 0 pauses twice
    for longer than DEAD_TIMEOUT and is reset, then runs a second timeline with a pause and a
    reset just after an epoch's block."""
    # band 0: timeline 0 with two pauses and a reset, timeline 1 with a pause and a reset
    pause_dead = 6 * BLOCK + 1200
    pause_idle = 9 * BLOCK + 1500
    reset_at = 12 * BLOCK + 1500
    pause_after = 4 * BLOCK
    reset_after = 7 * BLOCK + 145
    c.noise_band(0, 13)
    first = c.slots[0][:reset_at]
    c.noise_band(0, 8)
    second = c.slots[0][:reset_after]
    slots = (first[:pause_dead] + [0] * SCOPE_PAUSE + first[pause_dead:pause_idle]
             + [0] * SCOPE_PAUSE + first[pause_idle:])
    reset_slot = len(slots)
    slots += [1 << 14] * SCOPE_RESET
    origin = len(slots)
    slots += second[:pause_after] + [0] * SCOPE_PAUSE + second[pause_after:]
    reset_slot2 = len(slots)
    c.slots[0] = slots + [1 << 14] * SCOPE_RESET
    reset_cycle = SLOT0 + SLOT * reset_slot
    reset_cycle2 = SLOT0 + SLOT * reset_slot2
    if c.nb > 1:
        c.noise_band(1, len(c.slots[0]) // BLOCK + 2)
    some_codes(c, 8)
    # the run goes on for three blocks after the last reset, so the model serves every
    # block before it
    c.end_cycle = reset_cycle2 + 4 * BLOCK_CYCLES
    c.ev(150, "W", 0x050, SCOPE_TIMEOUT)
    c.ev(reset_cycle + 8000, "W", 0x050, SCOPE_TIMEOUT_SHORT)

    def slot_of(n, tl):
        if tl == 0:
            return n + SCOPE_PAUSE * ((n >= pause_dead) + (n >= pause_idle))
        return origin + n + SCOPE_PAUSE * (n >= pause_after)

    def done(band, block, tl=0):
        if band == 1:
            return block_done_cycle(block)
        return SLOT0 + SLOT * slot_of(block * BLOCK + BLOCK - 1, tl) + 2

    # each start is scheduled from its acceptance and applied at some point of its block's
    # services, and each stop is accepted and then applied the same way
    spans = {}

    def start(t, ch, band, block, tl=0):
        d = 1 + ch % 8
        life = c.start(t, ch, band, block, d, c.rates[d], c.rng.getrandbits(20), mode=2)
        assert life.timeline == tl
        spans.setdefault(ch, []).append({
            "band": band, "life": life, "tl": tl, "taken": (t, t + 200),
            "applied": (done(band, block, tl) + 16,
                        done(band, block, tl) + 16 + SCOPE_APPLY_SPAN),
            "stop_taken": None, "ended": None})

    def stop(t, ch, block):
        span = spans[ch][-1]
        c.stop(t, span["life"], block)
        span["stop_taken"] = (t, t + 200)
        end = done(span["band"], block, span["tl"]) + 16
        span["ended"] = (end, end + SCOPE_APPLY_SPAN)

    def at(window, t, ch):
        """Whether the step of a window has happened by cycle t; t must not fall inside it."""
        if window is None:
            return False
        assert not window[0] <= t <= window[1], "channel %d changes near cycle %d" % (ch, t)
        return window[1] < t

    def state(ch, t, band=None):
        """Band, scheduled, running, command pending and the start's block, by the
        specification."""
        for span in spans[ch]:
            if band not in (None, span["band"]):
                continue
            if at(span["taken"], t, ch) and not at(span["ended"], t, ch):
                running = at(span["applied"], t, ch)
                pending = not running or at(span["stop_taken"], t, ch)
                return span["band"], True, running, pending, span["life"].block
        return spans[ch][0]["band"], False, False, False, None

    def scheduled(band, t):
        return [ch for ch in sorted(spans) if state(ch, t, band)[1]]

    def owed(band, block, tl=0):
        """Scheduled on the band with the next block at or below the epoch's block when that
        block completes."""
        fixed = done(band, block, tl) + 1
        return [ch for ch in scheduled(band, fixed) if state(ch, fixed, band)[4] <= block]

    def band_reset(cycle, tl, block, cut=False):
        """The reset stops every running channel of band 0 and clears every pending command.
        With cut, it comes while the lanes serve the block before, so a dump of that block
        may be lost with its service."""
        for ch in spans:
            for span in spans[ch]:
                life = span["life"]
                if span["band"] != 0 or span["tl"] != tl or (span["ended"] and
                                                               span["ended"][1] < cycle):
                    continue
                span["ended"] = (cycle, cycle)
                if life.block >= block:
                    c.lives.remove(life)
                    c.gen[ch] -= 1
                else:
                    # the reset's stop counts once, and a stop that waited is cleared
                    if span["stop_taken"] is None:
                        c.gen[ch] += 1
                    life.stop_block = block
                    life.forced = True
                    if cut:
                        life.cut = block - 1

    # timeline 0: channels running from block 1, later starts and stops for each collection
    for n, ch in enumerate((0, 4, 3, 7, 10, 11, 14, 15)):
        start(300 + 60 * n, ch, 0, 1)
    if c.nb > 1:
        start(800, 20, 1, 1)
        start(860, 21, 1, 60)
        start(920, 22, 1, 1)
        stop(block_done_cycle(1) + 9000, 22, 60)
    stop(done(0, 1) + 3000, 4, 3)
    stop(done(0, 2) + 3000, 3, 5)
    start(done(0, 2) + 3500, 1, 0, 4)
    start(done(0, 2) + 4000, 2, 0, 6)
    stop(done(0, 4) + 15000, 1, 6)
    start(done(0, 5) + 3000, 5, 0, 7)
    start(done(0, 5) + 3500, 6, 0, 9)
    stop(done(0, 5) + 4000, 7, 8)
    start(done(0, 7) + 3000, 8, 0, 10)
    start(done(0, 7) + 3500, 9, 0, 12)
    stop(done(0, 7) + 4000, 10, 9)
    stop(done(0, 7) + 4500, 11, 11)
    start(done(0, 7) + 5000, 4, 0, 8)
    start(done(0, 10) + 3000, 12, 0, 13)
    start(done(0, 10) + 3500, 13, 0, 15)
    stop(done(0, 10) + 4000, 14, 12)
    stop(done(0, 10) + 4500, 15, 14)
    band_reset(reset_cycle, 0, 12)
    c.timeline[0] = 1
    # a start while the band is held in reset is missed
    c.host_cmd(reset_cycle + 1000, 12, OP_START, 0, 2, 4, code_rate=c.rates[4])

    # timeline 1
    release = SLOT0 + SLOT * origin
    for n, ch in enumerate((0, 1, 2, 3, 5, 7, 8, 10)):
        start(release + 300 + 60 * n, ch, 0, 1, tl=1)
    stop(done(0, 1, 1) + 12000, 8, 2)
    start(done(0, 2, 1) + 3000, 6, 0, 5, tl=1)
    stop(done(0, 2, 1) + 3500, 7, 5)
    start(done(0, 2, 1) + 4000, 11, 0, 4, tl=1)
    start(done(0, 4, 1) + 3000, 9, 0, 8, tl=1)
    stop(done(0, 4, 1) + 3500, 10, 8)
    band_reset(reset_cycle2, 1, 7, cut=True)
    c.timeline[0] = 2

    # kind, epoch cycle, band 0 index and timeline, the cycle that decides, and the channel
    # stopped just before it with the cycle from which its stop notice is due
    idle_cycle = SLOT0 + SLOT * (slot_of(pause_idle, 0) - SCOPE_PAUSE - 1) + SCOPE_TIMEOUT
    dead_cycle = SLOT0 + SLOT * pause_dead + 7000
    idle_after = done(0, 3, 1) - 2 + SCOPE_TIMEOUT_SHORT
    plan = [
        ("late", done(0, 3) + 16000, 3 * BLOCK + 100, 0, None, (4, 0)),
        ("later", done(0, 4) + 16000, 2 * BLOCK + 100, 0, None, (4, 0)),
        ("dead", dead_cycle, 6 * BLOCK + 1500, 0, None, (3, 0)),
        ("idle", done(0, 8) - 2000, 9 * BLOCK + 700, 0, idle_cycle, (7, done(0, 8) - 2000)),
        ("reset", done(0, 11) - 2000, 12 * BLOCK + 700, 0, reset_cycle,
         (11, done(0, 11) - 2000)),
        ("inreset", reset_cycle + 5000, 100, 1, None, None),
        ("idleafter", done(0, 2, 1) + 12000, 3 * BLOCK + 2000, 1, idle_after, (8, release)),
        ("resetafter", done(0, 5, 1) + 5000, 6 * BLOCK + 1990, 1, reset_cycle2, (7, release)),
    ]
    c.scope = []
    c.epoch_timelines = []
    reads = []
    for n, (kind, t, index, tl, instant, stopped) in enumerate(plan):
        instant = t if instant is None else instant
        entry = {"kind": kind, "cycle": t, "instant": instant, "stopped": stopped}
        status = SCOPE_STATUS[kind]
        if kind.endswith("after"):
            # closed while its lanes serve the completed block: the owed set and the channels
            # scheduled at the closure are kept apart
            entry["owed"] = owed(0, index // BLOCK, tl)
            entry["scheduled"] = scheduled(0, instant - 1)
            entry["status"] = status
            expect = {0: {}}
        else:
            expect = {0: {ch: status for ch in scheduled(0, instant - 1)}}
        index1 = 0
        if c.nb > 1:
            block1 = next(k for k in range(99) if block_done_cycle(k) > t + 300)
            index1 = block1 * BLOCK + 300 + 97 * n
            expect[1] = {ch: 0 for ch in owed(1, block1)}
            later = plan[n + 1][1] if n + 1 < len(plan) else None
            assert later is None or block_done_cycle(block1) + 4000 < later
        entry["expect"] = expect
        c.epoch(t, [index, index1])
        c.epoch_timelines.append([tl, 0])
        # the channels' own view before the deciding cycle
        probe = instant - 1200 if instant != t else t - 1500
        for ch in sorted(spans):
            band, now, running, pending, _ = state(ch, probe)
            value = int(now) | (int(running) << 1) | (int(pending) << 2) | (band << 24)
            reads.append((probe, 0x100 + 8 * ch, value, 0x03000007 if now else 0x7,
                          "%s: channel %d status" % (kind, ch)))
        band_status, mask = (1, 1) if kind == "inreset" else (2 if kind == "dead" else 0, 3)
        reads.append((probe, 0x088, band_status, mask, "%s: band status" % kind))
        if kind in ("idle", "idleafter"):
            reads.append((instant + 300, 0x088, 2, 3, "%s: band status after the closure" % kind))
        c.scope.append(entry)
    reads.append((reset_cycle + 3000, 0x068, 6, 0xFFFFFFFF, "commands missed at and in the reset"))
    for cycle, addr, _, _, _ in reads:
        c.ev(cycle, "R", addr)
    c.scope_reads = reads
    c.scope_bands = {ch: span[0]["band"] for ch, span in spans.items()}


STATUS_DEADLINE = 1 << 8
STATUS_LATE = 1 << 9
STATUS_BAND_RESET = 1 << 11
STATUS_SLIP = 1 << 12
# SCHEDULED, RUNNING, CMD_PENDING and IN_LANE, all clear on a channel that has stopped
STATUS_IDLE = 0x17
EVT_DEADLINE, EVT_LATE, EVT_MISSED, EVT_BROKEN = 1, 2, 4, 8
CNT_DEADLINE, CNT_LATE, CNT_MISSED = 0x060, 0x064, 0x068
# the sticky bits of each kind of event, and its event bit
STICKY_KINDS = {
    "missed": (STATUS_MISSED, EVT_MISSED),
    "late": (STATUS_LATE, EVT_LATE),
    "deadline": (STATUS_DEADLINE, EVT_DEADLINE),
    "reset": (STATUS_BAND_RESET | STATUS_SLIP, EVT_BROKEN),
}
# the middle of each sweep in cycles from its trigger, near where a clear meets the event in
# a trace of the case; the check finds the meeting cycle itself, inside the sweep
STICKY_MIDDLE = {"missed": 2, "late": 63, "deadline": 19, "reset": 2, "start": 18}
STICKY_OFFSETS = range(-8, 9)
STICKY_PROBES = range(-12, 13)
# band resets from the cycle a start's block completes
STICKY_HOLDS = range(8, 29)
STICKY_RATE = 1 << 30
STICKY_CHIP = 512 - 16


class BandStream:
    """Band 0's slots, built as the case goes. The band completes a block on demand by
    jumping over the samples before its last one, which it then writes."""

    def __init__(self, c):
        self.c = c
        self.slots = c.slots[0] = []
        self.count = 0

    def complete(self, cycle, block):
        """Completes a block at the first slot from a cycle on, and returns the cycle at which
        its last sample reaches the ring."""
        target = block * BLOCK + BLOCK - 1
        jump = target - self.count
        assert jump >= 0
        jumps = [4095] * (jump // 4095) + ([jump % 4095] if jump % 4095 else [])
        first = -(-(cycle - SLOT0) // SLOT) - len(jumps)
        assert first >= len(self.slots)
        self.slots += [0] * (first - len(self.slots))
        self.slots += [(1 << 13) | n for n in jumps]
        self.slots.append((1 << 15) | self.c.rng.getrandbits(8))
        self.count = target + 1
        self.c.blocks = max(self.c.blocks, block + 1)
        return SLOT0 + SLOT * (len(self.slots) - 1) + 2

    def next_block(self):
        return -(-self.count // BLOCK)


class StickyCase:
    """Trials of one channel at a time on band 0. Each trial writes a clear of every sticky
    bit, sets the bits it needs beforehand, and reads CHAN_STATUS before and after its
    trigger, with the counters last."""

    def __init__(self, c):
        self.c = c
        self.stream = BandStream(c)
        c.lfsr_desc(1, 512)
        c.ho_expect = []
        c.rb_err_expect = []
        c.sticky = {"trials": [], "quiet": []}
        self.gen = {}

    @staticmethod
    def status(chan):
        return 0x100 + 8 * chan

    def missed_handoff(self, cycle, chan):
        """A handoff start for block 0, which has passed for every channel here."""
        self.c.ev(cycle, "HO", chan, 0, 0, 0, 1, 0, 0, STICKY_CHIP << 32, STICKY_RATE, 0, 1000)
        self.c.ho_expect.append(1)

    def start(self, cycle, chan, block, timeline=None):
        """A host start with the code epoch at sample 64 of every block: the code period is
        exactly one block."""
        self.c.host_cmd(cycle, chan, OP_START, 0, block, 1, 0, STICKY_CHIP, STICKY_RATE, 0, 5000,
                        0, timeline=timeline)
        self.c.set_mode(cycle, chan, 2)

    def run(self, cycle, chan):
        """Starts a channel for the next block, serves that block, and returns a cycle after
        the service."""
        block = self.stream.next_block()
        self.start(cycle, chan, block)
        self.gen[chan] = self.gen.get(chan, 0) + 1
        return self.stream.complete(cycle + 200, block) + 1200

    def band_reset(self, cycle):
        """Stops every running channel of band 0."""
        self.c.ev(cycle, "HOLD", 1)
        self.c.ev(cycle + 30, "HOLD", 0)
        self.c.sticky["quiet"].append((cycle, cycle + 40, EVT_BROKEN))
        return cycle + 100

    def probes(self, trig, kind, phase):
        for o in range(STICKY_PROBES.start + phase, STICKY_PROBES.stop, 4):
            self.c.ev(trig + STICKY_MIDDLE[kind] + o, "R", self.status(self.chan))

    def trial(self, **fields):
        self.c.sticky["trials"].append(dict(chan=self.chan, **fields))

    def clear_or_probe(self, trig, kind, mask, off, counter):
        """The trial's clear, or its probe reads when it has none, then CHAN_STATUS, the
        event's counter and CNT_MISSED read after the event."""
        st = self.status(self.chan)
        if mask is None:
            self.probes(trig, kind, off)
        else:
            self.c.ev(trig + STICKY_MIDDLE[kind] + off, "W", st, mask)
        self.c.ev(trig + 300, "R", st)
        self.c.ev(trig + 310, "R", counter)
        self.c.ev(trig + 320, "R", CNT_MISSED)


def sticky_masks(bits):
    """Clears that name each of the event's bits, every sticky bit, and every other one."""
    masks = [b for b in (STATUS_DEADLINE, STATUS_LATE, STATUS_MISSED, STATUS_BAND_RESET,
                         STATUS_SLIP) if bits & b]
    return masks + [STATUS_STICKY, STATUS_STICKY & ~bits]


def sticky_variants(masks, reads=4):
    """A trial for every clear and offset, then read trials with probes (each trial's four
    cycles apart by default)."""
    return [(m, o) for m in masks for o in STICKY_OFFSETS] + [(None, p) for p in range(reads)]


def sticky_missed(s, t):
    """A handoff refused as missed on a channel that is not scheduled."""
    c = s.c
    s.chan = 2
    st = s.status(s.chan)
    for mask, off in sticky_variants(sticky_masks(STATUS_MISSED)):
        c.ev(t, "W", st, STATUS_STICKY)
        c.ev(t + 10, "R", st)
        trig = t + 30
        if mask is None:
            s.missed_handoff(trig, s.chan)
            # the handoff holds the testbench's event list for two cycles
            for o in range(STICKY_PROBES.start + off, STICKY_PROBES.stop, 4):
                if o + STICKY_MIDDLE["missed"] >= 3:
                    c.ev(trig + STICKY_MIDDLE["missed"] + o, "R", st)
        else:
            c.ev(trig, "HOW", s.chan, 0, 0, 0, 1, 0, 0, STICKY_CHIP << 32, STICKY_RATE, 0, 1000,
                 st, mask, (STICKY_MIDDLE["missed"] + off) & 0xFFFF)
            c.ho_expect.append(1)
        c.ev(t + 70, "R", st)
        c.ev(t + 80, "R", CNT_MISSED)
        s.trial(kind="missed", trigger=trig, mask=mask, lo=t, hi=t + 100, old=0,
                events={EVT_MISSED: 1}, counts={CNT_MISSED: 1})
        t += 100
    return t


def sticky_readback(s, t):
    """A clear of MISSED, of every bit and of DEADLINE alone, read back as the next request
    after its answer."""
    c = s.c
    s.chan = 2
    st = s.status(s.chan)
    for mask in (STATUS_MISSED, STATUS_STICKY, STATUS_DEADLINE):
        c.ev(t, "W", st, STATUS_STICKY)
        s.missed_handoff(t + 10, s.chan)
        c.ev(t + 60, "R", st)
        c.ev(t + 80, "WR", st, mask)
        c.ev(t + 120, "R", CNT_MISSED)
        s.trial(kind="readback", trigger=t + 80, mask=mask, lo=t, hi=t + 150, old=STATUS_MISSED,
                events={EVT_MISSED: 1}, counts={CNT_MISSED: 1})
        t += 150
    return t


def sticky_late(s, t):
    """An NCO update with tag 0xFFFF, which is late at any code epoch after the first. The
    lane copies it at the restore and applies it at the block's code epoch."""
    c = s.c
    s.chan = 3
    st = s.status(s.chan)
    t = s.run(t, s.chan)
    for mask, off in sticky_variants(sticky_masks(STATUS_LATE)):
        c.ev(t, "W", st, STATUS_STICKY)
        s.missed_handoff(t + 30, s.chan)
        c.ev(t + 100, "UPD", s.chan, s.gen[s.chan], 0xFFFF, STICKY_RATE, 7000, 0)
        c.ev(t + 150, "R", st)
        trig = s.stream.complete(t + 450, s.stream.next_block())
        s.clear_or_probe(trig, "late", mask, off, CNT_LATE)
        s.trial(kind="late", trigger=trig, mask=mask, lo=t, hi=trig + 1100, old=STATUS_MISSED,
                events={EVT_MISSED: 1, EVT_LATE: 1}, counts={CNT_MISSED: 1, CNT_LATE: 1})
        t = trig + 1100
    return s.band_reset(t)


def sticky_deadline(s, t):
    """The band completes four blocks at once, so the channel's next block is granted past
    its deadline. The channel catches up on the other three before the next trial."""
    c = s.c
    s.chan = 4
    st = s.status(s.chan)
    t = s.run(t, s.chan)
    for mask, off in sticky_variants(sticky_masks(STATUS_DEADLINE)):
        c.ev(t, "W", st, STATUS_STICKY)
        s.missed_handoff(t + 30, s.chan)
        c.ev(t + 150, "R", st)
        trig = s.stream.complete(t + 450, s.stream.next_block() + 3)
        s.clear_or_probe(trig, "deadline", mask, off, CNT_DEADLINE)
        s.trial(kind="deadline", trigger=trig, mask=mask, lo=t, hi=trig + 4400,
                old=STATUS_MISSED, events={EVT_MISSED: 1, EVT_DEADLINE: 1},
                counts={CNT_MISSED: 1, CNT_DEADLINE: 1})
        t = trig + 4400
    return s.band_reset(t)


def sticky_start(s, t):
    """A late update and a missed handoff set two bits, then a start of the running channel
    for its next block clears them, with a clear that names neither, one or both."""
    c = s.c
    s.chan = 5
    st = s.status(s.chan)
    t = s.run(t, s.chan)
    for mask, off in sticky_variants([STATUS_DEADLINE, STATUS_MISSED, STATUS_STICKY]):
        c.ev(t, "W", st, STATUS_STICKY)
        s.missed_handoff(t + 30, s.chan)
        c.ev(t + 100, "UPD", s.chan, s.gen[s.chan], 0xFFFF, STICKY_RATE, 7000, 0)
        late = s.stream.complete(t + 300, s.stream.next_block())
        block = s.stream.next_block()
        s.start(late + 1150, s.chan, block)
        s.gen[s.chan] += 1
        c.ev(late + 1300, "R", st)
        trig = s.stream.complete(late + 1400, block)
        s.clear_or_probe(trig, "start", mask, off, CNT_LATE)
        s.trial(kind="start", trigger=trig, mask=mask, lo=t, hi=trig + 1100,
                old=STATUS_MISSED | STATUS_LATE, gen=s.gen[s.chan] & 0xFF,
                events={EVT_MISSED: 1, EVT_LATE: 1}, counts={CNT_MISSED: 1, CNT_LATE: 1})
        t = trig + 1100
    return s.band_reset(t)


def sticky_reset(s, t):
    """A band reset stops the running channel, with the clear written one cycle at a time
    around it. The probes are read one a trial, at the same offsets."""
    c = s.c
    s.chan = 6
    st = s.status(s.chan)
    masks = sticky_masks(STATUS_BAND_RESET | STATUS_SLIP)
    for mask, off in sticky_variants(masks, 0) + [(None, p) for p in STICKY_PROBES]:
        served = s.run(t, s.chan) - 1200
        s.gen[s.chan] += 1
        c.ev(served + 100, "W", st, STATUS_STICKY)
        s.missed_handoff(served + 130, s.chan)
        c.ev(served + 170, "R", st)
        trig = served + 250
        c.ev(trig, "HOLDW", 1, 30, st, mask or 0, (STICKY_MIDDLE["reset"] + off) & 0xFFFF,
             mask is None)
        c.ev(trig + 100, "R", st)
        c.ev(trig + 110, "R", CNT_MISSED)
        s.trial(kind="reset", trigger=trig, mask=mask, lo=t, hi=trig + 150, old=STATUS_MISSED,
                gen=s.gen[s.chan] & 0xFF, events={EVT_MISSED: 1, EVT_BROKEN: 1},
                counts={CNT_MISSED: 1})
        t = trig + 150
    return t


def case_sticky(c):
    """CHAN_STATUS clears swept over the cycles around each event that sets a sticky bit
    (MISSED, LATE, DEADLINE, BAND_RESET with SLIP) and around a start of the channel, with
    reads around each event to find the cycle its bit shows from, and clears read back by
    the next request. Band 0 completes its blocks on demand, so a trial takes at most a few
    thousand cycles."""
    s = StickyCase(c)
    t = s.stream.complete(200, 9) + 100
    for phase in (sticky_missed, sticky_readback, sticky_late, sticky_deadline, sticky_start,
                  sticky_reset):
        t = phase(s, t)
    c.end_cycle = t + 100


def case_resetstart(c):
    """A band reset swept over the cycles in which a lane applies a channel's start. A host
    start with a timeline that is not the band's is missed first, so MISSED is set before
    the start. A start not yet applied is cleared as missed and leaves MISSED, and a start
    applied clears it and stops with BAND_RESET and SLIP."""
    s = StickyCase(c)
    s.chan = 7
    st = s.status(s.chan)
    t = 300
    for h in STICKY_HOLDS:
        block = s.stream.next_block()
        c.ev(t, "W", st, STATUS_STICKY)
        s.start(t + 20, s.chan, block, timeline=1)
        s.start(t + 120, s.chan, block)
        c.ev(t + 230, "R", st)
        trig = s.stream.complete(t + 300, block)
        c.ev(trig + h, "HOLD", 1)
        c.ev(trig + h + 30, "HOLD", 0)
        c.ev(trig + 150, "R", st)
        c.ev(trig + 160, "R", CNT_MISSED)
        s.trial(kind="resetstart", trigger=trig, mask=None, lo=t, hi=trig + 200, offset=h,
                old=STATUS_MISSED)
        t = trig + 200
    c.end_cycle = t + 100


# the epoch hold: jumps of one to four blocks, and the epoch raised from 0 to 16 cycles after
# the blocks complete, in the cycles of the log
HOLD_JUMPS = (1, 2, 3, 4)
HOLD_ARRIVALS = range(0, 17)
# The log's completion is two cycles after the last sample is driven, so the engine may take
# the block as complete one cycle earlier, and it sees an epoch one cycle after the log's
# cycle. A first sample pair 16 cycles after the log's completion is then the earliest that
# the hold allows, and an epoch raised up to 12 cycles after it arrives inside the hold
# whichever cycle the engine counts. From 13 cycles on it may be too late, but from the same
# cycle after every jump.
HOLD_FIRST_PAIR = 16
HOLD_SURE = 12
CNT_EPOCH_IGN = 0x070
DEAD_TIMEOUT = 0x050


def case_hold(c):
    """Band 0 completes one block, or two to four at once over lost samples, each owed by a
    channel started for it. The first sample pair of every service of those blocks must come
    after the epoch hold, and an epoch swept over the hold's cycles must be latched by every
    channel that owes its block. A band reset ends each trial, and the next block completed
    after it is owed by no channel, so that the trial's own completion is a jump from a
    settled count."""
    stream = BandStream(c)
    some_codes(c, 8)
    c.ho_expect = []
    c.rb_err_expect = []
    if c.nb > 1:
        # band 1 completes block 0 and stays quiet, so its part of every epoch is too late
        # and owes nothing
        c.slots[1] = [(1 << 13) | (BLOCK - 1), 1 << 15]
    c.ev(150, "W", DEAD_TIMEOUT, 0xFFFFFF)
    c.hold = {"trials": []}
    t = stream.complete(300, 2) + 100
    chan = 0
    deadlines = 0
    for jump in HOLD_JUMPS:
        for arrival in HOLD_ARRIVALS:
            lo = t
            first = stream.next_block()
            lives = []
            for j in range(jump):
                ch = chan % c.nch
                chan += 1
                d = 1 + ch % 8
                lives.append(c.start(t + 60 * j, ch, 0, first + j, d, c.rates[d],
                                     c.rng.getrandbits(20) - (1 << 19) & 0xFFFFFFFF, mode=2))
            done = stream.complete(t + 60 * jump + 300, first + jump - 1)

            # after a jump of four block N is past its deadline, so the epoch takes a later one
            ahead = arrival % jump if jump < 4 else 1 + arrival % 3
            sample = (first + ahead) * BLOCK + arrival % 2
            c.epoch(done + arrival - 1, [sample] + [0] * (c.nb - 1))
            deadlines += jump == 4

            # the busiest lane serves every block of the trial on the small build
            reset = done + 1100 * jump * (jump + 1) // 2 + 600
            c.ev(reset, "HOLD", 1)
            c.ev(reset + 30, "HOLD", 0)
            for life in lives:
                life.stop_block = first + jump
                c.gen[life.chan] += 1
            c.hold["trials"].append(dict(
                jump=jump, arrival=arrival, first=first, sample=sample, lo=lo, done=done,
                reset=reset, owed=[(life.chan, life.gen) for life in lives[:ahead + 1]],
                chans=[life.chan for life in lives]))
            t = stream.complete(reset + 100, stream.next_block()) + 100
    c.expect_read(t, CNT_EPOCH_IGN, 0)
    c.expect_read(t + 10, CNT_DEADLINE, deadlines)
    c.end_cycle = t + 100

CASES = {"clear": case_clear, "switch": case_switch, "edge": case_edge, "restart": case_restart, "starts": case_starts, "overlay": case_overlay, "startrst": case_startrst, "period": case_period, "recfgstop": case_recfgstop, "overrun": case_overrun, "epochign": case_epochign, "gap": case_gap,
         "stresscg": case_stresscg, "periodcg": case_periodcg, "basiccg": case_basiccg,
         "race": case_race, "overload": case_overload, "basic": case_basic, "stress": case_stress, "epoch": case_epoch, "meet": case_meet,
         "missed": case_missed, "dead": case_dead, "reset": case_reset, "solo": case_solo,
         "loaded": case_loaded, "latchscope": case_latchscope, "sticky": case_sticky,
         "resetstart": case_resetstart, "hold": case_hold}


# checking

def parse_log(path):
    """Log records by kind; each record gets the era (core resets seen before it)."""
    recs = {"DUMP": [], "DMA": [], "LATCH": [], "START": [], "STOP": [], "BANDDONE": [],
            "HORESP": [], "RB": [], "EVT": [], "UPD": [], "EPOCH": [], "END": [], "RESET": [], "GAP": [], "STALE": [],
            "RECFG": [], "HOIN": [], "STATUSW": [], "READ": [], "HOLD": [], "FIRST": []}
    era = 0
    with open(path) as f:
        for line in f:
            p = line.split()
            if not p or p[0] not in recs:
                continue
            if p[0] == "RESET":
                era += 1
            recs[p[0]].append(p[1:] + [era])
    return recs


class Checker:
    def __init__(self, name):
        self.name = name
        self.passed = 0
        self.failed = 0

    def ok(self, cond, what):
        if cond:
            self.passed += 1
        else:
            self.failed += 1
            if self.failed <= 20:
                print("corr_%s failed: %s" % (self.name, what))
        return cond

    def close(self):
        print("corr_%s: %d passed, %d failed" % (self.name, self.passed, self.failed))
        return self.failed == 0


def load_case(d):
    with open(os.path.join(d, "case.json")) as f:
        return json.load(f)


def bands_of(scen):
    """Per band, its timelines: (Band, slot index of each sample)."""
    out = []
    for slots in scen["slots"]:
        lines = []
        cur = []
        prev_reset = False
        for k, v in enumerate(slots):
            if (v >> 14) & 1:
                if not prev_reset:
                    lines.append(cur)
                    cur = []
                prev_reset = True
                continue
            prev_reset = False
            if (v >> 15) & 1:
                cur.append(k)
            elif (v >> 13) & 1:
                # lost samples: counted, never written, so unknown values in the ring
                cur.extend([-k - 1] * (v & 0xFFF))
        lines.append(cur)
        tls = []
        for idx in lines:
            v = np.array([slots[k] if k >= 0 else 1 << 8 for k in idx], dtype=np.int64)
            if len(v) == 0:
                v = np.zeros(0, dtype=np.int64)
            band = cm.Band(v & 15, (v >> 4) & 15, (v >> 8) & 15)
            band.vague = {n // BLOCK for n, k in enumerate(idx) if k < 0}
            tls.append((band, [k if k >= 0 else -k - 1 for k in idx]))
        out.append(tls)
    return out


def done_cycle(tl, block):
    """Cycle at which the last sample of a block of a timeline reaches the ring."""
    _, idx = tl
    k = block * BLOCK + BLOCK - 1
    if k >= len(idx):
        return None
    return SLOT0 + SLOT * idx[k] + 2


def race_outcomes(scen, bands, log):
    """Picks, for each channel of the race case, the outcome of each of its commands that
    matches its dumps: applied at the named block, or not at all."""
    descs = [cm.Descriptor(w) for w in scen["descs"]]
    got = {}
    for p in log["DUMP"]:
        w = [int(x, 16) for x in p[1:17]]
        got[((w[0] >> 8) & 63, w[1])] = w
    chosen = {}
    for ld in scen["lives"]:
        life = cm.Life(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0)
        life.__dict__.update(ld)
        cmds = [r for r in scen["race"] if r[0] == life.chan]
        band, idx = bands[life.band][life.timeline]
        hz = len(band.i) // BLOCK * BLOCK
        mine = {k: w for (ch, k), w in got.items() if ch == life.chan}
        matches = []
        for mask in range(1 << len(cmds)):
            life.reconfigs = [(r[1], r[2], r[3], r[4], r[5]) for n, r in enumerate(cmds)
                              if (mask >> n) & 1]
            dumps, _, _ = cm.run_life(life, band, descs[life.code_id], scen["code_mem"], hz, [])
            model = {d[1]: d for d in dumps}
            if mine and all(model.get(k) == w for k, w in mine.items()):
                matches.append(mask)
        counts = [bin(m).count("1") for m in matches]
        found = matches[-1] if matches else None
        chosen[life.chan] = (found, len(cmds), [(r[1], r[2], r[3], r[4], r[5]) for n, r in
                                               enumerate(cmds) if found is not None and
                                               (found >> n) & 1],
                             (min(counts), max(counts)) if counts else (0, 0))
    return chosen


def restart_outcomes(scen, bands, log):
    """For each channel of the restart case, the lives that its dumps match: one for each of
    its starts that was applied, from the start's block on."""
    descs = [cm.Descriptor(w) for w in scen["descs"]]
    got = {}
    for p in log["DUMP"]:
        w = [int(x, 16) for x in p[1:17]]
        got[((w[0] >> 8) & 63, (w[0] >> 16) & 255, w[1])] = w
    chosen = {}
    for ld in scen["lives"]:
        first = cm.Life(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0)
        first.__dict__.update(ld)
        cmds = [r for r in scen["restarts"] if r[0] == first.chan]
        band, _ = bands[first.band][first.timeline]
        hz = len(band.i) // BLOCK * BLOCK
        mine = {k: w for k, w in got.items() if k[0] == first.chan}
        found = None
        for mask in range(1 << len(cmds)):
            lives = [first]
            for n, (ch, blk, frac, chip, code, carr_phase, carr) in enumerate(cmds):
                if (mask >> n) & 1:
                    new = cm.Life(ch, first.band, (lives[-1].gen + 1) & 0xFF, blk, frac, chip,
                                  code, carr_phase, carr, first.code_id, 8, 16)
                    lives.append(new)
            model = {}
            for n, life in enumerate(lives):
                life.stop_block = lives[n + 1].block if n + 1 < len(lives) else None
                dumps, _, _ = cm.run_life(life, band, descs[life.code_id], scen["code_mem"], hz, [])
                for d in dumps:
                    model[(life.chan, life.gen, d[1])] = d
            if mine and model.keys() >= mine.keys() and all(model[k] == w for k, w in mine.items()):
                found = (mask, len(cmds))
        chosen[first.chan] = found
    return chosen


def model_dumps(scen, bands):
    """Dumps by (era, channel, generation, K), and latches by (band, sample, channel)."""
    descs = [cm.Descriptor(w) for w in scen["descs"]]
    out = {}
    latches = {}
    lives = []
    for ld in scen["lives"]:
        life = cm.Life(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0)
        life.__dict__.update(ld)
        band, idx = bands[life.band][life.timeline]
        served = 0
        while True:
            dc = done_cycle((band, idx), served)
            if dc is None or dc + 3 * BLOCK_CYCLES > scen["end"]:
                break
            served += 1
        hz = served * BLOCK
        tls = scen.get("epoch_timelines") or [[0, 0]] * len(scen["epochs"])
        samples = [e[1][life.band] for e, tl in zip(scen["epochs"], tls)
                   if tl[life.band] == life.timeline]
        dumps, lat, stop_req = cm.run_life(life, band, descs[life.code_id], scen["code_mem"], hz,
                                           samples)
        life.stop_req = stop_req
        life.horizon = served
        lives.append(life)
        for rec in dumps:
            out[(life.era, life.chan, life.gen, rec[1])] = rec
        life.vague_keys = [(life.era, life.chan, life.gen, k) for k in life.vague_k]
        life.optional_keys = [(life.era, life.chan, life.gen, rec[1]) for rec in dumps
                              if rec[2] == getattr(life, "cut", None)]
        for smp, val in lat.items():
            latches[(life.band, smp, life.chan)] = val
    return out, latches, lives


def life_end(life):
    end = life.stop_block
    if life.stop_req is not None:
        end = life.stop_req if end is None else min(end, life.stop_req)
    return end


def expected_latches(scen, bands, lives, latches, nb):
    """Reports owed for each epoch: (band, channel) -> (status, values)."""
    result = []
    for cycle, idx in scen["epochs"]:
        owed = {}
        for b in range(nb):
            blk = idx[b] // BLOCK
            tl = bands[b][0]
            done = done_cycle(tl, blk)
            last_sample = SLOT0 + SLOT * tl[1][-1] if tl[1] else 0
            dead = done is None and cycle > last_sample
            late = done is not None and cycle > done + 16
            for life in lives:
                if life.band != b or life.timeline != 0 or life.era != 0:
                    continue
                end = life_end(life)
                if dead or late:
                    if life.block <= blk + 1 and (end is None or end > blk):
                        owed[(b, life.chan)] = (4 if dead else 3, None)
                    continue
                if done is None:
                    # the band died while the block was awaited
                    if end is None or end > blk:
                        owed[(b, life.chan)] = (4, None)
                    continue
                if life.block > blk or (end is not None and end < blk):
                    continue
                if end == blk:
                    owed[(b, life.chan)] = (1, None)
                else:
                    owed[(b, life.chan)] = (0, latches.get((b, idx[b], life.chan)))
        result.append(owed)
    return result


def check_latches(chk, scen, log, bands, lives, latches, nb):
    owed_list = expected_latches(scen, bands, lives, latches, nb)
    epochs = [int(p[0]) for p in log["EPOCH"]]
    chk.ok(len(epochs) == len(owed_list), "every epoch raised")
    ignored = scen.get("ignored") or [[] for _ in owed_list]
    # each band's collections: the epochs not ignored for it, each until the next one
    windows = []
    for b in range(nb):
        taken = [n for n in range(min(len(epochs), len(owed_list))) if b not in ignored[n]]
        for j, n in enumerate(taken):
            hi = epochs[taken[j + 1]] if j + 1 < len(taken) else 1 << 62
            windows.append((b, n, epochs[n], hi))
    claimed = {}
    for p in log["LATCH"]:
        t, ch = int(p[0]), int(p[1])
        homes = [(b, n) for b, n, lo, hi in windows if lo <= t < hi and (b, ch) in owed_list[n]]
        chk.ok(len(homes) == 1, "report at %d for channel %d belongs to one collection (%s)" % (
            t, ch, homes))
        if homes:
            claimed.setdefault((homes[0], ch), []).append(p)
    for b, n, lo, hi in windows:
        owed = {k: v for k, v in owed_list[n].items() if k[0] == b}
        last = []
        for key, (exp_st, val) in owed.items():
            got = claimed.get(((b, n), key[1]), [])
            chk.ok(len(got) == 1, "epoch %d: one report for band %d channel %d, got %d" % (
                n, b, key[1], len(got)))
            if not got:
                continue
            p = got[0]
            ch, st = int(p[1]), int(p[2])
            last.append(int(p[0]))
            chk.ok(st == exp_st, "epoch %d channel %d status %d, expected %d" % (n, ch, st, exp_st))
            if st == 0 and exp_st == 0:
                if val is None:
                    chk.ok(False, "epoch %d channel %d: model has no latch" % (n, ch))
                    continue
                phase, carr, code_w, carr_w, count = val
                chk.ok(int(p[3], 16) == phase, "epoch %d channel %d code phase %s, expected %x" % (
                    n, ch, p[3], phase))
                chk.ok(int(p[4], 16) == carr, "epoch %d channel %d carrier phase %s, expected %x" % (
                    n, ch, p[4], carr))
                chk.ok(int(p[5], 16) == code_w and int(p[6], 16) == carr_w,
                       "epoch %d channel %d rates" % (n, ch))
                chk.ok(int(p[7], 16) == count, "epoch %d channel %d code period count %s, "
                       "expected %x" % (n, ch, p[7], count))
            elif st != 0:
                chk.ok(int(p[3], 16) == 0 and int(p[4], 16) == 0 and int(p[7], 16) == 0,
                       "epoch %d channel %d not latched, zero values" % (n, ch))
        done = [int(p[0]) for p in log["BANDDONE"] if int(p[1]) == b and lo <= int(p[0]) < hi]
        chk.ok(len(done) == 1, "epoch %d: band %d done once, got %d" % (n, b, len(done)))
        if done and last:
            chk.ok(done[0] > max(last), "epoch %d: band %d done after its reports" % (n, b))


def check_scope_after(chk, name, entry, seen, latches, index):
    """A collection whose band goes idle or is reset after the epoch's block completed, while
    the lanes serve it. Checked are the parts that every reading of the specification shares:
    only owed channels and channels scheduled at the closure report, each at most once with
    the latch of the model and at most once with the closure's status and zero values, every
    owed channel reports, and after a reset no lane reports a latch. Whether a channel that
    has already reported, or a scheduled channel that is not owed, reports again at the
    closure is printed."""
    owed, sched = set(entry["owed"]), set(entry["scheduled"])
    instant = entry["instant"]
    for ch, got in sorted(seen.items()):
        chk.ok(ch in owed | sched, "%s: channel %d reported, neither owed nor scheduled" % (
            name, ch))
        ok = [p for p in got if int(p[2]) == 0]
        closed = [p for p in got if int(p[2]) != 0]
        chk.ok(len(ok) <= 1 and len(closed) <= 1, "%s: channel %d reported %s" % (
            name, ch, [(int(p[0]), int(p[2])) for p in got]))
        for p in ok:
            val = latches.get((0, index, ch))
            chk.ok(ch in owed and val is not None and [int(x, 16) for x in p[3:8]] == list(val),
                   "%s: channel %d latch %s, expected %s" % (
                       name, ch, p[3:8], val and ["%x" % v for v in val]))
            if entry["status"] == 2:
                chk.ok(int(p[0]) < instant, "%s: channel %d latched at %s after the reset at %d"
                       % (name, ch, p[0], instant))
        for p in closed:
            chk.ok(int(p[2]) == entry["status"] and all(int(x, 16) == 0 for x in p[3:8]),
                   "%s: channel %d status %s with values %s, expected %d and zero values" % (
                       name, ch, p[2], p[3:8], entry["status"]))
    for ch in sorted(owed):
        chk.ok(ch in seen, "%s: owed channel %d not reported" % (name, ch))
    latched = {ch for ch, got in seen.items() if any(int(p[2]) == 0 for p in got)}
    closed = {ch for ch, got in seen.items() if any(int(p[2]) for p in got)}
    print("corr_%s: %s, owed %s, scheduled at the closure %s, latched %s, given the closure's "
          "status %s, both %s, reported though not owed %s, scheduled and not owed without a "
          "report %s" % (chk.name, name, sorted(owed), sorted(sched), sorted(latched),
                         sorted(closed), sorted(latched & closed), sorted(set(seen) - owed),
                         sorted(sched - owed - set(seen))))


def check_scope(chk, scen, log, latches, nb):
    """The latch scope case: each collection reports exactly the channels that the
    specification names for it, once each, with the status of its kind (zero values, or the
    model's latch for the other band's on-time collections), and closes once after its
    reports. A collection closed by the band is closed at the deciding cycle, with event 3
    where the band's collection is closed as idle or by a reset. The stimulus is checked as
    well: the channel status and band status reads taken before each deciding cycle, and the
    stop notice of the channel stopped just before it."""
    bands = {int(ch): b for ch, b in scen["scope_bands"].items()}
    epochs = [int(p[0]) for p in log["EPOCH"]]
    scope = scen["scope"]
    chk.ok(len(epochs) == len(scope), "%d epochs raised of %d" % (len(epochs), len(scope)))
    broken = [int(p[0]) for p in log["EVT"] if (int(p[1]) >> 3) & 1]
    for n, (entry, raised) in enumerate(zip(scope, epochs)):
        kind = entry["kind"]
        instant = entry["instant"]
        hi = epochs[n + 1] if n + 1 < len(epochs) else 1 << 62
        reports = [p for p in log["LATCH"] if raised <= int(p[0]) < hi]
        for b in range(nb):
            name = "%s epoch band %d" % (kind, b)
            expect = {int(ch): st for ch, st in entry["expect"][str(b)].items()}
            mine = [p for p in reports if bands.get(int(p[1]), -1) == b]
            chk.ok(all(int(p[1]) in bands for p in reports),
                   "%s: reports for channels %s that were never started" % (
                       name, sorted({int(p[1]) for p in reports} - set(bands))))
            seen = {}
            for p in mine:
                seen.setdefault(int(p[1]), []).append(p)
            print("corr_%s: %s, reports %s, expected %s" % (
                chk.name, name, {ch: [int(p[2]) for p in ps] for ch, ps in sorted(seen.items())},
                dict(sorted(expect.items()))))
            for ch in sorted(set(seen) - set(expect) if "owed" not in entry or b else ()):
                chk.ok(False, "%s: channel %d reported with status %s, not expected" % (
                    name, ch, [int(p[2]) for p in seen[ch]]))
            index = scen["epochs"][n][1][b]
            if b == 0 and "owed" in entry:
                check_scope_after(chk, name, entry, seen, latches, index)
            for ch, status in sorted(expect.items()):
                got = seen.get(ch, [])
                chk.ok(len(got) == 1, "%s: channel %d reported %d times, expected once with "
                       "status %d" % (name, ch, len(got), status))
                if not got:
                    continue
                p = got[0]
                chk.ok(int(p[2]) == status, "%s: channel %d status %s, expected %d" % (
                    name, ch, p[2], status))
                if status != 0:
                    chk.ok(all(int(x, 16) == 0 for x in p[3:8]),
                           "%s: channel %d not latched, zero values" % (name, ch))
                    continue
                val = latches.get((b, index, ch))
                chk.ok(val is not None and [int(x, 16) for x in p[3:8]] == list(val),
                       "%s: channel %d latch %s, expected %s" % (
                           name, ch, p[3:8], val and ["%x" % v for v in val]))
            done = [int(p[0]) for p in log["BANDDONE"]
                    if int(p[1]) == b and raised <= int(p[0]) < hi]
            chk.ok(len(done) == 1, "%s: closed %d times, expected once" % (name, len(done)))
            if not done:
                continue
            chk.ok(all(int(p[0]) < done[0] for p in mine), "%s: closed after its reports" % name)
            if b == 0 and kind == "idleafter":
                print("corr_%s: %s closed at %d, the band idle from about %d" % (
                    chk.name, name, done[0], instant))
            elif b == 0 and kind == "resetafter":
                chk.ok(instant <= done[0] <= instant + 200, "%s: closed at %d, the reset at %d" % (
                    name, done[0], instant))
            elif b == 0:
                lo = raised if instant == entry["cycle"] else instant - 20
                chk.ok(lo <= done[0] <= lo + 200 and all(int(p[0]) >= lo for p in mine),
                       "%s: closed at %d with reports from %s, expected from %d to %d" % (
                           name, done[0], min([int(p[0]) for p in mine] or [None]), lo, lo + 200))
        # event 3 of a collection closed as idle or by a reset, and none for a late epoch
        if kind in ("late", "later"):
            near = [t for t in broken if raised <= t <= raised + 2000]
            chk.ok(not near, "%s epoch: band-broken events at %s, none expected" % (kind, near))
        elif kind in ("dead", "idle", "reset", "resetafter"):
            lo = raised if kind == "dead" else instant - 20
            near = [t for t in broken if lo <= t <= lo + 200]
            chk.ok(len(near) >= 1, "%s epoch: no band-broken event from %d to %d" % (
                kind, lo, lo + 200))
        else:
            near = [t for t in broken if raised <= t <= raised + 200]
            print("corr_%s: %s epoch, band-broken events at %s (not checked)" % (
                chk.name, kind, near))
        if entry["stopped"]:
            ch, lo = entry["stopped"]
            stops = [int(p[0]) for p in log["STOP"]
                     if int(p[1]) == ch and lo <= int(p[0]) < instant]
            chk.ok(len(stops) == 1, "%s epoch: one stop notice of channel %d from %d to %d, got "
                   "%s" % (kind, ch, lo, instant, stops))
    for cycle, addr, value, mask, label in scen["scope_reads"]:
        got = [int(p[5], 16) for p in log["RB"]
               if p[1] == "0" and int(p[2], 16) == addr and cycle <= int(p[0]) <= cycle + 400]
        chk.ok(len(got) == 1 and (got[0] & mask) == (value & mask),
               "%s: read %s, expected %x under %x" % (label, [hex(v) for v in got], value, mask))


def check_overrun(chk, scen, log):
    """The tracking queue held back from the start until the stall ends: a channel's first
    dump is queued and each later one is an overrun, counted and offered to the host only."""
    stall_end = scen["stall"]
    dma = sorted((int(p[0]), dump_key(p)[0]) for p in log["DMA"])
    delivered = [dump_key(p)[0] for p in log["DUMP"]]
    on_track = set(delivered)
    first = set()
    verdict = {}
    for t, key in dma:
        if t < stall_end:
            verdict[key] = key[1] in first
            first.add(key[1])
        elif t > stall_end + 400:
            verdict[key] = False
    for t, key in dma:
        if key in verdict:
            chk.ok((key in on_track) != verdict[key], "dump %s at %d %s" % (
                key, t, "overrun" if verdict[key] else "queued"))
    order = [key for _, key in dma if key in on_track]
    chk.ok(order == delivered, "tracking dumps in the order formed")
    overruns = sum(1 for v in verdict.values() if v)
    chk.ok(overruns > 0, "overruns during the stall (%d)" % overruns)
    reads = [(int(p[0]), int(p[5], 16)) for p in log["RB"]
             if p[1] == "0" and int(p[2], 16) == 0x06C]
    chk.ok(len(reads) == 2, "two overrun counter reads")
    for rc, value in reads:
        low = sum(1 for t, key in dma if t < rc - 10 and verdict.get(key) is True)
        high = sum(1 for t, key in dma if t <= rc and verdict.get(key) is not False)
        chk.ok(low <= value <= high, "overrun count %d at %d, expected %d to %d" % (
            value, rc, low, high))
    if reads:
        rc, value = reads[-1]
        chk.ok(rc > stall_end + 2000, "last read after the queue drained")
        missing = sum(1 for t, key in dma if t < rc - 10 and key not in on_track)
        chk.ok(value == missing, "overrun count %d for %d dumps not queued" % (value, missing))


def check_notices(chk, log, lives, race=()):
    starts = {}
    for p in log["START"]:
        starts.setdefault((p[-1], int(p[1]), int(p[2])), []).append(int(p[3], 16))
    for life in lives:
        if life.block >= life.horizon:
            continue
        cfg = (life.band | (life.code_id << 2) | (life.code_rate << 8) | (life.carr_rate << 40)
               | (life.aiding << 72) | (life.spc_e << 104) | (life.spc_v << 112))
        got = starts.get((life.era, life.chan, life.gen), [])
        chk.ok(got == [cfg], "start notice of channel %d generation %d" % (life.chan, life.gen))
    stops = {}
    for p in log["STOP"]:
        stops[int(p[1])] = stops.get(int(p[1]), 0) + 1
    want = {}
    for life in lives:
        end = life_end(life)
        counted = end is not None and (end < life.horizon or getattr(life, "forced", False))
        if counted and not getattr(life, "silent", False):
            want[life.chan] = want.get(life.chan, 0) + 1
    chk.ok(stops == want, "stop notices %s, expected %s" % (stops, want))
    check_recfg(chk, log, lives, race)


def check_recfg(chk, log, lives, race):
    """One reconfigure notice with the command's spacings for every reconfigure applied. A
    reconfigure in the block of a tracking stop request is applied before the stop. Those
    at or past the horizon may or may not be served by the end of the run, and so may those
    of a race whose outcome the dumps leave open. Where every notice of a channel is
    required, each one lies between the dumps formed before its block and those formed from
    it on."""
    got = {}
    cycles = {}
    for p in log["RECFG"]:
        got.setdefault((p[-1], int(p[1])), []).append(int(p[2], 16))
        cycles.setdefault((p[-1], int(p[1])), []).append(int(p[0]))
    formed = {}
    for p in log["DMA"]:
        key, words = dump_key(p)
        formed.setdefault(key[:3], []).append((int(p[0]), words[2]))
    need = {}
    placed = {}
    may = {}
    for life in lives:
        end = life_end(life)
        key = (life.era, life.chan)
        for block, _, _, e, v in life.reconfigs:
            spacing = (e & 31) | ((v & 31) << 5)
            if end is not None and block > end:
                continue
            if block < life.horizon and not getattr(life, "race_open", False):
                need.setdefault(key, []).append(spacing)
                placed.setdefault(key, []).append((block, spacing, life.gen))
            else:
                may.setdefault(key, []).append(spacing)
        if getattr(life, "race_open", False):
            chosen = [(r[0], r[3], r[4]) for r in life.reconfigs]
            for r in race:
                if r[0] == life.chan and (r[1], r[4], r[5]) not in chosen:
                    may.setdefault(key, []).append((r[4] & 31) | ((r[5] & 31) << 5))
    for key in sorted(set(got) | set(need) | set(may)):
        seen = Counter(got.get(key, []))
        low = Counter(need.get(key, []))
        high = low + Counter(may.get(key, []))
        chk.ok(all(seen[k] >= n for k, n in low.items()) and all(high[k] >= n for k, n in
                                                                 seen.items()),
               "reconfigure notices of channel %d (era %d): %s, expected %s and maybe %s" % (
                   key[1], key[0], got.get(key, []), need.get(key, []), may.get(key, [])))
        if key in may or len(got.get(key, [])) != len(need.get(key, [])):
            continue
        notices = sorted(zip(cycles[key], got[key]))
        for (t, spacing), (block, want, gen) in zip(notices, sorted(placed[key])):
            dumps = formed.get((key[0], key[1], gen), [])
            chk.ok(spacing == want and all((c < t) == (b < block) for c, b in dumps),
                   "reconfigure notice of channel %d at %d for block %d, spacing %x, expected "
                   "%x, between the dumps of blocks before it and from it on" % (
                       key[1], t, block, spacing, want))
    total = sum(len(v) for v in need.values())
    print("corr_%s: %d reconfigure notices, %d required" % (chk.name, len(log["RECFG"]), total))


def dump_key(p):
    words = [int(x, 16) for x in p[1:17]]
    return (p[-1], (words[0] >> 8) & 63, (words[0] >> 16) & 255, words[1]), words


def check_dumps(chk, log, expect, lives, overload=False, stall=None, vague=(), optional=()):
    seen = {}
    for p in log["DUMP"]:
        key, words = dump_key(p)
        chk.ok(key not in seen, "dump %s delivered once" % (key,))
        seen[key] = words
    dma = {}
    for p in log["DMA"]:
        key, words = dump_key(p)
        chk.ok(key not in dma, "dump %s offered once on the host path" % (key,))
        dma[key] = words
    if stall is not None:
        # dumps left out of the tracking queue are still offered to the host
        for key, words in seen.items():
            chk.ok(dma.get(key) == words, "tracking dump %s also on the host path" % (key,))
        seen = dma
    for key, rec in sorted(expect.items()):
        got = seen.get(key)
        if got is None:
            if key not in optional:
                chk.ok(False, "dump %s missing" % (key,))
            continue
        words = range(16)
        if overload and (got[0] >> 28) & 1:
            # served without samples: the taps differ, every other field is exact
            words = [1, 2, 3, 14, 15]
            chk.ok(got[0] & ~(1 << 28) == rec[0], "dump %s word 0 with the deadline bit" % (key,))
        elif key in vague:
            # samples that never reached the ring: the taps are unknown, the rest is exact
            words = [0, 1, 2, 3, 14, 15]
        diff = [i for i in words if got[i] != rec[i]]
        chk.ok(not diff, "dump %s words %s: got %s expected %s" % (
            key, diff, [hex(got[i]) for i in diff], [hex(rec[i]) for i in diff]))
        if stall is None:
            chk.ok(dma.get(key) == got, "dump %s on the host path" % (key,))
    horizon = {(life.era, life.chan, life.gen): life.horizon for life in lives}
    for key in seen:
        if key not in expect:
            hz = horizon.get(key[:3], 0)
            chk.ok(seen[key][2] >= hz, "unexpected dump %s in block %d" % (key, seen[key][2]))
    late = sum(1 for w in seen.values() if (w[0] >> 29) & 1)
    evt_late = sum(1 for p in log["EVT"] if (int(p[1]) >> 1) & 1)
    chk.ok(late == evt_late, "late-update events %d for %d late dumps" % (evt_late, late))
    missed = sum(1 for w in seen.values() if (w[0] >> 28) & 1)
    evt_miss = sum(1 for p in log["EVT"] if int(p[1]) & 1)
    if overload:
        chk.ok(missed > 0 and evt_miss > 0, "deadline misses marked (%d dumps, %d events)" % (
            missed, evt_miss))
        exact = sum(1 for k, w in seen.items() if not (w[0] >> 28) & 1 and k in expect)
        chk.ok(exact > 0, "exact dumps after the misses (%d)" % exact)
    else:
        chk.ok(missed == 0 and evt_miss == 0, "no deadline miss")


def check_rb(chk, scen, log):
    reads = {}
    for p in log["RB"]:
        if p[1] == "0":
            reads.setdefault(int(p[2], 16), []).append(int(p[5], 16))
    used = {}
    for kind, addr, value, mask in scen["expect"]:
        n = used.get(addr, 0)
        used[addr] = n + 1
        got = reads.get(addr, [])
        chk.ok(n < len(got) and (got[n] & mask) == (value & mask),
               "read %d of %03x: got %s, expected %x under %x" % (
                   n, addr, hex(got[n]) if n < len(got) else None, value, mask))
    errs = [(int(p[2], 16), int(p[3], 16)) for p in log["RB"] if p[4] == "1"]
    want = [tuple(e) for e in (scen["rb_err"] or [])]
    chk.ok(errs == want, "register errors %s, expected %s" % (errs, want))
    ho = [int(p[1]) for p in log["HORESP"]]
    chk.ok(ho == scen["ho"], "handoff answers %s, expected %s" % (ho, scen["ho"]))


def check_sweep(chk, scen, log):
    """Each trial of the clear sweep: the sticky bits are clear before the handoff, the clear
    lands at its offset from the handoff, the handoff is answered as missed and raises event 2
    once, and CNT_MISSED counts it. MISSED stays set when the clear does not name it. When the
    clear names it, an event in the clear's cycle still sets it and a clear after the event
    clears it, so over the offsets MISSED is set up to one offset and clear from the next, and
    the sweep holds both. The offset at which that happens is not taken from the design."""
    trials = scen["sweep"]
    status = {tr[1] for tr in trials}
    reads = [(int(p[0]), int(p[5], 16)) for p in log["RB"]
             if p[1] == "0" and int(p[2], 16) in {0x100 + 8 * ch for ch in status}]
    counts = [int(p[5], 16) for p in log["RB"] if p[1] == "0" and int(p[2], 16) == 0x068]
    hoin = [int(p[0]) for p in log["HOIN"]]
    writes = [(int(p[0]), int(p[2], 16)) for p in log["STATUSW"]]
    events = [(int(p[0]), int(p[1])) for p in log["EVT"]]
    chk.ok(len(reads) == 2 * len(trials) and len(counts) == len(trials) and
           len(hoin) == len(trials), "%d status reads, %d counter reads and %d handoffs for %d "
           "trials" % (len(reads), len(counts), len(hoin), len(trials)))
    outcome = {}
    latency = set()
    for n, (t, chan, offset, mask) in enumerate(trials):
        if 2 * n + 1 >= len(reads) or n >= len(counts) or n >= len(hoin):
            break
        name = "trial %d (clear %x at offset %+d)" % (n, mask, offset)
        before, after = reads[2 * n][1], reads[2 * n + 1][1]
        chk.ok(before & STATUS_STICKY == 0, "%s: sticky bits %x before the handoff" % (
            name, before & STATUS_STICKY))
        chk.ok(after & STATUS_STICKY & ~STATUS_MISSED == 0, "%s: sticky bits %x besides MISSED"
               % (name, after & STATUS_STICKY & ~STATUS_MISSED))
        clears = [w for w, d in writes if d == mask and t + 20 <= w < t + 50]
        chk.ok(len(clears) == 1 and clears[0] - hoin[n] == offset,
               "%s: clear at %s, handoff at %d" % (name, clears, hoin[n]))
        mine = [(w, e) for w, e in events if t + 20 <= w < t + 80]
        chk.ok(len(mine) == 1 and mine[0][1] == 4, "%s: events %s, one MISSED_CMD expected" % (
            name, mine))
        if mine:
            latency.add(mine[0][0] - hoin[n])
        chk.ok(counts[n] == n + 1, "%s: CNT_MISSED %d, expected %d" % (name, counts[n], n + 1))
        missed = bool(after & STATUS_MISSED)
        if not mask & STATUS_MISSED:
            chk.ok(missed, "%s: MISSED cleared by a clear that does not name it" % name)
        outcome.setdefault(mask, []).append((offset, missed))
    last_set = {}
    for mask, row in sorted(outcome.items()):
        if not mask & STATUS_MISSED:
            continue
        flags = [m for _, m in row]
        k = flags.index(False) if False in flags else len(flags)
        chk.ok(0 < k < len(flags) and not any(flags[k:]),
               "clear %x: MISSED after the offsets %s, expected set up to one offset and clear "
               "from the next" % (mask, ["%+d:%d" % (o, m) for o, m in row]))
        if 0 < k <= len(row):
            last_set[mask] = row[k - 1][0]
    chk.ok(len(set(last_set.values())) == 1, "clears naming MISSED change at the same offset "
           "%s" % last_set)
    print("corr_%s: %d trials, MISSED last kept at offset %s, MISSED_CMD %s cycles after the "
          "handoff" % (chk.name, len(trials), sorted(set(last_set.values())), sorted(latency)))


def sticky_rule(old, events, mask, clear_first):
    """A channel's sticky bits after a clear and events: the clear takes the bits it names
    from what is set before it, and every event of its own cycle or a later one sets its bit
    on top."""
    if clear_first:
        return (old & ~mask) | events
    return (old | events) & ~mask


def monotone_edge(row, chk, what):
    """For (offset, flag) pairs whose flag must be false up to one offset and true from the
    next: that next offset, None when it is not pinned by two adjacent offsets."""
    row = sorted(row)
    flags = [f for _, f in row]
    k = flags.index(True) if True in flags else len(flags)
    ok = 0 < k < len(flags) and all(flags[k:]) and row[k][0] == row[k - 1][0] + 1
    chk.ok(ok, "%s: %s, expected one change between two adjacent offsets" % (
        what, " ".join("%+d:%d" % (o, f) for o, f in row)))
    return row[k][0] if ok else None


def check_sticky(chk, scen, log):
    """Each trial of the sticky case against the rule of the CHAN_STATUS table, with the
    counters and events that the trial must raise. Per kind of event, the clears that name
    its bit keep it up to one offset from the event and clear it from the next, the reads
    show it from one offset on, and the distance between these two offsets is a property of
    the register, so it must be the same for every kind. The clears swept over a start must
    then span the offset at which a clear meets the start."""
    sk = scen["sticky"]
    reads = [(int(p[0]), int(p[1], 16)) for p in log["READ"]]
    answers = [(int(p[2], 16), int(p[5], 16)) for p in log["RB"] if p[1] == "0"]
    chk.ok(len(reads) == len(answers) and all(r[1] == a[0] for r, a in zip(reads, answers)),
           "%d read requests and %d answers in order" % (len(reads), len(answers)))
    reads = [(t, addr, value) for (t, addr), (_, value) in zip(reads, answers)]
    writes = [(int(p[0]), int(p[1], 16), int(p[2], 16)) for p in log["STATUSW"]]
    events = [(int(p[0]), int(p[1])) for p in log["EVT"]]
    starts = [(int(p[0]), int(p[1]), int(p[2])) for p in log["START"]]
    stops = [(int(p[0]), int(p[1])) for p in log["STOP"]]
    holds = [int(p[0]) for p in log["HOLD"] if p[1] != "0"]
    counts = {CNT_DEADLINE: 0, CNT_LATE: 0, CNT_MISSED: 0}
    clears = {}
    probes = {}
    claimed = set()
    gens = {}
    outcomes = []
    readback = []
    for n, tr in enumerate(sk["trials"]):
        kind, chan, mask, lo, hi = tr["kind"], tr["chan"], tr["mask"], tr["lo"], tr["hi"]
        what = ("band reset %+d" % tr["offset"] if kind == "resetstart" else
                "reads" if mask is None else "clear %x" % mask)
        name = "trial %d (%s, %s)" % (n, kind, what)
        addr = 0x100 + 8 * chan
        mine = [r for r in reads if lo <= r[0] < hi]
        status = [r for r in mine if r[1] == addr]
        if not chk.ok(len(status) >= 2, "%s: %d status reads" % (name, len(status))):
            continue
        pre, post = status[0], status[-1]
        between = status[1:-1]
        cleared = [w for w in writes if pre[0] < w[0] < hi and w[1] == addr]
        pulses = [(t, bits) for t, bits in events if lo <= t < hi]
        claimed.update(pulses)
        seen = {b: sum(1 for _, bits in pulses if bits & b) for b in (1, 2, 4, 8)}
        begun = [s for s in starts if lo <= s[0] < hi and s[1] == chan]
        ended = [s for s in stops if lo <= s[0] < hi and s[1] == chan]
        chk.ok(pre[2] & STATUS_STICKY == tr["old"], "%s: sticky bits %x before, expected %x" % (
            name, pre[2] & STATUS_STICKY, tr["old"]))
        chk.ok(len(cleared) == (0 if mask is None else 1) and
               all(w[2] == mask for w in cleared), "%s: clears %s" % (name, cleared))
        if kind == "resetstart":
            g = gens.get(chan, 0)
            applied = bool(begun)
            want_events = {EVT_MISSED: 1 if applied else 2, EVT_BROKEN: 1}
            counts[CNT_MISSED] += want_events[EVT_MISSED]
            want = STATUS_BAND_RESET | STATUS_SLIP if applied else STATUS_MISSED
            g_after = (g + 2 if applied else g) & 0xFF
            chk.ok(pre[2] & 7 == 5, "%s: status %x before, expected scheduled with its "
                   "command pending" % (name, pre[2]))
            chk.ok(post[2] & STATUS_STICKY == want and post[2] & STATUS_IDLE == 0 and
                   (post[2] >> 16) & 0xFF == g_after,
                   "%s: status %x after a band reset %+d cycles from the block, the start %s, "
                   "expected sticky bits %x, idle, generation %d" % (
                       name, post[2], tr["offset"], "applied" if applied else "not applied",
                       want, g_after))
            chk.ok(len(begun) <= 1 and all(s[2] == (g + 1) & 0xFF for s in begun) and
                   len(ended) == len(begun), "%s: start notices %s, stop notices %s" % (
                       name, begun, ended))
            hold = [h for h in holds if lo <= h < hi]
            chk.ok(len(hold) == 1, "%s: band resets at %s" % (name, hold))
            if hold and begun:
                outcomes.append((tr["offset"], True, hold[0] - begun[0][0]))
            else:
                outcomes.append((tr["offset"], applied, None))
            gens[chan] = g_after
        else:
            want_events = {int(b): k for b, k in tr["events"].items()}
            for a, k in tr["counts"].items():
                counts[int(a)] += k
        for b in (1, 2, 4, 8):
            chk.ok(seen[b] == want_events.get(b, 0), "%s: %d pulses of event bit %d, expected %d"
                   % (name, seen[b], b, want_events.get(b, 0)))
        for t, a, value in mine:
            if a in counts:
                chk.ok(value == counts[a], "%s: counter %03x %d, expected %d" % (
                    name, a, value, counts[a]))
                counts[a] = value
        if kind == "resetstart":
            continue
        if kind == "readback":
            want = tr["old"] & ~mask
            ok = (len(cleared) == 1 and post[0] == cleared[0][0] + 2 and
                  post[2] & STATUS_STICKY == want)
            readback.append(ok)
            chk.ok(ok, "%s: read at %d after the clear at %s gave sticky bits %x, expected the "
                   "next request two cycles after the clear, with %x" % (
                       name, post[0], [w[0] for w in cleared], post[2] & STATUS_STICKY, want))
            continue
        if kind == "start":
            if not chk.ok(len(begun) == 1 and begun[0][2] == tr["gen"] and not ended,
                          "%s: start notices %s, expected generation %d" % (
                              name, begun, tr["gen"])):
                continue
            anchor = begun[0][0]
            chk.ok(post[2] & STATUS_STICKY == 0 and post[2] & 3 == 3 and
                   (post[2] >> 16) & 0xFF == tr["gen"],
                   "%s: status %x after the start, expected running with generation %d and "
                   "no sticky bit" % (name, post[2], tr["gen"]))
            bits = tr["old"]
        else:
            bits = STICKY_KINDS[kind][0]
            mark = [t for t, b in pulses if b & STICKY_KINDS[kind][1]]
            if len(mark) != 1:
                continue
            anchor = mark[0]
            if kind == "reset":
                chk.ok(post[2] & STATUS_IDLE == 0 and (post[2] >> 16) & 0xFF == tr["gen"] and
                       len(begun) == 1 and len(ended) == 1,
                       "%s: status %x after the band reset, expected idle with generation %d, "
                       "one start and one stop" % (name, post[2], tr["gen"]))
            elif kind == "missed":
                chk.ok(post[2] & STATUS_IDLE == 0, "%s: status %x, expected idle" % (
                    name, post[2]))
            else:
                chk.ok(post[2] & 3 == 3, "%s: status %x, expected running" % (name, post[2]))
        for t, _, value in between:
            sticky = value & STATUS_STICKY
            if kind == "start":
                chk.ok(sticky in (0, bits), "%s: sticky bits %x read %+d cycles from the start"
                       % (name, sticky, t - anchor))
                probes.setdefault(kind, []).append((t - anchor, sticky == 0))
            else:
                chk.ok(sticky in (tr["old"], tr["old"] | bits),
                       "%s: sticky bits %x read %+d cycles from the event" % (
                           name, sticky, t - anchor))
                probes.setdefault(kind, []).append((t - anchor, sticky & bits != 0))
        if cleared:
            clears.setdefault(kind, []).append((mask, cleared[0][0] - anchor, tr["old"], bits,
                                               post[2] & STATUS_STICKY, name))
    stray = [p for p in events if p not in claimed and not any(
        lo <= p[0] < hi and p[1] == bits for lo, hi, bits in sk["quiet"])]
    chk.ok(not stray, "events outside the trials: %s" % stray[:8])
    for lo, hi, bits in sk["quiet"]:
        n = sum(1 for t, b in events if lo <= t < hi and b == bits)
        chk.ok(n == 1, "%d pulses of event %d in cycles %d to %d, expected 1" % (n, bits, lo, hi))

    kinds = {tr["kind"] for tr in sk["trials"]}
    if kinds & set(STICKY_KINDS):
        sticky_edges(chk, sk, clears, probes, bool(readback) and all(readback))
    if "resetstart" in kinds:
        # band_rst rises one cycle after the HOLD line, and start_valid is high in the cycle
        # of the START line
        edge = monotone_edge([(o, a) for o, a, _ in outcomes], chk,
                             "band reset over a start, start applied")
        rise = sorted({d + 1 for o, a, d in outcomes if d is not None and o == edge})
        print("corr_%s: %d trials; the start is applied from a band reset rising %s cycles "
              "from start_valid on" % (chk.name, len(sk["trials"]), rise))


def sticky_edges(chk, sk, clears, probes, readback):
    """Per kind of event, the last offset at which a clear naming its bit keeps it and the
    first at which a read shows it; then the start's sweep against the same distance.

    Say a read requested in cycle r returns the bits as they stand after cycle r - 1 + dr, and
    a clear requested in cycle w acts in cycle w + dw. By the rule, a clear acting in the
    cycle of an event keeps its bit, so the distance is dr - dw - 1 for every kind. A read
    cannot return bits formed after its answer, one cycle after its request, so dr <= 1, and
    a clear cannot act before its request, so dw >= 0. When a clear is read back by the next
    request, two cycles after it, dr - dw >= -1. The distance must then lie in -2 to 0."""
    edges = {}
    seen_at = {}
    for kind, (bits, _) in STICKY_KINDS.items():
        last = set()
        for m in sorted({m for m, *_ in clears.get(kind, []) if m & bits}):
            row = [(o, not post & m & bits) for mm, o, _, _, post, _ in clears[kind] if mm == m]
            edge = monotone_edge(row, chk, "%s, clear %x, bit cleared" % (kind, m))
            if edge is not None:
                last.add(edge - 1)
        if not chk.ok(len(last) == 1, "%s: the clears that name its bits keep them up to "
                      "offsets %s, expected one offset" % (kind, sorted(last))):
            continue
        edges[kind] = last.pop()
        for m, o, old, b, post, name in clears[kind]:
            want = sticky_rule(old, b, m, o <= edges[kind])
            chk.ok(post == want, "%s: sticky bits %x after a clear %+d cycles from the event, "
                   "expected %x" % (name, post, o, want))
        edge = monotone_edge(probes.get(kind, []), chk, "%s, bit read set" % kind)
        if edge is not None:
            seen_at[kind] = edge
    gaps = {k: edges[k] - seen_at[k] for k in edges if k in seen_at}
    chk.ok(len(gaps) == len(STICKY_KINDS) and len(set(gaps.values())) == 1,
           "last offset a clear keeps an event's bit, less the first offset a read shows it, "
           "by kind: %s, expected one value for every kind" % gaps)
    chk.ok(readback and all(-2 <= g <= 0 for g in gaps.values()),
           "distances %s, with the clears read back %s, expected -2 to 0 when they are" % (
               gaps, "as written" if readback else "late or not as written"))

    # a start leaves no sticky bit whatever the clear, and its sweep spans the meeting offset
    gone = monotone_edge(probes.get("start", []), chk, "start, old bits read cleared")
    offsets = sorted({o for _, o, *_ in clears.get("start", [])})
    chk.ok(len(offsets) == len(STICKY_OFFSETS), "start: clear offsets %s" % offsets)
    meet = None
    if gone is not None and len(set(gaps.values())) == 1 and offsets:
        meet = gone + gaps[next(iter(gaps))]
        chk.ok(offsets[0] <= meet - 3 and offsets[-1] >= meet + 3,
               "start: clears from %+d to %+d, a clear %+d cycles from the start meets it" % (
                   offsets[0], offsets[-1], meet))
    print("corr_%s: %d trials; a clear keeps an event's bit up to %s cycles from its event "
          "pulse and a read shows it from %s; a clear meets a start %s cycles from start_valid"
          % (chk.name, len(sk["trials"]), edges, seen_at, meet))


def hold_outcome(tr, reports, lives, band, descs, code_mem):
    """The reports of one trial: 'model' when every owed channel latched KG_LATCH_OK with
    the model's values and no other channel reported, 'late' when every channel of the
    trial reported KG_LATCH_DEADLINE with zero values, and otherwise what was seen."""
    got = {}
    for p in reports:
        got.setdefault(int(p[1]), []).append(p)
    seen = []
    for chan, gen in tr["owed"]:
        life = lives[(chan, gen)]
        _, lat, _ = cm.run_life(life, band, descs[life.code_id], code_mem,
                                life.stop_block * BLOCK, [tr["sample"]])
        want = lat.get(tr["sample"])
        mine = got.get(chan, [])
        if len(mine) != 1:
            seen.append("channel %d (block %d) %d reports" % (chan, life.block, len(mine)))
            continue
        p = mine[0]
        values = (int(p[3], 16), int(p[4], 16), int(p[5], 16), int(p[6], 16), int(p[7], 16))
        if int(p[2]) != 0 or want is None or values != want:
            seen.append("channel %d (block %d) status %s values %s, expected status 0 values %s"
                        % (chan, life.block, p[2], [hex(v) for v in values],
                           [hex(v) for v in want] if want else None))
    owed = {chan for chan, _ in tr["owed"]}
    stray = sorted(set(got) - owed)
    if stray:
        seen.append("reports of channels %s, which owe no block up to the epoch's" % stray)
    if not seen:
        return "model"
    late = set(got) == set(tr["chans"]) and all(
        len(v) == 1 and int(v[0][2]) == 3 and not any(int(x, 16) for x in v[0][3:8])
        for v in got.values())
    return "late" if late else ", ".join(seen)


def check_hold(chk, scen, log):
    """The trials of the hold case, by jump: the first sample pairs of the services that begin
    after the completion, and the reports of the epoch, every owed channel latched as the model
    up to HOLD_SURE cycles and from there either that or every channel too late, from one
    arrival on that is the same for every jump. Each band is done once after the reports."""
    nb, _, nlane = BUILDS[scen["build"]]
    band, _ = bands_of(scen)[0][0]
    descs = [cm.Descriptor(w) for w in scen["descs"]]
    lives = {}
    for ld in scen["lives"]:
        life = cm.Life(0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0)
        life.__dict__.update(ld)
        life.stop_req = None
        life.horizon = 1 << 40
        lives[(life.chan, life.gen)] = life
    firsts = [int(p[0]) for p in log["FIRST"]]
    epochs = [int(p[0]) for p in log["EPOCH"]]
    trials = scen["hold"]["trials"]
    misplaced = []
    undone = []
    edges = {}
    latched = 0
    for jump in HOLD_JUMPS:
        mine = [tr for tr in trials if tr["jump"] == jump]
        counts = []
        delays = []
        outcomes = []
        for tr in mine:
            done = tr["done"]
            after = sorted(t - done for t in firsts if tr["lo"] <= t < done + 1000)
            counts.append(len(after))
            delays.append((after, tr["arrival"]))
            seen = [t for t in epochs if tr["lo"] <= t < tr["reset"]]
            if len(seen) != 1 or seen[0] - done != tr["arrival"]:
                misplaced.append((jump, tr["arrival"], [t - done for t in seen]))
                continue
            reports = [p for p in log["LATCH"] if seen[0] <= int(p[0]) < tr["reset"]]
            what = hold_outcome(tr, reports, lives, band, descs, scen["code_mem"])
            outcomes.append((tr["arrival"], tr["sample"] // BLOCK - tr["first"], what))
            latched += len(tr["owed"]) if what == "model" else 0
            last = max([int(p[0]) for p in reports] or [seen[0]])
            for b in range(nb):
                ends = [int(p[0]) for p in log["BANDDONE"]
                        if int(p[1]) == b and seen[0] <= int(p[0]) < tr["reset"]]
                if len(ends) != 1 or (b == 0 and ends[0] <= last):
                    undone.append((jump, tr["arrival"], b, [t - done for t in ends]))

        want = min(jump, nlane)
        chk.ok(all(n == want for n in counts),
               "jump %d: services beginning after the completion %s by arrival, expected %d" % (
                   jump, counts, want))
        early = [(after, arrival) for after, arrival in delays
                 if after and after[0] < HOLD_FIRST_PAIR]
        chk.ok(not early, "jump %d: first sample pairs %s cycles after the blocks complete in "
               "%d of %d trials (the first at epoch %+d), %d at least" % (
                   jump, early[0][0] if early else None, len(early), len(delays),
                   early[0][1] if early else 0, HOLD_FIRST_PAIR))
        sure = [o for o in outcomes if o[0] <= HOLD_SURE and o[2] != "model"]
        chk.ok(not sure, "jump %d: epochs raised %s cycles after the completion not latched as "
               "the model (the first in block N+%d: %s)" % (
                   jump, [o[0] for o in sure], sure[0][1] if sure else 0,
                   sure[0][2] if sure else None))
        edge = [o for o in outcomes if o[0] > HOLD_SURE]
        odd = [o for o in edge if o[2] not in ("model", "late")]
        lates = [o[0] for o in edge if o[2] == "late"]
        ordered = lates == [o[0] for o in edge if o[0] >= min(lates or [99])]
        chk.ok(not odd and ordered, "jump %d: epochs raised %s cycles after the completion "
               "too late, %s neither latched as the model nor too late" % (
                   jump, lates, [(o[0], o[2]) for o in odd]))
        edges[jump] = min(lates or [HOLD_ARRIVALS.stop])
    chk.ok(not misplaced, "epochs not raised once at their cycle: %s" % misplaced[:4])
    chk.ok(not undone, "bands not done once after their reports: %s" % undone[:4])
    chk.ok(len(set(edges.values())) == 1, "first arrival too late by jump %s, expected one "
           "value" % edges)
    print("corr_%s: %d trials, %d reports latched as the model; epochs too late from %s cycles "
          "after the completion, by jump" % (chk.name, len(trials), latched, edges))
    for jump in HOLD_JUMPS:
        after = [t - tr["done"] for tr in trials if tr["jump"] == jump for t in firsts
                 if tr["lo"] <= t < tr["done"] + 1000]
        print("corr_%s: jump %d, first sample pairs %s to %s cycles after the completion" % (
            chk.name, jump, min(after or [None]), max(after or [None])))
    return list(lives.values())


def check(test, d):
    scen = load_case(d)
    chk = Checker(os.path.basename(os.path.normpath(d)))
    log = parse_log(os.path.join(d, "log.txt"))
    chk.ok(len(log["END"]) == 1, "testbench reached its end")
    bands = bands_of(scen)
    nb = BUILDS[scen["build"]][0]
    if scen.get("race"):
        chosen = race_outcomes(scen, bands, log)
        low = high = total = 0
        for ld in scen["lives"]:
            found, n, recs, (lo, hi) = chosen[ld["chan"]]
            chk.ok(found is not None, "channel %d dumps match an outcome of its %d commands" % (
                ld["chan"], n))
            ld["reconfigs"] = recs
            ld["race_open"] = lo != hi
            low += lo
            high += hi
            total += n
        missed = [int(p[5], 16) for p in log["RB"] if p[1] == "0" and int(p[2], 16) == 0x068]
        chk.ok(missed and total - high <= missed[-1] <= total - low,
               "missed-command count %s for %d to %d of %d commands not applied" % (
                   missed[-1:] if missed else None, total - high, total - low, total))
        chk.ok(total - high > 0 and low > 0, "both outcomes seen")
        
        print("corr_%s: %d to %d of %d commands applied" % (chk.name, low, high, total))
    if scen.get("sweep"):
        check_rb(chk, scen, log)
        check_sweep(chk, scen, log)
        return chk.close()
    if scen.get("sticky"):
        check_rb(chk, scen, log)
        check_sticky(chk, scen, log)
        return chk.close()
    if scen.get("hold"):
        lives = check_hold(chk, scen, log)
        # the dumps of lost samples carry unknown words and place no reconfigure here
        check_notices(chk, dict(log, DMA=[]), lives)
        check_rb(chk, scen, log)
        return chk.close()
    if scen.get("restarts"):
        chosen = restart_outcomes(scen, bands, log)
        applied = 0
        for chan, found in sorted(chosen.items()):
            chk.ok(found is not None, "channel %d dumps match an outcome of its starts" % chan)
            if found:
                applied += bin(found[0]).count("1")
        chk.ok(applied > 0, "%d of %d starts applied" % (applied, len(scen["restarts"])))
        print("corr_%s: %d of %d starts applied" % (chk.name, applied, len(scen["restarts"])))
        check_rb(chk, scen, log)
        return chk.close()
    expect, latches, lives = model_dumps(scen, bands)
    vague = {k for life in lives for k in life.vague_keys}
    if scen.get("vague_count") is not None:
        chk.ok(len(vague) >= scen["vague_count"], "%d dumps hold lost samples, %d at least" % (
            len(vague), scen["vague_count"]))
    optional = {k for life in lives for k in life.optional_keys}
    check_dumps(chk, log, expect, lives, scen.get("overload", False), scen.get("stall"), vague,
                optional)
    if scen.get("stall"):
        check_overrun(chk, scen, log)
    if scen.get("scope"):
        check_scope(chk, scen, log, latches, nb)
    else:
        check_latches(chk, scen, log, bands, lives, latches, nb)
    check_notices(chk, log, lives, scen.get("race") or ())
    check_rb(chk, scen, log)
    if scen.get("band_events") is not None:
        broken = [int(p[0]) for p in log["EVT"] if (int(p[1]) >> 3) & 1]
        windows = scen["band_events"]
        for lo, hi in windows:
            n = sum(1 for t in broken if lo <= t <= hi)
            chk.ok(n == 1, "%d band-broken events in cycles %d to %d, expected 1" % (n, lo, hi))
        stray = [t for t in broken if not any(lo <= t <= hi for lo, hi in windows)]
        chk.ok(not stray, "band-broken events at cycles %s, none expected" % stray)
        other = [p[0] for p in log["EVT"] if int(p[1]) & 7]
        chk.ok(not other, "other events at cycles %s, none expected" % other)
    if scen.get("no_deadline"):
        missed = [p[0] for p in log["EVT"] if int(p[1]) & 1]
        chk.ok(not missed, "deadline events at cycles %s, none expected" % missed[:8])
        firsts = {}
        for p in log["DUMP"]:
            key = dump_key(p)[0]
            firsts.setdefault(key[1], p)
        chk.ok(len(firsts) == BUILDS[scen["build"]][1], "a first dump of each of %d channels" % (
            len(firsts)))
    if scen.get("first_round"):
        lo, hi = scen["first_round"]
        switches = []
        for lane in range(BUILDS[scen["build"]][2]):
            mine = sorted((int(p[0]), int(p[2])) for p in log["GAP"]
                          if int(p[1]) == lane and lo < int(p[0]) < hi)
            switches += [g for _, g in mine]
        need = BUILDS[scen["build"]][1] - BUILDS[scen["build"]][2]
        chk.ok(len(switches) >= need and max(switches or [99]) <= 16,
               "first services back to back: %d switches of at most %s cycles, %d needed" % (
                   len(switches), max(switches or [None]), need))
        print("corr_%s: first services, lane switch %s cycles at most over %d switches" % (
            chk.name, max(switches or [None]), len(switches)))
    gaps = sorted(int(p[2]) for p in log["GAP"])
    if scen.get("switch"):
        chk.ok(gaps and gaps[0] <= 16, "lane switch of %s cycles at least, at most 16 allowed" % (
            gaps[0] if gaps else None))
        print("corr_%s: lane switch %d cycles at least over %d switches" % (
            chk.name, gaps[0] if gaps else -1, len(gaps)))
    if scen["same"]:
        other, chan = scen["same"]
        path = os.path.join(os.path.dirname(os.path.normpath(d)), other, "log.txt")
        if not os.path.exists(path):
            chk.ok(False, "no log of %s to compare with" % other)
        else:
            mine = [p[1:17] for p in log["DUMP"] if (int(p[1], 16) >> 8) & 63 == chan]
            theirs = [p[1:17] for p in parse_log(path)["DUMP"] if (int(p[1], 16) >> 8) & 63 == chan]
            chk.ok(len(mine) > 3 and mine == theirs,
                   "channel %d dumps identical to %s (%d and %d)" % (chan, other, len(mine),
                                                                   len(theirs)))
    return chk.close()


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("action", choices=["gen", "check"])
    ap.add_argument("test")
    ap.add_argument("dir")
    ap.add_argument("--build", default="large")
    ap.add_argument("--seed", type=int, default=1)
    a = ap.parse_args()
    if a.action == "gen":
        c = Case(a.test, a.build, a.seed)
        CASES[a.test](c)
        c.write(a.dir)
        return 0
    return 0 if check(a.test, a.dir) else 1


if __name__ == "__main__":
    sys.exit(main())
