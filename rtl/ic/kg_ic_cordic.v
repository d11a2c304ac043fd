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

  localparam integer LOW_W = AW / 2;
  localparam integer HIGH_W = AW - LOW_W;
  localparam [HIGH_W-1:0] HALF_TURN = {1'b1, {(HIGH_W - 1) {1'b0}}};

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

  reg [ITER+2:0] valid_q;
  reg [TW-1:0] tag_q[0:ITER+2];
  reg signed [DW-1:0] x_q[0:ITER];
  reg signed [DW-1:0] y_q[0:ITER];
  reg [ITER:1] turn_q;
  reg [LOW_W-1:0] z_low_q[0:ITER+1];
  reg [HIGH_W-1:0] z_high_q[0:ITER+1];
  reg [ITER+1:0] z_carry_q;
  reg [AW-1:0] angle_q;

  // fold into the right half plane
  wire flip = in_x[DW-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[0]   <= 1'b0;
      tag_q[0]     <= {TW{1'b0}};
      x_q[0]       <= {DW{1'b0}};
      y_q[0]       <= {DW{1'b0}};
      z_low_q[0]   <= {LOW_W{1'b0}};
      z_high_q[0]  <= {HIGH_W{1'b0}};
      z_carry_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= in_valid;
      if (in_valid) begin
        tag_q[0] <= in_tag;
        x_q[0] <= flip ? -in_x : in_x;
        y_q[0] <= flip ? -in_y : in_y;
        z_low_q[0] <= {LOW_W{1'b0}};
        z_high_q[0] <= flip ? HALF_TURN : {HIGH_W{1'b0}};
        z_carry_q[0] <= 1'b0;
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
          x_q[i+1]    <= {DW{1'b0}};
          y_q[i+1]    <= {DW{1'b0}};
          turn_q[i+1] <= 1'b0;
        end else if (valid_q[i]) begin
          x_q[i+1]    <= up ? x_q[i] - y_shift : x_q[i] + y_shift;
          y_q[i+1]    <= up ? y_q[i] + x_shift : y_q[i] - x_shift;
          turn_q[i+1] <= up;
        end
      end
    end

    // the angle follows one stage behind, from the registered turn, so that the sign of y,
    // a register of high fanout, stays off its adders; each stage adds the two halves of
    // the angle apart and hands the carry of the low half to the next stage
    for (i = 0; i <= ITER; i = i + 1) begin : g_angle
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[i+1] <= 1'b0;
          tag_q[i+1]   <= {TW{1'b0}};
        end else begin
          valid_q[i+1] <= valid_q[i];
          if (valid_q[i]) tag_q[i+1] <= tag_q[i];
        end
      end

      if (i == 0) begin : g_first
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            z_low_q[i+1]   <= {LOW_W{1'b0}};
            z_high_q[i+1]  <= {HIGH_W{1'b0}};
            z_carry_q[i+1] <= 1'b0;
          end else if (valid_q[i]) begin
            z_low_q[i+1]   <= z_low_q[i];
            z_high_q[i+1]  <= z_high_q[i];
            z_carry_q[i+1] <= z_carry_q[i];
          end
        end
      end else begin : g_step
        localparam [AW-1:0] STEP_DOWN = -atan_step(i - 1);
        localparam [AW-1:0] STEP_UP = atan_step(i - 1);
        wire [ AW-1:0] step = turn_q[i] ? STEP_DOWN : STEP_UP;
        wire [LOW_W:0] low_sum = {1'b0, z_low_q[i]} + {1'b0, step[LOW_W-1:0]};

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            z_low_q[i+1]   <= {LOW_W{1'b0}};
            z_high_q[i+1]  <= {HIGH_W{1'b0}};
            z_carry_q[i+1] <= 1'b0;
          end else if (valid_q[i]) begin
            z_low_q[i+1] <= low_sum[LOW_W-1:0];
            z_high_q[i+1] <= z_high_q[i] + step[AW-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, z_carry_q[i]};
            z_carry_q[i+1] <= low_sum[LOW_W];
          end
        end
      end
    end
  endgenerate

  // the last carry joins the high half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q[ITER+2] <= 1'b0;
      tag_q[ITER+2]   <= {TW{1'b0}};
      angle_q         <= {AW{1'b0}};
    end else begin
      valid_q[ITER+2] <= valid_q[ITER+1];
      if (valid_q[ITER+1]) begin
        tag_q[ITER+2] <= tag_q[ITER+1];
        angle_q <= {z_high_q[ITER+1] + {{(HIGH_W - 1) {1'b0}}, z_carry_q[ITER+1]}, z_low_q[ITER+1]};
      end
    end
  end

  wire [2*DW-1:0] unused_vector = {x_q[ITER], y_q[ITER]};

  assign out_valid = valid_q[ITER+2];
  assign out_angle = angle_q;
  assign out_tag   = tag_q[ITER+2];

endmodule
