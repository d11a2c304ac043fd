// correlator engine checkers, bound to the top, the scheduler and each lane

module kg_corr_top_checker #(
    parameter int NLANE = 4,
    parameter int NCH   = 64
) (
    input logic clk,
    input logic rst_n,
    input logic rb_req,
    input logic rb_ack,
    input logic [31:0] rb_rdata,
    input logic ho_valid,
    input logic ho_resp_valid,
    input logic dump_valid,
    input logic dump_ready,
    input logic [511:0] dump_rec,
    input logic [NLANE-1:0] svc_valid,
    input logic [5:0] svc_chan,
    input logic [NLANE-1:0] save_ack,
    input logic [NLANE*6-1:0] save_chan,
    input logic [NLANE-1:0] lane_abort,
    input logic start_valid,
    input logic [127:0] start_cfg,
    input logic recfg_valid
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // register bus and handoff answers
  rb_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rb_req |-> ##[1:16] rb_ack);
  rb_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !rb_ack |-> rb_rdata == 32'd0);
  ho_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) ho_valid |-> ##[1:8] ho_resp_valid);

  // a service applies one command, so a start and a reconfigure never share a cycle
  start_or_recfg :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      !(start_valid && recfg_valid));
  start_cfg_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      start_valid |-> start_cfg[111:109] == 3'd0 && start_cfg[127:117] == 11'd0);

  // dump handshake holds its record
  dump_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) dump_valid && !dump_ready |=>
      dump_valid && $stable(
      dump_rec
  ));

  // no channel in two lanes
  logic [NLANE-1:0] occupied;
  logic [5:0] lane_chan[NLANE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied <= '0;
      for (int l = 0; l < NLANE; l++) lane_chan[l] <= '0;
    end else begin
      for (int l = 0; l < NLANE; l++) begin
        if (save_ack[l] || lane_abort[l]) occupied[l] <= 1'b0;
        if (svc_valid[l]) begin
          occupied[l]  <= 1'b1;
          lane_chan[l] <= svc_chan;
        end
      end
    end
  end

  for (genvar l = 0; l < NLANE; l++) begin : g_lane
    service_to_free_lane :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) svc_valid[l] |-> !occupied[l]);
    for (genvar k = 0; k < NLANE; k++) begin : g_other
      if (k != l) begin : g_pair
        one_lane_per_channel :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
            svc_valid[l] && occupied[k] |-> lane_chan[k] != svc_chan);
      end
    end
    save_from_own_channel :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        save_ack[l] |-> occupied[l] && save_chan[l*6+:6] == lane_chan[l]);
  end

endmodule

