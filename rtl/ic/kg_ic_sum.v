module kg_ic_sum (
    clk,
    rst_n,
    clear,
    in_valid,
    in_terms,
    in_carry,
    out_valid,
    out_sum
);

  parameter integer N = 4;
  parameter integer W = 32;
  parameter integer LOW_W = 16;

  localparam integer HIGH_W = W - LOW_W;
  localparam integer GROW_W = $clog2(N + 1) + 1;
  localparam integer LOW_SUM_W = LOW_W + GROW_W;
  localparam integer CARRY_W = 4;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire [N*W-1:0] in_terms;
  input wire [CARRY_W-1:0] in_carry;
  output reg out_valid;
  output reg [W-1:0] out_sum;

  // low halves with their carries, high halves held beside them
  reg [LOW_SUM_W-1:0] low_now;
  integer k;

  always @(*) begin
    low_now = {{(LOW_SUM_W - CARRY_W) {1'b0}}, in_carry};
    for (k = 0; k < N; k = k + 1) begin
      low_now = low_now + {{GROW_W{1'b0}}, in_terms[k*W+:LOW_W]};
    end
  end

  reg low_valid;
  reg [LOW_SUM_W-1:0] low_sum;
  reg [N*HIGH_W-1:0] high_terms;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_valid  <= 1'b0;
      low_sum    <= {LOW_SUM_W{1'b0}};
      high_terms <= {(N * HIGH_W) {1'b0}};
    end else if (clear) begin
      low_valid  <= 1'b0;
      low_sum    <= {LOW_SUM_W{1'b0}};
      high_terms <= {(N * HIGH_W) {1'b0}};
    end else begin
      low_valid <= in_valid;
      if (in_valid) begin
        low_sum <= low_now;
        for (k = 0; k < N; k = k + 1) begin
          high_terms[k*HIGH_W+:HIGH_W] <= in_terms[k*W+LOW_W+:HIGH_W];
        end
      end
    end
  end

  // high half
  reg [HIGH_W-1:0] high_now;

  always @(*) begin
    high_now = {{(HIGH_W - GROW_W) {1'b0}}, low_sum[LOW_SUM_W-1:LOW_W]};
    for (k = 0; k < N; k = k + 1) begin
      high_now = high_now + high_terms[k*HIGH_W+:HIGH_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_sum   <= {W{1'b0}};
    end else if (clear) begin
      out_valid <= 1'b0;
      out_sum   <= {W{1'b0}};
    end else begin
      out_valid <= low_valid;
      if (low_valid) out_sum <= {high_now, low_sum[LOW_W-1:0]};
    end
  end

endmodule
