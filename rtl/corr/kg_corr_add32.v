module kg_corr_add32 (
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire [32:0] sum
);

  // carry-select in four quarters: a lane steps its ncos every cycle through these sums, and
  // synthesis builds each add as a ripple chain, so no chain is longer than eight bits
  wire [8:0] q0 = {1'b0, a[7:0]} + {1'b0, b[7:0]};
  wire [8:0] q1_0 = {1'b0, a[15:8]} + {1'b0, b[15:8]};
  wire [8:0] q1_1 = {1'b0, a[15:8]} + {1'b0, b[15:8]} + 9'd1;
  wire [8:0] q2_0 = {1'b0, a[23:16]} + {1'b0, b[23:16]};
  wire [8:0] q2_1 = {1'b0, a[23:16]} + {1'b0, b[23:16]} + 9'd1;
  wire [8:0] q3_0 = {1'b0, a[31:24]} + {1'b0, b[31:24]};
  wire [8:0] q3_1 = {1'b0, a[31:24]} + {1'b0, b[31:24]} + 9'd1;

  wire [8:0] q1 = q0[8] ? q1_1 : q1_0;
  wire [8:0] q2 = q1[8] ? q2_1 : q2_0;
  wire [8:0] q3 = q2[8] ? q3_1 : q3_0;

  assign sum = {q3, q2[7:0], q1[7:0], q0[7:0]};

endmodule
