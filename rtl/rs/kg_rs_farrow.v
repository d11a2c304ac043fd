module kg_rs_farrow (
    clk,
    rst_n,
    clear,
    rate,
    scale,
    in_valid,
    in_i,
    in_q,
    in_flags,
    out_valid,
    out_i,
    out_q,
    out_flags,
    out_clip
);

  `include "kg_defs.vh"

  localparam integer X_W = 13;
  localparam integer MU_W = 16;
  localparam integer POS_W = MU_W + 3;
  localparam integer SCALE_W = 16;
  localparam integer LATENCY = 10;

  // interpolator step in intermediate samples, 16-bit fraction, less one whole sample
  localparam [POS_W-1:0] STEP_4K_LESS_ONE = 19'd130944 - 19'd65536;
  localparam [POS_W-1:0] STEP_16K_LESS_ONE = 19'd81840 - 19'd65536;
  localparam [POS_W-1:0] ONE = 19'd65536;
  localparam [POS_W-1:0] START = 19'd196608;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire rate;
  input wire [SCALE_W-1:0] scale;
  input wire in_valid;
  input signed [X_W-1:0] in_i;
  input signed [X_W-1:0] in_q;
  input wire [KG_FLAG_W-1:0] in_flags;
  output wire out_valid;
  output signed [KG_CODE_W-1:0] out_i;
  output signed [KG_CODE_W-1:0] out_q;
  output wire [KG_FLAG_W-1:0] out_flags;
  output wire [1:0] out_clip;

  // window of four intermediate samples, a oldest
  reg signed [X_W-1:0] a_i_q;
  reg signed [X_W-1:0] b_i_q;
  reg signed [X_W-1:0] c_i_q;
  reg signed [X_W-1:0] a_q_q;
  reg signed [X_W-1:0] b_q_q;
  reg signed [X_W-1:0] c_q_q;
  reg [KG_FLAG_W-1:0] a_flags_q;
  reg [KG_FLAG_W-1:0] b_flags_q;
  reg [KG_FLAG_W-1:0] c_flags_q;

  // output position relative to the window
  reg [POS_W-1:0] pos_q;

  wire emit = in_valid && (pos_q[POS_W-1:MU_W] == 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q <= START;
      a_i_q <= {X_W{1'b0}};
      b_i_q <= {X_W{1'b0}};
      c_i_q <= {X_W{1'b0}};
      a_q_q <= {X_W{1'b0}};
      b_q_q <= {X_W{1'b0}};
      c_q_q <= {X_W{1'b0}};
      a_flags_q <= {KG_FLAG_W{1'b0}};
      b_flags_q <= {KG_FLAG_W{1'b0}};
      c_flags_q <= {KG_FLAG_W{1'b0}};
    end else if (clear) begin
      pos_q <= START;
      a_i_q <= {X_W{1'b0}};
      b_i_q <= {X_W{1'b0}};
      c_i_q <= {X_W{1'b0}};
      a_q_q <= {X_W{1'b0}};
      b_q_q <= {X_W{1'b0}};
      c_q_q <= {X_W{1'b0}};
      a_flags_q <= {KG_FLAG_W{1'b0}};
      b_flags_q <= {KG_FLAG_W{1'b0}};
      c_flags_q <= {KG_FLAG_W{1'b0}};
    end else if (in_valid) begin
      a_i_q <= b_i_q;
      b_i_q <= c_i_q;
      c_i_q <= in_i;
      a_q_q <= b_q_q;
      b_q_q <= c_q_q;
      c_q_q <= in_q;
      a_flags_q <= b_flags_q;
      b_flags_q <= c_flags_q;
      c_flags_q <= in_flags;
      if (emit) begin
        pos_q <= pos_q + (rate ? STEP_16K_LESS_ONE : STEP_4K_LESS_ONE);
      end else begin
        pos_q <= pos_q - ONE;
      end
    end
  end

  wire [KG_FLAG_W-1:0] window_flags = a_flags_q | b_flags_q | c_flags_q | in_flags;

  kg_rs_farrow_poly u_poly_i (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(emit),
      .in_a(a_i_q),
      .in_b(b_i_q),
      .in_c(c_i_q),
      .in_d(in_i),
      .in_mu(pos_q[MU_W-1:0]),
      .scale(scale),
      .out_valid(out_valid),
      .out_code(out_i),
      .out_clip(out_clip[0])
  );

  // both parts run in step, the i part's valid serves both
  wire q_valid_unused;

  kg_rs_farrow_poly u_poly_q (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(emit),
      .in_a(a_q_q),
      .in_b(b_q_q),
      .in_c(c_q_q),
      .in_d(in_q),
      .in_mu(pos_q[MU_W-1:0]),
      .scale(scale),
      .out_valid(q_valid_unused),
      .out_code(out_q),
      .out_clip(out_clip[1])
  );

  // flags travel beside the polynomial pipeline
  reg [KG_FLAG_W-1:0] flags_line_q[0:LATENCY-1];
  integer stage;

  always @(posedge clk) begin
    flags_line_q[0] <= window_flags;
    for (stage = 1; stage < LATENCY; stage = stage + 1) begin
      flags_line_q[stage] <= flags_line_q[stage-1];
    end
  end

  assign out_flags = flags_line_q[LATENCY-1];

endmodule
