module kg_trk_add64 (
    input  wire        clk,
    input  wire [63:0] a,
    input  wire [63:0] b,
    output wire [63:0] sum
);

  // two 32-bit halves added at once, the low carry goes in one register later
  reg [32:0] low_q;
  reg [31:0] high_q;
  reg [63:0] sum_q;

  always @(posedge clk) begin
    low_q  <= {1'b0, a[31:0]} + {1'b0, b[31:0]};
    high_q <= a[63:32] + b[63:32];
    sum_q  <= {high_q + {31'd0, low_q[32]}, low_q[31:0]};
  end

  assign sum = sum_q;

endmodule