module kg_corr_sched_checker #(
    parameter int NCH   = 64,
    parameter int NLANE = 4,
    parameter int BLK_W = 37
) (
    input logic clk,
    input logic rst_n,
    input logic grant,
    input logic [5:0] pick,
    input logic [NCH-1:0] in_lane_q,
    input logic [NCH-1:0] sched_q,
    input logic [NCH-1:0] band_q,
    input logic [1:0] broken_of,
    input logic g_valid_q,
    input logic [((NLANE > 1) ? $clog2(NLANE) : 1)-1:0] g_lane_q,
    input logic [NLANE-1:0] lane_abort,
    input logic sched_req,
    input logic [5:0] sched_chan,
    input logic sched_band,
    input logic stop_now,
    input logic [5:0] stop_chan,
    input logic desc_stop,
    input logic [5:0] desc_stop_chan,
    input logic rel_done,
    input logic [5:0] save_chan_of,
    input logic [BLK_W-1:0] rel_block
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // channel indices are six bits wide, and the small build has fewer channels
  localparam int IDX_W = $clog2(NCH);
  localparam logic [6:0] NCH_LIMIT = 7'(NCH);

  wire [IDX_W-1:0] pick_idx = pick[IDX_W-1:0];
  wire [IDX_W-1:0] sched_idx = sched_chan[IDX_W-1:0];
  wire [IDX_W-1:0] stop_idx = stop_chan[IDX_W-1:0];
  wire [IDX_W-1:0] desc_stop_idx = desc_stop_chan[IDX_W-1:0];
  wire [IDX_W-1:0] save_idx = save_chan_of[IDX_W-1:0];

  channel_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (!grant || {1'b0, pick} < NCH_LIMIT) && (!sched_req || {1'b0, sched_chan} < NCH_LIMIT) &&
      (!stop_now || {1'b0, stop_chan} < NCH_LIMIT) &&
      (!desc_stop || {1'b0, desc_stop_chan} < NCH_LIMIT) &&
      (!rel_done || {1'b0, save_chan_of} < NCH_LIMIT));

  // a granted channel is in no lane
  grant_free_channel :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) grant |-> !in_lane_q[pick_idx]);

  // a band reset wins over a start and a grant of its cycle
  start_meets_break :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      sched_req && broken_of[sched_band] |=> !sched_q[sched_idx]);
  no_grant_in_break :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      grant |-> !broken_of[band_q[pick_idx]]);

  // a lane is idle in the cycle after its grant and is not aborted for its previous band
  no_abort_after_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      g_valid_q |-> !lane_abort[g_lane_q]);

  // each channel is served for its blocks in order, none twice and none skipped
  logic [BLK_W-1:0] last_q  [NCH];
  logic [  NCH-1:0] fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= '1;
      for (int c = 0; c < NCH; c++) last_q[c] <= '0;
    end else begin
      if (rel_done) begin
        last_q[save_idx]  <= rel_block;
        fresh_q[save_idx] <= 1'b0;
      end
      if (sched_req) fresh_q[sched_idx] <= 1'b1;
      if (stop_now) fresh_q[stop_idx] <= 1'b1;
      if (desc_stop) fresh_q[desc_stop_idx] <= 1'b1;
    end
  end

  blocks_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      rel_done && !fresh_q[save_idx] |-> rel_block == last_q[save_idx] + 1'b1);

endmodule

module kg_corr_lane_checker (
    input logic clk,
    input logic rst_n,
    input logic step,
    input logic applied,
    input logic due_q,
    input logic apply0_q,
    input logic epoch0_q,
    input logic epoch1,
    input logic [31:0] frac_q,
    input logic [15:0] chip_q,
    input logic [15:0] last_chip_q,
    input logic [31:0] carr_lo_q,
    input logic [31:0] carr_hi_q,
    input logic carr_up_q,
    input logic carr_down_q,
    input logic [31:0] code_a,
    input logic [31:0] code_b,
    input logic [31:0] carr_a,
    input logic [31:0] carr_b,
    input logic cancel,
    input logic lat_stage_q,
    input logic lat_valid,
    input logic lat_ack,
    input logic acc_dump_new,
    input logic dump_valid,
    input logic dump_ack,
    input logic service_start,
    input logic save_valid
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // an update is applied only at an epoch at which it is due
  update_at_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) step && applied |-> due_q && (epoch0_q || epoch1));

  // the registered apply flag of the pair's first sample follows its definition
  apply0_register :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) apply0_q == (epoch0_q && due_q));

  // code and carrier phase advance by exactly the rates in force over the pair
  logic [63:0] code_total;
  logic [63:0] period_len;
  logic [63:0] code_next;
  logic [63:0] carr_next;
  logic [31:0] carr_hi_now;

  // the high word register trails by the carry or borrow of the last pair step
  always_comb begin
    carr_hi_now = carr_hi_q + {31'd0, carr_up_q} - {31'd0, carr_down_q};
    period_len = {15'd0, last_chip_q + 17'd1, 32'd0};
    code_total = {16'd0, chip_q, frac_q} + {33'd0, code_a[30:0]} + {33'd0, code_b[30:0]};
    code_next  = (code_total >= period_len) ? code_total - period_len : code_total;
    carr_next  = {carr_hi_now, carr_lo_q} + {{32{carr_a[31]}}, carr_a} + {{32{carr_b[31]}}, carr_b};
  end

  code_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) step && !cancel |=>
      {16'd0, chip_q, frac_q} == $past(
      code_next
  ));
  carrier_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) step && !cancel |=>
      {carr_hi_now, carr_lo_q} == $past(
      carr_next
  ));

  carrier_carry_one_way :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !(carr_up_q && carr_down_q));
  carrier_settled_at_save :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) save_valid |-> !carr_up_q && !carr_down_q);

  // the one-entry dump and latch registers are free when a new one is formed
  dump_register_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) acc_dump_new |-> !dump_valid || dump_ack);
  latch_register_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) lat_stage_q |-> !lat_valid || lat_ack);

  // a code period spans a block or more, so a block holds one epoch at most
  logic epoch_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) epoch_seen <= 1'b0;
    else if (service_start) epoch_seen <= 1'b0;
    else if (step && (epoch0_q || epoch1)) epoch_seen <= 1'b1;
  end

  one_epoch_per_block :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      step && (epoch0_q || epoch1) |-> !epoch_seen);

