#include "kg_model.h"
#include "kg_regs.h"

namespace kgm {

std::vector<RegisterReset> reset_values(const Build& build) {
  std::vector<RegisterReset> regs = {
      {KG_HOST_BASE + KG_ID, KG_ID_VALUE, "ID"},
      {KG_HOST_BASE + KG_BUILD, build.build_word(), "BUILD"},
      {KG_HOST_BASE + KG_CTRL, 0, "CTRL"},
      {KG_HOST_BASE + KG_STATUS, 0, "STATUS"},
      {KG_HOST_BASE + KG_IRQ_STATUS, 0, "IRQ_STATUS"},
      {KG_HOST_BASE + KG_IRQ_ENABLE, 0, "IRQ_ENABLE"},
      {KG_HOST_BASE + KG_CYCLES_HI, 0, "CYCLES_HI"},
      {KG_HOST_BASE + KG_RB_TIMEOUTS, 0, "RB_TIMEOUTS"},

      {KG_RS_BASE + KG_RS_STATUS, 0, "RS STATUS"},
      {KG_RS_BASE + KG_RS_PROGRESS, 0, "RS PROGRESS"},
      {KG_RS_BASE + KG_RS_SNAP_INFO, 0, "RS SNAP_INFO"},
      {KG_RS_BASE + KG_RS_SNAP_FLAGS_LO, 0, "RS SNAP_FLAGS_LO"},
      {KG_RS_BASE + KG_RS_SNAP_FLAGS_HI, 0, "RS SNAP_FLAGS_HI"},
      {KG_RS_BASE + KG_RS_ORIGIN_LO, 0, "RS ORIGIN_LO"},
      {KG_RS_BASE + KG_RS_ORIGIN_HI, 0, "RS ORIGIN_HI"},
      {KG_RS_BASE + KG_RS_SCALE0, 0x0220, "RS SCALE0"},
      {KG_RS_BASE + KG_RS_SCALE1, 0x04C0, "RS SCALE1"},
      {KG_RS_BASE + KG_RS_TIMEOUT, 0x000DBC90, "RS TIMEOUT"},
      {KG_RS_BASE + KG_RS_CAP_DONE_COUNT, 0, "RS CAP_DONE_COUNT"},
      {KG_RS_BASE + KG_RS_CAP_ABORT_COUNT, 0, "RS CAP_ABORT_COUNT"},
      {KG_RS_BASE + KG_RS_LOAD_DONE_COUNT, 0, "RS LOAD_DONE_COUNT"},
      {KG_RS_BASE + KG_RS_LOAD_ERR_COUNT, 0, "RS LOAD_ERR_COUNT"},
      {KG_RS_BASE + KG_RS_CLIP_COUNT, 0, "RS CLIP_COUNT"},

      {KG_ACQ_BASE + KG_ACQ_STATUS, 0, "ACQ STATUS"},
      {KG_ACQ_BASE + KG_ACQ_JOBS_IN, 0, "ACQ JOBS_IN"},
      {KG_ACQ_BASE + KG_ACQ_JOBS_DONE, 0, "ACQ JOBS_DONE"},
      {KG_ACQ_BASE + KG_ACQ_SCHED_CODE, 0x007F, "ACQ SCHED_CODE"},
      {KG_ACQ_BASE + KG_ACQ_SCHED_FWD, 0, "ACQ SCHED_FWD"},
      {KG_ACQ_BASE + KG_ACQ_SCHED_INV, 0x0001, "ACQ SCHED_INV"},
      {KG_ACQ_BASE + KG_ACQ_DWELL_FACTOR, 0x30, "ACQ DWELL_FACTOR"},
      {KG_ACQ_BASE + KG_ACQ_HO_LEAD, 2, "ACQ HO_LEAD"},
      {KG_ACQ_BASE + KG_ACQ_CODE_PERIOD(0), 1023, "ACQ CODE_PERIOD(0)"},
      {KG_ACQ_BASE + KG_ACQ_CODE_RATE(0), 107374182, "ACQ CODE_RATE(0)"},
      {KG_ACQ_BASE + KG_ACQ_CODE_AID(0), 4467, "ACQ CODE_AID(0)"},

      {KG_CORR_BASE + KG_CORR_DEAD_TIMEOUT, 0x10000, "CORR DEAD_TIMEOUT"},
      {KG_CORR_BASE + KG_CORR_CNT_DEADLINE, 0, "CORR CNT_DEADLINE"},
      {KG_CORR_BASE + KG_CORR_CNT_LATE, 0, "CORR CNT_LATE"},
      {KG_CORR_BASE + KG_CORR_CNT_MISSED, 0, "CORR CNT_MISSED"},
      {KG_CORR_BASE + KG_CORR_CNT_OVERRUN, 0, "CORR CNT_OVERRUN"},
      {KG_CORR_BASE + KG_CORR_CNT_EPOCH_IGN, 0, "CORR CNT_EPOCH_IGN"},
      {KG_CORR_BASE + KG_CORR_CMD_CODE_FRAC, 0, "CORR CMD_CODE_FRAC"},
      {KG_CORR_BASE + KG_CORR_CMD_CODE_CHIP, 0, "CORR CMD_CODE_CHIP"},
      {KG_CORR_BASE + KG_CORR_CMD_CODE_RATE, 0, "CORR CMD_CODE_RATE"},
      {KG_CORR_BASE + KG_CORR_CMD_CARR_PHASE, 0, "CORR CMD_CARR_PHASE"},
      {KG_CORR_BASE + KG_CORR_CMD_CARR_RATE, 0, "CORR CMD_CARR_RATE"},
      {KG_CORR_BASE + KG_CORR_CMD_AIDING, 0, "CORR CMD_AIDING"},
      {KG_CORR_BASE + KG_CORR_CMD_BLOCK_LO, 0, "CORR CMD_BLOCK_LO"},
      {KG_CORR_BASE + KG_CORR_CMD_BLOCK_HI, 0, "CORR CMD_BLOCK_HI"},
      {KG_CORR_BASE + KG_CORR_CMD_CONFIG, 0, "CORR CMD_CONFIG"},
      {KG_CORR_BASE + KG_CORR_CMD_TIMELINE, 0, "CORR CMD_TIMELINE"},

      {KG_TRK_BASE + KG_TRK_CTRL, 0x00000008, "TRK CTRL"},
      {KG_TRK_BASE + KG_TRK_MODE, 0x01F40064, "TRK MODE"},
      {KG_TRK_BASE + KG_TRK_PLI_CTRL, 5, "TRK PLI_CTRL"},
      {KG_TRK_BASE + KG_TRK_PLI_ON, 0x00080000, "TRK PLI_ON"},
      {KG_TRK_BASE + KG_TRK_PLI_OFF, 0x00040000, "TRK PLI_OFF"},
      {KG_TRK_BASE + KG_TRK_CN0_CTRL, 0x00000307, "TRK CN0_CTRL"},
      {KG_TRK_BASE + KG_TRK_CN0_OFFSET, 7680, "TRK CN0_OFFSET"},
      {KG_TRK_BASE + KG_TRK_CN0_THRESH, 0x1E002000, "TRK CN0_THRESH"},
      {KG_TRK_BASE + KG_TRK_BITSYNC, 0x0000030A, "TRK BITSYNC"},
      {KG_TRK_BASE + KG_TRK_REACQ_JOB0, 0, "TRK REACQ_JOB0"},
      {KG_TRK_BASE + KG_TRK_REACQ_JOB1, 0x60004D03 & ~0x00FF0000u, "TRK REACQ_JOB1"},
      {KG_TRK_BASE + KG_TRK_REACQ_JOB2, 260, "TRK REACQ_JOB2"},
      {KG_TRK_BASE + KG_TRK_STALE, 0, "TRK STALE"},
      {KG_TRK_BASE + KG_TRK_LOSSES, 0, "TRK LOSSES"},

      {KG_MEAS_BASE + KG_MEAS_CTRL, 0, "MEAS CTRL"},
      {KG_MEAS_BASE + KG_MEAS_PERIOD, 4092000, "MEAS PERIOD"},
      {KG_MEAS_BASE + KG_MEAS_EPOCH_COUNT, 0, "MEAS EPOCH_COUNT"},
      {KG_MEAS_BASE + KG_MEAS_REFUSED, 0, "MEAS REFUSED"},
      {KG_MEAS_BASE + KG_MEAS_STATUS, 0, "MEAS STATUS"},
      {KG_MEAS_BASE + KG_MEAS_TM_COUNT, 0, "MEAS TM_COUNT"},
      {KG_MEAS_BASE + KG_MEAS_LATE, 0, "MEAS LATE"},
      {KG_MEAS_BASE + KG_MEAS_TIMEOUT, 0x02000000, "MEAS TIMEOUT"},
      {KG_MEAS_BASE + KG_MEAS_TIMEOUTS, 0, "MEAS TIMEOUTS"},

      {KG_MEAS_BASE + KG_PPS_CTRL, 0, "PPS_CTRL"},
      {KG_MEAS_BASE + KG_PPS_STATUS, 0, "PPS_STATUS"},
      {KG_MEAS_BASE + KG_PPS_START_FRAC, 0, "PPS START_FRAC"},
      {KG_MEAS_BASE + KG_PPS_START_LO, 0, "PPS START_LO"},
      {KG_MEAS_BASE + KG_PPS_START_HI, 0, "PPS START_HI"},
      {KG_MEAS_BASE + KG_PPS_PERIOD_FRAC, 0, "PPS PERIOD_FRAC"},
      {KG_MEAS_BASE + KG_PPS_PERIOD_INT, 40920000, "PPS PERIOD_INT"},
      {KG_MEAS_BASE + KG_PPS_STEP_FRAC, 0, "PPS STEP_FRAC"},
      {KG_MEAS_BASE + KG_PPS_STEP_INT, 0, "PPS STEP_INT"},
      {KG_MEAS_BASE + KG_PPS_WIDTH, 4092000, "PPS WIDTH"},
      {KG_MEAS_BASE + KG_PPS_NEXT_LO, 0, "PPS NEXT_LO"},
      {KG_MEAS_BASE + KG_PPS_NEXT_HI, 0, "PPS NEXT_HI"},
      {KG_MEAS_BASE + KG_PPS_MARK_LO, 0, "PPS MARK_LO"},
      {KG_MEAS_BASE + KG_PPS_MARK_HI, 0, "PPS MARK_HI"},
      {KG_MEAS_BASE + KG_PPS_PULSES, 0, "PPS PULSES"},
      {KG_MEAS_BASE + KG_PPS_MISSES, 0, "PPS MISSES"},
      {KG_MEAS_BASE + KG_PPS_MARKS, 0, "PPS MARKS"},
      {KG_MEAS_BASE + KG_PPS_OVERRUNS, 0, "PPS OVERRUNS"},
      {KG_MEAS_BASE + KG_PPS_IRQ, 0, "PPS_IRQ"},
      {KG_MEAS_BASE + KG_PPS_IRQ_EN, 0, "PPS_IRQ_EN"},
  };
  for (unsigned r = 0; r < 3; r++) {
    regs.push_back({KG_RING_BASE(r) + KG_RING_ADDR, 0, "ring BASE"});
    regs.push_back({KG_RING_BASE(r) + KG_RING_SIZE, 0, "ring SIZE"});
    regs.push_back({KG_RING_BASE(r) + KG_RING_WR_INDEX, 0, "ring WR_INDEX"});
    regs.push_back({KG_RING_BASE(r) + KG_RING_RD_INDEX, 0, "ring RD_INDEX"});
    regs.push_back({KG_RING_BASE(r) + KG_RING_CTRL, 0, "ring CTRL"});
    regs.push_back({KG_RING_BASE(r) + KG_RING_STATUS, 0, "ring STATUS"});
    regs.push_back({KG_RING_BASE(r) + KG_RING_DROPS, 0, "ring DROPS"});
  }
  for (unsigned w = 0; w < 8; w++) regs.push_back({KG_ACQ_BASE + KG_ACQ_JOB(w), 0, "ACQ JOB"});
  for (unsigned c = 0; c < build.channels; c++) {
    regs.push_back({KG_CORR_BASE + KG_CORR_CHAN_STATUS(c), 0, "CORR CHAN_STATUS"});
    regs.push_back({KG_CORR_BASE + KG_CORR_CHAN_BLOCK(c), 0, "CORR CHAN_BLOCK"});
  }
  for (unsigned b = 0; b < build.bands; b++) {
    regs.push_back({KG_CORR_BASE + KG_CORR_HO_CONFIG(b), 0x10080000, "CORR HO_CONFIG"});
    regs.push_back({KG_CORR_BASE + KG_CORR_HO_AIDING(b), 0, "CORR HO_AIDING"});
    regs.push_back({KG_CORR_BASE + KG_CORR_BAND_BLOCK(b), 0, "CORR BAND_BLOCK"});
    regs.push_back({KG_MEAS_BASE + KG_MEAS_TM_LO(b), 0, "MEAS TM_LO"});
    regs.push_back({KG_MEAS_BASE + KG_MEAS_EPOCH_LO(b), 0, "MEAS EPOCH_LO"});
  }
  for (unsigned b = 0; b < build.bands; b++) {
    uint32_t fe = KG_FE_BASE(b);
    regs.push_back({fe + KG_FE_AGC_CTRL, 0x00001000, "FE AGC_CTRL"});
    regs.push_back({fe + KG_FE_AGC_SETPOINT, 12, "FE AGC_SETPOINT"});
    regs.push_back({fe + KG_FE_AGC_LOOP, 0x000D0010, "FE AGC_LOOP"});
    regs.push_back({fe + KG_FE_AGC_MANUAL, 32, "FE AGC_MANUAL"});
    regs.push_back({fe + KG_FE_AGC_GAIN, 0x00000020, "FE AGC_GAIN"});
    regs.push_back({fe + KG_FE_AGC_COUNT, 0, "FE AGC_COUNT"});
    regs.push_back({fe + KG_FE_BLANK_CTRL, 0x00001E00, "FE BLANK_CTRL"});
    regs.push_back({fe + KG_FE_BLANK_HOLDOFF, 0, "FE BLANK_HOLDOFF"});
    regs.push_back({fe + KG_FE_DC_CTRL, 0x00001001, "FE DC_CTRL"});
    regs.push_back({fe + KG_FE_HIST_CTRL, 0x00000010, "FE HIST_CTRL"});
    regs.push_back({fe + KG_FE_HIST_STATUS, 0, "FE HIST_STATUS"});
    regs.push_back({fe + KG_FE_DROPS, 0, "FE DROPS"});
    regs.push_back({fe + KG_FE_GAPS, 0, "FE GAPS"});
    regs.push_back({fe + KG_FE_SATS, 0, "FE SATS"});
    regs.push_back({fe + KG_FE_BLANKS, 0, "FE BLANKS"});
    regs.push_back({fe + KG_FE_TIMELINE, 0, "FE TIMELINE"});
    regs.push_back({fe + KG_FE_COUNT_HI, 0, "FE COUNT_HI"});

    uint32_t ic = KG_IC_BASE(b);
    regs.push_back({ic + KG_IC_REQ_CTRL, 8, "IC REQ_CTRL"});
    regs.push_back({ic + KG_IC_REQ_TARGET, 128, "IC REQ_TARGET"});
    regs.push_back({ic + KG_IC_REQ_SCALE, 32, "IC REQ_SCALE"});
    regs.push_back({ic + KG_IC_NOTCH_ENGAGE, 0x3F9, "IC NOTCH_ENGAGE"});
    regs.push_back({ic + KG_IC_NOTCH_RELEASE, 0x3F5, "IC NOTCH_RELEASE"});
    regs.push_back({ic + KG_IC_NOTCH_HOLD, 256, "IC NOTCH_HOLD"});
    regs.push_back({ic + KG_IC_NOTCH_SETTLE, 2048, "IC NOTCH_SETTLE"});
    for (unsigned n = 0; n < 2; n++) {
      regs.push_back({ic + KG_IC_NOTCH_BASE(n) + KG_IC_NOTCH_CTRL, 0, "IC NOTCH_CTRL"});
      regs.push_back({ic + KG_IC_NOTCH_BASE(n) + KG_IC_NOTCH_FREQ, 0, "IC NOTCH_FREQ"});
      regs.push_back({ic + KG_IC_NOTCH_BASE(n) + KG_IC_NOTCH_DEPTH, 0, "IC NOTCH_DEPTH"});
      regs.push_back({ic + KG_IC_NOTCH_BASE(n) + KG_IC_NOTCH_STATUS, 0, "IC NOTCH_STATUS"});
    }
  }
  if (build.bands > 1) {
    regs.push_back({KG_ACQ_BASE + KG_ACQ_CODE_PERIOD(1), 10230, "ACQ CODE_PERIOD(1)"});
    regs.push_back({KG_ACQ_BASE + KG_ACQ_CODE_RATE(1), 1073741824, "ACQ CODE_RATE(1)"});
    regs.push_back({KG_ACQ_BASE + KG_ACQ_CODE_AID(1), 59814, "ACQ CODE_AID(1)"});
  }
  for (const RegisterRule& rule : monitor_writable(build)) regs.push_back({rule.addr, rule.reset, rule.name});
  for (const RegisterReset& reg : monitor_read_only(build)) regs.push_back(reg);
  regs.push_back({KG_TRK_BASE + mon::kDistortLo, 0, "MON_DISTORT_LO"});
  regs.push_back({KG_TRK_BASE + mon::kDistortHi, 0, "MON_DISTORT_HI"});
  return regs;
}

namespace {

bool never(uint32_t) { return false; }

bool ctrl_refused(uint32_t value) {
  unsigned w = (value >> 4) & 0xF, b = (value >> 8) & 0xF, n = (value >> 16) & 0xFF;
  return w < 4 || w > 10 || b > 8 || n == 0;
}

bool shift_refused(uint32_t value) { return (value & 0x1F) > 16 || ((value >> 8) & 0x1F) > 16; }

// channel bits of the build in the low and high words of a 64-bit channel mask
uint32_t channel_mask(const Build& build, unsigned word) {
  unsigned first = 32 * word;
  if (build.channels <= first) return 0;
  unsigned count = build.channels - first;
  return count >= 32 ? 0xFFFFFFFFu : (1u << count) - 1;
}

}  // namespace

std::vector<RegisterRule> monitor_writable(const Build& build) {
  const uint32_t trk = KG_TRK_BASE;
  std::vector<RegisterRule> regs = {
      {trk + mon::kCtrl, "MON_CTRL", mon::kCtrlReset, 0x00FFFFF1, ctrl_refused},
      {trk + mon::kShift, "MON_SHIFT", build.bands > 1 ? mon::kShiftReset : mon::kShiftReset & 0x1F,
       build.bands > 1 ? 0x1F1Fu : 0x001Fu, shift_refused},
      {trk + mon::kNoise0, "MON_NOISE0", 0, 0xFFFFFFFF, never},
      {trk + mon::kTol0, "MON_TOL0", mon::kTolReset, 0xFFFFFFFF, never},
      {trk + mon::kTol1, "MON_TOL1", mon::kTolReset, 0xFFFFFFFF, never},
      {trk + mon::kLim0Band0, "MON_LIM0_0", mon::kLimReset, 0xFFFFFFFF, never},
      {trk + mon::kLim1Band0, "MON_LIM1_0", mon::kLimReset, 0xFFFFFFFF, never},
      {trk + mon::kSel, "MON_SEL", 0, 0x3F, never},
      {trk + mon::kDistortEnLo, "MON_DISTORT_EN_LO", 0, channel_mask(build, 0), never},
      {trk + mon::kDistortEnHi, "MON_DISTORT_EN_HI", 0, channel_mask(build, 1), never},
      {KG_HOST_BASE + mon::kIrqLevelEn, "IRQ_LEVEL_EN", 0, 0x3, never},
  };
  if (build.bands > 1) {
    regs.push_back({trk + mon::kNoise1, "MON_NOISE1", 0, 0xFFFFFFFF, never});
    regs.push_back({trk + mon::kLim0Band1, "MON_LIM0_1", mon::kLimReset, 0xFFFFFFFF, never});
    regs.push_back({trk + mon::kLim1Band1, "MON_LIM1_1", mon::kLimReset, 0xFFFFFFFF, never});
  }
  return regs;
}

std::vector<RegisterReset> monitor_read_only(const Build&) {
  const uint32_t trk = KG_TRK_BASE;
  return {
      {trk + mon::kMetric0, 0, "MON_METRIC0"},      {trk + mon::kMetric1, 0, "MON_METRIC1"},
      {trk + mon::kBase0, 0, "MON_BASE0"},          {trk + mon::kBase1, 0, "MON_BASE1"},
      {trk + mon::kState, 0, "MON_STATE"},          {trk + mon::kStale, 0, "MON_STALE"},
      {trk + mon::kOverrun, 0, "MON_OVERRUN"},      {trk + mon::kWindows, 0, "MON_WINDOWS"},
      {KG_HOST_BASE + mon::kIrqLevel, 0, "IRQ_LEVEL"},
  };
}

std::vector<uint32_t> monitor_missing(const Build& build) {
  if (build.bands > 1) return {};
  return {KG_TRK_BASE + mon::kNoise1, KG_TRK_BASE + mon::kLim0Band1, KG_TRK_BASE + mon::kLim1Band1};
}

}  // namespace kgm
