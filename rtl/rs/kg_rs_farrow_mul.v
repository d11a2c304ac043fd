module kg_rs_farrow_mul #(
    parameter integer X_W = 16,
    parameter integer Y_W = 16
) (
    input  wire                    clk,
    input  wire                    load,
    input  wire signed [  X_W-1:0] x,
    input  wire        [  Y_W-1:0] y_upper,
    input  wire        [  Y_W-1:0] y_lower,
    output wire signed [X_W+Y_W:0] prod
);

  localparam integer LOW_W = 8;
  localparam integer XH_W = X_W - LOW_W;
  localparam integer YH_W = Y_W - LOW_W;
  localparam integer P_W = X_W + Y_W + 1;

  // four partial products of the byte halves, registered; the reader adds them
  wire signed [XH_W-1:0] x_hi = x[X_W-1:LOW_W];
  wire [LOW_W-1:0] x_lo = x[LOW_W-1:0];
  wire signed [YH_W:0] y_hi_s = {1'b0, y_upper[Y_W-1:LOW_W]};
  wire signed [LOW_W:0] y_lo_s = {1'b0, y_upper[LOW_W-1:0]};
  wire [YH_W-1:0] y_hi_u = y_lower[Y_W-1:LOW_W];
  wire [LOW_W-1:0] y_lo_u = y_lower[LOW_W-1:0];

  reg signed [XH_W+YH_W:0] hh_q;
  reg signed [XH_W+LOW_W:0] hl_q;
  reg [LOW_W+YH_W-1:0] lh_q;
  reg [2*LOW_W-1:0] ll_q;

  always @(posedge clk) begin
    if (load) begin
      hh_q <= x_hi * y_hi_s;
      hl_q <= x_hi * y_lo_s;
      lh_q <= x_lo * y_hi_u;
      ll_q <= x_lo * y_lo_u;
    end
  end

  assign prod = {hh_q, {(2 * LOW_W) {1'b0}}} +
      {{YH_W{hl_q[XH_W+LOW_W]}}, hl_q, {LOW_W{1'b0}}} +
      {{(P_W - Y_W - LOW_W) {1'b0}}, lh_q, {LOW_W{1'b0}}} +
      {{(P_W - 2 * LOW_W) {1'b0}}, ll_q};

endmodule