endmodule

module kg_corr_latch_checker (
    input logic clk,
    input logic rst_n,
    input logic epoch_q,
    input logic [1:0] mode_first,
    input logic [36:0] block_first,
    input logic [36:0] index_first,
    input logic [1:0] mode_last,
    input logic [36:0] block_last,
    input logic [36:0] index_last
);

  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // the block register of a band that opens a collection already holds the epoch's block
  block_taken_early_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      epoch_q && (mode_first == 2'd0) |-> block_first == index_first);
  block_taken_early_last :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      epoch_q && (mode_last == 2'd0) |-> block_last == index_last);

endmodule

module kg_corr_hold_checker #(
    parameter int NB    = 2,
    parameter int NCH   = 64,
    parameter int BLK_W = 37,
    parameter int HOLD  = 16
) (
    input logic clk,
    input logic rst_n,
    input logic grant,
    input logic [5:0] pick,
    input logic [NCH-1:0] band_q,
    input logic [NCH*BLK_W-1:0] next_flat,
    input logic [NB*BLK_W-1:0] band_count
);

  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // complete counts of the last HOLD cycles
  logic [NB*BLK_W-1:0] past_q[HOLD];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < HOLD; i++) past_q[i] <= '0;
    end else begin
      past_q[0] <= band_count;
      for (int i = 1; i < HOLD; i++) past_q[i] <= past_q[i-1];
    end
  end

  // channel numbers are below NCH, a power of two, so their low bits index the channels
  localparam int CH_AW = (NCH > 1) ? $clog2(NCH) : 1;
  logic [CH_AW-1:0] pick_index;
  logic [BLK_W-1:0] granted_block;
  logic [BLK_W-1:0] held_count;

  always_comb begin
    pick_index = pick[CH_AW-1:0];
    granted_block = next_flat[pick_index*BLK_W+:BLK_W];
    held_count = past_q[HOLD-1][((NB > 1) && band_q[pick_index] ? 1 : 0)*BLK_W+:BLK_W];
  end

  // the epoch hold: a block is granted only when it was complete HOLD cycles before, however
  // many blocks completed with it
  grant_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      grant |-> granted_block < held_count);

endmodule

module kg_corr_gen_checker (
    input logic clk,
    input logic rst_n,
    input logic kind_q,
    input logic [13:0] first_q,
    input logic [15:0] chip_q,
    input logic [13:0] addr_q,
    input logic [1:0] way_valid_q,
    input logic [8:0] tag0_q,
    input logic [8:0] tag1_q,
    input logic [1:0] hit_q,
    input logic advance_q,
    input logic [1:0] ahead_cnt_q
);

  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // the address counter, the word hit and the advance are registers set a cycle ahead, and
  // each equals what its definition gives from the other registers
  addr_register :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      addr_q == first_q + chip_q[13:0]);
  hit_register :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      hit_q == {way_valid_q[1] && (tag1_q == addr_q[13:5]), way_valid_q[0] && (tag0_q == addr_q[13:5])});
  advance_register :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      advance_q == ((!kind_q || (hit_q != 2'b00)) && (ahead_cnt_q != 2'd2)));

