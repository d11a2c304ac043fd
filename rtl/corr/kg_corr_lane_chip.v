module kg_corr_lane_chip (
    chip,
    last_chip,
    g1_state,
    g2_state,
    g1_count,
    g2_count,
    ovl,
    g1_taps,
    g2_taps,
    g1_mask,
    g2_mask,
    g1_init,
    g2_init,
    g1_short,
    g2_short,
    ovl_bits,
    ovl_last,
    ovl_en,
    chip_next,
    g1_next,
    g2_next,
    g1_count_next,
    g2_count_next,
    ovl_next,
    lfsr_bit,
    ovl_bit
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"

  localparam integer LFSR_W = CTX_LFSR_W;
  localparam integer OVL_BITS = 20;
  localparam integer OVL_WORD_W = 1 << CTX_OVL_W;

  input wire [CTX_CHIP_W-1:0] chip;
  input wire [CTX_CHIP_W-1:0] last_chip;
  input wire [LFSR_W-1:0] g1_state;
  input wire [LFSR_W-1:0] g2_state;
  input wire [LFSR_W-1:0] g1_count;
  input wire [LFSR_W-1:0] g2_count;
  input wire [CTX_OVL_W-1:0] ovl;
  input wire [LFSR_W-1:0] g1_taps;
  input wire [LFSR_W-1:0] g2_taps;
  input wire [LFSR_W-1:0] g1_mask;
  input wire [LFSR_W-1:0] g2_mask;
  input wire [LFSR_W-1:0] g1_init;
  input wire [LFSR_W-1:0] g2_init;
  input wire [LFSR_W-1:0] g1_short;
  input wire [LFSR_W-1:0] g2_short;
  input wire [OVL_BITS-1:0] ovl_bits;
  input wire [CTX_OVL_W-1:0] ovl_last;
  input wire ovl_en;
  output wire [CTX_CHIP_W-1:0] chip_next;
  output wire [LFSR_W-1:0] g1_next;
  output wire [LFSR_W-1:0] g2_next;
  output wire [LFSR_W-1:0] g1_count_next;
  output wire [LFSR_W-1:0] g2_count_next;
  output wire [CTX_OVL_W-1:0] ovl_next;
  output wire lfsr_bit;
  output wire ovl_bit;

  // lfsr pair
  wire [LFSR_W-1:0] g1_step;
  wire [LFSR_W-1:0] g2_step;
  wire g1_out;
  wire g2_out;

  kg_cg_lfsr #(
      .W(LFSR_W)
  ) u_g1 (
      .state(g1_state),
      .taps(g1_taps),
      .out_mask(g1_mask),
      .next_state(g1_step),
      .out_bit(g1_out)
  );

  kg_cg_lfsr #(
      .W(LFSR_W)
  ) u_g2 (
      .state(g2_state),
      .taps(g2_taps),
      .out_mask(g2_mask),
      .next_state(g2_step),
      .out_bit(g2_out)
  );

  // short cycles and the period end reload the initial states
  wire period_end = (chip == last_chip);
  wire [LFSR_W-1:0] g1_count_inc = g1_count + 1'b1;
  wire [LFSR_W-1:0] g2_count_inc = g2_count + 1'b1;
  wire g1_reload = period_end | ((g1_short != {LFSR_W{1'b0}}) & (g1_count_inc == g1_short));
  wire g2_reload = period_end | ((g2_short != {LFSR_W{1'b0}}) & (g2_count_inc == g2_short));

  assign chip_next = period_end ? {CTX_CHIP_W{1'b0}} : chip + 1'b1;
  assign g1_next = g1_reload ? g1_init : g1_step;
  assign g2_next = g2_reload ? g2_init : g2_step;
  assign g1_count_next = g1_reload ? {LFSR_W{1'b0}} : g1_count_inc;
  assign g2_count_next = g2_reload ? {LFSR_W{1'b0}} : g2_count_inc;

  // overlay index, one step per period
  assign ovl_next = (period_end & ovl_en) ?
      ((ovl == ovl_last) ? {CTX_OVL_W{1'b0}} : ovl + 1'b1) : ovl;

  // overlay bits past the 20 stored read as zero
  wire [OVL_WORD_W-1:0] ovl_word = {{(OVL_WORD_W - OVL_BITS) {1'b0}}, ovl_bits};

  assign lfsr_bit = g1_out ^ g2_out;
  assign ovl_bit  = ovl_en & ovl_word[ovl];

endmodule
