module kg_lib_cordic #(
    parameter integer DW   = 24,
    parameter integer ITER = 20,
    parameter integer TW   = 8
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          in_valid,
    input  wire          in_rotate,
    input  wire [DW-1:0] in_x,
    input  wire [DW-1:0] in_y,
    input  wire [  31:0] in_angle,
    input  wire [TW-1:0] in_tag,
    output wire          out_valid,
    output wire [DW-1:0] out_x,
    output wire [DW-1:0] out_y,
    output wire [  31:0] out_angle,
    output wire [TW-1:0] out_tag
);

  localparam [31:0] HALF_TURN = 32'h8000_0000;

  // round(2^32 atan(2^-i) / (2 pi))
  function [31:0] atan_step;
    input integer i;
    begin
      case (i)
        0: atan_step = 32'd536870912;
        1: atan_step = 32'd316933406;
        2: atan_step = 32'd167458907;
        3: atan_step = 32'd85004756;
        4: atan_step = 32'd42667331;
        5: atan_step = 32'd21354465;
        6: atan_step = 32'd10679838;
        7: atan_step = 32'd5340245;
        8: atan_step = 32'd2670163;
        9: atan_step = 32'd1335087;
        10: atan_step = 32'd667544;
        11: atan_step = 32'd333772;
        12: atan_step = 32'd166886;
        13: atan_step = 32'd83443;
        14: atan_step = 32'd41722;
        15: atan_step = 32'd20861;
        16: atan_step = 32'd10430;
        17: atan_step = 32'd5215;
        18: atan_step = 32'd2608;
        19: atan_step = 32'd1304;
        20: atan_step = 32'd652;
        21: atan_step = 32'd326;
        22: atan_step = 32'd163;
        23: atan_step = 32'd81;
        default: atan_step = 32'd0;
      endcase
    end
  endfunction

  reg [ITER:0] valid_q;
  reg [ITER:0] rotate_q;
  reg [TW-1:0] tag_q[0:ITER];
  reg signed [DW-1:0] x_q[0:ITER];
  reg signed [DW-1:0] y_q[0:ITER];
  reg [31:0] z_q[0:ITER];

  // fold into the right half plane
  wire in_flip = in_rotate ? (in_angle[31] ^ in_angle[30]) : in_x[DW-1];
  wire [31:0] in_z = in_rotate ? (in_flip ? in_angle + HALF_TURN : in_angle) :
      (in_flip ? HALF_TURN : 32'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[0]  <= 1'b0;
      rotate_q[0] <= 1'b0;
      tag_q[0]    <= {TW{1'b0}};
    end else begin
      valid_q[0]  <= in_valid;
      rotate_q[0] <= in_rotate;
      tag_q[0]    <= in_tag;
    end
  end

  always @(posedge clk) begin
    x_q[0] <= in_flip ? -in_x : in_x;
    y_q[0] <= in_flip ? -in_y : in_y;
    z_q[0] <= in_z;
  end

  // iterations
  genvar i;
  generate
    for (i = 0; i < ITER; i = i + 1) begin : g_iter
      wire up = rotate_q[i] ? ~z_q[i][31] : y_q[i][DW-1];
      wire signed [DW-1:0] x_shift = x_q[i] >>> i;
      wire signed [DW-1:0] y_shift = y_q[i] >>> i;

      // both sums of each value are formed before the direction is known, which then only
      // selects one of them
      (* keep *) wire signed [DW-1:0] x_up = x_q[i] - y_shift;
      (* keep *) wire signed [DW-1:0] x_down = x_q[i] + y_shift;
      (* keep *) wire signed [DW-1:0] y_up = y_q[i] + x_shift;
      (* keep *) wire signed [DW-1:0] y_down = y_q[i] - x_shift;
      (* keep *) wire [31:0] z_up = z_q[i] - atan_step(i);
      (* keep *) wire [31:0] z_down = z_q[i] + atan_step(i);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[i+1]  <= 1'b0;
          rotate_q[i+1] <= 1'b0;
          tag_q[i+1]    <= {TW{1'b0}};
        end else begin
          valid_q[i+1]  <= valid_q[i];
          rotate_q[i+1] <= rotate_q[i];
          tag_q[i+1]    <= tag_q[i];
        end
      end

      always @(posedge clk) begin
        if (up) begin
          x_q[i+1] <= x_up;
          y_q[i+1] <= y_up;
          z_q[i+1] <= z_up;
        end else begin
          x_q[i+1] <= x_down;
          y_q[i+1] <= y_down;
          z_q[i+1] <= z_down;
        end
      end
    end
  endgenerate

  wire unused_rotate = rotate_q[ITER];

  assign out_valid = valid_q[ITER];
  assign out_x = x_q[ITER];
  assign out_y = y_q[ITER];
  assign out_angle = z_q[ITER];
  assign out_tag = tag_q[ITER];

endmodule