endmodule

module kg_corr_nco_checker (
    input logic clk,
    input logic rst_n,
    input logic step,
    input logic apply0_q,
    input logic carry1_q,
    input logic [31:0] frac_q,
    input logic [31:0] code_rate_q,
    input logic [31:0] code_new_q
);

  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  logic [32:0] first_step;

  always_comb begin
    first_step = {1'b0, frac_q} + {2'b00, (apply0_q ? code_new_q[30:0] : code_rate_q[30:0])};
  end

  // the registered carry of the pair's first sample follows its definition wherever a pair
  // step takes it; just after a load it may still follow the last context's update flag
  carry1_register :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      step |-> carry1_q == first_step[32]);

endmodule

// start preparation at the scheduler: a pending preparation holds the grant, and a start
// taken in the cycle of its channel's grant is handed back with no service and no deadline
module kg_corr_sched_prep_checker #(
    parameter int NCH = 64,
    parameter int NLANE = 4,
    parameter int LANE_CNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic grant,
    input logic [5:0] pick,
    input logic [NCH-1:0] prep_pend,
    input logic start_valid,
    input logic [5:0] start_chan,
    input logic hand_back,
    input logic [5:0] hand_back_chan,
    input logic [NLANE-1:0] svc_valid,
    input logic [NCH-1:0] in_lane_q,
    input logic [LANE_CNT_W-1:0] late_count,
    input logic [LANE_CNT_W-1:0] deadline_count
);

  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  localparam int IDX_W = $clog2(NCH);

  wire [IDX_W-1:0] pick_idx = pick[IDX_W-1:0];
  wire [IDX_W-1:0] start_idx = start_chan[IDX_W-1:0];
  wire [IDX_W-1:0] back_idx = hand_back_chan[IDX_W-1:0];

  // the cycle before, for the checks of a start and of a hand-back
  logic [NCH-1:0] pend_q;
  logic back_q;
  logic [IDX_W-1:0] back_idx_q;
  logic [LANE_CNT_W-1:0] late_q;

  always_ff @(posedge clk) begin
    pend_q <= prep_pend;
    back_q <= hand_back;
    back_idx_q <= back_idx;
    late_q <= late_count;
  end

  prep_holds_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      grant |-> !prep_pend[pick_idx]);

  prep_before_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      start_valid |-> !pend_q[start_idx]);

  hand_back_clean :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      back_q |-> svc_valid == '0 && !start_valid && !in_lane_q[back_idx_q] &&
      deadline_count == late_q);

endmodule

bind kg_corr_top kg_corr_top_checker #(
    .NLANE(NLANE),
    .NCH  (NCH)
) u_corr_top_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rb_req(rb_req),
    .rb_ack(rb_ack),
    .rb_rdata(rb_rdata),
    .ho_valid(ho_valid),
    .ho_resp_valid(ho_resp_valid),
    .dump_valid(dump_valid),
    .dump_ready(dump_ready),
    .dump_rec(dump_rec),
    .svc_valid(svc_valid),
    .svc_chan(svc_chan),
    .save_ack(lane_save_ack),
    .save_chan(lane_save_chan),
    .lane_abort(lane_abort),
    .start_valid(start_valid),
    .start_cfg(start_cfg),
    .recfg_valid(recfg_valid)
);

bind kg_corr_sched kg_corr_sched_checker #(
    .NCH  (NCH),
    .NLANE(NLANE)
) u_corr_sched_checker (
    .clk(clk),
    .rst_n(rst_n),
    .grant(grant),
    .pick(pick),
    .in_lane_q(in_lane_q),
    .sched_q(sched_q),
    .band_q(band_q),
    .broken_of(broken_of),
    .g_valid_q(g_valid_q),
    .g_lane_q(g_lane_q),
    .lane_abort(lane_abort),
    .sched_req(sched_req),
    .sched_chan(sched_chan),
    .sched_band(sched_band),
    .stop_now(r1_live & r1_stop),
    .stop_chan(r1_chan),
    .desc_stop(rel_stop),
    .desc_stop_chan(rel_chan_q),
    .rel_done(rel_done),
    .save_chan_of(rel_chan_q),
    .rel_block(lane_block_q[rel_lane_q])
);

