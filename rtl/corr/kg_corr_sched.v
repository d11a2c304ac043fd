module kg_corr_sched (
    clk,
    rst_n,
    band_count,
    band_hold_ok,
    band_hold_span,
    band_in_reset,
    band_broken,
    band_flags,
    sched_req,
    sched_chan,
    sched_band,
    sched_block,
    cmd_pend,
    cmd_op,
    cmd_block,
    rd_en,
    rd_chan,
    cmd_rd_data,
    prep_pend,
    prep_sync,
    prep_state,
    upd_rd_data,
    upd_pend,
    upd_seq,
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
    lat_query_chan,
    lat_query_band,
    lat_query_block,
    lat_query_hit,
    lat_query_offset,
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
    lane_abort,
    save_valid,
    save_chan,
    save_stop,
    save_ctx,
    save_upd_used,
    save_upd_seq,
    save_ack,
    late_dry,
    start_valid,
    start_chan,
    start_gen,
    start_cfg,
    recfg_valid,
    recfg_chan,
    recfg_spacing,
    chan_stop_valid,
    chan_stop_chan,
    late_ev,
    late_chan,
    missed_ev,
    missed_chan,
    missed_mask,
    clr_valid,
    clr_chan,
    clr_bits,

    deadline_count,
    desc_stop_ev,
    ch_sched,
    ch_run,
    ch_band,
    ch_next,
    ch_in_lane,
    ch_gen,
    ch_sticky
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"
  `include "kg_corr_cmd.vh"

  parameter integer NB = 2;
  parameter integer NCH = 64;
  parameter integer NLANE = 4;

  localparam integer CH_AW = (NCH > 1) ? $clog2(NCH) : 1;

  localparam integer LANE_W = (NLANE > 1) ? $clog2(NLANE) : 1;
  localparam integer LANE_CNT_W = $clog2(NLANE + 2);
  localparam integer OFS_W = KG_BLK_LOG2;
  localparam integer STICKY_W = 5;

  input wire clk;
  input wire rst_n;
  input wire [NB*KG_BLK_W-1:0] band_count;
  input wire [NB-1:0] band_hold_ok;
  input wire [NB*KG_HOLD_SPAN_W-1:0] band_hold_span;
  input wire [NB-1:0] band_in_reset;
  input wire [NB-1:0] band_broken;
  input wire [NB*KG_RING_BLOCKS*KG_FLAG_W-1:0] band_flags;
  input wire sched_req;
  input wire [KG_CH_W-1:0] sched_chan;
  input wire sched_band;
  input wire [KG_BLK_W-1:0] sched_block;
  input wire [NCH-1:0] cmd_pend;
  input wire [NCH*2-1:0] cmd_op;
  input wire [NCH*KG_BLK_W-1:0] cmd_block;
  output wire rd_en;
  output wire [KG_CH_W-1:0] rd_chan;
  input wire [CMD_SLOT_W-1:0] cmd_rd_data;
  input wire [NCH-1:0] prep_pend;
  input wire prep_sync;
  input wire [CTX_GEN_W-1:0] prep_state;
  input wire [UPD_W-1:0] upd_rd_data;
  input wire [NCH-1:0] upd_pend;
  input wire [NCH*SEQ_W-1:0] upd_seq;
  output wire cmd_clear;
  output wire [KG_CH_W-1:0] cmd_clear_chan;
  output wire cmd_drop;
  output wire [KG_CH_W-1:0] cmd_drop_chan;
  output wire upd_clear_a;
  output wire [KG_CH_W-1:0] upd_clear_a_chan;
  output wire [SEQ_W-1:0] upd_clear_a_seq;
  output wire upd_clear_a_force;
  output wire upd_clear_b;
  output wire [KG_CH_W-1:0] upd_clear_b_chan;
  output wire [SEQ_W-1:0] upd_clear_b_seq;
  output wire [KG_CH_W-1:0] lat_query_chan;
  output wire lat_query_band;
  output wire [KG_BLK_W-1:0] lat_query_block;
  input wire lat_query_hit;
  input wire [OFS_W-1:0] lat_query_offset;
  output wire stop_ev_a;
  output wire [KG_CH_W-1:0] stop_ev_a_chan;
  output wire stop_ev_a_band;
  output wire [KG_BLK_W-1:0] stop_ev_a_block;
  output wire stop_ev_b;
  output wire [KG_CH_W-1:0] stop_ev_b_chan;
  output wire stop_ev_b_band;
  output wire [KG_BLK_W-1:0] stop_ev_b_block;
  output wire [NLANE-1:0] svc_valid;
  output wire [KG_CH_W-1:0] svc_chan;
  output wire [1:0] svc_band;
  output wire [31:0] svc_block;
  output wire svc_dry;
  output wire [KG_CHGEN_W-1:0] svc_gen;
  output wire [KG_FLAG_W-1:0] svc_flags;
  output wire [CTX_W-1:0] svc_ctx;
  output wire [KG_NCO_W-1:0] svc_into_code;
  output wire [KG_NCO_W-1:0] svc_into_carr;
  output wire svc_upd_valid;
  output wire [SEQ_W-1:0] svc_upd_seq;
  output wire [KG_EPOCH_TAG_W-1:0] svc_upd_tag;
  output wire [KG_NCO_W-1:0] svc_upd_code;
  output wire [KG_NCO_W-1:0] svc_upd_carr;
  output wire svc_latch;
  output wire [OFS_W-1:0] svc_latch_offset;
  output wire [NLANE-1:0] lane_abort;
  input wire [NLANE-1:0] save_valid;
  input wire [NLANE*KG_CH_W-1:0] save_chan;
  input wire [NLANE-1:0] save_stop;
  input wire [NLANE*CTX_W-1:0] save_ctx;
  input wire [NLANE-1:0] save_upd_used;
  input wire [NLANE*SEQ_W-1:0] save_upd_seq;
  output reg [NLANE-1:0] save_ack;
  input wire [NLANE-1:0] late_dry;
  output wire start_valid;
  output wire [KG_CH_W-1:0] start_chan;
  output wire [KG_CHGEN_W-1:0] start_gen;
  output wire [KG_CFG_W-1:0] start_cfg;
  output wire recfg_valid;
  output wire [KG_CH_W-1:0] recfg_chan;
  output wire [KG_SPACING_W-1:0] recfg_spacing;
  output wire chan_stop_valid;
  output wire [KG_CH_W-1:0] chan_stop_chan;
  input wire late_ev;
  input wire [KG_CH_W-1:0] late_chan;
  input wire missed_ev;
  input wire [KG_CH_W-1:0] missed_chan;
  input wire [NCH-1:0] missed_mask;
  input wire clr_valid;
  input wire [KG_CH_W-1:0] clr_chan;
  input wire [STICKY_W-1:0] clr_bits;

  output reg [LANE_CNT_W-1:0] deadline_count;
  output reg desc_stop_ev;
  output wire [NCH-1:0] ch_sched;
  output wire [NCH-1:0] ch_run;
  output wire [NCH-1:0] ch_band;
  output wire [NCH*KG_BLK_W-1:0] ch_next;
  output wire [NCH-1:0] ch_in_lane;
  output wire [NCH*KG_CHGEN_W-1:0] ch_gen;
  output wire [NCH*STICKY_W-1:0] ch_sticky;

  integer c;
  integer l;

  // channel state
  reg [NCH-1:0] sched_q;
  reg [NCH-1:0] band_q;
  reg [NCH-1:0] in_lane_q;
  reg [NCH-1:0] changed_q;
  reg [KG_BLK_W-1:0] next_q[0:NCH-1];

  // lane state
  reg [NLANE-1:0] lane_busy_q;
  reg [NLANE-1:0] lane_band_q;
  reg [KG_BLK_W-1:0] lane_block_q[0:NLANE-1];
  reg [KG_CH_W-1:0] lane_chan_q[0:NLANE-1];
  reg [KG_BLK_W-1:0] lane_next_q[0:NLANE-1];
  wire [NLANE*KG_CH_W-1:0] lane_chan_flat;

  // scheduled channels of a band that breaks
  wire [NCH-1:0] band_stop;

  // the block after the one in service, ready long before the lane releases the channel
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (l = 0; l < NLANE; l = l + 1) begin
        lane_next_q[l] <= {KG_BLK_W{1'b0}};
      end
    end else begin
      for (l = 0; l < NLANE; l = l + 1) begin
        lane_next_q[l] <= lane_block_q[l] + 1'b1;
      end
    end
  end
  reg [LANE_CNT_W-1:0] late_count;

  always @(*) begin
    late_count = {LANE_CNT_W{1'b0}};
    for (l = 0; l < NLANE; l = l + 1) begin
      late_count = late_count + {{(LANE_CNT_W - 1) {1'b0}}, late_dry[l]};
    end
  end

  wire [1:0] broken_of = (NB > 1) ? {band_broken[NB-1], band_broken[0]} : {1'b0, band_broken[0]};

  // a lane granted in the previous cycle is idle until its service arrives and still holds
  // its previous band, so it is not aborted then; a break of the new channel's band is
  // caught by the grant itself (g_live)
  reg g_valid_q;
  reg [LANE_W-1:0] g_lane_q;
  // with one lane or one band every select of them is entry 0
  wire [LANE_W-1:0] g_slot = (NLANE > 1) ? g_lane_q : {LANE_W{1'b0}};
  reg [KG_CH_W-1:0] g_chan_q;

  genvar g;
  generate
    for (g = 0; g < NLANE; g = g + 1) begin : g_abort
      wire lane_granted = g_valid_q & (g_lane_q == g);
      assign lane_abort[g] = lane_busy_q[g] & ~lane_granted & broken_of[lane_band_q[g]];
    end
  endgenerate

  // eligibility and the round-robin pick
  wire [NCH*KG_BLK_W-1:0] next_flat;
  wire grant;
  wire [KG_CH_W-1:0] pick;
  wire [LANE_W-1:0] free_lane;
  wire [LANE_W-1:0] free_slot = (NLANE > 1) ? free_lane : {LANE_W{1'b0}};
  wire [NCH-1:0] dry_of;

  kg_corr_sched_pick #(
      .NB(NB),
      .NCH(NCH),
      .NLANE(NLANE)
  ) u_pick (
      .clk(clk),
      .rst_n(rst_n),
      .band_count(band_count),
      .band_hold_ok(band_hold_ok),
      .band_hold_span(band_hold_span),
      .band_in_reset(band_in_reset),
      .band_broken(band_broken),
      .sched(sched_q),
      .in_lane(in_lane_q),
      .changed(changed_q),
      .band(band_q),
      .next(next_flat),
      .prep_pend(prep_pend),
      .lane_busy(lane_busy_q),
      .grant(grant),
      .pick(pick),
      .free_lane(free_lane),
      .dry(dry_of)
  );

  // the granted channel is also kept one-hot, so that its fields are selected by and-or
  // rather than by a decode of g_chan_q, whose fan-out missed the clock
  reg [NCH-1:0] g_sel_q;
  reg [KG_BLK_W-1:0] g_next;
  reg [KG_BLK_W-1:0] g_cmd_block;
  reg [KG_CHGEN_W-1:0] g_gen;
  reg g_band;
  reg g_dry;
  reg g_pend;

  always @(*) begin
    g_next = {KG_BLK_W{1'b0}};
    g_cmd_block = {KG_BLK_W{1'b0}};
    g_gen = {KG_CHGEN_W{1'b0}};
    g_band = 1'b0;
    g_dry = 1'b0;
    g_pend = 1'b0;
    for (c = 0; c < NCH; c = c + 1) begin
      g_next = g_next | ({KG_BLK_W{g_sel_q[c]}} & next_q[c]);
      g_cmd_block = g_cmd_block | ({KG_BLK_W{g_sel_q[c]}} & cmd_block[c*KG_BLK_W+:KG_BLK_W]);
      g_gen = g_gen | ({KG_CHGEN_W{g_sel_q[c]}} & ch_gen[c*KG_CHGEN_W+:KG_CHGEN_W]);
      g_band = g_band | (g_sel_q[c] & band_q[c]);
      g_dry = g_dry | (g_sel_q[c] & dry_of[c]);
      g_pend = g_pend | (g_sel_q[c] & cmd_pend[c]);
    end
  end

  wire g_live = g_valid_q & ~broken_of[g_band];

  assign rd_en   = g_valid_q;
  assign rd_chan = g_chan_q;

  // context ram, written only by lane saves
  reg save_pick_valid;
  reg [LANE_W-1:0] save_lane;
  wire [LANE_W-1:0] save_slot = (NLANE > 1) ? save_lane : {LANE_W{1'b0}};
  wire [KG_CH_W-1:0] save_chan_of = save_chan[save_slot*KG_CH_W+:KG_CH_W];
  wire save_band_dead = broken_of[lane_band_q[save_slot]];
  wire save_take = save_pick_valid & ~save_band_dead;
  wire save_write = save_take & ~save_stop[save_slot];
  wire [CTX_W-1:0] ctx_rd;

  kg_lib_ram_1r1w #(
      .WIDTH(CTX_W),
      .DEPTH(NCH),
      .AW(CH_AW)
  ) u_ctx (
      .clk(clk),
      .wr_en(save_write),
      .wr_addr(save_chan_of[CH_AW-1:0]),
      .wr_data(save_ctx[save_slot*CTX_W+:CTX_W]),
      .rd_en(rd_en),
      .rd_addr(rd_chan[CH_AW-1:0]),
      .rd_data(ctx_rd)
  );

  always @(*) begin
    save_pick_valid = 1'b0;
    save_lane = {LANE_W{1'b0}};
    for (l = NLANE - 1; l >= 0; l = l - 1) begin
      if (save_valid[l]) begin
        save_pick_valid = 1'b1;
        save_lane = l[LANE_W-1:0];
      end
    end
  end

  always @(*) begin
    save_ack = {NLANE{1'b0}};
    save_ack[save_slot] = save_take;
  end

  // restore, first stage: the rams answer
  reg r1_valid;
  reg [LANE_W-1:0] r1_lane;
  reg [KG_CH_W-1:0] r1_chan;
  wire [LANE_W-1:0] r1_slot_lane = (NLANE > 1) ? r1_lane : {LANE_W{1'b0}};
  // channel numbers are below NCH, a power of two, so their low bits index the arrays
  wire [CH_AW-1:0] r1_index = r1_chan[CH_AW-1:0];
  reg r1_band;
  reg [KG_BLK_W-1:0] r1_block;
  reg r1_dry;

  // channel fields for the restore, looked up while the rams are read; a command taken in
  // that cycle is for a later block, because the channel is already in its lane
  // the block compare is registered in two halves and joined at the restore, for the clock
  localparam integer MATCH_LO_W = KG_BLK_W / 2;
  reg r1_match_lo;
  reg r1_match_hi;
  wire r1_cmd_match = r1_match_lo & r1_match_hi;
  reg [KG_CHGEN_W-1:0] r1_gen_q;
  reg [KG_CHGEN_W-1:0] r1_gen_inc_q;
  // the restored channel is also kept one-hot for the status, so that r1_chan, which selects
  // every field of the restore, carries no channel decode besides
  reg [NCH-1:0] r1_sel_q;


  wire r1_valid_band = r1_valid & ~broken_of[r1_band];
  wire [1:0] r1_op = cmd_op[r1_index*2+:2];
  // a command taken while the rams are read finds the channel in its lane and is refused as
  // passed, so the read data always hold the pending command
  wire r1_cmd_hit = cmd_pend[r1_index] & r1_cmd_match;
  wire r1_start = r1_cmd_hit & (r1_op == OP_START[1:0]);
  wire r1_cmd_stop = r1_cmd_hit & (r1_op == OP_STOP[1:0]);
  // a start taken in the cycle of its channel's grant has no prepared state yet, so the
  // service is handed back and the channel waits for the preparation
  wire r1_wait = r1_start & prep_pend[r1_index];
  wire r1_live = r1_valid_band & ~r1_wait;
  wire r1_miss = r1_valid & ~r1_wait & r1_dry;
  wire r1_recfg = r1_cmd_hit & (r1_op == OP_RECONFIG[1:0]);
  wire [KG_CHGEN_W-1:0] r1_gen = r1_gen_q;
  wire [KG_CHGEN_W-1:0] r1_gen_inc = r1_gen_inc_q;
  wire r1_upd_ok = upd_pend[r1_index] & (upd_seq[r1_index*SEQ_W+:SEQ_W] == upd_rd_data[UPD_SEQ+:SEQ_W]) &
      (upd_rd_data[UPD_GEN+:KG_CHGEN_W] == r1_gen) & ~r1_start;
  wire r1_upd_stop = r1_upd_ok & upd_rd_data[UPD_STOP];
  wire r1_stop = r1_cmd_stop | r1_upd_stop;
  wire [KG_BLK_W-1:0] r1_cmd_block = cmd_block[r1_index*KG_BLK_W+:KG_BLK_W];
  wire r1_later = cmd_pend[r1_index] & ~r1_cmd_hit;
  wire r1_keep_start = r1_upd_stop & r1_later & (r1_op == OP_START[1:0]);
  wire r1_drop_cmd = r1_upd_stop & r1_later & (r1_op != OP_START[1:0]);
  wire r1_band_index = (NB > 1) ? r1_band : 1'b0;
  wire [2:0] r1_slot = {r1_band_index, r1_block[1:0]};
  wire [KG_FLAG_W-1:0] r1_flags = band_flags[r1_slot*KG_FLAG_W+:KG_FLAG_W];

  assign lat_query_chan  = r1_chan;
  assign lat_query_band  = r1_band;
  assign lat_query_block = r1_block;

  // lane release
  // the release takes effect one cycle after the save, for the clock; the channel stays in
  // its lane until then
  reg rel_v_q;
  reg rel_stop_q;
  reg [LANE_W-1:0] rel_lane_q;
  reg [KG_CH_W-1:0] rel_chan_q;
  wire [LANE_W-1:0] rel_slot = (NLANE > 1) ? rel_lane_q : {LANE_W{1'b0}};
  wire [CH_AW-1:0] rel_index = rel_chan_q[CH_AW-1:0];
  wire [CH_AW-1:0] sched_index = sched_chan[CH_AW-1:0];
  reg rel_used_q;
  reg [SEQ_W-1:0] rel_seq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_v_q <= 1'b0;
      rel_stop_q <= 1'b0;
      rel_lane_q <= {LANE_W{1'b0}};
      rel_chan_q <= {KG_CH_W{1'b0}};
      rel_used_q <= 1'b0;
      rel_seq_q <= {SEQ_W{1'b0}};
    end else begin
      rel_v_q <= save_take;
      rel_stop_q <= save_stop[save_slot];
      rel_lane_q <= save_lane;
      rel_chan_q <= save_chan_of;
      rel_used_q <= save_upd_used[save_slot];
      rel_seq_q <= save_upd_seq[save_slot*SEQ_W+:SEQ_W];
    end
  end

  wire rel_live = rel_v_q & ~broken_of[lane_band_q[rel_slot]];
  wire rel_stop = rel_live & rel_stop_q;
  wire rel_done = rel_live & ~rel_stop_q;
  wire [1:0] rel_op = cmd_op[rel_index*2+:2];
  wire [KG_BLK_W-1:0] rel_cmd_block = cmd_block[rel_index*KG_BLK_W+:KG_BLK_W];
  wire rel_keep_start = cmd_pend[rel_index] & (rel_op == OP_START[1:0]);
  wire rel_drop_cmd = rel_stop & cmd_pend[rel_index] & (rel_op != OP_START[1:0]);

  // channel state updates
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_q <= {NCH{1'b0}};
      band_q <= {NCH{1'b0}};
      in_lane_q <= {NCH{1'b0}};
      changed_q <= {NCH{1'b0}};
      for (c = 0; c < NCH; c = c + 1) begin
        next_q[c] <= {KG_BLK_W{1'b0}};
      end
      lane_busy_q <= {NLANE{1'b0}};
      lane_band_q <= {NLANE{1'b0}};
      for (l = 0; l < NLANE; l = l + 1) begin
        lane_block_q[l] <= {KG_BLK_W{1'b0}};
        lane_chan_q[l]  <= {KG_CH_W{1'b0}};
      end
      r1_valid <= 1'b0;
      g_valid_q <= 1'b0;
      g_sel_q <= {NCH{1'b0}};
      r1_match_lo <= 1'b0;
      r1_match_hi <= 1'b0;
      r1_gen_q <= {KG_CHGEN_W{1'b0}};
      r1_gen_inc_q <= {KG_CHGEN_W{1'b0}};
      r1_sel_q <= {NCH{1'b0}};
      g_lane_q <= {LANE_W{1'b0}};
      g_chan_q <= {KG_CH_W{1'b0}};
      r1_lane <= {LANE_W{1'b0}};
      r1_chan <= {KG_CH_W{1'b0}};
      r1_band <= 1'b0;
      r1_block <= {KG_BLK_W{1'b0}};
      r1_dry <= 1'b0;
      deadline_count <= {LANE_CNT_W{1'b0}};
      desc_stop_ev <= 1'b0;
    end else begin
      changed_q <= {NCH{1'b0}};
      deadline_count <= late_count + {{(LANE_CNT_W - 1) {1'b0}}, r1_miss};
      desc_stop_ev <= 1'b0;

      // grant
      // grant, then the rams are read for the granted channel
      g_valid_q <= grant;
      for (c = 0; c < NCH; c = c + 1) begin
        g_sel_q[c] <= grant & (pick == c[KG_CH_W-1:0]);
      end
      if (grant) begin
        g_lane_q <= free_lane;
        g_chan_q <= pick;
        in_lane_q[pick] <= 1'b1;
        lane_busy_q[free_slot] <= 1'b1;
      end
      r1_valid <= g_live;
      if (g_valid_q) begin
        r1_match_lo <= g_pend & (g_cmd_block[MATCH_LO_W-1:0] == g_next[MATCH_LO_W-1:0]);
        r1_match_hi <= (g_cmd_block[KG_BLK_W-1:MATCH_LO_W] == g_next[KG_BLK_W-1:MATCH_LO_W]);
        r1_gen_q <= g_gen;
        r1_gen_inc_q <= g_gen + 1'b1;
        r1_lane <= g_lane_q;
        r1_chan <= g_chan_q;
        r1_sel_q <= g_sel_q;
        r1_band <= g_band;
        r1_block <= g_next;
        r1_dry <= g_dry;
        lane_band_q[g_slot] <= g_band;
        lane_block_q[g_slot] <= g_next;
        lane_chan_q[g_slot] <= g_chan_q;
      end
      if (g_valid_q & ~g_live) begin
        lane_busy_q[g_slot] <= 1'b0;
      end

      // newly scheduled start, unless its band breaks in this cycle (the mailbox clears the
      // command as missed)
      if (sched_req & ~broken_of[sched_band]) begin
        sched_q[sched_index] <= 1'b1;
        band_q[sched_index] <= sched_band;
        next_q[sched_index] <= sched_block;
        changed_q[sched_index] <= 1'b1;
      end

      // restore outcome
      if (r1_valid_band & r1_wait) begin
        in_lane_q[r1_index] <= 1'b0;
        lane_busy_q[r1_slot_lane] <= 1'b0;
      end
      // a start pending for a later block keeps a stopped channel scheduled for it
      if (r1_live & r1_stop) begin
        sched_q[r1_index] <= r1_keep_start;
        if (r1_keep_start) begin
          next_q[r1_index] <= r1_cmd_block;
        end
        changed_q[r1_index] <= 1'b1;
        in_lane_q[r1_index] <= 1'b0;
        lane_busy_q[r1_slot_lane] <= 1'b0;
      end

      // lane release
      // the lane is free from the save, the channel from the release a cycle later
      if (save_take) begin
        lane_busy_q[save_slot] <= 1'b0;
      end
      if (rel_done) begin
        in_lane_q[rel_index] <= 1'b0;
        next_q[rel_index] <= lane_next_q[rel_slot];
        changed_q[rel_index] <= 1'b1;
      end
      if (rel_stop) begin
        in_lane_q[rel_index] <= 1'b0;
        sched_q[rel_index]   <= rel_keep_start;
        if (rel_keep_start) begin
          next_q[rel_index] <= rel_cmd_block;
        end
        changed_q[rel_index] <= 1'b1;
        desc_stop_ev <= 1'b1;
      end

      // band reset stops every channel of the band
      for (c = 0; c < NCH; c = c + 1) begin
        if (band_stop[c]) begin
          sched_q[c]   <= 1'b0;
          in_lane_q[c] <= 1'b0;
        end
      end
      for (l = 0; l < NLANE; l = l + 1) begin
        if (lane_abort[l]) begin
          lane_busy_q[l] <= 1'b0;
        end
      end
    end
  end

  // a service whose band breaks in the cycle it is sent is dropped, because its lane is
  // aborted in that cycle
  wire [NLANE-1:0] svc_sent;

  assign svc_valid = svc_sent & ~{NLANE{broken_of[svc_band[0]]}};

  // restore, second stage
  kg_corr_sched_svc #(
      .NLANE(NLANE)
  ) u_svc (
      .clk(clk),
      .rst_n(rst_n),
      .r1_live(r1_live),
      .r1_stop(r1_stop),
      .r1_start(r1_start),
      .r1_recfg(r1_recfg),
      .r1_cmd_hit(r1_cmd_hit),
      .r1_drop_cmd(r1_drop_cmd),
      .r1_upd_ok(r1_upd_ok),
      .r1_upd_stop(r1_upd_stop),
      .r1_lane(r1_lane),
      .r1_chan(r1_chan),
      .r1_band(r1_band),
      .r1_block(r1_block),
      .r1_dry(r1_dry),
      .r1_gen(r1_gen),
      .r1_gen_inc(r1_gen_inc),
      .r1_flags(r1_flags),
      .ctx_rd(ctx_rd),
      .cmd_rd_data(cmd_rd_data),
      .prep_sync(prep_sync),
      .prep_state(prep_state),
      .upd_rd_seq(upd_rd_data[UPD_SEQ+:SEQ_W]),
      .upd_rd_tag(upd_rd_data[UPD_TAG+:KG_EPOCH_TAG_W]),
      .upd_rd_code(upd_rd_data[UPD_CODE+:KG_NCO_W]),
      .upd_rd_carr(upd_rd_data[UPD_CARR+:KG_NCO_W]),
      .lat_query_hit(lat_query_hit),
      .lat_query_offset(lat_query_offset),
      .rel_done(rel_done),
      .rel_stop(rel_stop),
      .rel_drop_cmd(rel_drop_cmd),
      .rel_chan(rel_chan_q),
      .rel_band(lane_band_q[rel_slot]),
      .rel_block(lane_block_q[rel_slot]),
      .rel_used(rel_used_q),
      .rel_seq(rel_seq_q),
      .cmd_clear(cmd_clear),
      .cmd_clear_chan(cmd_clear_chan),
      .cmd_drop(cmd_drop),
      .cmd_drop_chan(cmd_drop_chan),
      .upd_clear_a(upd_clear_a),
      .upd_clear_a_chan(upd_clear_a_chan),
      .upd_clear_a_seq(upd_clear_a_seq),
      .upd_clear_a_force(upd_clear_a_force),
      .upd_clear_b(upd_clear_b),
      .upd_clear_b_chan(upd_clear_b_chan),
      .upd_clear_b_seq(upd_clear_b_seq),
      .stop_ev_a(stop_ev_a),
      .stop_ev_a_chan(stop_ev_a_chan),
      .stop_ev_a_band(stop_ev_a_band),
      .stop_ev_a_block(stop_ev_a_block),
      .stop_ev_b(stop_ev_b),
      .stop_ev_b_chan(stop_ev_b_chan),
      .stop_ev_b_band(stop_ev_b_band),
      .stop_ev_b_block(stop_ev_b_block),
      .svc_valid(svc_sent),
      .svc_chan(svc_chan),
      .svc_band(svc_band),
      .svc_block(svc_block),
      .svc_dry(svc_dry),
      .svc_gen(svc_gen),
      .svc_flags(svc_flags),
      .svc_ctx(svc_ctx),
      .svc_into_code(svc_into_code),
      .svc_into_carr(svc_into_carr),
      .svc_upd_valid(svc_upd_valid),
      .svc_upd_seq(svc_upd_seq),
      .svc_upd_tag(svc_upd_tag),
      .svc_upd_code(svc_upd_code),
      .svc_upd_carr(svc_upd_carr),
      .svc_latch(svc_latch),
      .svc_latch_offset(svc_latch_offset),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_gen(start_gen),
      .start_cfg(start_cfg),
      .recfg_valid(recfg_valid),
      .recfg_chan(recfg_chan),
      .recfg_spacing(recfg_spacing)
  );

  // run flags, generations, sticky status and stop notices
  kg_corr_sched_status #(
      .NCH  (NCH),
      .NLANE(NLANE)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .restore_stop(r1_live & r1_stop),
      .restore_start(r1_live & ~r1_stop & r1_start),
      .restore_miss(r1_miss),
      .restore_sel(r1_sel_q),
      .restore_gen(r1_gen_inc),
      .release_stop(rel_stop),
      .release_chan(rel_chan_q),
      .band_stop(band_stop),
      .late_dry(late_dry),
      .lane_chan(lane_chan_flat),
      .late_ev(late_ev),
      .late_chan(late_chan),
      .missed_ev(missed_ev),
      .missed_chan(missed_chan),
      .missed_mask(missed_mask),
      .clr_valid(clr_valid),
      .clr_chan(clr_chan),
      .clr_bits(clr_bits),
      .chan_stop_valid(chan_stop_valid),
      .chan_stop_chan(chan_stop_chan),
      .ch_run(ch_run),
      .ch_gen(ch_gen),
      .ch_sticky(ch_sticky)
  );

  generate
    for (g = 0; g < NCH; g = g + 1) begin : g_status
      assign ch_next[g*KG_BLK_W+:KG_BLK_W] = next_q[g];
      assign next_flat[g*KG_BLK_W+:KG_BLK_W] = next_q[g];
      assign band_stop[g] = broken_of[band_q[g]] & sched_q[g];
    end
    for (g = 0; g < NLANE; g = g + 1) begin : g_lane_chan
      assign lane_chan_flat[g*KG_CH_W+:KG_CH_W] = lane_chan_q[g];
    end
  endgenerate

  assign ch_sched = sched_q;
  assign ch_band = band_q;
  assign ch_in_lane = in_lane_q;

endmodule
