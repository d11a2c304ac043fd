module kg_ic_freq (
    clk,
    rst_n,
    band_rst,
    enable,
    coef_valid,
    coef_i,
    coef_q,
    freq
);

  `include "kg_defs.vh"

  localparam integer NOTCHES = 2;
  localparam integer W_W = 18;
  localparam integer DW = 20;
  localparam integer ITER = 16;
  localparam integer TAG_W = 2;
  localparam integer ANGLE_W = 24;
  localparam integer TURN_W = 20;
  localparam integer FRAC_W = 14;
  localparam integer PROD_W = 40;
  localparam integer TERMS = 7;
  localparam integer HZ_W = PROD_W - FRAC_W;
  localparam integer FREQ_W = 32;
  localparam integer FLUSH_W = 5;
  localparam integer FLUSH_COUNT = ITER + 4;
  localparam [FLUSH_W-1:0] FLUSH_CYCLES = FLUSH_COUNT[FLUSH_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire band_rst;
  input wire [NOTCHES-1:0] enable;
  input wire [NOTCHES-1:0] coef_valid;
  input wire [NOTCHES*W_W-1:0] coef_i;
  input wire [NOTCHES*W_W-1:0] coef_q;
  output wire [NOTCHES*FREQ_W-1:0] freq;

  // the notches present their coefficients in different cycles
  wire pick = coef_valid[1];
  wire [W_W-1:0] pick_i = pick ? coef_i[W_W+:W_W] : coef_i[0+:W_W];
  wire [W_W-1:0] pick_q = pick ? coef_q[W_W+:W_W] : coef_q[0+:W_W];
  wire pick_zero = (pick_i == {W_W{1'b0}}) & (pick_q == {W_W{1'b0}});

  wire cordic_valid;
  wire [ANGLE_W-1:0] cordic_angle;
  wire [TAG_W-1:0] cordic_tag;

  kg_ic_cordic #(
      .DW  (DW),
      .ITER(ITER),
      .AW  (ANGLE_W),
      .TW  (TAG_W)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(|coef_valid),
      .in_x({{(DW - W_W) {pick_i[W_W-1]}}, pick_i}),
      .in_y({{(DW - W_W) {pick_q[W_W-1]}}, pick_q}),
      .in_tag({pick_zero, pick}),
      .out_valid(cordic_valid),
      .out_angle(cordic_angle),
      .out_tag(cordic_tag)
  );

  wire [ANGLE_W-TURN_W-1:0] unused_angle = cordic_angle[ANGLE_W-TURN_W-1:0];

  // reports in flight at a band reset are dropped
  reg [FLUSH_W-1:0] flush_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_q <= {FLUSH_W{1'b0}};
    else if (band_rst) flush_q <= FLUSH_CYCLES;
    else if (flush_q != {FLUSH_W{1'b0}}) flush_q <= flush_q - 1'b1;
  end

  // angle to hertz: 40,920,000 / 2^20 = 639,375 / 2^14, and 639,375 is
  // 2^19 + 2^17 - 2^14 + 2^9 - 2^7 + 2^4 - 1, summed over two cycles
  wire signed [TURN_W-1:0] turns = cordic_angle[ANGLE_W-1:ANGLE_W-TURN_W];
  wire [PROD_W-1:0] turns_wide = {{(PROD_W - TURN_W) {turns[TURN_W-1]}}, turns};
  wire [TERMS*PROD_W-1:0] terms = {
    turns_wide << 19,
    turns_wide << 17,
    ~(turns_wide << 14),
    turns_wide << 9,
    ~(turns_wide << 7),
    turns_wide << 4,
    ~turns_wide
  };
  localparam [3:0] NEGATED = 4'd3;

  wire product_valid;
  wire [PROD_W-1:0] product;
  reg [TAG_W-1:0] tag_1;
  reg [TAG_W-1:0] tag_2;
  reg [1:0] keep_q;

  kg_ic_sum #(
      .N(TERMS),
      .W(PROD_W),
      .LOW_W(PROD_W / 2)
  ) u_rate (
      .clk(clk),
      .rst_n(rst_n),
      .clear(band_rst),
      .in_valid(cordic_valid),
      .in_terms(terms),
      .in_carry(NEGATED),
      .out_valid(product_valid),
      .out_sum(product)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_1  <= {TAG_W{1'b0}};
      tag_2  <= {TAG_W{1'b0}};
      keep_q <= 2'b00;
    end else begin
      keep_q <= {keep_q[0], cordic_valid & (flush_q == {FLUSH_W{1'b0}})};
      if (cordic_valid) tag_1 <= cordic_tag;
      tag_2 <= tag_1;
    end
  end

  wire [FRAC_W-1:0] unused_fraction = product[FRAC_W-1:0];
  wire [HZ_W-1:0] hz = product[PROD_W-1:FRAC_W];
  wire report = product_valid & keep_q[1] & ~band_rst;

  reg [FREQ_W-1:0] freq_q[0:NOTCHES-1];

  genvar n;
  generate
    for (n = 0; n < NOTCHES; n = n + 1) begin : g_report
      localparam [0:0] INDEX = n;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) freq_q[n] <= {FREQ_W{1'b0}};
        else if (band_rst | ~enable[n]) freq_q[n] <= {FREQ_W{1'b0}};
        else if (report & (tag_2[0] == INDEX)) begin
          freq_q[n] <= tag_2[1] ? {FREQ_W{1'b0}} : {{(FREQ_W - HZ_W) {hz[HZ_W-1]}}, hz};
        end
      end

      assign freq[n*FREQ_W+:FREQ_W] = freq_q[n];
    end
  endgenerate

endmodule
