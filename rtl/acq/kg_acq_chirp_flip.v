module kg_acq_chirp_flip #(
    parameter integer Z_W    = 25,
    parameter integer MS_MAX = 10
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    start,
    input  wire [             3:0] ms_count,
    input  wire [MS_MAX*2*Z_W-1:0] z_sums,
    output reg                     done,
    output reg                     flip,
    output reg  [             3:0] boundary
);

  localparam integer A_W = 15;
  localparam integer W_W = 2 * A_W;
  localparam integer W_LOW_W = 15;
  localparam integer SUM_W = W_W + 4;
  localparam integer SUM_LOW_W = 17;
  localparam integer Q_W = 16;
  localparam integer T_W = 2 * Q_W + 1;
  localparam integer T_LOW_W = 17;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SCAN = 3'd1;
  localparam [2:0] ST_STEP = 3'd2;
  localparam [2:0] ST_SUM = 3'd3;
  localparam [2:0] ST_TEST = 3'd4;
  localparam [2:0] ST_END = 3'd5;

  integer i;

  reg [2:0] state;
  reg [3:0] item;
  reg [2:0] phase;
  reg [Z_W-1:0] z_or;
  reg [4:0] shift;
  reg signed [W_W-1:0] w_re[1:MS_MAX-1];
  reg signed [W_W-1:0] w_im[1:MS_MAX-1];
  reg [SUM_LOW_W:0] total_re_low;
  reg [SUM_LOW_W:0] total_im_low;
  reg signed [SUM_W-SUM_LOW_W-1:0] total_re_high;
  reg signed [SUM_W-SUM_LOW_W-1:0] total_im_high;
  reg signed [A_W-1:0] a_re;
  reg signed [A_W-1:0] a_im;
  reg signed [A_W-1:0] b_re;
  reg signed [A_W-1:0] b_im;
  reg signed [A_W+7:0] part_high[0:3];
  reg signed [A_W+8:0] part_low[0:3];
  reg signed [W_W-1:0] prod[0:3];
  reg [W_LOW_W:0] w_re_low;
  reg [W_LOW_W:0] w_im_low;
  reg signed [Q_W-1:0] wq_re;
  reg signed [Q_W-1:0] wq_im;
  reg signed [Q_W+7:0] test_high[0:1];
  reg signed [Q_W+8:0] test_low[0:1];
  reg signed [2*Q_W-1:0] test_prod[0:1];
  reg [T_LOW_W:0] test_low_sum;
  reg signed [T_W-1:0] test;
  reg signed [T_W-1:0] lowest;

  wire [3:0] item_back = item - 1'b1;
  wire signed [Z_W-1:0] z_re_now = z_sums[2*item*Z_W+:Z_W];
  wire signed [Z_W-1:0] z_im_now = z_sums[(2*item+1)*Z_W+:Z_W];
  wire signed [Z_W-1:0] z_re_back = z_sums[2*item_back*Z_W+:Z_W];
  wire signed [Z_W-1:0] z_im_back = z_sums[(2*item_back+1)*Z_W+:Z_W];
  wire signed [Z_W-1:0] shifted_re_now = z_re_now >>> shift;
  wire signed [Z_W-1:0] shifted_im_now = z_im_now >>> shift;
  wire signed [Z_W-1:0] shifted_re_back = z_re_back >>> shift;
  wire signed [Z_W-1:0] shifted_im_back = z_im_back >>> shift;
  wire [Z_W-1:0] abs_re = z_re_now[Z_W-1] ? -z_re_now : z_re_now;
  wire [Z_W-1:0] abs_im = z_im_now[Z_W-1] ? -z_im_now : z_im_now;
  wire signed [SUM_W-1:0] total_re = {total_re_high, total_re_low[SUM_LOW_W-1:0]};
  wire signed [SUM_W-1:0] total_im = {total_im_high, total_im_low[SUM_LOW_W-1:0]};
  wire signed [SUM_W-1:0] total_re_q = total_re >>> 18;
  wire signed [SUM_W-1:0] total_im_q = total_im >>> 18;
  wire signed [Q_W-1:0] total_re_word = total_re_q[Q_W-1:0];
  wire signed [Q_W-1:0] total_im_word = total_im_q[Q_W-1:0];
  wire signed [W_W-1:0] w_re_q = w_re[item] >>> 14;
  wire signed [W_W-1:0] w_im_q = w_im[item] >>> 14;
  wire signed [SUM_W-1:0] w_re_wide = {{(SUM_W - W_W) {w_re[item][W_W-1]}}, w_re[item]};
  wire signed [SUM_W-1:0] w_im_wide = {{(SUM_W - W_W) {w_im[item][W_W-1]}}, w_im[item]};
  wire signed [T_W-1:0] test_first = {test_prod[0][2*Q_W-1], test_prod[0]};
  wire signed [T_W-1:0] test_second = {test_prod[1][2*Q_W-1], test_prod[1]};
  wire test_below = ($signed(
      test[T_W-1:T_LOW_W]
  ) < $signed(
      lowest[T_W-1:T_LOW_W]
  )) ||
      ((test[T_W-1:T_LOW_W] == lowest[T_W-1:T_LOW_W]) && (test[T_LOW_W-1:0] < lowest[T_LOW_W-1:0]));

  // upper parts of the split products
  wire signed [A_W+8:0] prod_upper[0:3];
  wire signed [Q_W+8:0] test_upper[0:1];

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_prod
      assign prod_upper[g] = part_high[g] + (part_low[g] >>> 8);
    end
    for (g = 0; g < 2; g = g + 1) begin : g_test
      assign test_upper[g] = test_high[g] + (test_low[g] >>> 8);
    end
  endgenerate

  // the kept parts are narrow by construction
  wire unused_bits = &{
    prod_upper[0][A_W+8:W_W-8],
    prod_upper[1][A_W+8:W_W-8],
    prod_upper[2][A_W+8:W_W-8],
    prod_upper[3][A_W+8:W_W-8],
    test_upper[0][Q_W+8],
    test_upper[1][Q_W+8],
    1'b0,
    shifted_re_now[Z_W-1:A_W],
    shifted_im_now[Z_W-1:A_W],
    shifted_re_back[Z_W-1:A_W],
    shifted_im_back[Z_W-1:A_W],
    total_re_q[SUM_W-1:Q_W],
    total_im_q[SUM_W-1:Q_W],
    w_re_q[W_W-1:Q_W],
    w_im_q[W_W-1:Q_W],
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

  // a 15-bit value times the upper and lower byte of another
  function signed [A_W+7:0] times_high;
    input signed [A_W-1:0] value;
    input signed [A_W-9:0] other_high;
    begin
      times_high = value * other_high;
    end
  endfunction

  function signed [A_W+8:0] times_low;
    input signed [A_W-1:0] value;
    input [7:0] other_low;
    begin
      times_low = value * $signed({1'b0, other_low});
    end
  endfunction

  // Every multiply is split at bit 8 of one operand and every sum wider than 17 bits is taken
  // in two halves, so that the loop holds no wide carry chain; it runs once per job.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      item <= 4'd0;
      phase <= 3'd0;
      z_or <= {Z_W{1'b0}};
      shift <= 5'd0;
      total_re_low <= {(SUM_LOW_W + 1) {1'b0}};
      total_im_low <= {(SUM_LOW_W + 1) {1'b0}};
      total_re_high <= {(SUM_W - SUM_LOW_W) {1'b0}};
      total_im_high <= {(SUM_W - SUM_LOW_W) {1'b0}};
      a_re <= {A_W{1'b0}};
      a_im <= {A_W{1'b0}};
      b_re <= {A_W{1'b0}};
      b_im <= {A_W{1'b0}};
      w_re_low <= {(W_LOW_W + 1) {1'b0}};
      w_im_low <= {(W_LOW_W + 1) {1'b0}};
      wq_re <= {Q_W{1'b0}};
      wq_im <= {Q_W{1'b0}};
      test_low_sum <= {(T_LOW_W + 1) {1'b0}};
      test <= {T_W{1'b0}};
      lowest <= {T_W{1'b0}};
      done <= 1'b0;
      flip <= 1'b0;
      boundary <= 4'd0;
      for (i = 0; i < 4; i = i + 1) begin
        part_high[i] <= {(A_W + 8) {1'b0}};
        part_low[i] <= {(A_W + 9) {1'b0}};
        prod[i] <= {W_W{1'b0}};
      end
      for (i = 0; i < 2; i = i + 1) begin
        test_high[i] <= {(Q_W + 8) {1'b0}};
        test_low[i]  <= {(Q_W + 9) {1'b0}};
        test_prod[i] <= {(2 * Q_W) {1'b0}};
      end
      for (i = 1; i < MS_MAX; i = i + 1) begin
        w_re[i] <= {W_W{1'b0}};
        w_im[i] <= {W_W{1'b0}};
      end
    end else begin
      done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_SCAN;
            item <= 4'd0;
            z_or <= {Z_W{1'b0}};
            total_re_low <= {(SUM_LOW_W + 1) {1'b0}};
            total_im_low <= {(SUM_LOW_W + 1) {1'b0}};
            total_re_high <= {(SUM_W - SUM_LOW_W) {1'b0}};
            total_im_high <= {(SUM_W - SUM_LOW_W) {1'b0}};
            lowest <= {T_W{1'b0}};
            flip <= 1'b0;
            boundary <= 4'd0;
          end
        end

        // magnitude bits of the millisecond sums
        ST_SCAN: begin
          z_or <= z_or | abs_re | abs_im;
          item <= item + 1'b1;
          if (item == ms_count - 1'b1) begin
            state <= ST_STEP;
            item  <= 4'd1;
            phase <= 3'd0;
          end
        end

        // phase step of each boundary, the millisecond times the conjugate of the one before
        ST_STEP: begin
          phase <= phase + 1'b1;
          case (phase)
            3'd0: begin
              shift <= shift_of(z_or);
            end
            3'd1: begin
              a_re <= shifted_re_now[A_W-1:0];
              a_im <= shifted_im_now[A_W-1:0];
              b_re <= shifted_re_back[A_W-1:0];
              b_im <= shifted_im_back[A_W-1:0];
            end
            3'd2: begin
              part_high[0] <= times_high(a_re, b_re[A_W-1:8]);
              part_low[0]  <= times_low(a_re, b_re[7:0]);
              part_high[1] <= times_high(a_im, b_im[A_W-1:8]);
              part_low[1]  <= times_low(a_im, b_im[7:0]);
              part_high[2] <= times_high(a_im, b_re[A_W-1:8]);
              part_low[2]  <= times_low(a_im, b_re[7:0]);
              part_high[3] <= times_high(a_re, b_im[A_W-1:8]);
              part_low[3]  <= times_low(a_re, b_im[7:0]);
            end
            3'd3: begin
              for (i = 0; i < 4; i = i + 1) begin
                prod[i] <= {prod_upper[i][W_W-9:0], part_low[i][7:0]};
              end
            end
            3'd4: begin
              w_re_low <= {1'b0, prod[0][W_LOW_W-1:0]} + {1'b0, prod[1][W_LOW_W-1:0]};
              w_im_low <= {1'b0, prod[2][W_LOW_W-1:0]} + {1'b0, ~prod[3][W_LOW_W-1:0]} + 1'b1;
            end
            default: begin
              w_re[item] <= {
                prod[0][W_W-1:W_LOW_W] + prod[1][W_W-1:W_LOW_W] + w_re_low[W_LOW_W],
                w_re_low[W_LOW_W-1:0]
              };
              w_im[item] <= {
                prod[2][W_W-1:W_LOW_W] + ~prod[3][W_W-1:W_LOW_W] + w_im_low[W_LOW_W],
                w_im_low[W_LOW_W-1:0]
              };
              item <= item + 1'b1;
              phase <= 3'd1;
              if (item == ms_count - 1'b1) begin
                state <= ST_SUM;
                item  <= 4'd1;
                phase <= 3'd0;
              end
            end
          endcase
        end

        // summed step over all boundaries, low half then high half
        ST_SUM: begin
          phase <= phase + 1'b1;
          if (phase == 3'd0) begin
            total_re_low <= {1'b0, total_re_low[SUM_LOW_W-1:0]} + {1'b0, w_re_wide[SUM_LOW_W-1:0]};
            total_im_low <= {1'b0, total_im_low[SUM_LOW_W-1:0]} + {1'b0, w_im_wide[SUM_LOW_W-1:0]};
          end else begin
            total_re_high <= total_re_high + w_re_wide[SUM_W-1:SUM_LOW_W] +
                {{(SUM_W - SUM_LOW_W - 1) {1'b0}}, total_re_low[SUM_LOW_W]};
            total_im_high <= total_im_high + w_im_wide[SUM_W-1:SUM_LOW_W] +
                {{(SUM_W - SUM_LOW_W - 1) {1'b0}}, total_im_low[SUM_LOW_W]};
            total_re_low[SUM_LOW_W] <= 1'b0;
            total_im_low[SUM_LOW_W] <= 1'b0;
            item <= item + 1'b1;
            phase <= 3'd0;
            if (item == ms_count - 1'b1) begin
              state <= ST_TEST;
              item  <= 4'd1;
            end
          end
        end

        // boundary tests against the summed step
        ST_TEST: begin
          phase <= phase + 1'b1;
          case (phase)
            3'd0: begin
              wq_re <= w_re_q[Q_W-1:0];
              wq_im <= w_im_q[Q_W-1:0];
            end
            3'd1: begin
              test_high[0] <= wq_re * $signed(total_re_word[Q_W-1:8]);
              test_low[0]  <= wq_re * $signed({1'b0, total_re_word[7:0]});
              test_high[1] <= wq_im * $signed(total_im_word[Q_W-1:8]);
              test_low[1]  <= wq_im * $signed({1'b0, total_im_word[7:0]});
            end
            3'd2: begin
              for (i = 0; i < 2; i = i + 1) begin
                test_prod[i] <= {test_upper[i][2*Q_W-9:0], test_low[i][7:0]};
              end
            end
            3'd3: begin
              test_low_sum <= {1'b0, test_first[T_LOW_W-1:0]} + {1'b0, test_second[T_LOW_W-1:0]};
            end
            3'd4: begin
              test <= {
                test_first[T_W-1:T_LOW_W] + test_second[T_W-1:T_LOW_W] +
                    {{(T_W - T_LOW_W - 1) {1'b0}}, test_low_sum[T_LOW_W]},
                test_low_sum[T_LOW_W-1:0]
              };
            end
            default: begin
              if (test_below) begin
                lowest <= test;
                boundary <= item;
                flip <= 1'b1;
              end
              item  <= item + 1'b1;
              phase <= 3'd0;
              if (item == ms_count - 1'b1) begin
                state <= ST_END;
              end
            end
          endcase
        end
        ST_END: begin
          done  <= 1'b1;
          state <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
