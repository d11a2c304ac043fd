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
  localparam integer ANGLE_W = 32;
  localparam integer TURN_W = 20;
  localparam integer RATE_W = 27;
  localparam integer PROD_W = TURN_W + RATE_W;
  localparam integer FREQ_W = 32;
  localparam integer FLUSH_W = 5;
  localparam integer FLUSH_COUNT = ITER + 3;
  localparam [FLUSH_W-1:0] FLUSH_CYCLES = FLUSH_COUNT[FLUSH_W-1:0];
  localparam signed [RATE_W-1:0] BAND_HZ = 40920000;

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
  wire [DW-1:0] cordic_x;
  wire [DW-1:0] cordic_y;
  wire [ANGLE_W-1:0] cordic_angle;
  wire [TAG_W-1:0] cordic_tag;

  kg_lib_cordic #(
      .DW  (DW),
      .ITER(ITER),
      .TW  (TAG_W)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(|coef_valid),
      .in_rotate(1'b0),
      .in_x({{(DW - W_W) {pick_i[W_W-1]}}, pick_i}),
      .in_y({{(DW - W_W) {pick_q[W_W-1]}}, pick_q}),
      .in_angle({ANGLE_W{1'b0}}),
      .in_tag({pick_zero, pick}),
      .out_valid(cordic_valid),
      .out_x(cordic_x),
      .out_y(cordic_y),
      .out_angle(cordic_angle),
      .out_tag(cordic_tag)
  );

  wire [2*DW+ANGLE_W-TURN_W-1:0] unused_vector = {
    cordic_x, cordic_y, cordic_angle[ANGLE_W-TURN_W-1:0]
  };

  // reports in flight at a band reset are dropped
  reg [FLUSH_W-1:0] flush_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_q <= {FLUSH_W{1'b0}};
    else if (band_rst) flush_q <= FLUSH_CYCLES;
    else if (flush_q != {FLUSH_W{1'b0}}) flush_q <= flush_q - 1'b1;
  end

  // angle to hertz
  wire signed [TURN_W-1:0] turns = cordic_angle[ANGLE_W-1:ANGLE_W-TURN_W];

  reg m_valid;
  reg [TAG_W-1:0] m_tag;
  reg signed [PROD_W-1:0] m_prod;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
      m_tag   <= {TAG_W{1'b0}};
      m_prod  <= {PROD_W{1'b0}};
    end else begin
      m_valid <= cordic_valid & ~band_rst & (flush_q == {FLUSH_W{1'b0}});
      if (cordic_valid) begin
        m_tag  <= cordic_tag;
        m_prod <= turns * BAND_HZ;
      end
    end
  end

  wire [PROD_W-TURN_W-1:0] hz = m_prod[PROD_W-1:TURN_W];
  wire [TURN_W-1:0] unused_fraction = m_prod[TURN_W-1:0];

  reg [FREQ_W-1:0] freq_q[0:NOTCHES-1];

  genvar n;
  generate
    for (n = 0; n < NOTCHES; n = n + 1) begin : g_report
      localparam [0:0] INDEX = n;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) freq_q[n] <= {FREQ_W{1'b0}};
        else if (band_rst | ~enable[n]) freq_q[n] <= {FREQ_W{1'b0}};
        else if (m_valid & (m_tag[0] == INDEX)) begin
          freq_q[n] <= m_tag[1] ? {FREQ_W{1'b0}} :
              {{(FREQ_W - PROD_W + TURN_W) {hz[PROD_W-TURN_W-1]}}, hz};
        end
      end

      assign freq[n*FREQ_W+:FREQ_W] = freq_q[n];
    end
  endgenerate

endmodule
