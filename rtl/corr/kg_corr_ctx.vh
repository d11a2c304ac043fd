// channel context record, as held in the context ram
localparam integer CTX_CHIP_W = 16;
localparam integer CTX_OVL_W = 5;
localparam integer CTX_WIN_W = 6;
localparam integer CTX_LFSR_W = 16;
localparam integer CTX_SPC_W = 5;
localparam integer CTX_GEN_W = CTX_CHIP_W + 4 * CTX_LFSR_W + CTX_OVL_W + CTX_WIN_W + 4;
localparam integer CTX_ACC_W = 2 * KG_TAPS * KG_ACC_W;

localparam integer CTX_FRAC = 0;
localparam integer CTX_CHIP = CTX_FRAC + KG_CPH_FRAC_W;
localparam integer CTX_CODE_RATE = CTX_CHIP + CTX_CHIP_W;
localparam integer CTX_CARR_LO = CTX_CODE_RATE + KG_NCO_W;
localparam integer CTX_CARR_HI = CTX_CARR_LO + KG_NCO_W;
localparam integer CTX_CARR_RATE = CTX_CARR_HI + KG_NCO_W;
localparam integer CTX_PERIODS = CTX_CARR_RATE + KG_NCO_W;
localparam integer CTX_EPOCH0 = CTX_PERIODS + 32;
localparam integer CTX_SYNC = CTX_EPOCH0 + 1;
localparam integer CTX_DFLAGS = CTX_SYNC + 1;
localparam integer CTX_DMISS = CTX_DFLAGS + KG_FLAG_W;
localparam integer CTX_SPC_E = CTX_DMISS + 1;
localparam integer CTX_SPC_V = CTX_SPC_E + CTX_SPC_W;
localparam integer CTX_CODE_ID = CTX_SPC_V + CTX_SPC_W;
localparam integer CTX_GEN = CTX_CODE_ID + KG_CODE_ID_W;
localparam integer CTX_ACC = CTX_GEN + CTX_GEN_W;
localparam integer CTX_W = CTX_ACC + CTX_ACC_W;
