module kg_trk_loop (
    clk,
    rst_n,
    ph,
    cn0_log2,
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
    power_sq_c,
    valid_d,
    chan_d,
    valid_e,
    chan_e,
    gen_e,
    tag_e,
    state_e,
    lock_e,
    bin_e,
    trans_e,
    win_end_e,
    carr_rate_e,
    code_rate_e,
    mean_power_e,
    carrier_power_next
);

  `include "kg_defs.vh"
  `include "kg_trk_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [3:0] ph;
  input wire [3:0] cn0_log2;
  input wire valid_c;
  input wire [KG_CH_W-1:0] chan_c;
  input wire [KG_CHGEN_W-1:0] gen_c;
  input wire [KG_EPOCH_TAG_W-1:0] tag_c;
  input wire [TRK_ST_W-1:0] state_c;
  input wire [TRK_CFG_W-1:0] cfg_c;
  input wire [4:0] lock_c;
  input wire [4:0] bin_c;
  input wire trans_c;
  input wire [63:0] term_k1_c;
  input wire [63:0] term_k2_c;
  input wire [63:0] term_k3_c;
  input wire [63:0] term_kf1_c;
  input wire [63:0] term_kf2_c;
  input wire [63:0] term_kd1_c;
  input wire [63:0] term_kd2_c;
  input wire [31:0] power_c;
  input wire [31:0] power_sq_c;
  output reg valid_d;
  output reg [KG_CH_W-1:0] chan_d;
  output reg valid_e;
  output reg [KG_CH_W-1:0] chan_e;
  output reg [KG_CHGEN_W-1:0] gen_e;
  output reg [KG_EPOCH_TAG_W-1:0] tag_e;
  output reg [TRK_ST_W-1:0] state_e;
  output reg [4:0] lock_e;
  output reg [4:0] bin_e;
  output reg trans_e;
  output reg win_end_e;
  output reg [31:0] carr_rate_e;
  output reg [31:0] code_rate_e;
  output reg [15:0] mean_power_e;
  output wire [15:0] carrier_power_next;

  // stage d: carrier and code accumulators, moment sums
  reg [KG_CHGEN_W-1:0] gen_d;
  reg [KG_EPOCH_TAG_W-1:0] tag_d;
  reg [TRK_ST_W-1:0] state_d;
  reg [TRK_CFG_W-1:0] cfg_d;
  reg [4:0] lock_d;
  reg [4:0] bin_d;
  reg trans_d;
  reg [63:0] term_k1_d;
  reg [63:0] term_k2_d;
  reg [63:0] term_kf1_d;
  reg [63:0] term_kf2_d;
  reg [63:0] term_kd1_d;
  reg [31:0] power_d;
  reg [31:0] power_sq_d;
  reg [31:0] carr_rate_d;
  reg [31:0] code_loop_d;
  reg signed [32:0] carr_delta_d;
  reg [31:0] carr_diff_d;
  reg [15:0] mean_power_d;
  reg [31:0] mean_quartic_d;
  reg win_end_d;
  reg [23:0] square_low_d;
  reg [23:0] square_high_d;
  reg [31:0] square_d;
  reg signed [33:0] zeta_d;

  wire first_d = (state_d[TRK_ST_WIN+:TRK_WIN_W] == {TRK_WIN_W{1'b0}});
  wire [TRK_WIN_W:0] win_next = {1'b0, state_d[TRK_ST_WIN+:TRK_WIN_W]} + 1'b1;
  wire [TRK_WIN_W:0] win_size = {{TRK_WIN_W{1'b0}}, 1'b1} << cn0_log2;
  wire [63:0] m2_base = first_d ? 64'd0 : {22'd0, state_d[TRK_ST_M2+:TRK_SUM_W]};
  wire [63:0] m4_base = first_d ? 64'd0 : {22'd0, state_d[TRK_ST_M4+:TRK_SUM_W]};
  wire [TRK_SUM_W-1:0] m2_mean = state_d[TRK_ST_M2+:TRK_SUM_W] >> (cn0_log2 + 5'd16);
  wire [TRK_SUM_W-1:0] m4_mean = state_d[TRK_ST_M4+:TRK_SUM_W] >> cn0_log2;

  // adder operands, chosen and registered in the cycle before each add, so that the adders
  // start from flops; a sum taken back is the one their output register is about to hold
  reg [63:0] carr_a;
  reg [63:0] carr_b;
  reg [63:0] code_a;
  reg [63:0] code_b;
  reg [63:0] carr_a_q;
  reg [63:0] carr_b_q;
  reg [63:0] code_a_q;
  reg [63:0] code_b_q;
  wire [63:0] carr_sum;
  wire [63:0] code_sum;
  wire [63:0] carr_sum_next;
  wire [63:0] code_sum_next;

  // phase flags a cycle ahead of the frame counter, which free-runs from 0 after reset; the
  // operand choices in front of the adders and multipliers read these instead of decoding
  // the counter
  (* keep *) reg [15:0] at;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at <= 16'd1;
    end else begin
      at <= {at[14:0], at[15]};
    end
  end

  always @(*) begin
    carr_a = carr_sum_next;
    carr_b = term_kf2_d;
    if (at[15]) begin
      carr_a = state_c[TRK_ST_C2+:64];
      carr_b = term_k3_c;
    end
    if (at[3]) begin
      carr_a = state_d[TRK_ST_C1+:64];
      carr_b = carr_sum_next;
    end
    if (at[5]) carr_b = term_k2_d;
    if (at[7]) carr_b = term_kf1_d;
    if (at[9]) carr_b = term_k1_d;
  end

  always @(*) begin
    code_a = code_sum_next;
    code_b = term_kd1_d;
    if (at[15]) begin
      code_a = state_c[TRK_ST_CD+:64];
      code_b = term_kd2_c;
    end
    if (at[3]) begin
      code_a = m2_base;
      code_b = {32'd0, power_d};
    end
    if (at[5]) begin
      code_a = m4_base;
      code_b = {32'd0, power_sq_d};
    end
  end

  always @(posedge clk) begin
    carr_a_q <= carr_a;
    carr_b_q <= carr_b;
    code_a_q <= code_a;
    code_b_q <= code_b;
  end

  kg_trk_add64 u_carr_add (
      .clk(clk),
      .a(carr_a_q),
      .b(carr_b_q),
      .sum(carr_sum),
      .sum_next(carr_sum_next)
  );

  kg_trk_add64 u_code_add (
      .clk(clk),
      .a(code_a_q),
      .b(code_b_q),
      .sum(code_sum),
      .sum_next(code_sum_next)
  );

  wire signed [32:0] carr_delta = $signed(
      {carr_rate_d[31], carr_rate_d}
  ) - $signed(
      {cfg_d[TRK_CFG_CARR_RATE+31], cfg_d[TRK_CFG_CARR_RATE+:32]}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d <= 1'b0;
      chan_d  <= {KG_CH_W{1'b0}};
    end else if (ph == TRK_PH_LAST) begin
      valid_d <= valid_c;
      chan_d  <= chan_c;
    end
  end

  always @(posedge clk) begin
    if (ph == TRK_PH_LAST) begin
      gen_d      <= gen_c;
      tag_d      <= tag_c;
      state_d    <= state_c;
      cfg_d      <= cfg_c;
      lock_d     <= lock_c;
      bin_d      <= bin_c;
      trans_d    <= trans_c;
      term_k1_d  <= term_k1_c;
      term_k2_d  <= term_k2_c;
      term_kf1_d <= term_kf1_c;
      term_kf2_d <= term_kf2_c;
      term_kd1_d <= term_kd1_c;
      power_d    <= power_c;
      power_sq_d <= power_sq_c;
    end
    case (ph)
      4'd2: state_d[TRK_ST_CD+:64] <= code_sum;
      4'd4: begin
        state_d[TRK_ST_C2+:64] <= carr_sum;
        code_loop_d <= code_sum[63:32];
      end
      4'd6: state_d[TRK_ST_M2+:TRK_SUM_W] <= code_sum[TRK_SUM_W-1:0];
      4'd7: mean_power_d <= m2_mean[15:0];
      4'd8: begin
        state_d[TRK_ST_M4+:TRK_SUM_W] <= code_sum[TRK_SUM_W-1:0];
        // square over phases 8 and 9, first read in phase 10
        square_low_d <= mean_power_d * mean_power_d[7:0];
        square_high_d <= mean_power_d * mean_power_d[15:8];
        win_end_d <= (win_next == win_size);
        state_d[TRK_ST_WIN+:TRK_WIN_W] <= (win_next == win_size) ? {TRK_WIN_W{1'b0}} :
            win_next[TRK_WIN_W-1:0];
      end
      4'd9: begin
        mean_quartic_d <= m4_mean[31:0];
        square_d <= {8'd0, square_low_d} + {square_high_d, 8'd0};
      end
      4'd10: begin
        state_d[TRK_ST_C1+:64] <= carr_sum;
        zeta_d <= $signed({1'b0, square_d, 1'b0}) - $signed({2'b00, mean_quartic_d});
      end
      4'd12: carr_rate_d <= carr_sum[63:32];
      // rate difference over phases 13 and 14, first read in phase 15
      4'd13: carr_delta_d <= carr_delta;
      4'd14: begin
        if (carr_delta_d > 33'sh0_7FFF_FFFF) begin
          carr_diff_d <= 32'h7FFF_FFFF;
        end else if (carr_delta_d < -33'sh0_8000_0000) begin
          carr_diff_d <= 32'h8000_0000;
        end else begin
          carr_diff_d <= carr_delta_d[31:0];
        end
      end
      default: ;
    endcase
  end

  // stage e: carrier aiding, code rate and the carrier power root
  reg [TRK_CFG_W-1:0] cfg_e;
  reg [31:0] code_loop_e;
  reg [31:0] carr_diff_e;
  reg signed [33:0] zeta_e;
  reg signed [25:0] aid_low;
  reg signed [25:0] aid_high;
  reg [31:0] part_ll;
  reg signed [33:0] part_hl;
  reg signed [33:0] part_hh;
  reg [31:0] code_partial_e;
  reg [17:0] root_rem;
  reg [15:0] root_e;

  // aiding partial products, operands registered in the cycle before each multiply
  wire [15:0] ratio_low_d = cfg_d[TRK_CFG_RATIO+:16];
  wire [31:0] ratio_e = cfg_e[TRK_CFG_RATIO+:32];
  reg signed [16:0] aid_a;
  reg signed [16:0] aid_b;
  always @(*) begin
    aid_a = {1'b0, carr_diff_d[15:0]};
    aid_b = {1'b0, ratio_low_d};
    if (at[0]) begin
      aid_a = {1'b0, carr_diff_e[15:0]};
      aid_b = {1'b0, ratio_e[31:16]};
    end
    if (at[1]) begin
      aid_a = {carr_diff_e[31], carr_diff_e[31:16]};
      aid_b = {1'b0, ratio_e[15:0]};
    end
    if (at[2]) begin
      aid_a = {carr_diff_e[31], carr_diff_e[31:16]};
      aid_b = {1'b0, ratio_e[31:16]};
    end
  end

  reg signed [16:0] aid_a_q;
  reg signed [16:0] aid_b_q;
  // two partial products, added up in the cycle that takes the product
  wire signed [25:0] aid_low_mul = aid_a_q * $signed({1'b0, aid_b_q[7:0]});
  wire signed [25:0] aid_high_mul = aid_a_q * $signed(aid_b_q[16:8]);
  wire signed [33:0] aid_prod = {{8{aid_low[25]}}, aid_low} + {aid_high, 8'd0};

  reg [63:0] aid_add_a;
  reg [63:0] aid_add_b;
  reg [63:0] aid_add_a_q;
  reg [63:0] aid_add_b_q;
  wire [63:0] aid_sum;
  wire [63:0] aid_sum_next;
  always @(*) begin
    aid_add_a = aid_sum_next;
    aid_add_b = {{30{part_hh[33]}}, part_hh} << 32;
    if (at[2]) begin
      aid_add_a = {32'd0, part_ll};
      aid_add_b = {16'd0, aid_prod[31:0], 16'd0};
    end
    if (at[4]) aid_add_b = {{14{part_hl[33]}}, part_hl, 16'd0};
  end

  always @(posedge clk) begin
    aid_add_a_q <= aid_add_a;
    aid_add_b_q <= aid_add_b;
  end

  kg_trk_add64 u_aid_add (
      .clk(clk),
      .a(aid_add_a_q),
      .b(aid_add_b_q),
      .sum(aid_sum),
      .sum_next(aid_sum_next)
  );

  // digit-by-digit square root of the clamped moment difference
  wire [31:0] zeta_clamped = zeta_e[33] ? 32'd0 : (zeta_e[32] ? 32'hFFFF_FFFF : zeta_e[31:0]);
  wire [4:0] root_digit = 5'd15 - {1'b0, ph};
  wire [1:0] root_pair = zeta_clamped[{root_digit[3:0], 1'b0}+:2];
  wire [17:0] root_rem_in = (ph == 4'd0) ? 18'd0 : root_rem;
  wire [15:0] root_in = (ph == 4'd0) ? 16'd0 : root_e;
  wire [19:0] root_trial_rem = {root_rem_in, root_pair};
  wire [19:0] root_trial = {2'b00, root_in, 2'b01};
  wire root_take = (root_trial_rem >= root_trial);
  wire [17:0] root_rem_next = root_take ? root_trial_rem[17:0] - root_trial[17:0] :
      root_trial_rem[17:0];
  wire [15:0] root_next = {root_in[14:0], root_take};

  assign carrier_power_next = root_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e <= 1'b0;
      chan_e  <= {KG_CH_W{1'b0}};
    end else if (ph == TRK_PH_LAST) begin
      valid_e <= valid_d;
      chan_e  <= chan_d;
    end
  end

  always @(posedge clk) begin
    aid_a_q  <= aid_a;
    aid_b_q  <= aid_b;
    aid_low  <= aid_low_mul;
    aid_high <= aid_high_mul;
    if (ph == TRK_PH_LAST) begin
      gen_e        <= gen_d;
      tag_e        <= tag_d;
      state_e      <= state_d;
      cfg_e        <= cfg_d;
      lock_e       <= lock_d;
      bin_e        <= bin_d;
      trans_e      <= trans_d;
      win_end_e    <= win_end_d;
      carr_rate_e  <= carr_rate_d;
      code_loop_e  <= code_loop_d;
      carr_diff_e  <= carr_diff_d;
      zeta_e       <= zeta_d;
      mean_power_e <= mean_power_d;
    end
    case (ph)
      4'd1: part_ll <= aid_prod[31:0];
      4'd3: part_hl <= aid_prod;
      4'd4: part_hh <= aid_prod;
      4'd9: code_partial_e <= cfg_e[TRK_CFG_CODE_RATE+:32] + aid_sum[63:32];
      4'd10: code_rate_e <= code_partial_e + code_loop_e;
      default: ;
    endcase
    root_rem <= root_rem_next;
    root_e   <= root_next;
  end

endmodule
