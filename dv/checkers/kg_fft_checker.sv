module kg_fft_checker #(
    parameter int LOG2_MAX = 14
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid_q,
    input logic                  in_first_q,
    input logic                  open,
    input logic                  fill,
    input logic                  start,
    input logic                  occupied,
    input logic                  drain,
    input logic                  ce,
    input logic                  combine_ce,
    input logic                  out_valid,
    input logic                  out_first,
    input logic                  out_last,
    input logic [      4*44-1:0] out_data,
    input logic [4*LOG2_MAX-1:0] out_index,
    input logic [           5:0] out_exp,
    input logic                  busy
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  localparam int RING_N = 8;

  // transforms between their first input beat and their last output beat
  int in_flight;
  logic out_open;
  logic [5:0] out_exp_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= 0;
      out_open <= 1'b0;
      out_exp_first <= '0;
    end else begin
      in_flight <= in_flight + int'(start) - int'(out_valid && out_last);
      if (out_valid && out_first) out_exp_first <= out_exp;
      if (out_valid && out_last) out_open <= 1'b0;
      else if (out_valid && out_first) out_open <= 1'b1;
    end
  end

  // input protocol
  a_beat_without_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !(in_valid_q && !in_first_q && !open))
  else $error("fft: input beat without in_first while no transform is open");

  a_first_inside_transform :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !(in_valid_q && in_first_q && open && !fill))
  else $error("fft: in_first on a beat of an open transform");

  a_beat_during_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !(in_valid_q && fill))
  else $error("fft: input beat during the zero fill of a flush");

  // descriptor ring
  a_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) in_flight < RING_N)
  else $error("fft: %0d transforms in flight", in_flight);

  // every copy of the tick enable equals the tick of this cycle
  a_tick_engine :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) ce == (occupied || drain))
  else $error("fft: engine tick enable differs from occupied or drain");

  a_tick_combine :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) combine_ce == (occupied || drain))
  else $error("fft: combine tick enable differs from occupied or drain");

  for (genvar stage = 0; stage < LOG2_MAX - 2; stage++) begin : g_stage_tick
    a_tick_sdf :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
        kg_fft_engine.g_stage[stage].sdf_ce == (occupied || drain))
    else $error("fft: tick enable of lane stage %0d differs", stage);

    if ((stage % 2 == 1) && ((4 << (LOG2_MAX - 3 - stage)) >= 16)) begin : g_twiddle_tick
      a_tick_twiddle :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
          kg_fft_engine.g_stage[stage].g_twiddle.twiddle_ce == (occupied || drain))
      else $error("fft: tick enable of twiddle %0d differs", stage);
    end
  end

  // output beats
  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) out_valid |-> !$isunknown(
      {out_data, out_index, out_exp, out_first, out_last}
  ))
  else $error("fft: unknown bits on an output beat");

  a_flags_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) (out_first || out_last) |-> out_valid)
  else $error("fft: out_first or out_last without out_valid");

  a_first_opens :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) (out_valid && out_first) |-> !out_open)
  else $error("fft: out_first before the previous transform's out_last");

  a_beat_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) (out_valid && !out_first) |-> out_open)
  else $error("fft: output beat outside a transform");

  a_exp_steady :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (out_valid && !out_first) |-> out_exp == out_exp_first)
  else $error("fft: out_exp changed within a transform");

  a_busy_with_output :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) out_valid |-> busy)
  else $error("fft: output beat while not busy");

  a_busy_with_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) open |-> busy)
  else $error("fft: open transform while not busy");

endmodule

bind kg_fft_engine kg_fft_checker #(
    .LOG2_MAX(LOG2_MAX)
) u_fft_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid_q(in_valid_q),
    .in_first_q(in_first_q),
    .open(open),
    .fill(fill),
    .start(start),
    .occupied(occupied),
    .drain(drain),
    .ce(ce),
    .combine_ce(combine_ce),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last(out_last),
    .out_data(out_data),
    .out_index(out_index),
    .out_exp(out_exp),
    .busy(busy)
);
