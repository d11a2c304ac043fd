// command slot payload and update slot record
localparam integer CMD_FRAC = 0;
localparam integer CMD_CHIP = CMD_FRAC + KG_CPH_FRAC_W;
localparam integer CMD_CODE_RATE = CMD_CHIP + 16;
localparam integer CMD_CARR_PHASE = CMD_CODE_RATE + KG_NCO_W;
localparam integer CMD_CARR_RATE = CMD_CARR_PHASE + KG_NCO_W;
localparam integer CMD_AIDING = CMD_CARR_RATE + KG_NCO_W;
localparam integer CMD_CODE_ID = CMD_AIDING + KG_NCO_W;
localparam integer CMD_SPC_E = CMD_CODE_ID + KG_CODE_ID_W;
localparam integer CMD_SPC_V = CMD_SPC_E + 5;
localparam integer CMD_OVL = CMD_SPC_V + 5;
localparam integer CMD_W = CMD_OVL + 5;
// the slot keeps everything but the overlay phase, which only the start preparation takes
localparam integer CMD_SLOT_W = CMD_OVL;

localparam integer SEQ_W = 4;
localparam integer UPD_SEQ = 0;
localparam integer UPD_GEN = UPD_SEQ + SEQ_W;
localparam integer UPD_TAG = UPD_GEN + KG_CHGEN_W;
localparam integer UPD_CODE = UPD_TAG + KG_EPOCH_TAG_W;
localparam integer UPD_CARR = UPD_CODE + KG_NCO_W;
localparam integer UPD_STOP = UPD_CARR + KG_NCO_W;
localparam integer UPD_W = UPD_STOP + 1;

localparam integer OP_START = 1;
localparam integer OP_STOP = 2;
localparam integer OP_RECONFIG = 3;
