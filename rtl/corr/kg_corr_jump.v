module kg_corr_jump (
    clk,
    rst_n,
    start,
    desc_data,
    start_chip,
    start_phase,
    done,
    sync,
    state
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"

  localparam integer LFSR_W = 16;
  localparam integer OVL_BITS = 20;
  localparam integer LEAD = 2;
  localparam integer CHIPS = 8;
  localparam integer STEP_W = 5;
  localparam [STEP_W-1:0] STEPS = 5'd16;

  localparam integer ST_IDLE = 0;
  localparam integer ST_MOD = 1;
  localparam integer ST_POW = 2;
  localparam integer ST_GEN = 3;
  localparam integer ST_DONE = 4;
  localparam integer ST_W = 3;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [KG_DESC_W-1:0] desc_data;
  input wire [CTX_CHIP_W-1:0] start_chip;
  input wire [CTX_OVL_W-1:0] start_phase;
  output reg done;
  output reg sync;
  output reg [CTX_GEN_W-1:0] state;

  integer i;

  // descriptor fields, as the lane's generator takes them
  wire unused_desc = &{desc_data[255:217], desc_data[191:160], desc_data[15:12], desc_data[3:1]};
  wire [CTX_CHIP_W-1:0] period = desc_data[31:16];
  wire [3:0] g1_len = desc_data[7:4];
  wire [3:0] g2_len = desc_data[11:8];
  wire [LFSR_W-1:0] g1_len_mask = {LFSR_W{1'b1}} >> (4'd15 - g1_len);
  wire [LFSR_W-1:0] g2_len_mask = {LFSR_W{1'b1}} >> (4'd15 - g2_len);
  wire [CTX_OVL_W-1:0] ovl_len = desc_data[6*32+20+:CTX_OVL_W];

  // the window starts two chips before the start chip, in the period before it on a wrap
  wire wraps = (start_chip < LEAD[CTX_CHIP_W-1:0]);
  wire [CTX_CHIP_W-1:0] first_chip = wraps ? start_chip + period - LEAD[CTX_CHIP_W-1:0] :
      start_chip - LEAD[CTX_CHIP_W-1:0];
  wire [CTX_OVL_W-1:0] phase = (start_phase < ovl_len) ? start_phase : {CTX_OVL_W{1'b0}};
  wire [CTX_OVL_W-1:0] first_ovl = ~wraps ? phase :
      ((phase != {CTX_OVL_W{1'b0}}) ? phase - 1'b1 :
      ((ovl_len != {CTX_OVL_W{1'b0}}) ? ovl_len - 1'b1 : {CTX_OVL_W{1'b0}}));

  reg [ST_W-1:0] state_q;
  reg [STEP_W-1:0] count_q;
  reg kind_q;
  reg [CTX_CHIP_W-1:0] last_chip_q;
  reg [LFSR_W-1:0] g1_taps_q;
  reg [LFSR_W-1:0] g2_taps_q;
  reg [LFSR_W-1:0] g1_mask_q;
  reg [LFSR_W-1:0] g2_mask_q;
  reg [LFSR_W-1:0] g1_init_q;
  reg [LFSR_W-1:0] g2_init_q;
  reg [LFSR_W-1:0] g1_short_q;
  reg [LFSR_W-1:0] g2_short_q;
  reg [OVL_BITS-1:0] ovl_bits_q;
  reg [CTX_OVL_W-1:0] ovl_last_q;
  reg ovl_en_q;

  // generator state being prepared
  reg [CTX_CHIP_W-1:0] chip_q;
  reg [CTX_CHIP_W-1:0] first_q;
  reg [CTX_OVL_W-1:0] ovl_q;
  reg [CTX_OVL_W-1:0] first_ovl_q;
  reg [LFSR_W-1:0] g1_q;
  reg [LFSR_W-1:0] g2_q;
  reg [LFSR_W-1:0] g1_rem_q;
  reg [LFSR_W-1:0] g2_rem_q;
  reg [LFSR_W-1:0] g1_cnt_q;
  reg [LFSR_W-1:0] g2_cnt_q;
  reg [CHIPS-1:0] chips_q;

  // step matrices, one row per stage: row 0 holds the taps, row k picks stage k
  reg [LFSR_W-1:0] g1_rows_q[0:LFSR_W-1];
  reg [LFSR_W-1:0] g2_rows_q[0:LFSR_W-1];

  wire st_idle = (state_q == ST_IDLE[ST_W-1:0]);
  wire st_mod = (state_q == ST_MOD[ST_W-1:0]);
  wire st_pow = (state_q == ST_POW[ST_W-1:0]);
  wire st_gen = (state_q == ST_GEN[ST_W-1:0]);
  wire st_done = (state_q == ST_DONE[ST_W-1:0]);
  wire count_end = (count_q == STEPS - 1'b1);

  // position within a short cycle: restoring remainder of the first chip, one bit per cycle
  wire [3:0] bit_index = 4'd15 - count_q[3:0];
  wire [LFSR_W:0] g1_rem_shift = {g1_rem_q, first_q[bit_index]};
  wire [LFSR_W:0] g2_rem_shift = {g2_rem_q, first_q[bit_index]};
  wire [LFSR_W+1:0] g1_rem_sub = {1'b0, g1_rem_shift} - {2'b00, g1_short_q};
  wire [LFSR_W+1:0] g2_rem_sub = {1'b0, g2_rem_shift} - {2'b00, g2_short_q};
  // the remainder stays below the short cycle, so it fits the state width
  wire [LFSR_W-1:0] g1_rem_next = g1_rem_sub[LFSR_W+1] ? g1_rem_shift[LFSR_W-1:0] :
      g1_rem_sub[LFSR_W-1:0];
  wire [LFSR_W-1:0] g2_rem_next = g2_rem_sub[LFSR_W+1] ? g2_rem_shift[LFSR_W-1:0] :
      g2_rem_sub[LFSR_W-1:0];
  wire [LFSR_W-1:0] g1_offset = (g1_short_q == {LFSR_W{1'b0}}) ? first_q : g1_rem_q;
  wire [LFSR_W-1:0] g2_offset = (g2_short_q == {LFSR_W{1'b0}}) ? first_q : g2_rem_q;

  // matrix squaring and the product with the state
  reg [LFSR_W-1:0] g1_square[0:LFSR_W-1];
  reg [LFSR_W-1:0] g2_square[0:LFSR_W-1];
  reg [LFSR_W-1:0] g1_column;
  reg [LFSR_W-1:0] g2_column;
  reg [LFSR_W-1:0] g1_apply;
  reg [LFSR_W-1:0] g2_apply;
  integer r;
  integer k;

  always @(*) begin
    for (k = 0; k < LFSR_W; k = k + 1) begin
      for (r = 0; r < LFSR_W; r = r + 1) begin
        g1_column[r] = g1_rows_q[r][k];
        g2_column[r] = g2_rows_q[r][k];
      end
      for (r = 0; r < LFSR_W; r = r + 1) begin
        g1_square[r][k] = ^(g1_rows_q[r] & g1_column);
        g2_square[r][k] = ^(g2_rows_q[r] & g2_column);
      end
    end
    for (r = 0; r < LFSR_W; r = r + 1) begin
      g1_apply[r] = ^(g1_rows_q[r] & g1_q);
      g2_apply[r] = ^(g2_rows_q[r] & g2_q);
    end
  end

  // chip by chip, with the lane's own step
  wire [CTX_CHIP_W-1:0] chip_step;
  wire [LFSR_W-1:0] g1_step;
  wire [LFSR_W-1:0] g2_step;
  wire [LFSR_W-1:0] g1_cnt_step;
  wire [LFSR_W-1:0] g2_cnt_step;
  wire [CTX_OVL_W-1:0] ovl_step;
  wire lfsr_bit;
  wire ovl_bit;

  kg_corr_lane_chip u_chip (
      .chip(chip_q),
      .last_chip(last_chip_q),
      .g1_state(g1_q),
      .g2_state(g2_q),
      .g1_count(g1_cnt_q),
      .g2_count(g2_cnt_q),
      .ovl(ovl_q),
      .g1_taps(g1_taps_q),
      .g2_taps(g2_taps_q),
      .g1_mask(g1_mask_q),
      .g2_mask(g2_mask_q),
      .g1_init(g1_init_q),
      .g2_init(g2_init_q),
      .g1_short(g1_short_q),
      .g2_short(g2_short_q),
      .ovl_bits(ovl_bits_q),
      .ovl_last(ovl_last_q),
      .ovl_en(ovl_en_q),
      .chip_next(chip_step),
      .g1_next(g1_step),
      .g2_next(g2_step),
      .g1_count_next(g1_cnt_step),
      .g2_count_next(g2_cnt_step),
      .ovl_next(ovl_step),
      .lfsr_bit(lfsr_bit),
      .ovl_bit(ovl_bit)
  );

  wire next_chip = lfsr_bit ^ ovl_bit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE[ST_W-1:0];
      count_q <= {STEP_W{1'b0}};
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state_q)
        ST_IDLE[ST_W-1:0]: begin
          if (start) begin
            state_q <= ST_MOD[ST_W-1:0];
            count_q <= {STEP_W{1'b0}};
          end
        end
        ST_MOD[ST_W-1:0], ST_POW[ST_W-1:0]: begin
          count_q <= count_end ? {STEP_W{1'b0}} : count_q + 1'b1;
          if (count_end) begin
            state_q <= st_mod ? ST_POW[ST_W-1:0] : ST_GEN[ST_W-1:0];
          end
        end
        ST_GEN[ST_W-1:0]: begin
          count_q <= count_q + 1'b1;
          if (count_q == CHIPS[STEP_W-1:0] - 1'b1) begin
            state_q <= ST_DONE[ST_W-1:0];
          end
        end
        default: begin
          state_q <= ST_IDLE[ST_W-1:0];
          done <= 1'b1;
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= 1'b0;
      last_chip_q <= {CTX_CHIP_W{1'b0}};
      g1_taps_q <= {LFSR_W{1'b0}};
      g2_taps_q <= {LFSR_W{1'b0}};
      g1_mask_q <= {LFSR_W{1'b0}};
      g2_mask_q <= {LFSR_W{1'b0}};
      g1_init_q <= {LFSR_W{1'b0}};
      g2_init_q <= {LFSR_W{1'b0}};
      g1_short_q <= {LFSR_W{1'b0}};
      g2_short_q <= {LFSR_W{1'b0}};
      ovl_bits_q <= {OVL_BITS{1'b0}};
      ovl_last_q <= {CTX_OVL_W{1'b0}};
      ovl_en_q <= 1'b0;
      chip_q <= {CTX_CHIP_W{1'b0}};
      first_q <= {CTX_CHIP_W{1'b0}};
      ovl_q <= {CTX_OVL_W{1'b0}};
      first_ovl_q <= {CTX_OVL_W{1'b0}};
      g1_q <= {LFSR_W{1'b0}};
      g2_q <= {LFSR_W{1'b0}};
      g1_rem_q <= {LFSR_W{1'b0}};
      g2_rem_q <= {LFSR_W{1'b0}};
      g1_cnt_q <= {LFSR_W{1'b0}};
      g2_cnt_q <= {LFSR_W{1'b0}};
      chips_q <= {CHIPS{1'b0}};
      for (i = 0; i < LFSR_W; i = i + 1) begin
        g1_rows_q[i] <= {LFSR_W{1'b0}};
        g2_rows_q[i] <= {LFSR_W{1'b0}};
      end
    end else begin
      // descriptor and start point
      if (st_idle & start) begin
        kind_q <= desc_data[0];
        last_chip_q <= period - 1'b1;
        g1_taps_q <= desc_data[32+:LFSR_W] & g1_len_mask;
        g1_short_q <= desc_data[48+:LFSR_W];
        g2_taps_q <= desc_data[64+:LFSR_W] & g2_len_mask;
        g2_short_q <= desc_data[80+:LFSR_W];
        g1_init_q <= desc_data[96+:LFSR_W];
        g2_init_q <= desc_data[112+:LFSR_W];
        g1_mask_q <= desc_data[128+:LFSR_W] & g1_len_mask;
        g2_mask_q <= desc_data[144+:LFSR_W] & g2_len_mask;
        ovl_bits_q <= desc_data[192+:OVL_BITS];
        ovl_last_q <= ovl_len - 1'b1;
        ovl_en_q <= (ovl_len != {CTX_OVL_W{1'b0}});
        first_q <= first_chip;
        first_ovl_q <= first_ovl;
        g1_rem_q <= {LFSR_W{1'b0}};
        g2_rem_q <= {LFSR_W{1'b0}};
        g1_rows_q[0] <= desc_data[32+:LFSR_W] & g1_len_mask;
        g2_rows_q[0] <= desc_data[64+:LFSR_W] & g2_len_mask;
        for (i = 1; i < LFSR_W; i = i + 1) begin
          g1_rows_q[i] <= {{(LFSR_W - 1) {1'b0}}, 1'b1} << (i - 1);
          g2_rows_q[i] <= {{(LFSR_W - 1) {1'b0}}, 1'b1} << (i - 1);
        end
        g1_q <= desc_data[96+:LFSR_W];
        g2_q <= desc_data[112+:LFSR_W];
      end

      // offset into each short cycle
      if (st_mod) begin
        g1_rem_q <= g1_rem_next;
        g2_rem_q <= g2_rem_next;
      end
      if (st_mod & count_end) begin
        chip_q <= first_q;
        ovl_q  <= first_ovl_q;
      end

      // state at the first chip: the step matrix raised to the offset, one offset bit a cycle
      if (st_pow) begin
        if (g1_offset[count_q[3:0]]) begin
          g1_q <= g1_apply;
        end
        if (g2_offset[count_q[3:0]]) begin
          g2_q <= g2_apply;
        end
        for (i = 0; i < LFSR_W; i = i + 1) begin
          g1_rows_q[i] <= g1_square[i];
          g2_rows_q[i] <= g2_square[i];
        end
      end
      if (st_pow & count_end) begin
        g1_cnt_q <= g1_offset;
        g2_cnt_q <= g2_offset;
      end

      // the six window chips and two ahead
      if (st_gen) begin
        chips_q <= {next_chip, chips_q[CHIPS-1:1]};
        chip_q <= chip_step;
        g1_q <= g1_step;
        g2_q <= g2_step;
        g1_cnt_q <= g1_cnt_step;
        g2_cnt_q <= g2_cnt_step;
        ovl_q <= ovl_step;
      end
    end
  end

  // a memory code is filled by the lane from the code memory, from the first chip
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync  <= 1'b0;
      state <= {CTX_GEN_W{1'b0}};
    end else if (st_done) begin
      sync <= kind_q;
      if (kind_q) begin
        state <= {2'd0, 2'd0, {CTX_WIN_W{1'b0}}, first_ovl_q, {(4 * CTX_LFSR_W) {1'b0}}, first_q};
      end else begin
        state <= {
          2'd2,
          chips_q[CHIPS-1:CTX_WIN_W],
          chips_q[CTX_WIN_W-1:0],
          ovl_q,
          g2_cnt_q,
          g1_cnt_q,
          g2_q,
          g1_q,
          chip_q
        };
      end
    end
  end

endmodule
