module kg_lib_cdc_fifo_checker #(
    parameter integer AW = 4
) (
    input logic        wr_clk,
    input logic        wr_srst_n,
    input logic        wr_en,
    input logic        wr_full,
    input logic [AW:0] wr_gray,
    input logic        rd_clk,
    input logic        rd_srst_n,
    input logic        rd_en,
    input logic        rd_empty,
    input logic [AW:0] rd_gray
);

  // a side whose reset synchronizer powers up asserted sees no reset edge, and its flops keep
  // their random start values until its first clock edge, so each side is checked once its
  // reset has been seen
  logic wr_reset_seen_q = 1'b0;
  logic rd_reset_seen_q = 1'b0;

  always_ff @(posedge wr_clk or negedge wr_srst_n) begin
    if (!wr_srst_n) wr_reset_seen_q <= 1'b1;
  end

  always_ff @(posedge rd_clk or negedge rd_srst_n) begin
    if (!rd_srst_n) rd_reset_seen_q <= 1'b1;
  end

  // the user never writes a full fifo or reads an empty one
  wr_not_full :
  assert property (@(posedge wr_clk) disable iff (!wr_srst_n || !wr_reset_seen_q) !(wr_en && wr_full));

  rd_not_empty :
  assert property (@(posedge rd_clk) disable iff (!rd_srst_n || !rd_reset_seen_q) !(rd_en && rd_empty));

  // gray pointers move by one bit at a time
  wr_gray_step :
  assert property (@(posedge wr_clk) disable iff (!wr_srst_n || !wr_reset_seen_q) $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1);

  rd_gray_step :
  assert property (@(posedge rd_clk) disable iff (!rd_srst_n || !rd_reset_seen_q) $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1);

endmodule

bind kg_lib_cdc_fifo kg_lib_cdc_fifo_checker #(
    .AW(AW)
) u_cdc_fifo_checker (
    .wr_clk(wr_clk),
    .wr_srst_n(wr_srst_n),
    .wr_en(wr_en),
    .wr_full(wr_full),
    .wr_gray(wr_gray_q),
    .rd_clk(rd_clk),
    .rd_srst_n(rd_srst_n),
    .rd_en(rd_en),
    .rd_empty(rd_empty),
    .rd_gray(rd_gray_q)
);
