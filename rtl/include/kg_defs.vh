// shared definitions, included once at the top of every module body

// sample format
localparam integer KG_CODE_W = 4;
localparam integer KG_SMP_W = 8;
localparam integer KG_FLAG_W = 4;
localparam integer KG_FLAG_GAP = 0;
localparam integer KG_FLAG_SAT = 1;
localparam integer KG_FLAG_BLANK = 2;
localparam integer KG_FLAG_SETTLE = 3;
localparam integer KG_GAIN_W = 6;

// band timeline
localparam integer KG_CNT_W = 48;
localparam integer KG_GEN_W = 8;
localparam integer KG_BLK_LOG2 = 11;
localparam integer KG_BLK_SAMPLES = 2048;
localparam integer KG_BLK_W = KG_CNT_W - KG_BLK_LOG2;
localparam integer KG_SAMPLE_CYCLES = 11;
localparam integer KG_STAGE_CYCLES = 8;

// sample ring
localparam integer KG_RING_BLOCKS = 4;
localparam integer KG_RING_WORD_W = 128;
localparam integer KG_RING_WORD_SAMPLES = 16;
localparam integer KG_RING_BLK_WORDS = KG_BLK_SAMPLES / KG_RING_WORD_SAMPLES;
localparam integer KG_RING_AW = 9;
localparam integer KG_HOLD_SPAN_W = 3;

// snapshot buffer
localparam integer KG_SNAP_SAMPLES = 65536;
localparam integer KG_SNAP_WORD_W = 128;
localparam integer KG_SNAP_AW = 12;
localparam integer KG_SNAP_MS_MAX = 16;
localparam integer KG_RATE_4K = 0;
localparam integer KG_RATE_16K = 1;

// numerically controlled oscillators, rates per 40.92 Msps sample
localparam integer KG_NCO_W = 32;
localparam integer KG_CPH_W = 48;
localparam integer KG_CPH_FRAC_W = 32;
localparam integer KG_ACC_W = 32;

// channels and codes
localparam integer KG_CH_W = 6;
localparam integer KG_CHGEN_W = 8;
localparam integer KG_CODE_ID_W = 6;
localparam integer KG_CODE_DESCS = 64;
localparam integer KG_DESC_WORDS = 8;
localparam integer KG_DESC_W = 256;
localparam integer KG_CODEMEM_CHIPS = 16384;
localparam integer KG_CODE_LEN_MAX = 10230;
localparam integer KG_CODE_PERIOD_W = 16;
localparam integer KG_TAPS = 5;
localparam integer KG_TAP_VE = 0;
localparam integer KG_TAP_E = 1;
localparam integer KG_TAP_P = 2;
localparam integer KG_TAP_L = 3;
localparam integer KG_TAP_VL = 4;

// FFT engine
localparam integer KG_FFT_DW = 22;
localparam integer KG_FFT_LANES = 4;
localparam integer KG_FFT_EXP_W = 6;
localparam integer KG_FFT_SCHED_W = 14;

// register bus, unit windows are 4 KB, selected by address bits [15:12]
localparam integer KG_AXIL_AW = 16;
localparam integer KG_RB_AW = 12;
localparam integer KG_RB_DW = 32;
localparam integer KG_WIN_HOST = 0;
localparam integer KG_WIN_FE = 1;
localparam integer KG_WIN_IC = 2;
localparam integer KG_WIN_RS = 3;
localparam integer KG_WIN_CG = 4;
localparam integer KG_WIN_ACQ = 5;
localparam integer KG_WIN_CORR = 6;
localparam integer KG_WIN_TRK = 7;
localparam integer KG_WIN_MEAS = 8;
localparam integer KG_BAND_WIN_LOG2 = 10;

// AXI4 memory master
localparam integer KG_AXI_AW = 32;
localparam integer KG_AXI_DW = 128;
localparam integer KG_AXI_IDW = 4;

// records, 64 bytes each, written as four 128-bit beats, word 0 first
localparam integer KG_REC_W = 512;
localparam integer KG_REC_BYTES = 64;
localparam integer KG_REC_BEATS = 4;
localparam integer KG_REC_TYPE_RESULT = 1;
localparam integer KG_REC_TYPE_DUMP = 2;
localparam integer KG_REC_TYPE_MEAS = 3;

// job descriptor, eight 32-bit staging words
localparam integer KG_JOB_W = 256;
localparam integer KG_JOB_SRC_CAPTURE = 0;
localparam integer KG_JOB_SRC_REUSE = 1;
localparam integer KG_JOB_SRC_LOAD = 2;
localparam integer KG_JOB_QUEUE_DEPTH = 32;

// result status
localparam integer KG_RES_DONE = 0;
localparam integer KG_RES_REJECT_REUSE = 1;
localparam integer KG_RES_ABORT_BAND = 2;
localparam integer KG_RES_FLUSHED = 3;
localparam integer KG_RES_LOAD_ERROR = 4;
localparam integer KG_RES_BAD_JOB = 5;
localparam integer KG_RES_ABORT_NO_SAMPLES = 6;
localparam integer KG_RES_SOFT_RESET = 7;

// handoff status
localparam integer KG_HO_NONE = 0;
localparam integer KG_HO_ACCEPTED = 1;
localparam integer KG_HO_REFUSED_BUSY = 2;
localparam integer KG_HO_REFUSED_TIMELINE = 3;
localparam integer KG_HO_REFUSED_GENERATION = 4;
localparam integer KG_HO_NOT_DETECTED = 5;

