module kg_corr_add32 (
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire [32:0] sum
);

  // carry-select in two halves: the code nco steps a lane every cycle through these sums
  wire [16:0] low = {1'b0, a[15:0]} + {1'b0, b[15:0]};
  wire [16:0] high0 = {1'b0, a[31:16]} + {1'b0, b[31:16]};
  wire [16:0] high1 = {1'b0, a[31:16]} + {1'b0, b[31:16]} + 17'd1;

  assign sum = {low[16] ? high1 : high0, low[15:0]};

endmodule
