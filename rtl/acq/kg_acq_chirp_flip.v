module kg_acq_chirp_flip #(
    parameter integer Z_W    = 27,
    parameter integer MS_MAX = 10
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        start,
    input  wire [                 3:0] seg_count,
    input  wire [(MS_MAX+1)*2*Z_W-1:0] seg_sums,
    output reg                         done,
    output reg                         flip,
    output reg  [                 3:0] boundary
);

  // A step's real part reaches 2^29 when both parts of two successive sums are -2^14, so the
  // steps carry one bit over twice the operand width and their quantized parts 17 bits.
  localparam integer A_W = 15;
  localparam integer W_W = 2 * A_W + 1;
  localparam integer STEP_Q_W = W_W - 14;
  localparam integer OP_A_W = STEP_Q_W;
  localparam integer OP_B_W = 9;
  localparam integer PROD_W = OP_A_W + OP_B_W;
  localparam integer ACC_W = 34;
  localparam integer HALF_W = ACC_W / 2;
  localparam integer Q_W = 16;
  localparam integer SUM_W = 40;
  localparam integer SUM_HALF = SUM_W / 2;
  localparam integer ITEMS = 16;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SCAN = 3'd1;
  localparam [2:0] ST_STEP = 3'd2;
  localparam [2:0] ST_TEST = 3'd3;
  localparam [2:0] ST_END = 3'd4;
  localparam [2:0] ST_DECIDE = 3'd5;

  // The products run through one multiply of 17 by 9 bits: each product is two terms, one
  // operand times the upper and the lower byte of the 16-bit other. A term is added to
  // the accumulators in two cycles, the lower 17 bits and then the upper 17 with the carry,
  // so the loop holds no wide carry chain; it runs once per job.
  reg [2:0] state;
  reg [3:0] item;
  reg [4:0] term;
  reg [HALF_W-1:0] term_high_q;
  reg [Z_W-1:0] z_or;
  reg [4:0] shift;
  reg signed [A_W-1:0] a_re;
  reg signed [A_W-1:0] a_im;
  reg signed [A_W-1:0] b_re;
  reg signed [A_W-1:0] b_im;
  reg signed [W_W-1:0] w_re[1:MS_MAX];
  reg signed [W_W-1:0] w_im[1:MS_MAX];
  reg [ACC_W-HALF_W-1:0] other_step_re;
  reg [ACC_W-HALF_W-1:0] other_step_im;
  reg other_carry_re;
  reg other_carry_im;
  reg signed [Q_W-1:0] total_re_q;
  reg signed [Q_W-1:0] total_im_q;
  reg signed [Q_W-1:0] total_im_neg_q;
  reg signed [STEP_Q_W-1:0] wq_re;
  reg signed [STEP_Q_W-1:0] wq_im;
  reg signed [ACC_W-1:0] lowest;
  reg [3:0] candidate;
  reg sum_low_step;
  reg sum_high_step;
  reg [5:0] finish;
  reg signed [ACC_W-1:0] along_q;
  reg [ACC_W-1:0] across_q;
  reg [SUM_W-1:0] along_sum;
  reg [SUM_W-1:0] across_sum;
  reg along_carry;
  reg across_carry;
  reg [SUM_W-1:0] scaled_a;
  reg [SUM_W-1:0] scaled_b;
  reg [SUM_W-1:0] lowest_scaled;
  reg [SUM_W-1:0] across_three;
  reg [SUM_W-1:0] threshold;
  reg [SUM_W-1:0] margin;
  reg [SUM_W-1:0] along_back;
  reg back_carry;
  reg scaled_carry;
  reg three_carry;
  reg threshold_carry;
  reg margin_carry;
  integer step_index;

  // multiply and accumulate
  wire [4:0] term_less_two = term - 5'd2;
  wire [2:0] slot = term_less_two[3:1];
  wire step_issue = (state == ST_STEP) && (term >= 5'd2) && (term <= 5'd16) && !term[0];
  wire test_issue = (state == ST_TEST) && (term >= 5'd2) && (term <= 5'd16) && !term[0];
  reg signed [OP_A_W-1:0] op_a;
  reg signed [OP_B_W-1:0] op_b;
  reg op_upper;
  reg op_imaginary;
  reg op_valid;
  reg signed [OP_A_W+3:0] part_high;
  reg signed [OP_A_W+5:0] part_low;
  reg part_upper;
  reg part_imaginary;
  reg part_valid;
  reg signed [PROD_W-1:0] product;
  reg product_upper;
  reg product_imaginary;
  reg product_valid;
  reg [HALF_W:0] sum_low[0:1];
  reg sum_imaginary;
  reg sum_valid;
  reg [ACC_W-1:0] acc[0:1];
  reg [ACC_W-1:0] total[0:1];

  // sums and steps over all 16 item values, zero past the segments, so that no read of the
  // 4-bit item leaves its array
  wire [2*Z_W-1:0] seg_pair[0:ITEMS-1];
  wire signed [W_W-1:0] w_re_item[0:ITEMS-1];
  wire signed [W_W-1:0] w_im_item[0:ITEMS-1];

  genvar item_value;
  generate
    for (item_value = 0; item_value < ITEMS; item_value = item_value + 1) begin : g_item
      if (item_value <= MS_MAX) begin : g_seg
        assign seg_pair[item_value] = seg_sums[2*item_value*Z_W+:2*Z_W];
      end else begin : g_seg_none
        assign seg_pair[item_value] = {(2 * Z_W) {1'b0}};
      end
      if (item_value >= 1 && item_value <= MS_MAX) begin : g_step
        assign w_re_item[item_value] = w_re[item_value];
        assign w_im_item[item_value] = w_im[item_value];
      end else begin : g_step_none
        assign w_re_item[item_value] = {W_W{1'b0}};
        assign w_im_item[item_value] = {W_W{1'b0}};
      end
    end
  endgenerate

  wire [3:0] item_back = item - 1'b1;
  wire signed [OP_A_W+5:0] part_low_shifted = part_low >>> 5;
  wire signed [OP_A_W+3:0] part_product_upper = part_high + part_low_shifted[OP_A_W+3:0];
  wire signed [Z_W-1:0] z_re_now = seg_pair[item][Z_W-1:0];
  wire signed [Z_W-1:0] z_im_now = seg_pair[item][2*Z_W-1:Z_W];
  wire signed [Z_W-1:0] z_re_back = seg_pair[item_back][Z_W-1:0];
  wire signed [Z_W-1:0] z_im_back = seg_pair[item_back][2*Z_W-1:Z_W];
  wire signed [Z_W-1:0] shifted_re_now = z_re_now >>> shift;
  wire signed [Z_W-1:0] shifted_im_now = z_im_now >>> shift;
  wire signed [Z_W-1:0] shifted_re_back = z_re_back >>> shift;
  wire signed [Z_W-1:0] shifted_im_back = z_im_back >>> shift;
  wire [Z_W-1:0] abs_re = z_re_now[Z_W-1] ? -z_re_now : z_re_now;
  wire [Z_W-1:0] abs_im = z_im_now[Z_W-1] ? -z_im_now : z_im_now;
  wire signed [W_W-1:0] w_re_q = w_re_item[item] >>> 14;
  wire signed [W_W-1:0] w_im_q = w_im_item[item] >>> 14;
  wire [ACC_W-1:0] step_re_wide = {{(ACC_W - W_W) {w_re_item[item][W_W-1]}}, w_re_item[item]};
  wire [ACC_W-1:0] step_im_wide = {{(ACC_W - W_W) {w_im_item[item][W_W-1]}}, w_im_item[item]};
  wire [HALF_W:0] other_re_low = {1'b0, total[0][HALF_W-1:0]} + {1'b0, ~step_re_wide[HALF_W-1:0]} +
      {{HALF_W{1'b0}}, 1'b1};
  wire [HALF_W:0] other_im_low = {1'b0, total[1][HALF_W-1:0]} + {1'b0, ~step_im_wide[HALF_W-1:0]} +
      {{HALF_W{1'b0}}, 1'b1};
  wire [ACC_W-HALF_W:0] other_re_high = {1'b0, total[0][ACC_W-1:HALF_W]} + {1'b0, ~other_step_re} +
      {{(ACC_W - HALF_W) {1'b0}}, other_carry_re};
  wire [ACC_W-HALF_W:0] other_im_high = {1'b0, total[1][ACC_W-1:HALF_W]} + {1'b0, ~other_step_im} +
      {{(ACC_W - HALF_W) {1'b0}}, other_carry_im};
  wire signed [ACC_W-1:0] product_wide = {{(ACC_W - PROD_W) {product[PROD_W-1]}}, product};
  wire signed [ACC_W-1:0] product_term = product_upper ? product_wide <<< 8 : product_wide;
  wire signed [ACC_W-1:0] test = $signed(acc[0]);
  wire signed [ACC_W-1:0] across = $signed(acc[1]);
  wire [ACC_W-1:0] across_abs = across[ACC_W-1] ? -across : across;
  wire [SUM_W-1:0] lowest_wide = {{(SUM_W - ACC_W) {lowest[ACC_W-1]}}, lowest};
  wire [SUM_W-1:0] along_wide = {{(SUM_W - ACC_W) {along_q[ACC_W-1]}}, along_q};
  wire [SUM_W-1:0] across_wide = {{(SUM_W - ACC_W) {1'b0}}, across_q};
  wire [SUM_W-1:0] along_two = along_back << 1;
  wire [SUM_W-1:0] lowest_two_not = ~(lowest_wide << 1);
  wire [SUM_W-1:0] three_not = ~across_three;
  wire test_below = ($signed(
      test[ACC_W-1:HALF_W]
  ) < $signed(
      lowest[ACC_W-1:HALF_W]
  )) ||
      ((test[ACC_W-1:HALF_W] == lowest[ACC_W-1:HALF_W]) && (test[HALF_W-1:0] < lowest[HALF_W-1:0]));

  // the kept parts are narrow by construction
  wire unused_bits = &{
    1'b0,
    shifted_re_now[Z_W-1:A_W],
    shifted_im_now[Z_W-1:A_W],
    shifted_re_back[Z_W-1:A_W],
    shifted_im_back[Z_W-1:A_W],
    other_re_high[ACC_W-HALF_W],
    other_im_high[ACC_W-HALF_W],
    other_re_high[0],
    other_im_high[0],
    other_re_low[HALF_W-1:0],
    other_im_low[HALF_W-1:0],
    term_less_two[4],
    part_low_shifted[OP_A_W+5:OP_A_W+4],
    term_less_two[0],
    w_re_q[W_W-1:STEP_Q_W],
    w_im_q[W_W-1:STEP_Q_W],
    1'b0
  };

  // bit length of the sums, less the 14 bits kept
  function [4:0] shift_of;
    input [Z_W-1:0] value;
    integer k;
    begin
      shift_of = 5'd0;
      for (k = A_W - 1; k < Z_W; k = k + 1) begin
        if (value[k]) begin
          shift_of = k[4:0] - 5'd13;
        end
      end
    end
  endfunction

  // terms of a boundary: slots 0 to 3 of the real part a_re b_re + a_im b_im, 4 to 7 of the
  // imaginary part a_im b_re - a_re b_im; the upper byte of the second operand first
  function signed [OP_A_W-1:0] step_a;
    input [1:0] index;
    input signed [A_W-1:0] a_re_in;
    input signed [A_W-1:0] a_im_in;
    begin
      case (index)
        2'd0: step_a = {{(OP_A_W - A_W) {a_re_in[A_W-1]}}, a_re_in};
        2'd1: step_a = {{(OP_A_W - A_W) {a_im_in[A_W-1]}}, a_im_in};
        2'd2: step_a = {{(OP_A_W - A_W) {a_im_in[A_W-1]}}, a_im_in};
        default: step_a = -$signed({{(OP_A_W - A_W) {a_re_in[A_W-1]}}, a_re_in});
      endcase
    end
  endfunction

  function signed [OP_B_W-1:0] byte_of;
    input signed [Q_W-1:0] value;
    input upper;
    begin
      byte_of = upper ? {{(OP_B_W - 8) {value[Q_W-1]}}, value[Q_W-1:8]} : {1'b0, value[7:0]};
    end
  endfunction

  function signed [Q_W-1:0] widen;
    input signed [A_W-1:0] value;
    begin
      widen = {value[A_W-1], value};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      item <= 4'd0;
      term <= 5'd0;
      op_valid <= 1'b0;
      done <= 1'b0;
      flip <= 1'b0;
      boundary <= 4'd0;
      candidate <= 4'd0;
      sum_low_step <= 1'b0;
      sum_high_step <= 1'b0;
      finish <= 6'd0;
    end else begin
      done <= 1'b0;

      // registered steps of the sums, so that no count decode sits in front of an add
      sum_low_step <= (state == ST_TEST) && (term == 5'd21);
      sum_high_step <= sum_low_step;
      finish <= {finish[4:0], (state == ST_TEST) && (term == 5'd23) && (item == seg_count - 1'b1)};
      op_valid <= step_issue || test_issue;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_SCAN;
            item <= 4'd0;
            flip <= 1'b0;
            boundary <= 4'd0;
            candidate <= 4'd0;
          end
        end

        // magnitude bits of the segment sums
        ST_SCAN: begin
          item <= item + 1'b1;
          if (item == seg_count - 1'b1) begin
            state <= ST_STEP;
            item  <= 4'd1;
            term  <= 5'd0;
          end
        end

        // phase step of each boundary, the segment times the conjugate of the one before;
        // the eight terms issue every other cycle from count 2, so that each finds the
        // accumulator written, and the step is stored at count 21
        ST_STEP: begin
          term <= term + 1'b1;
          if (term == 5'd21) begin
            term <= 5'd0;
            item <= item + 1'b1;
            if (item == seg_count - 1'b1) begin
              state <= ST_TEST;
              item  <= 4'd1;
            end
          end
        end

        // boundary tests against the sum of the other steps: four terms along it and four across
        // it, the comparison at count 21 and the sums at counts 22 and 23
        ST_TEST: begin
          term <= term + 1'b1;
          if (term == 5'd21 && test_below) begin
            candidate <= item;
          end
          if (term == 5'd23) begin
            term <= 5'd0;
            item <= item + 1'b1;
            if (item == seg_count - 1'b1) begin
              state <= ST_DECIDE;
            end
          end
        end

        // the lowest step must lie further below zero than half the mean step across, and the
        // steps along with the lowest turned back must exceed one and a half times those
        // across; the sums take two cycles each, the decision is made in the sixth
        ST_DECIDE: begin
          if (finish[5]) begin
            if ((candidate != 4'd0) && threshold[SUM_W-1] && !margin[SUM_W-1] &&
                (margin != {SUM_W{1'b0}})) begin
              flip <= 1'b1;
              boundary <= candidate;
            end
            state <= ST_END;
          end
        end
        ST_END: begin
          done  <= 1'b1;
          state <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // operands, products and accumulators
  always @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      z_or <= {Z_W{1'b0}};
      total[0] <= {ACC_W{1'b0}};
      total[1] <= {ACC_W{1'b0}};
      lowest <= {ACC_W{1'b0}};
      along_sum <= {SUM_W{1'b0}};
      across_sum <= {SUM_W{1'b0}};
    end
    if (state == ST_SCAN) begin
      z_or <= z_or | abs_re | abs_im;
    end
    if (state == ST_STEP && term == 5'd0) begin
      shift  <= shift_of(z_or);
      acc[0] <= {ACC_W{1'b0}};
      acc[1] <= {ACC_W{1'b0}};
    end
    if (state == ST_STEP && term == 5'd1) begin
      a_re <= shifted_re_now[A_W-1:0];
      a_im <= shifted_im_now[A_W-1:0];
      b_re <= shifted_re_back[A_W-1:0];
      b_im <= shifted_im_back[A_W-1:0];
    end
    for (step_index = 1; step_index <= MS_MAX; step_index = step_index + 1) begin
      if (state == ST_STEP && term == 5'd21 && item == step_index[3:0]) begin
        w_re[step_index] <= acc[0][W_W-1:0];
        w_im[step_index] <= acc[1][W_W-1:0];
      end
    end
    // reference of the boundary, the summed step less its own, in two halves
    if (state == ST_TEST && term == 5'd0) begin
      wq_re <= w_re_q[STEP_Q_W-1:0];
      wq_im <= w_im_q[STEP_Q_W-1:0];
      other_step_re <= step_re_wide[ACC_W-1:HALF_W];
      other_step_im <= step_im_wide[ACC_W-1:HALF_W];
      other_carry_re <= other_re_low[HALF_W];
      other_carry_im <= other_im_low[HALF_W];
      acc[0] <= {ACC_W{1'b0}};
      acc[1] <= {ACC_W{1'b0}};
    end
    if (state == ST_TEST && term == 5'd1) begin
      total_re_q <= other_re_high[ACC_W-HALF_W-1:1];
      total_im_q <= other_im_high[ACC_W-HALF_W-1:1];
    end
    if (state == ST_TEST && term == 5'd2) begin
      total_im_neg_q <= -total_im_q;
    end
    if (state == ST_TEST && term == 5'd21) begin
      if (test_below) begin
        lowest <= test;
      end
      along_q  <= test;
      across_q <= across_abs;
    end
    if (sum_low_step) begin
      {along_carry, along_sum[SUM_HALF-1:0]} <= {1'b0, along_sum[SUM_HALF-1:0]} +
          {1'b0, along_wide[SUM_HALF-1:0]};
      {across_carry, across_sum[SUM_HALF-1:0]} <= {1'b0, across_sum[SUM_HALF-1:0]} +
          {1'b0, across_wide[SUM_HALF-1:0]};
    end
    if (sum_high_step) begin
      along_sum[SUM_W-1:SUM_HALF] <= along_sum[SUM_W-1:SUM_HALF] +
          along_wide[SUM_W-1:SUM_HALF] + {{(SUM_HALF - 1) {1'b0}}, along_carry};
      across_sum[SUM_W-1:SUM_HALF] <= across_sum[SUM_W-1:SUM_HALF] +
          across_wide[SUM_W-1:SUM_HALF] + {{(SUM_HALF - 1) {1'b0}}, across_carry};
    end

    // 2P times the lowest step as 16 + 4 or 8 + 0 times it, the windows having 10 or 4
    // boundaries, three times the sum across and the sum along less twice the lowest; then
    // the threshold sum and the margin of twice that over three times the sum across, each
    // add in two halves
    if (finish[0]) begin
      scaled_a <= (seg_count > 4'd5) ? (lowest_wide << 4) : (lowest_wide << 3);
      scaled_b <= (seg_count > 4'd5) ? (lowest_wide << 2) : {SUM_W{1'b0}};
    end
    if (finish[1]) begin
      {scaled_carry, lowest_scaled[SUM_HALF-1:0]} <= {1'b0, scaled_a[SUM_HALF-1:0]} +
          {1'b0, scaled_b[SUM_HALF-1:0]};
      {back_carry, along_back[SUM_HALF-1:0]} <= {1'b0, along_sum[SUM_HALF-1:0]} +
          {1'b0, lowest_two_not[SUM_HALF-1:0]} + {{SUM_HALF{1'b0}}, 1'b1};
      {three_carry, across_three[SUM_HALF-1:0]} <= {1'b0, across_sum[SUM_HALF-1:0]} +
          {1'b0, across_sum[SUM_HALF-2:0], 1'b0};
    end
    if (finish[2]) begin
      lowest_scaled[SUM_W-1:SUM_HALF] <= scaled_a[SUM_W-1:SUM_HALF] +
          scaled_b[SUM_W-1:SUM_HALF] + {{(SUM_HALF - 1) {1'b0}}, scaled_carry};
      along_back[SUM_W-1:SUM_HALF] <= along_sum[SUM_W-1:SUM_HALF] +
          lowest_two_not[SUM_W-1:SUM_HALF] + {{(SUM_HALF - 1) {1'b0}}, back_carry};
      across_three[SUM_W-1:SUM_HALF] <= across_sum[SUM_W-1:SUM_HALF] +
          across_sum[SUM_W-2:SUM_HALF-1] + {{(SUM_HALF - 1) {1'b0}}, three_carry};
    end
    if (finish[3]) begin
      {threshold_carry, threshold[SUM_HALF-1:0]} <= {1'b0, lowest_scaled[SUM_HALF-1:0]} +
          {1'b0, across_sum[SUM_HALF-1:0]};
      {margin_carry, margin[SUM_HALF-1:0]} <= {1'b0, along_two[SUM_HALF-1:0]} +
          {1'b0, three_not[SUM_HALF-1:0]} + {{SUM_HALF{1'b0}}, 1'b1};
    end
    if (finish[4]) begin
      threshold[SUM_W-1:SUM_HALF] <= lowest_scaled[SUM_W-1:SUM_HALF] +
          across_sum[SUM_W-1:SUM_HALF] + {{(SUM_HALF - 1) {1'b0}}, threshold_carry};
      margin[SUM_W-1:SUM_HALF] <= along_two[SUM_W-1:SUM_HALF] +
          three_not[SUM_W-1:SUM_HALF] + {{(SUM_HALF - 1) {1'b0}}, margin_carry};
    end

    // operands of a term
    if (step_issue) begin
      op_a <= step_a(slot[2:1], a_re, a_im);
      op_b <= byte_of(widen(slot[1] ? b_im : b_re), !slot[0]);
      op_upper <= !slot[0];
      op_imaginary <= slot[2];
    end else if (test_issue) begin
      op_a <= (slot[2] ^ slot[1]) ? wq_im : wq_re;
      op_b <= byte_of(
          slot[2] ? (slot[1] ? total_im_neg_q : total_re_q) : (slot[1] ? total_im_q : total_re_q),
          !slot[0]
      );
      op_upper <= !slot[0];
      op_imaginary <= slot[2];
    end

    // the 9-bit operand in a signed upper 4 and an unsigned lower 5 bits
    part_high <= op_a * $signed(op_b[OP_B_W-1:5]);
    part_low <= op_a * $signed({1'b0, op_b[4:0]});
    part_upper <= op_upper;
    part_imaginary <= op_imaginary;
    product <= {part_product_upper[PROD_W-6:0], part_low[4:0]};
    product_upper <= part_upper;
    product_imaginary <= part_imaginary;

    // lower half, then the upper half with the carry; the step terms also go into the total
    sum_low[0] <= {1'b0, acc[product_imaginary][HALF_W-1:0]} + {1'b0, product_term[HALF_W-1:0]};
    sum_low[1] <= {1'b0, total[product_imaginary][HALF_W-1:0]} + {1'b0, product_term[HALF_W-1:0]};
    sum_imaginary <= product_imaginary;
    if (sum_valid) begin
      acc[sum_imaginary] <= {
        acc[sum_imaginary][ACC_W-1:HALF_W] + term_high_q + {{(HALF_W - 1) {1'b0}}, sum_low[0][HALF_W]},
        sum_low[0][HALF_W-1:0]
      };
      if (state == ST_STEP) begin
        total[sum_imaginary] <= {
          total[sum_imaginary][ACC_W-1:HALF_W] + term_high_q +
              {{(HALF_W - 1) {1'b0}}, sum_low[1][HALF_W]},
          sum_low[1][HALF_W-1:0]
        };
      end
    end
    term_high_q <= product_term[ACC_W-1:HALF_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
      product_valid <= 1'b0;
      sum_valid <= 1'b0;
    end else begin
      part_valid <= op_valid;
      product_valid <= part_valid;
      sum_valid <= product_valid;
    end
  end

endmodule
