module kg_fe_proc (
    clk,
    rst_n,
    band_rst,
    blank_en,
    blank_thr,
    blank_holdoff,
    dc_en,
    dc_shift,
    in_valid,
    in_i,
    in_q,
    in_gap,
    in_count,
    out_valid,
    out_i,
    out_q,
    out_flags,
    out_count,
    blank_start,
    dc_i,
    dc_q
);

  `include "kg_defs.vh"

  localparam integer LVL_W = KG_CODE_W + 1;
  localparam integer MAG_W = LVL_W;
  localparam integer HOLD_W = 16;
  localparam integer SHIFT_W = 5;
  localparam integer DC_FRAC_W = 16;
  localparam integer DC_W = LVL_W + DC_FRAC_W + 1;
  localparam integer OUT_SHIFT = 3;
  localparam integer ROUND_SHIFT = DC_FRAC_W - OUT_SHIFT;
  localparam [SHIFT_W-1:0] DC_SHIFT_MAX = 20;
  localparam signed [KG_SMP_W+1:0] OUT_MAX = (1 << (KG_SMP_W - 1)) - 1;
  localparam signed [KG_SMP_W+1:0] OUT_MIN = -OUT_MAX;

  input wire clk;
  input wire rst_n;
  input wire band_rst;
  input wire blank_en;
  input wire [MAG_W-1:0] blank_thr;
  input wire [HOLD_W-1:0] blank_holdoff;
  input wire dc_en;
  input wire [SHIFT_W-1:0] dc_shift;
  input wire in_valid;
  input wire [KG_CODE_W-1:0] in_i;
  input wire [KG_CODE_W-1:0] in_q;
  input wire in_gap;
  input wire [KG_CNT_W-1:0] in_count;
  output reg out_valid;
  output reg [KG_SMP_W-1:0] out_i;
  output reg [KG_SMP_W-1:0] out_q;
  output reg [KG_FLAG_W-1:0] out_flags;
  output reg [KG_CNT_W-1:0] out_count;
  output reg blank_start;
  output wire [DC_W-1:0] dc_i;
  output wire [DC_W-1:0] dc_q;

  // level 2c+1 and its magnitude
  function [LVL_W-1:0] level;
    input [KG_CODE_W-1:0] code;
    level = {code, 1'b1};
  endfunction

  function [MAG_W-1:0] level_mag;
    input [KG_CODE_W-1:0] code;
    level_mag = {1'b0, code[KG_CODE_W-2:0] ^ {(KG_CODE_W - 1) {code[KG_CODE_W-1]}}, 1'b1};
  endfunction

  function saturated;
    input [KG_CODE_W-1:0] code;
    saturated = (code == {1'b1, {(KG_CODE_W - 1) {1'b0}}}) |
        (code == {1'b0, {(KG_CODE_W - 1) {1'b1}}});
  endfunction

  // stage 1: levels, saturation, blanking trigger
  reg s1_valid;
  reg [LVL_W-1:0] s1_li;
  reg [LVL_W-1:0] s1_lq;
  reg s1_gap;
  reg s1_sat;
  reg s1_trig;
  reg [KG_CNT_W-1:0] s1_count;
  wire [MAG_W:0] in_mag = level_mag(in_i) + level_mag(in_q);
  wire in_trig = blank_en & ~in_gap & (in_mag >= {1'b0, blank_thr});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_li    <= {LVL_W{1'b0}};
      s1_lq    <= {LVL_W{1'b0}};
      s1_gap   <= 1'b0;
      s1_sat   <= 1'b0;
      s1_trig  <= 1'b0;
      s1_count <= {KG_CNT_W{1'b0}};
    end else begin
      s1_valid <= in_valid & ~band_rst;
      if (in_valid) begin
        s1_li    <= in_gap ? {LVL_W{1'b0}} : level(in_i);
        s1_lq    <= in_gap ? {LVL_W{1'b0}} : level(in_q);
        s1_gap   <= in_gap;
        s1_sat   <= ~in_gap & (saturated(in_i) | saturated(in_q));
        s1_trig  <= in_trig | (blank_en & (blank_thr == {MAG_W{1'b0}}));
        s1_count <= in_count;
      end
    end
  end

  // stage 2: blanking with hold-off
  reg [HOLD_W-1:0] hold_q;
  reg blank_prev_q;
  reg s2_valid;
  reg [LVL_W-1:0] s2_li;
  reg [LVL_W-1:0] s2_lq;
  reg s2_gap;
  reg s2_sat;
  reg s2_blank;
  reg [KG_CNT_W-1:0] s2_count;
  wire hold_active = (hold_q != {HOLD_W{1'b0}});
  wire s1_blank = s1_trig | hold_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q       <= {HOLD_W{1'b0}};
      blank_prev_q <= 1'b0;
      blank_start  <= 1'b0;
      s2_valid     <= 1'b0;
      s2_li        <= {LVL_W{1'b0}};
      s2_lq        <= {LVL_W{1'b0}};
      s2_gap       <= 1'b0;
      s2_sat       <= 1'b0;
      s2_blank     <= 1'b0;
      s2_count     <= {KG_CNT_W{1'b0}};
    end else begin
      s2_valid    <= s1_valid & ~band_rst;
      blank_start <= s1_valid & ~band_rst & s1_blank & ~blank_prev_q;
      if (band_rst || !blank_en) begin
        hold_q <= {HOLD_W{1'b0}};
      end else if (s1_valid && s1_trig) begin
        hold_q <= blank_holdoff;
      end else if (s1_valid && hold_active) begin
        hold_q <= hold_q - 1'b1;
      end
      if (band_rst) begin
        blank_prev_q <= 1'b0;
      end else if (s1_valid) begin
        blank_prev_q <= s1_blank;
      end
      if (s1_valid) begin
        s2_li    <= s1_blank ? {LVL_W{1'b0}} : s1_li;
        s2_lq    <= s1_blank ? {LVL_W{1'b0}} : s1_lq;
        s2_gap   <= s1_gap;
        s2_sat   <= s1_sat;
        s2_blank <= s1_blank;
        s2_count <= s1_count;
      end
    end
  end

  // dc estimates and their rounded output-scale copies
  reg  [          DC_W-1:0] dc_i_q;
  reg  [          DC_W-1:0] dc_q_q;
  reg  [        KG_SMP_W:0] round_i_q;
  reg  [        KG_SMP_W:0] round_q_q;
  // (d + 2^12) >>> 13 from the bits at and above 2^12
  wire [DC_W-ROUND_SHIFT:0] round_i_full = dc_i_q[DC_W-1:ROUND_SHIFT-1] + 1'b1;
  wire [DC_W-ROUND_SHIFT:0] round_q_full = dc_q_q[DC_W-1:ROUND_SHIFT-1] + 1'b1;
  wire [               1:0] unused_round_bits = {round_i_full[0], round_q_full[0]};

  assign dc_i = dc_i_q;
  assign dc_q = dc_q_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      round_i_q <= {(KG_SMP_W + 1) {1'b0}};
      round_q_q <= {(KG_SMP_W + 1) {1'b0}};
    end else begin
      round_i_q <= round_i_full[KG_SMP_W+1:1];
      round_q_q <= round_q_full[KG_SMP_W+1:1];
    end
  end

  // stage 3: dc subtraction and the estimator difference
  function [KG_SMP_W-1:0] dc_out;
    input [LVL_W-1:0] lvl;
    input [KG_SMP_W:0] rnd;
    reg signed [KG_SMP_W+1:0] diff;
    begin
      diff = $signed({{2{lvl[LVL_W-1]}}, lvl, {OUT_SHIFT{1'b0}}}) - $signed({rnd[KG_SMP_W], rnd});
      if (diff > OUT_MAX) begin
        dc_out = OUT_MAX[KG_SMP_W-1:0];
      end else if (diff < OUT_MIN) begin
        dc_out = OUT_MIN[KG_SMP_W-1:0];
      end else begin
        dc_out = diff[KG_SMP_W-1:0];
      end
    end
  endfunction

  reg  [DC_W:0] diff_i_q;
  reg  [DC_W:0] diff_q_q;
  reg           update_q;
  wire          s2_zero = s2_gap | s2_blank;
  wire          s2_update = s2_valid & dc_en & ~(s2_gap | s2_sat | s2_blank) & ~band_rst;
  wire [DC_W:0] target_i = {{2{s2_li[LVL_W-1]}}, s2_li, {DC_FRAC_W{1'b0}}};
  wire [DC_W:0] target_q = {{2{s2_lq[LVL_W-1]}}, s2_lq, {DC_FRAC_W{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_i     <= {KG_SMP_W{1'b0}};
      out_q     <= {KG_SMP_W{1'b0}};
      out_flags <= {KG_FLAG_W{1'b0}};
      out_count <= {KG_CNT_W{1'b0}};
      diff_i_q  <= {(DC_W + 1) {1'b0}};
      diff_q_q  <= {(DC_W + 1) {1'b0}};
      update_q  <= 1'b0;
    end else begin
      out_valid <= s2_valid & ~band_rst;
      update_q  <= s2_update;
      if (s2_valid) begin
        out_i     <= s2_zero ? {KG_SMP_W{1'b0}} : dc_out(s2_li, round_i_q);
        out_q     <= s2_zero ? {KG_SMP_W{1'b0}} : dc_out(s2_lq, round_q_q);
        out_flags <= {1'b0, s2_blank, s2_sat, s2_gap};
        out_count <= s2_count;
        diff_i_q  <= target_i - {dc_i_q[DC_W-1], dc_i_q};
        diff_q_q  <= target_q - {dc_q_q[DC_W-1], dc_q_q};
      end
    end
  end

  // stage 4: estimator step, registered apart from the accumulate for timing
  wire [SHIFT_W-1:0] shift = (dc_shift > DC_SHIFT_MAX) ? DC_SHIFT_MAX : dc_shift;
  wire signed [DC_W:0] step_i_full = $signed(diff_i_q) >>> shift;
  wire signed [DC_W:0] step_q_full = $signed(diff_q_q) >>> shift;
  wire [1:0] unused_step_bits = {step_i_full[DC_W], step_q_full[DC_W]};
  reg [DC_W-1:0] step_i_q;
  reg [DC_W-1:0] step_q_q;
  reg step_update_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_i_q <= {DC_W{1'b0}};
      step_q_q <= {DC_W{1'b0}};
      step_update_q <= 1'b0;
    end else begin
      step_update_q <= update_q & dc_en;
      if (update_q) begin
        step_i_q <= step_i_full[DC_W-1:0];
        step_q_q <= step_q_full[DC_W-1:0];
      end
    end
  end

  // stage 5: estimator update, done before the next sample reaches stage 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_i_q <= {DC_W{1'b0}};
      dc_q_q <= {DC_W{1'b0}};
    end else if (!dc_en) begin
      dc_i_q <= {DC_W{1'b0}};
      dc_q_q <= {DC_W{1'b0}};
    end else if (step_update_q) begin
      dc_i_q <= dc_i_q + step_i_q;
      dc_q_q <= dc_q_q + step_q_q;
    end
  end

endmodule
