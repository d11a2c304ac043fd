// Directed checks of the shape-monitor model, with every expected value worked out by hand
// from the monitor's rules.
#include <cstdio>
#include <cstdint>

#include "../../model/kg_model_mon.h"

namespace {

int g_passed = 0, g_failed = 0;

void check(bool ok, const char* what) {
  if (ok) {
    ++g_passed;
  } else {
    ++g_failed;
    std::printf("FAIL: %s\n", what);
  }
}

struct Bench {
  kgm::MonModel m{64, 2};
  uint32_t k[64] = {};

  void dump(uint64_t cycle, int ch, uint32_t flags = 0, uint32_t gen = 1, int32_t prompt = 1000) {
    uint32_t w[16] = {};
    k[ch] += 1;
    w[0] = 2 | (ch << 8) | (gen << 16) | flags;
    w[1] = k[ch];
    const int32_t taps[5] = {100, 300, prompt, 300, 100};
    for (int t = 0; t < 5; ++t) w[4 + 2 * t] = static_cast<uint32_t>(taps[t]);
    m.dump(cycle, w);
  }
  uint32_t state(uint64_t cycle, int ch) {
    uint32_t w[3];
    m.stat(cycle, ch, w);
    return w[2];
  }
  uint32_t read(uint64_t cycle, uint32_t offset) {
    uint32_t v = 0;
    m.read(cycle, offset, &v);
    return v;
  }
};

// W = 4, no noise: the window of dumps 2 to 17 ends in the write-back of dump 17
void timing_and_metrics() {
  Bench b;
  b.m.write(10, 0x0A4, 0);
  b.m.write(11, 0x0A8, 5000);
  b.m.write(12, 0x0A0, 0x00046241);
  b.m.start_spacings(100, 0, 1, 8, 16);
  for (int j = 0; j <= 16; ++j) b.dump(1000 + 200 * j, 0);
  // last dump taken in 4200: write-back 4297, entry 4312, taken 4313, outcome 4408
  check(b.state(4408, 0) == 0, "no metrics before the outcome cycle has ended");
  check(b.state(4409, 0) == ((1u << 16) | 1u), "one window and MON_VALID after the outcome");
  uint32_t w[3];
  b.m.stat(4409, 0, w);
  // C = 16 p - 16 x 5000, e = 1: c_VE 40000, c_E 680000, c_P 7960000
  check(w[0] == 0, "WA and ELA of a symmetric peak are 0");
  check((w[1] & 0xFFFF) == 1399 && (w[1] >> 16) == 82, "RATIO 1399 and WRATIO 82");
  check(b.read(4409, 0x0F8) == 1, "MON_WINDOWS counts the window");
}

// windows of two channels 16 cycles apart: the second entry waits for the 96-cycle spacing
void queue_spacing() {
  Bench b;
  b.m.write(12, 0x0A0, 0x00046241);
  b.m.start_spacings(100, 0, 1, 8, 16);
  b.m.start_spacings(101, 1, 1, 8, 16);
  for (int j = 0; j <= 16; ++j) {
    b.dump(1000 + 200 * j, 0);
    b.dump(1016 + 200 * j, 1);
  }
  // ch 0: entry 4312, taken 4313, outcome 4408; ch 1: entry 4328, taken 4409, outcome 4504
  check(b.state(4409, 0) & 1, "first channel's outcome 95 cycles after the take");
  check(!(b.state(4504, 1) & 1) && (b.state(4505, 1) & 1), "second entry taken 96 cycles after the first");
}

// a restart while the entry waits: stale, counted, and the new generation untouched
void stale_restart() {
  Bench b;
  b.m.write(12, 0x0A0, 0x00046241);
  b.m.start_spacings(100, 0, 1, 8, 16);
  b.m.start_spacings(101, 1, 1, 8, 16);
  for (int j = 0; j <= 16; ++j) {
    b.dump(1000 + 200 * j, 0);
    b.dump(1016 + 200 * j, 1);
  }
  check(b.m.channel(4350, 1).entry_waiting, "the second entry waits");
  b.m.start_spacings(4350, 1, 2, 8, 16);
  check(b.read(4504, 0x0F0) == 0 && b.read(4505, 0x0F0) == 1, "stale entry counted at its outcome cycle");
  check(b.state(4505, 1) == 0, "restarted channel has no metrics, baseline or windows");
  check(b.read(4505, 0x0F8) == 1, "only the first entry formed metrics");
}

// skip count after a reconfigure with the same spacings; a changed spacing clears the state
void reconfigure() {
  Bench b;
  b.m.write(12, 0x0A0, 0x00046241);
  b.m.start_spacings(100, 0, 1, 8, 16);
  uint64_t t = 1000;
  for (int j = 0; j <= 16; ++j, t += 200) b.dump(t, 0);
  b.m.reconfigure(t, 0, 8 | (16 << 5));
  check(b.m.channel(t + 1, 0).skip == 2, "skip count of 2");
  t += 200;
  for (int j = 0; j < 17; ++j, t += 200) b.dump(t, 0);
  check(b.m.channel(t, 0).n == 15 && b.m.channel(t, 0).skipped == 2, "two dumps skipped, 15 counted");
  check((b.state(t, 0) >> 16) == 1, "window count kept by an unchanged reconfigure");
  b.m.reconfigure(t, 0, 6 | (12 << 5));
  check(b.state(t + 1, 0) == 0 && b.m.channel(t + 1, 0).config == 1, "changed spacings clear the state");
  // a reconfigure in the pipeline of a dump suppresses its update, which does not take a skip
  b.dump(t + 100, 0);
  b.m.reconfigure(t + 150, 0, 6 | (12 << 5));
  check(b.m.channel(t + 300, 0).skipped == 2, "a suppressed update is not taken as a skipped dump");
}

// settle and deadline dumps do not count; a deadline miss discards the window; gap and blank do
void flags() {
  Bench b;
  b.m.write(12, 0x0A0, 0x00046241);
  b.m.start_spacings(100, 0, 1, 8, 16);
  uint64_t t = 1000;
  b.dump(t, 0);
  t += 200;
  for (int j = 0; j < 5; ++j, t += 200) b.dump(t, 0, j == 1 ? 0x01000000u : (j == 2 ? 0x04000000u : 0));
  b.dump(t, 0, 0x08000000u);
  t += 200;
  check(b.m.channel(t, 0).n == 5, "gap and blank dumps counted, settle dump not");
  b.dump(t, 0, 0x10000000u);
  t += 200;
  check(b.m.channel(t, 0).n == 0 && b.m.channel(t, 0).deadline_discards == 1, "deadline miss discards the window");
  b.m.write(t, 0x0A0, 0x00046240);
  b.dump(t + 10, 0);
  check(b.m.channel(t + 200, 0).n == 0, "EN clear counts nothing");
}

// W1C of DISTORT in, before and after the cycle of an outcome that sets it; interrupt delay
void w1c() {
  for (int offset = -1; offset <= 1; ++offset) {
    Bench b;
    b.m.write(10, 0x0BC, 0x7FFF0000);
    b.m.write(11, 0x0E8, 1);
    b.m.write(12, 0x0A0, 0x00016241);
    b.m.start_spacings(100, 0, 1, 8, 16);
    for (int j = 0; j <= 16; ++j) b.dump(1000 + 200 * j, 0);
    // outcome in 4408 sets DISTORT (N = 1, RATIO above its limit of 0); the clear takes
    // effect in the cycle after its request
    b.m.write(4407 + offset, 0x0E0, 1);
    bool set = b.state(4410, 0) & 4;
    if (offset <= 0) check(set, "DISTORT set by an outcome in or after the W1C cycle");
    else check(!set, "W1C after the set clears DISTORT");
    if (offset == 0) {
      check(!b.m.irq(4409) && b.m.irq(4410), "mon_irq two cycles after the set");
    }
  }
}

void helpers() {
  check(kgm::MonModel::div(-5, 1, 14) == -32767, "div saturates with its sign");
  check(kgm::MonModel::div(3, 7, 14) == 7021, "div truncates");
  check(kgm::MonModel::tap_power(0x7FFFFFFF, -0x7FFFFFFF - 1, 0) == 2ull * 32767 * 32767, "tap clamp");
  check(kgm::MonModel::tap_power(-1, 5, 1) == 1 + 4, "tap shift floors");
}

// start and stop in the same cycle leave the channel started
void start_stop() {
  Bench b;
  b.m.write(12, 0x0A0, 0x00046241);
  b.m.start_spacings(100, 0, 1, 8, 16);
  b.m.stop(100, 0);
  check(b.m.channel(101, 0).tracking, "start wins over a stop");
  b.m.stop(200, 0);
  check(!b.m.channel(201, 0).tracking, "stop alone stops");
}

// a weak window: metrics 0, MON_VALID, no baseline. With B = 0 the first window that is not
// weak sets BASE_VALID, which the same case without the noise figure shows.
void weak() {
  for (int noise = 0; noise < 2; ++noise) {
    Bench b;
    if (noise) b.m.write(10, 0x0A8, 2000000);
    b.m.write(12, 0x0A0, 0x00046041);
    b.m.start_spacings(100, 0, 1, 8, 16);
    for (int j = 0; j <= 16; ++j) b.dump(1000 + 200 * j, 0);
    uint32_t w[3];
    b.m.stat(4409, 0, w);
    if (noise) {
      check(w[0] == 0 && w[1] == 0 && w[2] == 0x00010001u, "weak window: zero metrics, valid, no baseline");
    } else {
      check(w[2] == 0x00010003u, "with B = 0 a window that is not weak sets BASE_VALID");
    }
  }
}

// baseline of 2^B windows and its read-back
void baseline() {
  Bench b;
  b.m.write(12, 0x0A0, 0x00046141);
  b.m.start_spacings(100, 0, 1, 8, 16);
  uint64_t t = 1000;
  for (int j = 0; j <= 32; ++j, t += 200) b.dump(t, 0);
  b.m.write(t + 1000, 0x0C8, 0);
  check(b.state(t + 1001, 0) & 2, "BASE_VALID after two windows with B = 1");
  // SH_0 = 4: p = 36, 324 and 3844, C = 16 p, e = 0, RATIO 1380 and WRATIO 153
  check(b.read(t + 1001, 0x0D0) == 0x00990564u, "RATIO 1380 and WRATIO 153 at the reset shift");
  check(b.read(t + 1001, 0x0D8) == 0x00990564u && b.read(t + 1001, 0x0D4) == 0,
        "baseline of two equal windows equals their metrics");
}

// B = 0, SMOOTH = 2, N = 1, SH_0 = 0, no noise. Prompts of 1000, 800 and 900 give RATIO 1474,
// 2304 and 1820 and WRATIO 163, 256 and 202 (e = 1 in all three). The second window is 830
// from the baseline, above RATIO's tolerance of 819, and the third is 346 from it.
void tolerance_and_smooth() {
  Bench b;
  b.m.write(10, 0x0A4, 0);
  b.m.write(12, 0x0A0, 0x00012041);
  b.m.start_spacings(100, 0, 1, 8, 16);
  b.dump(1000, 0);

  // outcomes in 4408, 7608 and 10808, each read after the next dump's take
  for (int j = 1; j <= 17; ++j) b.dump(1000 + 200 * j, 0, 0, 1, j <= 16 ? 1000 : 800);
  check(b.state(4409, 0) == 0x00010003u && b.read(4409, 0x0D8) == 0x00A305C2u,
        "the first window sets the baseline to RATIO 1474 and WRATIO 163");

  for (int j = 18; j <= 33; ++j) b.dump(1000 + 200 * j, 0, 0, 1, j <= 32 ? 800 : 900);
  check(b.read(7609, 0x0D0) == 0x01000900u, "second window: RATIO 2304 and WRATIO 256");
  check(b.state(7609, 0) == 0x00020107u, "a deviation from the baseline by more than TOL sets DISTORT with N = 1");
  check(b.read(7609, 0x0D8) == 0x00A305C2u, "a deviation leaves the baseline");

  for (int j = 34; j <= 48; ++j) b.dump(1000 + 200 * j, 0, 0, 1, 900);
  check(b.read(10809, 0x0D0) == 0x00CA071Cu, "third window: RATIO 1820 and WRATIO 202");
  check(b.state(10809, 0) == 0x00030007u, "a window within TOL clears the deviation count, DISTORT stays");
  // 1474 x 256 + sra(1820 x 256 - 1474 x 256, 2) = 399488, 163 x 256 + sra(9984, 2) = 44224
  check(b.read(10809, 0x0D8) == 0x00AC0618u && b.read(10809, 0x0D4) == 0,
        "SMOOTH = 2 moves the baseline to RATIO 1560 and WRATIO 172");
}


// a stop and a reconfigure of one channel in one cycle: the channel stops, its window is
// cleared and its skip count set to 2; new spacings also clear the metric state and DISTORT
// and increment the configuration count, the same spacings keep them. Ctrl 0x00016241 with
// RATIO's limit at 0 sets DISTORT at the first window's outcome (4408).
void stop_and_reconfigure() {
  for (int changed = 0; changed < 2; ++changed) {
    Bench b;
    b.m.write(10, 0x0BC, 0x7FFF0000);
    b.m.write(12, 0x0A0, 0x00016241);
    b.m.start_spacings(100, 0, 1, 8, 16);
    uint64_t t = 1000;
    for (int j = 0; j <= 19; ++j, t += 200) b.dump(t, 0);
    check(b.m.channel(t, 0).n == 3 && b.state(t, 0) == 0x00010105u, "three dumps in the window and DISTORT set");
    b.m.stop(t, 0);
    b.m.reconfigure(t, 0, changed ? (6 | (12 << 5)) : (8 | (16 << 5)));
    const kgm::MonModel::Channel& ch = b.m.channel(t + 1, 0);
    check(!ch.tracking && ch.n == 0 && ch.skip == 2, "the channel stops with its window cleared and a skip count of 2");
    if (changed) {
      check(b.state(t + 1, 0) == 0 && ch.config == 1 && ch.early == 6 && ch.very_early == 12,
            "new spacings clear the state and DISTORT and count the configuration");
    } else {
      check(b.state(t + 1, 0) == 0x00010105u && ch.config == 0, "the same spacings keep the state");
    }
    // a dump of the stopped channel has no monitor update and leaves the skip count
    b.dump(t + 100, 0);
    check(b.m.channel(t + 300, 0).skip == 2, "a stopped channel's dump leaves the skip count");
    b.m.start_spacings(t + 400, 0, 2, 8, 16);
    check(b.m.channel(t + 401, 0).skip == 0 && b.m.channel(t + 401, 0).tracking, "a start clears the skip count");
  }
}

// a change of B is refused while a channel tracks with BASE_VALID clear, as the rb_req cycle
// sees it; other fields are taken, and so is a change while no channel learns
void base_change() {
  Bench b;
  check(b.m.write(12, 0x0A0, 0x00046141), "B = 1 with no channel started");
  b.m.start_spacings(100, 0, 1, 8, 16);
  check(b.m.write(100, 0x0A0, 0x00046041), "B changed in the cycle of the start");
  check(b.m.write(110, 0x0A0, 0x00046141) == false, "B changed while the channel learns: refused");
  check(b.m.write(120, 0x0A0, 0x00056041), "N changed with B kept");
  uint32_t ctrl = 0;
  b.m.read(130, 0x0A0, &ctrl);
  check(ctrl == 0x00056041, "MON_CTRL holds the write that kept B");
  // B = 0: the first window's outcome in 4408 sets BASE_VALID
  for (int j = 0; j <= 16; ++j) b.dump(1000 + 200 * j, 0);
  check(b.m.write(4408, 0x0A0, 0x00056141) == false, "refused in the cycle of the outcome that sets BASE_VALID");
  check(b.state(4409, 0) == 0x00010003u, "BASE_VALID with B = 0 after one window");
  check(b.m.write(4409, 0x0A0, 0x00056141), "taken in the cycle after it");
  // a channel that lost lock does not learn
  b.m.start_spacings(5000, 1, 1, 8, 16);
  check(b.m.write(5010, 0x0A0, 0x00056041) == false, "refused while channel 1 learns");
  b.m.lost(5020, 1);
  check(b.m.write(5030, 0x0A0, 0x00056041), "taken once channel 1 lost lock");
}

// B of an outcome is that of the cycle 27 before it. Channel 0 (B = 2) loses lock after its
// first window's entry is taken in 4313, so the entry keeps its outcome in 4408 and a change of
// B is taken. B = 0 in force in 4381 (requested in 4379) ends the learning with nb = 1; one
// requested in 4380 is in force from 4382, and nb = 1 stays short of 2^2.
void base_at_outcome() {
  for (int late = 0; late < 2; ++late) {
    Bench b;
    b.m.write(12, 0x0A0, 0x00046241);
    b.m.start_spacings(100, 0, 1, 8, 16);
    for (int j = 0; j <= 16; ++j) b.dump(1000 + 200 * j, 0);
    b.m.lost(4350, 0);
    check(b.m.write(late ? 4380 : 4379, 0x0A0, 0x00046041), "B changed after the loss of lock");
    if (late) check(b.state(4409, 0) == 0x00010001u, "B in force from 4382: no baseline yet");
    else check(b.state(4409, 0) == 0x00010003u, "B in force in 4381: BASE_VALID");
  }
}
}  // namespace

