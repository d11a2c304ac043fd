module kg_corr_sched_prove #(
    parameter integer NB = 2,
    parameter integer NCH = 4,
    parameter integer NLANE = 2,
    parameter integer HOLD = 3,
    parameter integer IDLE_LIMIT = 6,
    parameter integer BREAK_RACES = 0,
    parameter integer ABORT_RACE = 1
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
    input logic [NLANE-1:0] lane_late
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"
  `include "kg_corr_cmd.vh"

  localparam integer BLK_W = KG_BLK_W;
  localparam integer CH_W = KG_CH_W;
  localparam integer LANE_CNT_W = $clog2(NLANE + 2);

  logic [NB*BLK_W-1:0] band_count;
  logic [NB-1:0] band_hold_ok;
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

  logic svc_any;
  logic svc_lanes_one;
  logic svc_lane_idle;
  logic svc_chan_free;
  logic svc_active;
  logic svc_stray;
  logic svc_in_order;
  logic svc_late;
  logic wait_over;
  logic stale_sched;

  kg_corr_sched_env #(
      .NB(NB),
      .NCH(NCH),
      .NLANE(NLANE),
      .BLK_W(BLK_W),
      .CH_W(CH_W),
      .HOLD(HOLD),
      .STEP_W(3),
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
      .svc_valid(svc_valid),
      .svc_chan(svc_chan),
      .lane_abort(lane_abort),
      .save_ack(save_ack),
      .band_count(band_count),
      .band_hold_ok(band_hold_ok),
      .band_in_reset(band_in_reset),
      .band_broken(band_broken),
      .sched_req(sched_req),
      .sched_chan(sched_chan),
      .sched_band(sched_band),
      .sched_block(sched_block),
      .save_valid(save_valid),
      .save_chan(save_chan),
      .save_stop(save_stop),
      .late_dry(late_dry)
  );

  // no commands and no updates: stops come from lane saves and band resets only
  kg_corr_sched #(
      .NB(NB),
      .NCH(NCH),
      .NLANE(NLANE)
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .band_count(band_count),
      .band_hold_ok(band_hold_ok),
      .band_in_reset(band_in_reset),
      .band_broken(band_broken),
      .band_flags('0),
      .sched_req(sched_req),
      .sched_chan(sched_chan),
      .sched_band(sched_band),
      .sched_block(sched_block),
      .cmd_pend('0),
      .cmd_op('0),
      .cmd_block('0),
      .rd_en(rd_en),
      .rd_chan(rd_chan),
      .cmd_rd_data('0),
      .prep_pend('0),
      .prep_sync(1'b0),
      .prep_state('0),
      .upd_rd_data('0),
      .upd_pend('0),
      .upd_seq('0),
      .cmd_clear(),
      .cmd_clear_chan(),
      .cmd_drop(),
      .cmd_drop_chan(),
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
      .start_valid(),
      .start_chan(),
      .start_gen(),
      .start_cfg(),
      .chan_stop_valid(),
      .chan_stop_chan(),
      .late_ev(1'b0),
      .late_chan('0),
      .missed_ev(1'b0),
      .missed_chan('0),
      .clr_valid(1'b0),
      .clr_chan('0),
      .clr_bits('0),
      .deadline_count(deadline_count),
      .desc_stop_ev(),
      .ch_sched(ch_sched),
      .ch_run(),
      .ch_band(ch_band),
      .ch_next(),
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
      .IDLE_LIMIT(IDLE_LIMIT)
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
      .svc_any(svc_any),
      .svc_lanes_one(svc_lanes_one),
      .svc_lane_idle(svc_lane_idle),
      .svc_chan_free(svc_chan_free),
      .svc_active(svc_active),
      .svc_stray(svc_stray),
      .svc_in_order(svc_in_order),
      .svc_late(svc_late),
      .wait_over(wait_over),
      .stale_sched(stale_sched)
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
    if (started && rst_n && BREAK_RACES == 0) begin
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
    end
  end

  // a band reset leaves no channel scheduled on the band, and no channel it stopped is served
  always @* begin
    if (started && rst_n && BREAK_RACES != 0) begin
      sched_band_reset : assert (!stale_sched);
      sched_break_service : assert (!svc_any || !svc_stray);
    end
  end

  // reachability: a block after an earlier one of the same channel, a dry block, both lanes
  // saving and a lane abort
  logic [NCH-1:0] served = '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      served <= '0;
    end else begin
      if (svc_any && svc_active && svc_chan < NCH) begin
        served[svc_chan] <= 1'b1;
      end
      if (sched_req && sched_chan < NCH) begin
        served[sched_chan] <= 1'b0;
      end
    end
  end

  always @* begin
    if (started && rst_n) begin
      cover_next_block : cover (svc_any && svc_active && svc_chan < NCH && served[svc_chan]);
      cover_dry : cover (svc_any && svc_active && svc_dry);
      cover_both_lanes : cover (save_valid == {NLANE{1'b1}});
      cover_abort : cover (|lane_abort);
    end
  end
`endif

endmodule
