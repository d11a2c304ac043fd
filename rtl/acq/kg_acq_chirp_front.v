module kg_acq_chirp_front #(
    parameter integer LANES  = 4,
    parameter integer WIPE_W = 14,
    parameter integer Y_W    = 19,
    parameter integer Z_W    = 27,
    parameter integer MS_MAX = 10,
    parameter integer AW     = 10,
    parameter integer D_W    = 14
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        size,
    input  wire [                 1:0] lag,
    input  wire [             D_W-1:0] delay,
    input  wire                        in_valid,
    input  wire                        in_first,
    input  wire [    LANES*WIPE_W-1:0] in_re,
    input  wire [    LANES*WIPE_W-1:0] in_im,
    input  wire [         2*LANES-1:0] in_chips,
    input  wire                        rd_en,
    input  wire [              AW-1:0] rd_addr,
    output wire [           2*Y_W-1:0] rd_data,
    output reg                         done,
    output reg  [             Y_W-1:0] y_or,
    output wire [(MS_MAX+1)*2*Z_W-1:0] seg_sums,
    output wire [    MS_MAX*2*Y_W-1:0] alt_values
);

  localparam integer TERM_W = WIPE_W + 1;
  localparam integer BEAT_W = WIPE_W + 3;
  localparam integer ACC_W = Y_W + 2;
  localparam integer ALT_W = ACC_W + 1;
  localparam integer POS_W = D_W - 2;

  integer l;
  integer m;

  // beat position in the code period and the beat that holds a period boundary
  reg [POS_W-1:0] period_beat;
  reg [3:0] window_ms;
  reg v1;
  reg first1;
  reg edge1;
  reg last1;
  wire [POS_W-1:0] period_last = size ? {POS_W{1'b1}} : {{(POS_W - 10) {1'b0}}, 10'h3FF};
  wire [POS_W-1:0] edge_beat = size ? delay[D_W-1:2] : {{(POS_W - 10) {1'b0}}, delay[11:2]};
  wire [3:0] window_last = size ? 4'd3 : 4'd9;
  wire [POS_W-1:0] beat_now = in_first ? {POS_W{1'b0}} : period_beat;
  wire [3:0] ms_now = in_first ? 4'd0 : window_ms;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1 <= 1'b0;
      first1 <= 1'b0;
      edge1 <= 1'b0;
      last1 <= 1'b0;
      period_beat <= {POS_W{1'b0}};
      window_ms <= 4'd0;
    end else begin
      v1 <= in_valid;
      first1 <= in_valid && in_first;
      edge1 <= in_valid && (beat_now == edge_beat);
      last1 <= in_valid && (beat_now == period_last) && (ms_now == window_last);
      if (in_valid) begin
        period_beat <= (beat_now == period_last) ? {POS_W{1'b0}} : beat_now + 1'b1;
        window_ms   <= (beat_now == period_last) ? ms_now + 1'b1 : ms_now;
      end
    end
  end

  // despread at the chosen lag
  reg signed [TERM_W-1:0] term_re1[0:LANES-1];
  reg signed [TERM_W-1:0] term_im1[0:LANES-1];
  wire [2*LANES-1:0] chips_shifted = in_chips >> lag;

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

  // beat sums, and the lanes ahead of a boundary
  reg v2;
  reg first2;
  reg edge2;
  reg last2;
  reg signed [TERM_W:0] pair_re2[0:1];
  reg signed [TERM_W:0] pair_im2[0:1];
  reg signed [TERM_W:0] head_re2;
  reg signed [TERM_W:0] head_im2;
  reg signed [TERM_W-1:0] third_re2;
  reg signed [TERM_W-1:0] third_im2;
  reg v3;
  reg first3;
  reg seg_first3;
  reg edge3;
  reg last3;
  reg signed [BEAT_W-1:0] beat_re3;
  reg signed [BEAT_W-1:0] beat_im3;
  reg signed [BEAT_W-1:0] head_re3;
  reg signed [BEAT_W-1:0] head_im3;
  reg signed [BEAT_W:0] tail_re3;
  reg signed [BEAT_W:0] tail_im3;
  wire [1:0] lane_cut = delay[1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2 <= 1'b0;
      first2 <= 1'b0;
      edge2 <= 1'b0;
      last2 <= 1'b0;
      v3 <= 1'b0;
      first3 <= 1'b0;
      seg_first3 <= 1'b0;
      edge3 <= 1'b0;
      last3 <= 1'b0;
    end else begin
      v2 <= v1;
      first2 <= first1;
      edge2 <= edge1;
      last2 <= last1;
      v3 <= v2;
      first3 <= first2;
      seg_first3 <= first2;
      edge3 <= edge2;
      last3 <= last2;
    end
  end

  always @(posedge clk) begin
    for (m = 0; m < 2; m = m + 1) begin
      pair_re2[m] <= term_re1[2*m] + term_re1[2*m+1];
      pair_im2[m] <= term_im1[2*m] + term_im1[2*m+1];
    end
    case (lane_cut)
      2'd0: begin
        head_re2 <= {(TERM_W + 1) {1'b0}};
        head_im2 <= {(TERM_W + 1) {1'b0}};
      end
      2'd1: begin
        head_re2 <= {term_re1[0][TERM_W-1], term_re1[0]};
        head_im2 <= {term_im1[0][TERM_W-1], term_im1[0]};
      end
      default: begin
        head_re2 <= term_re1[0] + term_re1[1];
        head_im2 <= term_im1[0] + term_im1[1];
      end
    endcase
    third_re2 <= (lane_cut == 2'd3) ? term_re1[2] : {TERM_W{1'b0}};
    third_im2 <= (lane_cut == 2'd3) ? term_im1[2] : {TERM_W{1'b0}};
    beat_re3 <= pair_re2[0] + pair_re2[1];
    beat_im3 <= pair_im2[0] + pair_im2[1];
    head_re3 <= {head_re2[TERM_W], head_re2} + {{2{third_re2[TERM_W-1]}}, third_re2};
    head_im3 <= {head_im2[TERM_W], head_im2} + {{2{third_im2[TERM_W-1]}}, third_im2};
    tail_re3  <= {{2{pair_re2[0][TERM_W]}}, pair_re2[0]} + {{2{pair_re2[1][TERM_W]}}, pair_re2[1]} -
        {{2{head_re2[TERM_W]}}, head_re2} - {{3{third_re2[TERM_W-1]}}, third_re2};
    tail_im3  <= {{2{pair_im2[0][TERM_W]}}, pair_im2[0]} + {{2{pair_im2[1][TERM_W]}}, pair_im2[1]} -
        {{2{head_im2[TERM_W]}}, head_im2} - {{3{third_im2[TERM_W-1]}}, third_im2};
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
  wire signed [ACC_W-1:0] head_re_wide = {{(ACC_W - BEAT_W) {head_re3[BEAT_W-1]}}, head_re3};
  wire signed [ACC_W-1:0] head_im_wide = {{(ACC_W - BEAT_W) {head_im3[BEAT_W-1]}}, head_im3};
  wire [5:0] group_now = first3 ? 6'd0 : group_beat;

  // Whether the next beat opens its decimated sample is registered a stage early, so that the
  // wide adds see a flop with few loads and no count decode.
  reg block_start3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_beat <= 6'd0;
      block_start3 <= 1'b1;
      acc_re <= {ACC_W{1'b0}};
      acc_im <= {ACC_W{1'b0}};
      sum_v4 <= 1'b0;
    end else begin
      sum_v4 <= 1'b0;
      block_start3 <= first2 || (v3 ? (group_now == group_last) : (group_beat == 6'd0));
      if (v3) begin
        if (block_start3) begin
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
    sum_re4 <= block_start3 ? beat_re_wide : acc_re + beat_re_wide;
    sum_im4 <= block_start3 ? beat_im_wide : acc_im + beat_im_wide;
  end

  // The alternate of a boundary's decimated sample needs that sample's sum, which is complete
  // up to 63 beats after the boundary, so the part ahead of the boundary is held until then.
  // Boundaries lie at least 1,024 beats apart.
  reg held;
  reg signed [ACC_W-1:0] ahead_re;
  reg signed [ACC_W-1:0] ahead_im;
  reg alt_v5;
  reg signed [ALT_W-1:0] alt_re5;
  reg signed [ALT_W-1:0] alt_im5;
  reg alt_v6;
  reg signed [Y_W-1:0] alt_re6;
  reg signed [Y_W-1:0] alt_im6;
  reg [3:0] alt_index;
  reg signed [Y_W-1:0] alt_re[0:MS_MAX-1];
  reg signed [Y_W-1:0] alt_im[0:MS_MAX-1];
  wire signed [ALT_W-1:0] ahead_re_wide = {ahead_re, 1'b0};
  wire signed [ALT_W-1:0] ahead_im_wide = {ahead_im, 1'b0};
  wire signed [ALT_W-1:0] alt_round_re = (alt_re5 + 2) >>> 2;
  wire signed [ALT_W-1:0] alt_round_im = (alt_im5 + 2) >>> 2;
  wire unused_alt = &{1'b0, alt_round_re[ALT_W-1:Y_W], alt_round_im[ALT_W-1:Y_W], 1'b0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held <= 1'b0;
      alt_v5 <= 1'b0;
      alt_v6 <= 1'b0;
      alt_index <= 4'd0;
    end else begin
      alt_v5 <= sum_v4 && held;
      alt_v6 <= alt_v5;
      if (sum_v4) begin
        held <= 1'b0;
      end
      if (v3 && edge3) begin
        held <= 1'b1;
      end
      if (first1) begin
        alt_index <= 4'd0;
      end else if (alt_v6) begin
        alt_index <= alt_index + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (v3 && edge3) begin
      ahead_re <= block_start3 ? head_re_wide : acc_re + head_re_wide;
      ahead_im <= block_start3 ? head_im_wide : acc_im + head_im_wide;
    end
    alt_re5 <= ahead_re_wide - {sum_re4[ACC_W-1], sum_re4};
    alt_im5 <= ahead_im_wide - {sum_im4[ACC_W-1], sum_im4};
    alt_re6 <= size ? alt_round_re[Y_W-1:0] : alt_re5[Y_W-1:0];
    alt_im6 <= size ? alt_round_im[Y_W-1:0] : alt_im5[Y_W-1:0];
    if (alt_v6) begin
      for (m = 0; m < MS_MAX; m = m + 1) begin
        if (alt_index == m[3:0]) begin
          alt_re[m] <= alt_re6;
          alt_im[m] <= alt_im6;
        end
      end
    end
  end

  // Segment sums, split at the code period boundaries. The last is stored two cycles after the
  // window's last beat, a cycle after the store of a boundary that lies in that beat.
  reg seg_v4;
  reg seg_end4;
  reg seg_end5;
  reg [3:0] seg_index;
  reg signed [Z_W-1:0] seg_acc_re;
  reg signed [Z_W-1:0] seg_acc_im;
  reg signed [Z_W-1:0] seg_base_re;
  reg signed [Z_W-1:0] seg_base_im;
  reg signed [Z_W-1:0] seg_next_re;
  reg signed [Z_W-1:0] seg_next_im;
  reg signed [Z_W-1:0] seg_re4;
  reg signed [Z_W-1:0] seg_im4;
  reg signed [Z_W-1:0] seg_re[0:MS_MAX];
  reg signed [Z_W-1:0] seg_im[0:MS_MAX];
  wire signed [Z_W-1:0] beat_re_seg = {{(Z_W - BEAT_W) {beat_re3[BEAT_W-1]}}, beat_re3};
  wire signed [Z_W-1:0] beat_im_seg = {{(Z_W - BEAT_W) {beat_im3[BEAT_W-1]}}, beat_im3};
  wire signed [Z_W-1:0] head_re_seg = {{(Z_W - BEAT_W) {head_re3[BEAT_W-1]}}, head_re3};
  wire signed [Z_W-1:0] head_im_seg = {{(Z_W - BEAT_W) {head_im3[BEAT_W-1]}}, head_im3};
  wire signed [Z_W-1:0] tail_re_seg = {{(Z_W - BEAT_W - 1) {tail_re3[BEAT_W]}}, tail_re3};
  wire signed [Z_W-1:0] tail_im_seg = {{(Z_W - BEAT_W - 1) {tail_im3[BEAT_W]}}, tail_im3};
  wire signed [Z_W-1:0] seg_sum_re = seg_base_re + beat_re_seg;
  wire signed [Z_W-1:0] seg_sum_im = seg_base_im + beat_im_seg;
  wire signed [Z_W-1:0] seg_end_re = seg_base_re + head_re_seg;
  wire signed [Z_W-1:0] seg_end_im = seg_base_im + head_im_seg;

  // The adders start from a copy of the sum that is cleared a cycle ahead for the first beat
  // of a window, and a boundary beat takes the part after the boundary as formed a stage
  // earlier, so the beat flags select after the adders rather than in front of them.
  always @(*) begin
    seg_next_re = seg_acc_re;
    seg_next_im = seg_acc_im;
    if (v3) begin
      if (edge3) begin
        seg_next_re = tail_re_seg;
        seg_next_im = tail_im_seg;
      end else begin
        seg_next_re = seg_sum_re;
        seg_next_im = seg_sum_im;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_v4 <= 1'b0;
      seg_end4 <= 1'b0;
      seg_end5 <= 1'b0;
      seg_index <= 4'd0;
      seg_acc_re <= {Z_W{1'b0}};
      seg_acc_im <= {Z_W{1'b0}};
      seg_base_re <= {Z_W{1'b0}};
      seg_base_im <= {Z_W{1'b0}};
    end else begin
      seg_v4   <= v3 && edge3;
      seg_end4 <= v3 && last3;
      seg_end5 <= seg_end4;
      if (seg_v4 || seg_end5) begin
        seg_index <= seg_index + 1'b1;
      end
      seg_acc_re  <= seg_next_re;
      seg_acc_im  <= seg_next_im;
      seg_base_re <= (v2 && first2) ? {Z_W{1'b0}} : seg_next_re;
      seg_base_im <= (v2 && first2) ? {Z_W{1'b0}} : seg_next_im;
      if (v3 && seg_first3) begin
        seg_index <= 4'd0;
      end
    end
  end

  always @(posedge clk) begin
    seg_re4 <= seg_end_re;
    seg_im4 <= seg_end_im;
    if (seg_v4 || seg_end5) begin
      for (m = 0; m <= MS_MAX; m = m + 1) begin
        if (seg_index == m[3:0]) begin
          seg_re[m] <= seg_v4 ? seg_re4 : seg_acc_re;
          seg_im[m] <= seg_v4 ? seg_im4 : seg_acc_im;
        end
      end
    end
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

  // decimated sequence and the magnitude bits of it and of the alternates
  reg [AW-1:0] sample;
  reg last6;
  reg abs_v6;
  reg [Y_W-1:0] abs_re6;
  reg [Y_W-1:0] abs_im6;
  reg alt_abs_v7;
  reg [Y_W-1:0] alt_abs_re7;
  reg [Y_W-1:0] alt_abs_im7;
  wire [AW-1:0] sample_last = size ? 10'd255 : 10'd639;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample <= {AW{1'b0}};
      last6 <= 1'b0;
      abs_v6 <= 1'b0;
      alt_abs_v7 <= 1'b0;
      done <= 1'b0;
      y_or <= {Y_W{1'b0}};
    end else begin
      last6 <= y_v5 && (sample == sample_last);
      abs_v6 <= y_v5;
      alt_abs_v7 <= alt_v6;
      done <= last6;
      if (first1) begin
        sample <= {AW{1'b0}};
        y_or   <= {Y_W{1'b0}};
      end else begin
        if (y_v5) begin
          sample <= sample + 1'b1;
        end
        if (abs_v6 && alt_abs_v7) begin
          y_or <= y_or | abs_re6 | abs_im6 | alt_abs_re7 | alt_abs_im7;
        end else if (abs_v6) begin
          y_or <= y_or | abs_re6 | abs_im6;
        end else if (alt_abs_v7) begin
          y_or <= y_or | alt_abs_re7 | alt_abs_im7;
        end
      end
    end
  end

  always @(posedge clk) begin
    abs_re6 <= y_re5[Y_W-1] ? -y_re5 : y_re5;
    abs_im6 <= y_im5[Y_W-1] ? -y_im5 : y_im5;
    alt_abs_re7 <= alt_re6[Y_W-1] ? -alt_re6 : alt_re6;
    alt_abs_im7 <= alt_im6[Y_W-1] ? -alt_im6 : alt_im6;
  end

  genvar g;
  generate
    for (g = 0; g <= MS_MAX; g = g + 1) begin : g_sum
      assign seg_sums[2*g*Z_W+:Z_W] = seg_re[g];
      assign seg_sums[(2*g+1)*Z_W+:Z_W] = seg_im[g];
    end
    for (g = 0; g < MS_MAX; g = g + 1) begin : g_alt
      assign alt_values[2*g*Y_W+:Y_W] = alt_re[g];
      assign alt_values[(2*g+1)*Y_W+:Y_W] = alt_im[g];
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
