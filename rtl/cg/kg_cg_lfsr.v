module kg_cg_lfsr #(
    parameter integer W = 16
) (
    input  wire [W-1:0] state,
    input  wire [W-1:0] taps,
    input  wire [W-1:0] out_mask,
    output wire [W-1:0] next_state,
    output wire         out_bit
);

  // fibonacci form: stage k+1 is bit k, the feedback enters stage 1 and the output is a parity
  wire feedback = ^(state & taps);

  assign next_state = {state[W-2:0], feedback};
  assign out_bit = ^(state & out_mask);

endmodule
