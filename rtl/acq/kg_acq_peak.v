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
    input  wire [      4*32-1:0] in_value,
    input  wire [       4*8-1:0] in_bin,
    input  wire [4*LOG2_MAX-1:0] in_index,
    output reg  [          31:0] peak_value,
    output reg  [  LOG2_MAX-1:0] peak_phase,
    output reg  [           7:0] peak_bin,
    output wire [          53:0] cell_sum,
    output reg                   peak_refused
);

  localparam integer LANES = 4;
  localparam integer SUM_W = 32;
  localparam integer CELL_W = 54;

  integer l;
  integer j;

  // cell sum over every final non-coherent sum. The add is split at bits 16 and 32, and each
  // carry enters the next part a cycle later, so the sum settles three cycles after the last beat.
  localparam integer LOW_W = 16;

  wire cell_valid;
  wire [SUM_W+1:0] cell_beat;
  reg [LOW_W-1:0] cell_lo;
  reg cell_carry_lo;
  reg [SUM_W-LOW_W-1:0] cell_mid;
  reg cell_carry_mid;
  reg [CELL_W-33:0] cell_hi;

  kg_acq_sum4 #(
      .WIDTH(SUM_W)
  ) u_cell_beat (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_value(in_final),
      .out_valid(cell_valid),
      .out_sum(cell_beat)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_lo <= {LOW_W{1'b0}};
      cell_carry_lo <= 1'b0;
      cell_mid <= {(SUM_W - LOW_W) {1'b0}};
      cell_carry_mid <= 1'b0;
      cell_hi <= {(CELL_W - 32) {1'b0}};
    end else if (search_start) begin
      cell_lo <= {LOW_W{1'b0}};
      cell_carry_lo <= 1'b0;
      cell_mid <= {(SUM_W - LOW_W) {1'b0}};
      cell_carry_mid <= 1'b0;
      cell_hi <= {(CELL_W - 32) {1'b0}};
    end else begin
      if (cell_valid) begin
        {cell_carry_lo, cell_lo} <= {1'b0, cell_lo} + {1'b0, cell_beat[LOW_W-1:0]};
      end else begin
        cell_carry_lo <= 1'b0;
      end
      {cell_carry_mid, cell_mid} <= {1'b0, cell_mid} +
          {1'b0, (cell_valid ? cell_beat[SUM_W-1:LOW_W] : {(SUM_W - LOW_W) {1'b0}})} +
          {{(SUM_W - LOW_W) {1'b0}}, cell_carry_lo};
      cell_hi <= cell_hi + {{(CELL_W - 34) {1'b0}}, (cell_valid ? cell_beat[SUM_W+1:SUM_W] : 2'd0)} +
          {{(CELL_W - 33) {1'b0}}, cell_carry_mid};
    end
  end

  assign cell_sum = {cell_hi, cell_mid, cell_lo};

  // peak of the final profile, ties to the lowest code phase
  function better;
    input [SUM_W-1:0] value_a;
    input [LOG2_MAX-1:0] index_a;
    input [SUM_W-1:0] value_b;
    input [LOG2_MAX-1:0] index_b;
    begin
      better = (value_a > value_b) || ((value_a == value_b) && (index_a < index_b));
    end
  endfunction

  wire [SUM_W-1:0] value_w[0:LANES-1];
  wire [LOG2_MAX-1:0] index_w[0:LANES-1];
  wire [7:0] bin_w[0:LANES-1];
  wire [SUM_W-1:0] final_w[0:LANES-1];
  reg peak_v1;
  reg peak_v2;
  reg [SUM_W-1:0] pk_value1[0:1];
  reg [LOG2_MAX-1:0] pk_index1[0:1];
  reg [7:0] pk_bin1[0:1];
  reg [SUM_W-1:0] pk_value2;
  reg [LOG2_MAX-1:0] pk_index2;
  reg [7:0] pk_bin2;
  reg peak_seen;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      assign value_w[g] = in_value[g*SUM_W+:SUM_W];
      assign index_w[g] = in_index[g*LOG2_MAX+:LOG2_MAX];
      assign bin_w[g]   = in_bin[g*8+:8];
      assign final_w[g] = in_final[g*SUM_W+:SUM_W];
    end
  endgenerate

  always @(posedge clk) begin
    for (l = 0; l < 2; l = l + 1) begin
      if (better(value_w[2*l+1], index_w[2*l+1], value_w[2*l], index_w[2*l])) begin
        pk_value1[l] <= value_w[2*l+1];
        pk_index1[l] <= index_w[2*l+1];
        pk_bin1[l]   <= bin_w[2*l+1];
      end else begin
        pk_value1[l] <= value_w[2*l];
        pk_index1[l] <= index_w[2*l];
        pk_bin1[l]   <= bin_w[2*l];
      end
    end
    if (better(pk_value1[1], pk_index1[1], pk_value1[0], pk_index1[0])) begin
      pk_value2 <= pk_value1[1];
      pk_index2 <= pk_index1[1];
      pk_bin2   <= pk_bin1[1];
    end else begin
      pk_value2 <= pk_value1[0];
      pk_index2 <= pk_index1[0];
      pk_bin2   <= pk_bin1[0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_v1 <= 1'b0;
      peak_v2 <= 1'b0;
      peak_seen <= 1'b0;
      peak_value <= {SUM_W{1'b0}};
      peak_phase <= {LOG2_MAX{1'b0}};
      peak_bin <= 8'd0;
    end else if (search_start) begin
      peak_v1 <= 1'b0;
      peak_v2 <= 1'b0;
      peak_seen <= 1'b0;
      peak_value <= {SUM_W{1'b0}};
      peak_phase <= {LOG2_MAX{1'b0}};
      peak_bin <= 8'd0;
    end else begin
      peak_v1 <= in_valid && in_last_bin;
      peak_v2 <= peak_v1;
      if (peak_v2 && (!peak_seen || better(pk_value2, pk_index2, peak_value, peak_phase))) begin
        peak_seen  <= 1'b1;
        peak_value <= pk_value2;
        peak_phase <= pk_index2;
        peak_bin   <= pk_bin2;
      end
    end
  end

  // bin sums, skewed like the cell sum: each part restarts and is taken one cycle after the
  // part below it, so a bin may follow the previous one without a gap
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
      bin_v1 <= cell_valid;
      bin_v2 <= bin_v1;
      bin_end1 <= cell_valid && end_q[END_DELAY-1];
      bin_end2 <= bin_end1;
      bin_end3 <= bin_end2;
      bin_done <= bin_end3;
      if (cell_valid) begin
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
    bin_mid_in1 <= cell_beat[SUM_W-1:LOW_W];
    bin_hi_in1  <= cell_beat[SUM_W+1:SUM_W];
    bin_hi_in2  <= bin_hi_in1;
    if (cell_valid) begin
      {bin_carry_lo, bin_lo} <= {1'b0, (bin_fresh_lo ? {LOW_W{1'b0}} : bin_lo)} +
          {1'b0, cell_beat[LOW_W-1:0]};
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

  localparam integer FIVE_LOW_W = 24;

  // the bin of the largest cell is the peak's bin: a later bin takes over only with a larger
  // cell or an equal one at a lower code phase, as the profile and the peak resolve ties
  reg cand_seen;
  reg [SUM_W-1:0] cand_value;
  reg [LOG2_MAX-1:0] cand_index;
  reg [BIN_W-1:0] cand_sum;
  reg [BIN_W-1:0] min_sum;
  reg min_seen;
  reg min_due;
  reg min_lower;
  reg [FIVE_LOW_W-1:0] five_lo;
  reg five_carry;
  reg [BIN_W+2-FIVE_LOW_W:0] five_hi_a;
  reg [BIN_W-1-FIVE_LOW_W:0] five_hi_b;
  reg [BIN_W+2:0] min_sum5;

  // five times the smallest bin sum, the add split at bit 24 with its carry registered; the
  // smallest sum takes a bin one cycle after its end from a registered compare, so the
  // refusal settles four cycles after the last bin, during the profile pass
  always @(posedge clk) begin
    {five_carry, five_lo} <= {1'b0, min_sum[FIVE_LOW_W-3:0], 2'b00} +
        {1'b0, min_sum[FIVE_LOW_W-1:0]};
    five_hi_a <= {1'b0, min_sum[BIN_W-1:FIVE_LOW_W-2]};
    five_hi_b <= min_sum[BIN_W-1:FIVE_LOW_W];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_seen <= 1'b0;
      cand_value <= {SUM_W{1'b0}};
      cand_index <= {LOG2_MAX{1'b0}};
      cand_sum <= {BIN_W{1'b0}};
      min_sum <= {BIN_W{1'b0}};
      min_seen <= 1'b0;
      min_due <= 1'b0;
      min_lower <= 1'b0;
      min_sum5 <= {(BIN_W + 3) {1'b0}};
      peak_refused <= 1'b0;
    end else if (search_start) begin
      cand_seen <= 1'b0;
      cand_value <= {SUM_W{1'b0}};
      cand_index <= {LOG2_MAX{1'b0}};
      cand_sum <= {BIN_W{1'b0}};
      min_sum <= {BIN_W{1'b0}};
      min_seen <= 1'b0;
      min_due <= 1'b0;
      min_lower <= 1'b0;
      min_sum5 <= {(BIN_W + 3) {1'b0}};
      peak_refused <= 1'b0;
    end else begin
      if (bin_done) begin
        cand_seen <= 1'b1;
        if (!cand_seen || better(bin_peak_value, bin_peak_index, cand_value, cand_index)) begin
          cand_value <= bin_peak_value;
          cand_index <= bin_peak_index;
          cand_sum   <= bin_sum;
        end
        min_seen <= 1'b1;
      end
      min_due <= bin_done;
      min_lower <= !min_seen || (bin_sum < min_sum);
      if (min_due && min_lower) begin
        min_sum <= bin_sum;
      end
      min_sum5 <= {
        five_hi_a + {2'b00, five_hi_b} + {{(BIN_W + 2 - FIVE_LOW_W) {1'b0}}, five_carry}, five_lo
      };
      peak_refused <= {1'b0, cand_sum, 2'b00} > min_sum5;
    end
  end

endmodule
