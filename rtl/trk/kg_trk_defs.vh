// channel state word, one per channel in the state RAM
localparam integer TRK_ST_C1 = 0;
localparam integer TRK_ST_C2 = 64;
localparam integer TRK_ST_CD = 128;
localparam integer TRK_ST_THETA = 192;
localparam integer TRK_ST_KPREV = 224;
localparam integer TRK_ST_PREV = 256;
localparam integer TRK_ST_MODE_CNT = 257;
localparam integer TRK_ST_PLI = 273;
localparam integer TRK_ST_WIN = 297;
localparam integer TRK_ST_SREF = 307;
localparam integer TRK_ST_M2 = 312;
localparam integer TRK_ST_M4 = 354;
localparam integer TRK_ST_CN0 = 396;
localparam integer TRK_ST_LOSS = 412;
localparam integer TRK_ST_HIST = 420;
localparam integer TRK_ST_EDGE = 540;
localparam integer TRK_ST_W = 545;

localparam integer TRK_WIN_W = 10;
localparam integer TRK_SUM_W = 42;
localparam integer TRK_PLI_W = 24;
localparam integer TRK_BINS = 20;
localparam integer TRK_BIN_W = 6;
localparam integer TRK_SHIFT_W = 4;
localparam integer TRK_SREF_W = 5;

// configuration record fields kept per channel
localparam integer TRK_CFG_BAND = 0;
localparam integer TRK_CFG_CODE = 2;
localparam integer TRK_CFG_CODE_RATE = 8;
localparam integer TRK_CFG_CARR_RATE = 40;
localparam integer TRK_CFG_RATIO = 72;
localparam integer TRK_CFG_W = 104;

// lock flag bits
localparam integer TRK_LK_CODE = 0;
localparam integer TRK_LK_PHASE = 1;
localparam integer TRK_LK_FLL = 2;
localparam integer TRK_LK_SLIP = 3;
localparam integer TRK_LK_BIT_SYNC = 4;
localparam integer TRK_LK_TRACKING = 5;
localparam integer TRK_LK_LOST = 6;
localparam integer TRK_LK_CN0_VALID = 7;

// coefficient registers: mantissa [15:0], shift [20:16]
localparam integer TRK_COEF_W = 21;

// frame schedule, cycles within the 16-cycle frame
localparam [3:0] TRK_PH_LAST = 4'd15;
localparam [3:0] TRK_PH_VEC_P = 4'd2;
localparam [3:0] TRK_PH_VEC_E = 4'd3;
localparam [3:0] TRK_PH_VEC_L = 4'd4;
localparam [3:0] TRK_PH_RES_P = 4'd7;
localparam [3:0] TRK_PH_RES_E = 4'd8;
localparam [3:0] TRK_PH_RES_L = 4'd9;
localparam [3:0] TRK_PH_ROT = 4'd8;
localparam [3:0] TRK_PH_RES_ROT = 4'd13;
localparam [3:0] TRK_PH_REACQ_RD = 4'd8;

// cordic operation tags
localparam [1:0] TRK_OP_VEC_P = 2'd0;
localparam [1:0] TRK_OP_VEC_E = 2'd1;
localparam [1:0] TRK_OP_VEC_L = 2'd2;
localparam [1:0] TRK_OP_ROT = 2'd3;
localparam integer TRK_CORDIC_DW = 24;

// dump record fields read by the shape monitor
localparam integer TRK_DR_CHAN = 8;
localparam integer TRK_DR_BAND = 14;
localparam integer TRK_DR_FLAGS = 24;
localparam integer TRK_DR_DEADLINE = 28;
localparam integer TRK_DR_COUNT = 32;
localparam integer TRK_DR_TAPS = 128;
localparam integer TRK_DR_WORD_W = 32;

// shape monitor: tap powers, window sums and queue entries
localparam integer TRK_MON_POW_W = 31;
localparam integer TRK_MON_MAG_W = 15;
localparam integer TRK_MON_SUM_W = 41;
localparam integer TRK_MON_N_W = 10;
localparam integer TRK_MON_WIN_W = KG_TAPS * TRK_MON_SUM_W + TRK_MON_N_W;
localparam integer TRK_MON_CORR_W = 43;
localparam integer TRK_MON_C_W = 24;
localparam integer TRK_MON_SKIP_W = 2;
localparam integer TRK_MON_RECFG_SKIPS = 2;
localparam integer TRK_MON_CFGCNT_W = 2;
localparam integer TRK_MON_EN_C = 0;
localparam integer TRK_MON_EN_CHAN = KG_TAPS * TRK_MON_C_W;
localparam integer TRK_MON_EN_GEN = TRK_MON_EN_CHAN + KG_CH_W;
localparam integer TRK_MON_EN_CFG = TRK_MON_EN_GEN + KG_CHGEN_W;
localparam integer TRK_MON_EN_BAND = TRK_MON_EN_CFG + TRK_MON_CFGCNT_W;
localparam integer TRK_MON_ENTRY_W = TRK_MON_EN_BAND + 1;

// shape monitor: metrics, baseline and the per-channel record
localparam integer TRK_MON_METRICS = 4;
localparam integer TRK_MON_M_W = 16;
localparam integer TRK_MON_BASE_W = 24;
localparam integer TRK_MON_BASE_FRAC = TRK_MON_BASE_W - TRK_MON_M_W;
localparam integer TRK_MON_NB_W = 9;
localparam integer TRK_MON_DEV_W = 8;
localparam integer TRK_MON_WCNT_W = 16;

// shape monitor: register fields
localparam integer TRK_MON_WSEL_W = 4;
localparam integer TRK_MON_BSEL_W = 4;
localparam integer TRK_MON_SMOOTH_W = 4;
localparam integer TRK_MON_SHIFT_W = 5;
localparam integer TRK_MON_NOISE_W = 32;
localparam integer TRK_MON_VIEW_W = 64;

// shape monitor: steps within the frame
localparam integer TRK_PH_W = 4;
localparam [TRK_PH_W-1:0] TRK_PH_MON_WIN_RD = 4'd0;
localparam [TRK_PH_W-1:0] TRK_PH_MON_WIN_OLD = 4'd1;
localparam [TRK_PH_W-1:0] TRK_PH_MON_SUM_LOW = 4'd2;
localparam [TRK_PH_W-1:0] TRK_PH_MON_SUM_HIGH = 4'd3;
localparam [TRK_PH_W-1:0] TRK_PH_MON_SCALE = 4'd4;
localparam [TRK_PH_W-1:0] TRK_PH_MON_SCALED = 4'd5;
localparam [TRK_PH_W-1:0] TRK_PH_MON_TAP_LAST = 4'd9;
localparam [TRK_PH_W-1:0] TRK_PH_MON_PAIR_FIRST = 4'd2;
localparam [TRK_PH_W-1:0] TRK_PH_MON_PAIR_LAST = 4'd11;