bind kg_corr_sched kg_corr_hold_checker #(
    .NB   (NB),
    .NCH  (NCH),
    .BLK_W(KG_BLK_W)
) u_corr_hold_checker (
    .clk(clk),
    .rst_n(rst_n),
    .grant(grant),
    .pick(pick),
    .band_q(band_q),
    .next_flat(next_flat),
    .band_count(band_count)
);

bind kg_corr_lane kg_corr_lane_checker u_corr_lane_checker (
    .clk(clk),
    .rst_n(rst_n),
    .step(step),
    .applied(applied),
    .due_q(u_nco.due_q),
    .apply0_q(u_nco.apply0_q),
    .epoch0_q(epoch0_q),
    .epoch1(epoch1),
    .frac_q(frac_q),
    .chip_q(chip_q),
    .last_chip_q(last_chip_q),
    .carr_lo_q(carr_lo_q),
    .carr_hi_q(carr_hi_q),
    .carr_up_q(carr_up_q),
    .carr_down_q(carr_down_q),
    .code_a(code_a),
    .code_b(code_b),
    .carr_a(carr_a),
    .carr_b(carr_b),
    .cancel(cancel),
    .lat_stage_q(lat_stage2_q),
    .lat_valid(lat_valid),
    .lat_ack(lat_ack),
    .acc_dump_new(u_acc.valid_s3 & u_acc.epoch_s3),
    .dump_valid(dump_valid),
    .dump_ack(dump_ack),
    .service_start(st_idle & svc_valid),
    .save_valid(save_valid)
);

bind kg_corr_sched kg_corr_sched_prep_checker #(
    .NCH(NCH),
    .NLANE(NLANE),
    .LANE_CNT_W(LANE_CNT_W)
) u_corr_sched_prep_checker (
    .clk(clk),
    .rst_n(rst_n),
    .grant(grant),
    .pick(pick),
    .prep_pend(prep_pend),
    .start_valid(start_valid),
    .start_chan(start_chan),
    .hand_back(r1_valid_band & r1_wait),
    .hand_back_chan(r1_chan),
    .svc_valid(svc_valid),
    .in_lane_q(in_lane_q),
    .late_count(late_count),
    .deadline_count(deadline_count)
);

bind kg_corr_lane_gen kg_corr_gen_checker u_corr_gen_checker (
    .clk(clk),
    .rst_n(rst_n),
    .kind_q(kind_q),
    .first_q(first_q),
    .chip_q(chip_q),
    .addr_q(addr_q),
    .way_valid_q(way_valid_q),
    .tag0_q(tag_q[0]),
    .tag1_q(tag_q[1]),
    .hit_q(hit_q),
    .advance_q(advance_q),
    .ahead_cnt_q(ahead_cnt_q)
);

bind kg_corr_lane_nco kg_corr_nco_checker u_corr_nco_checker (
    .clk(clk),
    .rst_n(rst_n),
    .step(step),
    .apply0_q(apply0_q),
    .carry1_q(carry1_q),
    .frac_q(frac_q),
    .code_rate_q(code_rate_q),
    .code_new_q(code_new_q)
);

bind kg_corr_latch kg_corr_latch_checker u_corr_latch_checker (
    .clk(clk),
    .rst_n(rst_n),
    .epoch_q(epoch_q),
    .mode_first(mode_q[0]),
    .block_first(block_q[0]),
    .index_first(index_q[0][47:11]),
    .mode_last(mode_q[NB-1]),
    .block_last(block_q[NB-1]),
    .index_last(index_q[NB-1][47:11])
);
