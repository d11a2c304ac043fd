module kg_fft_twiddle (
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
  parameter integer OFFSET = 3;
  parameter integer BLOCK = 16;

  localparam integer BLOCK_LOG2 = $clog2(BLOCK);
  localparam integer POS_W = LOG2_MAX - 2;
  localparam integer TICK_W = LOG2_MAX + 1;
  localparam integer DESC_W = LOG2_MAX + 2;
  localparam integer ENTRY_W = TICK_W + DESC_W;
  localparam integer TAG_W = POS_W + DESC_W + 1;
  localparam integer RING_N = 8;
  localparam integer PTR_W = 4;
  localparam integer LANES = KG_FFT_LANES;
  localparam integer CW = 2 * KG_FFT_DW;
  localparam integer INVERSE_BIT = POS_W + 1;
  localparam integer LEAD = 3;
  localparam integer MUL_LATENCY = 5;

  input wire clk;
  input wire rst_n;
  input wire ce;
  input wire [RING_N*ENTRY_W-1:0] ring;
  input wire [PTR_W-1:0] ring_wr_ptr;
  input wire [LANES*CW-1:0] x_data;
  input wire [TAG_W-1:0] x_tag;
  output wire [LANES*CW-1:0] y_data;
  output wire [TAG_W-1:0] y_tag;

  wire [TAG_W-1:0] lead_tag;
  wire [LANES*18-1:0] mul_c;
  wire [LANES*18-1:0] mul_s;
  wire neg_c;
  wire neg_s;

  // position of the sample three ticks ahead of the input
  kg_fft_seq #(
      .LOG2_MAX(LOG2_MAX),
      .OFFSET  (OFFSET - LEAD)
  ) u_seq_lead (
      .clk(clk),
      .rst_n(rst_n),
      .ce(ce),
      .ring(ring),
      .ring_wr_ptr(ring_wr_ptr),
      .tag(lead_tag)
  );

  // exponent r3 (r1 + 2 r2) within the block
  wire r1 = lead_tag[BLOCK_LOG2-1];
  wire r2 = lead_tag[BLOCK_LOG2-2];
  wire [BLOCK_LOG2-1:0] r3 = {2'b00, lead_tag[BLOCK_LOG2-3:0]};
  wire [BLOCK_LOG2-1:0] r3_once = r1 ? r3 : {BLOCK_LOG2{1'b0}};
  wire [BLOCK_LOG2-1:0] r3_twice = r2 ? {r3[BLOCK_LOG2-2:0], 1'b0} : {BLOCK_LOG2{1'b0}};
  reg [BLOCK_LOG2-1:0] exponent;
  reg exponent_inverse;

  always @(posedge clk) begin
    if (ce) begin
      exponent <= r3_once + r3_twice;
      exponent_inverse <= lead_tag[INVERSE_BIT];
    end
  end

  kg_fft_lookup #(
      .TABLE (BLOCK),
      .COPIES(LANES)
  ) u_lookup (
      .clk(clk),
      .ce(ce),
      .exponent(exponent),
      .inverse(exponent_inverse),
      .mul_c(mul_c),
      .mul_s(mul_s),
      .neg_c(neg_c),
      .neg_s(neg_s)
  );

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      kg_fft_cmul u_cmul (
          .clk(clk),
          .ce(ce),
          .x_data(x_data[lane*CW+:CW]),
          .mul_c(mul_c[lane*18+:18]),
          .mul_s(mul_s[lane*18+:18]),
          .neg_c(neg_c),
          .neg_s(neg_s),
          .y_data(y_data[lane*CW+:CW])
      );
    end
  endgenerate

  // descriptor follows the data
  reg [TAG_W-1:0] tag_q[0:MUL_LATENCY-1];
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < MUL_LATENCY; i = i + 1) begin
        tag_q[i] <= {TAG_W{1'b0}};
      end
    end else if (ce) begin
      tag_q[0] <= x_tag;
      for (i = 1; i < MUL_LATENCY; i = i + 1) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  assign y_tag = tag_q[MUL_LATENCY-1];

endmodule
