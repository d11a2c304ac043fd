#ifndef KG_REGS_H
#define KG_REGS_H

/* unit windows */
#define KG_HOST_BASE 0x0000u
#define KG_FE_BASE(b) (0x1000u + 0x400u * (b))
#define KG_IC_BASE(b) (0x2000u + 0x400u * (b))
#define KG_RS_BASE 0x3000u
#define KG_CG_BASE 0x4000u
#define KG_ACQ_BASE 0x5000u
#define KG_CORR_BASE 0x6000u
#define KG_TRK_BASE 0x7000u
#define KG_MEAS_BASE 0x8000u

/* host window */
#define KG_ID 0x000u
#define KG_ID_VALUE 0x4B474E53u
#define KG_BUILD 0x004u
#define KG_CTRL 0x008u
#define KG_CTRL_SOFT_RST (1u << 0)
#define KG_STATUS 0x00Cu
#define KG_STATUS_SOFT_RST_BUSY (1u << 0)
#define KG_IRQ_STATUS 0x010u
#define KG_IRQ_ENABLE 0x014u
#define KG_IRQ_LEVEL 0x024u
#define KG_IRQ_LEVEL_EN 0x028u
#define KG_IRQ_LEVEL_DISTORT (1u << 0)
#define KG_IRQ_LEVEL_TIME (1u << 1)

/* rings: 0 results, 1 dumps, 2 measurements */
#define KG_RING_RESULT 0u
#define KG_RING_DUMP 1u
#define KG_RING_MEAS 2u
#define KG_RING_BASE(r) (0x040u + 0x20u * (r))
#define KG_RING_ADDR 0x00u
#define KG_RING_SIZE 0x04u
#define KG_RING_WR_INDEX 0x08u
#define KG_RING_RD_INDEX 0x0Cu
#define KG_RING_CTRL 0x10u
#define KG_RING_CTRL_ENABLE (1u << 0)
#define KG_RING_CTRL_RESTART (1u << 1)
#define KG_RING_STATUS 0x14u
#define KG_RING_STATUS_STOPPED (1u << 0)
#define KG_RING_STATUS_FULL (1u << 1)
#define KG_RING_DROPS 0x18u

/* host status and counters */
#define KG_STATUS_LOAD_BUSY (1u << 1)
#define KG_STATUS_LOAD_ERROR (1u << 2)
#define KG_STATUS_LOAD_RESP(s) (((s) >> 4) & 3u)
#define KG_CYCLES_LO 0x018u
#define KG_CYCLES_HI 0x01Cu
#define KG_RB_TIMEOUTS 0x020u
#define KG_RING_STATUS_RESP(s) (((s) >> 2) & 3u)
#define KG_RING_SIZE_MAX 16u

/* interrupt status bits */
#define KG_IRQ_RESULT (1u << 0)
#define KG_IRQ_RES_RING_ERR (1u << 1)
#define KG_IRQ_DUMP_RING_ERR (1u << 2)
#define KG_IRQ_MEAS_RING_ERR (1u << 3)
#define KG_IRQ_DUMP_DROP (1u << 4)
#define KG_IRQ_MEAS_DROP (1u << 5)
#define KG_IRQ_SOFT_RESET_DONE (1u << 6)
#define KG_IRQ_LOAD_ERR (1u << 7)
#define KG_IRQ_FE(b, e) (1u << (8u + 4u * (b) + (e)))
#define KG_IRQ_IC(b, e) (1u << (16u + 2u * (b) + (e)))
#define KG_IRQ_ACQ(e) (1u << (20u + (e)))
#define KG_IRQ_CORR(e) (1u << (24u + (e)))
#define KG_IRQ_TRK(e) (1u << (28u + (e)))
#define KG_IRQ_MEAS(e) (1u << (30u + (e)))

