module kg_top_cover #(
    parameter integer NB = 2
) (
    input logic          clk,
    input logic          rst_n,
    input logic [NB-1:0] fe_rst_n,
    input logic [NB-1:0] fe_valid,
    input logic          irq,
    input logic          epoch_pulse,
    input logic          time_mark,
    input logic [  15:0] s_axil_awaddr,
    input logic          s_axil_awvalid,
    input logic          s_axil_awready,
    input logic [  31:0] s_axil_wdata,
    input logic          s_axil_wvalid,
    input logic          s_axil_wready,
    input logic [   1:0] s_axil_bresp,
    input logic          s_axil_bvalid,
    input logic          s_axil_bready,
    input logic          s_axil_arvalid,
    input logic          m_axi_awvalid,
    input logic          m_axi_wvalid,
    input logic          m_axi_arvalid,
    input logic [   3:0] m_axi_bid,
    input logic [   1:0] m_axi_bresp,
    input logic          m_axi_bvalid,
    input logic          m_axi_bready,
    input logic [   1:0] m_axi_rresp,
    input logic          m_axi_rvalid,
    input logic          m_axi_rready
);

  localparam logic [15:0] CtrlAddr = 16'h0008;
  localparam logic [15:0] JobPushAddr = 16'h5020;
  localparam logic [1:0] RespSlverr = 2'b10;
  localparam logic [1:0] RespDecerr = 2'b11;
  localparam integer Depth = 8;

  // register writes paired with their responses; the host answers in order
  logic [15:0] aw_fifo [Depth];
  logic [31:0] w_fifo  [Depth];
  logic [ 3:0] aw_head, aw_tail, w_head, w_tail;
  logic        b_take;
  logic [15:0] b_addr;
  logic [31:0] b_data;

  assign b_take = s_axil_bvalid && s_axil_bready;
  assign b_addr = aw_fifo[aw_head[2:0]];
  assign b_data = w_fifo[w_head[2:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_head <= '0;
      aw_tail <= '0;
      w_head  <= '0;
      w_tail  <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_fifo[aw_tail[2:0]] <= s_axil_awaddr;
        aw_tail <= aw_tail + 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_fifo[w_tail[2:0]] <= s_axil_wdata;
        w_tail <= w_tail + 1'b1;
      end
      if (b_take) begin
        aw_head <= aw_head + 1'b1;
        w_head  <= w_head + 1'b1;
      end
    end
  end

  wire dma_busy = m_axi_awvalid || m_axi_wvalid || m_axi_arvalid;
  wire host_access = s_axil_arvalid || s_axil_awvalid;

  // resets and the first cycle after them
  // a master drives its valid from an edge at which it sees rst_n high, so the earliest
  // access is sampled at the second edge after the release
  top_read_after_reset: cover property (@(posedge clk) !rst_n ##1 rst_n ##1 rst_n && host_access);
  top_core_reset_in_traffic: cover property (@(posedge clk)
    rst_n && &fe_rst_n && dma_busy ##1 !rst_n && &fe_rst_n);
  top_soft_reset_in_traffic: cover property (@(posedge clk) disable iff (!rst_n)
    b_take && s_axil_bresp == 2'b00 && b_addr == CtrlAddr && b_data[0] && dma_busy);

  top_fe_reset_in_traffic_l1: cover property (@(posedge clk)
    rst_n && fe_rst_n[0] && fe_valid[0] ##1 rst_n && !fe_rst_n[0]);
  top_access_after_fe_reset_l1: cover property (@(posedge clk) disable iff (!rst_n)
    !fe_rst_n[0] ##1 fe_rst_n[0] && host_access);
  if (NB > 1) begin : g_l5
    top_fe_reset_in_traffic_l5: cover property (@(posedge clk)
      rst_n && fe_rst_n[NB-1] && fe_valid[NB-1] ##1 rst_n && !fe_rst_n[NB-1]);
    top_access_after_fe_reset_l5: cover property (@(posedge clk) disable iff (!rst_n)
      !fe_rst_n[NB-1] ##1 fe_rst_n[NB-1] && host_access);
  end

  // job queue full: a push answered SLVERR (also given while a soft reset aborts)
  top_job_push_refused: cover property (@(posedge clk) disable iff (!rst_n)
    b_take && s_axil_bresp == RespSlverr && b_addr == JobPushAddr);

  // error responses on each ring, and on the snapshot load
  wire b_error = m_axi_bvalid && m_axi_bready && m_axi_bresp[1];
  top_result_ring_slverr: cover property (@(posedge clk) disable iff (!rst_n)
    b_error && m_axi_bid == 4'd0 && m_axi_bresp == RespSlverr);
  top_result_ring_decerr: cover property (@(posedge clk) disable iff (!rst_n)
    b_error && m_axi_bid == 4'd0 && m_axi_bresp == RespDecerr);
  top_dump_ring_slverr: cover property (@(posedge clk) disable iff (!rst_n)
    b_error && m_axi_bid == 4'd1 && m_axi_bresp == RespSlverr);
  top_dump_ring_decerr: cover property (@(posedge clk) disable iff (!rst_n)
    b_error && m_axi_bid == 4'd1 && m_axi_bresp == RespDecerr);
  top_meas_ring_slverr: cover property (@(posedge clk) disable iff (!rst_n)
    b_error && m_axi_bid == 4'd2 && m_axi_bresp == RespSlverr);
  top_meas_ring_decerr: cover property (@(posedge clk) disable iff (!rst_n)
    b_error && m_axi_bid == 4'd2 && m_axi_bresp == RespDecerr);
  top_load_error: cover property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && m_axi_rready && m_axi_rresp[1]);

  // outputs
  top_irq_raised: cover property (@(posedge clk) disable iff (!rst_n) !irq ##1 irq);
  top_epoch_pulse: cover property (@(posedge clk) disable iff (!rst_n) epoch_pulse);
  top_time_mark_epoch: cover property (@(posedge clk) disable iff (!rst_n) time_mark ##[1:64] epoch_pulse);

endmodule

bind kg_top kg_top_cover #(
    .NB(NB)
) u_top_cover (
    .clk(clk),
    .rst_n(rst_n),
    .fe_rst_n(fe_rst_n),
    .fe_valid(fe_valid),
    .irq(irq),
    .epoch_pulse(epoch_pulse),
    .time_mark(time_mark),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_arvalid(s_axil_arvalid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_bid(m_axi_bid),
    .m_axi_bresp(m_axi_bresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready)
);
