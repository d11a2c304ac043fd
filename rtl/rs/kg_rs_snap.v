module kg_rs_snap (
    clk,
    rst_n,
    cap_wr_en,
    cap_wr_addr,
    cap_wr_data,
    ld_wr_en,
    ld_wr_addr,
    ld_wr_data,
    rd_en,
    rd_addr,
    rd_data
);

  `include "kg_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire cap_wr_en;
  input wire [KG_SNAP_AW-1:0] cap_wr_addr;
  input wire [KG_SNAP_WORD_W-1:0] cap_wr_data;
  input wire ld_wr_en;
  input wire [KG_SNAP_AW-1:0] ld_wr_addr;
  input wire [KG_SNAP_WORD_W-1:0] ld_wr_data;
  input wire rd_en;
  input wire [KG_SNAP_AW-1:0] rd_addr;
  output wire [KG_SNAP_WORD_W-1:0] rd_data;

  // load writes and reads are registered once before the ram
  reg ld_wr_q;
  reg [KG_SNAP_AW-1:0] ld_addr_q;
  reg [KG_SNAP_WORD_W-1:0] ld_data_q;
  reg rd_q;
  reg [KG_SNAP_AW-1:0] rd_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_wr_q <= 1'b0;
      rd_q <= 1'b0;
    end else begin
      ld_wr_q <= ld_wr_en;
      rd_q <= rd_en;
    end
  end

  always @(posedge clk) begin
    if (ld_wr_en) begin
      ld_addr_q <= ld_wr_addr;
      ld_data_q <= ld_wr_data;
    end
    if (rd_en) begin
      rd_addr_q <= rd_addr;
    end
  end

  // one port: a capture write, a load write or a read, in that order
  wire write = cap_wr_en | ld_wr_q;
  wire [KG_SNAP_AW-1:0] write_addr = cap_wr_en ? cap_wr_addr : ld_addr_q;
  wire [KG_SNAP_WORD_W-1:0] write_data = cap_wr_en ? cap_wr_data : ld_data_q;

  kg_lib_ram_sp #(
      .WIDTH(KG_SNAP_WORD_W),
      .DEPTH(KG_SNAP_SAMPLES / KG_RING_WORD_SAMPLES),
      .AW(KG_SNAP_AW)
  ) u_ram (
      .clk(clk),
      .en(write | rd_q),
      .we(write),
      .addr(write ? write_addr : rd_addr_q),
      .wdata(write_data),
      .rdata(rd_data)
  );

endmodule
