module kg_lib_cdc_fifo #(
    parameter integer WIDTH = 8,
    parameter integer AW = 4
) (
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             wr_en,
    input  wire [WIDTH-1:0] wr_data,
    output wire             wr_full,
    output wire             wr_srst_n,
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    input  wire             rd_en,
    output wire [WIDTH-1:0] rd_data,
    output wire             rd_empty,
    output wire             rd_srst_n
);

  localparam integer DEPTH = 1 << AW;

  // either reset clears both sides; each side is released on its own clock
  wire both_rst_n = wr_rst_n & rd_rst_n;

  kg_lib_sync_reset u_wr_rst_sync (
      .clk(wr_clk),
      .arst_n(both_rst_n),
      .rst_n(wr_srst_n)
  );

  kg_lib_sync_reset u_rd_rst_sync (
      .clk(rd_clk),
      .arst_n(both_rst_n),
      .rst_n(rd_srst_n)
  );

  // storage
  reg  [WIDTH-1:0] mem_q                         [0:DEPTH-1];

  // write side
  reg  [     AW:0] wr_bin_q;
  reg  [     AW:0] wr_gray_q;
  wire [     AW:0] rd_gray_sync;
  wire [     AW:0] wr_bin_next = wr_bin_q + 1'b1;
  wire             wr_push = wr_en & ~wr_full;

  assign wr_full = (wr_gray_q == {~rd_gray_sync[AW:AW-1], rd_gray_sync[AW-2:0]});

  always @(posedge wr_clk or negedge wr_srst_n) begin
    if (!wr_srst_n) begin
      wr_bin_q  <= {(AW + 1) {1'b0}};
      wr_gray_q <= {(AW + 1) {1'b0}};
    end else if (wr_push) begin
      wr_bin_q  <= wr_bin_next;
      wr_gray_q <= wr_bin_next ^ (wr_bin_next >> 1);
    end
  end

  always @(posedge wr_clk) begin
    if (wr_push) begin
      mem_q[wr_bin_q[AW-1:0]] <= wr_data;
    end
  end

  // read side
  reg  [AW:0] rd_bin_q;
  reg  [AW:0] rd_gray_q;
  wire [AW:0] wr_gray_sync;
  wire [AW:0] rd_bin_next = rd_bin_q + 1'b1;
  wire        rd_pop = rd_en & ~rd_empty;

  assign rd_empty = (rd_gray_q == wr_gray_sync);
  assign rd_data  = mem_q[rd_bin_q[AW-1:0]];

  always @(posedge rd_clk or negedge rd_srst_n) begin
    if (!rd_srst_n) begin
      rd_bin_q  <= {(AW + 1) {1'b0}};
      rd_gray_q <= {(AW + 1) {1'b0}};
    end else if (rd_pop) begin
      rd_bin_q  <= rd_bin_next;
      rd_gray_q <= rd_bin_next ^ (rd_bin_next >> 1);
    end
  end

  // pointer synchronizers
  genvar k;
  generate
    for (k = 0; k <= AW; k = k + 1) begin : g_sync
      kg_lib_sync_bit u_rd_to_wr (
          .clk(wr_clk),
          .rst_n(wr_srst_n),
          .d(rd_gray_q[k]),
          .q(rd_gray_sync[k])
      );

      kg_lib_sync_bit u_wr_to_rd (
          .clk(rd_clk),
          .rst_n(rd_srst_n),
          .d(wr_gray_q[k]),
          .q(wr_gray_sync[k])
      );
    end
  endgenerate

endmodule