// measurement latch status
localparam integer KG_LATCH_OK = 0;
localparam integer KG_LATCH_STOPPED = 1;
localparam integer KG_LATCH_BAND_RESET = 2;
localparam integer KG_LATCH_DEADLINE = 3;
localparam integer KG_LATCH_BAND_DEAD = 4;

// interrupt status bits
localparam integer KG_IRQ_W = 32;
localparam integer KG_IRQ_RESULT = 0;
localparam integer KG_IRQ_RES_RING_ERR = 1;
localparam integer KG_IRQ_DUMP_RING_ERR = 2;
localparam integer KG_IRQ_MEAS_RING_ERR = 3;
localparam integer KG_IRQ_DUMP_DROP = 4;
localparam integer KG_IRQ_MEAS_DROP = 5;
localparam integer KG_IRQ_SOFT_RESET_DONE = 6;
localparam integer KG_IRQ_LOAD_ERR = 7;
localparam integer KG_IRQ_FE_BASE = 8;
localparam integer KG_IRQ_IC_BASE = 16;
localparam integer KG_IRQ_ACQ_BASE = 20;
localparam integer KG_IRQ_CORR_BASE = 24;
localparam integer KG_IRQ_TRK_BASE = 28;
localparam integer KG_IRQ_MEAS_BASE = 30;
localparam integer KG_FE_EVT_W = 4;
localparam integer KG_IC_EVT_W = 2;
localparam integer KG_ACQ_EVT_W = 4;
localparam integer KG_CORR_EVT_W = 4;
localparam integer KG_TRK_EVT_W = 2;
localparam integer KG_MEAS_EVT_W = 2;

// channel configuration record and control ports
localparam integer KG_CFG_W = 128;
localparam integer KG_EPOCH_TAG_W = 16;
localparam integer KG_CN0_W = 16;
localparam integer KG_LOCK_W = 8;
localparam integer KG_MON_STAT_W = 96;
localparam integer KG_SP_W = 5;
localparam integer KG_SPACING_W = 2 * KG_SP_W;
// fields of the configuration record
localparam integer KG_CFG_BAND = 0;
localparam integer KG_CFG_CODE_ID = 2;
localparam integer KG_CFG_CODE_RATE = 8;
localparam integer KG_CFG_CARR_RATE = 40;
localparam integer KG_CFG_AIDING = 72;
localparam integer KG_CFG_SP_E = 104;
localparam integer KG_CFG_SP_V = 112;
localparam integer KG_LATCH_ST_W = 3;
localparam integer KG_HO_ST_W = 3;
localparam integer KG_ORIGIN_FRAC_W = 16;
localparam integer KG_ORIGIN_W = KG_CNT_W + KG_ORIGIN_FRAC_W;
localparam integer KG_LD_WORDS_W = 13;
localparam integer KG_CODEMEM_WORD_W = 32;
localparam integer KG_CODEMEM_AW = 9;
localparam integer KG_SNAP_RD_LAT = 2;
localparam integer KG_DESC_RD_LAT = 2;
localparam integer KG_GEN_PERIOD_LAT = 4;

// acquisition chirp stage
localparam integer KG_CHIRP_LOG2_L = 12;
localparam integer KG_CHIRP_OUTPUTS = 512;
localparam integer KG_CHIRP_CENTRE = 256;
localparam integer KG_CHIRP_PER_MS = 64;
localparam integer KG_CHIRP_Y_W = 19;
localparam integer KG_CHIRP_CORDIC_ITER = 20;
localparam integer KG_CHIRP_FILTER_AMPLITUDE = 524288;
localparam integer KG_CHIRP_PRODUCT_SHIFT = 19;
localparam integer KG_CHIRP_STEP = 1000;
localparam [13:0] KG_CHIRP_SCHED_FILTER = 14'h00FF;
localparam [13:0] KG_CHIRP_SCHED_DATA_10MS = 14'h0FFC;
localparam [13:0] KG_CHIRP_SCHED_DATA_4MS = 14'h0FF0;
localparam [13:0] KG_CHIRP_SCHED_INV_10MS = 14'h0E00;
localparam [13:0] KG_CHIRP_SCHED_INV_4MS = 14'h0F00;

// pulse schedule and time records
localparam integer KG_REC_TYPE_TIME = 4;
localparam integer KG_PPS_FRAC_W = 32;
localparam integer KG_PPS_TIME_W = KG_CNT_W + KG_PPS_FRAC_W;
localparam integer KG_PPS_PERIOD_W = 26;
localparam integer KG_PPS_STEP_W = 27;
localparam integer KG_PPS_WIDTH_W = 26;
localparam integer KG_PPS_LEAD = 2048;
localparam integer KG_PPS_SPACING = 8192;
localparam integer KG_PPS_QUEUE = 4;
localparam integer KG_PPS_QUEUE_W = 3;
localparam integer KG_TIME_KIND_FIRED = 0;
localparam integer KG_TIME_KIND_MISSED = 1;
localparam integer KG_TIME_KIND_MARK = 2;
localparam integer KG_TIME_SPACING = 1;
localparam integer KG_TIME_PASSED = 2;
localparam integer KG_TIME_TIMELINE = 3;
localparam integer KG_TIME_LATE = 4;
// time queue entry: kind, reason, sequence, time, period, width
localparam integer KG_TIME_ENTRY_W = 2 + 3 + 32 + KG_PPS_TIME_W + KG_PPS_PERIOD_W + KG_PPS_FRAC_W +
    KG_PPS_WIDTH_W;
