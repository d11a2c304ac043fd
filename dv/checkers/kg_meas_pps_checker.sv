module kg_meas_pps_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         band_rst,
    input logic [  6:0] stages,
    input logic         eval_start,
    input logic         take_hand,
    input logic         in_flight,
    input logic         flight_rec_valid,
    input logic         report_valid,
    input logic         hand_valid,
    input logic         hand_ready,
    input logic [ 47:0] hand_index,
    input logic [ 25:0] hand_width,
    input logic         eval_rec_valid,
    input logic         reserved,
    input logic [  2:0] count,
    input logic [  2:0] used,
    input logic         mark_push,
    input logic         time_valid,
    input logic         time_ready,
    input logic [511:0] time_rec
);

  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // one evaluation at a time, seven cycles long
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      eval_start |-> (stages == 7'd0));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) $onehot0(stages));

  // every frozen pulse gets exactly one record: its entry is reserved while it is in flight,
  // a handover never meets a pulse still in flight, and a record is made only for one
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) in_flight == reserved);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      take_hand |-> !in_flight || flight_rec_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      flight_rec_valid |-> in_flight);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) take_hand |=> in_flight);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) report_valid |-> in_flight);

  // handover: held until taken or withdrawn by a timeline break, stable meanwhile
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      hand_valid && !hand_ready && !band_rst |=> hand_valid && $stable(
      hand_index
  ) && $stable(
      hand_width
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) hand_valid |-> in_flight);

  // queue: never past its four entries, head stable until taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) used <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) count <= 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      time_valid == (count != 3'd0));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      time_valid && !time_ready |=> time_valid && $stable(
      time_rec
  ));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      time_valid |-> time_rec[3:0] == 4'd4);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (eval_rec_valid || take_hand) |-> used < 3'd4);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mark_push |-> used + {2'd0, eval_rec_valid || take_hand} < 3'd4);

endmodule

bind kg_meas_top kg_meas_pps_checker u_meas_pps_checker (
    .clk(clk),
    .rst_n(rst_n),
    .band_rst(band_rst[0]),
    .stages(u_pps_sched.stage_q),
    .eval_start(u_pps_sched.eval_start),
    .take_hand(u_pps_sched.take_hand),
    .in_flight(u_pps_sched.in_flight),
    .flight_rec_valid(u_pps_sched.flight_rec_valid),
    .report_valid(pps_report_valid),
    .hand_valid(pps_hand_valid),
    .hand_ready(pps_hand_ready),
    .hand_index(pps_hand_index),
    .hand_width(pps_hand_width),
    .eval_rec_valid(u_pps_sched.eval_rec_valid),
    .reserved(u_pps_queue.reserved_q),
    .count(u_pps_queue.count_q),
    .used(u_pps_queue.used),
    .mark_push(u_pps_queue.mark_push),
    .time_valid(time_valid),
    .time_ready(time_ready),
    .time_rec(time_rec)
);
