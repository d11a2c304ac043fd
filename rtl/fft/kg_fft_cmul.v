module kg_fft_cmul (
    clk,
    ce,
    x_data,
    mul_c,
    mul_s,
    neg_c,
    neg_s,
    y_data
);

  `include "kg_defs.vh"

  localparam integer DW = KG_FFT_DW;
  localparam integer CW = 2 * DW;
  localparam integer TW = 18;
  localparam integer SPLIT = 9;
  localparam integer PART_W = DW + SPLIT + 1;
  localparam integer PROD_W = DW + TW + 1;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer FRAC = 17;
  localparam integer OUT_W = SUM_W - FRAC;
  localparam [SUM_W-1:0] HALF = 1 << (FRAC - 1);
  localparam [DW-1:0] MAX = {1'b0, {(DW - 1) {1'b1}}};
  localparam [DW-1:0] MIN = {1'b1, {(DW - 1) {1'b0}}};

  input wire clk;
  input wire ce;
  input wire [CW-1:0] x_data;
  input wire [TW-1:0] mul_c;
  input wire [TW-1:0] mul_s;
  input wire neg_c;
  input wire neg_s;
  output reg [CW-1:0] y_data;

  wire signed [DW-1:0] x_re = $signed(x_data[DW-1:0]);
  wire signed [DW-1:0] x_im = $signed(x_data[CW-1:DW]);
  wire signed [SPLIT:0] c_high = $signed({1'b0, mul_c[TW-1:SPLIT]});
  wire signed [SPLIT:0] c_low = $signed({1'b0, mul_c[SPLIT-1:0]});
  wire signed [SPLIT:0] s_high = $signed({1'b0, mul_s[TW-1:SPLIT]});
  wire signed [SPLIT:0] s_low = $signed({1'b0, mul_s[SPLIT-1:0]});

  // partial products
  reg signed [PART_W-1:0] re_c_high;
  reg signed [PART_W-1:0] re_c_low;
  reg signed [PART_W-1:0] im_s_high;
  reg signed [PART_W-1:0] im_s_low;
  reg signed [PART_W-1:0] im_c_high;
  reg signed [PART_W-1:0] im_c_low;
  reg signed [PART_W-1:0] re_s_high;
  reg signed [PART_W-1:0] re_s_low;
  reg part_neg_c;
  reg part_neg_s;

  always @(posedge clk) begin
    if (ce) begin
      re_c_high  <= x_re * c_high;
      re_c_low   <= x_re * c_low;
      im_s_high  <= x_im * s_high;
      im_s_low   <= x_im * s_low;
      im_c_high  <= x_im * c_high;
      im_c_low   <= x_im * c_low;
      re_s_high  <= x_re * s_high;
      re_s_low   <= x_re * s_low;
      part_neg_c <= neg_c;
      part_neg_s <= neg_s;
    end
  end

  // products
  reg signed [PROD_W-1:0] re_c;
  reg signed [PROD_W-1:0] im_s;
  reg signed [PROD_W-1:0] im_c;
  reg signed [PROD_W-1:0] re_s;
  reg prod_neg_c;
  reg prod_neg_s;

  wire signed [PROD_W-1:0] re_c_high_wide = $signed(
      {{(PROD_W - PART_W) {re_c_high[PART_W-1]}}, re_c_high}
  );
  wire signed [PROD_W-1:0] im_s_high_wide = $signed(
      {{(PROD_W - PART_W) {im_s_high[PART_W-1]}}, im_s_high}
  );
  wire signed [PROD_W-1:0] im_c_high_wide = $signed(
      {{(PROD_W - PART_W) {im_c_high[PART_W-1]}}, im_c_high}
  );
  wire signed [PROD_W-1:0] re_s_high_wide = $signed(
      {{(PROD_W - PART_W) {re_s_high[PART_W-1]}}, re_s_high}
  );
  wire signed [PROD_W-1:0] re_c_low_wide = $signed(
      {{(PROD_W - PART_W) {re_c_low[PART_W-1]}}, re_c_low}
  );
  wire signed [PROD_W-1:0] im_s_low_wide = $signed(
      {{(PROD_W - PART_W) {im_s_low[PART_W-1]}}, im_s_low}
  );
  wire signed [PROD_W-1:0] im_c_low_wide = $signed(
      {{(PROD_W - PART_W) {im_c_low[PART_W-1]}}, im_c_low}
  );
  wire signed [PROD_W-1:0] re_s_low_wide = $signed(
      {{(PROD_W - PART_W) {re_s_low[PART_W-1]}}, re_s_low}
  );

  always @(posedge clk) begin
    if (ce) begin
      re_c <= (re_c_high_wide <<< SPLIT) + re_c_low_wide;
      im_s <= (im_s_high_wide <<< SPLIT) + im_s_low_wide;
      im_c <= (im_c_high_wide <<< SPLIT) + im_c_low_wide;
      re_s <= (re_s_high_wide <<< SPLIT) + re_s_low_wide;
      prod_neg_c <= part_neg_c;
      prod_neg_s <= part_neg_s;
    end
  end

  // signed sums with the rounding half, a negation is an inversion plus one
  wire [SUM_W-1:0] re_c_wide = {re_c[PROD_W-1], re_c};
  wire [SUM_W-1:0] im_s_wide = {im_s[PROD_W-1], im_s};
  wire [SUM_W-1:0] im_c_wide = {im_c[PROD_W-1], im_c};
  wire [SUM_W-1:0] re_s_wide = {re_s[PROD_W-1], re_s};
  wire [SUM_W-1:0] flip_c = {SUM_W{prod_neg_c}};
  wire [SUM_W-1:0] flip_s = {SUM_W{prod_neg_s}};
  wire [SUM_W-1:0] carry_re = {
    {(SUM_W - 2) {1'b0}}, prod_neg_c & prod_neg_s, prod_neg_c ^ prod_neg_s
  };
  wire [SUM_W-1:0] carry_im = {
    {(SUM_W - 2) {1'b0}}, prod_neg_c & !prod_neg_s, prod_neg_c ^ !prod_neg_s
  };
  reg [SUM_W-1:0] sum_re;
  reg [SUM_W-1:0] sum_im;

  always @(posedge clk) begin
    if (ce) begin
      sum_re <= (re_c_wide ^ flip_c) + (im_s_wide ^ flip_s) + carry_re + HALF;
      sum_im <= (im_c_wide ^ flip_c) + (re_s_wide ^ ~flip_s) + carry_im + HALF;
    end
  end

  // drop the fraction and saturate
  wire [OUT_W-1:0] out_re = sum_re[SUM_W-1:FRAC];
  wire [OUT_W-1:0] out_im = sum_im[SUM_W-1:FRAC];
  wire [2*FRAC-1:0] unused_fraction = {sum_im[FRAC-1:0], sum_re[FRAC-1:0]};
  wire over_re = out_re[OUT_W-1:DW-1] != {(OUT_W - DW + 1) {out_re[OUT_W-1]}};
  wire over_im = out_im[OUT_W-1:DW-1] != {(OUT_W - DW + 1) {out_im[OUT_W-1]}};
  wire [DW-1:0] sat_re = over_re ? (out_re[OUT_W-1] ? MIN : MAX) : out_re[DW-1:0];
  wire [DW-1:0] sat_im = over_im ? (out_im[OUT_W-1] ? MIN : MAX) : out_im[DW-1:0];

  always @(posedge clk) begin
    if (ce) begin
      y_data <= {sat_im, sat_re};
    end
  end

endmodule
