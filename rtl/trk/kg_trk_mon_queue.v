module kg_trk_mon_queue (
    clk,
    rst_n,
    wr_valid,
    wr_entry,
    take,
    head,
    queued
);

  `include "kg_defs.vh"
  `include "kg_trk_defs.vh"

  parameter integer NCH = 64;

  localparam integer CW = (NCH > 1) ? $clog2(NCH) : 1;
  localparam integer GAP_W = 7;
  localparam [GAP_W-1:0] GAP_RELOAD = 7'd95;

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  input wire [TRK_MON_ENTRY_W-1:0] wr_entry;
  output wire take;
  output reg [TRK_MON_ENTRY_W-1:0] head;
  output reg [NCH-1:0] queued;

  reg head_valid;
  reg fetch_q;
  reg [CW-1:0] wr_ptr;
  reg [CW-1:0] rd_ptr;
  reg [CW:0] ram_count;
  reg [GAP_W-1:0] gap;
  wire [TRK_MON_ENTRY_W-1:0] ram_rd_data;

  wire [KG_CH_W-1:0] wr_chan = wr_entry[TRK_MON_EN_CHAN+:KG_CH_W];
  wire [KG_CH_W-1:0] head_chan = head[TRK_MON_EN_CHAN+:KG_CH_W];

  // the head register is filled straight from the write when nothing else waits
  assign take = head_valid && (gap == 7'd0);
  wire bypass = wr_valid && !head_valid && !fetch_q && (ram_count == {(CW + 1) {1'b0}});
  wire ram_wr = wr_valid && !bypass;
  wire fetch = !head_valid && !fetch_q && (ram_count != {(CW + 1) {1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      fetch_q    <= 1'b0;
      wr_ptr     <= {CW{1'b0}};
      rd_ptr     <= {CW{1'b0}};
      ram_count  <= {(CW + 1) {1'b0}};
      gap        <= 7'd0;
    end else begin
      fetch_q <= fetch;
      if (bypass || fetch_q) begin
        head_valid <= 1'b1;
      end else if (take) begin
        head_valid <= 1'b0;
      end
      if (ram_wr) begin
        wr_ptr <= wr_ptr + {{(CW - 1) {1'b0}}, 1'b1};
      end
      if (fetch) begin
        rd_ptr <= rd_ptr + {{(CW - 1) {1'b0}}, 1'b1};
      end
      if (ram_wr && !fetch) begin
        ram_count <= ram_count + {{CW{1'b0}}, 1'b1};
      end else if (fetch && !ram_wr) begin
        ram_count <= ram_count - {{CW{1'b0}}, 1'b1};
      end
      if (take) begin
        gap <= GAP_RELOAD;
      end else if (gap != 7'd0) begin
        gap <= gap - 7'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (bypass) begin
      head <= wr_entry;
    end else if (fetch_q) begin
      head <= ram_rd_data;
    end
  end

  // one entry per channel, from its write to its take
  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued <= {NCH{1'b0}};
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin
        if (wr_valid && (wr_chan == c[KG_CH_W-1:0])) begin
          queued[c] <= 1'b1;
        end else if (take && (head_chan == c[KG_CH_W-1:0])) begin
          queued[c] <= 1'b0;
        end
      end
    end
  end

  kg_lib_ram_1r1w #(
      .WIDTH(TRK_MON_ENTRY_W),
      .DEPTH(1 << CW),
      .AW(CW)
  ) u_queue_ram (
      .clk(clk),
      .wr_en(ram_wr),
      .wr_addr(wr_ptr),
      .wr_data(wr_entry),
      .rd_en(fetch),
      .rd_addr(rd_ptr),
      .rd_data(ram_rd_data)
  );

endmodule