/* records */
#define KG_REC_BYTES 64u
#define KG_REC_TYPE_RESULT 1u
#define KG_REC_TYPE_DUMP 2u
#define KG_REC_TYPE_MEAS 3u
#define KG_REC_TYPE_TIME 4u

#define KG_RES_DONE 0u
#define KG_RES_REJECT_REUSE 1u
#define KG_RES_ABORT_BAND 2u
#define KG_RES_FLUSHED 3u
#define KG_RES_LOAD_ERROR 4u
#define KG_RES_BAD_JOB 5u
#define KG_RES_ABORT_NO_SAMPLES 6u
#define KG_RES_ABORT_SOFT_RESET 7u

#define KG_HO_NONE 0u
#define KG_HO_ACCEPTED 1u
#define KG_HO_REFUSED_BUSY 2u
#define KG_HO_REFUSED_TIMELINE 3u
#define KG_HO_REFUSED_GENERATION 4u
#define KG_HO_NOT_DETECTED 5u

#define KG_LATCH_OK 0u
#define KG_LATCH_STOPPED 1u
#define KG_LATCH_BAND_RESET 2u
#define KG_LATCH_DEADLINE 3u
#define KG_LATCH_BAND_DEAD 4u

/* job descriptor */
#define KG_JOB_WORDS 8u
#define KG_JOB_SRC_CAPTURE 0u
#define KG_JOB_SRC_REUSE 1u
#define KG_JOB_SRC_LOAD 2u

/* code descriptors */
#define KG_CODE_DESCS 64u
#define KG_DESC_WORDS 8u
#define KG_CG_DESC(n) (0x000u + 0x20u * (n))
#define KG_CG_CODEMEM(w) (0x800u + 4u * (w))

/* front-end registers */
#define KG_FE_AGC_CTRL 0x000u
#define KG_FE_AGC_CTRL_ENABLE (1u << 0)
#define KG_FE_AGC_CTRL_WINDOW(n) (((n) & 0x1Fu) << 8)
#define KG_FE_AGC_SETPOINT 0x004u
#define KG_FE_AGC_LOOP 0x008u
#define KG_FE_AGC_LOOP_GAIN(k) ((k) & 0xFFu)
#define KG_FE_AGC_LOOP_LEVEL(l) (((l) & 0xFu) << 16)
#define KG_FE_AGC_MANUAL 0x00Cu
#define KG_FE_AGC_GAIN 0x010u
#define KG_FE_AGC_COUNT 0x014u
#define KG_FE_BLANK_CTRL 0x020u
#define KG_FE_BLANK_CTRL_ENABLE (1u << 0)
#define KG_FE_BLANK_CTRL_THRESHOLD(t) (((t) & 0x1Fu) << 8)
#define KG_FE_BLANK_HOLDOFF 0x024u
#define KG_FE_DC_CTRL 0x030u
#define KG_FE_DC_CTRL_ENABLE (1u << 0)
#define KG_FE_DC_CTRL_SHIFT(k) (((k) & 0x1Fu) << 8)
#define KG_FE_DC_I 0x034u
#define KG_FE_DC_Q 0x038u
#define KG_FE_HIST_CTRL 0x040u
#define KG_FE_HIST_CTRL_WINDOW(n) ((n) & 0x1Fu)
#define KG_FE_HIST_CTRL_START (1u << 8)
#define KG_FE_HIST_STATUS 0x044u
#define KG_FE_HIST_STATUS_BUSY (1u << 0)
#define KG_FE_HIST_STATUS_DONE (1u << 1)
#define KG_FE_DROPS 0x050u
#define KG_FE_GAPS 0x054u
#define KG_FE_SATS 0x058u
#define KG_FE_BLANKS 0x05Cu
#define KG_FE_TIMELINE 0x060u
#define KG_FE_COUNT_LO 0x068u
#define KG_FE_COUNT_HI 0x06Cu
#define KG_FE_HIST_I(k) (0x100u + 4u * (k))
#define KG_FE_HIST_Q(k) (0x140u + 4u * (k))
#define KG_FE_EVT_BREAK 0u
#define KG_FE_EVT_GAP 1u
#define KG_FE_EVT_SAT 2u
#define KG_FE_EVT_BLANK 3u

