module kg_host_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         eng_rst_n,
    input logic         s_axil_awready,
    input logic         s_axil_wready,
    input logic         s_axil_arready,
    input logic         s_axil_bvalid,
    input logic         s_axil_bready,
    input logic [  1:0] s_axil_bresp,
    input logic         s_axil_rvalid,
    input logic         s_axil_rready,
    input logic [  1:0] s_axil_rresp,
    input logic [ 31:0] s_axil_rdata,
    input logic [  3:0] m_axi_awid,
    input logic [ 31:0] m_axi_awaddr,
    input logic [  7:0] m_axi_awlen,
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [127:0] m_axi_wdata,
    input logic         m_axi_wlast,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [  3:0] m_axi_bid,
    input logic         m_axi_bvalid,
    input logic         m_axi_bready,
    input logic [ 31:0] m_axi_araddr,
    input logic [  7:0] m_axi_arlen,
    input logic         m_axi_arvalid,
    input logic         m_axi_arready,
    input logic         m_axi_rready,
    input logic [  8:0] rb_req,
    input logic [  8:0] rb_ack,
    input logic         res_valid,
    input logic         res_ready,
    input logic [511:0] res_rec,
    input logic         ld_req,
    input logic         ld_done,
    input logic         ld_err,
    input logic         load_busy,
    input logic         load_settled,
    input logic         dma_idle,
    input logic         load_idle,
    input logic [ 95:0] ring_wr,
    input logic [ 95:0] ring_rd,
    input logic [ 14:0] ring_size,
    input logic         sr_abort,
    input logic         sr_abort_done,
    input logic         res_empty,
    input logic         soft_busy,
    input logic         soft_drain,
    input logic         soft_req,
    input logic         irq,
    input logic         mon_irq,
    input logic         pps_irq,
    input logic [ 31:0] irq_status,
    input logic [ 31:0] irq_enable,
    input logic [  1:0] level_enable
);

  // a flop behind a reset synchronizer that powers up asserted sees no reset edge and keeps
  // its random start value until its first clock edge, so checking starts once the reset has
  // been seen at an edge of its own or of the clock
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // no ready or valid while the core reset is asserted
  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n && reset_seen_q |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid &&
                   !m_axi_bready && !m_axi_rready && !s_axil_awready && !s_axil_wready &&
                   !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid);

  // irq is the registered OR of the enabled status and level bits
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) 1'b1 |=>
                   irq == $past(|(irq_status & irq_enable) || |({pps_irq, mon_irq} & level_enable)));

  // master channels hold valid and payload until ready
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awlen
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) m_axi_arvalid && !m_axi_arready |=>
                   m_axi_arvalid && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ));

  a_aw_len :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) m_axi_awvalid |->
                   m_axi_awlen == 8'd3 && m_axi_awaddr[5:0] == 6'd0);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) m_axi_arvalid |->
                   m_axi_arlen < 8'd16 && ({1'b0, m_axi_araddr[11:4]} + {1'b0, m_axi_arlen}) < 9'd256);

  // slave responses hold until ready
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) s_axil_bvalid && !s_axil_bready |=>
                   s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  // wlast on every fourth beat
  logic [1:0] w_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_beat <= 2'd0;
    else if (m_axi_wvalid && m_axi_wready) w_beat <= w_beat + 2'd1;
  end

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) m_axi_wvalid |->
                   m_axi_wlast == (w_beat == 2'd3));

  // register bus: one window at a time, never the host window, one request outstanding
  logic rb_open;
  logic [5:0] rb_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_open <= 1'b0;
      rb_age  <= 6'd0;
    end else if (|rb_req) begin
      rb_open <= 1'b1;
      rb_age  <= 6'd0;
    end else if (|rb_ack || rb_age == 6'd32) begin
      rb_open <= 1'b0;
    end else if (rb_open) begin
      rb_age <= rb_age + 6'd1;
    end
  end

  a_rb_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) $onehot0(
      rb_req
  ) && !rb_req[0]);

  a_rb_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) |rb_req |-> !rb_open || (|rb_ack));

  a_rb_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) |rb_req |-> eng_rst_n);

  // result source holds its record until taken
  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !eng_rst_n) res_valid && !res_ready |=>
                   res_valid && $stable(
      res_rec
  ));

  // exactly one answer per load request; the engine reset takes back the requests
  logic [1:0] ld_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ld_pending <= 2'd0;
    else if (!eng_rst_n) ld_pending <= 2'd0;
    else ld_pending <= ld_pending + 2'(ld_req) - 2'(ld_done || ld_err);
  end

  a_ld_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) (ld_done || ld_err) |->
                   ld_pending != 2'd0 && !(ld_done && ld_err));

  a_ld_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !eng_rst_n) ld_pending <= 2'd2);

  // a request while a load runs is refused in the next cycle
  a_ld_refuse :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || !eng_rst_n) ld_req && load_busy &&
                   !load_settled |=> ld_err);

  // only the ring IDs 0 to 2 are issued, and every write response matches a write in flight
  logic [4:0] aw_open[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 3; i++) aw_open[i] <= 5'd0;
    end else begin
      for (int i = 0; i < 3; i++) begin
        aw_open[i] <= aw_open[i] + 5'(m_axi_awvalid && m_axi_awready && m_axi_awid == 4'(i)) -
            5'(m_axi_bvalid && m_axi_bready && m_axi_bid == 4'(i));
      end
    end
  end

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) m_axi_awvalid |-> m_axi_awid < 4'd3);

  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) m_axi_bvalid && m_axi_bready |->
                   m_axi_bid < 4'd3 && aw_open[m_axi_bid[1:0]] != 5'd0);

  // the engine reset falls only with the memory master drained
  a_soft_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) $fell(
      eng_rst_n
  ) |-> dma_idle && load_idle && !m_axi_wvalid && !m_axi_awvalid && !m_axi_arvalid);

  // soft reset: the abort step covers the drain, and ends only when the controller is done
  // and the last result has left the buffer
  a_abort_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) sr_abort |-> soft_busy);

  a_abort_until_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      $fell(sr_abort) |-> soft_req)
  else $error("sr_abort fell before the engine reset");

  a_abort_before_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      $rose(soft_drain) |-> $past(sr_abort && sr_abort_done && res_empty))
  else $error("drain started before every aborted job's result was written");

  a_abort_from_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      $rose(soft_busy) |-> sr_abort);

  // ring indices
  genvar r;
  generate
    for (r = 0; r < 3; r++) begin : g_ring
      wire [31:0] wr = ring_wr[r*32+:32];
      wire [31:0] rd = ring_rd[r*32+:32];
      wire [4:0] size = ring_size[r*5+:5];
      wire [31:0] used = wr - rd;
      logic [31:0] rd_prev;
      logic [4:0] size_prev;
      logic legal_q;

      // a host update that moves RD_INDEX backwards or past WR_INDEX, or shrinks the ring
      // below its contents, voids the occupancy bound until the next core reset
      wire rd_bad = (rd != rd_prev) && ((wr - rd) > (wr - rd_prev));
      wire size_bad = (size != size_prev) && ({1'b0, used} > (33'd1 << size));
      wire legal = legal_q && !rd_bad && !size_bad;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_prev   <= 32'd0;
          size_prev <= 5'd0;
          legal_q   <= 1'b1;
        end else begin
          rd_prev   <= rd;
          size_prev <= size;
          legal_q   <= legal;
        end
      end

      logic [31:0] wr_prev;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) wr_prev <= 32'd0;
        else wr_prev <= wr;
      end

      a_wr_step :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) wr == wr_prev || wr == wr_prev + 32'd1);

      a_occupancy :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) legal |-> {1'b0, used} <= (33'd1 << size));
    end
  endgenerate

