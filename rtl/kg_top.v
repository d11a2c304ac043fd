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
  localparam integer NCH = KG_NCH;
  localparam integer NLANE = KG_NLANE;
  localparam integer FFT_LOG2_MAX = KG_FFT_LOG2_MAX;
  localparam integer NWIN = 9;

  // core clock, reset and front-end ports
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

  // resets
  wire core_rst_n;
  wire eng_rst_n;

  kg_lib_sync_reset u_core_rst_sync (
      .clk(clk),
      .arst_n(rst_n),
      .rst_n(core_rst_n)
  );

  // register bus
  wire [KG_AXIL_AW-1:0] rb_addr;
  wire [KG_RB_DW-1:0] rb_wdata;
  wire [3:0] rb_wstrb;
  wire rb_write;
  wire [NWIN-1:0] rb_req;
  wire [NWIN-1:0] rb_ack;
  wire [NWIN-1:0] rb_err;
  wire [NWIN*KG_RB_DW-1:0] rb_rdata;

  // interrupt events
  wire [KG_IRQ_W-1:0] evt;

  // band sample streams
  wire [NB-1:0] fe_out_valid;
  wire [NB*KG_SMP_W-1:0] fe_out_i;
  wire [NB*KG_SMP_W-1:0] fe_out_q;
  wire [NB*KG_FLAG_W-1:0] fe_out_flags;
  wire [NB*KG_CNT_W-1:0] fe_out_count;
  wire [NB-1:0] band_rst;
  wire [NB*KG_GEN_W-1:0] timeline_gen;
  wire [NB-1:0] timeline_break;
  wire [NB*KG_FE_EVT_W-1:0] fe_evt;

  wire [NB-1:0] ic_out_valid;
  wire [NB*KG_SMP_W-1:0] ic_out_i;
  wire [NB*KG_SMP_W-1:0] ic_out_q;
  wire [NB*KG_CODE_W-1:0] ic_out_code_i;
  wire [NB*KG_CODE_W-1:0] ic_out_code_q;
  wire [NB*KG_FLAG_W-1:0] ic_out_flags;
  wire [NB*KG_CNT_W-1:0] ic_out_count;
  wire [NB*KG_IC_EVT_W-1:0] ic_evt;

  // per-band register responses
  wire [NB-1:0] fe_rb_ack;
  wire [NB-1:0] fe_rb_err;
  wire [NB*KG_RB_DW-1:0] fe_rb_rdata;
  wire [NB-1:0] ic_rb_ack;
  wire [NB-1:0] ic_rb_err;
  wire [NB*KG_RB_DW-1:0] ic_rb_rdata;

  // capture and snapshot
  wire cap_start;
  wire [1:0] cap_band;
  wire cap_rate;
  wire [KG_NCO_W-1:0] cap_freq;
  wire [7:0] cap_tag;
  wire cap_done;
  wire cap_abort;
  wire [KG_ORIGIN_W-1:0] cap_origin;
  wire snap_valid;
  wire [7:0] snap_tag;
  wire [1:0] snap_band;
  wire snap_rate;
  wire [KG_GEN_W-1:0] snap_gen;
  wire [KG_SNAP_MS_MAX*KG_FLAG_W-1:0] snap_ms_flags;
  wire snap_rd_en;
  wire [KG_SNAP_AW-1:0] snap_rd_addr;
  wire [KG_SNAP_WORD_W-1:0] snap_rd_data;

  // snapshot load from memory
  wire ld_req;
  wire [KG_AXI_AW-1:0] ld_addr;
  wire [KG_LD_WORDS_W-1:0] ld_words;
  wire ld_done;
  wire ld_err;
  wire ld_wr_valid;
  wire [KG_SNAP_AW-1:0] ld_wr_addr;
  wire [KG_SNAP_WORD_W-1:0] ld_wr_data;

  // acquisition code generator
  wire acq_gen_start;
  wire [KG_CODE_ID_W-1:0] acq_gen_code_id;
  wire acq_gen_rate;
  wire [KG_CPH_W-1:0] acq_gen_phase;
  wire acq_gen_valid;
  wire acq_gen_ready;
  wire [KG_FFT_LANES-1:0] acq_gen_chips;
  wire acq_gen_last;
  wire [KG_CODE_PERIOD_W-1:0] acq_gen_period;

  // lane code ports
  wire [NLANE-1:0] lane_desc_rd_en;
  wire [NLANE*KG_CODE_ID_W-1:0] lane_desc_rd_id;
  wire [NLANE*KG_DESC_W-1:0] lane_desc_rd_data;
  wire [NLANE-1:0] lane_mem_rd_en;
  wire [NLANE*KG_CODEMEM_AW-1:0] lane_mem_rd_addr;
  wire [NLANE-1:0] lane_mem_rd_ack;
  wire [NLANE*KG_CODEMEM_WORD_W-1:0] lane_mem_rd_data;

  // fft engine
  wire fft_in_valid;
  wire fft_in_first;
  wire fft_in_size;
  wire fft_in_inverse;
  wire [KG_FFT_SCHED_W-1:0] fft_in_sched;
  wire [KG_FFT_LANES*2*KG_FFT_DW-1:0] fft_in_data;
  wire fft_flush;
  wire fft_out_valid;
  wire fft_out_first;
  wire fft_out_last;
  wire [KG_FFT_LANES*2*KG_FFT_DW-1:0] fft_out_data;
  wire [KG_FFT_LANES*FFT_LOG2_MAX-1:0] fft_out_index;
  wire [KG_FFT_EXP_W-1:0] fft_out_exp;
  wire fft_busy;

  // results and jobs
  wire res_valid;
  wire res_ready;
  wire [KG_REC_W-1:0] res_rec;
  wire reacq_valid;
  wire reacq_ready;
  wire [KG_JOB_W-1:0] reacq_job;

  // handoff
  wire ho_valid;
  wire [KG_CH_W-1:0] ho_chan;
  wire [KG_CHGEN_W-1:0] ho_gen;
  wire ho_gen_check;
  wire [1:0] ho_band;
  wire [KG_CODE_ID_W-1:0] ho_code_id;
  wire [KG_GEN_W-1:0] ho_timeline_gen;
  wire [KG_BLK_W-1:0] ho_block;
  wire [KG_CPH_W-1:0] ho_code_phase;
  wire [KG_NCO_W-1:0] ho_code_rate;
  wire [KG_NCO_W-1:0] ho_carr_phase;
  wire [KG_NCO_W-1:0] ho_carr_rate;
  wire ho_resp_valid;
  wire [KG_HO_ST_W-1:0] ho_resp_status;

  // tracking updates and channel notices
  wire upd_valid;
  wire [KG_CH_W-1:0] upd_chan;
  wire [KG_CHGEN_W-1:0] upd_gen;
  wire [KG_EPOCH_TAG_W-1:0] upd_tag;
  wire [KG_NCO_W-1:0] upd_code_rate;
  wire [KG_NCO_W-1:0] upd_carr_rate;
  wire upd_stop;
  wire start_valid;
  wire [KG_CH_W-1:0] start_chan;
  wire [KG_CHGEN_W-1:0] start_gen;
  wire [KG_CFG_W-1:0] start_cfg;
  wire recfg_valid;
  wire [KG_CH_W-1:0] recfg_chan;
  wire [KG_SPACING_W-1:0] recfg_spacing;
  wire chan_stop_valid;
  wire [KG_CH_W-1:0] chan_stop_chan;

  // dumps
  wire dump_valid;
  wire dump_ready;
  wire [KG_REC_W-1:0] dump_rec;
  wire dma_dump_valid;
  wire [KG_REC_W-1:0] dma_dump_rec;

  // epoch latch
  wire epoch_valid;
  wire [NB*KG_CNT_W-1:0] epoch_index;
  wire latch_valid;
  wire [KG_CH_W-1:0] latch_chan;
  wire [KG_LATCH_ST_W-1:0] latch_status;
  wire [KG_CPH_W-1:0] latch_code_phase;
  wire [2*KG_NCO_W-1:0] latch_carr_phase;
  wire [KG_NCO_W-1:0] latch_code_rate;
  wire [KG_NCO_W-1:0] latch_carr_rate;
  wire [31:0] latch_periods;
  wire [NB-1:0] latch_band_done;
  wire [KG_CH_W-1:0] stat_rd_chan;
  wire [KG_CN0_W-1:0] stat_cn0;
  wire [KG_LOCK_W-1:0] stat_lock;
  wire [KG_MON_STAT_W-1:0] stat_mon;
  wire mon_irq;
  wire meas_valid;
  wire [KG_REC_W-1:0] meas_rec;
  wire time_valid;
  wire time_ready;
  wire [KG_REC_W-1:0] time_rec;
  wire pps_irq;

  // pulse schedule to band 0's front end
  wire pps_hand_valid;
  wire pps_hand_ready;
  wire [KG_CNT_W-1:0] pps_hand_index;
  wire [KG_PPS_WIDTH_W-1:0] pps_hand_width;
  wire pps_report_valid;
  wire pps_report_late;
  wire pps_mark_valid;
  wire [KG_CNT_W-1:0] pps_mark_index;
  wire pps_overrun;
  wire [NB-1:0] band_pps_out;
  wire [NB-1:0] band_hand_ready;
  wire [NB-1:0] band_report_valid;
  wire [NB-1:0] band_report_late;
  wire [NB-1:0] band_mark_valid;
  wire [NB*KG_CNT_W-1:0] band_mark_index;
  wire [NB-1:0] band_overrun;

  assign pps_out = band_pps_out[0];
  assign pps_hand_ready = band_hand_ready[0];
  assign pps_report_valid = band_report_valid[0];
  assign pps_report_late = band_report_late[0];
  assign pps_mark_valid = band_mark_valid[0];
  assign pps_mark_index = band_mark_index[KG_CNT_W-1:0];
  assign pps_overrun = band_overrun[0];

  // only band 0 carries the time transfer
  wire unused_band_pps = ^{
    band_pps_out,
    band_hand_ready,
    band_report_valid,
    band_report_late,
    band_mark_valid,
    band_mark_index,
    band_overrun
  };

  // unit events
  wire [KG_ACQ_EVT_W-1:0] acq_evt;
  wire [KG_CORR_EVT_W-1:0] corr_evt;
  wire [KG_TRK_EVT_W-1:0] trk_evt;
  wire [KG_MEAS_EVT_W-1:0] meas_evt;

  // soft reset abort of the acquisition jobs
  wire sr_abort;
  wire sr_abort_done;

  // host interface and dma
  kg_host_top u_host (
      .clk(clk),
      .rst_n(core_rst_n),
      .eng_rst_n(eng_rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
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
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_write(rb_write),
      .rb_req(rb_req),
      .rb_ack(rb_ack),
      .rb_err(rb_err),
      .rb_rdata(rb_rdata),
      .evt(evt),
      .irq(irq),
      .mon_irq(mon_irq),
      .pps_irq(pps_irq),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_rec(res_rec),
      .dump_valid(dma_dump_valid),
      .dump_rec(dma_dump_rec),
      .meas_valid(meas_valid),
      .meas_rec(meas_rec),
      .time_valid(time_valid),
      .time_ready(time_ready),
      .time_rec(time_rec),
      .ld_req(ld_req),
      .ld_addr(ld_addr),
      .ld_words(ld_words),
      .ld_done(ld_done),
      .ld_err(ld_err),
      .ld_wr_valid(ld_wr_valid),
      .ld_wr_addr(ld_wr_addr),
      .ld_wr_data(ld_wr_data),
      .sr_abort(sr_abort),
      .sr_abort_done(sr_abort_done)
  );

  // the host window answers inside the host unit
  assign rb_ack[KG_WIN_HOST] = 1'b0;
  assign rb_err[KG_WIN_HOST] = 1'b0;
  assign rb_rdata[KG_WIN_HOST*KG_RB_DW+:KG_RB_DW] = {KG_RB_DW{1'b0}};

  // per-band sample path
  genvar b;
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_band
      wire band_sel = (rb_addr[KG_RB_AW-1:KG_BAND_WIN_LOG2] == b);

      kg_fe_band #(
          .BAND(b)
      ) u_fe (
          .fe_clk(fe_clk[b]),
          .fe_rst_n(fe_rst_n[b]),
          .fe_valid(fe_valid[b]),
          .fe_i(fe_i[b*KG_CODE_W+:KG_CODE_W]),
          .fe_q(fe_q[b*KG_CODE_W+:KG_CODE_W]),
          .fe_gain(fe_gain[b*KG_GAIN_W+:KG_GAIN_W]),
          .clk(clk),
          .rst_n(eng_rst_n),
          .rb_req(rb_req[KG_WIN_FE] & band_sel),
          .rb_write(rb_write),
          .rb_addr(rb_addr[KG_RB_AW-1:0]),
          .rb_wdata(rb_wdata),
          .rb_wstrb(rb_wstrb),
          .rb_ack(fe_rb_ack[b]),
          .rb_err(fe_rb_err[b]),
          .rb_rdata(fe_rb_rdata[b*KG_RB_DW+:KG_RB_DW]),
          .out_valid(fe_out_valid[b]),
          .out_i(fe_out_i[b*KG_SMP_W+:KG_SMP_W]),
          .out_q(fe_out_q[b*KG_SMP_W+:KG_SMP_W]),
          .out_flags(fe_out_flags[b*KG_FLAG_W+:KG_FLAG_W]),
          .out_count(fe_out_count[b*KG_CNT_W+:KG_CNT_W]),
          .band_rst(band_rst[b]),
          .timeline_gen(timeline_gen[b*KG_GEN_W+:KG_GEN_W]),
          .timeline_break(timeline_break[b]),
          .evt(fe_evt[b*KG_FE_EVT_W+:KG_FE_EVT_W]),
          .time_mark(time_mark),
          .pps_out(band_pps_out[b]),
          .pps_hand_valid(pps_hand_valid),
          .pps_hand_ready(band_hand_ready[b]),
          .pps_hand_index(pps_hand_index),
          .pps_hand_width(pps_hand_width),
          .pps_report_valid(band_report_valid[b]),
          .pps_report_late(band_report_late[b]),
          .pps_mark_valid(band_mark_valid[b]),
          .pps_mark_index(band_mark_index[b*KG_CNT_W+:KG_CNT_W]),
          .pps_overrun(band_overrun[b])
      );

      kg_ic_band #(
          .BAND(b)
      ) u_ic (
          .clk(clk),
          .rst_n(eng_rst_n),
          .rb_req(rb_req[KG_WIN_IC] & band_sel),
          .rb_write(rb_write),
          .rb_addr(rb_addr[KG_RB_AW-1:0]),
          .rb_wdata(rb_wdata),
          .rb_wstrb(rb_wstrb),
          .rb_ack(ic_rb_ack[b]),
          .rb_err(ic_rb_err[b]),
          .rb_rdata(ic_rb_rdata[b*KG_RB_DW+:KG_RB_DW]),
          .band_rst(band_rst[b]),
          .in_valid(fe_out_valid[b]),
          .in_i(fe_out_i[b*KG_SMP_W+:KG_SMP_W]),
          .in_q(fe_out_q[b*KG_SMP_W+:KG_SMP_W]),
          .in_flags(fe_out_flags[b*KG_FLAG_W+:KG_FLAG_W]),
          .in_count(fe_out_count[b*KG_CNT_W+:KG_CNT_W]),
          .out_valid(ic_out_valid[b]),
          .out_i(ic_out_i[b*KG_SMP_W+:KG_SMP_W]),
          .out_q(ic_out_q[b*KG_SMP_W+:KG_SMP_W]),
          .out_code_i(ic_out_code_i[b*KG_CODE_W+:KG_CODE_W]),
          .out_code_q(ic_out_code_q[b*KG_CODE_W+:KG_CODE_W]),
          .out_flags(ic_out_flags[b*KG_FLAG_W+:KG_FLAG_W]),
          .out_count(ic_out_count[b*KG_CNT_W+:KG_CNT_W]),
          .evt(ic_evt[b*KG_IC_EVT_W+:KG_IC_EVT_W])
      );
    end
  endgenerate

  // band window responses, one band answers at a time
  kg_top_rb_merge #(
      .N(NB)
  ) u_fe_rb_merge (
      .ack_in(fe_rb_ack),
      .err_in(fe_rb_err),
      .rdata_in(fe_rb_rdata),
      .ack(rb_ack[KG_WIN_FE]),
      .err(rb_err[KG_WIN_FE]),
      .rdata(rb_rdata[KG_WIN_FE*KG_RB_DW+:KG_RB_DW])
  );

  kg_top_rb_merge #(
      .N(NB)
  ) u_ic_rb_merge (
      .ack_in(ic_rb_ack),
      .err_in(ic_rb_err),
      .rdata_in(ic_rb_rdata),
      .ack(rb_ack[KG_WIN_IC]),
      .err(rb_err[KG_WIN_IC]),
      .rdata(rb_rdata[KG_WIN_IC*KG_RB_DW+:KG_RB_DW])
  );

  // resampler, capture and snapshot buffer
  kg_rs_top #(
      .NB(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_rs (
      .clk(clk),
      .rst_n(eng_rst_n),
      .rb_req(rb_req[KG_WIN_RS]),
      .rb_write(rb_write),
      .rb_addr(rb_addr[KG_RB_AW-1:0]),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack[KG_WIN_RS]),
      .rb_err(rb_err[KG_WIN_RS]),
      .rb_rdata(rb_rdata[KG_WIN_RS*KG_RB_DW+:KG_RB_DW]),
      .in_valid(ic_out_valid),
      .in_i(ic_out_i),
      .in_q(ic_out_q),
      .in_flags(ic_out_flags),
      .in_count(ic_out_count),
      .band_rst(band_rst),
      .timeline_gen(timeline_gen),
      .cap_start(cap_start),
      .cap_band(cap_band),
      .cap_rate(cap_rate),
      .cap_freq(cap_freq),
      .cap_tag(cap_tag),
      .cap_done(cap_done),
      .cap_abort(cap_abort),
      .cap_origin(cap_origin),
      .ld_req(ld_req),
      .ld_wr_valid(ld_wr_valid),
      .ld_wr_addr(ld_wr_addr),
      .ld_wr_data(ld_wr_data),
      .ld_done(ld_done),
      .ld_err(ld_err),
      .snap_valid(snap_valid),
      .snap_tag(snap_tag),
      .snap_band(snap_band),
      .snap_rate(snap_rate),
      .snap_gen(snap_gen),
      .snap_ms_flags(snap_ms_flags),
      .snap_rd_en(snap_rd_en),
      .snap_rd_addr(snap_rd_addr),
      .snap_rd_data(snap_rd_data)
  );

  // code generator
  kg_cg_top #(
      .NLANE(NLANE)
  ) u_cg (
      .clk(clk),
      .rst_n(eng_rst_n),
      .rb_req(rb_req[KG_WIN_CG]),
      .rb_write(rb_write),
      .rb_addr(rb_addr[KG_RB_AW-1:0]),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack[KG_WIN_CG]),
      .rb_err(rb_err[KG_WIN_CG]),
      .rb_rdata(rb_rdata[KG_WIN_CG*KG_RB_DW+:KG_RB_DW]),
      .acq_gen_start(acq_gen_start),
      .acq_gen_code_id(acq_gen_code_id),
      .acq_gen_rate(acq_gen_rate),
      .acq_gen_phase(acq_gen_phase),
      .acq_gen_valid(acq_gen_valid),
      .acq_gen_ready(acq_gen_ready),
      .acq_gen_chips(acq_gen_chips),
      .acq_gen_last(acq_gen_last),
      .acq_gen_period(acq_gen_period),
      .lane_desc_rd_en(lane_desc_rd_en),
      .lane_desc_rd_id(lane_desc_rd_id),
      .lane_desc_rd_data(lane_desc_rd_data),
      .lane_mem_rd_en(lane_mem_rd_en),
      .lane_mem_rd_addr(lane_mem_rd_addr),
      .lane_mem_rd_ack(lane_mem_rd_ack),
      .lane_mem_rd_data(lane_mem_rd_data)
  );

  // fft engine
  kg_fft_engine #(
      .LOG2_MAX(FFT_LOG2_MAX)
  ) u_fft (
      .clk(clk),
      .rst_n(eng_rst_n),
      .in_valid(fft_in_valid),
      .in_first(fft_in_first),
      .in_size(fft_in_size),
      .in_inverse(fft_in_inverse),
      .in_sched(fft_in_sched),
      .in_data(fft_in_data),
      .flush(fft_flush),
      .out_valid(fft_out_valid),
      .out_first(fft_out_first),
      .out_last(fft_out_last),
      .out_data(fft_out_data),
      .out_index(fft_out_index),
      .out_exp(fft_out_exp),
      .busy(fft_busy)
  );

  // acquisition controller
  kg_acq_top #(
      .NB(NB),
      .NCH(NCH),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_acq (
      .clk(clk),
      .rst_n(eng_rst_n),
      .rb_req(rb_req[KG_WIN_ACQ]),
      .rb_write(rb_write),
      .rb_addr(rb_addr[KG_RB_AW-1:0]),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack[KG_WIN_ACQ]),
      .rb_err(rb_err[KG_WIN_ACQ]),
      .rb_rdata(rb_rdata[KG_WIN_ACQ*KG_RB_DW+:KG_RB_DW]),
      .band_rst(band_rst),
      .timeline_gen(timeline_gen),
      .band_count(ic_out_count),
      .reacq_valid(reacq_valid),
      .reacq_ready(reacq_ready),
      .reacq_job(reacq_job),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_rec(res_rec),
      .cap_start(cap_start),
      .cap_band(cap_band),
      .cap_rate(cap_rate),
      .cap_freq(cap_freq),
      .cap_tag(cap_tag),
      .cap_done(cap_done),
      .cap_abort(cap_abort),
      .cap_origin(cap_origin),
      .snap_valid(snap_valid),
      .snap_tag(snap_tag),
      .snap_band(snap_band),
      .snap_rate(snap_rate),
      .snap_gen(snap_gen),
      .snap_ms_flags(snap_ms_flags),
      .snap_rd_en(snap_rd_en),
      .snap_rd_addr(snap_rd_addr),
      .snap_rd_data(snap_rd_data),
      .ld_req(ld_req),
      .ld_addr(ld_addr),
      .ld_words(ld_words),
      .ld_done(ld_done),
      .ld_err(ld_err),
      .gen_start(acq_gen_start),
      .gen_code_id(acq_gen_code_id),
      .gen_rate(acq_gen_rate),
      .gen_phase(acq_gen_phase),
      .gen_valid(acq_gen_valid),
      .gen_ready(acq_gen_ready),
      .gen_chips(acq_gen_chips),
      .gen_last(acq_gen_last),
      .gen_period(acq_gen_period),
      .fft_in_valid(fft_in_valid),
      .fft_in_first(fft_in_first),
      .fft_in_size(fft_in_size),
      .fft_in_inverse(fft_in_inverse),
      .fft_in_sched(fft_in_sched),
      .fft_in_data(fft_in_data),
      .fft_flush(fft_flush),
      .fft_out_valid(fft_out_valid),
      .fft_out_first(fft_out_first),
      .fft_out_last(fft_out_last),
      .fft_out_data(fft_out_data),
      .fft_out_index(fft_out_index),
      .fft_out_exp(fft_out_exp),
      .fft_busy(fft_busy),
      .ho_valid(ho_valid),
      .ho_chan(ho_chan),
      .ho_gen(ho_gen),
      .ho_gen_check(ho_gen_check),
      .ho_band(ho_band),
      .ho_code_id(ho_code_id),
      .ho_timeline_gen(ho_timeline_gen),
      .ho_block(ho_block),
      .ho_code_phase(ho_code_phase),
      .ho_code_rate(ho_code_rate),
      .ho_carr_phase(ho_carr_phase),
      .ho_carr_rate(ho_carr_rate),
      .ho_resp_valid(ho_resp_valid),
      .ho_resp_status(ho_resp_status),
      .sr_abort(sr_abort),
      .sr_abort_done(sr_abort_done),
      .evt(acq_evt)
  );

  // correlator engine
  kg_corr_top #(
      .NB(NB),
      .NCH(NCH),
      .NLANE(NLANE)
  ) u_corr (
      .clk(clk),
      .rst_n(eng_rst_n),
      .rb_req(rb_req[KG_WIN_CORR]),
      .rb_write(rb_write),
      .rb_addr(rb_addr[KG_RB_AW-1:0]),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack[KG_WIN_CORR]),
      .rb_err(rb_err[KG_WIN_CORR]),
      .rb_rdata(rb_rdata[KG_WIN_CORR*KG_RB_DW+:KG_RB_DW]),
      .ring_valid(ic_out_valid),
      .ring_code_i(ic_out_code_i),
      .ring_code_q(ic_out_code_q),
      .ring_flags(ic_out_flags),
      .ring_count(ic_out_count),
      .band_rst(band_rst),
      .timeline_gen(timeline_gen),
      .ho_valid(ho_valid),
      .ho_chan(ho_chan),
      .ho_gen(ho_gen),
      .ho_gen_check(ho_gen_check),
      .ho_band(ho_band),
      .ho_code_id(ho_code_id),
      .ho_timeline_gen(ho_timeline_gen),
      .ho_block(ho_block),
      .ho_code_phase(ho_code_phase),
      .ho_code_rate(ho_code_rate),
      .ho_carr_phase(ho_carr_phase),
      .ho_carr_rate(ho_carr_rate),
      .ho_resp_valid(ho_resp_valid),
      .ho_resp_status(ho_resp_status),
      .upd_valid(upd_valid),
      .upd_chan(upd_chan),
      .upd_gen(upd_gen),
      .upd_tag(upd_tag),
      .upd_code_rate(upd_code_rate),
      .upd_carr_rate(upd_carr_rate),
      .upd_stop(upd_stop),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_gen(start_gen),
      .start_cfg(start_cfg),
      .recfg_valid(recfg_valid),
      .recfg_chan(recfg_chan),
      .recfg_spacing(recfg_spacing),
      .chan_stop_valid(chan_stop_valid),
      .chan_stop_chan(chan_stop_chan),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .dump_rec(dump_rec),
      .dma_dump_valid(dma_dump_valid),
      .dma_dump_rec(dma_dump_rec),
      .lane_desc_rd_en(lane_desc_rd_en),
      .lane_desc_rd_id(lane_desc_rd_id),
      .lane_desc_rd_data(lane_desc_rd_data),
      .lane_mem_rd_en(lane_mem_rd_en),
      .lane_mem_rd_addr(lane_mem_rd_addr),
      .lane_mem_rd_ack(lane_mem_rd_ack),
      .lane_mem_rd_data(lane_mem_rd_data),
      .epoch_valid(epoch_valid),
      .epoch_index(epoch_index),
      .latch_valid(latch_valid),
      .latch_chan(latch_chan),
      .latch_status(latch_status),
      .latch_code_phase(latch_code_phase),
      .latch_carr_phase(latch_carr_phase),
      .latch_code_rate(latch_code_rate),
      .latch_carr_rate(latch_carr_rate),
      .latch_periods(latch_periods),
      .latch_band_done(latch_band_done),
      .evt(corr_evt)
  );

  // tracking unit
  kg_trk_top #(
      .NCH(NCH)
  ) u_trk (
      .clk(clk),
      .rst_n(eng_rst_n),
      .rb_req(rb_req[KG_WIN_TRK]),
      .rb_write(rb_write),
      .rb_addr(rb_addr[KG_RB_AW-1:0]),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack[KG_WIN_TRK]),
      .rb_err(rb_err[KG_WIN_TRK]),
      .rb_rdata(rb_rdata[KG_WIN_TRK*KG_RB_DW+:KG_RB_DW]),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .dump_rec(dump_rec),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_gen(start_gen),
      .start_cfg(start_cfg),
      .recfg_valid(recfg_valid),
      .recfg_chan(recfg_chan),
      .recfg_spacing(recfg_spacing),
      .chan_stop_valid(chan_stop_valid),
      .chan_stop_chan(chan_stop_chan),
      .upd_valid(upd_valid),
      .upd_chan(upd_chan),
      .upd_gen(upd_gen),
      .upd_tag(upd_tag),
      .upd_code_rate(upd_code_rate),
      .upd_carr_rate(upd_carr_rate),
      .upd_stop(upd_stop),
      .reacq_valid(reacq_valid),
      .reacq_ready(reacq_ready),
      .reacq_job(reacq_job),
      .stat_rd_chan(stat_rd_chan),
      .stat_cn0(stat_cn0),
      .stat_lock(stat_lock),
      .stat_mon(stat_mon),
      .mon_irq(mon_irq),
      .evt(trk_evt)
  );

  // measurement unit
  kg_meas_top #(
      .NB (NB),
      .NCH(NCH)
  ) u_meas (
      .clk(clk),
      .rst_n(eng_rst_n),
      .rb_req(rb_req[KG_WIN_MEAS]),
      .rb_write(rb_write),
      .rb_addr(rb_addr[KG_RB_AW-1:0]),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack[KG_WIN_MEAS]),
      .rb_err(rb_err[KG_WIN_MEAS]),
      .rb_rdata(rb_rdata[KG_WIN_MEAS*KG_RB_DW+:KG_RB_DW]),
      .time_mark(time_mark),
      .band_valid(ic_out_valid),
      .band_count(ic_out_count),
      .band_rst(band_rst),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_gen(start_gen),
      .start_band(start_cfg[1:0]),
      .epoch_valid(epoch_valid),
      .epoch_index(epoch_index),
      .latch_valid(latch_valid),
      .latch_chan(latch_chan),
      .latch_status(latch_status),
      .latch_code_phase(latch_code_phase),
      .latch_carr_phase(latch_carr_phase),
      .latch_code_rate(latch_code_rate),
      .latch_carr_rate(latch_carr_rate),
      .latch_periods(latch_periods),
      .latch_band_done(latch_band_done),
      .stat_rd_chan(stat_rd_chan),
      .stat_cn0(stat_cn0),
      .stat_lock(stat_lock),
      .stat_mon(stat_mon),
      .meas_valid(meas_valid),
      .meas_rec(meas_rec),
      .epoch_pulse(epoch_pulse),
      .evt(meas_evt),
      .pps_hand_valid(pps_hand_valid),
      .pps_hand_ready(pps_hand_ready),
      .pps_hand_index(pps_hand_index),
      .pps_hand_width(pps_hand_width),
      .pps_report_valid(pps_report_valid),
      .pps_report_late(pps_report_late),
      .pps_mark_valid(pps_mark_valid),
      .pps_mark_index(pps_mark_index),
      .pps_overrun(pps_overrun),
      .time_valid(time_valid),
      .time_ready(time_ready),
      .time_rec(time_rec),
      .pps_irq(pps_irq)
  );

  // interrupt events
  assign evt[KG_IRQ_FE_BASE-1:0] = {KG_IRQ_FE_BASE{1'b0}};
  generate
    if (NB == 2) begin : g_evt_two_bands
      assign evt[KG_IRQ_FE_BASE+:2*KG_FE_EVT_W] = fe_evt;
      assign evt[KG_IRQ_IC_BASE+:2*KG_IC_EVT_W] = ic_evt;
    end else begin : g_evt_one_band
      assign evt[KG_IRQ_FE_BASE+:2*KG_FE_EVT_W] = {{KG_FE_EVT_W{1'b0}}, fe_evt};
      assign evt[KG_IRQ_IC_BASE+:2*KG_IC_EVT_W] = {{KG_IC_EVT_W{1'b0}}, ic_evt};
    end
  endgenerate
  assign evt[KG_IRQ_ACQ_BASE+:KG_ACQ_EVT_W]   = acq_evt;
  assign evt[KG_IRQ_CORR_BASE+:KG_CORR_EVT_W] = corr_evt;
  assign evt[KG_IRQ_TRK_BASE+:KG_TRK_EVT_W]   = trk_evt;
  assign evt[KG_IRQ_MEAS_BASE+:KG_MEAS_EVT_W] = meas_evt;

endmodule
