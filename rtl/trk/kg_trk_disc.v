module kg_trk_disc (
    clk,
    rst_n,
    ph,
    pll_4q,
    fll_4q,
    fll_assist,
    pli_shift,
    pli_shift_high,
    coef_k1,
    coef_k2,
    coef_k3,
    coef_kf1,
    coef_kf2,
    coef_kd1,
    coef_kd2,
    valid_a,
    chan_a,
    gen_a,
    count_a,
    band_a,
    state_a,
    cfg_a,
    lock_a,
    shift_a,
    scale_a,
    bin_a,
    cordic_x,
    cordic_angle,
    rot_valid,
    rot_angle,
    valid_b,
    chan_b,
    valid_c,
    chan_c,
    gen_c,
    tag_c,
    state_c,
    cfg_c,
    lock_c,
    bin_c,
    trans_c,
    term_k1_c,
    term_k2_c,
    term_k3_c,
    term_kf1_c,
    term_kf2_c,
    term_kd1_c,
    term_kd2_c,
    power_c,
    power_sq_c
);

  `include "kg_defs.vh"
  `include "kg_trk_defs.vh"

  localparam [15:0] SEED_SLOPE = 16'd30840;
  localparam [15:0] SEED_OFFSET = 16'd46261;
  localparam [16:0] TWO_Q14 = 17'd32768;

  input wire clk;
  input wire rst_n;
  input wire [3:0] ph;
  input wire [1:0] pll_4q;
  input wire fll_4q;
  input wire fll_assist;
  input wire [3:0] pli_shift;
  input wire [3:0] pli_shift_high;
  input wire [TRK_COEF_W-1:0] coef_k1;
  input wire [TRK_COEF_W-1:0] coef_k2;
  input wire [TRK_COEF_W-1:0] coef_k3;
  input wire [TRK_COEF_W-1:0] coef_kf1;
  input wire [TRK_COEF_W-1:0] coef_kf2;
  input wire [TRK_COEF_W-1:0] coef_kd1;
  input wire [TRK_COEF_W-1:0] coef_kd2;
  input wire valid_a;
  input wire [KG_CH_W-1:0] chan_a;
  input wire [KG_CHGEN_W-1:0] gen_a;
  input wire [31:0] count_a;
  input wire [1:0] band_a;
  input wire [TRK_ST_W-1:0] state_a;
  input wire [TRK_CFG_W-1:0] cfg_a;
  input wire [4:0] lock_a;
  input wire [TRK_SHIFT_W-1:0] shift_a;
  input wire [TRK_SREF_W-1:0] scale_a;
  input wire [4:0] bin_a;
  input wire [TRK_CORDIC_DW-1:0] cordic_x;
  input wire [31:0] cordic_angle;
  output wire rot_valid;
  output wire [31:0] rot_angle;
  output reg valid_b;
  output reg [KG_CH_W-1:0] chan_b;
  output reg valid_c;
  output reg [KG_CH_W-1:0] chan_c;
  output reg [KG_CHGEN_W-1:0] gen_c;
  output reg [KG_EPOCH_TAG_W-1:0] tag_c;
  output reg [TRK_ST_W-1:0] state_c;
  output reg [TRK_CFG_W-1:0] cfg_c;
  output reg [4:0] lock_c;
  output reg [4:0] bin_c;
  output reg trans_c;
  output reg [63:0] term_k1_c;
  output reg [63:0] term_k2_c;
  output reg [63:0] term_k3_c;
  output reg [63:0] term_kf1_c;
  output reg [63:0] term_kf2_c;
  output reg [63:0] term_kd1_c;
  output reg [63:0] term_kd2_c;
  output reg [31:0] power_c;
  output reg [31:0] power_sq_c;

  // half-cycle fold of the two-quadrant discriminators
  function [31:0] fold_half;
    input [31:0] angle;
    begin
      fold_half = {angle[30], angle[30:0]};
    end
  endfunction

  // stage b: discriminators from the cordic results
  reg [KG_CHGEN_W-1:0] gen_b;
  reg [31:0] count_b;
  reg [1:0] band_b;
  reg [TRK_ST_W-1:0] state_b;
  reg [TRK_CFG_W-1:0] cfg_b;
  reg [4:0] lock_b;
  reg [TRK_SHIFT_W-1:0] shift_b;
  reg [TRK_SREF_W-1:0] scale_b;
  reg [4:0] bin_b;
  reg [31:0] theta_b;
  reg [22:0] mag_p_b;
  reg [22:0] mag_e_b;
  reg [22:0] mag_l_b;
  reg [31:0] err_p_b;
  reg [31:0] err_f_b;
  reg trans_b;
  reg [23:0] sum_b;
  reg signed [24:0] diff_b;
  reg [15:0] den_b;
  reg signed [16:0] num_b;
  reg [15:0] amp_b;

  wire [31:0] delta_b = theta_b - state_b[TRK_ST_THETA+:32];
  wire consecutive_b = state_b[TRK_ST_PREV] && (count_b == state_b[TRK_ST_KPREV+:32] + 32'd1);
  wire pll_four_b = pll_4q[band_b[0]];

  reg [4:0] sum_msb;
  integer k;
  always @(*) begin
    sum_msb = 5'd0;
    for (k = 0; k < 24; k = k + 1) begin
      if (sum_b[k]) begin
        sum_msb = k[4:0];
      end
    end
  end

  wire [4:0] norm_shift = 5'd31 - sum_msb;
  wire [31:0] sum_norm = {8'd0, sum_b} << norm_shift;
  wire signed [32:0] diff_norm = {{8{diff_b[24]}}, diff_b} <<< norm_shift;

  wire first_b = (state_b[TRK_ST_WIN+:TRK_WIN_W] == {TRK_WIN_W{1'b0}});
  wire [TRK_SREF_W-1:0] sref_b = first_b ? scale_b : state_b[TRK_ST_SREF+:TRK_SREF_W];

  // a shift of 23 or more saturates every nonzero magnitude, so the shift stops there
  wire signed [TRK_SREF_W:0] amp_shift = $signed({1'b0, shift_b}) - $signed(sref_b);
  wire [4:0] up_shift = (amp_shift > 6'sd23) ? 5'd23 : amp_shift[4:0];
  wire [3:0] down_shift = -amp_shift[3:0];
  wire [45:0] amp_wide = amp_shift[TRK_SREF_W] ? ({23'd0, mag_p_b} >> down_shift) :
      ({23'd0, mag_p_b} << up_shift);
  wire [38:0] amp_scaled = amp_wide[45:7];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b <= 1'b0;
      chan_b  <= {KG_CH_W{1'b0}};
    end else if (ph == TRK_PH_LAST) begin
      valid_b <= valid_a;
      chan_b  <= chan_a;
    end
  end

  always @(posedge clk) begin
    if (ph == TRK_PH_LAST) begin
      gen_b   <= gen_a;
      count_b <= count_a;
      band_b  <= band_a;
      state_b <= state_a;
      cfg_b   <= cfg_a;
      lock_b  <= lock_a;
      shift_b <= shift_a;
      scale_b <= scale_a;
      bin_b   <= bin_a;
    end
    if (ph == TRK_PH_RES_P) begin
      theta_b <= cordic_angle;
      mag_p_b <= cordic_x[22:0];
    end
    if (ph == TRK_PH_RES_E) begin
      mag_e_b <= cordic_x[22:0];
      err_p_b <= pll_four_b ? theta_b : fold_half(theta_b);
      err_f_b <= consecutive_b ? (fll_4q ? delta_b : fold_half(delta_b)) : 32'd0;
      trans_b <= consecutive_b && (delta_b[31] ^ delta_b[30]);
      state_b[TRK_ST_THETA+:32] <= theta_b;
      state_b[TRK_ST_KPREV+:32] <= count_b;
      state_b[TRK_ST_PREV] <= 1'b1;
    end
    if (ph == TRK_PH_RES_L) begin
      mag_l_b <= cordic_x[22:0];
    end
    if (ph == 4'd10) begin
      sum_b  <= {1'b0, mag_e_b} + {1'b0, mag_l_b};
      diff_b <= $signed({2'b00, mag_e_b}) - $signed({2'b00, mag_l_b});
    end
    if (ph == 4'd11) begin
      if (sum_b == 24'd0) begin
        den_b <= 16'h8000;
        num_b <= 17'sd0;
      end else begin
        den_b <= sum_norm[31:16];
        num_b <= diff_norm[32:16];
      end
    end
    if (ph == 4'd12) begin
      state_b[TRK_ST_SREF+:TRK_SREF_W] <= sref_b;
      amp_b <= (amp_scaled > 39'd65535) ? 16'hFFFF : amp_scaled[15:0];
    end
  end

  // phase-lock indicator rotation, 2^20 / 1.64676
  assign rot_valid = valid_b && (ph == TRK_PH_ROT);
  assign rot_angle = {theta_b[30:0], 1'b0};

  // stage c: reciprocal, loop terms, power and the lock indicator
  reg [31:0] err_p_c;
  reg [31:0] err_f_c;
  reg [15:0] den_c;
  reg signed [16:0] num_c;
  reg [15:0] amp_c;
  reg [15:0] recip_c;
  reg signed [25:0] newton_low;
  reg signed [25:0] newton_high;
  reg signed [15:0] dll_c;
  reg signed [25:0] term_low;
  reg signed [25:0] term_high;
  reg signed [24:0] pli_diff_c;

  wire signed [15:0] err_p16 = err_p_c[31:16];
  wire signed [15:0] err_f16 = err_f_c[31:16];
  wire pll_on = !lock_c[2];
  wire fll_on = lock_c[2] || fll_assist;

  // phase flags a cycle ahead of the frame counter, which free-runs from 0 after reset; the
  // operand choices in front of the multipliers read these instead of decoding the counter
  (* keep *) reg [15:0] at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at <= 16'd1;
    end else begin
      at <= {at[14:0], at[15]};
    end
  end

  // reciprocal chain, one multiply every two cycles. The multiplier reads its operands from
  // flops and registers two partial products; the next cycle adds them up together with the
  // subtraction that forms the next operand, which is registered in turn.
  reg signed [16:0] newton_a;
  reg signed [16:0] newton_b;
  reg signed [16:0] newton_a_q;
  reg signed [16:0] newton_b_q;

  wire signed [25:0] newton_low_mul = newton_a_q * $signed({1'b0, newton_b_q[7:0]});
  wire signed [25:0] newton_high_mul = newton_a_q * $signed(newton_b_q[16:8]);

  wire signed [33:0] newton_low_wide = {{8{newton_low[25]}}, newton_low};
  wire signed [33:0] newton_high_wide = {newton_high, 8'd0};
  wire signed [33:0] newton_prod = newton_low_wide + newton_high_wide;

  // c - floor(p / 2^16) modulo 2^16 is bits [31:16] of (c + 1) 2^16 + ~p, and ~p is the sum of
  // the inverted partial products plus one
  wire [31:0] seed_sum = {SEED_OFFSET + 16'd1, 16'd0} + ~newton_low_wide[31:0] +
      ~newton_high_wide[31:0] + 32'd1;
  wire [31:0] corr_sum = {TWO_Q14[15:0] + 16'd1, 16'd0} + ~newton_low_wide[31:0] +
      ~newton_high_wide[31:0] + 32'd1;
  wire [15:0] seed_next = seed_sum[31:16];
  wire [15:0] corr_low = corr_sum[31:16];
  // 2^15 - u for a 16-bit u is negative exactly when the 16-bit result is above 2^15
  wire [16:0] corr_next = {corr_low[15] & (|corr_low[14:0]), corr_low};

  always @(*) begin
    newton_a = $signed({1'b0, den_c});
    newton_b = $signed({1'b0, seed_next});
    if (at[15]) begin
      newton_a = $signed({1'b0, den_b});
      newton_b = $signed({1'b0, SEED_SLOPE});
    end
    if (at[3] || at[7]) begin
      newton_a = $signed({1'b0, recip_c});
      newton_b = $signed(corr_next);
    end
    if (at[5]) begin
      newton_b = $signed({1'b0, newton_prod[29:14]});
    end
    if (at[9]) begin
      newton_a = num_c;
      newton_b = $signed({1'b0, newton_prod[29:14]});
    end
  end

  wire signed [18:0] dll_wide = newton_prod[33:15];
  wire signed [15:0] dll_next = (dll_wide > 19'sd32767) ? 16'sd32767 :
      ((dll_wide < -19'sd32768) ? -16'sd32768 : dll_wide[15:0]);

  // loop term products, one multiply per cycle from operands registered as above, as two
  // partial products added up in the cycle that takes the product
  reg signed [16:0] term_a_q;
  reg signed [16:0] term_b_q;
  wire signed [25:0] term_low_mul = term_a_q * $signed({1'b0, term_b_q[7:0]});
  wire signed [25:0] term_high_mul = term_a_q * $signed(term_b_q[16:8]);
  wire signed [33:0] term_prod = {{8{term_low[25]}}, term_low} + {term_high, 8'd0};

  reg signed [16:0] term_a;
  reg signed [16:0] term_b;
  always @(*) begin
    term_a = {err_p_b[31], err_p_b[31:16]};
    term_b = {1'b0, coef_k1[15:0]};
    if (at[0]) begin
      term_a = {err_p16[15], err_p16};
      term_b = {1'b0, coef_k2[15:0]};
    end
    if (at[1]) begin
      term_a = {err_p16[15], err_p16};
      term_b = {1'b0, coef_k3[15:0]};
    end
    if (at[2]) begin
      term_a = {err_f16[15], err_f16};
      term_b = {1'b0, coef_kf1[15:0]};
    end
    if (at[3]) begin
      term_a = {err_f16[15], err_f16};
      term_b = {1'b0, coef_kf2[15:0]};
    end
    if (at[4]) begin
      term_a = {1'b0, amp_c};
      term_b = {1'b0, amp_c};
    end
    if (at[6]) begin
      term_a = {1'b0, term_prod[31:16]};
      term_b = {1'b0, term_prod[31:16]};
    end
    if (at[11]) begin
      term_a = {dll_next[15], dll_next};
      term_b = {1'b0, coef_kd1[15:0]};
    end
    if (at[12]) begin
      term_a = {dll_c[15], dll_c};
      term_b = {1'b0, coef_kd2[15:0]};
    end
  end

  // sra(product 2^16, h) on 64 bits
  reg [4:0] term_shift;
  always @(*) begin
    term_shift = coef_kd2[20:16];
    if (at[1]) term_shift = coef_k1[20:16];
    if (at[2]) term_shift = coef_k2[20:16];
    if (at[3]) term_shift = coef_k3[20:16];
    if (at[4]) term_shift = coef_kf1[20:16];
    if (at[5]) term_shift = coef_kf2[20:16];
    if (at[13]) term_shift = coef_kd1[20:16];
  end

  wire signed [63:0] term_wide = {{14{term_prod[33]}}, term_prod, 16'd0};
  wire [63:0] term_value = term_wide >>> term_shift;

  // the indicator sum is split at bit 12 with a registered carry, which stage d sees through
  // state_c; each half of the step shifter has its own copy of the shift register
  localparam integer PLI_LOW_W = 12;
  localparam integer PLI_HIGH_W = TRK_PLI_W - PLI_LOW_W;
  reg [TRK_ST_W-1:0] state_base_c;
  reg [PLI_LOW_W-1:0] pli_low_c;
  reg [PLI_HIGH_W-1:0] pli_high_c;
  reg pli_carry_c;
  wire signed [23:0] pli_now = {pli_high_c, pli_low_c};
  wire signed [24:0] pli_step = {
    pli_diff_c >>> pli_shift_high
  } & {{(25 - PLI_LOW_W) {1'b1}}, {PLI_LOW_W{1'b0}}} | {
    pli_diff_c >>> pli_shift
  } & {{(25 - PLI_LOW_W) {1'b0}}, {PLI_LOW_W{1'b1}}};
  wire [PLI_LOW_W:0] pli_low_sum = {1'b0, pli_low_c} + {1'b0, pli_step[PLI_LOW_W-1:0]};

  always @(*) begin
    state_c = state_base_c;
    state_c[TRK_ST_PLI+:TRK_PLI_W] = {
      pli_high_c + {{(PLI_HIGH_W - 1) {1'b0}}, pli_carry_c}, pli_low_c
    };
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_c <= 1'b0;
      chan_c  <= {KG_CH_W{1'b0}};
    end else if (ph == TRK_PH_LAST) begin
      valid_c <= valid_b;
      chan_c  <= chan_b;
    end
  end

  always @(posedge clk) begin
    newton_a_q  <= newton_a;
    newton_b_q  <= newton_b;
    newton_low  <= newton_low_mul;
    newton_high <= newton_high_mul;
    term_a_q    <= term_a;
    term_b_q    <= term_b;
    term_low    <= term_low_mul;
    term_high   <= term_high_mul;
    if (ph == TRK_PH_LAST) begin
      gen_c <= gen_b;
      tag_c <= count_b[KG_EPOCH_TAG_W-1:0];
      state_base_c <= state_b;
      pli_low_c <= state_b[TRK_ST_PLI+:PLI_LOW_W];
      pli_high_c <= state_b[TRK_ST_PLI+PLI_LOW_W+:PLI_HIGH_W];
      pli_carry_c <= 1'b0;
      cfg_c <= cfg_b;
      lock_c <= lock_b;
      bin_c <= bin_b;
      trans_c <= trans_b;
      err_p_c <= err_p_b;
      err_f_c <= err_f_b;
      den_c <= den_b;
      num_c <= num_b;
      amp_c <= amp_b;
    end

    case (ph)
      4'd1: recip_c <= seed_next;
      4'd5: recip_c <= newton_prod[29:14];
      4'd11: dll_c <= dll_next;
      default: ;
    endcase

    case (ph)
      4'd1: term_k1_c <= pll_on ? term_value : 64'd0;
      4'd2: term_k2_c <= pll_on ? term_value : 64'd0;
      4'd3: term_k3_c <= pll_on ? term_value : 64'd0;
      4'd4: term_kf1_c <= fll_on ? term_value : 64'd0;
      4'd5: term_kf2_c <= fll_on ? term_value : 64'd0;
      4'd6: power_c <= term_prod[31:0];
      4'd8: power_sq_c <= term_prod[31:0];
      4'd13: term_kd1_c <= term_value;
      4'd14: term_kd2_c <= term_value;
      default: ;
    endcase

    if (ph == TRK_PH_RES_ROT) begin
      pli_diff_c <= $signed({cordic_x[TRK_CORDIC_DW-1], cordic_x}) -
          $signed({pli_now[23], pli_now});
    end
    if (ph == 4'd14) begin
      pli_low_c   <= pli_low_sum[PLI_LOW_W-1:0];
      pli_carry_c <= pli_low_sum[PLI_LOW_W];
      pli_high_c  <= pli_high_c + pli_step[TRK_PLI_W-1:PLI_LOW_W];
    end
  end

endmodule
