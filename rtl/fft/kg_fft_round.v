module kg_fft_round (
    raw,
    scale,
    result
);

  `include "kg_defs.vh"

  localparam integer RAW_W = KG_FFT_DW + 1;
  localparam [KG_FFT_DW-1:0] MAX = {1'b0, {(KG_FFT_DW - 1) {1'b1}}};
  localparam [KG_FFT_DW-1:0] MIN = {1'b1, {(KG_FFT_DW - 1) {1'b0}}};

  input wire [RAW_W-1:0] raw;
  input wire scale;
  output wire [KG_FFT_DW-1:0] result;

  // halve with ties to even, the increment cannot overflow RAW_W bits
  wire round_up = raw[1] && raw[0];
  wire [RAW_W-1:0] round_half = {raw[RAW_W-1], raw[RAW_W-1:1]} + {{(RAW_W - 1) {1'b0}}, round_up};
  wire [RAW_W-1:0] round_value = scale ? round_half : raw;

  // saturate to the data width
  wire round_over = round_value[RAW_W-1] != round_value[RAW_W-2];
  assign result = round_over ? (round_value[RAW_W-1] ? MIN : MAX) : round_value[KG_FFT_DW-1:0];

endmodule
