#include "kg_model_mon.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

namespace kgm {

namespace {

const uint64_t kWritebackDelay = 97;
const uint64_t kEntryDelay = 112;
const uint64_t kServiceSpacing = 96;
const uint64_t kOutcomeDelay = 95;

int msb64(uint64_t x) {
  int p = -1;
  while (x) {
    ++p;
    x >>= 1;
  }
  return p;
}

int32_t wrap24(int64_t v) {
  v &= 0xFFFFFF;
  if (v & 0x800000) v -= 0x1000000;
  return static_cast<int32_t>(v);
}

int32_t clamp_tap(int32_t v, unsigned shift) {
  int64_t s = static_cast<int64_t>(v) >> shift;
  return static_cast<int32_t>(std::min<int64_t>(std::max<int64_t>(s, -32767), 32767));
}

}  // namespace

MonModel::MonModel(int channels, int bands) : channels_(channels), bands_(bands) { reset(); }

void MonModel::reset() {
  regs_ = Regs();
  chan_.assign(channels_, Channel());
  notices_.clear();
  writebacks_.clear();
  in_flight_.clear();
  queue_.clear();
  outcomes_.clear();
  any_taken_ = false;
  last_take_ = 0;
  stale_ = overrun_ = windows_ = 0;
  distort_hi_latch_ = 0;
  irq_changes_.clear();
  irq_level_ = false;
  irq_changes_[processed_] = false;
  log_.clear();
}

int32_t MonModel::div(int64_t x, int64_t d, int frac) {
  int64_t a = x < 0 ? -x : x;
  int64_t q = (a << frac) / d;
  if (q > 32767) q = 32767;
  return static_cast<int32_t>(x < 0 ? -q : q);
}

uint64_t MonModel::tap_power(int32_t i, int32_t q, unsigned shift) {
  int64_t a = clamp_tap(i, shift), b = clamp_tap(q, shift);
  return static_cast<uint64_t>(a * a + b * b);
}

// events

void MonModel::queue_notice(uint64_t cycle, const Notice& notice) {
  if (cycle < processed_) {
    std::fprintf(stderr, "ERROR: monitor model: event in cycle %llu after cycle %llu was processed\n",
                 static_cast<unsigned long long>(cycle), static_cast<unsigned long long>(processed_));
    std::abort();
  }
  advance(cycle);
  notices_[cycle].push_back(notice);
}

void MonModel::dump(uint64_t cycle, const uint32_t record[16]) {
  Notice n{};
  n.kind = Notice::kDump;
  n.chan = static_cast<int>((record[0] >> 8) & 0x3F);
  n.gen = (record[0] >> 16) & 0xFF;
  std::copy(record, record + 16, n.record);
  queue_notice(cycle, n);
}

void MonModel::start(uint64_t cycle, int chan, uint32_t gen, const uint32_t cfg[4]) {
  start_spacings(cycle, chan, gen, (cfg[3] >> 8) & 0x1F, (cfg[3] >> 16) & 0x1F);
}

void MonModel::start_spacings(uint64_t cycle, int chan, uint32_t gen, unsigned early,
                              unsigned very_early) {
  Notice n{};
  n.kind = Notice::kStart;
  n.chan = chan;
  n.gen = gen & 0xFF;
  n.early = early & 0x1F;
  n.very_early = very_early & 0x1F;
  queue_notice(cycle, n);
}

void MonModel::stop(uint64_t cycle, int chan) {
  Notice n{};
  n.kind = Notice::kStop;
  n.chan = chan;
  queue_notice(cycle, n);
}

void MonModel::reconfigure(uint64_t cycle, int chan, unsigned spacing) {
  Notice n{};
  n.kind = Notice::kRecfg;
  n.chan = chan;
  n.early = spacing & 0x1F;
  n.very_early = (spacing >> 5) & 0x1F;
  queue_notice(cycle, n);
}

void MonModel::lost(uint64_t cycle, int chan) {
  Notice n{};
  n.kind = Notice::kLost;
  n.chan = chan;
  queue_notice(cycle, n);
}

// registers

bool MonModel::claims(uint32_t offset) { return offset >= 0x0A0 && offset <= 0x0F8 && (offset & 3) == 0; }

bool MonModel::write_valid(uint32_t offset, uint32_t data, unsigned strobe) const {
  if (strobe != 0xF || !claims(offset)) return false;
  switch (offset) {
    case 0x0A0: {
      unsigned w = (data >> 4) & 0xF, b = (data >> 8) & 0xF, n = (data >> 16) & 0xFF;
      return w >= 4 && w <= 10 && b <= 8 && n >= 1;
    }
    case 0x0A4:
      return (data & 0x1F) <= 16 && ((data >> 8) & 0x1F) <= 16;
    case 0x0AC:
    case 0x0C0:
    case 0x0C4:
      return bands_ > 1;
    case 0x0A8:
    case 0x0B0:
    case 0x0B4:
    case 0x0B8:
    case 0x0BC:
    case 0x0C8:
    case 0x0E0:
    case 0x0E4:
    case 0x0E8:
    case 0x0EC:
      return true;
    default:
      return false;
  }
}

uint64_t MonModel::channel_mask() const {
  return channels_ >= 64 ? ~0ull : ((1ull << channels_) - 1);
}

void MonModel::apply_write(uint32_t offset, uint32_t data) {
  switch (offset) {
    case 0x0A0: regs_.ctrl = data & 0x00FFFFF1; break;
    case 0x0A4: regs_.shift = data & (bands_ > 1 ? 0x1F1F : 0x1F); break;
    case 0x0A8: regs_.noise[0] = data; break;
    case 0x0AC: regs_.noise[1] = data; break;
    case 0x0B0: regs_.tol[0] = data; break;
    case 0x0B4: regs_.tol[1] = data; break;
    case 0x0B8: regs_.lim[0][0] = data; break;
    case 0x0BC: regs_.lim[0][1] = data; break;
    case 0x0C0: regs_.lim[1][0] = data; break;
    case 0x0C4: regs_.lim[1][1] = data; break;
    case 0x0C8: regs_.sel = data & 0x3F; break;
    case 0x0E8:
      regs_.distort_en = ((regs_.distort_en & ~0xFFFFFFFFull) | data) & channel_mask();
      break;
    case 0x0EC:
      regs_.distort_en =
          ((regs_.distort_en & 0xFFFFFFFFull) | (static_cast<uint64_t>(data) << 32)) & channel_mask();
      break;
    default: break;
  }
}

bool MonModel::write(uint64_t cycle, uint32_t offset, uint32_t data, unsigned strobe) {
  if (!write_valid(offset, data, strobe)) {
    advance(cycle);
    return false;
  }
  Notice n{};
  n.kind = Notice::kWrite;
  n.offset = offset;
  n.data = data;
  // a write takes effect at the end of the cycle after its request
  queue_notice(cycle, n);
  auto it = notices_.find(cycle);
  it->second.pop_back();
  if (it->second.empty()) notices_.erase(it);
  notices_[cycle + 1].push_back(n);
  return true;
}

uint32_t MonModel::state_word(const Channel& ch) const {
  return (ch.valid ? 1u : 0u) | (ch.base_valid ? 2u : 0u) | (ch.distort ? 4u : 0u) |
         ((ch.deviations & 0xFF) << 8) | ((ch.windows & 0xFFFF) << 16);
}

bool MonModel::read(uint64_t cycle, uint32_t offset, uint32_t* data) {
  advance(cycle);
  *data = 0;
  if (!claims(offset)) return false;
  const Channel& s = chan_[std::min<uint32_t>(regs_.sel, channels_ - 1)];
  bool sel_ok = static_cast<int>(regs_.sel) < channels_;
  auto pack = [](int32_t lo, int32_t hi) {
    return (static_cast<uint32_t>(lo) & 0xFFFF) | (static_cast<uint32_t>(hi) << 16);
  };
  uint64_t distort = 0;
  for (int c = 0; c < channels_; ++c)
    if (chan_[c].distort) distort |= 1ull << c;
  switch (offset) {
    case 0x0A0: *data = regs_.ctrl; break;
    case 0x0A4: *data = regs_.shift; break;
    case 0x0A8: *data = regs_.noise[0]; break;
    case 0x0AC: if (bands_ < 2) return false; *data = regs_.noise[1]; break;
    case 0x0B0: *data = regs_.tol[0]; break;
    case 0x0B4: *data = regs_.tol[1]; break;
    case 0x0B8: *data = regs_.lim[0][0]; break;
    case 0x0BC: *data = regs_.lim[0][1]; break;
    case 0x0C0: if (bands_ < 2) return false; *data = regs_.lim[1][0]; break;
    case 0x0C4: if (bands_ < 2) return false; *data = regs_.lim[1][1]; break;
    case 0x0C8: *data = regs_.sel; break;
    case 0x0CC: *data = sel_ok ? pack(s.metric[0], s.metric[1]) : 0; break;
    case 0x0D0: *data = sel_ok ? pack(s.metric[2], s.metric[3]) : 0; break;
    case 0x0D4: *data = sel_ok ? pack(s.base[0] >> 8, s.base[1] >> 8) : 0; break;
    case 0x0D8: *data = sel_ok ? pack(s.base[2] >> 8, s.base[3] >> 8) : 0; break;
    case 0x0DC: *data = sel_ok ? state_word(s) : 0; break;
    case 0x0E0:
      *data = static_cast<uint32_t>(distort);
      distort_hi_latch_ = static_cast<uint32_t>(distort >> 32);
      break;
    case 0x0E4: *data = distort_hi_latch_; break;
    case 0x0E8: *data = static_cast<uint32_t>(regs_.distort_en); break;
    case 0x0EC: *data = static_cast<uint32_t>(regs_.distort_en >> 32); break;
    case 0x0F0: *data = stale_; break;
    case 0x0F4: *data = overrun_; break;
    case 0x0F8: *data = windows_; break;
    default: return false;
  }
  return true;
}

void MonModel::stat(uint64_t cycle, int chan, uint32_t word[3]) {
  advance(cycle);
  const Channel& ch = chan_[chan];
  word[0] = (static_cast<uint32_t>(ch.metric[0]) & 0xFFFF) | (static_cast<uint32_t>(ch.metric[1]) << 16);
  word[1] = (static_cast<uint32_t>(ch.metric[2]) & 0xFFFF) | (static_cast<uint32_t>(ch.metric[3]) << 16);
  word[2] = state_word(ch);
}

bool MonModel::irq(uint64_t cycle) {
  if (cycle >= 1) advance(cycle - 1);
  auto it = irq_changes_.upper_bound(cycle);
  if (it == irq_changes_.begin()) return false;
  --it;
  return it->second;
}

const MonModel::Channel& MonModel::channel(uint64_t cycle, int chan) {
  advance(cycle);
  return chan_[chan];
}

uint32_t MonModel::stale_count(uint64_t cycle) {
  advance(cycle);
  return stale_;
}

uint32_t MonModel::overrun_count(uint64_t cycle) {
  advance(cycle);
  return overrun_;
}

uint32_t MonModel::window_count(uint64_t cycle) {
  advance(cycle);
  return windows_;
}

uint64_t MonModel::pending_outcome(uint64_t cycle, int chan) {
  advance(cycle);
  for (const auto& e : outcomes_)
    if (e.chan == chan) return e.take + kOutcomeDelay;
  for (const auto& e : queue_)
    if (e.chan == chan) return e.take + kOutcomeDelay;
  return 0;
}

std::vector<MonModel::Outcome> MonModel::take_outcomes(uint64_t cycle) {
  advance(cycle);
  std::vector<Outcome> out;
  out.swap(log_);
  return out;
}

// cycle processing

void MonModel::advance(uint64_t cycle) {
  for (;;) {
    uint64_t next = UINT64_MAX;
    if (!notices_.empty()) next = std::min(next, notices_.begin()->first);
    if (!writebacks_.empty()) next = std::min(next, writebacks_.front().take + kWritebackDelay);
    if (!in_flight_.empty()) next = std::min(next, in_flight_.front().written);
    if (!queue_.empty()) next = std::min(next, queue_.front().take);
    if (!outcomes_.empty()) next = std::min(next, outcomes_.front().take + kOutcomeDelay);
    if (next >= cycle) break;
    process(next);
  }
  if (cycle > processed_) processed_ = cycle;
}

void MonModel::clear_window(Channel& ch) {
  for (auto& s : ch.sum) s = 0;
  ch.n = 0;
}

void MonModel::clear_metrics(Channel& ch) {
  for (int k = 0; k < kMetrics; ++k) {
    ch.metric[k] = 0;
    ch.base[k] = 0;
  }
  ch.valid = false;
  ch.base_valid = false;
  ch.nb = 0;
  ch.deviations = 0;
  ch.windows = 0;
  ch.distort = false;
}

void MonModel::process(uint64_t cycle) {
  std::vector<Notice> notices;
  auto it = notices_.find(cycle);
  if (it != notices_.end()) {
    notices.swap(it->second);
    notices_.erase(it);
  }

  // notices of this cycle suppress updates and make taken entries stale
  std::vector<bool> killed(channels_, false);
  for (const Notice& n : notices) {
    if (n.kind != Notice::kStart && n.kind != Notice::kStop && n.kind != Notice::kRecfg) continue;
    for (auto& wb : writebacks_)
      if (wb.chan == n.chan && wb.take < cycle) wb.suppressed = true;
    const Channel& ch = chan_[n.chan];
    bool change = n.kind != Notice::kRecfg || n.early != ch.early || n.very_early != ch.very_early;
    if (change) {
      killed[n.chan] = true;
      for (auto& e : outcomes_)
        if (e.chan == n.chan) e.stale = true;
    }
  }

  // dumps taken in this cycle, with the generation, tracking state and MON_SHIFT before it
  for (const Notice& n : notices) {
    if (n.kind != Notice::kDump) continue;
    const Channel& ch = chan_[n.chan];
    if (!ch.tracking || ch.gen != n.gen) continue;
    Writeback wb;
    wb.take = cycle;
    wb.chan = n.chan;
    wb.gen = n.gen;
    std::copy(n.record, n.record + 16, wb.record);
    unsigned band = (n.record[0] >> 14) & 3;
    wb.shift = band == 0 ? (regs_.shift & 0x1F) : ((regs_.shift >> 8) & 0x1F);
    writebacks_.push_back(wb);
  }

  // host clears of DISTORT before the outcomes, so that a set in the same cycle stays
  for (const Notice& n : notices) {
    if (n.kind != Notice::kWrite || (n.offset != 0x0E0 && n.offset != 0x0E4)) continue;
    int base = n.offset == 0x0E0 ? 0 : 32;
    for (int b = 0; b < 32; ++b)
      if (((n.data >> b) & 1) && base + b < channels_) chan_[base + b].distort = false;
  }

  while (!writebacks_.empty() && writebacks_.front().take + kWritebackDelay == cycle) {
    Writeback wb = writebacks_.front();
    writebacks_.pop_front();
    writeback(cycle, wb);
  }
  while (!in_flight_.empty() && in_flight_.front().written == cycle) {
    Entry e = in_flight_.front();
    in_flight_.pop_front();
    e.take = any_taken_ ? std::max(cycle + 1, last_take_ + kServiceSpacing) : cycle + 1;
    any_taken_ = true;
    last_take_ = e.take;
    chan_[e.chan].entry_take = e.take;
    queue_.push_back(e);
  }
  while (!queue_.empty() && queue_.front().take == cycle) {
    Entry e = queue_.front();
    queue_.pop_front();
    if (killed[e.chan]) e.stale = true;
    take_entry(cycle, e);
  }
  while (!outcomes_.empty() && outcomes_.front().take + kOutcomeDelay == cycle) {
    Entry e = outcomes_.front();
    outcomes_.pop_front();
    outcome(cycle, e);
  }

  // the notices and writes themselves, at the end of the cycle; a start wins over a stop
  for (const Notice& n : notices) {
    if (n.kind == Notice::kWrite) {
      if (n.offset != 0x0E0 && n.offset != 0x0E4) apply_write(n.offset, n.data);
      continue;
    }
    if (n.kind == Notice::kDump) continue;
    Channel& ch = chan_[n.chan];
    if (n.kind == Notice::kStop || n.kind == Notice::kLost) {
      bool started = false;
      for (const Notice& o : notices)
        if (o.kind == Notice::kStart && o.chan == n.chan) started = true;
      if (started) continue;
      ch.tracking = false;
      if (n.kind == Notice::kStop) {
        clear_window(ch);
        ch.skip = 0;
      }
    }
  }
  for (const Notice& n : notices) {
    Channel& ch = chan_[n.chan];
    if (n.kind == Notice::kStart) {
      ch.tracking = true;
      ch.gen = n.gen;
      clear_window(ch);
      ch.skip = 0;
      clear_metrics(ch);
      ch.early = n.early;
      ch.very_early = n.very_early;
      ch.counted = ch.skipped = ch.deadline_discards = 0;
    } else if (n.kind == Notice::kRecfg) {
      clear_window(ch);
      ch.skip = 2;
      if (n.early != ch.early || n.very_early != ch.very_early) {
        clear_metrics(ch);
        ch.config = (ch.config + 1) & 3;
        ch.early = n.early;
        ch.very_early = n.very_early;
      }
    }
  }

  note_irq(cycle);
}

void MonModel::writeback(uint64_t cycle, Writeback& wb) {
  if (wb.suppressed) return;
  Channel& ch = chan_[wb.chan];
  if (!ch.tracking || ch.gen != wb.gen) return;
  const uint32_t* r = wb.record;
  bool skipping = ch.skip > 0;
  if (skipping) ch.skip -= 1;
  bool enabled = regs_.ctrl & 1;
  bool settle = (r[0] >> 27) & 1;
  bool deadline = (r[0] >> 28) & 1;
  bool counts = enabled && r[1] != 1 && !settle && !deadline && !skipping;
  if (!counts) {
    if (skipping) ch.skipped += 1;
    if (deadline) {
      clear_window(ch);
      ch.deadline_discards += 1;
    }
    return;
  }
  unsigned band = (r[0] >> 14) & 3;
  for (int t = 0; t < 5; ++t)
    ch.sum[t] += tap_power(static_cast<int32_t>(r[4 + 2 * t]), static_cast<int32_t>(r[5 + 2 * t]), wb.shift);
  ch.n += 1;
  ch.counted += 1;
  unsigned w = (regs_.ctrl >> 4) & 0xF;
  if (ch.n >= (1u << w)) window_end(cycle, wb.chan, band);
}

void MonModel::window_end(uint64_t cycle, int chan, unsigned band) {
  Channel& ch = chan_[chan];
  unsigned w = (regs_.ctrl >> 4) & 0xF;
  int64_t corr[5];
  uint64_t u = 0;
  for (int t = 0; t < 5; ++t) {
    corr[t] = static_cast<int64_t>(ch.sum[t]) - (static_cast<int64_t>(regs_.noise[band & 1]) << w);
    u |= static_cast<uint64_t>(corr[t] ^ (corr[t] >> 42)) & ((1ull << 43) - 1);
  }
  int e = std::max(0, msb64(u) - 22);
  clear_window(ch);
  if (ch.entry_waiting) {
    overrun_ += 1;
    return;
  }
  Entry entry;
  entry.chan = chan;
  entry.gen = ch.gen;
  entry.config = ch.config;
  entry.band = band;
  for (int t = 0; t < 5; ++t) entry.c[t] = static_cast<int32_t>(corr[t] >> e);
  entry.written = cycle + (kEntryDelay - kWritebackDelay);
  ch.entry_waiting = true;
  in_flight_.push_back(entry);
}

void MonModel::take_entry(uint64_t cycle, Entry& entry) {
  Channel& ch = chan_[entry.chan];
  ch.entry_waiting = false;
  if (!ch.tracking || ch.gen != entry.gen || ch.config != entry.config) entry.stale = true;
  entry.take = cycle;
  outcomes_.push_back(entry);
}

void MonModel::outcome(uint64_t cycle, Entry& entry) {
  Channel& ch = chan_[entry.chan];
  Outcome log;
  log.cycle = cycle;
  log.chan = entry.chan;
  for (int t = 0; t < 5; ++t) log.c[t] = entry.c[t];
  if (entry.stale) {
    stale_ += 1;
    log.stale = true;
    log.distort = ch.distort;
    log.deviations = ch.deviations;
    log_.push_back(log);
    return;
  }
  const int32_t* c = entry.c;
  int32_t m[kMetrics] = {0, 0, 0, 0};
  bool weak = c[2] <= 0;
  if (!weak) {
    m[0] = div(static_cast<int64_t>(c[0]) - c[4], c[2], 14);
    m[1] = div(static_cast<int64_t>(c[1]) - c[3], c[2], 14);
    m[2] = div(static_cast<int64_t>(c[1]) + c[3], c[2], 13);
    m[3] = div(static_cast<int64_t>(c[0]) + c[4], c[2], 13);
  }
  for (int k = 0; k < kMetrics; ++k) ch.metric[k] = m[k];
  ch.valid = true;
  if (ch.windows < 0xFFFF) ch.windows += 1;
  windows_ += 1;
  bool deviation = false;
  if (weak) {
    ch.deviations = 0;
  } else {
    unsigned b = entry.band & 1;
    uint32_t lim[kMetrics] = {regs_.lim[b][0] & 0xFFFF, regs_.lim[b][0] >> 16, regs_.lim[b][1] & 0xFFFF,
                              regs_.lim[b][1] >> 16};
    uint32_t tol[kMetrics] = {regs_.tol[0] & 0xFFFF, regs_.tol[0] >> 16, regs_.tol[1] & 0xFFFF,
                              regs_.tol[1] >> 16};
    bool learned = ch.base_valid;
    for (int k = 0; k < kMetrics; ++k) {
      int64_t a = m[k] < 0 ? -static_cast<int64_t>(m[k]) : m[k];
      if (a > lim[k]) deviation = true;
      if (learned) {
        int64_t d = static_cast<int64_t>(m[k]) - (ch.base[k] >> 8);
        if ((d < 0 ? -d : d) > tol[k]) deviation = true;
      }
    }
    unsigned bshift = (regs_.ctrl >> 8) & 0xF;
    unsigned smooth = (regs_.ctrl >> 12) & 0xF;
    if (!learned) {
      for (int k = 0; k < kMetrics; ++k) ch.base[k] = wrap24(static_cast<int64_t>(ch.base[k]) + m[k]);
      ch.nb += 1;
      if (ch.nb == (1u << bshift)) {
        for (int k = 0; k < kMetrics; ++k)
          ch.base[k] = wrap24(static_cast<int64_t>(ch.base[k]) << (8 - std::min(bshift, 8u)));
        ch.base_valid = true;
      }
    } else if (!deviation) {
      for (int k = 0; k < kMetrics; ++k) {
        int64_t step = (static_cast<int64_t>(m[k]) * 256 - ch.base[k]) >> smooth;
        ch.base[k] = wrap24(ch.base[k] + step);
      }
    }
    if (deviation) {
      if (ch.deviations < 255) ch.deviations += 1;
    } else {
      ch.deviations = 0;
    }
    if (ch.deviations >= ((regs_.ctrl >> 16) & 0xFF)) ch.distort = true;
  }
  log.weak = weak;
  log.deviation = deviation;
  log.distort = ch.distort;
  log.deviations = ch.deviations;
  for (int k = 0; k < kMetrics; ++k) log.metric[k] = m[k];
  log_.push_back(log);
}

void MonModel::note_irq(uint64_t cycle) {
  bool level = false;
  for (int c = 0; c < channels_ && !level; ++c)
    if (chan_[c].distort && ((regs_.distort_en >> c) & 1)) level = true;
  if (level != irq_level_) {
    irq_level_ = level;
    irq_changes_[cycle + 2] = level;
  }
}

}  // namespace kgm
