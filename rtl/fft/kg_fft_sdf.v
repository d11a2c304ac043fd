module kg_fft_sdf (
    clk,
    rst_n,
    ce,
    ring,
    ring_wr_ptr,
    x_data,
    x_tag,
    y_data,
    y_tag
);

  `include "kg_defs.vh"

  parameter integer LOG2_MAX = 14;
  parameter integer STAGE = 0;
  parameter integer OFFSET = 0;

  localparam integer LANE_STAGES = LOG2_MAX - 2;
  localparam integer SPAN_LOG2 = LANE_STAGES - 1 - STAGE;
  localparam integer SPAN = 1 << SPAN_LOG2;
  localparam integer POS_W = LOG2_MAX - 2;
  localparam integer TICK_W = LOG2_MAX + 1;
  localparam integer DESC_W = LOG2_MAX + 2;
  localparam integer ENTRY_W = TICK_W + DESC_W;
  localparam integer TAG_W = POS_W + DESC_W + 1;
  localparam integer RING_N = 8;
  localparam integer PTR_W = 4;
  localparam integer LANES = KG_FFT_LANES;
  localparam integer DW = KG_FFT_DW;
  localparam integer CW = 2 * DW;
  localparam integer RW = DW + 1;
  localparam integer WORD_W = 2 * RW;
  localparam integer SIZE_BIT = POS_W;
  localparam integer INVERSE_BIT = POS_W + 1;
  localparam integer SCALE_BIT = POS_W + 2 + STAGE;
  localparam integer BYPASS = (STAGE < LOG2_MAX - 12) ? 1 : 0;

  input wire clk;
  input wire rst_n;
  input wire ce;
  input wire [RING_N*ENTRY_W-1:0] ring;
  input wire [PTR_W-1:0] ring_wr_ptr;
  input wire [LANES*CW-1:0] x_data;
  input wire [TAG_W-1:0] x_tag;
  output wire [LANES*CW-1:0] y_data;
  output reg [TAG_W-1:0] y_tag;

  wire [LANES*WORD_W-1:0] fb_in;
  wire [LANES*WORD_W-1:0] fb_out;
  wire [TAG_W-1:0] raw_tag;
  wire x_rot;

  // control of the sample at the input
  wire x_pass = (BYPASS != 0) && !x_tag[SIZE_BIT];
  wire x_upper = x_tag[SPAN_LOG2] && !x_pass;
  wire x_inverse = x_tag[INVERSE_BIT];

  generate
    if (STAGE % 2 == 1) begin : g_rot
      assign x_rot = x_tag[SPAN_LOG2+1];
    end else begin : g_no_rot
      assign x_rot = 1'b0;
    end
  endgenerate

  wire neg_re = x_rot && x_inverse;
  wire neg_im = x_rot && !x_inverse;

  // butterfly, the difference goes round the delay line
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [RW-1:0] a_re = fb_out[lane*WORD_W+:RW];
      wire [RW-1:0] a_im = fb_out[lane*WORD_W+RW+:RW];
      wire [DW-1:0] b_re = x_data[lane*CW+:DW];
      wire [DW-1:0] b_im = x_data[lane*CW+DW+:DW];
      wire [RW-1:0] q_re = x_rot ? {b_im[DW-1], b_im} : {b_re[DW-1], b_re};
      wire [RW-1:0] q_im = x_rot ? {b_re[DW-1], b_re} : {b_im[DW-1], b_im};
      wire [RW-1:0] sum_re = neg_re ? a_re - q_re : a_re + q_re;
      wire [RW-1:0] sum_im = neg_im ? a_im - q_im : a_im + q_im;
      wire [RW-1:0] diff_re = neg_re ? a_re + q_re : a_re - q_re;
      wire [RW-1:0] diff_im = neg_im ? a_im + q_im : a_im - q_im;
      wire [DW-1:0] round_re;
      wire [DW-1:0] round_im;
      reg  [RW-1:0] raw_re_q;
      reg  [RW-1:0] raw_im_q;
      reg  [CW-1:0] y_q;

      assign fb_in[lane*WORD_W+:WORD_W] = x_upper ? {diff_im, diff_re} :
          {b_im[DW-1], b_im, b_re[DW-1], b_re};

      always @(posedge clk) begin
        if (ce) begin
          raw_re_q <= x_upper ? sum_re : a_re;
          raw_im_q <= x_upper ? sum_im : a_im;
        end
      end

      // scaling and saturation of the sample leaving the stage
      kg_fft_round u_round_re (
          .raw(raw_re_q),
          .scale(raw_tag[SCALE_BIT]),
          .result(round_re)
      );

      kg_fft_round u_round_im (
          .raw(raw_im_q),
          .scale(raw_tag[SCALE_BIT]),
          .result(round_im)
      );

      always @(posedge clk) begin
        if (ce) begin
          y_q <= {round_im, round_re};
        end
      end

      assign y_data[lane*CW+:CW] = y_q;
    end
  endgenerate

  kg_fft_delay #(
      .WIDTH(LANES * WORD_W),
      .DELAY(SPAN)
  ) u_delay (
      .clk(clk),
      .rst_n(rst_n),
      .ce(ce),
      .din(fb_in),
      .dout(fb_out)
  );

  // descriptor of the sample in the raw register
  kg_fft_seq #(
      .LOG2_MAX(LOG2_MAX),
      .OFFSET  (OFFSET + SPAN + 1)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .ce(ce),
      .ring(ring),
      .ring_wr_ptr(ring_wr_ptr),
      .tag(raw_tag)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_tag <= {TAG_W{1'b0}};
    end else if (ce) begin
      y_tag <= raw_tag;
    end
  end

endmodule
