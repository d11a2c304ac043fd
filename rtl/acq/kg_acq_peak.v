module kg_acq_peak #(
    parameter integer LOG2_MAX = 14
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  search_start,
    input  wire                  in_valid,
    input  wire                  in_last_bin,
    input  wire                  in_end,
    input  wire [      4*32-1:0] in_final,
    input  wire [4*LOG2_MAX-1:0] in_index,
    output reg  [          31:0] peak_value,
    output reg  [  LOG2_MAX-1:0] peak_phase,
    output reg  [           7:0] peak_bin,
    output reg  [ LOG2_MAX+31:0] peak_sum,
    output reg                   peak_refused,
    output reg                   peak_done
);

  localparam integer LANES = 4;
  localparam integer SUM_W = 32;
  localparam integer LOW_W = 16;

  integer j;

  // four final sums of a beat
  wire beat_valid;
  wire [SUM_W+1:0] beat_sum;

  kg_acq_sum4 #(
      .WIDTH(SUM_W)
  ) u_beat_sum (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_value(in_final),
      .out_valid(beat_valid),
      .out_sum(beat_sum)
  );

  // ties to the lowest code phase
  function better;
    input [SUM_W-1:0] value_a;
    input [LOG2_MAX-1:0] index_a;
    input [SUM_W-1:0] value_b;
    input [LOG2_MAX-1:0] index_b;
    begin
      better = (value_a > value_b) || ((value_a == value_b) && (index_a < index_b));
    end
  endfunction

  wire [LOG2_MAX-1:0] index_w[0:LANES-1];
  wire [SUM_W-1:0] final_w[0:LANES-1];

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      assign index_w[g] = in_index[g*LOG2_MAX+:LOG2_MAX];
      assign final_w[g] = in_final[g*SUM_W+:SUM_W];
    end
  endgenerate

  // bin sums, the add split at bits 16 and 32 with each carry entering the next part a cycle
  // later; each part restarts and is taken one cycle after the part below it, so a bin may
  // follow the previous one without a gap
  localparam integer BIN_W = SUM_W + LOG2_MAX;
  localparam integer BIN_HI_W = BIN_W - SUM_W;
  localparam integer END_DELAY = 4;

  reg [END_DELAY-1:0] end_q;
  reg bin_fresh_lo;
  reg bin_fresh_mid;
  reg bin_fresh_hi;
  reg [LOW_W-1:0] bin_lo;
  reg bin_carry_lo;
  reg [SUM_W-LOW_W-1:0] bin_mid;
  reg bin_carry_mid;
  reg [BIN_HI_W-1:0] bin_hi;
  reg bin_v1;
  reg bin_v2;
  reg bin_end1;
  reg bin_end2;
  reg bin_end3;
  reg bin_done;
  reg [SUM_W-LOW_W-1:0] bin_mid_in1;
  reg [1:0] bin_hi_in1;
  reg [1:0] bin_hi_in2;
  reg [LOW_W-1:0] bin_sum_lo;
  reg [SUM_W-LOW_W-1:0] bin_sum_mid;
  reg [BIN_HI_W-1:0] bin_sum_hi;
  wire [BIN_W-1:0] bin_sum = {bin_sum_hi, bin_sum_mid, bin_sum_lo};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q <= {END_DELAY{1'b0}};
      bin_fresh_lo <= 1'b1;
      bin_fresh_mid <= 1'b1;
      bin_fresh_hi <= 1'b1;
      bin_v1 <= 1'b0;
      bin_v2 <= 1'b0;
      bin_end1 <= 1'b0;
      bin_end2 <= 1'b0;
      bin_end3 <= 1'b0;
      bin_done <= 1'b0;
    end else if (search_start) begin
      end_q <= {END_DELAY{1'b0}};
      bin_fresh_lo <= 1'b1;
      bin_fresh_mid <= 1'b1;
      bin_fresh_hi <= 1'b1;
      bin_v1 <= 1'b0;
      bin_v2 <= 1'b0;
      bin_end1 <= 1'b0;
      bin_end2 <= 1'b0;
      bin_end3 <= 1'b0;
      bin_done <= 1'b0;
    end else begin
      end_q <= {end_q[END_DELAY-2:0], in_valid && in_end};
      bin_v1 <= beat_valid;
      bin_v2 <= bin_v1;
      bin_end1 <= beat_valid && end_q[END_DELAY-1];
      bin_end2 <= bin_end1;
      bin_end3 <= bin_end2;
      bin_done <= bin_end3;
      if (beat_valid) begin
        bin_fresh_lo <= end_q[END_DELAY-1];
      end
      if (bin_v1) begin
        bin_fresh_mid <= bin_end1;
      end
      if (bin_v2) begin
        bin_fresh_hi <= bin_end2;
      end
    end
  end

  always @(posedge clk) begin
    bin_mid_in1 <= beat_sum[SUM_W-1:LOW_W];
    bin_hi_in1  <= beat_sum[SUM_W+1:SUM_W];
    bin_hi_in2  <= bin_hi_in1;
    if (beat_valid) begin
      {bin_carry_lo, bin_lo} <= {1'b0, (bin_fresh_lo ? {LOW_W{1'b0}} : bin_lo)} +
          {1'b0, beat_sum[LOW_W-1:0]};
    end else begin
      bin_carry_lo <= 1'b0;
    end
    if (bin_v1) begin
      {bin_carry_mid, bin_mid} <= {1'b0, (bin_fresh_mid ? {(SUM_W - LOW_W) {1'b0}} : bin_mid)} +
          {1'b0, bin_mid_in1} + {{(SUM_W - LOW_W) {1'b0}}, bin_carry_lo};
    end else begin
      bin_carry_mid <= 1'b0;
    end
    if (bin_v2) begin
      bin_hi <= (bin_fresh_hi ? {BIN_HI_W{1'b0}} : bin_hi) +
          {{(BIN_HI_W - 2) {1'b0}}, bin_hi_in2} + {{(BIN_HI_W - 1) {1'b0}}, bin_carry_mid};
    end
    if (bin_end1) begin
      bin_sum_lo <= bin_lo;
    end
    if (bin_end2) begin
      bin_sum_mid <= bin_mid;
    end
    if (bin_end3) begin
      bin_sum_hi <= bin_hi;
    end
  end

  // largest cell of each bin, ties to the lowest code phase, held from the bin's end until its
  // sum is whole
  reg bmax_v1;
  reg bmax_v2;
  reg bmax_end1;
  reg bmax_end2;
  reg bmax_end3;
  reg bmax_fresh;
  reg [SUM_W-1:0] bmax_value1[0:1];
  reg [LOG2_MAX-1:0] bmax_index1[0:1];
  reg [SUM_W-1:0] bmax_value2;
  reg [LOG2_MAX-1:0] bmax_index2;
  reg [SUM_W-1:0] bmax_value;
  reg [LOG2_MAX-1:0] bmax_index;
  reg [SUM_W-1:0] bin_peak_value;
  reg [LOG2_MAX-1:0] bin_peak_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmax_v1 <= 1'b0;
      bmax_v2 <= 1'b0;
      bmax_end1 <= 1'b0;
      bmax_end2 <= 1'b0;
      bmax_end3 <= 1'b0;
      bmax_fresh <= 1'b1;
    end else if (search_start) begin
      bmax_v1 <= 1'b0;
      bmax_v2 <= 1'b0;
      bmax_end1 <= 1'b0;
      bmax_end2 <= 1'b0;
      bmax_end3 <= 1'b0;
      bmax_fresh <= 1'b1;
    end else begin
      bmax_v1   <= in_valid;
      bmax_v2   <= bmax_v1;
      bmax_end1 <= in_valid && in_end;
      bmax_end2 <= bmax_end1;
      bmax_end3 <= bmax_end2;
      if (bmax_v2) begin
        bmax_fresh <= bmax_end2;
      end
    end
  end

  always @(posedge clk) begin
    for (j = 0; j < 2; j = j + 1) begin
      if (better(final_w[2*j+1], index_w[2*j+1], final_w[2*j], index_w[2*j])) begin
        bmax_value1[j] <= final_w[2*j+1];
        bmax_index1[j] <= index_w[2*j+1];
      end else begin
        bmax_value1[j] <= final_w[2*j];
        bmax_index1[j] <= index_w[2*j];
      end
    end
    if (better(bmax_value1[1], bmax_index1[1], bmax_value1[0], bmax_index1[0])) begin
      bmax_value2 <= bmax_value1[1];
      bmax_index2 <= bmax_index1[1];
    end else begin
      bmax_value2 <= bmax_value1[0];
      bmax_index2 <= bmax_index1[0];
    end
    if (bmax_v2 && (bmax_fresh || better(bmax_value2, bmax_index2, bmax_value, bmax_index))) begin
      bmax_value <= bmax_value2;
      bmax_index <= bmax_index2;
    end
    if (bmax_end3) begin
      bin_peak_value <= bmax_value;
      bin_peak_index <= bmax_index;
    end
  end

  // the peak's bin: bins are taken in order, and bin b replaces the held peak p when
  // A_b F_p > A_p F_b, or when F_p is zero and F_b is not. Both products are formed a bit of F
  // every two cycles, least significant first, the add split at bit 16 with its carry
  // registered, and compared in two more cycles, well before the next bin ends. A bin whose
  // sum exceeds the smallest bin sum so far by more than 2^7 A_b is left out, and the chosen
  // bin is refused when its sum exceeds the smallest of all by 2^7 A_p.
  localparam integer LAST_STEP = BIN_W - 1;
  localparam integer SPLIT_W = BIN_W / 2;
  localparam integer HIGH_W = BIN_W - SPLIT_W;
  localparam integer EXCESS_SHIFT = 7;
  localparam [2:0] CROSS_IDLE = 3'd0;
  localparam [2:0] CROSS_MUL = 3'd1;
  localparam [2:0] CROSS_COMPARE = 3'd2;
  localparam [2:0] CROSS_TAKE = 3'd3;
  localparam [2:0] CROSS_FINAL = 3'd4;
  localparam [5:0] FINAL_STEPS = 6'd3;

  reg [2:0] cross_state;
  reg [5:0] cross_step;
  reg mul_high;
  reg [LOW_W:0] ahead_low;
  reg [LOW_W:0] held_low;
  reg cross_first;
  reg cross_last;
  reg last_seen;
  reg [7:0] bin_count;
  reg peak_zero;
  reg [BIN_W-1:0] min_sum;
  reg [SUM_W-1:0] ahead_value;
  reg [LOG2_MAX-1:0] ahead_phase;
  reg [7:0] ahead_bin;
  reg [BIN_W-1:0] ahead_sum;
  reg ahead_nonzero;
  reg [BIN_W-1:0] ahead_bits;
  reg [BIN_W-1:0] held_bits;
  reg [SUM_W-1:0] ahead_hi;
  reg [BIN_W-1:0] ahead_lo;
  reg [SUM_W-1:0] held_hi;
  reg [BIN_W-1:0] held_lo;
  reg hi_gt;
  reg hi_eq;
  reg mid_gt;
  reg mid_eq;
  reg low_gt;

  wire [SUM_W-1:0] ahead_addend = ahead_bits[0] ? ahead_value : {SUM_W{1'b0}};
  wire [SUM_W-1:0] held_addend = held_bits[0] ? peak_value : {SUM_W{1'b0}};
  wire [SUM_W-LOW_W:0] ahead_high = {1'b0, ahead_hi[SUM_W-1:LOW_W]} +
      {1'b0, ahead_addend[SUM_W-1:LOW_W]} + {{(SUM_W - LOW_W) {1'b0}}, ahead_low[LOW_W]};
  wire [SUM_W-LOW_W:0] held_high = {1'b0, held_hi[SUM_W-1:LOW_W]} +
      {1'b0, held_addend[SUM_W-1:LOW_W]} + {{(SUM_W - LOW_W) {1'b0}}, held_low[LOW_W]};
  wire [SUM_W:0] ahead_add = {ahead_high, ahead_low[LOW_W-1:0]};
  wire [SUM_W:0] held_add = {held_high, held_low[LOW_W-1:0]};
  wire larger = hi_gt || (hi_eq && (mid_gt || (mid_eq && low_gt)));

  // excess over the smallest bin sum, on operands that stay still for the whole decision: the
  // candidate bin while its products are formed, the chosen bin after the last one
  reg [SPLIT_W:0] limit_lo;
  reg [HIGH_W:0] limit_hi;
  reg over_hi_gt;
  reg over_hi_eq;
  reg over_lo_gt;
  reg under_hi_lt;
  reg under_hi_eq;
  reg under_lo_lt;

  // The final test's operands are the chosen bin as the take leaves it, registered as it is
  // taken, so the limit's adders start from flops and not from the state decode.
  reg [SUM_W-1:0] excess_value;
  reg [BIN_W-1:0] excess_sum;
  wire final_next = (cross_state == CROSS_FINAL) || (cross_state == CROSS_TAKE && cross_last);
  wire [BIN_W-1:0] excess_step = {
    {(BIN_W - SUM_W - EXCESS_SHIFT) {1'b0}}, excess_value, {EXCESS_SHIFT{1'b0}}
  };
  wire over = over_hi_gt || (over_hi_eq && over_lo_gt);
  wire under = under_hi_lt || (under_hi_eq && under_lo_lt);
  wire take = cross_first || (!over && (larger || (peak_zero && ahead_nonzero)));
  wire take_now = (cross_state == CROSS_TAKE) && take;
  wire [SUM_W-1:0] peak_value_next = take_now ? ahead_value : peak_value;
  wire [BIN_W-1:0] peak_sum_next = take_now ? ahead_sum : peak_sum;

  always @(posedge clk) begin
    excess_value <= final_next ? peak_value_next : ahead_value;
    excess_sum <= final_next ? peak_sum_next : ahead_sum;
    limit_lo <= {1'b0, min_sum[SPLIT_W-1:0]} + {1'b0, excess_step[SPLIT_W-1:0]};
    limit_hi <= {1'b0, min_sum[BIN_W-1:SPLIT_W]} + {1'b0, excess_step[BIN_W-1:SPLIT_W]} +
        {{HIGH_W{1'b0}}, limit_lo[SPLIT_W]};
    over_hi_gt <= {1'b0, excess_sum[BIN_W-1:SPLIT_W]} > limit_hi;
    over_hi_eq <= {1'b0, excess_sum[BIN_W-1:SPLIT_W]} == limit_hi;
    over_lo_gt <= excess_sum[SPLIT_W-1:0] > limit_lo[SPLIT_W-1:0];
    under_hi_lt <= excess_sum[BIN_W-1:SPLIT_W] < min_sum[BIN_W-1:SPLIT_W];
    under_hi_eq <= excess_sum[BIN_W-1:SPLIT_W] == min_sum[BIN_W-1:SPLIT_W];
    under_lo_lt <= excess_sum[SPLIT_W-1:0] < min_sum[SPLIT_W-1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cross_state <= CROSS_IDLE;
      cross_step <= 6'd0;
      mul_high <= 1'b0;
      cross_first <= 1'b0;
      cross_last <= 1'b0;
      last_seen <= 1'b0;
      bin_count <= 8'd0;
      peak_zero <= 1'b1;
      min_sum <= {BIN_W{1'b0}};
      peak_done <= 1'b0;
      peak_refused <= 1'b0;
      peak_value <= {SUM_W{1'b0}};
      peak_phase <= {LOG2_MAX{1'b0}};
      peak_bin <= 8'd0;
      peak_sum <= {BIN_W{1'b0}};
    end else if (search_start) begin
      cross_state <= CROSS_IDLE;
      cross_step <= 6'd0;
      mul_high <= 1'b0;
      cross_first <= 1'b0;
      cross_last <= 1'b0;
      last_seen <= 1'b0;
      bin_count <= 8'd0;
      peak_zero <= 1'b1;
      min_sum <= {BIN_W{1'b0}};
      peak_done <= 1'b0;
      peak_refused <= 1'b0;
      peak_value <= {SUM_W{1'b0}};
      peak_phase <= {LOG2_MAX{1'b0}};
      peak_bin <= 8'd0;
      peak_sum <= {BIN_W{1'b0}};
    end else begin
      peak_done <= 1'b0;
      if (in_valid && in_end && in_last_bin) begin
        last_seen <= 1'b1;
      end
      case (cross_state)
        CROSS_IDLE: begin
          if (bin_done) begin
            cross_first <= (bin_count == 8'd0);
            cross_last  <= last_seen;
            cross_step  <= 6'd0;
            bin_count   <= bin_count + 1'b1;
            cross_state <= CROSS_MUL;
          end
        end
        CROSS_MUL: begin
          mul_high <= !mul_high;
          if (mul_high) begin
            cross_step <= cross_step + 1'b1;
            if ({26'd0, cross_step} == LAST_STEP) begin
              cross_state <= CROSS_COMPARE;
            end
          end
        end
        CROSS_COMPARE: begin
          cross_state <= CROSS_TAKE;
        end
        CROSS_TAKE: begin
          if (take) begin
            peak_value <= ahead_value;
            peak_phase <= ahead_phase;
            peak_bin   <= ahead_bin;
            peak_sum   <= ahead_sum;
            peak_zero  <= !ahead_nonzero;
          end
          if (cross_first || under) begin
            min_sum <= ahead_sum;
          end
          cross_step  <= 6'd0;
          cross_state <= cross_last ? CROSS_FINAL : CROSS_IDLE;
        end
        default: begin
          cross_step <= cross_step + 1'b1;
          if (cross_step == FINAL_STEPS) begin
            peak_refused <= over;
            peak_done <= 1'b1;
            cross_state <= CROSS_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (cross_state == CROSS_IDLE) begin
      ahead_value <= bin_peak_value;
      ahead_phase <= bin_peak_index;
      ahead_bin <= bin_count;
      ahead_sum <= bin_sum;
      ahead_nonzero <= |bin_sum;
      ahead_bits <= peak_sum;
      held_bits <= bin_sum;
      ahead_hi <= {SUM_W{1'b0}};
      ahead_lo <= {BIN_W{1'b0}};
      held_hi <= {SUM_W{1'b0}};
      held_lo <= {BIN_W{1'b0}};
    end else if (cross_state == CROSS_MUL && !mul_high) begin
      ahead_low <= {1'b0, ahead_hi[LOW_W-1:0]} + {1'b0, ahead_addend[LOW_W-1:0]};
      held_low  <= {1'b0, held_hi[LOW_W-1:0]} + {1'b0, held_addend[LOW_W-1:0]};
    end else if (cross_state == CROSS_MUL) begin
      ahead_hi <= ahead_add[SUM_W:1];
      ahead_lo <= {ahead_add[0], ahead_lo[BIN_W-1:1]};
      ahead_bits <= {1'b0, ahead_bits[BIN_W-1:1]};
      held_hi <= held_add[SUM_W:1];
      held_lo <= {held_add[0], held_lo[BIN_W-1:1]};
      held_bits <= {1'b0, held_bits[BIN_W-1:1]};
    end
    hi_gt  <= ahead_hi > held_hi;
    hi_eq  <= ahead_hi == held_hi;
    mid_gt <= ahead_lo[BIN_W-1:SPLIT_W] > held_lo[BIN_W-1:SPLIT_W];
    mid_eq <= ahead_lo[BIN_W-1:SPLIT_W] == held_lo[BIN_W-1:SPLIT_W];
    low_gt <= ahead_lo[SPLIT_W-1:0] > held_lo[SPLIT_W-1:0];
  end

endmodule