/* canceller registers */
#define KG_IC_REQ_CTRL 0x000u
#define KG_IC_REQ_CTRL_SHIFT(k) ((k) & 0xFu)
#define KG_IC_REQ_CTRL_FREEZE (1u << 8)
#define KG_IC_REQ_TARGET 0x004u
#define KG_IC_REQ_SCALE 0x008u
#define KG_IC_NOTCH_ENGAGE 0x020u
#define KG_IC_NOTCH_RELEASE 0x024u
#define KG_IC_NOTCH_HOLD 0x028u
#define KG_IC_NOTCH_SETTLE 0x02Cu
#define KG_IC_NOTCH_BASE(n) (0x040u + 0x10u * (n))
#define KG_IC_NOTCH_CTRL 0x0u
#define KG_IC_NOTCH_CTRL_ENABLE (1u << 0)
#define KG_IC_NOTCH_CTRL_FREEZE (1u << 1)
#define KG_IC_NOTCH_CTRL_BYPASS (1u << 2)
#define KG_IC_NOTCH_CTRL_POLE(k) (((k) & 0xFu) << 4)
#define KG_IC_NOTCH_CTRL_STEP(s) (((s) & 0xFu) << 8)
#define KG_IC_NOTCH_FREQ 0x4u
#define KG_IC_NOTCH_DEPTH 0x8u
#define KG_IC_NOTCH_STATUS 0xCu
#define KG_IC_NOTCH_STATUS_ENGAGED (1u << 0)
#define KG_IC_NOTCH_STATUS_SETTLING (1u << 1)
#define KG_IC_NOTCH_STATUS_FROZEN (1u << 2)
#define KG_IC_NOTCH_STATUS_BYPASSED (1u << 3)
#define KG_IC_NOTCH_STATUS_COUNT(v) (((v) >> 16) & 0xFFFFu)
#define KG_IC_EVT_ENGAGE 0u
#define KG_IC_EVT_RELEASE 1u

/* resampler registers */
#define KG_RS_STATUS 0x000u
#define KG_RS_STATUS_STATE(v) ((v) & 0x3u)
#define KG_RS_STATUS_SNAP_VALID (1u << 4)
#define KG_RS_STATUS_ABORT_CAUSE(v) (((v) >> 8) & 0x7u)
#define KG_RS_PROGRESS 0x004u
#define KG_RS_SNAP_INFO 0x008u
#define KG_RS_SNAP_FLAGS_LO 0x00Cu
#define KG_RS_SNAP_FLAGS_HI 0x010u
#define KG_RS_ORIGIN_LO 0x014u
#define KG_RS_ORIGIN_HI 0x018u
#define KG_RS_SCALE0 0x020u
#define KG_RS_SCALE1 0x024u
#define KG_RS_TIMEOUT 0x028u
#define KG_RS_CAP_DONE_COUNT 0x030u
#define KG_RS_CAP_ABORT_COUNT 0x034u
#define KG_RS_LOAD_DONE_COUNT 0x038u
#define KG_RS_LOAD_ERR_COUNT 0x03Cu
#define KG_RS_CLIP_COUNT 0x040u

/* code generator registers */
#define KG_CG_DESC_WORD(n, w) (0x000u + 0x20u * (n) + 4u * (w))
#define KG_CG_KIND_MEMORY (1u << 0)
#define KG_CG_BOC (1u << 1)
#define KG_CG_CODEMEM_WORDS 512u

