module kg_ic_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        band_rst,
    input logic        in_valid,
    input logic [47:0] in_count,
    input logic [ 3:0] in_flags,
    input logic        out_valid,
    input logic [47:0] out_count,
    input logic [ 3:0] out_flags,
    input logic [ 1:0] evt
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // the stream keeps its spacing, and every sample leaves four cycles after it came
  in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) in_valid |=> !in_valid [* 7]);

  out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) out_valid |=> !out_valid [* 7]);

  out_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || band_rst)
      (in_valid && !band_rst) |-> ##4 (out_valid || $past(
      band_rst, 1
  ) || $past(
      band_rst, 2
  ) || $past(
      band_rst, 3
  )));

  out_from_input :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) out_valid |-> ($past(
      in_valid, 4
  ) && out_count == $past(
      in_count, 4
  ) && out_flags == $past(
      in_flags, 4
  )));

  // the notches are not built, so their events never fire
  no_events :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) evt == 2'b00);

endmodule

bind kg_ic_band kg_ic_checker u_ic_checker (
    .clk(clk),
    .rst_n(rst_n),
    .band_rst(band_rst),
    .in_valid(in_valid),
    .in_count(in_count),
    .in_flags(in_flags),
    .out_valid(out_valid),
    .out_count(out_count),
    .out_flags(out_flags),
    .evt(evt)
);
