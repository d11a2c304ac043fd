module kg_acq_chirp_peak (
    clk,
    rst_n,
    start,
    first_index,
    coarse,
    out_valid,
    out_last,
    out_data,
    out_index,
    done,
    peak,
    delta,
    fine
);

  `include "kg_defs.vh"

  localparam integer LANES = KG_FFT_LANES;
  localparam integer DW = KG_FFT_DW;
  localparam integer LOG2_L = KG_CHIRP_LOG2_L;
  localparam integer J_W = 9;
  localparam integer R_W = 16;
  localparam integer POWER_W = 32;
  localparam integer REM_W = POWER_W + 4;
  localparam [LOG2_L-1:0] WINDOW = KG_CHIRP_OUTPUTS[LOG2_L-1:0];
  localparam [J_W-1:0] LAST_OUTPUT = KG_CHIRP_OUTPUTS[J_W-1:0] - 1'b1;
  localparam signed [J_W:0] CENTRE = KG_CHIRP_CENTRE[J_W:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_READ = 3'd1;
  localparam [2:0] ST_SPAN = 3'd2;
  localparam [2:0] ST_DIVIDE = 3'd3;
  localparam [2:0] ST_SCALE = 3'd4;
  localparam [2:0] ST_SUM = 3'd5;
  localparam [2:0] ST_END = 3'd6;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [LOG2_L-1:0] first_index;
  input wire [31:0] coarse;
  input wire out_valid;
  input wire out_last;
  input wire [LANES*2*DW-1:0] out_data;
  input wire [LANES*LOG2_L-1:0] out_index;
  output reg done;
  output reg [J_W-1:0] peak;
  output reg signed [J_W-1:0] delta;
  output reg [31:0] fine;

  integer l;

  // the output that falls in the window; the four indices of a beat are 1,024 apart, so at
  // most one of them does
  reg v1;
  reg last1;
  reg [J_W-1:0] j1;
  reg signed [DW-1:0] re1;
  reg signed [DW-1:0] im1;
  reg [LOG2_L-1:0] offset[0:LANES-1];
  reg [LANES-1:0] in_window;

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      offset[l] = out_index[l*LOG2_L+:LOG2_L] - first_index;
      in_window[l] = (out_index[l*LOG2_L+:LOG2_L] >= first_index) && (offset[l] < WINDOW);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1 <= 1'b0;
      last1 <= 1'b0;
    end else begin
      v1 <= out_valid && (in_window != {LANES{1'b0}});
      last1 <= out_valid && out_last;
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (in_window[l]) begin
        j1  <= offset[l][J_W-1:0];
        re1 <= out_data[l*2*DW+:DW];
        im1 <= out_data[l*2*DW+DW+:DW];
      end
    end
  end

  // power of the output, from values rounded to 16 bits; only the top end saturates
  localparam signed [DW-1:0] ROUND_TOP = 22'sd2097119;
  wire signed [DW:0] re_round = ($signed({re1[DW-1], re1}) + 23'sd32) >>> 6;
  wire signed [DW:0] im_round = ($signed({im1[DW-1], im1}) + 23'sd32) >>> 6;
  wire unused_round = &{1'b0, re_round[DW:R_W], im_round[DW:R_W], 1'b0};

  // each square as two partial products by the lower and upper byte, summed a cycle later
  localparam integer BYTE_W = R_W / 2;
  localparam integer PART_W = R_W + BYTE_W;

  reg [6:2] v_q;
  reg [6:2] last_q;
  reg [J_W-1:0] j_q[2:6];
  reg signed [R_W-1:0] re2;
  reg signed [R_W-1:0] im2;
  reg signed [PART_W:0] re_low3;
  reg signed [PART_W-1:0] re_high3;
  reg signed [PART_W:0] im_low3;
  reg signed [PART_W-1:0] im_high3;
  reg [2*R_W-1:0] sq_re4;
  reg [2*R_W-1:0] sq_im4;
  reg [R_W:0] power_low5;
  reg [R_W-1:0] sq_re_high5;
  reg [R_W-1:0] sq_im_high5;
  reg [POWER_W-1:0] power6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_q <= 5'd0;
      last_q <= 5'd0;
    end else begin
      v_q <= {v_q[5:2], v1};
      last_q <= {last_q[5:2], last1};
    end
  end

  always @(posedge clk) begin
    j_q[2] <= j1;
    j_q[3] <= j_q[2];
    j_q[4] <= j_q[3];
    j_q[5] <= j_q[4];
    j_q[6] <= j_q[5];
    re2 <= (re1 > ROUND_TOP) ? 16'sd32767 : re_round[R_W-1:0];
    im2 <= (im1 > ROUND_TOP) ? 16'sd32767 : im_round[R_W-1:0];
    re_low3 <= re2 * $signed({1'b0, re2[BYTE_W-1:0]});
    re_high3 <= re2 * $signed(re2[R_W-1:BYTE_W]);
    im_low3 <= im2 * $signed({1'b0, im2[BYTE_W-1:0]});
    im_high3 <= im2 * $signed(im2[R_W-1:BYTE_W]);
    sq_re4 <= {{(2 * R_W - PART_W - 1) {re_low3[PART_W]}}, re_low3} + {re_high3, {BYTE_W{1'b0}}};
    sq_im4 <= {{(2 * R_W - PART_W - 1) {im_low3[PART_W]}}, im_low3} + {im_high3, {BYTE_W{1'b0}}};
    power_low5 <= {1'b0, sq_re4[R_W-1:0]} + {1'b0, sq_im4[R_W-1:0]};
    sq_re_high5 <= sq_re4[2*R_W-1:R_W];
    sq_im_high5 <= sq_im4[2*R_W-1:R_W];
    power6 <= {
      sq_re_high5 + sq_im_high5 + {{(R_W - 1) {1'b0}}, power_low5[R_W]}, power_low5[R_W-1:0]
    };
  end

  // largest power, ties to the lowest output
  reg [POWER_W-1:0] best;
  reg best_any;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best <= {POWER_W{1'b0}};
      best_any <= 1'b0;
      peak <= {J_W{1'b0}};
    end else if (start) begin
      best_any <= 1'b0;
      best <= {POWER_W{1'b0}};
      peak <= {J_W{1'b0}};
    end else if (v_q[6]) begin
      if (!best_any || power6 > best || (power6 == best && j_q[6] < peak)) begin
        best <= power6;
        peak <= j_q[6];
        best_any <= 1'b1;
      end
    end
  end

  // Interpolation and the fine Doppler, once per job. Every wide sum goes through one
  // subtractor that takes two cycles, the lower 18 bits and then the upper 18 with the borrow.
  localparam integer HALF_W = REM_W / 2;
  localparam integer TERM_W = 21;
  localparam [3:0] OP_TWICE_LESS_LEFT = 4'd0;
  localparam [3:0] OP_SPAN = 4'd1;
  localparam [3:0] OP_SLOPE = 4'd2;
  localparam [3:0] OP_SLOPE_BACK = 4'd3;
  localparam [3:0] OP_DIVIDE = 4'd4;
  localparam [3:0] OP_FINE = 4'd5;
  localparam [3:0] OP_FINE_DELTA = 4'd6;

  reg [2:0] state;
  reg [1:0] step;
  reg [3:0] op;
  reg [3:0] bit_count;
  reg [POWER_W-1:0] left;
  reg [POWER_W-1:0] right;
  reg [REM_W-1:0] span;
  reg slope_negative;
  reg [7:0] quotient;
  reg edge_peak;
  reg sub_run;
  reg sub_high;
  reg sub_done;
  reg [REM_W-1:0] sub_x;
  reg [REM_W-1:0] sub_y;
  reg [HALF_W:0] sub_low;
  reg [REM_W-1:0] sub_out;
  reg signed [TERM_W-1:0] peak_term;
  reg signed [TERM_W-1:0] delta_term;
  reg signed [TERM_W-1:0] delta_round;
  reg mag_rd_en;
  reg [J_W-1:0] mag_rd_addr;
  wire [POWER_W-1:0] mag_rd_data;
  wire signed [J_W:0] peak_centred = $signed({1'b0, peak}) - CENTRE;
  wire signed [TERM_W-1:0] peak_narrow = {{(TERM_W - J_W - 1) {peak_centred[J_W]}}, peak_centred};
  wire signed [TERM_W-1:0] delta_narrow = {{(TERM_W - J_W) {delta[J_W-1]}}, delta};
  wire [HALF_W:0] low_diff = {1'b0, sub_x[HALF_W-1:0]} - {1'b0, sub_y[HALF_W-1:0]};
  wire [HALF_W-1:0] high_diff = sub_x[REM_W-1:HALF_W] - sub_y[REM_W-1:HALF_W] -
      {{(HALF_W - 1) {1'b0}}, sub_low[HALF_W]};
  wire sub_negative = sub_out[REM_W-1];

  // operands widened to the subtractor, powers as unsigned, terms and the coarse word signed
  function [REM_W-1:0] power_wide;
    input [POWER_W:0] value;
    begin
      power_wide = {{(REM_W - POWER_W - 1) {1'b0}}, value};
    end
  endfunction

  function [REM_W-1:0] term_wide;
    input signed [TERM_W-1:0] value;
    begin
      term_wide = {{(REM_W - TERM_W) {value[TERM_W-1]}}, value};
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_high <= 1'b0;
      sub_done <= 1'b0;
      sub_low  <= {(HALF_W + 1) {1'b0}};
      sub_out  <= {REM_W{1'b0}};
    end else begin
      sub_done <= 1'b0;
      sub_high <= sub_run;
      if (sub_run) begin
        sub_low <= low_diff;
      end
      if (sub_high) begin
        sub_out  <= {high_diff, sub_low[HALF_W-1:0]};
        sub_done <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      step <= 2'd0;
      op <= OP_TWICE_LESS_LEFT;
      bit_count <= 4'd0;
      left <= {POWER_W{1'b0}};
      right <= {POWER_W{1'b0}};
      span <= {REM_W{1'b0}};
      slope_negative <= 1'b0;
      quotient <= 8'd0;
      edge_peak <= 1'b0;
      sub_run <= 1'b0;
      sub_x <= {REM_W{1'b0}};
      sub_y <= {REM_W{1'b0}};
      peak_term <= {TERM_W{1'b0}};
      delta_term <= {TERM_W{1'b0}};
      delta_round <= {TERM_W{1'b0}};
      delta <= {J_W{1'b0}};
      fine <= 32'd0;
      done <= 1'b0;
      mag_rd_en <= 1'b0;
      mag_rd_addr <= {J_W{1'b0}};
    end else begin
      done <= 1'b0;
      mag_rd_en <= 1'b0;
      sub_run <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (last_q[6]) begin
            state <= ST_READ;
            step  <= 2'd0;
          end
        end

        // neighbours of the peak
        ST_READ: begin
          step <= step + 1'b1;
          case (step)
            2'd0: begin
              mag_rd_en   <= 1'b1;
              mag_rd_addr <= peak - 1'b1;
              edge_peak   <= (peak == {J_W{1'b0}}) || (peak == LAST_OUTPUT);
            end
            2'd1: begin
              mag_rd_en   <= 1'b1;
              mag_rd_addr <= peak + 1'b1;
            end
            2'd2: begin
              left <= mag_rd_data;
            end
            default: begin
              right <= mag_rd_data;
              state <= ST_SPAN;
              op <= OP_TWICE_LESS_LEFT;
              sub_run <= 1'b1;
              sub_x <= power_wide({best, 1'b0});
              sub_y <= power_wide({1'b0, left});
            end
          endcase
        end

        // 2B - A - C and |C - A|, then one quotient bit per subtraction; the slope never
        // exceeds the span
        ST_SPAN: begin
          if (sub_done) begin
            sub_run <= 1'b1;
            case (op)
              OP_TWICE_LESS_LEFT: begin
                op <= OP_SPAN;
                sub_x <= sub_out;
                sub_y <= power_wide({1'b0, right});
              end
              OP_SPAN: begin
                op <= OP_SLOPE;
                span <= sub_out;
                sub_x <= power_wide({1'b0, right});
                sub_y <= power_wide({1'b0, left});
              end
              OP_SLOPE: begin
                slope_negative <= sub_negative;
                if (sub_negative) begin
                  op <= OP_SLOPE_BACK;
                  sub_x <= power_wide({1'b0, left});
                  sub_y <= power_wide({1'b0, right});
                end else begin
                  op <= OP_DIVIDE;
                  quotient <= 8'd0;
                  bit_count <= 4'd0;
                  sub_x <= sub_out;
                  sub_y <= span;
                  state <= ST_DIVIDE;
                end
              end
              default: begin
                op <= OP_DIVIDE;
                quotient <= 8'd0;
                bit_count <= 4'd0;
                sub_x <= sub_out;
                sub_y <= span;
                state <= ST_DIVIDE;
              end
            endcase
          end
        end
        ST_DIVIDE: begin
          if (sub_done) begin
            bit_count <= bit_count + 1'b1;
            if (!sub_negative) begin
              sub_x <= {2'b00, sub_out[REM_W-4:0], 1'b0};
              quotient <= {quotient[6:0], 1'b1};
            end else begin
              sub_x <= {sub_x[REM_W-2:0], 1'b0};
              quotient <= {quotient[6:0], 1'b0};
            end
            if (bit_count == 4'd7) begin
              state <= ST_SCALE;
            end else begin
              sub_run <= 1'b1;
            end
          end
        end
        ST_SCALE: begin
          if (edge_peak || span == {REM_W{1'b0}}) begin
            delta <= {J_W{1'b0}};
          end else if (slope_negative) begin
            delta <= -$signed({1'b0, quotient});
          end else begin
            delta <= $signed({1'b0, quotient});
          end
          state <= ST_SUM;
          step  <= 2'd0;
        end

        // coarse Doppler plus 1,000 per output and 125/32 per 1/256 output, the terms negated
        // for the subtractor
        ST_SUM: begin
          step <= step + 1'b1;
          case (step)
            2'd0: begin
              peak_term  <= (peak_narrow <<< 3) + (peak_narrow <<< 4);
              delta_term <= (delta_narrow <<< 7) - (delta_narrow <<< 1);
            end
            2'd1: begin
              peak_term  <= peak_term - (peak_narrow <<< 10);
              delta_term <= delta_term - delta_narrow;
            end
            2'd2: begin
              delta_round <= -((delta_term + 21'sd16) >>> 5);
              op <= OP_FINE;
              sub_run <= 1'b1;
              sub_x <= {{(REM_W - 32) {coarse[31]}}, coarse};
              sub_y <= term_wide(peak_term);
            end
            default: begin
              step <= step;
              if (sub_done) begin
                if (op == OP_FINE) begin
                  op <= OP_FINE_DELTA;
                  sub_run <= 1'b1;
                  sub_x <= sub_out;
                  sub_y <= term_wide(delta_round);
                end else begin
                  fine  <= sub_out[31:0];
                  state <= ST_END;
                end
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

  kg_lib_ram_1r1w #(
      .WIDTH(POWER_W),
      .DEPTH(KG_CHIRP_OUTPUTS),
      .AW(J_W)
  ) u_powers (
      .clk(clk),
      .wr_en(v_q[6]),
      .wr_addr(j_q[6]),
      .wr_data(power6),
      .rd_en(mag_rd_en),
      .rd_addr(mag_rd_addr),
      .rd_data(mag_rd_data)
  );

endmodule
