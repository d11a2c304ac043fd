module kg_ic_cordic (
    clk,
    rst_n,
    in_valid,
    in_x,
    in_y,
    in_tag,
    out_valid,
    out_angle,
    out_tag
);

  parameter integer DW = 20;
  parameter integer ITER = 16;
  parameter integer AW = 24;
  parameter integer TW = 2;

  localparam [AW-1:0] HALF_TURN = {1'b1, {(AW - 1) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [DW-1:0] in_x;
  input wire [DW-1:0] in_y;
  input wire [TW-1:0] in_tag;
  output wire out_valid;
  output wire [AW-1:0] out_angle;
  output wire [TW-1:0] out_tag;

  // round(2^24 atan(2^-i) / (2 pi))
  function [AW-1:0] atan_step;
    input integer i;
    begin
      case (i)
        0: atan_step = 24'd2097152;
        1: atan_step = 24'd1238021;
        2: atan_step = 24'd654136;
        3: atan_step = 24'd332050;
        4: atan_step = 24'd166669;
        5: atan_step = 24'd83416;
        6: atan_step = 24'd41718;
        7: atan_step = 24'd20860;
        8: atan_step = 24'd10430;
        9: atan_step = 24'd5215;
        10: atan_step = 24'd2608;
        11: atan_step = 24'd1304;
        12: atan_step = 24'd652;
        13: atan_step = 24'd326;
        14: atan_step = 24'd163;
        15: atan_step = 24'd81;
        default: atan_step = {AW{1'b0}};
      endcase
    end
  endfunction

  reg [ITER:0] valid_q;
  reg [TW-1:0] tag_q[0:ITER];
  reg signed [DW-1:0] x_q[0:ITER];
  reg signed [DW-1:0] y_q[0:ITER];
  reg [AW-1:0] z_q[0:ITER];

  // fold into the right half plane
  wire flip = in_x[DW-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[0] <= 1'b0;
      tag_q[0]   <= {TW{1'b0}};
      x_q[0]     <= {DW{1'b0}};
      y_q[0]     <= {DW{1'b0}};
      z_q[0]     <= {AW{1'b0}};
    end else begin
      valid_q[0] <= in_valid;
      if (in_valid) begin
        tag_q[0] <= in_tag;
        x_q[0]   <= flip ? -in_x : in_x;
        y_q[0]   <= flip ? -in_y : in_y;
        z_q[0]   <= flip ? HALF_TURN : {AW{1'b0}};
      end
    end
  end

  // iterations, each turning toward y = 0
  genvar i;
  generate
    for (i = 0; i < ITER; i = i + 1) begin : g_iter
      wire up = y_q[i][DW-1];
      wire signed [DW-1:0] x_shift = x_q[i] >>> i;
      wire signed [DW-1:0] y_shift = y_q[i] >>> i;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[i+1] <= 1'b0;
          tag_q[i+1]   <= {TW{1'b0}};
          x_q[i+1]     <= {DW{1'b0}};
          y_q[i+1]     <= {DW{1'b0}};
          z_q[i+1]     <= {AW{1'b0}};
        end else begin
          valid_q[i+1] <= valid_q[i];
          if (valid_q[i]) begin
            tag_q[i+1] <= tag_q[i];
            if (up) begin
              x_q[i+1] <= x_q[i] - y_shift;
              y_q[i+1] <= y_q[i] + x_shift;
              z_q[i+1] <= z_q[i] - atan_step(i);
            end else begin
              x_q[i+1] <= x_q[i] + y_shift;
              y_q[i+1] <= y_q[i] - x_shift;
              z_q[i+1] <= z_q[i] + atan_step(i);
            end
          end
        end
      end
    end
  endgenerate

  wire [2*DW-1:0] unused_vector = {x_q[ITER], y_q[ITER]};

  assign out_valid = valid_q[ITER];
  assign out_angle = z_q[ITER];
  assign out_tag   = tag_q[ITER];

endmodule
