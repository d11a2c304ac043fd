#pragma once
#include <cstdio>

#include "kg_top_util.h"

namespace kgt {

// front-end settings that make every stage of the 8-bit stream matter
inline kgm::FeSettings fe_settings() {
  kgm::FeSettings settings;
  settings.dc_enable = true;
  settings.dc_shift = 9;
  settings.blank_enable = true;
  settings.blank_threshold = 26;
  settings.blank_holdoff = 12;
  settings.agc_enable = true;
  settings.agc_window = 13;
  settings.agc_setpoint = 18;
  settings.agc_gain = 16;
  settings.agc_level = 11;
  settings.hist_window = 16;
  return settings;
}

inline void write_fe(kg::Bench& bench, const kgm::FeSettings& s) {
  const uint32_t fe = KG_FE_BASE(0);
  kgt::write_ok(bench, fe + KG_FE_DC_CTRL, (s.dc_enable ? KG_FE_DC_CTRL_ENABLE : 0) | KG_FE_DC_CTRL_SHIFT(s.dc_shift),
                "DC_CTRL");
  kgt::write_ok(bench, fe + KG_FE_BLANK_CTRL,
                (s.blank_enable ? KG_FE_BLANK_CTRL_ENABLE : 0) | KG_FE_BLANK_CTRL_THRESHOLD(s.blank_threshold),
                "BLANK_CTRL");
  kgt::write_ok(bench, fe + KG_FE_BLANK_HOLDOFF, s.blank_holdoff, "BLANK_HOLDOFF");
  kgt::write_ok(bench, fe + KG_FE_AGC_SETPOINT, s.agc_setpoint, "AGC_SETPOINT");
  kgt::write_ok(bench, fe + KG_FE_AGC_LOOP, KG_FE_AGC_LOOP_GAIN(s.agc_gain) | KG_FE_AGC_LOOP_LEVEL(s.agc_level),
                "AGC_LOOP");
  kgt::write_ok(bench, fe + KG_FE_AGC_CTRL,
                (s.agc_enable ? KG_FE_AGC_CTRL_ENABLE : 0) | KG_FE_AGC_CTRL_WINDOW(s.agc_window), "AGC_CTRL");
  kgt::write_ok(bench, fe + KG_FE_HIST_CTRL, KG_FE_HIST_CTRL_WINDOW(s.hist_window) | KG_FE_HIST_CTRL_START,
                "HIST_CTRL");
}

// The front end's registers after a band file, against the front-end model: DC estimates,
// counters, AGC word and count, histogram and the gain word at the port.
inline void check_fe_registers(kg::Bench& bench, const kgm::FrontEndModel& model, const char* when) {
  const uint32_t fe = KG_FE_BASE(0);
  char what[80];
  std::snprintf(what, sizeof what, "%s: DC_I", when);
  kgt::expect_read(bench, fe + KG_FE_DC_I, static_cast<uint32_t>(model.dc_i), what);
  std::snprintf(what, sizeof what, "%s: DC_Q", when);
  kgt::expect_read(bench, fe + KG_FE_DC_Q, static_cast<uint32_t>(model.dc_q), what);
  std::snprintf(what, sizeof what, "%s: SATS", when);
  kgt::expect_read(bench, fe + KG_FE_SATS, model.sats, what);
  std::snprintf(what, sizeof what, "%s: BLANKS", when);
  kgt::expect_read(bench, fe + KG_FE_BLANKS, model.blanks, what);
  std::snprintf(what, sizeof what, "%s: AGC_GAIN", when);
  kgt::expect_read(bench, fe + KG_FE_AGC_GAIN, (model.agc_acc >> 8) | ((model.agc_acc & 0xFF) << 16), what);
  std::snprintf(what, sizeof what, "%s: AGC_COUNT", when);
  kgt::expect_read(bench, fe + KG_FE_AGC_COUNT, model.agc_count, what);
  std::snprintf(what, sizeof what, "%s: HIST_STATUS", when);
  kgt::expect_read(bench, fe + KG_FE_HIST_STATUS,
                   (model.hist_busy ? KG_FE_HIST_STATUS_BUSY : 0) | (model.hist_done ? KG_FE_HIST_STATUS_DONE : 0), what);
  for (unsigned k = 0; k < 16; k++) {
    std::snprintf(what, sizeof what, "%s: HIST_I[%u]", when, k);
    kgt::expect_read(bench, fe + KG_FE_HIST_I(k), model.hist_i[k], what);
    std::snprintf(what, sizeof what, "%s: HIST_Q[%u]", when, k);
    kgt::expect_read(bench, fe + KG_FE_HIST_Q(k), model.hist_q[k], what);
  }
  bench.run(200);
  bench.checks.expect(bench.fe[0].gain == model.gain_word(), "%s: fe_gain %u, model %u", when, bench.fe[0].gain,
                      model.gain_word());
}

}  // namespace kgt
