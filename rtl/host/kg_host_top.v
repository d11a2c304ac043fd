module kg_host_top (
    clk,
    rst_n,
    eng_rst_n,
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
    m_axi_rready,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_write,
    rb_req,
    rb_ack,
    rb_err,
    rb_rdata,
    evt,
    irq,
    mon_irq,
    pps_irq,
    res_valid,
    res_ready,
    res_rec,
    dump_valid,
    dump_rec,
    meas_valid,
    meas_rec,
    time_valid,
    time_ready,
    time_rec,
    ld_req,
    ld_addr,
    ld_words,
    ld_done,
    ld_err,
    ld_wr_valid,
    ld_wr_addr,
    ld_wr_data,
    sr_abort,
    sr_abort_done
);

  `include "kg_defs.vh"

  localparam integer NWIN = 9;
  localparam integer NRING = 3;
  localparam integer BASE_W = KG_AXI_AW - 6;
  localparam integer SIZE_W = 5;
  localparam integer IDX_W = 32;
  localparam integer HOST_EVT_W = 8;
  localparam integer DMA_EVT_W = 6;
  localparam integer SYNC_STAGES = 3;
  localparam integer SOFT_RESET_CYCLES = 16;

  // axi4 burst attributes
  localparam [7:0] REC_LEN = 8'd3;
  localparam [2:0] BEAT_SIZE = 3'd4;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_MODIFIABLE = 4'b0011;

  input wire clk;
  input wire rst_n;
  output wire eng_rst_n;

  // axi4-lite register port
  input wire [KG_AXIL_AW-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [31:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [KG_AXIL_AW-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [31:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  // axi4 memory master
  output wire [KG_AXI_IDW-1:0] m_axi_awid;
  output wire [KG_AXI_AW-1:0] m_axi_awaddr;
  output wire [7:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire m_axi_awlock;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [KG_AXI_DW-1:0] m_axi_wdata;
  output wire [KG_AXI_DW/8-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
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
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [KG_AXI_IDW-1:0] m_axi_rid;
  input wire [KG_AXI_DW-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  // register bus
  output wire [KG_AXIL_AW-1:0] rb_addr;
  output wire [KG_RB_DW-1:0] rb_wdata;
  output wire [3:0] rb_wstrb;
  output wire rb_write;
  output wire [NWIN-1:0] rb_req;
  input wire [NWIN-1:0] rb_ack;
  input wire [NWIN-1:0] rb_err;
  input wire [NWIN*KG_RB_DW-1:0] rb_rdata;

  // events and interrupt
  input wire [KG_IRQ_W-1:0] evt;
  output wire irq;
  input wire mon_irq;
  input wire pps_irq;

  // record sources
  input wire res_valid;
  output wire res_ready;
  input wire [KG_REC_W-1:0] res_rec;
  input wire dump_valid;
  input wire [KG_REC_W-1:0] dump_rec;
  input wire meas_valid;
  input wire [KG_REC_W-1:0] meas_rec;
  input wire time_valid;
  output wire time_ready;
  input wire [KG_REC_W-1:0] time_rec;

  // snapshot load
  input wire ld_req;
  input wire [KG_AXI_AW-1:0] ld_addr;
  input wire [KG_LD_WORDS_W-1:0] ld_words;
  output wire ld_done;
  output wire ld_err;
  output wire ld_wr_valid;
  output wire [KG_SNAP_AW-1:0] ld_wr_addr;
  output wire [KG_SNAP_WORD_W-1:0] ld_wr_data;

  // job abort of a soft reset
  output wire sr_abort;
  input wire sr_abort_done;

  // the protection bits and the read ID are not used
  wire unused_inputs = ^{s_axil_awprot, s_axil_arprot, m_axi_rid};

  // host window access
  wire host_dec;
  wire host_acc;
  wire host_write;
  wire [KG_RB_AW-1:0] host_offset;
  wire [KG_RB_DW-1:0] host_wdata;
  wire [KG_RB_DW-1:0] host_rdata;
  wire host_err;
  wire rb_busy;
  wire rb_timeout;

  // ring configuration and state
  wire [NRING*BASE_W-1:0] ring_base;
  wire [NRING*SIZE_W-1:0] ring_size;
  wire [NRING*IDX_W-1:0] ring_rd;
  wire [NRING-1:0] ring_enable;
  wire [NRING-1:0] ring_restart;
  wire [NRING-1:0] ring_cfg_wr;
  wire [NRING*IDX_W-1:0] ring_wr;
  wire [NRING-1:0] ring_stopped;
  wire [NRING*2-1:0] ring_resp;
  wire [NRING*2-1:0] ring_drop_inc;
  wire [DMA_EVT_W-1:0] dma_evt;
  wire dma_idle;
  wire res_empty;

  // soft reset and load
  wire soft_start;
  wire soft_drain;
  wire soft_unit_block;
  wire soft_abort;
  wire soft_busy;
  wire soft_done;
  wire load_busy;
  wire load_idle;
  wire load_error;
  wire [1:0] load_resp;
  wire load_err_evt;

  wire [HOST_EVT_W-1:0] host_evt = {load_err_evt, soft_done, dma_evt};

  kg_host_axil u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_write(rb_write),
      .rb_req(rb_req),
      .rb_ack(rb_ack),
      .rb_err(rb_err),
      .rb_rdata(rb_rdata),
      .host_dec(host_dec),
      .host_acc(host_acc),
      .host_write(host_write),
      .host_offset(host_offset),
      .host_wdata(host_wdata),
      .host_rdata(host_rdata),
      .host_err(host_err),
      .unit_block(soft_unit_block),
      .unit_reset_n(eng_rst_n),
      .rb_busy(rb_busy),
      .rb_timeout(rb_timeout)
  );

  kg_host_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .host_dec(host_dec),
      .host_acc(host_acc),
      .host_write(host_write),
      .host_offset(host_offset),
      .host_wdata(host_wdata),
      .host_rdata(host_rdata),
      .host_err(host_err),
      .rb_timeout(rb_timeout),
      .evt(evt),
      .host_evt(host_evt),
      .irq(irq),
      .mon_irq(mon_irq),
      .pps_irq(pps_irq),
      .soft_start(soft_start),
      .soft_busy(soft_busy),
      .load_busy(load_busy),
      .load_error(load_error),
      .load_resp(load_resp),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .ring_rd(ring_rd),
      .ring_enable(ring_enable),
      .ring_restart(ring_restart),
      .ring_cfg_wr(ring_cfg_wr),
      .ring_wr(ring_wr),
      .ring_stopped(ring_stopped),
      .ring_resp(ring_resp),
      .ring_drop_inc(ring_drop_inc)
  );

  kg_host_dma_wr u_dma_wr (
      .clk(clk),
      .rst_n(rst_n),
      .drain(soft_drain),
      .ring_base(ring_base),
      .ring_size(ring_size),
      .ring_rd(ring_rd),
      .ring_enable(ring_enable),
      .ring_restart(ring_restart),
      .ring_cfg_wr(ring_cfg_wr),
      .ring_wr(ring_wr),
      .ring_stopped(ring_stopped),
      .ring_resp(ring_resp),
      .ring_drop_inc(ring_drop_inc),
      .dma_evt(dma_evt),
      .idle(dma_idle),
      .res_empty(res_empty),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_rec(res_rec),
      .dump_valid(dump_valid),
      .dump_rec(dump_rec),
      .meas_valid(meas_valid),
      .meas_rec(meas_rec),
      .time_valid(time_valid),
      .time_ready(time_ready),
      .time_rec(time_rec),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready)
  );

  kg_host_load u_load (
      .clk(clk),
      .rst_n(rst_n),
      .drain(soft_drain),
      .abort(soft_abort),
      .ld_req(ld_req),
      .ld_addr(ld_addr),
      .ld_words(ld_words),
      .ld_done(ld_done),
      .ld_err(ld_err),
      .ld_wr_valid(ld_wr_valid),
      .ld_wr_addr(ld_wr_addr),
      .ld_wr_data(ld_wr_data),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .busy(load_busy),
      .idle(load_idle),
      .load_error(load_error),
      .load_resp(load_resp),
      .err_evt(load_err_evt)
  );

  kg_host_soft_rst #(
      .RESET_CYCLES(SOFT_RESET_CYCLES),
      .SYNC_STAGES (SYNC_STAGES)
  ) u_soft_rst (
      .clk(clk),
      .rst_n(rst_n),
      .start(soft_start),
      .abort_done(sr_abort_done),
      .res_empty(res_empty),
      .dma_idle(dma_idle),
      .load_idle(load_idle),
      .rb_busy(rb_busy),
      .eng_rst_n(eng_rst_n),
      .drain(soft_drain),
      .unit_block(soft_unit_block),
      .abort(soft_abort),
      .job_abort(sr_abort),
      .busy(soft_busy),
      .done(soft_done)
  );

  // fixed burst attributes
  assign m_axi_awlen = REC_LEN;
  assign m_axi_awsize = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = CACHE_MODIFIABLE;
  assign m_axi_awprot = 3'd0;
  assign m_axi_wstrb = {(KG_AXI_DW / 8) {1'b1}};
  assign m_axi_arid = {KG_AXI_IDW{1'b0}};
  assign m_axi_arsize = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = CACHE_MODIFIABLE;
  assign m_axi_arprot = 3'd0;

endmodule
