module kg_meas_checker (
    input wire clk,
    input wire rst_n,
    input wire epoch_valid,
    input wire epoch_pulse,
    input wire collecting,
    input wire latch_valid,
    input wire meas_valid,
    input wire rb_req,
    input wire rb_ack
);

  // the epoch pulse is the accepted epoch, and no epoch opens while one is collected
  assert property (@(posedge clk) disable iff (!rst_n) epoch_pulse == epoch_valid);
  assert property (@(posedge clk) disable iff (!rst_n) epoch_valid |-> !collecting);

  // every latch report gives one record two cycles later
  assert property (@(posedge clk) disable iff (!rst_n) latch_valid |-> ##2 meas_valid);
  assert property (@(posedge clk) disable iff (!rst_n) meas_valid |-> $past(latch_valid, 2));

  // a register request is answered two cycles later
  assert property (@(posedge clk) disable iff (!rst_n) rb_req |-> ##2 rb_ack);

endmodule

bind kg_meas_top kg_meas_checker u_meas_checker (
    .clk(clk),
    .rst_n(rst_n),
    .epoch_valid(epoch_valid),
    .epoch_pulse(epoch_pulse),
    .collecting(collecting),
    .latch_valid(latch_valid),
    .meas_valid(meas_valid),
    .rb_req(rb_req),
    .rb_ack(rb_ack)
);