/* acquisition registers */
#define KG_ACQ_JOB(w) (0x000u + 4u * (w))
#define KG_ACQ_JOB_PUSH 0x020u
#define KG_ACQ_FLUSH 0x024u
#define KG_ACQ_STATUS 0x028u
#define KG_ACQ_STATUS_DEPTH(v) ((v) & 0x3Fu)
#define KG_ACQ_STATUS_BUSY (1u << 8)
#define KG_ACQ_STATUS_FULL (1u << 9)
#define KG_ACQ_STATUS_FLUSHING (1u << 10)
#define KG_ACQ_JOBS_IN 0x02Cu
#define KG_ACQ_JOBS_DONE 0x030u
#define KG_ACQ_SCHED_CODE 0x034u
#define KG_ACQ_SCHED_FWD 0x038u
#define KG_ACQ_SCHED_INV 0x03Cu
#define KG_ACQ_SCHED_CODE_RESET 0x007Fu
#define KG_ACQ_SCHED_FWD_RESET 0x0000u
#define KG_ACQ_SCHED_INV_RESET 0x0001u
#define KG_ACQ_DWELL_FACTOR_RESET 0x30u
#define KG_ACQ_DWELL_FACTOR 0x040u
#define KG_ACQ_HO_LEAD 0x044u
#define KG_ACQ_CODE_PERIOD(b) (0x100u + 0x10u * (b))
#define KG_ACQ_CODE_RATE(b) (0x104u + 0x10u * (b))
#define KG_ACQ_CODE_AID(b) (0x108u + 0x10u * (b))
#define KG_ACQ_EVT_JOB_DONE 0u
#define KG_ACQ_EVT_QUEUE_FULL 1u
#define KG_ACQ_EVT_HANDOFF_REFUSED 2u
#define KG_ACQ_EVT_FLUSH_DONE 3u
#define KG_ACQ_JOB0_DWELL (1u << 22)
#define KG_ACQ_JOB0_CHIRP (1u << 23)
#define KG_ACQ_RES0_FINE_VALID (1u << 21)
#define KG_ACQ_RES0_FLIP (1u << 22)
#define KG_ACQ_RES0_REUSED (1u << 23)
#define KG_ACQ_RES_FINE_WORD 4u

/* correlator registers */
#define KG_CORR_CMD_CODE_FRAC 0x000u
#define KG_CORR_CMD_CODE_CHIP 0x004u
#define KG_CORR_CMD_CODE_RATE 0x008u
#define KG_CORR_CMD_CARR_PHASE 0x00Cu
#define KG_CORR_CMD_CARR_RATE 0x010u
#define KG_CORR_CMD_AIDING 0x014u
#define KG_CORR_CMD_BLOCK_LO 0x018u
#define KG_CORR_CMD_BLOCK_HI 0x01Cu
#define KG_CORR_CMD_CONFIG 0x020u
#define KG_CORR_CMD_CONFIG_VALUE(code, band, phase, e, v)                                   \
  (((code) & 0x3Fu) | (((band) & 3u) << 8) | (((phase) & 0x1Fu) << 10) | (((e) & 0x1Fu) << 16) | \
   (((v) & 0x1Fu) << 24))
