module kg_fe_port (
    fe_clk,
    fe_srst_n,
    fe_valid,
    fe_i,
    fe_q,
    wr_full,
    wr_en,
    wr_data
);

  `include "kg_defs.vh"

  parameter integer GAP_W = 12;

  localparam integer ENTRY_W = GAP_W + 1;
  localparam integer DROP_W = GAP_W + 1;
  localparam [DROP_W-1:0] DROP_MAX = {1'b1, {GAP_W{1'b0}}};

  input wire fe_clk;
  input wire fe_srst_n;
  input wire fe_valid;
  input wire [KG_CODE_W-1:0] fe_i;
  input wire [KG_CODE_W-1:0] fe_q;
  input wire wr_full;
  output reg wr_en;
  output reg [ENTRY_W-1:0] wr_data;

  // drops waiting for their marker, saturating one past the largest marker count
  reg  [DROP_W-1:0] drop_q;
  wire              pending = (drop_q != {DROP_W{1'b0}});
  wire [DROP_W-1:0] drop_inc = (drop_q == DROP_MAX) ? DROP_MAX : drop_q + 1'b1;
  wire [DROP_W-1:0] marker_drops = fe_valid ? drop_inc : drop_q;
  wire [ GAP_W-1:0] marker_count = marker_drops[GAP_W] ? {GAP_W{1'b0}} : marker_drops[GAP_W-1:0];

  always @(*) begin
    wr_en   = 1'b0;
    wr_data = {1'b0, {(GAP_W - 2 * KG_CODE_W) {1'b0}}, fe_q, fe_i};
    if (pending && !wr_full) begin
      wr_en   = 1'b1;
      wr_data = {1'b1, marker_count};
    end else if (fe_valid && !pending && !wr_full) begin
      wr_en = 1'b1;
    end
  end

  always @(posedge fe_clk or negedge fe_srst_n) begin
    if (!fe_srst_n) begin
      drop_q <= {DROP_W{1'b0}};
    end else if (pending && !wr_full) begin
      drop_q <= {DROP_W{1'b0}};
    end else if (fe_valid && wr_full) begin
      drop_q <= drop_inc;
    end
  end

endmodule
