module kg_rs_prefilter (
    clk,
    rst_n,
    clear,
    rate,
    in_valid,
    in_i,
    in_q,
    in_flags,
    out_valid,
    out_i,
    out_q,
    out_flags
);

  `include "kg_defs.vh"

  localparam integer IN_W = 10;
  localparam integer OUT_W = 13;
  localparam integer DEPTH = 10;
  localparam integer CNT_W = 4;

  // window length and decimation of each rate
  localparam [CNT_W-1:0] FIRST_4K = 4'd9;
  localparam [CNT_W-1:0] STRIDE_4K = 4'd4;
  localparam [CNT_W-1:0] FIRST_16K = 4'd1;
  localparam [CNT_W-1:0] STRIDE_16K = 4'd1;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire rate;
  input wire in_valid;
  input signed [IN_W-1:0] in_i;
  input signed [IN_W-1:0] in_q;
  input wire [KG_FLAG_W-1:0] in_flags;
  output reg out_valid;
  output reg signed [OUT_W-1:0] out_i;
  output reg signed [OUT_W-1:0] out_q;
  output reg [KG_FLAG_W-1:0] out_flags;

  reg signed [IN_W-1:0] line_i_q[0:DEPTH-1];
  reg signed [IN_W-1:0] line_q_q[0:DEPTH-1];
  reg [KG_FLAG_W-1:0] line_flags_q[0:DEPTH-1];
  reg signed [OUT_W-1:0] sum_i_q;
  reg signed [OUT_W-1:0] sum_q_q;
  reg [CNT_W-1:0] count_q;

  // sample leaving the window
  wire signed [IN_W-1:0] old_i = rate ? line_i_q[1] : line_i_q[DEPTH-1];
  wire signed [IN_W-1:0] old_q = rate ? line_q_q[1] : line_q_q[DEPTH-1];

  wire signed [OUT_W-1:0] next_i = sum_i_q + {{(OUT_W - IN_W) {in_i[IN_W-1]}}, in_i} -
      {{(OUT_W - IN_W) {old_i[IN_W-1]}}, old_i};
  wire signed [OUT_W-1:0] next_q = sum_q_q + {{(OUT_W - IN_W) {in_q[IN_W-1]}}, in_q} -
      {{(OUT_W - IN_W) {old_q[IN_W-1]}}, old_q};

  reg [KG_FLAG_W-1:0] window_flags;
  integer tap;

  always @(*) begin
    window_flags = in_flags | line_flags_q[0];
    if (!rate) begin
      for (tap = 1; tap < DEPTH - 1; tap = tap + 1) begin
        window_flags = window_flags | line_flags_q[tap];
      end
    end
  end

  wire emit = in_valid && (count_q == {CNT_W{1'b0}});

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_i_q   <= {OUT_W{1'b0}};
      sum_q_q   <= {OUT_W{1'b0}};
      count_q   <= FIRST_4K;
      out_valid <= 1'b0;
      for (stage = 0; stage < DEPTH; stage = stage + 1) begin
        line_i_q[stage] <= {IN_W{1'b0}};
        line_q_q[stage] <= {IN_W{1'b0}};
        line_flags_q[stage] <= {KG_FLAG_W{1'b0}};
      end
    end else if (clear) begin
      sum_i_q   <= {OUT_W{1'b0}};
      sum_q_q   <= {OUT_W{1'b0}};
      count_q   <= rate ? FIRST_16K : FIRST_4K;
      out_valid <= 1'b0;
      for (stage = 0; stage < DEPTH; stage = stage + 1) begin
        line_i_q[stage] <= {IN_W{1'b0}};
        line_q_q[stage] <= {IN_W{1'b0}};
        line_flags_q[stage] <= {KG_FLAG_W{1'b0}};
      end
    end else begin
      out_valid <= emit;
      if (in_valid) begin
        sum_i_q <= next_i;
        sum_q_q <= next_q;
        line_i_q[0] <= in_i;
        line_q_q[0] <= in_q;
        line_flags_q[0] <= in_flags;
        for (stage = 1; stage < DEPTH; stage = stage + 1) begin
          line_i_q[stage] <= line_i_q[stage-1];
          line_q_q[stage] <= line_q_q[stage-1];
          line_flags_q[stage] <= line_flags_q[stage-1];
        end
        if (count_q == {CNT_W{1'b0}}) begin
          count_q <= rate ? STRIDE_16K : STRIDE_4K;
        end else begin
          count_q <= count_q - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (emit) begin
      out_i <= next_i;
      out_q <= next_q;
      out_flags <= window_flags;
    end
  end

endmodule