#define KG_CORR_CMD_TIMELINE 0x024u
#define KG_CORR_CMD 0x028u
#define KG_CORR_OP_START 1u
#define KG_CORR_OP_STOP 2u
#define KG_CORR_OP_RECONFIG 3u
#define KG_CORR_HO_CONFIG(b) (0x040u + 4u * (b))
#define KG_CORR_HO_AIDING(b) (0x048u + 4u * (b))
#define KG_CORR_DEAD_TIMEOUT 0x050u
#define KG_CORR_CNT_DEADLINE 0x060u
#define KG_CORR_CNT_LATE 0x064u
#define KG_CORR_CNT_MISSED 0x068u
#define KG_CORR_CNT_OVERRUN 0x06Cu
#define KG_CORR_CNT_EPOCH_IGN 0x070u
#define KG_CORR_BAND_BLOCK(b) (0x080u + 4u * (b))
#define KG_CORR_BAND_STATUS 0x088u
#define KG_CORR_CHAN_STATUS(c) (0x100u + 8u * (c))
#define KG_CORR_CHAN_BLOCK(c) (0x104u + 8u * (c))
#define KG_CORR_ST_SCHEDULED (1u << 0)
#define KG_CORR_ST_RUNNING (1u << 1)
#define KG_CORR_ST_CMD_PENDING (1u << 2)
#define KG_CORR_ST_UPD_PENDING (1u << 3)
#define KG_CORR_ST_IN_LANE (1u << 4)
#define KG_CORR_ST_DEADLINE (1u << 8)
#define KG_CORR_ST_LATE (1u << 9)
#define KG_CORR_ST_MISSED (1u << 10)
#define KG_CORR_ST_BAND_RESET (1u << 11)
#define KG_CORR_ST_SLIP (1u << 12)
#define KG_CORR_EVT_DEADLINE 0u
#define KG_CORR_EVT_LATE_UPDATE 1u
#define KG_CORR_EVT_MISSED_CMD 2u
#define KG_CORR_EVT_BAND_BROKEN 3u

/* tracking registers */
#define KG_TRK_CTRL 0x000u
#define KG_TRK_CTRL_PLL_4Q(b) (1u << (b))
#define KG_TRK_CTRL_FLL_4Q (1u << 2)
#define KG_TRK_CTRL_FLL_ASSIST (1u << 3)
#define KG_TRK_CTRL_REACQ_EN (1u << 4)
#define KG_TRK_MODE 0x004u
#define KG_TRK_PLI_CTRL 0x008u
#define KG_TRK_PLI_ON 0x00Cu
#define KG_TRK_PLI_OFF 0x010u
#define KG_TRK_CN0_CTRL 0x014u
#define KG_TRK_CN0_OFFSET 0x018u
#define KG_TRK_CN0_THRESH 0x01Cu
#define KG_TRK_BITSYNC 0x020u
#define KG_TRK_REACQ_JOB0 0x024u
#define KG_TRK_REACQ_JOB1 0x028u
#define KG_TRK_REACQ_JOB2 0x02Cu
#define KG_TRK_K1 0x040u
#define KG_TRK_K2 0x044u
#define KG_TRK_K3 0x048u
#define KG_TRK_KF1 0x04Cu
#define KG_TRK_KF2 0x050u
#define KG_TRK_KD1 0x054u
#define KG_TRK_KD2 0x058u
#define KG_TRK_COEF(m, h) (((m) & 0xFFFFu) | (((h) & 0x1Fu) << 16))
#define KG_TRK_CHAN_SEL 0x080u
#define KG_TRK_CHAN_STATUS 0x084u
#define KG_TRK_SLIP_CLEAR 0x088u
#define KG_TRK_STALE 0x08Cu
#define KG_TRK_LOSSES 0x090u
#define KG_LOCK_CODE (1u << 0)
#define KG_LOCK_PHASE (1u << 1)
#define KG_LOCK_FLL (1u << 2)
#define KG_LOCK_SLIP (1u << 3)
#define KG_LOCK_BIT_SYNC (1u << 4)
#define KG_LOCK_TRACKING (1u << 5)
#define KG_LOCK_LOST (1u << 6)
#define KG_LOCK_CN0_VALID (1u << 7)

