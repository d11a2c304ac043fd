`ifndef KG_FORMAL_NB
`define KG_FORMAL_NB 2
`endif
`ifndef KG_FORMAL_BREAK_RACES
`define KG_FORMAL_BREAK_RACES 0
`endif

module tb_formal_corr_sched;

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"
  `include "kg_corr_cmd.vh"

  localparam int NB = `KG_FORMAL_NB;
  localparam int NCH = 4;
  localparam int NLANE = 2;
  localparam int BLK_W = KG_BLK_W;
  localparam int CH_W = KG_CH_W;
  localparam int LANE_CNT_W = $clog2(NLANE + 2);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NB-1:0] ring_rst = '0;
  logic [NB-1:0] ring_gen = '0;
  logic [NB-1:0] ring_done = '0;
  logic [NB*3-1:0] ring_step = '0;
  logic req = 1'b0;
  logic [CH_W-1:0] req_chan = '0;
  logic req_band = 1'b0;
  logic [2:0] req_offset = '0;
  logic [NLANE-1:0] lane_finish = '0;
  logic [NLANE-1:0] lane_stop = '0;
  logic [NLANE-1:0] lane_late = '0;
  logic desc_free = 1'b1;
  logic [15:0] take_chip = '0;
  logic [KG_DESC_W-1:0] desc_word = '0;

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
  logic [NLANE-1:0] lane_abort;
  logic [NLANE-1:0] save_valid;
  logic [NLANE*CH_W-1:0] save_chan;
  logic [NLANE-1:0] save_stop;
  logic [NLANE-1:0] save_ack;
  logic [NLANE-1:0] late_dry;
  logic [NCH-1:0] ch_sched;
  logic [NCH-1:0] ch_band;
  logic [NCH*BLK_W-1:0] ch_next;
  logic [NCH-1:0] ch_in_lane;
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

  always #1 clk = ~clk;

  kg_corr_sched_env #(
      .NB(NB),
      .NCH(NCH),
      .NLANE(NLANE),
      .BLK_W(BLK_W),
      .CH_W(CH_W),
      .HOLD(16),
      .STEP_W(3),
      .SPAN_W(KG_HOLD_SPAN_W),
      .BREAK_RACES(`KG_FORMAL_BREAK_RACES)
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

  // the start preparation with its jump engine, on random descriptor words
  kg_corr_prep #(
      .NCH(NCH)
  ) u_prep (
      .clk(clk),
      .rst_n(rst_n),
      .take(prep_take),
      .take_chan(prep_chan),
      .take_code_id('0),
      .take_chip(take_chip),
      .take_phase('0),
      .desc_free(desc_free),
      .desc_rd_en(),
      .desc_rd_id(),
      .desc_rd_data(desc_word),
      .rd_en(rd_en),
      .rd_chan(rd_chan),
      .rd_sync(prep_sync),
      .rd_state(prep_state),
      .pend(prep_pend)
  );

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
      .svc_band(),
      .svc_block(),
      .svc_dry(),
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
      .missed_mask('0),
      .clr_valid(1'b0),
      .clr_chan('0),
      .clr_bits('0),
      .deadline_count(),
      .desc_stop_ev(),
      .ch_sched(ch_sched),
      .ch_run(),
      .ch_band(ch_band),
      .ch_next(ch_next),
      .ch_in_lane(ch_in_lane),
      .ch_gen(),
      .ch_sticky()
  );

  // random stimulus: block period, resets and lane service time change by phase
  int cycles = 400_000;
  int block_rate = 60;
  int finish_rate = 20;
  int missing = 0;

  task automatic drive();
    desc_free <= ($urandom_range(3) != 0);
    take_chip <= 16'($urandom_range(1022));
    for (int w = 0; w < KG_DESC_W / 32; w++) begin
      desc_word[w*32+:32] <= $urandom();
    end
    desc_word[31:16] <= 16'd1023;
    for (int b = 0; b < NB; b++) begin
      ring_done[b] <= ($urandom_range(block_rate - 1) == 0);
      ring_step[b*3+:3] <= ($urandom_range(40) == 0) ? 3'($urandom_range(7)) : 3'd0;
      ring_gen[b] <= ($urandom_range(15_000) == 0);
      if (ring_rst[b]) begin
        ring_rst[b] <= ($urandom_range(20) != 0);
      end else begin
        ring_rst[b] <= ($urandom_range(12_000) == 0);
      end
    end
    req <= ($urandom_range(30) == 0);
    req_chan <= CH_W'($urandom_range(NCH));
    req_band <= 1'($urandom_range(NB - 1));
    req_offset <= 3'($urandom_range(7));
    // now and then a start for the block of a channel in the cycle of its grant, which has
    // no prepared state at the restore and is handed back
    if (u_sched.grant && $urandom_range(3) == 0) begin
      req <= 1'b1;
      req_chan <= CH_W'(u_sched.pick);
      req_band <= ch_band[u_sched.pick];
      req_offset <= 3'd0;
    end
    for (int l = 0; l < NLANE; l++) begin
      lane_finish[l] <= ($urandom_range(finish_rate - 1) == 0);
      lane_stop[l]   <= ($urandom_range(30) == 0);
      lane_late[l]   <= ($urandom_range(60) == 0);
    end
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 4000 == 0) begin
        block_rate  = 20 + $urandom_range(120);
        finish_rate = 4 + $urandom_range(40);
      end
      if ($urandom_range(100_000) == 0) begin
        rst_n <= 1'b0;
        @(negedge clk);
        rst_n <= 1'b1;
      end
      drive();
    end
    @(negedge clk);
    if (u_sched.u_sva.services == 0) missing++;
    if (u_sched.u_sva.dry_services == 0) missing++;
    if (u_sched.u_sva.aborts == 0) missing++;
    if (u_sched.u_sva.stops == 0) missing++;
    if (u_sched.u_sva.restarts == 0) missing++;
    if (u_sched.u_sva.hand_backs == 0) missing++;
    if (u_sched.u_sva.order_choices == 0) missing++;
    $display("services %0d, dry %0d, lane aborts %0d, lane stops %0d", u_sched.u_sva.services,
             u_sched.u_sva.dry_services, u_sched.u_sva.aborts, u_sched.u_sva.stops);
    $display("starts %0d, of running channels %0d, services handed back %0d", u_sched.u_sva.starts,
             u_sched.u_sva.restarts, u_sched.u_sva.hand_backs);
    $display("grants with another channel owed %0d", u_sched.u_sva.order_choices);
    $display("formal_corr_sched_sva: %0d passed, %0d failed", u_sched.u_sva.services,
             missing + u_sched.u_sva.failures);
    if (missing != 0) $error("a checked case was never reached");
    $finish;
  end

endmodule

bind kg_corr_sched kg_corr_sched_sva #(
    .NB(NB),
    .NCH(NCH),
    .NLANE(NLANE),
    .BLK_W(KG_BLK_W),
    .CH_W(KG_CH_W),
    .LANE_CNT_W(LANE_CNT_W),
    .IDLE_LIMIT(6),
    .BREAK_RACES(`KG_FORMAL_BREAK_RACES)
) u_sva (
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
    .svc_dry(svc_dry),
    .lane_abort(lane_abort),
    .save_valid(save_valid),
    .save_chan(save_chan),
    .save_stop(save_stop),
    .save_ack(save_ack),
    .deadline_count(deadline_count),
    .ch_sched(ch_sched),
    .ch_band(ch_band),
    .ch_sticky(ch_sticky),
    .cmd_pend(cmd_pend),
    .cmd_op(cmd_op),
    .cmd_block(cmd_block),
    .prep_pend(prep_pend),
    .late_dry(late_dry),
    .start_valid(start_valid),
    .start_chan(start_chan)
);
