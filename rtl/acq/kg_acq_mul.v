module kg_acq_mul (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               start,
    input  wire signed [31:0] a,
    input  wire        [63:0] b,
    input  wire        [31:0] c,
    output reg                done,
    output wire signed [95:0] product
);

  // a times b plus c, one bit of b every two cycles: the low 16 bits of the partial sum in the
  // first cycle, the high 18 bits with the carry and the shift in the second. c starts in the
  // upper part, so it lands at weight one after the 64 shifts
  localparam [6:0] LAST_STEP = 7'd63;
  localparam integer LOW_W = 16;

  reg         [     6:0] count;
  reg                    running;
  reg                    high_phase;
  reg signed  [    33:0] acc_hi;
  reg         [    63:0] acc_lo;
  reg         [    63:0] b_q;
  reg signed  [    31:0] a_q;
  reg         [ LOW_W:0] low_q;
  wire        [    33:0] addend;
  wire        [33:LOW_W] high_sum;
  wire signed [    33:0] sum;

  assign addend = b_q[0] ? {{2{a_q[31]}}, a_q} : 34'd0;
  assign high_sum = acc_hi[33:LOW_W] + addend[33:LOW_W] + {{(33 - LOW_W) {1'b0}}, low_q[LOW_W]};
  assign sum = {high_sum, low_q[LOW_W-1:0]};
  assign product = {acc_hi[31:0], acc_lo};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= 7'd0;
      running <= 1'b0;
      high_phase <= 1'b0;
      done <= 1'b0;
      acc_hi <= 34'sd0;
      acc_lo <= 64'd0;
      b_q <= 64'd0;
      a_q <= 32'sd0;
      low_q <= {(LOW_W + 1) {1'b0}};
    end else begin
      done <= 1'b0;
      if (start) begin
        running <= 1'b1;
        high_phase <= 1'b0;
        count <= 7'd0;
        acc_hi <= {2'b00, c};
        acc_lo <= 64'd0;
        b_q <= b;
        a_q <= a;
      end else if (running && !high_phase) begin
        low_q <= {1'b0, acc_hi[LOW_W-1:0]} + {1'b0, addend[LOW_W-1:0]};
        high_phase <= 1'b1;
      end else if (running) begin
        high_phase <= 1'b0;
        acc_hi <= sum >>> 1;
        acc_lo <= {sum[0], acc_lo[63:1]};
        b_q <= {1'b0, b_q[63:1]};
        count <= count + 1'b1;
        if (count == LAST_STEP) begin
          running <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

endmodule
