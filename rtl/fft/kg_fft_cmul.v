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
  localparam integer T_SPLIT = 9;
  localparam integer X_SPLIT = 11;
  localparam integer PIECE_W = 22;
  localparam integer T_LOW_W = 5;
  localparam integer T_HIGH_W = T_SPLIT - T_LOW_W;
  localparam integer LOW_PRODUCT_W = 17;
  localparam integer HIGH_PRODUCT_W = 16;
  localparam integer FRAC = 17;
  localparam integer SUM_W = DW + TW + 2;
  localparam integer OUT_W = SUM_W - FRAC;
  localparam integer LOW_W = FRAC + 4;
  localparam [LOW_W-1:0] HALF = 1 << (FRAC - 1);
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

  // The sums are re c (+/-) im s and im c (+/-) re s plus 2^16. Each product is split into four
  // pieces by the upper and lower parts of both factors. A piece is multiplied in two halves of
  // its twiddle part, which the next cycle joins. A negated piece is inverted and its one added
  // back with the constant, and the pieces are added in a lower part of FRAC bits and an upper
  // part, which the last cycle joins with the carries of the lower part.

  // pieces: product 0 re c, 1 im s, 2 im c, 3 re s; piece 0 both upper parts (weight 2^20),
  // 1 upper data by lower twiddle (2^11), 2 lower data by upper twiddle (2^9), 3 both lower
  // parts (2^0)
  wire [4*DW-1:0] product_x = {x_data[DW-1:0], x_data[CW-1:DW], x_data[CW-1:DW], x_data[DW-1:0]};
  wire [4*TW-1:0] product_t = {mul_s, mul_c, mul_s, mul_c};
  wire [3:0] product_flip = {!neg_s, neg_c, neg_s, neg_c};
  reg [PIECE_W-1:0] piece_q[0:15];
  reg [3:0] flip_q;

  genvar p;
  genvar k;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_product
      for (k = 0; k < 4; k = k + 1) begin : g_piece
        localparam integer X_UPPER = (k < 2) ? 1 : 0;
        localparam integer T_UPPER = (k % 2 == 0) ? 1 : 0;

        // operands, one register per piece
        (* keep *) reg [X_SPLIT-1:0] x_part;
        (* keep *) reg [T_SPLIT-1:0] t_part;
        (* keep *) reg flip;

        always @(posedge clk) begin
          if (ce) begin
            x_part <= (X_UPPER != 0) ? product_x[p*DW+X_SPLIT+:X_SPLIT] : product_x[p*DW+:X_SPLIT];
            t_part <= (T_UPPER != 0) ? product_t[p*TW+T_SPLIT+:T_SPLIT] : product_t[p*TW+:T_SPLIT];
            flip   <= product_flip[p];
          end
        end

        // the upper data part is signed, every other part unsigned
        wire signed [X_SPLIT+1:0] x_value = (X_UPPER != 0) ?
            {x_part[X_SPLIT-1], x_part[X_SPLIT-1], x_part} : {2'b00, x_part};
        wire signed [T_LOW_W:0] t_low = {1'b0, t_part[T_LOW_W-1:0]};
        wire signed [T_HIGH_W:0] t_high = {1'b0, t_part[T_SPLIT-1:T_LOW_W]};
        wire signed [LOW_PRODUCT_W-1:0] low_product = x_value * t_low;
        wire signed [HIGH_PRODUCT_W-1:0] high_product = x_value * t_high;

        // half products
        reg [LOW_PRODUCT_W-1:0] low_product_q;
        reg [HIGH_PRODUCT_W-1:0] high_product_q;
        (* keep *) reg flip_mid;

        always @(posedge clk) begin
          if (ce) begin
            low_product_q <= low_product;
            high_product_q <= high_product;
            flip_mid <= flip;
          end
        end

        // joined, and inverted when negated
        wire [PIECE_W-1:0] piece = {
          {(PIECE_W - LOW_PRODUCT_W) {low_product_q[LOW_PRODUCT_W-1]}}, low_product_q
        } + ({{(PIECE_W - HIGH_PRODUCT_W) {high_product_q[HIGH_PRODUCT_W-1]}}, high_product_q} <<
            T_LOW_W);

        always @(posedge clk) begin
          if (ce) begin
            piece_q[4*p+k] <= piece ^ {PIECE_W{flip_mid}};
          end
        end

        if (k == 0) begin : g_flip
          always @(posedge clk) begin
            if (ce) begin
              flip_q[p] <= flip_mid;
            end
          end
        end
      end
    end
  endgenerate

  // the pieces of one output at their weights
  function [SUM_W-1:0] placed;
    input [PIECE_W-1:0] piece;
    input integer weight;
    begin
      placed = {{(SUM_W - PIECE_W) {piece[PIECE_W-1]}}, piece} << weight;
    end
  endfunction

  // the ones of the negated pieces, each at its piece's weight, and the rounding half
  function [LOW_W-1:0] low_const;
    input flip_a;
    input flip_b;
    reg [1:0] ones;
    begin
      ones = {1'b0, flip_a} + {1'b0, flip_b};
      low_const = HALF + ({{(LOW_W - 2) {1'b0}}, ones} << X_SPLIT) +
          ({{(LOW_W - 2) {1'b0}}, ones} << T_SPLIT) + {{(LOW_W - 2) {1'b0}}, ones};
    end
  endfunction

  reg [LOW_W-1:0] low_sum[0:1];
  reg [OUT_W-1:0] high_sum[0:1];
  reg [1:0] high_ones[0:1];

  genvar o;
  generate
    for (o = 0; o < 2; o = o + 1) begin : g_out
      wire [SUM_W-1:0] a0 = placed(piece_q[8*o], X_SPLIT + T_SPLIT);
      wire [SUM_W-1:0] a1 = placed(piece_q[8*o+1], X_SPLIT);
      wire [SUM_W-1:0] a2 = placed(piece_q[8*o+2], T_SPLIT);
      wire [SUM_W-1:0] a3 = placed(piece_q[8*o+3], 0);
      wire [SUM_W-1:0] b0 = placed(piece_q[8*o+4], X_SPLIT + T_SPLIT);
      wire [SUM_W-1:0] b1 = placed(piece_q[8*o+5], X_SPLIT);
      wire [SUM_W-1:0] b2 = placed(piece_q[8*o+6], T_SPLIT);
      wire [SUM_W-1:0] b3 = placed(piece_q[8*o+7], 0);
      wire [LOW_W-1:0] low_next = {4'd0, a1[FRAC-1:0]} + {4'd0, a2[FRAC-1:0]} +
          {4'd0, a3[FRAC-1:0]} + {4'd0, b1[FRAC-1:0]} + {4'd0, b2[FRAC-1:0]} +
          {4'd0, b3[FRAC-1:0]} + low_const(
          flip_q[2*o], flip_q[2*o+1]
      );
      wire [OUT_W-1:0] high_next = a0[SUM_W-1:FRAC] + a1[SUM_W-1:FRAC] + a2[SUM_W-1:FRAC] +
          a3[SUM_W-1:FRAC] + b0[SUM_W-1:FRAC] + b1[SUM_W-1:FRAC] + b2[SUM_W-1:FRAC] +
          b3[SUM_W-1:FRAC];
      wire unused_low = ^{a0[FRAC-1:0], b0[FRAC-1:0]};

      always @(posedge clk) begin
        if (ce) begin
          low_sum[o]   <= low_next;
          high_sum[o]  <= high_next;
          high_ones[o] <= {1'b0, flip_q[2*o]} + {1'b0, flip_q[2*o+1]};
        end
      end
    end
  endgenerate

  // join, with the ones of the negated upper pieces, and saturate
  wire [OUT_W-1:0] out_re = high_sum[0] + {{(OUT_W - LOW_W + FRAC) {1'b0}}, low_sum[0][LOW_W-1:FRAC]} +
      ({{(OUT_W - 2) {1'b0}}, high_ones[0]} << (X_SPLIT + T_SPLIT - FRAC));
  wire [OUT_W-1:0] out_im = high_sum[1] + {{(OUT_W - LOW_W + FRAC) {1'b0}}, low_sum[1][LOW_W-1:FRAC]} +
      ({{(OUT_W - 2) {1'b0}}, high_ones[1]} << (X_SPLIT + T_SPLIT - FRAC));
  wire [2*FRAC-1:0] unused_low_sum = {low_sum[1][FRAC-1:0], low_sum[0][FRAC-1:0]};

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
