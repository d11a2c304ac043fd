module kg_trk_top (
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
    dump_valid,
    dump_ready,
    dump_rec,
    start_valid,
    start_chan,
    start_gen,
    start_cfg,
    chan_stop_valid,
    chan_stop_chan,
    upd_valid,
    upd_chan,
    upd_gen,
    upd_tag,
    upd_code_rate,
    upd_carr_rate,
    upd_stop,
    reacq_valid,
    reacq_ready,
    reacq_job,
    stat_rd_chan,
    stat_cn0,
    stat_lock,
    recfg_valid,
    recfg_chan,
    recfg_spacing,
    stat_mon,
    mon_irq,
    evt
);

  `include "kg_defs.vh"
  `include "kg_build.vh"
  `include "kg_trk_defs.vh"

  parameter integer NCH = 64;
  parameter integer NB = KG_NB;

  localparam integer DW = TRK_CORDIC_DW;
  localparam integer CW = (NCH > 1) ? $clog2(NCH) : 1;
  localparam [DW-1:0] PLI_UNIT = 24'd636750;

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
  input wire dump_valid;
  output wire dump_ready;
  input wire [KG_REC_W-1:0] dump_rec;
  input wire start_valid;
  input wire [KG_CH_W-1:0] start_chan;
  input wire [KG_CHGEN_W-1:0] start_gen;
  input wire [KG_CFG_W-1:0] start_cfg;
  input wire chan_stop_valid;
  input wire [KG_CH_W-1:0] chan_stop_chan;
  output reg upd_valid;
  output reg [KG_CH_W-1:0] upd_chan;
  output reg [KG_CHGEN_W-1:0] upd_gen;
  output reg [KG_EPOCH_TAG_W-1:0] upd_tag;
  output reg [KG_NCO_W-1:0] upd_code_rate;
  output reg [KG_NCO_W-1:0] upd_carr_rate;
  output reg upd_stop;
  output wire reacq_valid;
  input wire reacq_ready;
  output wire [KG_JOB_W-1:0] reacq_job;
  input wire [KG_CH_W-1:0] stat_rd_chan;
  output wire [KG_CN0_W-1:0] stat_cn0;
  output wire [KG_LOCK_W-1:0] stat_lock;
  input wire recfg_valid;
  input wire [KG_CH_W-1:0] recfg_chan;
  input wire [KG_SPACING_W-1:0] recfg_spacing;
  output wire [KG_MON_STAT_W-1:0] stat_mon;
  output wire mon_irq;
  output reg [KG_TRK_EVT_W-1:0] evt;

  // frame counter
  reg [3:0] ph;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph <= 4'd0;
    end else begin
      ph <= ph + 4'd1;
    end
  end

  // registers
  wire [4:0] ctrl;
  wire [15:0] fll_dumps;
  wire [15:0] pullin_dumps;
  wire [3:0] pli_shift;
  wire [3:0] pli_shift_high;
  wire [23:0] pli_on;
  wire [23:0] pli_off;
  wire [3:0] cn0_log2;
  wire [7:0] loss_windows;
  wire [15:0] cn0_offset;
  wire [15:0] cn0_lock;
  wire [15:0] cn0_loss;
  wire [5:0] bitsync_high;
  wire [5:0] bitsync_low;
  wire [31:0] reacq_word0;
  wire [31:0] reacq_word1;
  wire [15:0] reacq_spacing;
  wire [TRK_COEF_W-1:0] coef_k1;
  wire [TRK_COEF_W-1:0] coef_k2;
  wire [TRK_COEF_W-1:0] coef_k3;
  wire [TRK_COEF_W-1:0] coef_kf1;
  wire [TRK_COEF_W-1:0] coef_kf2;
  wire [TRK_COEF_W-1:0] coef_kd1;
  wire [TRK_COEF_W-1:0] coef_kd2;
  wire [5:0] chan_sel;
  wire slip_clear;
  wire [5:0] slip_clear_chan;
  wire [15:0] status_cn0;
  wire [7:0] status_lock;
  wire stale_event;
  wire mon_en;
  wire [3:0] mon_w;
  wire [3:0] mon_b;
  wire [3:0] mon_smooth;
  wire [7:0] mon_n;
  wire [4:0] mon_shift0;
  wire [4:0] mon_shift1;
  wire [31:0] mon_noise0;
  wire [31:0] mon_noise1;
  wire [63:0] mon_tol;
  wire [63:0] mon_lim0;
  wire [63:0] mon_lim1;
  wire [5:0] mon_sel;
  wire [63:0] mon_distort_en;
  wire [63:0] mon_distort_clear;
  wire [31:0] mon_view_metric0;
  wire [31:0] mon_view_metric1;
  wire [31:0] mon_view_base0;
  wire [31:0] mon_view_base1;
  wire [31:0] mon_view_state;
  wire [63:0] mon_view_distort;
  wire mon_stale_event;
  wire mon_overrun_event;
  wire mon_windows_event;
  wire mon_learning;

  kg_trk_regs #(
      .NB (NB),
      .NCH(NCH)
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
      .status_cn0(status_cn0),
      .status_lock(status_lock),
      .stale_event(stale_event),
      .loss_event(evt[0]),
      .ctrl(ctrl),
      .fll_dumps(fll_dumps),
      .pullin_dumps(pullin_dumps),
      .pli_shift(pli_shift),
      .pli_shift_high(pli_shift_high),
      .pli_on(pli_on),
      .pli_off(pli_off),
      .cn0_log2(cn0_log2),
      .loss_windows(loss_windows),
      .cn0_offset(cn0_offset),
      .cn0_lock(cn0_lock),
      .cn0_loss(cn0_loss),
      .bitsync_high(bitsync_high),
      .bitsync_low(bitsync_low),
      .reacq_word0(reacq_word0),
      .reacq_word1(reacq_word1),
      .reacq_spacing(reacq_spacing),
      .coef_k1(coef_k1),
      .coef_k2(coef_k2),
      .coef_k3(coef_k3),
      .coef_kf1(coef_kf1),
      .coef_kf2(coef_kf2),
      .coef_kd1(coef_kd1),
      .coef_kd2(coef_kd2),
      .chan_sel(chan_sel),
      .slip_clear(slip_clear),
      .slip_clear_chan(slip_clear_chan),
      .mon_view_metric0(mon_view_metric0),
      .mon_view_metric1(mon_view_metric1),
      .mon_view_base0(mon_view_base0),
      .mon_view_base1(mon_view_base1),
      .mon_view_state(mon_view_state),
      .mon_view_distort(mon_view_distort),
      .mon_stale_event(mon_stale_event),
      .mon_overrun_event(mon_overrun_event),
      .mon_windows_event(mon_windows_event),
      .mon_learning(mon_learning),
      .mon_en(mon_en),
      .mon_w(mon_w),
      .mon_b(mon_b),
      .mon_smooth(mon_smooth),
      .mon_n(mon_n),
      .mon_shift0(mon_shift0),
      .mon_shift1(mon_shift1),
      .mon_noise0(mon_noise0),
      .mon_noise1(mon_noise1),
      .mon_tol(mon_tol),
      .mon_lim0(mon_lim0),
      .mon_lim1(mon_lim1),
      .mon_sel(mon_sel),
      .mon_distort_en(mon_distort_en),
      .mon_distort_clear(mon_distort_clear)
  );

  // channel flags and status
  wire [NCH*KG_CHGEN_W-1:0] chan_gen;
  wire [NCH-1:0] tracking;
  wire [NCH-1:0] fresh;
  wire [NCH-1:0] fll_mode;
  wire [NCH-1:0] phase_lock;
  wire [NCH-1:0] code_lock;
  wire [NCH-1:0] bit_sync;
  wire [NCH-1:0] cn0_valid;
  wire [NCH-1:0] pending;

  // channel of each pipeline stage
  wire valid_b;
  wire [KG_CH_W-1:0] chan_b;
  wire valid_c;
  wire [KG_CH_W-1:0] chan_c;
  wire valid_d;
  wire [KG_CH_W-1:0] chan_d;
  wire valid_e;
  wire [KG_CH_W-1:0] chan_e;
  wire valid_f;
  wire [KG_CH_W-1:0] chan_f;

  // stage a: take the dump, read the channel state, normalize
  wire valid_a;
  wire [KG_CH_W-1:0] chan_a;
  wire [KG_CHGEN_W-1:0] gen_a;
  wire [31:0] count_a;
  wire [1:0] band_a;
  wire [TRK_ST_W-1:0] state_a;
  wire [TRK_CFG_W-1:0] cfg_a;
  wire [4:0] lock_a;
  wire [TRK_SHIFT_W-1:0] shift_a;
  wire [TRK_SREF_W-1:0] scale_a;
  wire [4:0] bin_a;
  wire vec_issue;
  wire [1:0] vec_op;
  wire [31:0] vec_x;
  wire [31:0] vec_y;

  // state and configuration RAMs
  wire reacq_rd_en;
  wire [KG_CH_W-1:0] reacq_rd_chan;
  wire state_rd_en = ((ph == 4'd0) && valid_a) || reacq_rd_en;
  wire [KG_CH_W-1:0] state_rd_chan = (ph == 4'd0) ? chan_a : reacq_rd_chan;
  wire [TRK_ST_W-1:0] state_rd_data;
  wire [TRK_CFG_W-1:0] cfg_rd_data;
  wire [TRK_ST_W-1:0] state_f;
  wire [4:0] lock_f;
  wire slip_f;
  wire loss_f;
  wire [KG_CHGEN_W-1:0] gen_f;
  wire [KG_EPOCH_TAG_W-1:0] tag_f;
  wire [31:0] carr_rate_f;
  wire [31:0] code_rate_f;

  wire [CW-1:0] f_index = chan_f[CW-1:0];
  // The write-back check of the last cycle is formed a cycle ahead from the channel's state
  // and the notices of that cycle, which a start or stop changes in the last cycle exactly
  // as this does; the notices of the last cycle itself are checked directly.
  wire start_f = start_valid && (start_chan == chan_f);
  wire stop_f = chan_stop_valid && (chan_stop_chan == chan_f);
  reg wb_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_match <= 1'b0;
    end else begin
      wb_match <= start_f ? (start_gen == gen_f) : (tracking[f_index] && !stop_f &&
          (chan_gen[f_index*KG_CHGEN_W+:KG_CHGEN_W] == gen_f));
    end
  end

  wire wb_fire = valid_f && (ph == TRK_PH_LAST);
  wire wb_ok = wb_fire && wb_match && !start_f && !stop_f;

  kg_lib_ram_1r1w #(
      .WIDTH(TRK_ST_W),
      .DEPTH(NCH),
      .AW(CW)
  ) u_state_ram (
      .clk(clk),
      .wr_en(wb_ok),
      .wr_addr(f_index),
      .wr_data(state_f),
      .rd_en(state_rd_en),
      .rd_addr(state_rd_chan[CW-1:0]),
      .rd_data(state_rd_data)
  );

  kg_lib_ram_1r1w #(
      .WIDTH(TRK_CFG_W),
      .DEPTH(NCH),
      .AW(CW)
  ) u_cfg_ram (
      .clk(clk),
      .wr_en(start_valid),
      .wr_addr(start_chan[CW-1:0]),
      .wr_data(start_cfg[TRK_CFG_W-1:0]),
      .rd_en(state_rd_en),
      .rd_addr(state_rd_chan[CW-1:0]),
      .rd_data(cfg_rd_data)
  );

  kg_trk_intake #(
      .NCH(NCH)
  ) u_intake (
      .clk(clk),
      .rst_n(rst_n),
      .ph(ph),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .dump_rec(dump_rec),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .chan_gen(chan_gen),
      .tracking(tracking),
      .fresh(fresh),
      .fll_mode(fll_mode),
      .phase_lock(phase_lock),
      .code_lock(code_lock),
      .bit_sync(bit_sync),
      .cn0_valid(cn0_valid),
      .valid_b(valid_b),
      .chan_b(chan_b),
      .valid_c(valid_c),
      .chan_c(chan_c),
      .valid_d(valid_d),
      .chan_d(chan_d),
      .valid_e(valid_e),
      .chan_e(chan_e),
      .valid_f(valid_f),
      .chan_f(chan_f),
      .state_rd_data(state_rd_data),
      .cfg_rd_data(cfg_rd_data),
      .stale_event(stale_event),
      .valid_a(valid_a),
      .chan_a(chan_a),
      .gen_a(gen_a),
      .count_a(count_a),
      .band_a(band_a),
      .state_a(state_a),
      .cfg_a(cfg_a),
      .lock_a(lock_a),
      .shift_a(shift_a),
      .scale_a(scale_a),
      .bin_a(bin_a),
      .vec_issue(vec_issue),
      .vec_op(vec_op),
      .vec_x(vec_x),
      .vec_y(vec_y)
  );

  // shared cordic: three vectorings in stage a, one rotation in stage b
  wire rot_valid;
  wire [31:0] rot_angle;
  wire [TRK_CORDIC_DW-1:0] cordic_x;
  wire [TRK_CORDIC_DW-1:0] cordic_y;
  wire [31:0] cordic_angle;
  wire cordic_out_valid;
  wire [1:0] cordic_out_tag;

  kg_lib_cordic #(
      .DW  (TRK_CORDIC_DW),
      .ITER(20),
      .TW  (2)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(vec_issue || rot_valid),
      .in_rotate(rot_valid),
      .in_x(rot_valid ? PLI_UNIT : vec_x[DW-1:0]),
      .in_y(rot_valid ? {DW{1'b0}} : vec_y[DW-1:0]),
      .in_angle(rot_valid ? rot_angle : 32'd0),
      .in_tag(rot_valid ? TRK_OP_ROT : vec_op),
      .out_valid(cordic_out_valid),
      .out_x(cordic_x),
      .out_y(cordic_y),
      .out_angle(cordic_angle),
      .out_tag(cordic_out_tag)
  );

  // stages b to f
  wire [KG_CHGEN_W-1:0] gen_c;
  wire [KG_EPOCH_TAG_W-1:0] tag_c;
  wire [TRK_ST_W-1:0] state_c;
  wire [TRK_CFG_W-1:0] cfg_c;
  wire [4:0] lock_c;
  wire [4:0] bin_c;
  wire trans_c;
  wire [63:0] term_k1_c;
  wire [63:0] term_k2_c;
  wire [63:0] term_k3_c;
  wire [63:0] term_kf1_c;
  wire [63:0] term_kf2_c;
  wire [63:0] term_kd1_c;
  wire [63:0] term_kd2_c;
  wire [31:0] power_c;
  wire [31:0] power_sq_c;

  kg_trk_disc u_disc (
      .clk(clk),
      .rst_n(rst_n),
      .ph(ph),
      .pll_4q(ctrl[1:0]),
      .fll_4q(ctrl[2]),
      .fll_assist(ctrl[3]),
      .pli_shift(pli_shift),
      .pli_shift_high(pli_shift_high),
      .coef_k1(coef_k1),
      .coef_k2(coef_k2),
      .coef_k3(coef_k3),
      .coef_kf1(coef_kf1),
      .coef_kf2(coef_kf2),
      .coef_kd1(coef_kd1),
      .coef_kd2(coef_kd2),
      .valid_a(valid_a),
      .chan_a(chan_a),
      .gen_a(gen_a),
      .count_a(count_a),
      .band_a(band_a),
      .state_a(state_a),
      .cfg_a(cfg_a),
      .lock_a(lock_a),
      .shift_a(shift_a),
      .scale_a(scale_a),
      .bin_a(bin_a),
      .cordic_x(cordic_x),
      .cordic_angle(cordic_angle),
      .rot_valid(rot_valid),
      .rot_angle(rot_angle),
      .valid_b(valid_b),
      .chan_b(chan_b),
      .valid_c(valid_c),
      .chan_c(chan_c),
      .gen_c(gen_c),
      .tag_c(tag_c),
      .state_c(state_c),
      .cfg_c(cfg_c),
      .lock_c(lock_c),
      .bin_c(bin_c),
      .trans_c(trans_c),
      .term_k1_c(term_k1_c),
      .term_k2_c(term_k2_c),
      .term_k3_c(term_k3_c),
      .term_kf1_c(term_kf1_c),
      .term_kf2_c(term_kf2_c),
      .term_kd1_c(term_kd1_c),
      .term_kd2_c(term_kd2_c),
      .power_c(power_c),
      .power_sq_c(power_sq_c)
  );

  wire [KG_CHGEN_W-1:0] gen_e;
  wire [KG_EPOCH_TAG_W-1:0] tag_e;
  wire [TRK_ST_W-1:0] state_e;
  wire [4:0] lock_e;
  wire [4:0] bin_e;
  wire trans_e;
  wire win_end_e;
  wire [31:0] carr_rate_e;
  wire [31:0] code_rate_e;
  wire [15:0] mean_power_e;
  wire [15:0] carrier_power_next;

  kg_trk_loop u_loop (
      .clk(clk),
      .rst_n(rst_n),
      .ph(ph),
      .cn0_log2(cn0_log2),
      .valid_c(valid_c),
      .chan_c(chan_c),
      .gen_c(gen_c),
      .tag_c(tag_c),
      .state_c(state_c),
      .cfg_c(cfg_c),
      .lock_c(lock_c),
      .bin_c(bin_c),
      .trans_c(trans_c),
      .term_k1_c(term_k1_c),
      .term_k2_c(term_k2_c),
      .term_k3_c(term_k3_c),
      .term_kf1_c(term_kf1_c),
      .term_kf2_c(term_kf2_c),
      .term_kd1_c(term_kd1_c),
      .term_kd2_c(term_kd2_c),
      .power_c(power_c),
      .power_sq_c(power_sq_c),
      .valid_d(valid_d),
      .chan_d(chan_d),
      .valid_e(valid_e),
      .chan_e(chan_e),
      .gen_e(gen_e),
      .tag_e(tag_e),
      .state_e(state_e),
      .lock_e(lock_e),
      .bin_e(bin_e),
      .trans_e(trans_e),
      .win_end_e(win_end_e),
      .carr_rate_e(carr_rate_e),
      .code_rate_e(code_rate_e),
      .mean_power_e(mean_power_e),
      .carrier_power_next(carrier_power_next)
  );

  kg_trk_lock u_lock (
      .clk(clk),
      .rst_n(rst_n),
      .ph(ph),
      .fll_dumps(fll_dumps),
      .pullin_dumps(pullin_dumps),
      .pli_on(pli_on),
      .pli_off(pli_off),
      .loss_windows(loss_windows),
      .cn0_offset(cn0_offset),
      .cn0_lock(cn0_lock),
      .cn0_loss(cn0_loss),
      .bitsync_high(bitsync_high),
      .bitsync_low(bitsync_low),
      .valid_e(valid_e),
      .chan_e(chan_e),
      .gen_e(gen_e),
      .tag_e(tag_e),
      .state_e(state_e),
      .lock_e(lock_e),
      .bin_e(bin_e),
      .trans_e(trans_e),
      .win_end_e(win_end_e),
      .carr_rate_e(carr_rate_e),
      .code_rate_e(code_rate_e),
      .mean_power_e(mean_power_e),
      .carrier_power_next(carrier_power_next),
      .valid_f(valid_f),
      .chan_f(chan_f),
      .gen_f(gen_f),
      .tag_f(tag_f),
      .state_f(state_f),
      .lock_f(lock_f),
      .slip_f(slip_f),
      .loss_f(loss_f),
      .carr_rate_f(carr_rate_f),
      .code_rate_f(code_rate_f)
  );

  // reacquisition jobs
  wire reacq_take;
  wire [KG_CH_W-1:0] reacq_take_chan;
  wire reacq_taken;

  kg_trk_reacq #(
      .NCH(NCH)
  ) u_reacq (
      .clk(clk),
      .rst_n(rst_n),
      .ph(ph),
      .pending(pending),
      .take(reacq_take),
      .take_chan(reacq_take_chan),
      .rd_en(reacq_rd_en),
      .rd_chan(reacq_rd_chan),
      .cfg_data(cfg_rd_data),
      .carr_accum(state_rd_data[TRK_ST_C1+32+:32]),
      .chan_gen(chan_gen),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .job_word0(reacq_word0),
      .job_word1(reacq_word1),
      .job_spacing(reacq_spacing),
      .reacq_valid(reacq_valid),
      .reacq_ready(reacq_ready),
      .reacq_job(reacq_job),
      .taken(reacq_taken)
  );

  kg_trk_chan #(
      .NCH(NCH)
  ) u_chan (
      .clk(clk),
      .rst_n(rst_n),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_gen(start_gen),
      .chan_stop_valid(chan_stop_valid),
      .chan_stop_chan(chan_stop_chan),
      .slip_clear(slip_clear),
      .slip_clear_chan(slip_clear_chan),
      .reacq_en(ctrl[4]),
      .wb_ok(wb_ok),
      .chan_f(chan_f),
      .lock_f(lock_f),
      .slip_f(slip_f),
      .loss_f(loss_f),
      .cn0_f(state_f[TRK_ST_CN0+:16]),
      .reacq_take(reacq_take),
      .reacq_take_chan(reacq_take_chan),
      .stat_rd_chan(stat_rd_chan),
      .chan_sel(chan_sel),
      .chan_gen(chan_gen),
      .tracking(tracking),
      .fresh(fresh),
      .fll_mode(fll_mode),
      .phase_lock(phase_lock),
      .code_lock(code_lock),
      .bit_sync(bit_sync),
      .cn0_valid(cn0_valid),
      .pending(pending),
      .stat_cn0(stat_cn0),
      .stat_lock(stat_lock),
      .status_cn0(status_cn0),
      .status_lock(status_lock)
  );

  // shape monitor: window sums at the write-back, queue, metrics and flags
  wire [NCH-1:0] mon_queued;
  wire [NCH*TRK_MON_CFGCNT_W-1:0] mon_cfg_count;
  wire mon_recfg_change;
  wire mon_win_wr;
  wire [KG_CH_W-1:0] mon_win_wr_chan;
  wire mon_window_end;
  wire mon_skip_used;
  wire mon_entry_valid;
  wire [TRK_MON_ENTRY_W-1:0] mon_entry;
  wire mon_take;
  wire [TRK_MON_ENTRY_W-1:0] mon_head;
  wire mon_outcome;
  wire mon_outcome_ok;
  wire mon_weak;
  wire mon_base_set;
  wire mon_distort_set;

  kg_trk_mon #(
      .NCH(NCH),
      .NB (NB)
  ) u_mon (
      .clk(clk),
      .rst_n(rst_n),
      .ph(ph),
      .dump_take(dump_valid && dump_ready),
      .dump_rec(dump_rec),
      .wb_ok(wb_ok),
      .chan_f(chan_f),
      .gen_f(gen_f),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_cfg(start_cfg),
      .chan_stop_valid(chan_stop_valid),
      .chan_stop_chan(chan_stop_chan),
      .recfg_valid(recfg_valid),
      .recfg_chan(recfg_chan),
      .recfg_spacing(recfg_spacing),
      .mon_en(mon_en),
      .mon_w(mon_w),
      .mon_shift0(mon_shift0),
      .mon_shift1(mon_shift1),
      .mon_noise0(mon_noise0),
      .mon_noise1(mon_noise1),
      .queued(mon_queued),
      .cfg_count(mon_cfg_count),
      .recfg_change(mon_recfg_change),
      .win_wr(mon_win_wr),
      .win_wr_chan(mon_win_wr_chan),
      .window_end(mon_window_end),
      .skip_used(mon_skip_used),
      .entry_valid(mon_entry_valid),
      .entry_data(mon_entry),
      .overrun_event(mon_overrun_event)
  );

  kg_trk_mon_queue #(
      .NCH(NCH)
  ) u_mon_queue (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(mon_entry_valid),
      .wr_entry(mon_entry),
      .take(mon_take),
      .head(mon_head),
      .queued(mon_queued)
  );

  kg_trk_mon_base #(
      .NCH(NCH)
  ) u_mon_base (
      .clk(clk),
      .rst_n(rst_n),
      .take(mon_take),
      .entry(mon_head),
      .tracking(tracking),
      .upd_valid(upd_valid),
      .upd_stop(upd_stop),
      .upd_chan(upd_chan),
      .chan_gen(chan_gen),
      .cfg_count(mon_cfg_count),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .chan_stop_valid(chan_stop_valid),
      .chan_stop_chan(chan_stop_chan),
      .recfg_valid(recfg_valid),
      .recfg_chan(recfg_chan),
      .recfg_change(mon_recfg_change),
      .mon_b(mon_b),
      .mon_smooth(mon_smooth),
      .mon_n(mon_n),
      .mon_tol(mon_tol),
      .mon_lim0(mon_lim0),
      .mon_lim1(mon_lim1),
      .mon_sel(mon_sel),
      .distort_en(mon_distort_en),
      .distort_clear(mon_distort_clear),
      .stat_rd_chan(stat_rd_chan),
      .stat_mon(stat_mon),
      .mon_irq(mon_irq),
      .view_metric0(mon_view_metric0),
      .view_metric1(mon_view_metric1),
      .view_base0(mon_view_base0),
      .view_base1(mon_view_base1),
      .view_state(mon_view_state),
      .view_distort(mon_view_distort),
      .outcome(mon_outcome),
      .outcome_ok(mon_outcome_ok),
      .weak_window(mon_weak),
      .base_set(mon_base_set),
      .distort_set(mon_distort_set),
      .stale_event(mon_stale_event),
      .windows_event(mon_windows_event),
      .learning(mon_learning)
  );

  // nco update and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid     <= 1'b0;
      upd_chan      <= {KG_CH_W{1'b0}};
      upd_gen       <= {KG_CHGEN_W{1'b0}};
      upd_tag       <= {KG_EPOCH_TAG_W{1'b0}};
      upd_code_rate <= {KG_NCO_W{1'b0}};
      upd_carr_rate <= {KG_NCO_W{1'b0}};
      upd_stop      <= 1'b0;
      evt           <= {KG_TRK_EVT_W{1'b0}};
    end else begin
      upd_valid <= wb_ok;
      evt       <= {reacq_taken, wb_ok && loss_f};
      if (wb_ok) begin
        upd_chan      <= chan_f;
        upd_gen       <= gen_f;
        upd_tag       <= tag_f;
        upd_code_rate <= code_rate_f;
        upd_carr_rate <= carr_rate_f;
        upd_stop      <= loss_f;
      end
    end
  end

  wire unused_inputs = ^{chan_f, state_rd_chan, start_cfg[KG_CFG_W-1:TRK_CFG_W]};
  wire unused_cordic = ^{cordic_y, cordic_out_valid, cordic_out_tag};

  // monitor events, read by the bound checker and cover points
  wire unused_monitor = ^{
    mon_win_wr,
    mon_win_wr_chan,
    mon_window_end,
    mon_skip_used,
    mon_outcome,
    mon_outcome_ok,
    mon_weak,
    mon_base_set,
    mon_distort_set
  };

endmodule