endmodule

module kg_host_fifo_checker (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic empty,
    input logic full
);

  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) push |-> !full);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) pop |-> !empty);

endmodule

bind kg_host_top kg_host_checker u_host_checker (
    .clk(clk),
    .rst_n(rst_n),
    .eng_rst_n(eng_rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready(s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rdata(s_axil_rdata),
    .m_axi_awid(m_axi_awid),
    .m_axi_awaddr(m_axi_awaddr),
    .m_axi_awlen(m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata(m_axi_wdata),
    .m_axi_wlast(m_axi_wlast),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bid(m_axi_bid),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bready(m_axi_bready),
    .m_axi_araddr(m_axi_araddr),
    .m_axi_arlen(m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rready(m_axi_rready),
    .rb_req(rb_req),
    .rb_ack(rb_ack),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_rec(res_rec),
    .ld_req(ld_req),
    .ld_done(ld_done),
    .ld_err(ld_err),
    .load_busy(load_busy),
    .load_settled(u_load.settled),
    .dma_idle(dma_idle),
    .load_idle(load_idle),
    .ring_wr(ring_wr),
    .ring_rd(ring_rd),
    .ring_size(ring_size),
    .sr_abort(sr_abort),
    .sr_abort_done(sr_abort_done),
    .res_empty(res_empty),
    .soft_busy(soft_busy),
    .soft_drain(soft_drain),
    .soft_req(soft_abort),
    .irq(irq),
    .mon_irq(mon_irq),
    .pps_irq(pps_irq),
    .irq_status(u_regs.irq_status_q),
    .irq_enable(u_regs.irq_enable_q),
    .level_enable(u_regs.level_enable_q)
);

bind kg_host_rec_fifo kg_host_fifo_checker u_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full)
);
