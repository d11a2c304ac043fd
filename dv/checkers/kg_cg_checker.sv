module kg_cg_checker #(
    parameter int NLANE = 4,
    parameter int PERIOD_LAT = 4,
    parameter int PERIOD_MAX = 10230
) (
    input logic clk,
    input logic rst_n,
    input logic rb_req,
    input logic rb_ack,
    input logic [31:0] rb_rdata,
    input logic gen_start,
    input logic gen_valid,
    input logic gen_ready,
    input logic [3:0] gen_chips,
    input logic gen_last,
    input logic [15:0] gen_period,
    input logic [NLANE+1:0] eligible,
    input logic [2:0] arb_last,
    input logic [NLANE+1:0] grant,
    input logic [NLANE+1:0] mem_ack,
    input logic [NLANE-1:0] lane_mem_rd_en,
    input logic [3:0] fifo_count,
    input logic [3:0] occupancy
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // register bus
  rb_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rb_req |-> ##[1:16] rb_ack);
  rb_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !rb_ack |-> rb_rdata == 32'd0);

  // code memory arbiter: one grant, one answer per cycle, only to a waiting requester
  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) $onehot0(grant));
  ack_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) $onehot0(mem_ack));
  ack_follows_grant :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) |mem_ack |-> $past(
      grant, 2
  ) == mem_ack);

  for (genvar l = 0; l < NLANE; l++) begin : g_lane
    lane_ack_to_request :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) mem_ack[l] |-> lane_mem_rd_en[l]);
    lane_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) $rose(
        lane_mem_rd_en[l]
    ) |-> ##[2:NLANE+3] mem_ack[l]);
  end

  // arbiter search against a modulo reference; the pointer stays on a requester, and a grant
  // at or below the last winner is one whose search wrapped past the last requester, which the
  // unit testbench requires to happen
  localparam int NREQ = NLANE + 2;

  function automatic logic [NREQ-1:0] round_robin(input logic [NREQ-1:0] waiting, input int last);
    for (int step = 1; step <= NREQ; step++) begin
      if (waiting[(last+step)%NREQ]) return NREQ'(1) << ((last + step) % NREQ);
    end
    return '0;
  endfunction

  arb_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) int'(arb_last) < NREQ);
  arb_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) grant == round_robin(
      eligible, int'(arb_last)
  ));

  int arb_wraps = 0;

  always_ff @(posedge clk) begin
    if (rst_n && reset_seen_q && |grant && grant <= (NREQ'(1) << arb_last)) begin
      arb_wraps <= arb_wraps + 1;
    end
  end

  // generator output queue
  queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) fifo_count <= 4'd8 && occupancy <= 4'd8);
  queue_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) fifo_count <= occupancy);
  beat_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) gen_valid && !gen_ready && !gen_start |=>
                   gen_valid && $stable(
      gen_chips
  ) && $stable(
      gen_last
  ));


  // the copied descriptor's period, from PERIOD_LAT cycles after gen_start to the next one
  int unsigned period_wait_q;
  logic period_held_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_wait_q <= 0;
      period_held_q <= 1'b0;
    end else if (gen_start) begin
      period_wait_q <= PERIOD_LAT;
      period_held_q <= 1'b0;
    end else if (period_wait_q > 1) begin
      period_wait_q <= period_wait_q - 1;
    end else if (period_wait_q == 1) begin
      period_wait_q <= 0;
      period_held_q <= 1'b1;
    end
  end

  period_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      period_held_q |-> $stable(gen_period) && gen_period >= 16'd1 && gen_period <= 16'(PERIOD_MAX));

endmodule

bind kg_cg_top kg_cg_checker #(
    .NLANE(NLANE),
    .PERIOD_LAT(KG_GEN_PERIOD_LAT),
    .PERIOD_MAX(KG_CODE_LEN_MAX)
) u_cg_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rb_req(rb_req),
    .rb_ack(rb_ack),
    .rb_rdata(rb_rdata),
    .gen_start(acq_gen_start),
    .gen_valid(acq_gen_valid),
    .gen_ready(acq_gen_ready),
    .gen_chips(acq_gen_chips),
    .gen_last(acq_gen_last),
    .gen_period(acq_gen_period),
    .eligible(u_mem_arb.eligible),
    .arb_last(u_mem_arb.last_q),
    .grant(u_mem_arb.grant),
    .mem_ack(mem_ack),
    .lane_mem_rd_en(lane_mem_rd_en),
    .fifo_count(u_acq_gen.u_stream.count_q),
    .occupancy(u_acq_gen.u_stream.occupancy_q)
);
