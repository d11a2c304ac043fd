module kg_acq_chirp_front #(
    parameter integer LANES  = 4,
    parameter integer WIPE_W = 14,
    parameter integer Y_W    = 19,
    parameter integer Z_W    = 25,
    parameter integer MS_MAX = 10,
    parameter integer AW     = 10
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    size,
    input  wire [             1:0] lag,
    input  wire                    in_valid,
    input  wire                    in_first,
    input  wire [LANES*WIPE_W-1:0] in_re,
    input  wire [LANES*WIPE_W-1:0] in_im,
    input  wire [     2*LANES-1:0] in_chips,
    input  wire                    rd_en,
    input  wire [          AW-1:0] rd_addr,
    output wire [       2*Y_W-1:0] rd_data,
    output reg                     done,
    output reg  [         Y_W-1:0] y_or,
    output wire [MS_MAX*2*Z_W-1:0] z_sums
);

  localparam integer TERM_W = WIPE_W + 1;
  localparam integer BEAT_W = WIPE_W + 3;
  localparam integer ACC_W = Y_W + 2;
  localparam integer HALF_Z_W = 13;

  integer l;
  integer m;

  // despread at the chosen lag
  reg v1;
  reg first1;
  reg signed [TERM_W-1:0] term_re1[0:LANES-1];
  reg signed [TERM_W-1:0] term_im1[0:LANES-1];
  wire [2*LANES-1:0] chips_shifted = in_chips >> lag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1 <= 1'b0;
      first1 <= 1'b0;
    end else begin
      v1 <= in_valid;
      first1 <= in_valid && in_first;
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (chips_shifted[l]) begin
        term_re1[l] <= -$signed({in_re[l*WIPE_W+WIPE_W-1], in_re[l*WIPE_W+:WIPE_W]});
        term_im1[l] <= -$signed({in_im[l*WIPE_W+WIPE_W-1], in_im[l*WIPE_W+:WIPE_W]});
      end else begin
        term_re1[l] <= $signed({in_re[l*WIPE_W+WIPE_W-1], in_re[l*WIPE_W+:WIPE_W]});
        term_im1[l] <= $signed({in_im[l*WIPE_W+WIPE_W-1], in_im[l*WIPE_W+:WIPE_W]});
      end
    end
  end

  // beat sums
  reg v2;
  reg first2;
  reg signed [TERM_W:0] pair_re2[0:1];
  reg signed [TERM_W:0] pair_im2[0:1];
  reg v3;
  reg first3;
  reg signed [BEAT_W-1:0] beat_re3;
  reg signed [BEAT_W-1:0] beat_im3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2 <= 1'b0;
      first2 <= 1'b0;
      v3 <= 1'b0;
      first3 <= 1'b0;
    end else begin
      v2 <= v1;
      first2 <= first1;
      v3 <= v2;
      first3 <= first2;
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < 2; m = m + 1) begin
      pair_re2[m] <= term_re1[2*m] + term_re1[2*m+1];
      pair_im2[m] <= term_im1[2*m] + term_im1[2*m+1];
    end
    beat_re3 <= pair_re2[0] + pair_re2[1];
    beat_im3 <= pair_im2[0] + pair_im2[1];
  end

  // decimation: 16 beats at the 4,096 rate, 64 at the 16,384 rate
  reg [5:0] group_beat;
  reg signed [ACC_W-1:0] acc_re;
  reg signed [ACC_W-1:0] acc_im;
  reg sum_v4;
  reg signed [ACC_W-1:0] sum_re4;
  reg signed [ACC_W-1:0] sum_im4;
  wire [5:0] group_last = size ? 6'd63 : 6'd15;
  wire signed [ACC_W-1:0] beat_re_wide = {{(ACC_W - BEAT_W) {beat_re3[BEAT_W-1]}}, beat_re3};
  wire signed [ACC_W-1:0] beat_im_wide = {{(ACC_W - BEAT_W) {beat_im3[BEAT_W-1]}}, beat_im3};
  wire [5:0] group_now = first3 ? 6'd0 : group_beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_beat <= 6'd0;
      acc_re <= {ACC_W{1'b0}};
      acc_im <= {ACC_W{1'b0}};
      sum_v4 <= 1'b0;
    end else begin
      sum_v4 <= 1'b0;
      if (v3) begin
        if (group_now == 6'd0) begin
          acc_re <= beat_re_wide;
          acc_im <= beat_im_wide;
        end else begin
          acc_re <= acc_re + beat_re_wide;
          acc_im <= acc_im + beat_im_wide;
        end
        group_beat <= (group_now == group_last) ? 6'd0 : group_now + 1'b1;
        sum_v4 <= (group_now == group_last);
      end
    end
  end

  always @(posedge clk) begin
    sum_re4 <= (group_now == 6'd0) ? beat_re_wide : acc_re + beat_re_wide;
    sum_im4 <= (group_now == 6'd0) ? beat_im_wide : acc_im + beat_im_wide;
  end

  // rounding of the 16,384 rate
  reg y_v5;
  reg signed [Y_W-1:0] y_re5;
  reg signed [Y_W-1:0] y_im5;
  wire signed [ACC_W-1:0] round_re = (sum_re4 + 2) >>> 2;
  wire signed [ACC_W-1:0] round_im = (sum_im4 + 2) >>> 2;
  wire unused_round = &{1'b0, round_re[ACC_W-1:Y_W], round_im[ACC_W-1:Y_W], 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_v5 <= 1'b0;
    end else begin
      y_v5 <= sum_v4;
    end
  end

  always @(posedge clk) begin
    y_re5 <= size ? round_re[Y_W-1:0] : sum_re4[Y_W-1:0];
    y_im5 <= size ? round_im[Y_W-1:0] : sum_im4[Y_W-1:0];
  end

  // decimated sequence, millisecond sums and the magnitude bits
  reg [AW-1:0] sample;
  reg signed [Z_W-1:0] z_acc_re;
  reg signed [Z_W-1:0] z_acc_im;
  reg z_store6;
  reg z_high;
  reg z_end;
  reg z_last;
  reg [HALF_Z_W:0] z_low_re;
  reg [HALF_Z_W:0] z_low_im;
  reg [Z_W-HALF_Z_W-1:0] y_high_re;
  reg [Z_W-HALF_Z_W-1:0] y_high_im;
  reg [3:0] z_ms6;
  reg last6;
  reg abs_v6;
  reg [Y_W-1:0] abs_re6;
  reg [Y_W-1:0] abs_im6;
  reg signed [Z_W-1:0] z_re[0:MS_MAX-1];
  reg signed [Z_W-1:0] z_im[0:MS_MAX-1];
  wire [AW-1:0] sample_last = size ? 10'd255 : 10'd639;
  wire signed [Z_W-1:0] y_re_wide = {{(Z_W - Y_W) {y_re5[Y_W-1]}}, y_re5};
  wire signed [Z_W-1:0] y_im_wide = {{(Z_W - Y_W) {y_im5[Y_W-1]}}, y_im5};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample <= {AW{1'b0}};
      z_acc_re <= {Z_W{1'b0}};
      z_acc_im <= {Z_W{1'b0}};
      z_store6 <= 1'b0;
      z_high <= 1'b0;
      z_end <= 1'b0;
      z_last <= 1'b0;
      z_ms6 <= 4'd0;
      last6 <= 1'b0;
      abs_v6 <= 1'b0;
      done <= 1'b0;
      y_or <= {Y_W{1'b0}};
    end else begin
      z_store6 <= 1'b0;
      z_high <= 1'b0;
      last6 <= 1'b0;
      abs_v6 <= y_v5;
      done <= last6;
      // A sample is added to its millisecond sum in two cycles, the lower 13 bits and then the
      // upper 12 with the carry, and the sum is cleared in the cycle it is stored; decimated
      // samples come at least 16 cycles apart.
      if (first1) begin
        sample <= {AW{1'b0}};
        y_or <= {Y_W{1'b0}};
        z_acc_re <= {Z_W{1'b0}};
        z_acc_im <= {Z_W{1'b0}};
      end else if (z_store6) begin
        z_acc_re <= {Z_W{1'b0}};
        z_acc_im <= {Z_W{1'b0}};
      end else if (z_high) begin
        z_acc_re <= {
          z_acc_re[Z_W-1:HALF_Z_W] + y_high_re + {{(Z_W - HALF_Z_W - 1) {1'b0}}, z_low_re[HALF_Z_W]},
          z_low_re[HALF_Z_W-1:0]
        };
        z_acc_im <= {
          z_acc_im[Z_W-1:HALF_Z_W] + y_high_im + {{(Z_W - HALF_Z_W - 1) {1'b0}}, z_low_im[HALF_Z_W]},
          z_low_im[HALF_Z_W-1:0]
        };
        z_store6 <= z_end;
        last6 <= z_last;
      end else if (y_v5) begin
        sample <= sample + 1'b1;
        z_low_re <= {1'b0, z_acc_re[HALF_Z_W-1:0]} + {1'b0, y_re_wide[HALF_Z_W-1:0]};
        z_low_im <= {1'b0, z_acc_im[HALF_Z_W-1:0]} + {1'b0, y_im_wide[HALF_Z_W-1:0]};
        y_high_re <= y_re_wide[Z_W-1:HALF_Z_W];
        y_high_im <= y_im_wide[Z_W-1:HALF_Z_W];
        z_high <= 1'b1;
        z_end <= (sample[5:0] == 6'd63);
        z_ms6 <= sample[9:6];
        z_last <= (sample == sample_last);
      end
      if (abs_v6) begin
        y_or <= y_or | abs_re6 | abs_im6;
      end
    end
  end

  always @(posedge clk) begin
    abs_re6 <= y_re5[Y_W-1] ? -y_re5 : y_re5;
    abs_im6 <= y_im5[Y_W-1] ? -y_im5 : y_im5;
    if (z_store6) begin
      for (m = 0; m < MS_MAX; m = m + 1) begin
        if (z_ms6 == m[3:0]) begin
          z_re[m] <= z_acc_re;
          z_im[m] <= z_acc_im;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < MS_MAX; g = g + 1) begin : g_sum
      assign z_sums[2*g*Z_W+:Z_W] = z_re[g];
      assign z_sums[(2*g+1)*Z_W+:Z_W] = z_im[g];
    end
  endgenerate

  kg_lib_ram_1r1w #(
      .WIDTH(2 * Y_W),
      .DEPTH(1 << AW),
      .AW(AW)
  ) u_samples (
      .clk(clk),
      .wr_en(y_v5),
      .wr_addr(sample),
      .wr_data({y_im5, y_re5}),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

endmodule
