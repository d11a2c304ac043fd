"""Cycle model of the measurement unit, written from its section of the interface document.

The model is stepped once per core cycle with that cycle's inputs. It keeps the values of
its registers as they stand in the cycle being stepped, and it schedules its outputs into
the cycles in which the document says they appear.
"""

PERIOD_RESET = 4092000
PERIOD_MIN = 8192
TIMEOUT_RESET = 1 << 25
TIMEOUT_MIN = 0x20000
MASK32 = 0xFFFFFFFF
MASK48 = (1 << 48) - 1

# register offsets
CTRL = 0x000
PERIOD = 0x004
EPOCH_COUNT = 0x008
REFUSED = 0x00C
STATUS = 0x010
TM_COUNT = 0x014
LATE = 0x018
TIMEOUT = 0x01C
TM_BASE = 0x020
EPOCH_BASE = 0x040
TIMEOUTS = 0x060

# latch statuses
LATCH_OK = 0
LATCH_STOPPED = 1
LATCH_BAND_RESET = 2
LATCH_DEADLINE = 3
LATCH_BAND_DEAD = 4

# shape monitor state, words 12 to 14 of a record
MON_STAT_W = 96

# measurement record fields: name, word, low bit, width
RECORD_FIELDS = [
    ("type", 0, 0, 4),
    ("chan", 0, 8, 6),
    ("band", 0, 14, 2),
    ("gen", 0, 16, 8),
    ("status", 0, 24, 3),
    ("epoch_count", 1, 0, 32),
    ("index_lo", 2, 0, 32),
    ("index_hi", 3, 0, 16),
    ("by_mark", 3, 16, 1),
    ("code_frac", 4, 0, 32),
    ("code_chips", 5, 0, 16),
    ("carr_lo", 6, 0, 32),
    ("carr_hi", 7, 0, 32),
    ("carr_rate", 8, 0, 32),
    ("code_rate", 9, 0, 32),
    ("cn0", 10, 0, 16),
    ("lock", 10, 16, 8),
    ("code_count", 11, 0, 32),
    ("mon_wa_ela", 12, 0, 32),
    ("mon_ratios", 13, 0, 32),
    ("mon_state", 14, 0, 32),
]


def record_fields(value):
    """Split a 512-bit record into its fields, and the bits that no field covers."""
    words = [(value >> (32 * w)) & MASK32 for w in range(16)]
    fields = {}
    covered = [0] * 16
    for name, word, low, width in RECORD_FIELDS:
        mask = (1 << width) - 1
        fields[name] = (words[word] >> low) & mask
        covered[word] |= mask << low
    spare = 0
    for w in range(16):
        spare |= (words[w] & ~covered[w] & MASK32) << (32 * w)
    return fields, spare