/* correlation-shape monitor */
#define KG_TRK_MON_CTRL 0x0A0u
#define KG_TRK_MON_CTRL_EN (1u << 0)
#define KG_TRK_MON_CTRL_W(w) (((w) & 0xFu) << 4)
#define KG_TRK_MON_CTRL_B(b) (((b) & 0xFu) << 8)
#define KG_TRK_MON_CTRL_SMOOTH(s) (((s) & 0xFu) << 12)
#define KG_TRK_MON_CTRL_N(n) (((n) & 0xFFu) << 16)
#define KG_TRK_MON_CTRL_RESET 0x00046280u
#define KG_TRK_MON_SHIFT 0x0A4u
#define KG_TRK_MON_SHIFT_SH(b, sh) (((sh) & 0x1Fu) << (8u * (b)))
#define KG_TRK_MON_SHIFT_RESET 0x00000404u
#define KG_TRK_MON_NOISE(b) (0x0A8u + 4u * (b))
#define KG_TRK_MON_TOL0 0x0B0u
#define KG_TRK_MON_TOL1 0x0B4u
#define KG_TRK_MON_TOL_RESET 0x03330333u
#define KG_TRK_MON_LIM0(b) (0x0B8u + 8u * (b))
#define KG_TRK_MON_LIM1(b) (0x0BCu + 8u * (b))
#define KG_TRK_MON_LIM_RESET 0x7FFF7FFFu
#define KG_TRK_MON_PAIR(lo, hi) (((lo) & 0xFFFFu) | (((hi) & 0xFFFFu) << 16))
#define KG_TRK_MON_SEL 0x0C8u
#define KG_TRK_MON_METRIC0 0x0CCu
#define KG_TRK_MON_METRIC1 0x0D0u
#define KG_TRK_MON_BASE0 0x0D4u
#define KG_TRK_MON_BASE1 0x0D8u
#define KG_TRK_MON_STATE 0x0DCu
#define KG_TRK_MON_DISTORT_LO 0x0E0u
#define KG_TRK_MON_DISTORT_HI 0x0E4u
#define KG_TRK_MON_DISTORT_EN_LO 0x0E8u
#define KG_TRK_MON_DISTORT_EN_HI 0x0ECu
#define KG_TRK_MON_STALE 0x0F0u
#define KG_TRK_MON_OVERRUN 0x0F4u
#define KG_TRK_MON_WINDOWS 0x0F8u

/* monitor state, MON_STATE and measurement record word 14 */
#define KG_MON_VALID (1u << 0)
#define KG_MON_BASE_VALID (1u << 1)
#define KG_MON_DISTORT (1u << 2)
#define KG_MON_DEVIATIONS(s) (((s) >> 8) & 0xFFu)
#define KG_MON_WINDOW_COUNT(s) (((s) >> 16) & 0xFFFFu)
/* MON_METRIC, MON_BASE and record words 12 and 13 hold two signed 16-bit halves */
#define KG_MON_LO(w) ((w) & 0xFFFFu)
#define KG_MON_HI(w) (((w) >> 16) & 0xFFFFu)
#define KG_MEAS_WORD_MON_ASYM 12u
#define KG_MEAS_WORD_MON_RATIO 13u
#define KG_MEAS_WORD_MON_STATE 14u

/* measurement registers */
#define KG_MEAS_CTRL 0x000u
#define KG_MEAS_CTRL_PERIODIC (1u << 0)
#define KG_MEAS_CTRL_TM_EPOCH (1u << 1)
#define KG_MEAS_CTRL_REF_BAND (1u << 2)
#define KG_MEAS_PERIOD 0x004u
#define KG_MEAS_PERIOD_MIN 8192u
#define KG_MEAS_EPOCH_COUNT 0x008u
#define KG_MEAS_REFUSED 0x00Cu
#define KG_MEAS_STATUS 0x010u
#define KG_MEAS_TM_COUNT 0x014u
#define KG_MEAS_LATE 0x018u
#define KG_MEAS_TIMEOUT 0x01Cu
#define KG_MEAS_TIMEOUT_MIN 0x00020000u
#define KG_MEAS_STATUS_OPEN (1u << 0)
#define KG_MEAS_STATUS_HELD (1u << 1)
#define KG_MEAS_STATUS_DONE(s, b) (((s) >> (8u + (b))) & 1u)
#define KG_MEAS_STATUS_HELD_BAND(s, b) (((s) >> (12u + (b))) & 1u)
#define KG_MEAS_TIMEOUTS 0x060u
#define KG_MEAS_TM_LO(b) (0x020u + 8u * (b))
#define KG_MEAS_TM_HI(b) (0x024u + 8u * (b))
#define KG_MEAS_EPOCH_LO(b) (0x040u + 8u * (b))
#define KG_MEAS_EPOCH_HI(b) (0x044u + 8u * (b))

