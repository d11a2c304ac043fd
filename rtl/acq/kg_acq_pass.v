module kg_acq_pass #(
    parameter integer LOG2_MAX = 14
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  size,
    input  wire [          15:0] exclusion,
    input  wire [  LOG2_MAX-1:0] peak_phase,
    input  wire                  start,
    output reg                   rd_valid,
    output wire [4*LOG2_MAX-1:0] rd_index,
    input  wire [      4*32-1:0] rd_value,
    output reg                   done,
    output reg  [          31:0] second_value,
    output reg  [  LOG2_MAX-1:0] second_phase
);

  localparam integer LANES = 4;
  localparam integer SUM_W = 32;
  localparam integer BEAT_W = 12;

  integer l;
  reg [BEAT_W-1:0] pass_beat;
  reg [LOG2_MAX-1:0] index[0:LANES-1];

  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      index[l] = {pass_beat[LOG2_MAX-3:0], l[1:0]};
    end
  end

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_index
      assign rd_index[g*LOG2_MAX+:LOG2_MAX] = index[g];
    end
  endgenerate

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

  // second peak outside the chip around the peak; the profile answers in three cycles
  localparam integer PASS_DEPTH = 11;
  reg [7:1] pass_v;
  reg [PASS_DEPTH:1] pass_last;
  wire [LOG2_MAX-1:0] mask;
  wire [LOG2_MAX:0] cells;
  reg [LOG2_MAX-1:0] pidx1[0:LANES-1];
  reg [LOG2_MAX-1:0] pidx2[0:LANES-1];
  reg [LOG2_MAX-1:0] pidx3[0:LANES-1];
  reg [LOG2_MAX-1:0] pidx4[0:LANES-1];
  reg [LOG2_MAX-1:0] pidx5[0:LANES-1];
  reg [LOG2_MAX-1:0] diff4[0:LANES-1];
  reg [SUM_W-1:0] pval4[0:LANES-1];
  reg [SUM_W-1:0] pval5[0:LANES-1];
  reg out5[0:LANES-1];
  reg [SUM_W-1:0] sval6[0:1];
  reg [LOG2_MAX-1:0] sidx6[0:1];
  reg sout6[0:1];
  reg [SUM_W-1:0] sval7;
  reg [LOG2_MAX-1:0] sidx7;
  reg sout7;
  reg second_seen;
  wire [BEAT_W-1:0] pass_last_beat;

  assign mask = size ? {LOG2_MAX{1'b1}} : {{(LOG2_MAX - 12) {1'b0}}, 12'hFFF};
  assign cells = {1'b0, mask} + 1'b1;
  assign pass_last_beat = size ? {BEAT_W{1'b1}} : {{(BEAT_W - 10) {1'b0}}, {10{1'b1}}};

  function outside;
    input [LOG2_MAX-1:0] diff;
    input [LOG2_MAX:0] count;
    input [15:0] limit;
    reg [LOG2_MAX:0] other;
    begin
      other = count - {1'b0, diff};
      outside = ({{(16 - LOG2_MAX) {1'b0}}, diff} >= limit) &&
          ({{(15 - LOG2_MAX) {1'b0}}, other} >= limit);
    end
  endfunction

  function better_out;
    input ok_a;
    input [SUM_W-1:0] value_a;
    input [LOG2_MAX-1:0] index_a;
    input ok_b;
    input [SUM_W-1:0] value_b;
    input [LOG2_MAX-1:0] index_b;
    begin
      better_out = ok_a && (!ok_b || better(value_a, index_a, value_b, index_b));
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      pass_beat <= {BEAT_W{1'b0}};
      pass_v <= 7'd0;
      pass_last <= {PASS_DEPTH{1'b0}};
      done <= 1'b0;
    end else begin
      done <= pass_last[PASS_DEPTH];
      pass_v <= {pass_v[6:1], rd_valid};
      pass_last <= {pass_last[PASS_DEPTH-1:1], rd_valid && (pass_beat == pass_last_beat)};
      if (start) begin
        rd_valid  <= 1'b1;
        pass_beat <= {BEAT_W{1'b0}};
      end else if (rd_valid) begin
        pass_beat <= pass_beat + 1'b1;
        if (pass_beat == pass_last_beat) begin
          rd_valid <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      pidx1[l] <= index[l];
      pidx2[l] <= pidx1[l];
      pidx3[l] <= pidx2[l];
      pidx4[l] <= pidx3[l];
      pidx5[l] <= pidx4[l];
      diff4[l] <= (pidx3[l] - peak_phase) & mask;
      pval4[l] <= rd_value[l*SUM_W+:SUM_W];
      pval5[l] <= pval4[l];
      out5[l]  <= outside(diff4[l], cells, exclusion);
    end
    for (l = 0; l < 2; l = l + 1) begin
      if (better_out(
              out5[2*l+1], pval5[2*l+1], pidx5[2*l+1], out5[2*l], pval5[2*l], pidx5[2*l]
          )) begin
        sval6[l] <= pval5[2*l+1];
        sidx6[l] <= pidx5[2*l+1];
        sout6[l] <= 1'b1;
      end else begin
        sval6[l] <= pval5[2*l];
        sidx6[l] <= pidx5[2*l];
        sout6[l] <= out5[2*l];
      end
    end
    if (better_out(sout6[1], sval6[1], sidx6[1], sout6[0], sval6[0], sidx6[0])) begin
      sval7 <= sval6[1];
      sidx7 <= sidx6[1];
      sout7 <= 1'b1;
    end else begin
      sval7 <= sval6[0];
      sidx7 <= sidx6[0];
      sout7 <= sout6[0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_seen  <= 1'b0;
      second_value <= {SUM_W{1'b0}};
      second_phase <= {LOG2_MAX{1'b0}};
    end else if (start) begin
      second_seen  <= 1'b0;
      second_value <= {SUM_W{1'b0}};
      second_phase <= {LOG2_MAX{1'b0}};
    end else begin
      if (pass_v[7] && better_out(
              sout7, sval7, sidx7, second_seen, second_value, second_phase
          )) begin
        second_seen  <= 1'b1;
        second_value <= sval7;
        second_phase <= sidx7;
      end
    end
  end

endmodule
