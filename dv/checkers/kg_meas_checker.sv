module kg_meas_checker #(
    parameter integer NB = 2
) (
    input wire clk,
    input wire rst_n,
    input wire epoch_valid,
    input wire epoch_pulse,
    input wire collecting,
    input wire [NB-1:0] held,
    input wire [1:0] evt,
    input wire latch_valid,
    input wire meas_valid,
    input wire [3:0] meas_type,
    input wire rb_req,
    input wire rb_ack,
    input wire rb_err,
    input wire [31:0] rb_rdata
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // epochs: the pulse is the epoch, one cycle long, never sent while one is collected
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) epoch_pulse == epoch_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) epoch_valid |=> !epoch_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      epoch_valid |-> !collecting && (held == {NB{1'b0}}));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) epoch_valid |=> collecting);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) collecting |-> (held == {NB{1'b0}}));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) epoch_valid |=> evt[0]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) evt[0] |-> $past(
      epoch_valid
  ));

  // every latch report gives one record two cycles later
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) latch_valid |-> ##2 meas_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) meas_valid |-> $past(
      latch_valid, 2
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) meas_valid |-> meas_type == 4'd3);

  // a register request is answered two cycles later, and the bus is quiet otherwise
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rb_req |-> ##2 rb_ack);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rb_ack |-> $past(
      rb_req, 2
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !rb_ack |-> !rb_err && (rb_rdata == 32'd0));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rb_err |-> (rb_rdata == 32'd0));

endmodule

bind kg_meas_top kg_meas_checker #(
    .NB(NB)
) u_meas_checker (
    .clk(clk),
    .rst_n(rst_n),
    .epoch_valid(epoch_valid),
    .epoch_pulse(epoch_pulse),
    .collecting(collecting),
    .held(held),
    .evt(evt),
    .latch_valid(latch_valid),
    .meas_valid(meas_valid),
    .meas_type(meas_rec[3:0]),
    .rb_req(rb_req),
    .rb_ack(rb_ack),
    .rb_err(rb_err),
    .rb_rdata(rb_rdata)
);
