module kg_ic_requant (
    clk,
    rst_n,
    band_rst,
    freeze,
    shift,
    target,
    scale_wr,
    scale_wdata,
    scale,
    in_valid,
    in_i,
    in_q,
    in_flags,
    in_count,
    out_valid,
    out_i,
    out_q,
    out_code_i,
    out_code_q,
    out_flags,
    out_count
);

  `include "kg_defs.vh"

  localparam integer SHIFT_W = 4;
  localparam integer TARGET_W = 16;
  localparam integer SCALE_W = 12;
  localparam integer SCALE_FRAC_W = 12;
  localparam integer ACC_W = SCALE_W + SCALE_FRAC_W;
  localparam integer PROD_W = KG_SMP_W + SCALE_W + 1;
  localparam integer CODE_SHIFT = 9;
  localparam integer MAG_W = PROD_W;
  localparam integer DIFF_W = MAG_W + 1;
  localparam integer SCALE_RESET_INT = 32;
  localparam [ACC_W-1:0] ACC_RESET = {SCALE_RESET_INT[SCALE_W-1:0], {SCALE_FRAC_W{1'b0}}};
  localparam signed [PROD_W-1:0] CODE_MAX = 7;
  localparam signed [PROD_W-1:0] CODE_MIN = -8;
  localparam signed [ACC_W+1:0] ACC_MAX = (1 << ACC_W) - 1;

  input wire clk;
  input wire rst_n;
  input wire band_rst;
  input wire freeze;
  input wire [SHIFT_W-1:0] shift;
  input wire [TARGET_W-1:0] target;
  input wire scale_wr;
  input wire [SCALE_W-1:0] scale_wdata;
  output wire [SCALE_W-1:0] scale;
  input wire in_valid;
  input wire [KG_SMP_W-1:0] in_i;
  input wire [KG_SMP_W-1:0] in_q;
  input wire [KG_FLAG_W-1:0] in_flags;
  input wire [KG_CNT_W-1:0] in_count;
  output reg out_valid;
  output reg [KG_SMP_W-1:0] out_i;
  output reg [KG_SMP_W-1:0] out_q;
  output reg [KG_CODE_W-1:0] out_code_i;
  output reg [KG_CODE_W-1:0] out_code_q;
  output reg [KG_FLAG_W-1:0] out_flags;
  output reg [KG_CNT_W-1:0] out_count;

  reg [ACC_W-1:0] acc_q;
  assign scale = acc_q[ACC_W-1:SCALE_FRAC_W];

  // stage 1: scale product
  reg p1_valid;
  reg [KG_SMP_W-1:0] p1_i;
  reg [KG_SMP_W-1:0] p1_q;
  reg [KG_FLAG_W-1:0] p1_flags;
  reg [KG_CNT_W-1:0] p1_count;
  reg signed [PROD_W-1:0] p1_zi;
  reg signed [PROD_W-1:0] p1_zq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      p1_i     <= {KG_SMP_W{1'b0}};
      p1_q     <= {KG_SMP_W{1'b0}};
      p1_flags <= {KG_FLAG_W{1'b0}};
      p1_count <= {KG_CNT_W{1'b0}};
      p1_zi    <= {PROD_W{1'b0}};
      p1_zq    <= {PROD_W{1'b0}};
    end else begin
      p1_valid <= in_valid & ~band_rst;
      if (in_valid) begin
        p1_i <= in_i;
        p1_q <= in_q;
        p1_flags <= in_flags;
        p1_count <= in_count;
        p1_zi <= $signed(
            {{(SCALE_W - KG_SMP_W + 1) {in_i[KG_SMP_W-1]}}, in_i}
        ) * $signed(
            {1'b0, scale}
        );
        p1_zq <= $signed(
            {{(SCALE_W - KG_SMP_W + 1) {in_q[KG_SMP_W-1]}}, in_q}
        ) * $signed(
            {1'b0, scale}
        );
      end
    end
  end

  // stage 2: ring codes and the magnitude error
  function [KG_CODE_W-1:0] ring_code;
    input signed [PROD_W-1:0] z;
    reg signed [PROD_W-1:0] c;
    begin
      c = z >>> CODE_SHIFT;
      if (c > CODE_MAX) begin
        ring_code = CODE_MAX[KG_CODE_W-1:0];
      end else if (c < CODE_MIN) begin
        ring_code = CODE_MIN[KG_CODE_W-1:0];
      end else begin
        ring_code = c[KG_CODE_W-1:0];
      end
    end
  endfunction

  wire [MAG_W-1:0] mag_i = p1_zi[PROD_W-1] ? $unsigned(-p1_zi) : $unsigned(p1_zi);
  wire [MAG_W-1:0] mag_q = p1_zq[PROD_W-1] ? $unsigned(-p1_zq) : $unsigned(p1_zq);
  wire [DIFF_W-1:0] mag = {1'b0, mag_i} + {1'b0, mag_q};
  wire p1_update = p1_valid & ~freeze & ~p1_flags[KG_FLAG_GAP] & ~p1_flags[KG_FLAG_BLANK];
  reg update_q;
  reg signed [DIFF_W:0] diff_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      out_i      <= {KG_SMP_W{1'b0}};
      out_q      <= {KG_SMP_W{1'b0}};
      out_code_i <= {KG_CODE_W{1'b0}};
      out_code_q <= {KG_CODE_W{1'b0}};
      out_flags  <= {KG_FLAG_W{1'b0}};
      out_count  <= {KG_CNT_W{1'b0}};
      update_q   <= 1'b0;
      diff_q     <= {(DIFF_W + 1) {1'b0}};
    end else begin
      out_valid <= p1_valid & ~band_rst;
      update_q  <= p1_update & ~band_rst;
      if (p1_valid) begin
        out_i <= p1_i;
        out_q <= p1_q;
        out_code_i <= ring_code(p1_zi);
        out_code_q <= ring_code(p1_zq);
        out_flags <= p1_flags;
        out_count <= p1_count;
        diff_q <= $signed(
            {{(DIFF_W - TARGET_W - 3) {1'b0}}, target, 4'b0000}
        ) - $signed(
            {1'b0, mag}
        );
      end
    end
  end

  // stage 3: scale step, registered apart from the accumulate for timing
  wire signed [DIFF_W:0] step = diff_q >>> shift;
  reg signed [DIFF_W:0] step_q;
  reg step_update_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= {(DIFF_W + 1) {1'b0}};
      step_update_q <= 1'b0;
    end else begin
      step_update_q <= update_q & ~band_rst;
      if (update_q) begin
        step_q <= step;
      end
    end
  end

  // stage 4: scale accumulator, done before the next sample reaches stage 1
  wire signed [ACC_W+1:0] step_wide = $signed({{(ACC_W + 1 - DIFF_W) {step_q[DIFF_W]}}, step_q});
  wire signed [ACC_W+1:0] acc_next = $signed({2'b00, acc_q}) + step_wide;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= ACC_RESET;
    end else if (scale_wr) begin
      acc_q <= {scale_wdata, {SCALE_FRAC_W{1'b0}}};
    end else if (band_rst) begin
      acc_q <= ACC_RESET;
    end else if (step_update_q) begin
      if (acc_next < 0) begin
        acc_q <= {ACC_W{1'b0}};
      end else if (acc_next > ACC_MAX) begin
        acc_q <= ACC_MAX[ACC_W-1:0];
      end else begin
        acc_q <= acc_next[ACC_W-1:0];
      end
    end
  end

endmodule
