module kg_corr_sched_svc (
    clk,
    rst_n,
    r1_live,
    r1_stop,
    r1_start,
    r1_recfg,
    r1_cmd_hit,
    r1_drop_cmd,
    r1_upd_ok,
    r1_upd_stop,
    r1_lane,
    r1_chan,
    r1_band,
    r1_block,
    r1_dry,
    r1_gen,
    r1_gen_inc,
    r1_flags,
    ctx_rd,
    cmd_rd_data,
    prep_sync,
    prep_state,
    upd_rd_seq,
    upd_rd_tag,
    upd_rd_code,
    upd_rd_carr,
    lat_query_hit,
    lat_query_offset,
    rel_done,
    rel_stop,
    rel_drop_cmd,
    rel_chan,
    rel_band,
    rel_block,
    rel_used,
    rel_seq,
    cmd_clear,
    cmd_clear_chan,
    cmd_drop,
    cmd_drop_chan,
    upd_clear_a,
    upd_clear_a_chan,
    upd_clear_a_seq,
    upd_clear_a_force,
    upd_clear_b,
    upd_clear_b_chan,
    upd_clear_b_seq,
    stop_ev_a,
    stop_ev_a_chan,
    stop_ev_a_band,
    stop_ev_a_block,
    stop_ev_b,
    stop_ev_b_chan,
    stop_ev_b_band,
    stop_ev_b_block,
    svc_valid,
    svc_chan,
    svc_band,
    svc_block,
    svc_dry,
    svc_gen,
    svc_flags,
    svc_ctx,
    svc_into_code,
    svc_into_carr,
    svc_upd_valid,
    svc_upd_seq,
    svc_upd_tag,
    svc_upd_code,
    svc_upd_carr,
    svc_latch,
    svc_latch_offset,
    start_valid,
    start_chan,
    start_gen,
    start_cfg,
    recfg_valid,
    recfg_chan,
    recfg_spacing
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"
  `include "kg_corr_cmd.vh"

  parameter integer NLANE = 4;

  localparam integer LANE_W = (NLANE > 1) ? $clog2(NLANE) : 1;
  localparam integer OFS_W = KG_BLK_LOG2;

  input wire clk;
  input wire rst_n;
  input wire r1_live;
  input wire r1_stop;
  input wire r1_start;
  input wire r1_recfg;
  input wire r1_cmd_hit;
  input wire r1_drop_cmd;
  input wire r1_upd_ok;
  input wire r1_upd_stop;
  input wire [LANE_W-1:0] r1_lane;
  input wire [KG_CH_W-1:0] r1_chan;
  input wire r1_band;
  input wire [KG_BLK_W-1:0] r1_block;
  input wire r1_dry;
  input wire [KG_CHGEN_W-1:0] r1_gen;
  input wire [KG_CHGEN_W-1:0] r1_gen_inc;
  input wire [KG_FLAG_W-1:0] r1_flags;
  input wire [CTX_W-1:0] ctx_rd;
  input wire [CMD_SLOT_W-1:0] cmd_rd_data;
  input wire prep_sync;
  input wire [CTX_GEN_W-1:0] prep_state;
  input wire [SEQ_W-1:0] upd_rd_seq;
  input wire [KG_EPOCH_TAG_W-1:0] upd_rd_tag;
  input wire [KG_NCO_W-1:0] upd_rd_code;
  input wire [KG_NCO_W-1:0] upd_rd_carr;
  input wire lat_query_hit;
  input wire [OFS_W-1:0] lat_query_offset;
  input wire rel_done;
  input wire rel_stop;
  input wire rel_drop_cmd;
  input wire [KG_CH_W-1:0] rel_chan;
  input wire rel_band;
  input wire [KG_BLK_W-1:0] rel_block;
  input wire rel_used;
  input wire [SEQ_W-1:0] rel_seq;
  output reg cmd_clear;
  output reg [KG_CH_W-1:0] cmd_clear_chan;
  output reg cmd_drop;
  output reg [KG_CH_W-1:0] cmd_drop_chan;
  output reg upd_clear_a;
  output reg [KG_CH_W-1:0] upd_clear_a_chan;
  output reg [SEQ_W-1:0] upd_clear_a_seq;
  output reg upd_clear_a_force;
  output reg upd_clear_b;
  output reg [KG_CH_W-1:0] upd_clear_b_chan;
  output reg [SEQ_W-1:0] upd_clear_b_seq;
  output reg stop_ev_a;
  output reg [KG_CH_W-1:0] stop_ev_a_chan;
  output reg stop_ev_a_band;
  output reg [KG_BLK_W-1:0] stop_ev_a_block;
  output reg stop_ev_b;
  output reg [KG_CH_W-1:0] stop_ev_b_chan;
  output reg stop_ev_b_band;
  output reg [KG_BLK_W-1:0] stop_ev_b_block;
  output reg [NLANE-1:0] svc_valid;
  output reg [KG_CH_W-1:0] svc_chan;
  output reg [1:0] svc_band;
  output reg [31:0] svc_block;
  output reg svc_dry;
  output reg [KG_CHGEN_W-1:0] svc_gen;
  output reg [KG_FLAG_W-1:0] svc_flags;
  output reg [CTX_W-1:0] svc_ctx;
  output reg [KG_NCO_W-1:0] svc_into_code;
  output reg [KG_NCO_W-1:0] svc_into_carr;
  output reg svc_upd_valid;
  output reg [SEQ_W-1:0] svc_upd_seq;
  output reg [KG_EPOCH_TAG_W-1:0] svc_upd_tag;
  output reg [KG_NCO_W-1:0] svc_upd_code;
  output reg [KG_NCO_W-1:0] svc_upd_carr;
  output reg svc_latch;
  output reg [OFS_W-1:0] svc_latch_offset;
  output reg start_valid;
  output reg [KG_CH_W-1:0] start_chan;
  output reg [KG_CHGEN_W-1:0] start_gen;
  output reg [KG_CFG_W-1:0] start_cfg;
  output reg recfg_valid;
  output reg [KG_CH_W-1:0] recfg_chan;
  output reg [KG_SPACING_W-1:0] recfg_spacing;

  reg [CTX_W-1:0] r1_ctx;
  reg [KG_CFG_W-1:0] r1_cfg;

  // configuration record of a start
  always @(*) begin
    r1_cfg = {KG_CFG_W{1'b0}};
    r1_cfg[KG_CFG_BAND] = r1_band;
    r1_cfg[KG_CFG_CODE_ID+:KG_CODE_ID_W] = cmd_rd_data[CMD_CODE_ID+:KG_CODE_ID_W];
    r1_cfg[KG_CFG_CODE_RATE+:KG_NCO_W] = cmd_rd_data[CMD_CODE_RATE+:KG_NCO_W];
    r1_cfg[KG_CFG_CARR_RATE+:KG_NCO_W] = cmd_rd_data[CMD_CARR_RATE+:KG_NCO_W];
    r1_cfg[KG_CFG_AIDING+:KG_NCO_W] = cmd_rd_data[CMD_AIDING+:KG_NCO_W];
    r1_cfg[KG_CFG_SP_E+:KG_SP_W] = cmd_rd_data[CMD_SPC_E+:KG_SP_W];
    r1_cfg[KG_CFG_SP_V+:KG_SP_W] = cmd_rd_data[CMD_SPC_V+:KG_SP_W];
  end

  always @(*) begin
    r1_ctx = ctx_rd;
    if (r1_start) begin
      r1_ctx = {CTX_W{1'b0}};
      r1_ctx[CTX_FRAC+:KG_CPH_FRAC_W] = cmd_rd_data[CMD_FRAC+:KG_CPH_FRAC_W];
      r1_ctx[CTX_CHIP+:CTX_CHIP_W] = cmd_rd_data[CMD_CHIP+:CTX_CHIP_W];
      r1_ctx[CTX_CODE_RATE+:KG_NCO_W] = cmd_rd_data[CMD_CODE_RATE+:KG_NCO_W];
      r1_ctx[CTX_CARR_LO+:KG_NCO_W] = cmd_rd_data[CMD_CARR_PHASE+:KG_NCO_W];
      r1_ctx[CTX_CARR_RATE+:KG_NCO_W] = cmd_rd_data[CMD_CARR_RATE+:KG_NCO_W];
      r1_ctx[CTX_SYNC] = prep_sync;
      r1_ctx[CTX_GEN+:CTX_GEN_W] = prep_state;
      r1_ctx[CTX_SPC_E+:CTX_SPC_W] = cmd_rd_data[CMD_SPC_E+:CTX_SPC_W];
      r1_ctx[CTX_SPC_V+:CTX_SPC_W] = cmd_rd_data[CMD_SPC_V+:CTX_SPC_W];
      r1_ctx[CTX_CODE_ID+:KG_CODE_ID_W] = cmd_rd_data[CMD_CODE_ID+:KG_CODE_ID_W];
    end else if (r1_recfg) begin
      r1_ctx[CTX_CODE_RATE+:KG_NCO_W] = cmd_rd_data[CMD_CODE_RATE+:KG_NCO_W];
      r1_ctx[CTX_CARR_RATE+:KG_NCO_W] = cmd_rd_data[CMD_CARR_RATE+:KG_NCO_W];
      r1_ctx[CTX_SPC_E+:CTX_SPC_W] = cmd_rd_data[CMD_SPC_E+:CTX_SPC_W];
      r1_ctx[CTX_SPC_V+:CTX_SPC_W] = cmd_rd_data[CMD_SPC_V+:CTX_SPC_W];
    end
  end

  // restore, second stage: the service reaches its lane
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      svc_valid <= {NLANE{1'b0}};
      svc_chan <= {KG_CH_W{1'b0}};
      svc_band <= 2'd0;
      svc_block <= 32'd0;
      svc_dry <= 1'b0;
      svc_gen <= {KG_CHGEN_W{1'b0}};
      svc_flags <= {KG_FLAG_W{1'b0}};
      svc_ctx <= {CTX_W{1'b0}};
      svc_into_code <= {KG_NCO_W{1'b0}};
      svc_into_carr <= {KG_NCO_W{1'b0}};
      svc_upd_valid <= 1'b0;
      svc_upd_seq <= {SEQ_W{1'b0}};
      svc_upd_tag <= {KG_EPOCH_TAG_W{1'b0}};
      svc_upd_code <= {KG_NCO_W{1'b0}};
      svc_upd_carr <= {KG_NCO_W{1'b0}};
      svc_latch <= 1'b0;
      svc_latch_offset <= {OFS_W{1'b0}};
      start_valid <= 1'b0;
      start_chan <= {KG_CH_W{1'b0}};
      start_gen <= {KG_CHGEN_W{1'b0}};
      start_cfg <= {KG_CFG_W{1'b0}};
      recfg_valid <= 1'b0;
      recfg_chan <= {KG_CH_W{1'b0}};
      recfg_spacing <= {KG_SPACING_W{1'b0}};
      cmd_clear <= 1'b0;
      cmd_clear_chan <= {KG_CH_W{1'b0}};
      cmd_drop <= 1'b0;
      cmd_drop_chan <= {KG_CH_W{1'b0}};
      upd_clear_a <= 1'b0;
      upd_clear_a_chan <= {KG_CH_W{1'b0}};
      upd_clear_a_seq <= {SEQ_W{1'b0}};
      upd_clear_a_force <= 1'b0;
      upd_clear_b <= 1'b0;
      upd_clear_b_chan <= {KG_CH_W{1'b0}};
      upd_clear_b_seq <= {SEQ_W{1'b0}};
      stop_ev_a <= 1'b0;
      stop_ev_a_chan <= {KG_CH_W{1'b0}};
      stop_ev_a_band <= 1'b0;
      stop_ev_a_block <= {KG_BLK_W{1'b0}};
      stop_ev_b_block <= {KG_BLK_W{1'b0}};
      stop_ev_b <= 1'b0;
      stop_ev_b_chan <= {KG_CH_W{1'b0}};
      stop_ev_b_band <= 1'b0;
    end else begin
      svc_valid <= {NLANE{1'b0}};
      if (r1_live & ~r1_stop) begin
        svc_valid[r1_lane] <= 1'b1;
      end
      svc_chan <= r1_chan;
      svc_band <= {1'b0, r1_band};
      svc_block <= r1_block[31:0];
      svc_dry <= r1_dry;
      svc_gen <= r1_start ? r1_gen_inc : r1_gen;
      svc_flags <= r1_flags;
      svc_ctx <= r1_ctx;
      svc_into_code <= ctx_rd[CTX_CODE_RATE+:KG_NCO_W];
      svc_into_carr <= ctx_rd[CTX_CARR_RATE+:KG_NCO_W];
      svc_upd_valid <= r1_upd_ok & ~r1_upd_stop;
      svc_upd_seq <= upd_rd_seq;
      svc_upd_tag <= upd_rd_tag;
      svc_upd_code <= upd_rd_code;
      svc_upd_carr <= upd_rd_carr;
      svc_latch <= lat_query_hit;
      svc_latch_offset <= lat_query_offset;

      start_valid <= r1_live & r1_start & ~r1_stop;
      start_chan <= r1_chan;
      start_gen <= r1_gen_inc;
      start_cfg <= r1_cfg;

      // a tracking stop request of the same restore is applied after the reconfigure
      recfg_valid <= r1_live & r1_recfg;
      recfg_chan <= r1_chan;
      recfg_spacing <= {cmd_rd_data[CMD_SPC_V+:KG_SP_W], cmd_rd_data[CMD_SPC_E+:KG_SP_W]};

      cmd_clear <= r1_live & (r1_cmd_hit | r1_drop_cmd);
      cmd_clear_chan <= r1_chan;
      cmd_drop <= rel_drop_cmd | (r1_live & r1_drop_cmd);
      cmd_drop_chan <= (r1_live & r1_drop_cmd) ? r1_chan : rel_chan;

      // a start drops the slot's stale update, a release clears what its lane applied
      upd_clear_a <= r1_live & (r1_upd_stop | r1_start);
      upd_clear_a_chan <= r1_chan;
      upd_clear_a_seq <= upd_rd_seq;
      upd_clear_a_force <= r1_start;
      upd_clear_b <= rel_done & rel_used;
      upd_clear_b_chan <= rel_chan;
      upd_clear_b_seq <= rel_seq;

      stop_ev_a <= r1_live & r1_stop;
      stop_ev_a_chan <= r1_chan;
      stop_ev_a_band <= r1_band;
      stop_ev_a_block <= r1_block;
      stop_ev_b <= rel_stop;
      stop_ev_b_chan <= rel_chan;
      stop_ev_b_band <= rel_band;
      stop_ev_b_block <= rel_block;
    end
  end

endmodule