/* measurement record word 3 */
#define KG_MEAS_W3_BY_MARK (1u << 16)
#define KG_MEAS_W3_BY_PULSE (1u << 17)

/* pulse schedule and time marks */
#define KG_PPS_CTRL 0x080u
#define KG_PPS_CTRL_ARM (1u << 0)
#define KG_PPS_CTRL_DISARM (1u << 1)
#define KG_PPS_CTRL_PULSE_EPOCH (1u << 2)
#define KG_PPS_STATUS 0x084u
#define KG_PPS_STATUS_ARMED (1u << 0)
#define KG_PPS_STATUS_IN_FLIGHT (1u << 1)
#define KG_PPS_STATUS_STEP_PENDING (1u << 2)
#define KG_PPS_STATUS_QUEUE_USED(s) (((s) >> 4) & 0x7u)
#define KG_PPS_START_FRAC 0x088u
#define KG_PPS_START_LO 0x08Cu
#define KG_PPS_START_HI 0x090u
#define KG_PPS_PERIOD_FRAC 0x094u
#define KG_PPS_PERIOD_INT 0x098u
#define KG_PPS_PERIOD_INT_MASK 0x03FFFFFFu
#define KG_PPS_PERIOD_MIN 8192u
#define KG_PPS_STEP_FRAC 0x09Cu
#define KG_PPS_STEP_INT 0x0A0u
#define KG_PPS_STEP_INT_MASK 0x07FFFFFFu
#define KG_PPS_WIDTH 0x0A4u
#define KG_PPS_WIDTH_MASK 0x03FFFFFFu
#define KG_PPS_NEXT_LO 0x0A8u
#define KG_PPS_NEXT_HI 0x0ACu
#define KG_PPS_MARK_LO 0x0B0u
#define KG_PPS_MARK_HI 0x0B4u
#define KG_PPS_PULSES 0x0B8u
#define KG_PPS_MISSES 0x0BCu
#define KG_PPS_MARKS 0x0C0u
#define KG_PPS_OVERRUNS 0x0C4u
#define KG_PPS_IRQ 0x0C8u
#define KG_PPS_IRQ_EN 0x0CCu
#define KG_PPS_IRQ_PULSE (1u << 0)
#define KG_PPS_IRQ_MARK (1u << 1)
#define KG_PPS_IRQ_TIME_ERR (1u << 2)
#define KG_PPS_LEAD 2048u
#define KG_PPS_QUEUE_ENTRIES 4u

/* time record */
#define KG_TIME_KIND(w0) (((w0) >> 4) & 0x3u)
#define KG_TIME_KIND_FIRED 0u
#define KG_TIME_KIND_MISSED 1u
#define KG_TIME_KIND_MARK 2u
#define KG_TIME_REASON(w0) (((w0) >> 8) & 0x7u)
#define KG_TIME_REASON_SPACING 1u
#define KG_TIME_REASON_PASSED 2u
#define KG_TIME_REASON_TIMELINE 3u
#define KG_TIME_REASON_LATE 4u
#define KG_TIME_WORD_SEQ 1u
#define KG_TIME_WORD_INDEX_LO 2u
#define KG_TIME_WORD_INDEX_HI 3u
#define KG_TIME_WORD_FRAC 4u
#define KG_TIME_WORD_PERIOD_FRAC 5u
#define KG_TIME_WORD_PERIOD_INT 6u
#define KG_TIME_WORD_WIDTH 7u

#endif
