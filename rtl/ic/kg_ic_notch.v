module kg_ic_notch (
    clk,
    rst_n,
    band_rst,
    enable,
    freeze,
    bypass,
    pole,
    step,
    engage_level,
    release_level,
    hold,
    settle,
    engage_allowed,
    in_valid,
    in_i,
    in_q,
    in_flags,
    in_count,
    pass_i,
    pass_q,
    floor_sum,
    out_valid,
    out_i,
    out_q,
    out_flags,
    out_count,
    shadow_i,
    shadow_q,
    engaged,
    settling,
    count,
    depth,
    coef_valid,
    coef_i,
    coef_q,
    evt_engage,
    evt_release
);

  `include "kg_defs.vh"

  localparam integer CTRL_W = 4;
  localparam integer LEVEL_W = 10;
  localparam integer COUNT_W = 16;
  localparam integer SETTLE_W = 20;
  localparam integer Y_W = 15;
  localparam integer U_W = 16;
  localparam integer Z_W = 25;
  localparam integer Z_DROP = 7;
  localparam integer W_W = Z_W - Z_DROP;
  localparam integer P_W = 35;
  localparam integer P_FRAC = 17;
  localparam integer R_W = P_W - P_FRAC;
  localparam integer G_W = Y_W + U_W + 1;
  localparam integer T_W = R_W + 1;
  localparam integer G_UP = 17;
  localparam integer G_WIDE_W = G_W + G_UP;
  localparam integer DELTA_W = 28;
  localparam integer Z_LOW_W = 13;
  localparam integer Z_HIGH_W = DELTA_W + 1 - Z_LOW_W;
  localparam integer SHIFT_W = 6;
  localparam integer N_W = 20;
  localparam integer N_SHIFT = 4;
  localparam integer LEAD_W = 5;
  localparam integer A_W = 25;
  localparam integer F_W = 19;
  localparam integer A_SHIFT = 10;
  localparam integer LG_W = 9;
  localparam integer MANT_W = 4;
  localparam [LEAD_W-1:0] LEAD_MIN = 6;

  localparam [LEVEL_W-1:0] DEPTH_NONE = {1'b1, {(LEVEL_W - 1) {1'b0}}};
  localparam signed [Y_W-1:0] OUT_MAX = 127;
  localparam signed [Y_W-1:0] OUT_MIN = -127;
  localparam signed [T_W-1:0] U_MAX = (1 << (U_W - 1)) - 1;
  localparam signed [T_W-1:0] U_MIN = -(1 << (U_W - 1));
  localparam signed [Z_HIGH_W-1:0] Z_HIGH_MAX = (1 << (Z_W - Z_LOW_W)) - 1;
  localparam signed [Z_HIGH_W-1:0] Z_HIGH_MIN = -(1 << (Z_W - Z_LOW_W));
  localparam [Z_W-1:0] Z_MAX = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam [Z_W-1:0] Z_MIN = {1'b1, {(Z_W - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire band_rst;
  input wire enable;
  input wire freeze;
  input wire bypass;
  input wire [CTRL_W-1:0] pole;
  input wire [CTRL_W-1:0] step;
  input wire [LEVEL_W-1:0] engage_level;
  input wire [LEVEL_W-1:0] release_level;
  input wire [COUNT_W-1:0] hold;
  input wire [SETTLE_W-1:0] settle;
  input wire engage_allowed;
  input wire in_valid;
  input wire [KG_SMP_W-1:0] in_i;
  input wire [KG_SMP_W-1:0] in_q;
  input wire [KG_FLAG_W-1:0] in_flags;
  input wire [KG_CNT_W-1:0] in_count;
  input wire [KG_SMP_W-1:0] pass_i;
  input wire [KG_SMP_W-1:0] pass_q;
  input wire [F_W-1:0] floor_sum;
  output reg out_valid;
  output reg [KG_SMP_W-1:0] out_i;
  output reg [KG_SMP_W-1:0] out_q;
  output reg [KG_FLAG_W-1:0] out_flags;
  output reg [KG_CNT_W-1:0] out_count;
  output reg [KG_SMP_W-1:0] shadow_i;
  output reg [KG_SMP_W-1:0] shadow_q;
  output reg engaged;
  output wire settling;
  output reg [COUNT_W-1:0] count;
  output reg [LEVEL_W-1:0] depth;
  output reg coef_valid;
  output wire [W_W-1:0] coef_i;
  output wire [W_W-1:0] coef_q;
  output reg evt_engage;
  output reg evt_release;

  function [LEAD_W-1:0] lead_one;
    input [A_W-1:0] value;
    integer b;
    begin
      lead_one = {LEAD_W{1'b0}};
      for (b = 1; b < A_W; b = b + 1) if (value[b]) lead_one = b[LEAD_W-1:0];
    end
  endfunction

  // 16 m plus the four bits below the leading one m
  function [LG_W-1:0] magnitude_log;
    input [A_W-1:0] value;
    reg [LEAD_W-1:0] lead;
    reg [A_W+MANT_W-1:0] wide;
    begin
      lead = lead_one(value);
      wide = {value, {MANT_W{1'b0}}} >> lead;
      magnitude_log = (value == {A_W{1'b0}}) ? {LG_W{1'b0}} : {lead, wide[MANT_W-1:0]};
    end
  endfunction

  reg signed [Z_W-1:0] z_i_q;
  reg signed [Z_W-1:0] z_q_q;
  reg signed [U_W-1:0] u_i_q;
  reg signed [U_W-1:0] u_q_q;
  reg [N_W-1:0] norm_q;
  reg [A_W-1:0] removed_q;
  reg [SETTLE_W-1:0] settle_q;
  wire [P_W-1:0] p_i_sum;
  wire [P_W-1:0] p_q_sum;
  wire signed [P_W-1:0] p_i = p_i_sum;
  wire signed [P_W-1:0] p_q = p_q_sum;

  // the control word as it stood in the cycle before a sample reaches the notch
  reg enable_q;
  reg freeze_q;
  reg bypass_q;
  reg [CTRL_W-1:0] step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      freeze_q <= 1'b0;
      bypass_q <= 1'b0;
      step_q   <= {CTRL_W{1'b0}};
    end else begin
      enable_q <= enable;
      freeze_q <= freeze;
      bypass_q <= bypass;
      step_q   <= step;
    end
  end

  wire clear = band_rst | ~enable_q;

  assign settling = (settle_q != {SETTLE_W{1'b0}});

  // stage h: filter terms of the next sample, kept up to date with the pole in every cycle;
  // the pole arrives clamped to 3 to 10
  wire signed [R_W-1:0] r_i = p_i[P_W-1:P_FRAC];
  wire signed [R_W-1:0] r_q = p_q[P_W-1:P_FRAC];
  wire signed [R_W-1:0] d_i_full = r_i >>> pole;
  wire signed [R_W-1:0] d_q_full = r_q >>> pole;
  wire signed [T_W-1:0] r_i_wide = {r_i[R_W-1], r_i};
  wire signed [T_W-1:0] r_q_wide = {r_q[R_W-1], r_q};
  wire signed [T_W-1:0] t_i = r_i_wide - {{(T_W - Y_W) {d_i_full[Y_W-1]}}, d_i_full[Y_W-1:0]};
  wire signed [T_W-1:0] t_q = r_q_wide - {{(T_W - Y_W) {d_q_full[Y_W-1]}}, d_q_full[Y_W-1:0]};
  wire [2*(R_W-Y_W)-1:0] unused_shift = {d_i_full[R_W-1:Y_W], d_q_full[R_W-1:Y_W]};
  wire [2*P_FRAC-1:0] unused_fraction = {p_i[P_FRAC-1:0], p_q[P_FRAC-1:0]};

  reg signed [Y_W-1:0] h_d_i;
  reg signed [Y_W-1:0] h_d_q;
  reg signed [T_W-1:0] h_t_i;
  reg signed [T_W-1:0] h_t_q;
  reg signed [U_W-1:0] h_r_i;
  reg signed [U_W-1:0] h_r_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_d_i <= {Y_W{1'b0}};
      h_d_q <= {Y_W{1'b0}};
      h_t_i <= {T_W{1'b0}};
      h_t_q <= {T_W{1'b0}};
      h_r_i <= {U_W{1'b0}};
      h_r_q <= {U_W{1'b0}};
    end else if (clear) begin
      h_d_i <= {Y_W{1'b0}};
      h_d_q <= {Y_W{1'b0}};
      h_t_i <= {T_W{1'b0}};
      h_t_q <= {T_W{1'b0}};
      h_r_i <= {U_W{1'b0}};
      h_r_q <= {U_W{1'b0}};
    end else begin
      h_d_i <= d_i_full[Y_W-1:0];
      h_d_q <= d_q_full[Y_W-1:0];
      h_t_i <= t_i;
      h_t_q <= t_q;
      h_r_i <= (r_i_wide > U_MAX) ? U_MAX[U_W-1:0] : (r_i_wide < U_MIN) ? U_MIN[U_W-1:0] :
          r_i[U_W-1:0];
      h_r_q <= (r_q_wide > U_MAX) ? U_MAX[U_W-1:0] : (r_q_wide < U_MIN) ? U_MIN[U_W-1:0] :
          r_q[U_W-1:0];
    end
  end

  // stage a: filter output and the next filter state
  wire signed [Y_W-1:0] x_i = {{(Y_W - KG_SMP_W) {in_i[KG_SMP_W-1]}}, in_i};
  wire signed [Y_W-1:0] x_q = {{(Y_W - KG_SMP_W) {in_q[KG_SMP_W-1]}}, in_q};
  wire signed [Y_W-1:0] y_i = x_i - h_d_i;
  wire signed [Y_W-1:0] y_q = x_q - h_d_q;
  wire empty = in_flags[KG_FLAG_GAP] | in_flags[KG_FLAG_BLANK];
  wire held = empty | in_flags[KG_FLAG_SAT];
  wire signed [T_W-1:0] v_i_sum = {{(T_W - KG_SMP_W) {in_i[KG_SMP_W-1]}}, in_i} + h_t_i;
  wire signed [T_W-1:0] v_q_sum = {{(T_W - KG_SMP_W) {in_q[KG_SMP_W-1]}}, in_q} + h_t_q;
  wire signed [U_W-1:0] v_i_clamp = (v_i_sum > U_MAX) ? U_MAX[U_W-1:0] :
      (v_i_sum < U_MIN) ? U_MIN[U_W-1:0] : v_i_sum[U_W-1:0];
  wire signed [U_W-1:0] v_q_clamp = (v_q_sum > U_MAX) ? U_MAX[U_W-1:0] :
      (v_q_sum < U_MIN) ? U_MIN[U_W-1:0] : v_q_sum[U_W-1:0];
  wire signed [U_W-1:0] v_i = held ? h_r_i : v_i_clamp;
  wire signed [U_W-1:0] v_q = held ? h_r_q : v_q_clamp;
  wire signed [Y_W-1:0] y_i_clamp = (y_i > OUT_MAX) ? OUT_MAX : (y_i < OUT_MIN) ? OUT_MIN : y_i;
  wire signed [Y_W-1:0] y_q_clamp = (y_q > OUT_MAX) ? OUT_MAX : (y_q < OUT_MIN) ? OUT_MIN : y_q;
  // a saturated sample holds the adaptation but still loses the estimate of the tone
  wire shadowed = enable_q & ~bypass_q & ~empty;
  wire applied = shadowed & engaged;
  wire [2*(Y_W-KG_SMP_W)-1:0] unused_clamp = {y_i_clamp[Y_W-1:KG_SMP_W], y_q_clamp[Y_W-1:KG_SMP_W]};

  // applied output: the pass sample less this notch's estimate
  wire signed [Y_W-1:0] o_i = {{(Y_W - KG_SMP_W) {pass_i[KG_SMP_W-1]}}, pass_i} - h_d_i;
  wire signed [Y_W-1:0] o_q = {{(Y_W - KG_SMP_W) {pass_q[KG_SMP_W-1]}}, pass_q} - h_d_q;
  wire signed [Y_W-1:0] o_i_clamp = (o_i > OUT_MAX) ? OUT_MAX : (o_i < OUT_MIN) ? OUT_MIN : o_i;
  wire signed [Y_W-1:0] o_q_clamp = (o_q > OUT_MAX) ? OUT_MAX : (o_q < OUT_MIN) ? OUT_MIN : o_q;
  wire [2*(Y_W-KG_SMP_W)-1:0] unused_pass = {o_i_clamp[Y_W-1:KG_SMP_W], o_q_clamp[Y_W-1:KG_SMP_W]};

  reg a_valid;
  reg a_update;
  reg [CTRL_W-1:0] a_step;
  reg signed [Y_W-1:0] a_y_i;
  reg signed [Y_W-1:0] a_y_q;
  reg signed [U_W-1:0] a_v_i;
  reg signed [U_W-1:0] a_v_q;
  reg [U_W-1:0] a_v_ii;
  reg [U_W-1:0] a_v_qi;
  reg [U_W-1:0] a_v_qq;
  reg [U_W-1:0] a_v_iq;
  reg signed [Y_W-1:0] a_d_i;
  reg signed [Y_W-1:0] a_d_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_i     <= {KG_SMP_W{1'b0}};
      out_q     <= {KG_SMP_W{1'b0}};
      out_flags <= {KG_FLAG_W{1'b0}};
      out_count <= {KG_CNT_W{1'b0}};
      shadow_i  <= {KG_SMP_W{1'b0}};
      shadow_q  <= {KG_SMP_W{1'b0}};
      a_valid   <= 1'b0;
      a_update  <= 1'b0;
      a_step    <= {CTRL_W{1'b0}};
      a_y_i     <= {Y_W{1'b0}};
      a_y_q     <= {Y_W{1'b0}};
      a_v_i     <= {U_W{1'b0}};
      a_v_q     <= {U_W{1'b0}};
      a_v_ii    <= {U_W{1'b0}};
      a_v_qi    <= {U_W{1'b0}};
      a_v_qq    <= {U_W{1'b0}};
      a_v_iq    <= {U_W{1'b0}};
      a_d_i     <= {Y_W{1'b0}};
      a_d_q     <= {Y_W{1'b0}};
    end else begin
      out_valid <= in_valid & ~band_rst;
      a_valid   <= in_valid & ~clear;
      if (in_valid) begin
        out_i                     <= applied ? o_i_clamp[KG_SMP_W-1:0] : pass_i;
        out_q                     <= applied ? o_q_clamp[KG_SMP_W-1:0] : pass_q;
        out_flags                 <= in_flags;
        out_flags[KG_FLAG_SETTLE] <= in_flags[KG_FLAG_SETTLE] | (enable_q & settling);
        out_count                 <= in_count;
        shadow_i                  <= shadowed ? y_i_clamp[KG_SMP_W-1:0] : in_i;
        shadow_q                  <= shadowed ? y_q_clamp[KG_SMP_W-1:0] : in_q;
        a_update                  <= ~held & ~freeze_q;
        a_step                    <= step_q;
        a_y_i                     <= y_i;
        a_y_q                     <= y_q;
        a_v_i                     <= v_i;
        a_v_q                     <= v_q;
        a_v_ii                    <= v_i;
        a_v_qi                    <= v_i;
        a_v_qq                    <= v_q;
        a_v_iq                    <= v_q;
        a_d_i                     <= h_d_i;
        a_d_q                     <= h_d_q;
      end
    end
  end

  // settle count steps with every sample
  wire engage_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle_q <= {SETTLE_W{1'b0}};
    else if (clear) settle_q <= {SETTLE_W{1'b0}};
    else if (engage_now) settle_q <= settle;
    else if (in_valid & settling) settle_q <= settle_q - 1'b1;
  end

  // stage b: magnitudes, step normalization and filter state
  // the coefficient and the filter state have a copy for each product they enter, to keep
  // the fanout of each register low
  reg signed [W_W-1:0] w_ii;
  reg signed [W_W-1:0] w_iq;
  reg signed [W_W-1:0] w_qq;
  reg signed [W_W-1:0] w_qi;

  wire [LEAD_W-1:0] norm_lead = lead_one({{(A_W - N_W) {1'b0}}, norm_q});
  wire [LEAD_W-1:0] norm_used = (norm_lead < LEAD_MIN) ? LEAD_MIN : norm_lead;
  wire d_i_neg = a_d_i[Y_W-1];
  wire d_q_neg = a_d_q[Y_W-1];
  wire [Y_W:0] d_mag = {1'b0, a_d_i ^ {Y_W{d_i_neg}}} + {1'b0, a_d_q ^ {Y_W{d_q_neg}}} +
      {{Y_W{1'b0}}, d_i_neg} + {{Y_W{1'b0}}, d_q_neg};

  reg b_valid;
  reg b_update;
  reg [SHIFT_W-1:0] b_shift;
  reg [Y_W:0] b_d_mag;
  reg [U_W-1:0] b_v_abs_i;
  reg [U_W-1:0] b_v_abs_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid   <= 1'b0;
      b_update  <= 1'b0;
      b_shift   <= {SHIFT_W{1'b0}};
      b_d_mag   <= {(Y_W + 1) {1'b0}};
      b_v_abs_i <= {U_W{1'b0}};
      b_v_abs_q <= {U_W{1'b0}};
    end else begin
      b_valid <= a_valid & ~clear;
      if (a_valid) begin
        b_update  <= a_update;
        b_shift   <= {{(SHIFT_W - CTRL_W) {1'b0}}, a_step} + {norm_used, 1'b0} - 6'd12;
        b_d_mag   <= d_mag;
        b_v_abs_i <= a_v_i[U_W-1] ? -a_v_i : a_v_i;
        b_v_abs_q <= a_v_q[U_W-1] ? -a_v_q : a_v_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_i_q <= {U_W{1'b0}};
      u_q_q <= {U_W{1'b0}};
    end else if (clear) begin
      u_i_q <= {U_W{1'b0}};
      u_q_q <= {U_W{1'b0}};
    end else if (a_valid) begin
      u_i_q <= a_v_i;
      u_q_q <= a_v_q;
    end
  end

  // products and their sums
  wire g_valid;
  wire [G_W-1:0] g_i_sum;
  wire [G_W-1:0] g_q_sum;

  kg_ic_products u_products (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(a_valid),
      .y_i(a_y_i),
      .y_q(a_y_q),
      .u_i(u_i_q),
      .u_q(u_q_q),
      .v_ii(a_v_ii),
      .v_qi(a_v_qi),
      .v_qq(a_v_qq),
      .v_iq(a_v_iq),
      .w_ii(w_ii),
      .w_iq(w_iq),
      .w_qq(w_qq),
      .w_qi(w_qi),
      .g_valid(g_valid),
      .g_i(g_i_sum),
      .g_q(g_q_sum),
      .p_i(p_i_sum),
      .p_q(p_q_sum)
  );

  // stage c1: magnitude averages
  reg c1_valid;
  reg c1_update;
  reg [SHIFT_W-1:0] c1_shift;
  reg [U_W-1:0] c1_v_max;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_valid  <= 1'b0;
      c1_update <= 1'b0;
      c1_shift  <= {SHIFT_W{1'b0}};
      c1_v_max  <= {U_W{1'b0}};
    end else begin
      c1_valid <= b_valid & ~clear;
      if (b_valid) begin
        c1_update <= b_update;
        c1_shift  <= b_shift;
        c1_v_max  <= (b_v_abs_i > b_v_abs_q) ? b_v_abs_i : b_v_abs_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      removed_q <= {A_W{1'b0}};
    end else if (clear) begin
      removed_q <= {A_W{1'b0}};
    end else if (b_valid & b_update) begin
      removed_q <= removed_q - (removed_q >> A_SHIFT) + {{(A_W - Y_W - 1) {1'b0}}, b_d_mag};
    end
  end

  // stage c2: step normalization average and magnitude logarithms; the floor after this
  // sample has reached floor_sum by the c1 cycle of either notch
  reg c2_valid;
  reg c2_update;
  reg [SHIFT_W-1:0] c2_shift;
  reg [LG_W-1:0] c2_lg_removed;
  reg [LG_W-1:0] c2_lg_floor;
  reg c2_none_removed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_valid <= 1'b0;
      c2_update <= 1'b0;
      c2_shift <= {SHIFT_W{1'b0}};
      c2_lg_removed <= {LG_W{1'b0}};
      c2_lg_floor <= {LG_W{1'b0}};
      c2_none_removed <= 1'b0;
    end else begin
      c2_valid <= c1_valid & ~clear;
      if (c1_valid) begin
        c2_update <= c1_update;
        c2_shift <= c1_shift;
        c2_lg_removed <= magnitude_log(removed_q);
        c2_lg_floor <= magnitude_log({{(A_W - F_W) {1'b0}}, floor_sum});
        c2_none_removed <= (removed_q == {A_W{1'b0}});
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) norm_q <= {N_W{1'b0}};
    else if (clear) norm_q <= {N_W{1'b0}};
    else if (c1_valid & c1_update) begin
      norm_q <= norm_q - (norm_q >> N_SHIFT) + {{(N_W - U_W) {1'b0}}, c1_v_max};
    end
  end

  // stage d: normalized step, saturated where the coefficient would clamp anyway
  wire signed [G_W-1:0] g_i = g_i_sum;
  wire signed [G_W-1:0] g_q = g_q_sum;
  wire signed [G_WIDE_W-1:0] g_i_up = {g_i, {G_UP{1'b0}}};
  wire signed [G_WIDE_W-1:0] g_q_up = {g_q, {G_UP{1'b0}}};
  wire signed [G_WIDE_W-1:0] g_i_wide = g_i_up >>> c2_shift;
  wire signed [G_WIDE_W-1:0] g_q_wide = g_q_up >>> c2_shift;
  wire g_i_fits = (g_i_wide[G_WIDE_W-1:DELTA_W-1] == {(G_WIDE_W - DELTA_W + 1) {1'b0}}) |
      (g_i_wide[G_WIDE_W-1:DELTA_W-1] == {(G_WIDE_W - DELTA_W + 1) {1'b1}});
  wire g_q_fits = (g_q_wide[G_WIDE_W-1:DELTA_W-1] == {(G_WIDE_W - DELTA_W + 1) {1'b0}}) |
      (g_q_wide[G_WIDE_W-1:DELTA_W-1] == {(G_WIDE_W - DELTA_W + 1) {1'b1}});
  wire [DELTA_W-1:0] delta_top = {1'b0, {(DELTA_W - 1) {1'b1}}};
  wire [DELTA_W-1:0] delta_bottom = {1'b1, {(DELTA_W - 1) {1'b0}}};
  wire signed [LEVEL_W:0] depth_diff = {2'b00, c2_lg_removed} - {2'b00, c2_lg_floor};
  wire unused_depth_sign = depth_diff[LEVEL_W];

  reg d_valid;
  reg d_update;
  reg signed [DELTA_W-1:0] d_delta_i;
  reg signed [DELTA_W-1:0] d_delta_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid   <= 1'b0;
      d_update  <= 1'b0;
      d_delta_i <= {DELTA_W{1'b0}};
      d_delta_q <= {DELTA_W{1'b0}};
    end else begin
      d_valid <= g_valid & ~clear;
      if (g_valid) begin
        d_update <= c2_update;
        d_delta_i <= g_i_fits ? g_i_wide[DELTA_W-1:0] :
            (g_i_wide[G_WIDE_W-1] ? delta_bottom : delta_top);
        d_delta_q <= g_q_fits ? g_q_wide[DELTA_W-1:0] :
            (g_q_wide[G_WIDE_W-1] ? delta_bottom : delta_top);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) depth <= {LEVEL_W{1'b0}};
    else if (clear) depth <= {LEVEL_W{1'b0}};
    else if (c2_valid & c2_update) depth <= c2_none_removed ? DEPTH_NONE : depth_diff[LEVEL_W-1:0];
  end

  // stage e1: hysteresis, and the low half of the coefficient sum {Z, 1} + delta
  wire e_step = d_valid & d_update & ~clear;
  wire signed [LEVEL_W-1:0] depth_now = depth;
  wire signed [LEVEL_W-1:0] engage_signed = engage_level;
  wire signed [LEVEL_W-1:0] release_signed = release_level;
  wire deep = (depth_now >= engage_signed) & engage_allowed;
  wire shallow = depth_now < release_signed;
  wire [COUNT_W-1:0] count_next = count + 1'b1;
  wire [COUNT_W-1:0] hold_used = (hold == {COUNT_W{1'b0}}) ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : hold;
  wire hold_reached = (count_next >= hold_used);
  wire release_now = e_step & engaged & shallow & hold_reached;

  assign engage_now = e_step & ~engaged & deep & hold_reached;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engaged     <= 1'b0;
      count       <= {COUNT_W{1'b0}};
      evt_engage  <= 1'b0;
      evt_release <= 1'b0;
    end else begin
      evt_engage  <= engage_now;
      evt_release <= release_now;
      if (clear) begin
        engaged <= 1'b0;
        count   <= {COUNT_W{1'b0}};
      end else if (e_step) begin
        if (engage_now) begin
          engaged <= 1'b1;
          count   <= {COUNT_W{1'b0}};
        end else if (release_now) begin
          engaged <= 1'b0;
          count   <= {COUNT_W{1'b0}};
        end else if (engaged ? shallow : deep) begin
          count <= count_next;
        end else begin
          count <= {COUNT_W{1'b0}};
        end
      end
    end
  end

  reg e_valid;
  reg e_update;
  reg [Z_LOW_W:0] e_low_i;
  reg [Z_LOW_W:0] e_low_q;
  reg signed [Z_HIGH_W-1:0] e_z_high_i;
  reg signed [Z_HIGH_W-1:0] e_z_high_q;
  reg signed [Z_HIGH_W-1:0] e_delta_high_i;
  reg signed [Z_HIGH_W-1:0] e_delta_high_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid        <= 1'b0;
      e_update       <= 1'b0;
      e_low_i        <= {(Z_LOW_W + 1) {1'b0}};
      e_low_q        <= {(Z_LOW_W + 1) {1'b0}};
      e_z_high_i     <= {Z_HIGH_W{1'b0}};
      e_z_high_q     <= {Z_HIGH_W{1'b0}};
      e_delta_high_i <= {Z_HIGH_W{1'b0}};
      e_delta_high_q <= {Z_HIGH_W{1'b0}};
    end else begin
      e_valid <= d_valid & ~clear;
      if (d_valid) begin
        e_update <= d_update;
        e_low_i <= {1'b0, z_i_q[Z_LOW_W-2:0], 1'b1} + {1'b0, d_delta_i[Z_LOW_W-1:0]};
        e_low_q <= {1'b0, z_q_q[Z_LOW_W-2:0], 1'b1} + {1'b0, d_delta_q[Z_LOW_W-1:0]};
        e_z_high_i <= {{(Z_HIGH_W - Z_W + Z_LOW_W - 1) {z_i_q[Z_W-1]}}, z_i_q[Z_W-1:Z_LOW_W-1]};
        e_z_high_q <= {{(Z_HIGH_W - Z_W + Z_LOW_W - 1) {z_q_q[Z_W-1]}}, z_q_q[Z_W-1:Z_LOW_W-1]};
        e_delta_high_i <= {d_delta_i[DELTA_W-1], d_delta_i[DELTA_W-1:Z_LOW_W]};
        e_delta_high_q <= {d_delta_q[DELTA_W-1], d_delta_q[DELTA_W-1:Z_LOW_W]};
      end
    end
  end

  // stage e2: high half, halved (rounding the step half up) and clamped
  wire signed [Z_HIGH_W-1:0] z_i_high = e_z_high_i + e_delta_high_i +
      {{(Z_HIGH_W - 1) {1'b0}}, e_low_i[Z_LOW_W]};
  wire signed [Z_HIGH_W-1:0] z_q_high = e_z_high_q + e_delta_high_q +
      {{(Z_HIGH_W - 1) {1'b0}}, e_low_q[Z_LOW_W]};
  wire [Z_W-1:0] z_i_next = {z_i_high[Z_W-Z_LOW_W:0], e_low_i[Z_LOW_W-1:1]};
  wire [Z_W-1:0] z_q_next = {z_q_high[Z_W-Z_LOW_W:0], e_low_q[Z_LOW_W-1:1]};
  wire [1:0] unused_round = {e_low_i[0], e_low_q[0]};

  wire [Z_W-1:0] z_i_clamp = (z_i_high > Z_HIGH_MAX) ? Z_MAX :
      (z_i_high < Z_HIGH_MIN) ? Z_MIN : z_i_next;
  wire [Z_W-1:0] z_q_clamp = (z_q_high > Z_HIGH_MAX) ? Z_MAX :
      (z_q_high < Z_HIGH_MIN) ? Z_MIN : z_q_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_i_q <= {Z_W{1'b0}};
      z_q_q <= {Z_W{1'b0}};
      w_ii  <= {W_W{1'b0}};
      w_iq  <= {W_W{1'b0}};
      w_qq  <= {W_W{1'b0}};
      w_qi  <= {W_W{1'b0}};
    end else if (clear) begin
      z_i_q <= {Z_W{1'b0}};
      z_q_q <= {Z_W{1'b0}};
      w_ii  <= {W_W{1'b0}};
      w_iq  <= {W_W{1'b0}};
      w_qq  <= {W_W{1'b0}};
      w_qi  <= {W_W{1'b0}};
    end else if (e_valid & e_update) begin
      z_i_q <= z_i_clamp;
      z_q_q <= z_q_clamp;
      w_ii  <= z_i_clamp[Z_W-1:Z_DROP];
      w_iq  <= z_i_clamp[Z_W-1:Z_DROP];
      w_qq  <= z_q_clamp[Z_W-1:Z_DROP];
      w_qi  <= z_q_clamp[Z_W-1:Z_DROP];
    end
  end

  // the coefficient report follows every sample, held or not
  assign coef_i = z_i_q[Z_W-1:Z_DROP];
  assign coef_q = z_q_q[Z_W-1:Z_DROP];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) coef_valid <= 1'b0;
    else coef_valid <= e_valid & ~clear;
  end

endmodule
