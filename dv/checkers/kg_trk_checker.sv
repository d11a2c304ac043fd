module kg_trk_checker (
    input wire clk,
    input wire rst_n,
    input wire [3:0] ph,
    input wire dump_valid,
    input wire dump_ready,
    input wire reacq_valid,
    input wire reacq_ready,
    input wire [255:0] reacq_job,
    input wire upd_valid,
    input wire rb_req,
    input wire rb_ack,
    input wire vec_issue,
    input wire rot_valid,
    input wire cordic_out_valid,
    input wire [15:0] disc_at,
    input wire [15:0] loop_at
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // dumps are taken only in the last cycle of a frame
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) dump_ready |-> (ph == 4'd15));

  // a reacquisition job is held unchanged until it is taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      reacq_valid && !reacq_ready |=> reacq_valid && $stable(
      reacq_job
  ));

  // the shared cordic never gets two operations in one cycle
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !(vec_issue && rot_valid));

  // every update leaves at a frame boundary, one cycle after the write-back
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) upd_valid |-> (ph == 4'd0));

  // a register request is answered two cycles later
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rb_req |-> ##2 rb_ack);

  // an operation issued in a frame returns 21 cycles later
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (vec_issue || rot_valid) |-> ##21 cordic_out_valid);

  // the phase flags of the discriminator and loop stages decode the frame counter
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) disc_at == (16'd1 << ph));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) loop_at == (16'd1 << ph));

endmodule

bind kg_trk_top kg_trk_checker u_trk_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ph(ph),
    .dump_valid(dump_valid),
    .dump_ready(dump_ready),
    .reacq_valid(reacq_valid),
    .reacq_ready(reacq_ready),
    .reacq_job(reacq_job),
    .upd_valid(upd_valid),
    .rb_req(rb_req),
    .rb_ack(rb_ack),
    .vec_issue(vec_issue),
    .rot_valid(rot_valid),
    .cordic_out_valid(cordic_out_valid),
    .disc_at(u_disc.at),
    .loop_at(u_loop.at)
);
