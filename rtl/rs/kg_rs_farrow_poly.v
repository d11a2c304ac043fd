module kg_rs_farrow_poly (
    clk,
    rst_n,
    clear,
    in_valid,
    in_a,
    in_b,
    in_c,
    in_d,
    in_mu,
    scale,
    out_valid,
    out_code,
    out_clip
);

  `include "kg_defs.vh"

  localparam integer X_W = 13;
  localparam integer C_W = 16;
  localparam integer MU_W = 16;
  localparam integer V2_W = 17;
  localparam integer V1_W = 18;
  localparam integer V0_W = 18;
  localparam integer SCALE_W = 16;
  localparam integer PROD_W = V0_W + SCALE_W + 1;
  localparam integer CODE_SHIFT = 17;
  localparam integer STAGES = 9;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input signed [X_W-1:0] in_a;
  input signed [X_W-1:0] in_b;
  input signed [X_W-1:0] in_c;
  input signed [X_W-1:0] in_d;
  input wire [MU_W-1:0] in_mu;
  input wire [SCALE_W-1:0] scale;
  output reg out_valid;
  output reg signed [KG_CODE_W-1:0] out_code;
  output reg out_clip;

  reg [STAGES-1:0] valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= {STAGES{1'b0}};
      out_valid <= 1'b0;
    end else if (clear) begin
      valid_q   <= {STAGES{1'b0}};
      out_valid <= 1'b0;
    end else begin
      valid_q   <= {valid_q[STAGES-2:0], in_valid};
      out_valid <= valid_q[STAGES-1];
    end
  end

  // lagrange coefficients times six
  wire signed [C_W-1:0] a = {{(C_W - X_W) {in_a[X_W-1]}}, in_a};
  wire signed [C_W-1:0] b = {{(C_W - X_W) {in_b[X_W-1]}}, in_b};
  wire signed [C_W-1:0] c = {{(C_W - X_W) {in_c[X_W-1]}}, in_c};
  wire signed [C_W-1:0] d = {{(C_W - X_W) {in_d[X_W-1]}}, in_d};

  reg signed [C_W-1:0] c0_s1;
  reg signed [C_W-1:0] c1_s1;
  reg signed [C_W-1:0] c2_s1;
  reg signed [C_W-1:0] c3_s1;

  // each multiplier half reads its own copy of the fraction and of the scale, so that no
  // copy fans out far; merged into one they missed the clock
  (* keep *) reg [MU_W-1:0] mu_upper_s1;
  (* keep *) reg [MU_W-1:0] mu_lower_s1;

  always @(posedge clk) begin
    if (in_valid) begin
      c0_s1 <= (b <<< 2) + (b <<< 1);
      c1_s1 <= (c <<< 2) + (c <<< 1) - (a <<< 1) - (b <<< 1) - b - d;
      c2_s1 <= (a <<< 1) + a + (c <<< 1) + c - (b <<< 2) - (b <<< 1);
      c3_s1 <= (b <<< 1) + b + d - a - (c <<< 1) - c;
      mu_upper_s1 <= in_mu;
      mu_lower_s1 <= in_mu;
    end
  end

  // horner steps: a product in partial products, then their sum with the coefficient
  wire signed [C_W+MU_W:0] h3_s2;
  reg signed [C_W-1:0] c0_s2;
  reg signed [C_W-1:0] c1_s2;
  reg signed [C_W-1:0] c2_s2;
  reg [MU_W-1:0] mu_s2;

  kg_rs_farrow_mul #(
      .X_W(C_W),
      .Y_W(MU_W)
  ) u_h3 (
      .clk(clk),
      .load(valid_q[0]),
      .x(c3_s1),
      .y_upper(mu_upper_s1),
      .y_lower(mu_lower_s1),
      .prod(h3_s2)
  );

  always @(posedge clk) begin
    if (valid_q[0]) begin
      c0_s2 <= c0_s1;
      c1_s2 <= c1_s1;
      c2_s2 <= c2_s1;
      mu_s2 <= mu_upper_s1;
    end
  end

  reg signed [V2_W-1:0] v2_s3;
  reg signed [C_W-1:0] c0_s3;
  reg signed [C_W-1:0] c1_s3;
  (* keep *) reg [MU_W-1:0] mu_upper_s3;
  (* keep *) reg [MU_W-1:0] mu_lower_s3;

  always @(posedge clk) begin
    if (valid_q[1]) begin
      v2_s3 <= {c2_s2[C_W-1], c2_s2} + h3_s2[C_W+MU_W:MU_W];
      c0_s3 <= c0_s2;
      c1_s3 <= c1_s2;
      mu_upper_s3 <= mu_s2;
      mu_lower_s3 <= mu_s2;
    end
  end

  wire signed [V2_W+MU_W:0] h2_s4;
  reg signed [C_W-1:0] c0_s4;
  reg signed [C_W-1:0] c1_s4;
  reg [MU_W-1:0] mu_s4;

  kg_rs_farrow_mul #(
      .X_W(V2_W),
      .Y_W(MU_W)
  ) u_h2 (
      .clk(clk),
      .load(valid_q[2]),
      .x(v2_s3),
      .y_upper(mu_upper_s3),
      .y_lower(mu_lower_s3),
      .prod(h2_s4)
  );

  always @(posedge clk) begin
    if (valid_q[2]) begin
      c0_s4 <= c0_s3;
      c1_s4 <= c1_s3;
      mu_s4 <= mu_upper_s3;
    end
  end

  reg signed [V1_W-1:0] v1_s5;
  reg signed [C_W-1:0] c0_s5;
  (* keep *) reg [MU_W-1:0] mu_upper_s5;
  (* keep *) reg [MU_W-1:0] mu_lower_s5;

  always @(posedge clk) begin
    if (valid_q[3]) begin
      v1_s5 <= {{(V1_W - C_W) {c1_s4[C_W-1]}}, c1_s4} + h2_s4[V2_W+MU_W:MU_W];
      c0_s5 <= c0_s4;
      mu_upper_s5 <= mu_s4;
      mu_lower_s5 <= mu_s4;
    end
  end

  wire signed [V1_W+MU_W:0] h1_s6;
  reg signed [C_W-1:0] c0_s6;

  kg_rs_farrow_mul #(
      .X_W(V1_W),
      .Y_W(MU_W)
  ) u_h1 (
      .clk(clk),
      .load(valid_q[4]),
      .x(v1_s5),
      .y_upper(mu_upper_s5),
      .y_lower(mu_lower_s5),
      .prod(h1_s6)
  );

  always @(posedge clk) begin
    if (valid_q[4]) begin
      c0_s6 <= c0_s5;
    end
  end

  reg signed [V0_W-1:0] v0_s7;
  wire signed [V1_W:0] v0_wide_s6 = {{(V1_W + 1 - C_W) {c0_s6[C_W-1]}}, c0_s6} + h1_s6[V1_W+MU_W:MU_W];

  always @(posedge clk) begin
    if (valid_q[5]) begin
      v0_s7 <= v0_wide_s6[V0_W-1:0];
    end
  end

  // requantizer, with the scale registered ahead of its multiplier
  (* keep *)reg [SCALE_W-1:0] scale_upper_q;
  (* keep *)reg [SCALE_W-1:0] scale_lower_q;

  always @(posedge clk) begin
    scale_upper_q <= scale;
    scale_lower_q <= scale;
  end

  wire signed [PROD_W-1:0] level_s8;

  kg_rs_farrow_mul #(
      .X_W(V0_W),
      .Y_W(SCALE_W)
  ) u_level (
      .clk(clk),
      .load(valid_q[6]),
      .x(v0_s7),
      .y_upper(scale_upper_q),
      .y_lower(scale_lower_q),
      .prod(level_s8)
  );

  wire signed [PROD_W-CODE_SHIFT-1:0] code_wide_s8 = level_s8[PROD_W-1:CODE_SHIFT];
  wire signed [PROD_W-CODE_SHIFT-1:0] code_max = 7;
  wire signed [PROD_W-CODE_SHIFT-1:0] code_min = -8;
  wire high_s8 = code_wide_s8 > code_max;
  wire low_s8 = code_wide_s8 < code_min;

  reg signed [KG_CODE_W-1:0] code_s9;
  reg clip_s9;

  always @(posedge clk) begin
    if (valid_q[7]) begin
      code_s9 <= high_s8 ? 4'sd7 : (low_s8 ? -4'sd8 : code_wide_s8[KG_CODE_W-1:0]);
      clip_s9 <= high_s8 | low_s8;
    end
  end

  always @(posedge clk) begin
    if (valid_q[8]) begin
      out_code <= code_s9;
      out_clip <= clip_s9;
    end
  end

endmodule
