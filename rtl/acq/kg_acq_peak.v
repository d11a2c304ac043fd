module kg_acq_peak #(
    parameter integer LOG2_MAX = 14
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  search_start,
    input  wire                  in_valid,
    input  wire                  in_last_bin,
    input  wire [      4*32-1:0] in_final,
    input  wire [      4*32-1:0] in_value,
    input  wire [       4*8-1:0] in_bin,
    input  wire [4*LOG2_MAX-1:0] in_index,
    output reg  [          31:0] peak_value,
    output reg  [  LOG2_MAX-1:0] peak_phase,
    output reg  [           7:0] peak_bin,
    output wire [          53:0] cell_sum
);

  localparam integer LANES = 4;
  localparam integer SUM_W = 32;
  localparam integer CELL_W = 54;

  integer l;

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

endmodule
