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
    out_valid,
    out_i,
    out_q,
    out_flags,
    out_count,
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
  localparam integer HALF_W = 8;
  localparam integer G_PART_W = Y_W + HALF_W;
  localparam integer G_W = Y_W + U_W + 1;
  localparam integer P_PART_W = W_W + HALF_W;
  localparam integer T_W = R_W + 1;
  localparam integer G_UP = 17;
  localparam integer G_WIDE_W = G_W + G_UP;
  localparam integer DELTA_W = 28;
  localparam integer ZSUM_W = DELTA_W + 1;
  localparam integer SHIFT_W = 6;
  localparam integer N_W = 20;
  localparam integer N_SHIFT = 4;
  localparam integer LEAD_W = 5;
  localparam integer AIN_W = 19;
  localparam integer AOUT_W = 25;
  localparam integer A_SHIFT = 10;
  localparam integer LG_W = 9;
  localparam integer MANT_W = 4;
  localparam [CTRL_W-1:0] POLE_MIN = 3;
  localparam [CTRL_W-1:0] POLE_MAX = 10;
  localparam [LEAD_W-1:0] LEAD_MIN = 6;

  localparam signed [Y_W-1:0] OUT_MAX = 127;
  localparam signed [Y_W-1:0] OUT_MIN = -127;
  localparam signed [T_W-1:0] U_MAX = (1 << (U_W - 1)) - 1;
  localparam signed [T_W-1:0] U_MIN = -(1 << (U_W - 1));
  localparam signed [ZSUM_W-2:0] Z_MAX = (1 << (Z_W - 1)) - 1;
  localparam signed [ZSUM_W-2:0] Z_MIN = -(1 << (Z_W - 1));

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
  output reg out_valid;
  output reg [KG_SMP_W-1:0] out_i;
  output reg [KG_SMP_W-1:0] out_q;
  output reg [KG_FLAG_W-1:0] out_flags;
  output reg [KG_CNT_W-1:0] out_count;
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
    input [AOUT_W-1:0] value;
    integer b;
    begin
      lead_one = {LEAD_W{1'b0}};
      for (b = 1; b < AOUT_W; b = b + 1) if (value[b]) lead_one = b[LEAD_W-1:0];
    end
  endfunction

  // 16 m plus the four bits below the leading one m
  function [LG_W-1:0] magnitude_log;
    input [AOUT_W-1:0] value;
    reg [LEAD_W-1:0] lead;
    reg [AOUT_W+MANT_W-1:0] wide;
    begin
      lead = lead_one(value);
      wide = {value, {MANT_W{1'b0}}} >> lead;
      magnitude_log = (value == {AOUT_W{1'b0}}) ? {LG_W{1'b0}} : {lead, wide[MANT_W-1:0]};
    end
  endfunction

  reg signed [Z_W-1:0] z_i_q;
  reg signed [Z_W-1:0] z_q_q;
  reg signed [U_W-1:0] u_i_q;
  reg signed [U_W-1:0] u_q_q;
  reg [N_W-1:0] norm_q;
  reg [AIN_W-1:0] a_in_q;
  reg [AOUT_W-1:0] a_out_q;
  reg [SETTLE_W-1:0] settle_q;
  reg signed [P_W-1:0] p_i_q;
  reg signed [P_W-1:0] p_q_q;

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

  // stage h: filter terms of the next sample, kept up to date with the pole in every cycle
  wire [CTRL_W-1:0] pole_used = (pole < POLE_MIN) ? POLE_MIN : (pole > POLE_MAX) ? POLE_MAX : pole;
  wire [SHIFT_W-1:0] pole_shift = P_FRAC[SHIFT_W-1:0] + {{(SHIFT_W - CTRL_W) {1'b0}}, pole_used};
  wire signed [P_W-1:0] d_i_full = p_i_q >>> pole_shift;
  wire signed [P_W-1:0] d_q_full = p_q_q >>> pole_shift;
  wire signed [R_W-1:0] r_i = p_i_q[P_W-1:P_FRAC];
  wire signed [R_W-1:0] r_q = p_q_q[P_W-1:P_FRAC];
  wire signed [T_W-1:0] r_i_wide = {r_i[R_W-1], r_i};
  wire signed [T_W-1:0] r_q_wide = {r_q[R_W-1], r_q};
  wire signed [T_W-1:0] t_i = r_i_wide - {{(T_W - Y_W) {d_i_full[Y_W-1]}}, d_i_full[Y_W-1:0]};
  wire signed [T_W-1:0] t_q = r_q_wide - {{(T_W - Y_W) {d_q_full[Y_W-1]}}, d_q_full[Y_W-1:0]};
  wire [2*(P_W-Y_W)-1:0] unused_shift = {d_i_full[P_W-1:Y_W], d_q_full[P_W-1:Y_W]};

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
  wire held = in_flags[KG_FLAG_GAP] | in_flags[KG_FLAG_SAT] | in_flags[KG_FLAG_BLANK];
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
  wire applied = enable_q & engaged & ~bypass_q & ~held;
  wire [2*(Y_W-KG_SMP_W)-1:0] unused_clamp = {y_i_clamp[Y_W-1:KG_SMP_W], y_q_clamp[Y_W-1:KG_SMP_W]};

  reg a_valid;
  reg a_update;
  reg [CTRL_W-1:0] a_step;
  reg signed [Y_W-1:0] a_y_i;
  reg signed [Y_W-1:0] a_y_q;
  reg signed [U_W-1:0] a_v_i;
  reg signed [U_W-1:0] a_v_q;
  reg [KG_SMP_W:0] a_mag;

  wire [KG_SMP_W:0] x_mag = {1'b0, (in_i[KG_SMP_W-1] ? -in_i : in_i)} +
      {1'b0, (in_q[KG_SMP_W-1] ? -in_q : in_q)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_i     <= {KG_SMP_W{1'b0}};
      out_q     <= {KG_SMP_W{1'b0}};
      out_flags <= {KG_FLAG_W{1'b0}};
      out_count <= {KG_CNT_W{1'b0}};
      a_valid   <= 1'b0;
      a_update  <= 1'b0;
      a_step    <= {CTRL_W{1'b0}};
      a_y_i     <= {Y_W{1'b0}};
      a_y_q     <= {Y_W{1'b0}};
      a_v_i     <= {U_W{1'b0}};
      a_v_q     <= {U_W{1'b0}};
      a_mag     <= {(KG_SMP_W + 1) {1'b0}};
    end else begin
      out_valid <= in_valid & ~band_rst;
      a_valid   <= in_valid & ~clear;
      if (in_valid) begin
        out_i                     <= applied ? y_i_clamp[KG_SMP_W-1:0] : in_i;
        out_q                     <= applied ? y_q_clamp[KG_SMP_W-1:0] : in_q;
        out_flags                 <= in_flags;
        out_flags[KG_FLAG_SETTLE] <= in_flags[KG_FLAG_SETTLE] | (enable_q & settling);
        out_count                 <= in_count;
        a_update                  <= ~held & ~freeze_q;
        a_step                    <= step_q;
        a_y_i                     <= y_i;
        a_y_q                     <= y_q;
        a_v_i                     <= v_i;
        a_v_q                     <= v_q;
        a_mag                     <= x_mag;
      end
    end
  end

  // settle count steps with every sample
  wire b_engage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) settle_q <= {SETTLE_W{1'b0}};
    else if (clear) settle_q <= {SETTLE_W{1'b0}};
    else if (b_engage) settle_q <= settle;
    else if (in_valid & settling) settle_q <= settle_q - 1'b1;
  end

  // stage b: gradient products, normalization shift, magnitude averages, filter state
  wire [LEAD_W-1:0] norm_lead = lead_one({{(AOUT_W - N_W) {1'b0}}, norm_q});
  wire [LEAD_W-1:0] norm_used = (norm_lead < LEAD_MIN) ? LEAD_MIN : norm_lead;
  wire [U_W-1:0] v_i_mag = a_v_i[U_W-1] ? -a_v_i : a_v_i;
  wire [U_W-1:0] v_q_mag = a_v_q[U_W-1] ? -a_v_q : a_v_q;
  wire [U_W-1:0] v_max = (v_i_mag > v_q_mag) ? v_i_mag : v_q_mag;
  wire [Y_W-1:0] y_i_mag = a_y_i[Y_W-1] ? -a_y_i : a_y_i;
  wire [Y_W-1:0] y_q_mag = a_y_q[Y_W-1] ? -a_y_q : a_y_q;
  wire [Y_W:0] y_mag = {1'b0, y_i_mag} + {1'b0, y_q_mag};

  // each product is split at bit 8 of the filter state, so a stage holds one 15 x 9 multiply
  wire signed [HALF_W-1:0] u_i_high = u_i_q[U_W-1:HALF_W];
  wire signed [HALF_W-1:0] u_q_high = u_q_q[U_W-1:HALF_W];
  wire signed [HALF_W:0] u_i_low = {1'b0, u_i_q[HALF_W-1:0]};
  wire signed [HALF_W:0] u_q_low = {1'b0, u_q_q[HALF_W-1:0]};

  reg b_valid;
  reg b_update;
  reg [SHIFT_W-1:0] b_shift;
  reg signed [G_PART_W-1:0] b_ii_high;
  reg signed [G_PART_W-1:0] b_ii_low;
  reg signed [G_PART_W-1:0] b_qq_high;
  reg signed [G_PART_W-1:0] b_qq_low;
  reg signed [G_PART_W-1:0] b_qi_high;
  reg signed [G_PART_W-1:0] b_qi_low;
  reg signed [G_PART_W-1:0] b_iq_high;
  reg signed [G_PART_W-1:0] b_iq_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid   <= 1'b0;
      b_update  <= 1'b0;
      b_shift   <= {SHIFT_W{1'b0}};
      b_ii_high <= {G_PART_W{1'b0}};
      b_ii_low  <= {G_PART_W{1'b0}};
      b_qq_high <= {G_PART_W{1'b0}};
      b_qq_low  <= {G_PART_W{1'b0}};
      b_qi_high <= {G_PART_W{1'b0}};
      b_qi_low  <= {G_PART_W{1'b0}};
      b_iq_high <= {G_PART_W{1'b0}};
      b_iq_low  <= {G_PART_W{1'b0}};
    end else begin
      b_valid <= a_valid & ~clear;
      if (a_valid) begin
        b_update  <= a_update;
        b_shift   <= {{(SHIFT_W - CTRL_W) {1'b0}}, a_step} + {norm_used, 1'b0} - 6'd12;
        b_ii_high <= a_y_i * u_i_high;
        b_ii_low  <= a_y_i * u_i_low;
        b_qq_high <= a_y_q * u_q_high;
        b_qq_low  <= a_y_q * u_q_low;
        b_qi_high <= a_y_q * u_i_high;
        b_qi_low  <= a_y_q * u_i_low;
        b_iq_high <= a_y_i * u_q_high;
        b_iq_low  <= a_y_i * u_q_low;
      end
    end
  end

  wire a_step_state = a_valid & a_update;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u_i_q   <= {U_W{1'b0}};
      u_q_q   <= {U_W{1'b0}};
      norm_q  <= {N_W{1'b0}};
      a_in_q  <= {AIN_W{1'b0}};
      a_out_q <= {AOUT_W{1'b0}};
    end else if (clear) begin
      u_i_q   <= {U_W{1'b0}};
      u_q_q   <= {U_W{1'b0}};
      norm_q  <= {N_W{1'b0}};
      a_in_q  <= {AIN_W{1'b0}};
      a_out_q <= {AOUT_W{1'b0}};
    end else begin
      if (a_valid) begin
        u_i_q <= a_v_i;
        u_q_q <= a_v_q;
      end
      if (a_step_state) begin
        norm_q  <= norm_q - (norm_q >> N_SHIFT) + {{(N_W - U_W) {1'b0}}, v_max};
        a_in_q  <= a_in_q - (a_in_q >> A_SHIFT) + {{(AIN_W - KG_SMP_W - 1) {1'b0}}, a_mag};
        a_out_q <= a_out_q - (a_out_q >> A_SHIFT) + {{(AOUT_W - Y_W - 1) {1'b0}}, y_mag};
      end
    end
  end

  // stage c: gradient sums and magnitude logarithms
  wire signed [G_W-1:0] g_ii = {{(G_W - G_PART_W - HALF_W) {b_ii_high[G_PART_W-1]}}, b_ii_high,
                               {HALF_W{1'b0}}} + {{(G_W - G_PART_W) {b_ii_low[G_PART_W-1]}}, b_ii_low};
  wire signed [G_W-1:0] g_qq = {{(G_W - G_PART_W - HALF_W) {b_qq_high[G_PART_W-1]}}, b_qq_high,
                               {HALF_W{1'b0}}} + {{(G_W - G_PART_W) {b_qq_low[G_PART_W-1]}}, b_qq_low};
  wire signed [G_W-1:0] g_qi = {{(G_W - G_PART_W - HALF_W) {b_qi_high[G_PART_W-1]}}, b_qi_high,
                               {HALF_W{1'b0}}} + {{(G_W - G_PART_W) {b_qi_low[G_PART_W-1]}}, b_qi_low};
  wire signed [G_W-1:0] g_iq = {{(G_W - G_PART_W - HALF_W) {b_iq_high[G_PART_W-1]}}, b_iq_high,
                               {HALF_W{1'b0}}} + {{(G_W - G_PART_W) {b_iq_low[G_PART_W-1]}}, b_iq_low};

  reg c_valid;
  reg c_update;
  reg [SHIFT_W-1:0] c_shift;
  reg signed [G_W-1:0] c_g_i;
  reg signed [G_W-1:0] c_g_q;
  reg [LG_W-1:0] c_lg_in;
  reg [LG_W-1:0] c_lg_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid  <= 1'b0;
      c_update <= 1'b0;
      c_shift  <= {SHIFT_W{1'b0}};
      c_g_i    <= {G_W{1'b0}};
      c_g_q    <= {G_W{1'b0}};
      c_lg_in  <= {LG_W{1'b0}};
      c_lg_out <= {LG_W{1'b0}};
    end else begin
      c_valid <= b_valid & ~clear;
      if (b_valid) begin
        c_update <= b_update;
        c_shift  <= b_shift;
        c_g_i    <= g_ii + g_qq;
        c_g_q    <= g_qi - g_iq;
        c_lg_in  <= magnitude_log({{(AOUT_W - AIN_W) {1'b0}}, a_in_q});
        c_lg_out <= magnitude_log(a_out_q);
      end
    end
  end

  // stage d: normalized step, saturated where the coefficient would clamp anyway
  wire signed [G_WIDE_W-1:0] g_i_up = {c_g_i, {G_UP{1'b0}}};
  wire signed [G_WIDE_W-1:0] g_q_up = {c_g_q, {G_UP{1'b0}}};
  wire signed [G_WIDE_W-1:0] g_i_wide = g_i_up >>> c_shift;
  wire signed [G_WIDE_W-1:0] g_q_wide = g_q_up >>> c_shift;
  wire g_i_fits = (g_i_wide[G_WIDE_W-1:DELTA_W-1] == {(G_WIDE_W - DELTA_W + 1) {1'b0}}) |
      (g_i_wide[G_WIDE_W-1:DELTA_W-1] == {(G_WIDE_W - DELTA_W + 1) {1'b1}});
  wire g_q_fits = (g_q_wide[G_WIDE_W-1:DELTA_W-1] == {(G_WIDE_W - DELTA_W + 1) {1'b0}}) |
      (g_q_wide[G_WIDE_W-1:DELTA_W-1] == {(G_WIDE_W - DELTA_W + 1) {1'b1}});
  wire [DELTA_W-1:0] delta_top = {1'b0, {(DELTA_W - 1) {1'b1}}};
  wire [DELTA_W-1:0] delta_bottom = {1'b1, {(DELTA_W - 1) {1'b0}}};
  wire signed [LEVEL_W:0] depth_diff = {2'b00, c_lg_in} - {2'b00, c_lg_out};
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
      d_valid <= c_valid & ~clear;
      if (c_valid) begin
        d_update <= c_update;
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
    else if (c_valid & c_update) depth <= depth_diff[LEVEL_W-1:0];
  end

  // stage e: coefficient, rounded half up, and hysteresis
  wire signed [ZSUM_W-1:0] z_i_sum = {{(ZSUM_W - Z_W - 1) {z_i_q[Z_W-1]}}, z_i_q, 1'b1} +
      {d_delta_i[DELTA_W-1], d_delta_i};
  wire signed [ZSUM_W-1:0] z_q_sum = {{(ZSUM_W - Z_W - 1) {z_q_q[Z_W-1]}}, z_q_q, 1'b1} +
      {d_delta_q[DELTA_W-1], d_delta_q};
  wire signed [ZSUM_W-2:0] z_i_next = z_i_sum[ZSUM_W-1:1];
  wire signed [ZSUM_W-2:0] z_q_next = z_q_sum[ZSUM_W-1:1];
  wire [1:0] unused_half = {z_i_sum[0], z_q_sum[0]};

  wire e_step = d_valid & d_update & ~clear;
  wire signed [LEVEL_W-1:0] depth_now = depth;
  wire signed [LEVEL_W-1:0] engage_signed = engage_level;
  wire signed [LEVEL_W-1:0] release_signed = release_level;
  wire deep = (depth_now >= engage_signed) & engage_allowed;
  wire shallow = depth_now < release_signed;
  wire [COUNT_W-1:0] count_next = count + 1'b1;
  wire [COUNT_W-1:0] hold_used = (hold == {COUNT_W{1'b0}}) ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : hold;
  wire hold_reached = (count_next >= hold_used);

  assign b_engage = e_step & ~engaged & deep & hold_reached;
  wire b_release = e_step & engaged & shallow & hold_reached;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      z_i_q <= {Z_W{1'b0}};
      z_q_q <= {Z_W{1'b0}};
    end else if (clear) begin
      z_i_q <= {Z_W{1'b0}};
      z_q_q <= {Z_W{1'b0}};
    end else if (e_step) begin
      z_i_q <= (z_i_next > Z_MAX) ? Z_MAX[Z_W-1:0] :
          (z_i_next < Z_MIN) ? Z_MIN[Z_W-1:0] : z_i_next[Z_W-1:0];
      z_q_q <= (z_q_next > Z_MAX) ? Z_MAX[Z_W-1:0] :
          (z_q_next < Z_MIN) ? Z_MIN[Z_W-1:0] : z_q_next[Z_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engaged     <= 1'b0;
      count       <= {COUNT_W{1'b0}};
      evt_engage  <= 1'b0;
      evt_release <= 1'b0;
    end else begin
      evt_engage  <= b_engage;
      evt_release <= b_release;
      if (clear) begin
        engaged <= 1'b0;
        count   <= {COUNT_W{1'b0}};
      end else if (e_step) begin
        if (b_engage) begin
          engaged <= 1'b1;
          count   <= {COUNT_W{1'b0}};
        end else if (b_release) begin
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

  // the products for the next sample start once the coefficient is written
  reg e_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) e_valid <= 1'b0;
    else e_valid <= d_valid & ~clear;
  end

  // stage f: coefficient products with the new filter state
  assign coef_i = z_i_q[Z_W-1:Z_DROP];
  assign coef_q = z_q_q[Z_W-1:Z_DROP];

  wire signed [W_W-1:0] w_i = coef_i;
  wire signed [W_W-1:0] w_q = coef_q;

  reg f_valid;
  reg signed [P_PART_W-1:0] f_ii_high;
  reg signed [P_PART_W-1:0] f_ii_low;
  reg signed [P_PART_W-1:0] f_qq_high;
  reg signed [P_PART_W-1:0] f_qq_low;
  reg signed [P_PART_W-1:0] f_iq_high;
  reg signed [P_PART_W-1:0] f_iq_low;
  reg signed [P_PART_W-1:0] f_qi_high;
  reg signed [P_PART_W-1:0] f_qi_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid    <= 1'b0;
      coef_valid <= 1'b0;
      f_ii_high  <= {P_PART_W{1'b0}};
      f_ii_low   <= {P_PART_W{1'b0}};
      f_qq_high  <= {P_PART_W{1'b0}};
      f_qq_low   <= {P_PART_W{1'b0}};
      f_iq_high  <= {P_PART_W{1'b0}};
      f_iq_low   <= {P_PART_W{1'b0}};
      f_qi_high  <= {P_PART_W{1'b0}};
      f_qi_low   <= {P_PART_W{1'b0}};
    end else begin
      f_valid    <= e_valid & ~clear;
      coef_valid <= e_valid & ~clear;
      if (clear) begin
        f_ii_high <= {P_PART_W{1'b0}};
        f_ii_low  <= {P_PART_W{1'b0}};
        f_qq_high <= {P_PART_W{1'b0}};
        f_qq_low  <= {P_PART_W{1'b0}};
        f_iq_high <= {P_PART_W{1'b0}};
        f_iq_low  <= {P_PART_W{1'b0}};
        f_qi_high <= {P_PART_W{1'b0}};
        f_qi_low  <= {P_PART_W{1'b0}};
      end else if (e_valid) begin
        f_ii_high <= w_i * u_i_high;
        f_ii_low  <= w_i * u_i_low;
        f_qq_high <= w_q * u_q_high;
        f_qq_low  <= w_q * u_q_low;
        f_iq_high <= w_i * u_q_high;
        f_iq_low  <= w_i * u_q_low;
        f_qi_high <= w_q * u_i_high;
        f_qi_low  <= w_q * u_i_low;
      end
    end
  end

  // stage g: coefficient product sums, ready for stage h one cycle before the next sample
  wire signed [P_W-1:0] p_ii = {{(P_W - P_PART_W - HALF_W) {f_ii_high[P_PART_W-1]}}, f_ii_high,
                               {HALF_W{1'b0}}} + {{(P_W - P_PART_W) {f_ii_low[P_PART_W-1]}}, f_ii_low};
  wire signed [P_W-1:0] p_qq = {{(P_W - P_PART_W - HALF_W) {f_qq_high[P_PART_W-1]}}, f_qq_high,
                               {HALF_W{1'b0}}} + {{(P_W - P_PART_W) {f_qq_low[P_PART_W-1]}}, f_qq_low};
  wire signed [P_W-1:0] p_iq = {{(P_W - P_PART_W - HALF_W) {f_iq_high[P_PART_W-1]}}, f_iq_high,
                               {HALF_W{1'b0}}} + {{(P_W - P_PART_W) {f_iq_low[P_PART_W-1]}}, f_iq_low};
  wire signed [P_W-1:0] p_qi = {{(P_W - P_PART_W - HALF_W) {f_qi_high[P_PART_W-1]}}, f_qi_high,
                               {HALF_W{1'b0}}} + {{(P_W - P_PART_W) {f_qi_low[P_PART_W-1]}}, f_qi_low};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_i_q <= {P_W{1'b0}};
      p_q_q <= {P_W{1'b0}};
    end else if (clear) begin
      p_i_q <= {P_W{1'b0}};
      p_q_q <= {P_W{1'b0}};
    end else if (f_valid) begin
      p_i_q <= p_ii - p_qq;
      p_q_q <= p_iq + p_qi;
    end
  end

endmodule
