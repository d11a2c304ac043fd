module kg_corr_top (
    clk,
    rst_n,
    rb_req,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_ack,
    rb_err,
    rb_rdata,
    ring_valid,
    ring_code_i,
    ring_code_q,
    ring_flags,
    ring_count,
    band_rst,
    timeline_gen,
    ho_valid,
    ho_chan,
    ho_gen,
    ho_gen_check,
    ho_band,
    ho_code_id,
    ho_timeline_gen,
    ho_block,
    ho_code_phase,
    ho_code_rate,
    ho_carr_phase,
    ho_carr_rate,
    ho_resp_valid,
    ho_resp_status,
    upd_valid,
    upd_chan,
    upd_gen,
    upd_tag,
    upd_code_rate,
    upd_carr_rate,
    upd_stop,
    start_valid,
    start_chan,
    start_gen,
    start_cfg,
    recfg_valid,
    recfg_chan,
    recfg_spacing,
    chan_stop_valid,
    chan_stop_chan,
    dump_valid,
    dump_ready,
    dump_rec,
    dma_dump_valid,
    dma_dump_rec,
    lane_desc_rd_en,
    lane_desc_rd_id,
    lane_desc_rd_data,
    lane_mem_rd_en,
    lane_mem_rd_addr,
    lane_mem_rd_ack,
    lane_mem_rd_data,
    epoch_valid,
    epoch_index,
    latch_valid,
    latch_chan,
    latch_status,
    latch_code_phase,
    latch_carr_phase,
    latch_code_rate,
    latch_carr_rate,
    latch_periods,
    latch_band_done,
    evt
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"
  `include "kg_corr_cmd.vh"

  parameter integer NB = 2;
  parameter integer NCH = 64;
  parameter integer NLANE = 4;

  localparam integer OFS_W = KG_BLK_LOG2;
  localparam integer IDLE_W = 24;
  localparam integer STICKY_W = 5;
  localparam integer LANE_CNT_W = $clog2(NLANE + 2);
  localparam integer FLAGS_W = KG_RING_BLOCKS * KG_FLAG_W;

  input wire clk;
  input wire rst_n;
  input wire rb_req;
  input wire rb_write;
  input wire [KG_RB_AW-1:0] rb_addr;
  input wire [KG_RB_DW-1:0] rb_wdata;
  input wire [3:0] rb_wstrb;
  output wire rb_ack;
  output wire rb_err;
  output wire [KG_RB_DW-1:0] rb_rdata;
  input wire [NB-1:0] ring_valid;
  input wire [NB*KG_CODE_W-1:0] ring_code_i;
  input wire [NB*KG_CODE_W-1:0] ring_code_q;
  input wire [NB*KG_FLAG_W-1:0] ring_flags;
  input wire [NB*KG_CNT_W-1:0] ring_count;
  input wire [NB-1:0] band_rst;
  input wire [NB*KG_GEN_W-1:0] timeline_gen;
  input wire ho_valid;
  input wire [KG_CH_W-1:0] ho_chan;
  input wire [KG_CHGEN_W-1:0] ho_gen;
  input wire ho_gen_check;
  input wire [1:0] ho_band;
  input wire [KG_CODE_ID_W-1:0] ho_code_id;
  input wire [KG_GEN_W-1:0] ho_timeline_gen;
  input wire [KG_BLK_W-1:0] ho_block;
  input wire [KG_CPH_W-1:0] ho_code_phase;
  input wire [KG_NCO_W-1:0] ho_code_rate;
  input wire [KG_NCO_W-1:0] ho_carr_phase;
  input wire [KG_NCO_W-1:0] ho_carr_rate;
  output wire ho_resp_valid;
  output wire [KG_HO_ST_W-1:0] ho_resp_status;
  input wire upd_valid;
  input wire [KG_CH_W-1:0] upd_chan;
  input wire [KG_CHGEN_W-1:0] upd_gen;
  input wire [KG_EPOCH_TAG_W-1:0] upd_tag;
  input wire [KG_NCO_W-1:0] upd_code_rate;
  input wire [KG_NCO_W-1:0] upd_carr_rate;
  input wire upd_stop;
  output wire start_valid;
  output wire [KG_CH_W-1:0] start_chan;
  output wire [KG_CHGEN_W-1:0] start_gen;
  output wire [KG_CFG_W-1:0] start_cfg;
  output wire recfg_valid;
  output wire [KG_CH_W-1:0] recfg_chan;
  output wire [KG_SPACING_W-1:0] recfg_spacing;
  output wire chan_stop_valid;
  output wire [KG_CH_W-1:0] chan_stop_chan;
  output wire dump_valid;
  input wire dump_ready;
  output wire [KG_REC_W-1:0] dump_rec;
  output wire dma_dump_valid;
  output wire [KG_REC_W-1:0] dma_dump_rec;
  output wire [NLANE-1:0] lane_desc_rd_en;
  output wire [NLANE*KG_CODE_ID_W-1:0] lane_desc_rd_id;
  input wire [NLANE*KG_DESC_W-1:0] lane_desc_rd_data;
  output wire [NLANE-1:0] lane_mem_rd_en;
  output wire [NLANE*KG_CODEMEM_AW-1:0] lane_mem_rd_addr;
  input wire [NLANE-1:0] lane_mem_rd_ack;
  input wire [NLANE*KG_CODEMEM_WORD_W-1:0] lane_mem_rd_data;
  input wire epoch_valid;
  input wire [NB*KG_CNT_W-1:0] epoch_index;
  output wire latch_valid;
  output wire [KG_CH_W-1:0] latch_chan;
  output wire [KG_LATCH_ST_W-1:0] latch_status;
  output wire [KG_CPH_W-1:0] latch_code_phase;
  output wire [2*KG_NCO_W-1:0] latch_carr_phase;
  output wire [KG_NCO_W-1:0] latch_code_rate;
  output wire [KG_NCO_W-1:0] latch_carr_rate;
  output wire [31:0] latch_periods;
  output wire [NB-1:0] latch_band_done;
  output wire [KG_CORR_EVT_W-1:0] evt;

  // sample rings
  wire [IDLE_W-1:0] dead_timeout;
  wire [NB*KG_BLK_W-1:0] band_count;
  wire [NB*FLAGS_W-1:0] band_flags;
  wire [NB-1:0] band_broken;
  wire [NB-1:0] band_in_reset;
  wire [NB-1:0] band_idle;
  wire [NB-1:0] band_hold_ok;
  wire [NB*KG_BLK_W-1:0] band_hold_base;
  wire [NB*KG_HOLD_SPAN_W-1:0] band_hold_span;
  wire [NB*KG_RING_WORD_W-1:0] ring_rd_data;
  wire [NB*NLANE-1:0] ring_gnt;
  wire [NB*NLANE-1:0] ring_ack;

  // lanes
  wire [NLANE*2-1:0] lane_ring_band;
  wire [NLANE-1:0] lane_ring_req;
  wire [NLANE*KG_RING_AW-1:0] lane_ring_addr;
  wire [NLANE-1:0] lane_save_valid;
  wire [NLANE*KG_CH_W-1:0] lane_save_chan;
  wire [NLANE-1:0] lane_save_stop;
  wire [NLANE*CTX_W-1:0] lane_save_ctx;
  wire [NLANE-1:0] lane_save_used;
  wire [NLANE*SEQ_W-1:0] lane_save_seq;
  wire [NLANE-1:0] lane_save_ack;
  wire [NLANE-1:0] lane_dump_valid;
  wire [NLANE*KG_REC_W-1:0] lane_dump_rec;
  wire [NLANE-1:0] lane_dump_ack;
  wire [NLANE-1:0] lane_lat_valid;
  wire [NLANE*KG_CH_W-1:0] lane_lat_chan;
  wire [NLANE*2-1:0] lane_lat_band;
  wire [NLANE*KG_LATCH_ST_W-1:0] lane_lat_status;
  wire [NLANE*KG_CPH_W-1:0] lane_lat_code_phase;
  wire [NLANE*2*KG_NCO_W-1:0] lane_lat_carr_phase;
  wire [NLANE*KG_NCO_W-1:0] lane_lat_code_rate;
  wire [NLANE*KG_NCO_W-1:0] lane_lat_carr_rate;
  wire [NLANE*32-1:0] lane_lat_periods;
  wire [NLANE-1:0] lane_lat_ack;
  wire [NLANE-1:0] lane_abort;
  wire [NLANE-1:0] lane_late_dry;
  wire [NLANE-1:0] lane_desc_en;
  wire [NLANE*KG_CODE_ID_W-1:0] lane_desc_id;

  // service bus
  wire [NLANE-1:0] svc_valid;
  wire [KG_CH_W-1:0] svc_chan;
  wire [1:0] svc_band;
  wire [31:0] svc_block;
  wire svc_dry;
  wire [KG_CHGEN_W-1:0] svc_gen;
  wire [KG_FLAG_W-1:0] svc_flags;
  wire [CTX_W-1:0] svc_ctx;
  wire [KG_NCO_W-1:0] svc_into_code;
  wire [KG_NCO_W-1:0] svc_into_carr;
  wire svc_upd_valid;
  wire [SEQ_W-1:0] svc_upd_seq;
  wire [KG_EPOCH_TAG_W-1:0] svc_upd_tag;
  wire [KG_NCO_W-1:0] svc_upd_code;
  wire [KG_NCO_W-1:0] svc_upd_carr;
  wire svc_latch;
  wire [OFS_W-1:0] svc_latch_offset;

  // channel state
  wire [NCH-1:0] ch_sched;
  wire [NCH-1:0] ch_run;
  wire [NCH-1:0] ch_band;
  wire [NCH*KG_BLK_W-1:0] ch_next;
  wire [NCH-1:0] ch_in_lane;
  wire [NCH*KG_CHGEN_W-1:0] ch_gen;
  wire [NCH*STICKY_W-1:0] ch_sticky;


  // mailbox
  wire host_req;
  wire [1:0] host_op;
  wire [KG_CH_W-1:0] host_chan;
  wire [1:0] host_band;
  wire [KG_BLK_W-1:0] host_block;
  wire [KG_GEN_W-1:0] host_timeline;
  wire [CMD_W-1:0] host_payload;
  wire host_done;
  wire host_err;
  wire [NB*32-1:0] ho_config;
  wire [NB*32-1:0] ho_aiding;
  wire sched_req;
  wire [KG_CH_W-1:0] sched_chan;
  wire sched_band;
  wire [KG_BLK_W-1:0] sched_block;
  wire [NCH-1:0] cmd_pend;
  wire [NCH*2-1:0] cmd_op;
  wire [NCH*KG_BLK_W-1:0] cmd_block;
  wire rd_en;
  wire [KG_CH_W-1:0] rd_chan;
  wire [CMD_SLOT_W-1:0] cmd_rd_data;
  wire prep_take;
  wire [KG_CH_W-1:0] prep_chan;
  wire [KG_CODE_ID_W-1:0] prep_code_id;
  wire [15:0] prep_chip;
  wire [4:0] prep_phase;
  wire prep_desc_en;
  wire [KG_CODE_ID_W-1:0] prep_desc_id;
  wire prep_sync;
  wire [CTX_GEN_W-1:0] prep_state;
  wire [NCH-1:0] prep_pend;
  wire [UPD_W-1:0] upd_rd_data;
  wire [NCH-1:0] upd_pend;
  wire [NCH*SEQ_W-1:0] upd_seq;
  wire cmd_clear;
  wire [KG_CH_W-1:0] cmd_clear_chan;
  wire cmd_drop;
  wire [KG_CH_W-1:0] cmd_drop_chan;
  wire upd_clear_a;
  wire [KG_CH_W-1:0] upd_clear_a_chan;
  wire [SEQ_W-1:0] upd_clear_a_seq;
  wire upd_clear_a_force;
  wire upd_clear_b;
  wire [KG_CH_W-1:0] upd_clear_b_chan;
  wire [SEQ_W-1:0] upd_clear_b_seq;
  wire missed_ev;
  wire [KG_CH_W-1:0] missed_chan;
  wire [NCH-1:0] missed_mask;
  wire [KG_CH_W:0] missed_count;
  wire chk_desc_en;
  wire [KG_CODE_ID_W-1:0] chk_desc_id;

  // latch and events
  wire [KG_CH_W-1:0] lat_query_chan;
  wire lat_query_band;
  wire [KG_BLK_W-1:0] lat_query_block;
  wire lat_query_hit;
  wire [OFS_W-1:0] lat_query_offset;
  wire stop_a;
  wire [KG_CH_W-1:0] stop_a_chan;
  wire stop_a_band;
  wire [KG_BLK_W-1:0] stop_a_block;
  wire stop_b;
  wire [KG_CH_W-1:0] stop_b_chan;
  wire stop_b_band;
  wire [KG_BLK_W-1:0] stop_b_block;
  wire late_ev;
  wire [KG_CH_W-1:0] late_chan;
  wire overrun_ev;
  wire [LANE_CNT_W-1:0] deadline_count;
  wire desc_stop_ev;
  wire clr_valid;
  wire [KG_CH_W-1:0] clr_chan;
  wire [STICKY_W-1:0] clr_bits;
  wire dead_ev;
  wire [1:0] ignored_count;

  kg_corr_rings #(
      .NB(NB),
      .NLANE(NLANE),
      .IDLE_W(IDLE_W)
  ) u_rings (
      .clk(clk),
      .rst_n(rst_n),
      .ring_valid(ring_valid),
      .ring_code_i(ring_code_i),
      .ring_code_q(ring_code_q),
      .ring_flags(ring_flags),
      .ring_count(ring_count),
      .band_rst(band_rst),
      .timeline_gen(timeline_gen),
      .dead_timeout(dead_timeout),
      .lane_ring_band(lane_ring_band),
      .lane_ring_req(lane_ring_req),
      .lane_ring_addr(lane_ring_addr),
      .ring_gnt(ring_gnt),
      .ring_ack(ring_ack),
      .ring_rd_data(ring_rd_data),
      .band_count(band_count),
      .band_flags(band_flags),
      .band_broken(band_broken),
      .band_in_reset(band_in_reset),
      .band_idle(band_idle),
      .band_hold_ok(band_hold_ok),
      .band_hold_base(band_hold_base),
      .band_hold_span(band_hold_span)
  );

  genvar l;
  generate
    for (l = 0; l < NLANE; l = l + 1) begin : g_lane
      wire band_of = (NB > 1) ? lane_ring_band[l*2] : 1'b0;
      wire gnt_of = ring_gnt[band_of*NLANE+l];
      wire ack_of = ring_ack[band_of*NLANE+l];

      kg_corr_lane #(
          .SEQ_W(SEQ_W)
      ) u_lane (
          .clk(clk),
          .rst_n(rst_n),
          .svc_valid(svc_valid[l]),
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
          .band_count(band_count[band_of*KG_BLK_W+:32]),
          .late_dry(lane_late_dry[l]),
          .cancel(lane_abort[l]),
          .save_valid(lane_save_valid[l]),
          .save_chan(lane_save_chan[l*KG_CH_W+:KG_CH_W]),
          .save_stop(lane_save_stop[l]),
          .save_ctx(lane_save_ctx[l*CTX_W+:CTX_W]),
          .save_upd_used(lane_save_used[l]),
          .save_upd_seq(lane_save_seq[l*SEQ_W+:SEQ_W]),
          .save_ack(lane_save_ack[l]),
          .dump_valid(lane_dump_valid[l]),
          .dump_rec(lane_dump_rec[l*KG_REC_W+:KG_REC_W]),
          .dump_ack(lane_dump_ack[l]),
          .lat_valid(lane_lat_valid[l]),
          .lat_chan(lane_lat_chan[l*KG_CH_W+:KG_CH_W]),
          .lat_band(lane_lat_band[l*2+:2]),
          .lat_status(lane_lat_status[l*KG_LATCH_ST_W+:KG_LATCH_ST_W]),
          .lat_code_phase(lane_lat_code_phase[l*KG_CPH_W+:KG_CPH_W]),
          .lat_carr_phase(lane_lat_carr_phase[l*2*KG_NCO_W+:2*KG_NCO_W]),
          .lat_code_rate(lane_lat_code_rate[l*KG_NCO_W+:KG_NCO_W]),
          .lat_carr_rate(lane_lat_carr_rate[l*KG_NCO_W+:KG_NCO_W]),
          .lat_periods(lane_lat_periods[l*32+:32]),
          .lat_ack(lane_lat_ack[l]),
          .ring_band(lane_ring_band[l*2+:2]),
          .ring_req(lane_ring_req[l]),
          .ring_addr(lane_ring_addr[l*KG_RING_AW+:KG_RING_AW]),
          .ring_gnt(gnt_of),
          .ring_ack(ack_of),
          .ring_data(ring_rd_data[band_of*KG_RING_WORD_W+:KG_RING_WORD_W]),
          .desc_rd_en(lane_desc_en[l]),
          .desc_rd_id(lane_desc_id[l*KG_CODE_ID_W+:KG_CODE_ID_W]),
          .desc_rd_data(lane_desc_rd_data[l*KG_DESC_W+:KG_DESC_W]),
          .mem_rd_en(lane_mem_rd_en[l]),
          .mem_rd_addr(lane_mem_rd_addr[l*KG_CODEMEM_AW+:KG_CODEMEM_AW]),
          .mem_rd_ack(lane_mem_rd_ack[l]),
          .mem_rd_data(lane_mem_rd_data[l*KG_CODEMEM_WORD_W+:KG_CODEMEM_WORD_W])
      );
    end
  endgenerate

  kg_corr_sched #(
      .NB(NB),
      .NCH(NCH),
      .NLANE(NLANE)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .band_count(band_count),
      .band_hold_ok(band_hold_ok),
      .band_hold_span(band_hold_span),
      .band_in_reset(band_in_reset),
      .band_broken(band_broken),
      .band_flags(band_flags),
      .sched_req(sched_req),
      .sched_chan(sched_chan),
      .sched_band(sched_band),
      .sched_block(sched_block),
      .cmd_pend(cmd_pend),
      .cmd_op(cmd_op),
      .cmd_block(cmd_block),
      .rd_en(rd_en),
      .rd_chan(rd_chan),
      .cmd_rd_data(cmd_rd_data),
      .prep_pend(prep_pend),
      .prep_sync(prep_sync),
      .prep_state(prep_state),
      .upd_rd_data(upd_rd_data),
      .upd_pend(upd_pend),
      .upd_seq(upd_seq),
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
      .lat_query_chan(lat_query_chan),
      .lat_query_band(lat_query_band),
      .lat_query_block(lat_query_block),
      .lat_query_hit(lat_query_hit),
      .lat_query_offset(lat_query_offset),
      .stop_ev_a(stop_a),
      .stop_ev_a_chan(stop_a_chan),
      .stop_ev_a_band(stop_a_band),
      .stop_ev_a_block(stop_a_block),
      .stop_ev_b(stop_b),
      .stop_ev_b_chan(stop_b_chan),
      .stop_ev_b_band(stop_b_band),
      .stop_ev_b_block(stop_b_block),
      .svc_valid(svc_valid),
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
      .lane_abort(lane_abort),
      .save_valid(lane_save_valid),
      .save_chan(lane_save_chan),
      .save_stop(lane_save_stop),
      .save_ctx(lane_save_ctx),
      .save_upd_used(lane_save_used),
      .save_upd_seq(lane_save_seq),
      .save_ack(lane_save_ack),
      .late_dry(lane_late_dry),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_gen(start_gen),
      .start_cfg(start_cfg),
      .recfg_valid(recfg_valid),
      .recfg_chan(recfg_chan),
      .recfg_spacing(recfg_spacing),
      .chan_stop_valid(chan_stop_valid),
      .chan_stop_chan(chan_stop_chan),
      .late_ev(late_ev),
      .late_chan(late_chan),
      .missed_ev(missed_ev),
      .missed_chan(missed_chan),
      .missed_mask(missed_mask),
      .clr_valid(clr_valid),
      .clr_chan(clr_chan),
      .clr_bits(clr_bits),

      .deadline_count(deadline_count),
      .desc_stop_ev(desc_stop_ev),
      .ch_sched(ch_sched),
      .ch_run(ch_run),
      .ch_band(ch_band),
      .ch_next(ch_next),
      .ch_in_lane(ch_in_lane),
      .ch_gen(ch_gen),
      .ch_sticky(ch_sticky)
  );

  kg_corr_mbox #(
      .NB (NB),
      .NCH(NCH)
  ) u_mbox (
      .clk(clk),
      .rst_n(rst_n),
      .host_req(host_req),
      .host_op(host_op),
      .host_chan(host_chan),
      .host_band(host_band),
      .host_block(host_block),
      .host_timeline(host_timeline),
      .host_payload(host_payload),
      .host_done(host_done),
      .host_err(host_err),
      .ho_valid(ho_valid),
      .ho_chan(ho_chan),
      .ho_gen(ho_gen),
      .ho_gen_check(ho_gen_check),
      .ho_band(ho_band),
      .ho_code_id(ho_code_id),
      .ho_timeline_gen(ho_timeline_gen),
      .ho_block(ho_block),
      .ho_code_phase(ho_code_phase),
      .ho_code_rate(ho_code_rate),
      .ho_carr_phase(ho_carr_phase),
      .ho_carr_rate(ho_carr_rate),
      .ho_resp_valid(ho_resp_valid),
      .ho_resp_status(ho_resp_status),
      .ho_config(ho_config),
      .ho_aiding(ho_aiding),
      .band_count(band_count),
      .band_in_reset(band_in_reset),
      .band_broken(band_broken),
      .timeline_gen(timeline_gen),
      .ch_sched(ch_sched),
      .ch_band(ch_band),
      .ch_next(ch_next),
      .ch_in_lane(ch_in_lane),
      .ch_gen(ch_gen),

      .sched_req(sched_req),
      .sched_chan(sched_chan),
      .sched_band(sched_band),
      .sched_block(sched_block),
      .cmd_pend(cmd_pend),
      .cmd_op(cmd_op),
      .cmd_block(cmd_block),
      .rd_en(rd_en),
      .rd_chan(rd_chan),
      .cmd_rd_data(cmd_rd_data),
      .upd_rd_data(upd_rd_data),
      .upd_pend(upd_pend),
      .upd_seq(upd_seq),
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
      .upd_valid(upd_valid),
      .upd_chan(upd_chan),
      .upd_gen(upd_gen),
      .upd_tag(upd_tag),
      .upd_code_rate(upd_code_rate),
      .upd_carr_rate(upd_carr_rate),
      .upd_stop(upd_stop),
      .missed_ev(missed_ev),
      .missed_chan(missed_chan),
      .missed_mask(missed_mask),
      .missed_count(missed_count),
      .prep_take(prep_take),
      .prep_chan(prep_chan),
      .prep_code_id(prep_code_id),
      .prep_chip(prep_chip),
      .prep_phase(prep_phase),
      .desc_free(~lane_desc_en[0]),
      .desc_rd_en(chk_desc_en),
      .desc_rd_id(chk_desc_id),
      .desc_period(lane_desc_rd_data[31:16])
  );

  // the mailbox reads descriptors through lane 0's port in cycles that lane 0 leaves free;
  // each read returns two cycles later, so the lane still takes its own answer
  generate
    if (NLANE > 1) begin : g_desc_share
      assign lane_desc_rd_id[NLANE*KG_CODE_ID_W-1:KG_CODE_ID_W] =
          lane_desc_id[NLANE*KG_CODE_ID_W-1:KG_CODE_ID_W];
      assign lane_desc_rd_en[NLANE-1:1] = lane_desc_en[NLANE-1:1];
    end
  endgenerate

  assign lane_desc_rd_en[0] = lane_desc_en[0] | chk_desc_en | prep_desc_en;
  assign lane_desc_rd_id[KG_CODE_ID_W-1:0] = chk_desc_en ? chk_desc_id :
      (prep_desc_en ? prep_desc_id : lane_desc_id[KG_CODE_ID_W-1:0]);

  // lfsr start states, prepared while the start waits for its block
  kg_corr_prep #(
      .NCH(NCH)
  ) u_prep (
      .clk(clk),
      .rst_n(rst_n),
      .take(prep_take),
      .take_chan(prep_chan),
      .take_code_id(prep_code_id),
      .take_chip(prep_chip),
      .take_phase(prep_phase),
      .desc_free(~lane_desc_en[0] & ~chk_desc_en),
      .desc_rd_en(prep_desc_en),
      .desc_rd_id(prep_desc_id),
      .desc_rd_data(lane_desc_rd_data[KG_DESC_W-1:0]),
      .rd_en(rd_en),
      .rd_chan(rd_chan),
      .rd_sync(prep_sync),
      .rd_state(prep_state),
      .pend(prep_pend)
  );

  kg_corr_latch #(
      .NB(NB),
      .NCH(NCH),
      .NLANE(NLANE)
  ) u_latch (
      .clk(clk),
      .rst_n(rst_n),
      .epoch_valid(epoch_valid),
      .epoch_index(epoch_index),
      .band_count(band_count),
      .band_hold_ok(band_hold_ok),
      .band_hold_base(band_hold_base),
      .band_in_reset(band_in_reset),
      .band_idle(band_idle),
      .band_broken(band_broken),
      .ch_sched(ch_sched),
      .ch_band(ch_band),
      .ch_next(ch_next),
      .query_chan(lat_query_chan),
      .query_band(lat_query_band),
      .query_block(lat_query_block),
      .query_hit(lat_query_hit),
      .query_offset(lat_query_offset),
      .stop_a(stop_a),
      .stop_a_chan(stop_a_chan),
      .stop_a_band(stop_a_band),
      .stop_a_block(stop_a_block),
      .stop_b(stop_b),
      .stop_b_chan(stop_b_chan),
      .stop_b_band(stop_b_band),
      .stop_b_block(stop_b_block),
      .lane_valid(lane_lat_valid),
      .lane_chan(lane_lat_chan),
      .lane_band(lane_lat_band),
      .lane_status(lane_lat_status),
      .lane_code_phase(lane_lat_code_phase),
      .lane_carr_phase(lane_lat_carr_phase),
      .lane_code_rate(lane_lat_code_rate),
      .lane_carr_rate(lane_lat_carr_rate),
      .lane_periods(lane_lat_periods),
      .lane_ack(lane_lat_ack),
      .latch_valid(latch_valid),
      .latch_chan(latch_chan),
      .latch_status(latch_status),
      .latch_code_phase(latch_code_phase),
      .latch_carr_phase(latch_carr_phase),
      .latch_code_rate(latch_code_rate),
      .latch_carr_rate(latch_carr_rate),
      .latch_periods(latch_periods),
      .latch_band_done(latch_band_done),
      .dead_ev(dead_ev),
      .ignored_count(ignored_count)
  );

  kg_corr_dumpq #(
      .NCH  (NCH),
      .NLANE(NLANE)
  ) u_dumpq (
      .clk(clk),
      .rst_n(rst_n),
      .lane_valid(lane_dump_valid),
      .lane_rec(lane_dump_rec),
      .lane_ack(lane_dump_ack),
      .dma_dump_valid(dma_dump_valid),
      .dma_dump_rec(dma_dump_rec),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .dump_rec(dump_rec),
      .overrun_ev(overrun_ev),
      .late_ev(late_ev),
      .late_chan(late_chan)
  );

  kg_corr_regs #(
      .NB(NB),
      .NCH(NCH),
      .NLANE(NLANE)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .rb_req(rb_req),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack),
      .rb_err(rb_err),
      .rb_rdata(rb_rdata),
      .host_req(host_req),
      .host_op(host_op),
      .host_chan(host_chan),
      .host_band(host_band),
      .host_block(host_block),
      .host_timeline(host_timeline),
      .host_payload(host_payload),
      .host_done(host_done),
      .host_err(host_err),
      .ho_config(ho_config),
      .ho_aiding(ho_aiding),
      .dead_timeout(dead_timeout),
      .band_count(band_count),
      .band_in_reset(band_in_reset),
      .band_idle(band_idle),
      .ch_sched(ch_sched),
      .ch_run(ch_run),
      .ch_band(ch_band),
      .ch_next(ch_next),
      .ch_in_lane(ch_in_lane),
      .ch_gen(ch_gen),
      .ch_sticky(ch_sticky),
      .cmd_pend(cmd_pend),
      .upd_pend(upd_pend),
      .clr_valid(clr_valid),
      .clr_chan(clr_chan),
      .clr_bits(clr_bits),
      .deadline_count(deadline_count),
      .late_ev(late_ev),
      .missed_count(missed_count),
      .desc_stop_ev(desc_stop_ev),
      .overrun_ev(overrun_ev),
      .ignored_count(ignored_count)
  );

  // events
  reg [KG_CORR_EVT_W-1:0] evt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= {KG_CORR_EVT_W{1'b0}};
    end else begin
      evt_q[0] <= (deadline_count != {LANE_CNT_W{1'b0}});
      evt_q[1] <= late_ev;
      evt_q[2] <= (missed_count != {(KG_CH_W + 1) {1'b0}}) | desc_stop_ev;
      evt_q[3] <= (|band_broken) | dead_ev;
    end
  end

  assign evt = evt_q;

endmodule
