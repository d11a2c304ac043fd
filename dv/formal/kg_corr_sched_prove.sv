module kg_corr_sched_prove #(
    parameter integer NB = 2,
    parameter integer NCH = 4,
    parameter integer NLANE = 2,
    parameter integer HOLD = 3,
    parameter integer IDLE_LIMIT = 6,
    parameter integer BREAK_RACES = 0,
    parameter integer ABORT_RACE = 1,
    parameter integer INDUCTION = 0
) (
    input logic             clk,
    input logic             rst_n,
    input logic [   NB-1:0] ring_rst,
    input logic [   NB-1:0] ring_gen,
    input logic [   NB-1:0] ring_done,
    input logic [ NB*3-1:0] ring_step,
    input logic             req,
    input logic [      5:0] req_chan,
    input logic             req_band,
    input logic [      2:0] req_offset,
    input logic [NLANE-1:0] lane_finish,
    input logic [NLANE-1:0] lane_stop,
    input logic [NLANE-1:0] lane_late,
    input logic             desc_free,
    input logic             jump_finish
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"
  `include "kg_corr_cmd.vh"

  localparam integer BLK_W = KG_BLK_W;
  localparam integer CH_W = KG_CH_W;
  localparam integer LANE_CNT_W = $clog2(NLANE + 2);

  logic [NB*BLK_W-1:0] band_count;
  logic [NB-1:0] band_hold_ok;
  logic [NB*KG_HOLD_SPAN_W-1:0] band_hold_span;
  logic [NB-1:0] band_in_reset;
  logic [NB-1:0] band_broken;
  logic sched_req;
  logic [CH_W-1:0] sched_chan;
  logic sched_band;
  logic [BLK_W-1:0] sched_block;
  logic rd_en;
  logic [CH_W-1:0] rd_chan;
  logic [NLANE-1:0] svc_valid;
  logic [CH_W-1:0] svc_chan;
  logic [1:0] svc_band;
  logic [31:0] svc_block;
  logic svc_dry;
  logic [NLANE-1:0] lane_abort;
  logic [NLANE-1:0] save_valid;
  logic [NLANE*CH_W-1:0] save_chan;
  logic [NLANE-1:0] save_stop;
  logic [NLANE-1:0] save_ack;
  logic [NLANE-1:0] late_dry;
  logic [LANE_CNT_W-1:0] deadline_count;
  logic [NCH-1:0] ch_sched;
  logic [NCH-1:0] ch_band;
  logic [NCH-1:0] ch_in_lane;
  logic [NCH*5-1:0] ch_sticky;
  logic [NCH*BLK_W-1:0] ch_next;
  logic [NCH-1:0] cmd_pend;
  logic [NCH*2-1:0] cmd_op;
  logic [NCH*BLK_W-1:0] cmd_block;
  logic cmd_clear;
  logic [CH_W-1:0] cmd_clear_chan;
  logic cmd_drop;
  logic [CH_W-1:0] cmd_drop_chan;
  logic prep_take;
  logic [CH_W-1:0] prep_chan;
  logic [NCH-1:0] prep_pend;
  logic prep_sync;
  logic [CTX_GEN_W-1:0] prep_state;
  logic start_valid;
  logic [CH_W-1:0] start_chan;

  logic svc_any;
  logic svc_lanes_one;
  logic svc_lane_idle;
  logic svc_chan_free;
  logic svc_active;
  logic svc_stray;
  logic svc_in_order;
  logic svc_late;
  logic wait_over;
  logic order_kept;
  logic order_choice;
  logic stale_sched;
  logic grant_prepared;
  logic start_prepared;
  logic count_exact;
  logic hold_kept;

  kg_corr_sched_env #(
      .NB(NB),
      .NCH(NCH),
      .NLANE(NLANE),
      .BLK_W(BLK_W),
      .CH_W(CH_W),
      .HOLD(HOLD),
      .STEP_W(3),
      .SPAN_W(KG_HOLD_SPAN_W),
      .BREAK_RACES(BREAK_RACES)
  ) u_env (
      .clk(clk),
      .rst_n(rst_n),
      .ring_rst(ring_rst),
      .ring_gen(ring_gen),
      .ring_done(ring_done),
      .ring_step(ring_step),
      .req(req),
      .req_chan(req_chan),
      .req_band(req_band),
      .req_offset(req_offset),
      .lane_finish(lane_finish),
      .lane_stop(lane_stop),
      .lane_late(lane_late),
      .ch_sched(ch_sched),
      .ch_band(ch_band),
      .ch_next(ch_next),
      .ch_in_lane(ch_in_lane),
      .cmd_clear(cmd_clear),
      .cmd_clear_chan(cmd_clear_chan),
      .cmd_drop(cmd_drop),
      .cmd_drop_chan(cmd_drop_chan),
      .svc_valid(svc_valid),
      .svc_chan(svc_chan),
      .lane_abort(lane_abort),
      .save_ack(save_ack),
      .band_count(band_count),
      .band_hold_ok(band_hold_ok),
      .band_hold_span(band_hold_span),
      .band_in_reset(band_in_reset),
      .band_broken(band_broken),
      .sched_req(sched_req),
      .sched_chan(sched_chan),
      .sched_band(sched_band),
      .sched_block(sched_block),
      .cmd_pend(cmd_pend),
      .cmd_op(cmd_op),
      .cmd_block(cmd_block),
      .prep_take(prep_take),
      .prep_chan(prep_chan),
      .save_valid(save_valid),
      .save_chan(save_chan),
      .save_stop(save_stop),
      .late_dry(late_dry)
  );

  // the start preparation as it is, with a stand-in for its jump engine
  kg_corr_prep #(
      .NCH(NCH)
  ) u_prep (
      .clk(clk),
      .rst_n(rst_n),
      .take(prep_take),
      .take_chan(prep_chan),
      .take_code_id('0),
      .take_chip('0),
      .take_phase('0),
      .desc_free(desc_free),
      .desc_rd_en(),
      .desc_rd_id(),
      .desc_rd_data({{(KG_DESC_W - 1) {1'b0}}, jump_finish}),
      .rd_en(rd_en),
      .rd_chan(rd_chan),
      .rd_sync(prep_sync),
      .rd_state(prep_state),
      .pend(prep_pend)
  );

  // starts are the only commands and there are no updates, so stops come from lane saves and
  // band resets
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
      .band_flags('0),
      .sched_req(sched_req),
      .sched_chan(sched_chan),
      .sched_band(sched_band),
      .sched_block(sched_block),
      .cmd_pend(cmd_pend),
      .cmd_op(cmd_op),
      .cmd_block(cmd_block),
      .rd_en(rd_en),
      .rd_chan(rd_chan),
      .cmd_rd_data('0),
      .prep_pend(prep_pend),
      .prep_sync(prep_sync),
      .prep_state(prep_state),
      .upd_rd_data('0),
      .upd_pend('0),
      .upd_seq('0),
      .cmd_clear(cmd_clear),
      .cmd_clear_chan(cmd_clear_chan),
      .cmd_drop(cmd_drop),
      .cmd_drop_chan(cmd_drop_chan),
      .upd_clear_a(),
      .upd_clear_a_chan(),
      .upd_clear_a_seq(),
      .upd_clear_a_force(),
      .upd_clear_b(),
      .upd_clear_b_chan(),
      .upd_clear_b_seq(),
      .lat_query_chan(),
      .lat_query_band(),
      .lat_query_block(),
      .lat_query_hit(1'b0),
      .lat_query_offset('0),
      .stop_ev_a(),
      .stop_ev_a_chan(),
      .stop_ev_a_band(),
      .stop_ev_a_block(),
      .stop_ev_b(),
      .stop_ev_b_chan(),
      .stop_ev_b_band(),
      .stop_ev_b_block(),
      .svc_valid(svc_valid),
      .svc_chan(svc_chan),
      .svc_band(svc_band),
      .svc_block(svc_block),
      .svc_dry(svc_dry),
      .svc_gen(),
      .svc_flags(),
      .svc_ctx(),
      .svc_into_code(),
      .svc_into_carr(),
      .svc_upd_valid(),
      .svc_upd_seq(),
      .svc_upd_tag(),
      .svc_upd_code(),
      .svc_upd_carr(),
      .svc_latch(),
      .svc_latch_offset(),
      .lane_abort(lane_abort),
      .save_valid(save_valid),
      .save_chan(save_chan),
      .save_stop(save_stop),
      .save_ctx('0),
      .save_upd_used('0),
      .save_upd_seq('0),
      .save_ack(save_ack),
      .late_dry(late_dry),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_gen(),
      .start_cfg(),
      .chan_stop_valid(),
      .chan_stop_chan(),
      .late_ev(1'b0),
      .late_chan('0),
      .missed_ev(1'b0),
      .missed_chan('0),
      .missed_mask('0),
      .clr_valid(1'b0),
      .clr_chan('0),
      .clr_bits('0),
      .deadline_count(deadline_count),
      .desc_stop_ev(),
      .ch_sched(ch_sched),
      .ch_run(),
      .ch_band(ch_band),
      .ch_next(ch_next),
      .ch_in_lane(ch_in_lane),
      .ch_gen(),
      .ch_sticky(ch_sticky)
  );

  kg_corr_sched_ref #(
      .NB(NB),
      .NCH(NCH),
      .NLANE(NLANE),
      .BLK_W(BLK_W),
      .CH_W(CH_W),
      .IDLE_LIMIT(IDLE_LIMIT),
      .LANE_CNT_W(LANE_CNT_W)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .band_count(band_count),
      .band_hold_ok(band_hold_ok),
      .band_in_reset(band_in_reset),
      .band_broken(band_broken),
      .sched_req(sched_req),
      .sched_chan(sched_chan),
      .sched_band(sched_band),
      .sched_block(sched_block),
      .rd_en(rd_en),
      .rd_chan(rd_chan),
      .svc_valid(svc_valid),
      .svc_chan(svc_chan),
      .svc_band(svc_band),
      .svc_block(svc_block),
      .lane_abort(lane_abort),
      .save_valid(save_valid),
      .save_chan(save_chan),
      .save_stop(save_stop),
      .save_ack(save_ack),
      .ch_sched(ch_sched),
      .ch_band(ch_band),
      .cmd_pend(cmd_pend),
      .cmd_op(cmd_op),
      .cmd_block(cmd_block),
      .prep_pend(prep_pend),
      .svc_dry(svc_dry),
      .late_dry(late_dry),
      .deadline_count(deadline_count),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .svc_any(svc_any),
      .svc_lanes_one(svc_lanes_one),
      .svc_lane_idle(svc_lane_idle),
      .svc_chan_free(svc_chan_free),
      .svc_active(svc_active),
      .svc_stray(svc_stray),
      .svc_in_order(svc_in_order),
      .svc_late(svc_late),
      .wait_over(wait_over),
      .order_kept(order_kept),
      .order_choice(order_choice),
      .stale_sched(stale_sched),
      .grant_prepared(grant_prepared),
      .start_prepared(start_prepared),
      .count_exact(count_exact),
      .hold_kept(hold_kept)
  );

`ifdef FORMAL
  logic started = 1'b0;
  logic dry_q = 1'b0;
  logic [CH_W-1:0] dry_chan_q = '0;

  always @(posedge clk) begin
    started <= 1'b1;
    dry_q <= rst_n && svc_any && svc_dry && !(|band_broken);
    dry_chan_q <= svc_chan;
  end

  always @* begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // without the abort race, no band reset arrives in the cycle after a grant
  always @* begin
    if (ABORT_RACE == 0) begin
      assume (!(rd_en && |band_broken));
    end
  end

  // the band reset rules are checked with the mailbox races, the rest without them
  always @* begin
    if (started && rst_n && BREAK_RACES == 0 && INDUCTION == 0) begin
      // lanes
      sched_lanes_one : assert (svc_lanes_one);
      sched_lane_idle : assert (!svc_any || svc_lane_idle);
      sched_one_lane : assert (!svc_any || svc_chan_free);

      // each block of an active channel, in order and once
      sched_active : assert (!svc_any || svc_active || svc_stray);
      sched_in_order : assert (!svc_any || !svc_active || svc_in_order);

      // a block granted after its slot was reused is served dry and counted
      sched_deadline : assert (!svc_any || !svc_active || svc_dry == svc_late);
      sched_counted : assert (!svc_any || !svc_dry || deadline_count != 0);
      sched_sticky : assert (!dry_q || ch_sticky[5*dry_chan_q]);

      // a channel owed a grant gets one while a lane is free
      sched_grant_bound : assert (!wait_over);

      // eligible channels are granted in round-robin order
      sched_round_robin : assert (order_kept);

      // no block is granted while the band's epoch hold covers it
      sched_hold : assert (hold_kept);

      // a start is applied with a prepared state only, and a service handed back for its
      // preparation counts no deadline
      sched_prep_grant : assert (grant_prepared);
      sched_prep_start : assert (start_prepared);
      sched_deadline_count : assert (count_exact);
    end
  end

  // a band reset leaves no channel scheduled on the band, and no channel it stopped is served
  always @* begin
    if (started && rst_n && BREAK_RACES != 0 && INDUCTION == 0) begin
      sched_band_reset : assert (!stale_sched);
      sched_break_service : assert (!svc_any || !svc_stray);
    end
  end

  // the preparation rules by induction, in any reachable state and with the mailbox races
  always @* begin
    if (started && rst_n && INDUCTION != 0) begin
      prep_grant_any : assert (grant_prepared);
      prep_start_any : assert (start_prepared);
      deadline_count_any : assert (count_exact);
    end
  end

  // reachability: a served start, a dry block and a lane abort
  always @* begin
    if (started && rst_n) begin
      cover_served : cover (svc_any && svc_active);
      cover_dry : cover (svc_any && svc_active && svc_dry);
      cover_abort : cover (|lane_abort);
    end
  end

`endif

endmodule
