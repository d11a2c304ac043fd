module kg_corr_lane_carry (
    input  wire [31:0] frac,
    input  wire [31:0] step,
    input  wire [31:0] rate,
    output wire [ 1:0] top
);

  // carry-save of the three words, then the carry of one add
  wire [31:0] save_sum = frac ^ step ^ rate;
  wire [32:0] save_carry = {(frac & step) | (frac & rate) | (step & rate), 1'b0};
  wire low_carry = (save_carry[31:0] > ~save_sum);

  // bits 33 and 32 of the three-word sum
  assign top = {1'b0, low_carry} + {1'b0, save_carry[32]};

endmodule
