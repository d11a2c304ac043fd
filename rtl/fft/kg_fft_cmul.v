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
  localparam integer HALF_W = PART_W + 1;
  localparam integer FRAC = 17;
  localparam integer OUT_W = DW + TW + 2 - FRAC;
  localparam [HALF_W-1:0] HALF = 1 << (FRAC - 1);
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

  // high and low halves of both sums, a negation is an inversion here and its one is added
  // at the low half
  wire signed [HALF_W-1:0] re_c_high_wide = $signed({re_c_high[PART_W-1], re_c_high});
  wire signed [HALF_W-1:0] re_c_low_wide = $signed({re_c_low[PART_W-1], re_c_low});
  wire signed [HALF_W-1:0] im_s_high_wide = $signed({im_s_high[PART_W-1], im_s_high});
  wire signed [HALF_W-1:0] im_s_low_wide = $signed({im_s_low[PART_W-1], im_s_low});
  wire signed [HALF_W-1:0] im_c_high_wide = $signed({im_c_high[PART_W-1], im_c_high});
  wire signed [HALF_W-1:0] im_c_low_wide = $signed({im_c_low[PART_W-1], im_c_low});
  wire signed [HALF_W-1:0] re_s_high_wide = $signed({re_s_high[PART_W-1], re_s_high});
  wire signed [HALF_W-1:0] re_s_low_wide = $signed({re_s_low[PART_W-1], re_s_low});
  wire flip_re_a = part_neg_c;
  wire flip_re_b = part_neg_s;
  wire flip_im_a = part_neg_c;
  wire flip_im_b = !part_neg_s;
  wire [HALF_W-1:0] fill_re_a = {HALF_W{flip_re_a}};
  wire [HALF_W-1:0] fill_re_b = {HALF_W{flip_re_b}};
  wire [HALF_W-1:0] fill_im_a = {HALF_W{flip_im_a}};
  wire [HALF_W-1:0] fill_im_b = {HALF_W{flip_im_b}};
  wire [1:0] ones_re = {1'b0, flip_re_a} + {1'b0, flip_re_b};
  wire [1:0] ones_im = {1'b0, flip_im_a} + {1'b0, flip_im_b};
  wire [HALF_W-1:0] low_const_re = HALF | ({{(HALF_W - 2) {1'b0}}, ones_re} << SPLIT) |
      {{(HALF_W - 2) {1'b0}}, ones_re};
  wire [HALF_W-1:0] low_const_im = HALF | ({{(HALF_W - 2) {1'b0}}, ones_im} << SPLIT) |
      {{(HALF_W - 2) {1'b0}}, ones_im};

  reg signed [HALF_W-1:0] high_re;
  reg signed [HALF_W-1:0] low_re;
  reg signed [HALF_W-1:0] high_im;
  reg signed [HALF_W-1:0] low_im;

  always @(posedge clk) begin
    if (ce) begin
      high_re <= (re_c_high_wide ^ fill_re_a) + (im_s_high_wide ^ fill_re_b);
      low_re  <= (re_c_low_wide ^ fill_re_a) + (im_s_low_wide ^ fill_re_b) + low_const_re;
      high_im <= (im_c_high_wide ^ fill_im_a) + (re_s_high_wide ^ fill_im_b);
      low_im  <= (im_c_low_wide ^ fill_im_a) + (re_s_low_wide ^ fill_im_b) + low_const_im;
    end
  end

  // join the halves and drop the fraction: the sum is 2^SPLIT high + low, so its bits from
  // FRAC up are those of high + (low >>> SPLIT) from FRAC - SPLIT up
  wire signed [HALF_W-1:0] join_re = high_re + (low_re >>> SPLIT);
  wire signed [HALF_W-1:0] join_im = high_im + (low_im >>> SPLIT);
  wire [2*(FRAC-SPLIT)-1:0] unused_join = {join_im[FRAC-SPLIT-1:0], join_re[FRAC-SPLIT-1:0]};
  reg [OUT_W-1:0] out_re;
  reg [OUT_W-1:0] out_im;

  always @(posedge clk) begin
    if (ce) begin
      out_re <= join_re[FRAC-SPLIT+:OUT_W];
      out_im <= join_im[FRAC-SPLIT+:OUT_W];
    end
  end

  // saturate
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
