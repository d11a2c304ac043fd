module kg_acq_chirp_cordic #(
    parameter integer DW   = 22,
    parameter integer ITER = 20
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          in_valid,
    input  wire [DW-1:0] in_x,
    input  wire [DW-1:0] in_y,
    input  wire [  31:0] in_angle,
    output wire          out_valid,
    output wire [DW-1:0] out_x,
    output wire [DW-1:0] out_y
);

  // Rotation only, with the arithmetic of kg_lib_cordic in rotation mode. Each iteration forms
  // both the sum and the difference and picks one by the sign of the angle left, which is kept
  // in a register per use, so that no carry chain waits on a wide fan-out. The angle left after
  // iteration i fits in 32 - i bits, and its register narrows to that.
  localparam integer AW0 = 32;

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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {(ITER + 1) {1'b0}};
    end else begin
      valid_q <= {valid_q[ITER-1:0], in_valid};
    end
  end

  // fold into the right half plane
  wire in_flip = in_angle[31] ^ in_angle[30];
  wire [31:0] in_z = in_flip ? in_angle + 32'h8000_0000 : in_angle;
  reg signed [DW-1:0] x0;
  reg signed [DW-1:0] y0;
  reg signed [AW0-1:0] z0;
  (* keep *) reg up_x0;
  (* keep *) reg up_y0;
  (* keep *) reg up_z0;

  always @(posedge clk) begin
    x0 <= in_flip ? -in_x : in_x;
    y0 <= in_flip ? -in_y : in_y;
    z0 <= in_z;
    up_x0 <= !in_z[31];
    up_y0 <= !in_z[31];
    up_z0 <= !in_z[31];
  end

  genvar i;
  generate
    for (i = 0; i < ITER; i = i + 1) begin : g_iter
      localparam integer ZW = AW0 - i;
      localparam integer NEXT_ZW = (i + 1 < ITER) ? AW0 - i - 1 : 1;
      localparam [31:0] STEP_FULL = atan_step(i);
      localparam [ZW-1:0] STEP = STEP_FULL[ZW-1:0];

      wire signed [DW-1:0] x_in;
      wire signed [DW-1:0] y_in;
      wire signed [ZW-1:0] z_in;
      wire up_x;
      wire up_y;
      wire up_z;

      reg signed [DW-1:0] x_out;
      reg signed [DW-1:0] y_out;
      reg signed [NEXT_ZW-1:0] z_out;
      (* keep *) reg up_x_out;
      (* keep *) reg up_y_out;
      (* keep *) reg up_z_out;

      if (i == 0) begin : g_first
        assign x_in = x0;
        assign y_in = y0;
        assign z_in = z0;
        assign up_x = up_x0;
        assign up_y = up_y0;
        assign up_z = up_z0;
      end else begin : g_next
        assign x_in = g_iter[i-1].x_out;
        assign y_in = g_iter[i-1].y_out;
        assign z_in = g_iter[i-1].z_out;
        assign up_x = g_iter[i-1].up_x_out;
        assign up_y = g_iter[i-1].up_y_out;
        assign up_z = g_iter[i-1].up_z_out;
      end

      wire signed [DW-1:0] x_shift = x_in >>> i;
      wire signed [DW-1:0] y_shift = y_in >>> i;
      wire signed [DW-1:0] x_less = x_in - y_shift;
      wire signed [DW-1:0] x_more = x_in + y_shift;
      wire signed [DW-1:0] y_more = y_in + x_shift;
      wire signed [DW-1:0] y_less = y_in - x_shift;
      wire [ZW-1:0] z_less = z_in - STEP;
      wire [ZW-1:0] z_more = z_in + STEP;
      wire [ZW-1:0] z_next = up_z ? z_less : z_more;

      always @(posedge clk) begin
        x_out <= up_x ? x_less : x_more;
        y_out <= up_y ? y_more : y_less;
        z_out <= z_next[NEXT_ZW-1:0];
        up_x_out <= !z_next[NEXT_ZW-1];
        up_y_out <= !z_next[NEXT_ZW-1];
        up_z_out <= !z_next[NEXT_ZW-1];
      end
    end
  endgenerate

  wire unused_last = &{
    1'b0,
    g_iter[ITER-1].z_out,
    g_iter[ITER-1].up_x_out,
    g_iter[ITER-1].up_y_out,
    g_iter[ITER-1].up_z_out,
    1'b0
  };

  assign out_valid = valid_q[ITER];
  assign out_x = g_iter[ITER-1].x_out;
  assign out_y = g_iter[ITER-1].y_out;

endmodule
