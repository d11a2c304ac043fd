// stand-in with the ports of the top level, built only to test the harness
module kg_top (
    clk,
    rst_n,
    fe_clk,
    fe_rst_n,
    fe_valid,
    fe_i,
    fe_q,
    fe_gain,
    time_mark,
    epoch_pulse,
    pps_out,
    irq,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready
);

`include "kg_defs.vh"
`include "kg_build.vh"

  localparam integer NB = KG_NB;

  input wire clk;
  input wire rst_n;
  input wire [NB-1:0] fe_clk;
  input wire [NB-1:0] fe_rst_n;
  input wire [NB-1:0] fe_valid;
  input wire [NB*KG_CODE_W-1:0] fe_i;
  input wire [NB*KG_CODE_W-1:0] fe_q;
  output wire [NB*KG_GAIN_W-1:0] fe_gain;
  input wire time_mark;
  output wire epoch_pulse;
  output wire pps_out;
  output wire irq;

  input wire [KG_AXIL_AW-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output reg [1:0] s_axil_bresp;
  output reg s_axil_bvalid;
  input wire s_axil_bready;
  input wire [KG_AXIL_AW-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output reg [31:0] s_axil_rdata;
  output reg [1:0] s_axil_rresp;
  output reg s_axil_rvalid;
  input wire s_axil_rready;

  output wire [KG_AXI_IDW-1:0] m_axi_awid;
  output wire [KG_AXI_AW-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output reg m_axi_awvalid;
  input wire m_axi_awready;
  output wire [KG_AXI_DW-1:0] m_axi_wdata;
  output wire [KG_AXI_DW/8-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output reg m_axi_wvalid;
  input wire m_axi_wready;
  input wire [KG_AXI_IDW-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  output wire [KG_AXI_IDW-1:0] m_axi_arid;
  output wire [KG_AXI_AW-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire m_axi_arlock;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output reg m_axi_arvalid;
  input wire m_axi_arready;
  input wire [KG_AXI_IDW-1:0] m_axi_rid;
  input wire [KG_AXI_DW-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  localparam [31:0] KG_ID_VALUE = 32'h4B474E53;
  localparam [15:0] ADDR_ID = 16'h0000;
  localparam [15:0] ADDR_IRQ_STATUS = 16'h0010;
  localparam [15:0] ADDR_IRQ_ENABLE = 16'h0014;
  localparam [15:0] ADDR_SCRATCH = 16'h00F0;
  localparam [15:0] ADDR_DMA_ADDR = 16'h00F4;
  localparam [15:0] ADDR_DMA_WRITE = 16'h00F8;
  localparam [15:0] ADDR_DMA_READ = 16'h00FC;
  localparam [15:0] ADDR_DMA_RESP = 16'h00E0;
  localparam [15:0] ADDR_FE_COUNT = 16'h0100;

  // core reset
  reg [1:0] rst_sync_q;
  wire core_rst_n = rst_sync_q[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_sync_q <= 2'b00;
    end else begin
      rst_sync_q <= {rst_sync_q[0], 1'b1};
    end
  end

  // front-end sample counters
  genvar b;
  wire [NB*32-1:0] fe_count;
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_band
      reg [2:0] fe_rst_sync_q;
      reg [31:0] count_q;
      always @(posedge fe_clk[b] or negedge fe_rst_n[b]) begin
        if (!fe_rst_n[b]) begin
          fe_rst_sync_q <= 3'b000;
        end else begin
          fe_rst_sync_q <= {fe_rst_sync_q[1:0], 1'b1};
        end
      end
      always @(posedge fe_clk[b] or negedge fe_rst_sync_q[2]) begin
        if (!fe_rst_sync_q[2]) begin
          count_q <= 32'd0;
        end else if (fe_valid[b]) begin
          count_q <= count_q + 32'd1;
        end
      end
      assign fe_count[b*32+:32] = count_q;
      assign fe_gain[b*KG_GAIN_W+:KG_GAIN_W] = 6'd32;
    end
  endgenerate

  // register port, one request at a time, a write ahead of a read
  reg [31:0] scratch_q;
  reg [31:0] irq_status_q;
  reg [31:0] irq_enable_q;
  reg [31:0] dma_addr_q;
  reg [31:0] dma_sum_q;
  reg [1:0] dma_resp_q;
  reg dma_wr_start_q;
  reg dma_rd_start_q;
  reg dma_done;
  wire busy = s_axil_bvalid | s_axil_rvalid;
  wire wr_take = core_rst_n & !busy & s_axil_awvalid & s_axil_wvalid;
  wire rd_take = core_rst_n & !busy & !wr_take & s_axil_arvalid;
  assign s_axil_awready = wr_take;
  assign s_axil_wready = wr_take;
  assign s_axil_arready = rd_take;
  wire [31:0] fe_count_sel = (NB > 1 && s_axil_araddr[2]) ? fe_count[NB*32-1-:32] : fe_count[31:0];

  function [1:0] read_resp;
    input [15:0] addr;
    begin
      read_resp = 2'b10;
      if (addr == ADDR_ID || addr == ADDR_IRQ_STATUS || addr == ADDR_IRQ_ENABLE || addr == ADDR_SCRATCH ||
          addr == ADDR_DMA_ADDR || addr == ADDR_DMA_READ || addr == ADDR_DMA_RESP)
        read_resp = 2'b00;
      if (addr[15:3] == ADDR_FE_COUNT[15:3] && addr[1:0] == 2'd0 && ({31'd0, addr[2]} < NB)) read_resp = 2'b00;
    end
  endfunction

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp <= 2'b00;
      s_axil_rvalid <= 1'b0;
      s_axil_rresp <= 2'b00;
      s_axil_rdata <= 32'd0;
      scratch_q <= 32'd0;
      irq_status_q <= 32'd0;
      irq_enable_q <= 32'd0;
      dma_addr_q <= 32'd0;
      dma_wr_start_q <= 1'b0;
      dma_rd_start_q <= 1'b0;
    end else begin
      dma_wr_start_q <= 1'b0;
      dma_rd_start_q <= 1'b0;
      if (s_axil_bvalid && s_axil_bready) s_axil_bvalid <= 1'b0;
      if (s_axil_rvalid && s_axil_rready) s_axil_rvalid <= 1'b0;
      if (dma_done) irq_status_q[0] <= 1'b1;
      if (wr_take) begin
        s_axil_bvalid <= 1'b1;
        s_axil_bresp <= 2'b10;
        if (s_axil_wstrb == 4'hF) begin
          s_axil_bresp <= 2'b00;
          case (s_axil_awaddr)
            ADDR_IRQ_STATUS: irq_status_q <= (irq_status_q & ~s_axil_wdata) | {31'd0, dma_done};
            ADDR_IRQ_ENABLE: irq_enable_q <= s_axil_wdata;
            ADDR_SCRATCH: scratch_q <= s_axil_wdata;
            ADDR_DMA_ADDR: dma_addr_q <= s_axil_wdata;
            ADDR_DMA_WRITE: dma_wr_start_q <= 1'b1;
            ADDR_DMA_READ: dma_rd_start_q <= 1'b1;
            default: s_axil_bresp <= 2'b10;
          endcase
        end
      end
      if (rd_take) begin
        s_axil_rvalid <= 1'b1;
        s_axil_rresp <= read_resp(s_axil_araddr);
        case (s_axil_araddr)
          ADDR_ID: s_axil_rdata <= KG_ID_VALUE;
          ADDR_IRQ_STATUS: s_axil_rdata <= irq_status_q;
          ADDR_IRQ_ENABLE: s_axil_rdata <= irq_enable_q;
          ADDR_SCRATCH: s_axil_rdata <= scratch_q;
          ADDR_DMA_ADDR: s_axil_rdata <= dma_addr_q;
          ADDR_DMA_READ: s_axil_rdata <= dma_sum_q;
          ADDR_DMA_RESP: s_axil_rdata <= {30'd0, dma_resp_q};
          default: s_axil_rdata <= read_resp(s_axil_araddr) == 2'b00 ? fe_count_sel : 32'd0;
        endcase
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);
  assign epoch_pulse = 1'b0;
  assign pps_out = 1'b0;

  // four-beat write burst of the scratch word and a four-beat read summing word 0
  reg [2:0] wr_beats_q;
  reg [2:0] rd_beats_q;

  assign m_axi_awid = 4'd5;
  assign m_axi_awaddr = dma_addr_q;
  assign m_axi_awlen = 8'd3;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_wdata = {4{scratch_q + {29'd0, wr_beats_q}}};
  assign m_axi_wstrb = {(KG_AXI_DW / 8) {1'b1}};
  assign m_axi_wlast = wr_beats_q == 3'd3;
  assign m_axi_bready = 1'b1;
  assign m_axi_arid = 4'd6;
  assign m_axi_araddr = dma_addr_q;
  assign m_axi_arlen = 8'd3;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_rready = 1'b1;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid <= 1'b0;
      m_axi_arvalid <= 1'b0;
      wr_beats_q <= 3'd0;
      rd_beats_q <= 3'd0;
      dma_sum_q <= 32'd0;
      dma_resp_q <= 2'b00;
      dma_done <= 1'b0;
    end else begin
      dma_done <= 1'b0;
      if (dma_wr_start_q) begin
        m_axi_awvalid <= 1'b1;
        m_axi_wvalid <= 1'b1;
        wr_beats_q <= 3'd0;
      end
      if (m_axi_awvalid && m_axi_awready) m_axi_awvalid <= 1'b0;
      if (m_axi_wvalid && m_axi_wready) begin
        wr_beats_q <= wr_beats_q + 3'd1;
        if (m_axi_wlast) m_axi_wvalid <= 1'b0;
      end
      if (m_axi_bvalid) begin
        dma_resp_q <= m_axi_bresp;
        dma_done <= 1'b1;
      end
      if (dma_rd_start_q) begin
        m_axi_arvalid <= 1'b1;
        rd_beats_q <= 3'd0;
        dma_sum_q <= 32'd0;
      end
      if (m_axi_arvalid && m_axi_arready) m_axi_arvalid <= 1'b0;
      if (m_axi_rvalid) begin
        rd_beats_q <= rd_beats_q + 3'd1;
        dma_sum_q <= dma_sum_q + m_axi_rdata[31:0];
        dma_resp_q <= m_axi_rresp;
        if (m_axi_rlast) dma_done <= 1'b1;
      end
    end
  end

endmodule
