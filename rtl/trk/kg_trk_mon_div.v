module kg_trk_mon_div (
    clk,
    rst_n,
    start,
    numerator,
    frac_14,
    divisor,
    busy,
    done,
    quotient
);

  `include "kg_defs.vh"
  `include "kg_trk_defs.vh"

  localparam integer NUM_W = TRK_MON_C_W + 2;
  localparam integer MAG_W = TRK_MON_C_W + 1;
  localparam integer DEN_W = TRK_MON_C_W - 1;
  localparam integer Q_W = TRK_MON_M_W - 1;
  localparam integer REM_W = MAG_W + 14;
  localparam integer SHIFT_W = DEN_W + Q_W - 1;
  localparam integer STEP_W = 4;
  localparam [STEP_W-1:0] FIRST_STEP = 4'd15;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [NUM_W-1:0] numerator;
  input wire frac_14;
  input wire [DEN_W-1:0] divisor;
  output wire busy;
  output reg done;
  output wire [TRK_MON_M_W-1:0] quotient;

  reg [STEP_W-1:0] step;
  reg negative;
  reg overflow;
  reg [REM_W-1:0] remainder;
  reg [DEN_W-1:0] divisor_q;
  reg [SHIFT_W-1:0] divisor_shift;
  reg [Q_W-2:0] bits;
  reg [Q_W-1:0] result_q;

  // operand magnitude, at most 2^24 for every metric, so bit 25 of the negation stays zero
  wire [NUM_W-1:0] magnitude_full = numerator[NUM_W-1] ? -numerator : numerator;
  wire [MAG_W-1:0] magnitude = magnitude_full[MAG_W-1:0];
  wire unused_magnitude = magnitude_full[NUM_W-1];
  wire [REM_W-1:0] scaled = frac_14 ? {magnitude, 14'd0} : {1'b0, magnitude, 13'd0};

  // one quotient bit per step, from bit 14 down
  wire [REM_W:0] trial = {1'b0, remainder} - {{(REM_W + 1 - SHIFT_W) {1'b0}}, divisor_shift};
  wire fits = !trial[REM_W];
  wire [Q_W-1:0] final_bits = {bits[Q_W-2:0], fits};
  wire [Q_W-1:0] result = overflow ? {Q_W{1'b1}} : final_bits;

  assign busy = (step != 4'd0);
  assign quotient = negative ? -{1'b0, result_q} : {1'b0, result_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= 4'd0;
      done <= 1'b0;
    end else begin
      done <= (step == 4'd1);
      if (start) begin
        step <= FIRST_STEP;
      end else if (step != 4'd0) begin
        step <= step - 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      negative      <= numerator[NUM_W-1];
      remainder     <= scaled;
      divisor_q     <= divisor;
      divisor_shift <= {divisor, {(Q_W - 1) {1'b0}}};
      bits          <= {(Q_W - 1) {1'b0}};
    end else if (step != 4'd0) begin
      // a quotient of 2^15 or more saturates; the compare reads the operand before the first step
      if (step == FIRST_STEP) begin
        overflow <= (remainder >= {1'b0, divisor_q, {Q_W{1'b0}}});
      end
      if (fits) begin
        remainder <= trial[REM_W-1:0];
      end
      bits          <= final_bits[Q_W-2:0];
      divisor_shift <= divisor_shift >> 1;
    end
    if (step == 4'd1) begin
      result_q <= result;
    end
  end


endmodule
