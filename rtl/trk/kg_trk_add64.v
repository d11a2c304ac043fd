module kg_trk_add64 (
    input  wire        clk,
    input  wire [63:0] a,
    input  wire [63:0] b,
    output wire [63:0] sum,
    output wire [63:0] sum_next
);

  // three parts of about 21 bits added at once; the next cycle passes the carries on, each
  // an increment, and a part that carries out after its increment cannot carry out before
  reg [22:0] low_q;
  reg [21:0] mid_q;
  reg [20:0] high_q;
  reg [63:0] sum_q;

  wire [21:0] mid_next = {1'b0, mid_q[20:0]} + {21'd0, low_q[22]};
  wire high_carry = mid_q[21] | mid_next[21];

  assign sum_next = {high_q + {20'd0, high_carry}, mid_next[20:0], low_q[21:0]};

  always @(posedge clk) begin
    low_q  <= {1'b0, a[21:0]} + {1'b0, b[21:0]};
    mid_q  <= {1'b0, a[42:22]} + {1'b0, b[42:22]};
    high_q <= a[63:43] + b[63:43];
    sum_q  <= sum_next;
  end

  assign sum = sum_q;

endmodule
