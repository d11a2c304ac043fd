module kg_fe_band (
    fe_clk,
    fe_rst_n,
    fe_valid,
    fe_i,
    fe_q,
    fe_gain,
    clk,
    rst_n,
    rb_req,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_ack,
    rb_err,
    rb_rdata,
    out_valid,
    out_i,
    out_q,
    out_flags,
    out_count,
    band_rst,
    timeline_gen,
    timeline_break,
    evt,
    time_mark,
    pps_out,
    pps_hand_valid,
    pps_hand_ready,
    pps_hand_index,
    pps_hand_width,
    pps_report_valid,
    pps_report_late,
    pps_mark_valid,
    pps_mark_index,
    pps_overrun
);

  `include "kg_defs.vh"

  parameter integer BAND = 0;

  localparam integer GAP_W = 12;
  localparam integer ENTRY_W = GAP_W + 1;
  localparam integer FIFO_AW = 4;
  localparam integer ACC_W = KG_GAIN_W + 8;
  localparam integer HIT_W = 22;
  localparam integer DC_W = 22;
  localparam integer BIN_W = 25;
  localparam [KG_GAIN_W-1:0] GAIN_RESET = 32;

  input wire fe_clk;
  input wire fe_rst_n;
  input wire fe_valid;
  input wire [KG_CODE_W-1:0] fe_i;
  input wire [KG_CODE_W-1:0] fe_q;
  output wire [KG_GAIN_W-1:0] fe_gain;
  input wire clk;
  input wire rst_n;
  input wire rb_req;
  input wire rb_write;
  input wire [KG_RB_AW-1:0] rb_addr;
  input wire [KG_RB_DW-1:0] rb_wdata;
  input wire [3:0] rb_wstrb;
  output wire rb_ack;
  output wire rb_err;
  output wire [KG_RB_DW-1:0] rb_rdata;
  output wire out_valid;
  output wire [KG_SMP_W-1:0] out_i;
  output wire [KG_SMP_W-1:0] out_q;
  output wire [KG_FLAG_W-1:0] out_flags;
  output wire [KG_CNT_W-1:0] out_count;
  output wire band_rst;
  output wire [KG_GEN_W-1:0] timeline_gen;
  output wire timeline_break;
  output wire [KG_FE_EVT_W-1:0] evt;
  input wire time_mark;
  output wire pps_out;
  input wire pps_hand_valid;
  output wire pps_hand_ready;
  input wire [KG_CNT_W-1:0] pps_hand_index;
  input wire [KG_PPS_WIDTH_W-1:0] pps_hand_width;
  output wire pps_report_valid;
  output wire pps_report_late;
  output wire pps_mark_valid;
  output wire [KG_CNT_W-1:0] pps_mark_index;
  output wire pps_overrun;

  // sample fifo, emptied on both sides by either reset
  wire fe_srst_n;
  wire unused_fifo_srst_n;
  wire wr_en;
  wire [ENTRY_W-1:0] wr_data;
  wire wr_full;
  wire rd_en;
  wire [ENTRY_W-1:0] rd_data;
  wire rd_empty;

  kg_lib_cdc_fifo #(
      .WIDTH(ENTRY_W),
      .AW(FIFO_AW)
  ) u_fifo (
      .wr_clk(fe_clk),
      .wr_rst_n(fe_rst_n),
      .wr_en(wr_en),
      .wr_data(wr_data),
      .wr_full(wr_full),
      .wr_srst_n(fe_srst_n),
      .rd_clk(clk),
      .rd_rst_n(rst_n),
      .rd_en(rd_en),
      .rd_data(rd_data),
      .rd_empty(rd_empty),
      .rd_srst_n(unused_fifo_srst_n)
  );

  kg_fe_port #(
      .GAP_W(GAP_W)
  ) u_port (
      .fe_clk(fe_clk),
      .fe_srst_n(fe_srst_n),
      .fe_valid(fe_valid),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .wr_full(wr_full),
      .wr_en(wr_en),
      .wr_data(wr_data)
  );

  // front-end reset level in the core domain. A reset synchronizer catches the assertion,
  // so a front-end reset shorter than a core cycle still breaks the core's timeline, and a
  // second synchronizer makes the assertion synchronous too, because other units take
  // band_rst as data. It reads asserted while the core itself is in reset.
  wire fe_rst_caught_n;
  wire fe_rst_core_n;

  kg_lib_sync_reset #(
      .STAGES(2)
  ) u_band_rst_catch (
      .clk(clk),
      .arst_n(fe_rst_n & rst_n),
      .rst_n(fe_rst_caught_n)
  );

  kg_lib_sync_bit #(
      .RESET_VALUE(1'b0)
  ) u_band_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(fe_rst_caught_n),
      .q(fe_rst_core_n)
  );

  // reader, gap insertion and band timeline
  wire smp_valid;
  wire [KG_CODE_W-1:0] smp_i;
  wire [KG_CODE_W-1:0] smp_q;
  wire smp_gap;
  wire [KG_CNT_W-1:0] smp_count;
  wire marker_taken;
  wire [GAP_W-1:0] marker_count;
  wire overlong_taken;
  wire [KG_CNT_W-1:0] count;

  kg_fe_reader #(
      .GAP_W(GAP_W)
  ) u_reader (
      .clk(clk),
      .rst_n(rst_n),
      .fe_rst_level(~fe_rst_core_n),
      .rd_data(rd_data),
      .rd_empty(rd_empty),
      .rd_en(rd_en),
      .smp_valid(smp_valid),
      .smp_i(smp_i),
      .smp_q(smp_q),
      .smp_gap(smp_gap),
      .smp_count(smp_count),
      .marker_taken(marker_taken),
      .marker_count(marker_count),
      .overlong_taken(overlong_taken),
      .count(count),
      .band_rst(band_rst),
      .timeline_gen(timeline_gen),
      .timeline_break(timeline_break)
  );

  // registers
  wire agc_en;
  wire [4:0] agc_window;
  wire [HIT_W-1:0] agc_setpoint;
  wire [7:0] agc_loop_gain;
  wire [3:0] agc_level;
  wire [KG_GAIN_W-1:0] agc_manual;
  wire [ACC_W-1:0] agc_acc;
  wire [HIT_W-1:0] agc_count;
  wire blank_en;
  wire [KG_CODE_W:0] blank_thr;
  wire [15:0] blank_holdoff;
  wire dc_en;
  wire [4:0] dc_shift;
  wire [DC_W-1:0] dc_i;
  wire [DC_W-1:0] dc_q;
  wire [4:0] hist_window;
  wire hist_start;
  wire hist_busy;
  wire hist_done;
  wire [KG_CODE_W:0] hist_index;
  wire [BIN_W-1:0] hist_bin;
  wire blank_start;

  kg_fe_regs #(
      .BAND (BAND),
      .GAP_W(GAP_W)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .rb_req(rb_req),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack),
      .rb_err(rb_err),
      .rb_rdata(rb_rdata),
      .agc_en(agc_en),
      .agc_window(agc_window),
      .agc_setpoint(agc_setpoint),
      .agc_loop_gain(agc_loop_gain),
      .agc_level(agc_level),
      .agc_manual(agc_manual),
      .agc_acc(agc_acc),
      .agc_count(agc_count),
      .blank_en(blank_en),
      .blank_thr(blank_thr),
      .blank_holdoff(blank_holdoff),
      .dc_en(dc_en),
      .dc_shift(dc_shift),
      .dc_i(dc_i),
      .dc_q(dc_q),
      .hist_window(hist_window),
      .hist_start(hist_start),
      .hist_busy(hist_busy),
      .hist_done(hist_done),
      .hist_index(hist_index),
      .hist_bin(hist_bin),
      .marker_taken(marker_taken),
      .marker_count(marker_count),
      .overlong_taken(overlong_taken),
      .smp_valid(out_valid),
      .smp_flags(out_flags),
      .timeline_gen(timeline_gen),
      .band_rst(band_rst),
      .count(count)
  );

  // raw-code statistics
  wire raw_valid = smp_valid & ~smp_gap;

  kg_fe_hist u_hist (
      .clk(clk),
      .rst_n(rst_n),
      .start(hist_start),
      .window(hist_window),
      .in_valid(raw_valid),
      .in_i(smp_i),
      .in_q(smp_q),
      .busy(hist_busy),
      .done(hist_done),
      .rd_index(hist_index),
      .rd_bin(hist_bin)
  );

  kg_fe_agc u_agc (
      .clk(clk),
      .rst_n(rst_n),
      .band_rst(band_rst),
      .enable(agc_en),
      .window(agc_window),
      .setpoint(agc_setpoint),
      .loop_gain(agc_loop_gain),
      .level(agc_level),
      .manual(agc_manual),
      .in_valid(raw_valid),
      .in_i(smp_i),
      .in_q(smp_q),
      .gain_acc(agc_acc),
      .last_count(agc_count)
  );

  // saturation, blanking, dc removal
  kg_fe_proc u_proc (
      .clk(clk),
      .rst_n(rst_n),
      .band_rst(band_rst),
      .blank_en(blank_en),
      .blank_thr(blank_thr),
      .blank_holdoff(blank_holdoff),
      .dc_en(dc_en),
      .dc_shift(dc_shift),
      .in_valid(smp_valid),
      .in_i(smp_i),
      .in_q(smp_q),
      .in_gap(smp_gap),
      .in_count(smp_count),
      .out_valid(out_valid),
      .out_i(out_i),
      .out_q(out_q),
      .out_flags(out_flags),
      .out_count(out_count),
      .blank_start(blank_start),
      .dc_i(dc_i),
      .dc_q(dc_q)
  );

  // gain word to the front end; it is reset only while both domains are in reset
  wire gain_srst_n;
  wire unused_gain_valid;
  wire unused_gain_ready;

  kg_lib_sync_reset u_gain_rst_sync (
      .clk(fe_clk),
      .arst_n(fe_rst_n | rst_n),
      .rst_n(gain_srst_n)
  );

  kg_lib_sync_handshake #(
      .WIDTH(KG_GAIN_W),
      .RESET_VALUE(GAIN_RESET)
  ) u_gain_sync (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_valid(1'b1),
      .src_data (agc_acc[ACC_W-1:ACC_W-KG_GAIN_W]),
      .src_ready(unused_gain_ready),
      .dst_clk  (fe_clk),
      .dst_rst_n(gain_srst_n),
      .dst_valid(unused_gain_valid),
      .dst_data (fe_gain)
  );

  // pulse output and time marks on band 0's timeline
  generate
    if (BAND == 0) begin : g_pps
      wire overlong_write = wr_en & wr_data[ENTRY_W-1] & ~|wr_data[GAP_W-1:0];

      kg_fe_pps u_pps (
          .fe_clk(fe_clk),
          .fe_srst_n(fe_srst_n),
          .fe_valid(fe_valid),
          .overlong_write(overlong_write),
          .time_mark(time_mark),
          .pps_out(pps_out),
          .clk(clk),
          .rst_n(rst_n),
          .fe_rst_level(~fe_rst_core_n),
          .overlong_taken(overlong_taken),
          .hand_valid(pps_hand_valid),
          .hand_ready(pps_hand_ready),
          .hand_index(pps_hand_index),
          .hand_width(pps_hand_width),
          .report_valid(pps_report_valid),
          .report_late(pps_report_late),
          .mark_valid(pps_mark_valid),
          .mark_index(pps_mark_index),
          .overrun(pps_overrun)
      );
    end else begin : g_no_pps
      wire unused_pps = ^{time_mark, pps_hand_valid, pps_hand_index, pps_hand_width};

      assign pps_out = 1'b0;
      assign pps_hand_ready = 1'b0;
      assign pps_report_valid = 1'b0;
      assign pps_report_late = 1'b0;
      assign pps_mark_valid = 1'b0;
      assign pps_mark_index = {KG_CNT_W{1'b0}};
      assign pps_overrun = 1'b0;
    end
  endgenerate

  // events
  assign evt = {blank_start, out_valid & out_flags[KG_FLAG_SAT], marker_taken, timeline_break};

endmodule
