module kg_acq_div (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [63:0] dividend,
    input  wire [15:0] divisor,
    output reg         done,
    output reg  [63:0] quotient,
    output reg  [15:0] remainder
);

  // restoring division, one quotient bit per cycle
  localparam [6:0] LAST_STEP = 7'd63;

  reg  [ 6:0] count;
  reg         running;
  reg  [63:0] shift_q;
  reg  [15:0] divisor_q;
  wire [16:0] trial;
  wire [16:0] partial;

  assign partial = {remainder, shift_q[63]};
  assign trial   = partial - {1'b0, divisor_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= 7'd0;
      running <= 1'b0;
      done <= 1'b0;
      quotient <= 64'd0;
      remainder <= 16'd0;
      shift_q <= 64'd0;
      divisor_q <= 16'd0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running <= 1'b1;
        count <= 7'd0;
        quotient <= 64'd0;
        remainder <= 16'd0;
        shift_q <= dividend;
        divisor_q <= divisor;
      end else if (running) begin
        shift_q <= {shift_q[62:0], 1'b0};
        if (!trial[16]) begin
          remainder <= trial[15:0];
          quotient  <= {quotient[62:0], 1'b1};
        end else begin
          remainder <= partial[15:0];
          quotient  <= {quotient[62:0], 1'b0};
        end
        count <= count + 1'b1;
        if (count == LAST_STEP) begin
          running <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

endmodule
