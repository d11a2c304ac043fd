module kg_rs_checker (
    input logic clk,
    input logic rst_n,
    input logic rb_req,
    input logic rb_ack,
    input logic [31:0] rb_rdata,
    input logic cap_start,
    input logic cap_done,
    input logic cap_abort,
    input logic ld_req,
    input logic snap_valid,
    input logic snap_rd_en,
    input logic capturing,
    input logic loading,
    input logic cap_wr_en,
    input logic ld_wr_q,
    input logic [16:0] progress
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // register bus: one answer, one cycle after the request, data only with it
  rb_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rb_req |=> rb_ack);
  rb_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rb_ack |-> $past(rb_req));
  rb_data_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !rb_ack |-> rb_rdata == 32'd0);

  // one answer per capture, only for a capture in progress
  answer_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !(cap_done && cap_abort));
  answer_from_capture :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) (cap_done || cap_abort) |-> $past(
      capturing
  ));
  superseded_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) (cap_start || ld_req) && capturing |=>
                   cap_abort);
  valid_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) (cap_start || ld_req) |=> !snap_valid);
  valid_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) cap_done |-> snap_valid);

  // snapshot buffer port
  read_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) snap_rd_en |-> !capturing && !loading);
  writes_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !(cap_wr_en && ld_wr_q));
  load_write_in_load :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) ld_wr_q |-> $past(loading));
  progress_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) progress <= 17'd65536);

endmodule

bind kg_rs_top kg_rs_checker u_rs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rb_req(rb_req),
    .rb_ack(rb_ack),
    .rb_rdata(rb_rdata),
    .cap_start(cap_start),
    .cap_done(cap_done),
    .cap_abort(cap_abort),
    .ld_req(ld_req),
    .snap_valid(snap_valid),
    .snap_rd_en(snap_rd_en),
    .capturing(capturing),
    .loading(loading),
    .cap_wr_en(u_snap.cap_wr_en),
    .ld_wr_q(u_snap.ld_wr_q),
    .progress(progress)
);