class MeasModel:
    def __init__(self, bands):
        self.bands = bands
        # band and generation of each channel's last start; the engine reset keeps them
        self.table = {}
        self.out = {}
        self.in_reset = False
        # what the run went through, for the tests' own coverage
        self.stats = {}
        self.reset()

    def note(self, what):
        self.stats[what] = self.stats.get(what, 0) + 1

    # the engine reset returns every register and counter to its reset value
    def reset(self):
        nb = self.bands
        self.ctrl = 0
        self.period = PERIOD_RESET
        self.timeout = TIMEOUT_RESET
        self.epoch_count = 0
        self.refused = 0
        self.tm_count = 0
        self.late = 0
        self.timeouts = 0
        self.high_latch = 0
        self.next_index = [0] * nb
        self.armed = 0
        self.arming = False
        self.sync = [0, 0, 0]
        self.mark_index = [0] * nb
        self.opened = False
        self.done = 0
        self.held = 0
        self.close_at = None
        self.release_at = None
        self.cur_index = [0] * nb
        self.cur_mark = 0
        self.sending = False
        self.timeout_sent = TIMEOUT_RESET
        self.request = None
        self.delayed = {}

    def emit(self, cycle, kind, value):
        self.out.setdefault(cycle, []).append((kind, value))

    def later(self, cycle, action):
        self.delayed.setdefault(cycle, []).append(action)

    def drop_from(self, cycle):
        for c in [c for c in self.out if c >= cycle]:
            del self.out[c]

    def status(self):
        value = int(self.opened) | (int(self.held != 0) << 1)
        value |= (self.done << 8) | (self.held << 12)
        return value

    def read(self, addr):
        nb = self.bands
        plain = {
            CTRL: self.ctrl,
            PERIOD: self.period,
            EPOCH_COUNT: self.epoch_count,
            REFUSED: self.refused,
            STATUS: self.status(),
            TM_COUNT: self.tm_count,
            LATE: self.late,
            TIMEOUT: self.timeout,
            TIMEOUTS: self.timeouts,
        }
        if addr in plain:
            return True, plain[addr] & MASK32, None
        for base, source in ((TM_BASE, self.mark_index), (EPOCH_BASE, self.cur_index)):
            offset = addr - base
            if 0 <= offset < 8 * nb and offset % 4 == 0:
                band = offset // 8
                if offset % 8 == 0:
                    return True, source[band] & MASK32, source[band] >> 32
                return True, self.high_latch, None
        return False, 0, None

    def write_ok(self, addr, data, strobe):
        if strobe != 0xF:
            return False
        if addr == CTRL:
            return self.bands > 1 or not (data >> 2) & 1
        if addr == PERIOD:
            return data >= PERIOD_MIN
        if addr == TIMEOUT:
            return data >= TIMEOUT_MIN
        return False

    def step(self, t, inp):
        """Take the inputs of cycle t. inp holds: reset (bool), valid {band: count},
        band_rst set, mark (level sampled at the end of the cycle), start (chan, gen, band),
        latch (chan, status, code, carr, code_rate, carr_rate, periods), done (mask), req
        (write, addr, data, strobe) and stat (cn0, lock, mon) of the reported channel."""
        nb = self.bands
        if inp.get("reset"):
            if not self.in_reset:
                self.drop_from(t)
                self.note("resets")
            self.in_reset = True
            self.reset()
            return
        self.in_reset = False

        for action in self.delayed.pop(t, []):
            action()

        ref = (self.ctrl >> 2) & 1 if nb > 1 else 0
        band_rst = inp.get("band_rst", set())
        valid = inp.get("valid", {})
        updates = []

        # register answer for the request of the previous cycle
        if self.request is not None:
            write, addr, data, strobe = self.request
            self.request = None
            if write:
                ok = self.write_ok(addr, data, strobe)
                if not ok:
                    self.note("refused writes")
                self.emit(t + 1, "B", (int(not ok), 0))
                if ok:
                    updates.append(("write", addr, data))
            else:
                ok, value, high = self.read(addr)
                self.emit(t + 1, "B", (int(not ok), value if ok else 0))
                if high is not None:
                    updates.append(("latch", high))
        if inp.get("req") is not None:
            self.request = inp["req"]

        # periodic schedule
        hit = False
        armed_next = self.armed
        if ref in band_rst:
            armed_next = self.period
        elif self.arming:
            armed_next = (self.next_index[ref] + self.period) & MASK48
        elif (self.ctrl & 1) and ref in valid and valid[ref] == self.armed:
            hit = True
            armed_next = (self.armed + self.period) & MASK48

        # time mark, two synchronizer stages and the edge
        rise = self.sync[1] and not self.sync[2]
        mark_hit = rise and (self.ctrl >> 1) & 1

        # epoch decision
        busy = self.opened or self.held != 0 or self.sending
        accepted = None
        refused = 0
        if hit:
            if busy:
                refused += 1
                self.note("refused periodic")
            else:
                index = list(self.next_index)
                index[ref] = self.armed
                accepted = (index, 0)
            if mark_hit:
                refused += 1
                self.note("refused mark")
        elif mark_hit:
            if busy:
                refused += 1
                self.note("refused mark")
            else:
                accepted = (list(self.next_index), 1)
                self.note("mark epochs")
        if accepted is not None:
            index, by_mark = accepted
            self.note("epochs")
            self.emit(t + 1, "E", tuple(index))
            self.emit(t + 2, "V", 1)

            def open_collection(index=index, by_mark=by_mark, start=t + 2):
                self.opened = True
                self.done = 0
                self.cur_index = index
                self.cur_mark = by_mark
                self.epoch_count = (self.epoch_count + 1) & MASK32
                self.close_at = start + self.timeout_sent - 1

            self.later(t + 2, open_collection)
        if refused:
            self.emit(t + 2, "V", 2)

            def count_refused(n=refused):
                self.refused = (self.refused + n) & MASK32

            self.later(t + 2, count_refused)
        if rise:
            def count_mark():
                self.tm_count = (self.tm_count + 1) & MASK32

            self.later(t + 2, count_mark)

        # reports and records
        latch = inp.get("latch")
        if latch is not None:
            chan, status, code, carr, code_rate, carr_rate, periods = latch
            band, gen = self.table.get(chan, (None, None))
            cn0, lock, mon = inp["stat"]
            if band is None:
                index = None
            else:
                index = self.cur_index[band] if band < nb else 0
            self.emit(t + 2, "M", {
                "type": 3,
                "chan": chan,
                "band": band,
                "gen": gen,
                "status": status,
                "epoch_count": self.epoch_count,
                "index_lo": None if index is None else index & MASK32,
                "index_hi": None if index is None else index >> 32,
                "by_mark": self.cur_mark,
                "code_frac": code & MASK32,
                "code_chips": code >> 32,
                "carr_lo": carr & MASK32,
                "carr_hi": carr >> 32,
                "carr_rate": carr_rate,
                "code_rate": code_rate,
                "cn0": cn0,
                "lock": lock,
                "code_count": periods,
                "mon_wa_ela": mon & MASK32,
                "mon_ratios": (mon >> 32) & MASK32,
                "mon_state": mon >> 64,
            })
            if not self.opened:
                self.late = (self.late + 1) & MASK32
                self.note("late")

        # collection, time-out and held bands
        done_in = inp.get("done", 0)
        if self.opened:
            self.done |= done_in
            if self.done == (1 << nb) - 1:
                self.opened = False
            elif t == self.close_at:
                self.opened = False
                self.held = ((1 << nb) - 1) & ~self.done
                self.release_at = t + self.timeout
                self.timeouts = (self.timeouts + 1) & MASK32
                self.note("timeouts")
        elif self.held:
            if t == self.release_at:
                self.held = 0
            else:
                self.held &= ~done_in

        # channel table, from the next cycle
        start = inp.get("start")
        if start is not None:
            chan, gen, band = start
            self.table[chan] = (band, gen)

        # band positions and the time mark index
        if rise:
            self.mark_index = list(self.next_index)
        for b in range(nb):
            if b in band_rst:
                self.next_index[b] = 0
            elif b in valid:
                self.next_index[b] = (valid[b] + 1) & MASK48
        self.armed = armed_next
        self.sync = [inp.get("mark", 0), self.sync[0], self.sync[1]]
        self.sending = accepted is not None

        # register writes and the high-word latch take effect from the answer cycle
        self.arming = False
        for update in updates:
            if update[0] == "latch":
                self.high_latch = update[1]
            else:
                _, addr, data = update
                if addr == CTRL:
                    old = self.ctrl
                    self.ctrl = data & 7
                    if (data & 1) and (not (old & 1) or ((data >> 2) & 1) != ((old >> 2) & 1)):
                        self.arming = True
                elif addr == PERIOD:
                    self.period = data
                elif addr == TIMEOUT:
                    self.timeout = data
        if self.sending:
            # TIMEOUT is taken in the cycle in which the epoch is sent
            self.timeout_sent = self.timeout