// MON_SHIFT of the take cycle: SH_0 = 16 zeroes the last dump of a window, which leaves
// C_P = 15 x 10^6 - 16 x 968750 < 0 (weak); without it C_P = 500000 and RATIO and WRATIO
// saturate at -32767
void shift_at_take() {
  for (int early = 0; early < 2; ++early) {
    Bench b;
    b.m.write(10, 0x0A4, 0);
    b.m.write(11, 0x0A8, 968750);
    b.m.write(12, 0x0A0, 0x00046241);
    b.m.start_spacings(100, 0, 1, 8, 16);
    for (int j = 0; j <= 15; ++j) b.dump(1000 + 200 * j, 0);
    // the write takes effect at the end of 4199 (seen in the take cycle 4200) or of 4200
    b.m.write(early ? 4198 : 4199, 0x0A4, 16);
    b.dump(4200, 0);
    uint32_t w[3];
    b.m.stat(4409, 0, w);
    if (early) {
      check((w[2] & 1) && w[1] == 0 && w[0] == 0, "a shift in force at the take makes the window weak");
    } else {
      check((w[2] & 1) && w[1] == 0x80018001u && w[0] == 0,
            "a shift taking effect after the take leaves the last dump at the old shift");
    }
  }
}

int main() {
  helpers();
  shift_at_take();
  timing_and_metrics();
  queue_spacing();
  stale_restart();
  reconfigure();
  flags();
  w1c();
  start_stop();
  weak();
  baseline();
  tolerance_and_smooth();
  stop_and_reconfigure();
  base_change();
  base_at_outcome();
  std::printf("mon_model_test: %d passed, %d failed\n", g_passed, g_failed);
  return g_failed ? 1 : 0;
}
