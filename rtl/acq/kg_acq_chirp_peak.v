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

  reg [4:2] v_q;
  reg [4:2] last_q;
  reg [J_W-1:0] j_q[2:4];
  reg signed [R_W-1:0] re2;
  reg signed [R_W-1:0] im2;
  reg [2*R_W-1:0] sq_re3;
  reg [2*R_W-1:0] sq_im3;
  reg [POWER_W-1:0] power4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_q <= 3'd0;
      last_q <= 3'd0;
    end else begin
      v_q <= {v_q[3:2], v1};
      last_q <= {last_q[3:2], last1};
    end
  end

  always @(posedge clk) begin
    j_q[2] <= j1;
    j_q[3] <= j_q[2];
    j_q[4] <= j_q[3];
    re2 <= (re1 > ROUND_TOP) ? 16'sd32767 : re_round[R_W-1:0];
    im2 <= (im1 > ROUND_TOP) ? 16'sd32767 : im_round[R_W-1:0];
    sq_re3 <= re2 * re2;
    sq_im3 <= im2 * im2;
    power4 <= sq_re3 + sq_im3;
  end

  // largest power, ties to the lowest output
  reg [POWER_W-1:0] best;
  reg best_any;
  reg [2:0] state;
  reg [1:0] step;
  reg [3:0] bit_count;
  reg [POWER_W-1:0] left;
  reg [POWER_W-1:0] right;
  reg signed [POWER_W+2:0] span;
  reg signed [POWER_W+1:0] slope;
  reg [REM_W-1:0] remainder;
  reg [7:0] quotient;
  reg edge_peak;
  reg signed [31:0] peak_term;
  reg signed [31:0] delta_term;
  reg signed [31:0] delta_round;
  reg mag_rd_en;
  reg [J_W-1:0] mag_rd_addr;
  wire [POWER_W-1:0] mag_rd_data;
  wire [REM_W-1:0] span_wide = {{(REM_W - POWER_W - 3) {1'b0}}, span};
  wire [REM_W-1:0] trial = remainder - span_wide;
  wire signed [J_W:0] peak_centred = $signed({1'b0, peak}) - CENTRE;
  wire signed [31:0] peak_wide = {{(32 - J_W - 1) {peak_centred[J_W]}}, peak_centred};
  wire signed [31:0] delta_wide = {{(32 - J_W) {delta[J_W-1]}}, delta};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best <= {POWER_W{1'b0}};
      best_any <= 1'b0;
      peak <= {J_W{1'b0}};
      state <= ST_IDLE;
      step <= 2'd0;
      bit_count <= 4'd0;
      left <= {POWER_W{1'b0}};
      right <= {POWER_W{1'b0}};
      span <= {(POWER_W + 3) {1'b0}};
      slope <= {(POWER_W + 2) {1'b0}};
      remainder <= {REM_W{1'b0}};
      quotient <= 8'd0;
      edge_peak <= 1'b0;
      peak_term <= 32'sd0;
      delta_term <= 32'sd0;
      delta_round <= 32'sd0;
      delta <= {J_W{1'b0}};
      fine <= 32'd0;
      done <= 1'b0;
      mag_rd_en <= 1'b0;
      mag_rd_addr <= {J_W{1'b0}};
    end else begin
      done <= 1'b0;
      mag_rd_en <= 1'b0;
      if (start) begin
        best_any <= 1'b0;
        best <= {POWER_W{1'b0}};
        peak <= {J_W{1'b0}};
      end else if (v_q[4]) begin
        if (!best_any || power4 > best || (power4 == best && j_q[4] < peak)) begin
          best <= power4;
          peak <= j_q[4];
          best_any <= 1'b1;
        end
      end

      case (state)
        ST_IDLE: begin
          if (last_q[4]) begin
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
              step  <= 2'd0;
            end
          endcase
        end

        // 2B - A - C and C - A
        ST_SPAN: begin
          step <= step + 1'b1;
          if (step == 2'd0) begin
            span  <= {2'b00, best, 1'b0} - {3'b000, left};
            slope <= {2'b00, right} - {2'b00, left};
          end else begin
            span <= span - {3'b000, right};
            remainder <= slope[POWER_W+1] ? -{{(REM_W - POWER_W - 2) {slope[POWER_W+1]}}, slope} :
                {{(REM_W - POWER_W - 2) {1'b0}}, slope};
            quotient <= 8'd0;
            bit_count <= 4'd0;
            state <= ST_DIVIDE;
          end
        end

        // one quotient bit a cycle; the slope never exceeds the span
        ST_DIVIDE: begin
          bit_count <= bit_count + 1'b1;
          if (!trial[REM_W-1]) begin
            remainder <= {trial[REM_W-2:0], 1'b0};
            quotient  <= {quotient[6:0], 1'b1};
          end else begin
            remainder <= {remainder[REM_W-2:0], 1'b0};
            quotient  <= {quotient[6:0], 1'b0};
          end
          if (bit_count == 4'd7) begin
            state <= ST_SCALE;
          end
        end
        ST_SCALE: begin
          if (edge_peak || span == {(POWER_W + 3) {1'b0}}) begin
            delta <= {J_W{1'b0}};
          end else if (slope[POWER_W+1]) begin
            delta <= -$signed({1'b0, quotient});
          end else begin
            delta <= $signed({1'b0, quotient});
          end
          state <= ST_SUM;
          step  <= 2'd0;
        end

        // coarse Doppler plus 1,000 per output and 125/32 per 1/256 output, one add a step
        ST_SUM: begin
          step <= step + 1'b1;
          case (step)
            2'd0: begin
              peak_term  <= (peak_wide <<< 10) - (peak_wide <<< 4);
              delta_term <= (delta_wide <<< 7) - (delta_wide <<< 1);
            end
            2'd1: begin
              peak_term  <= peak_term - (peak_wide <<< 3);
              delta_term <= delta_term - delta_wide;
            end
            2'd2: begin
              fine <= coarse + peak_term;
              delta_round <= (delta_term + 32'sd16) >>> 5;
            end
            default: begin
              fine  <= fine + delta_round;
              state <= ST_END;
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
      .wr_en(v_q[4]),
      .wr_addr(j_q[4]),
      .wr_data(power4),
      .rd_en(mag_rd_en),
      .rd_addr(mag_rd_addr),
      .rd_data(mag_rd_data)
  );

endmodule
