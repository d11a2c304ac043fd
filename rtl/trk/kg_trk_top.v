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
    evt
);

  `include "kg_defs.vh"
  `include "kg_trk_defs.vh"

  parameter integer NCH = 64;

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
  output reg [KG_LOCK_W-1:0] stat_lock;
  output reg [KG_TRK_EVT_W-1:0] evt;

  // k mod 20 from the residues mod 4 and mod 5, as 16 is 1 mod 5
  function [4:0] bin_of_count;
    input [31:0] count;
    reg [6:0] nibble_sum;
    reg [4:0] folded;
    reg [4:0] mod5;
    reg [6:0] combined;
    integer n;
    begin
      nibble_sum = 7'd0;
      for (n = 0; n < 8; n = n + 1) begin
        nibble_sum = nibble_sum + {3'd0, count[4*n+:4]};
      end
      folded = {2'd0, nibble_sum[6:4]} + {1'b0, nibble_sum[3:0]};
      if (folded >= 5'd20) begin
        mod5 = folded - 5'd20;
      end else if (folded >= 5'd15) begin
        mod5 = folded - 5'd15;
      end else if (folded >= 5'd10) begin
        mod5 = folded - 5'd10;
      end else if (folded >= 5'd5) begin
        mod5 = folded - 5'd5;
      end else begin
        mod5 = folded;
      end
      combined = {3'd0, count[1:0], 2'd0} + {5'd0, count[1:0]} + {mod5[2:0], 4'd0};
      if (combined >= 7'd60) begin
        combined = combined - 7'd60;
      end else if (combined >= 7'd40) begin
        combined = combined - 7'd40;
      end else if (combined >= 7'd20) begin
        combined = combined - 7'd20;
      end
      bin_of_count = combined[4:0];
    end
  endfunction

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
  reg [7:0] status_lock;
  reg stale_event;

  kg_trk_regs u_regs (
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
      .slip_clear_chan(slip_clear_chan)
  );

  // per-channel flags
  reg [NCH*KG_CHGEN_W-1:0] chan_gen;
  reg [NCH-1:0] tracking;
  reg [NCH-1:0] fresh;
  reg [NCH-1:0] fll_mode;
  reg [NCH-1:0] phase_lock;
  reg [NCH-1:0] code_lock;
  reg [NCH-1:0] bit_sync;
  reg [NCH-1:0] lost;
  reg [NCH-1:0] cn0_valid;
  reg [NCH-1:0] slip;
  reg [NCH-1:0] pending;

  function [7:0] lock_byte;
    input [CW-1:0] c;
    begin
      lock_byte = {
        cn0_valid[c],
        lost[c],
        tracking[c],
        bit_sync[c],
        slip[c],
        fll_mode[c],
        phase_lock[c],
        code_lock[c]
      };
    end
  endfunction

  // stage a: take the dump, read the channel state, normalize
  wire [31:0] dump_word0 = dump_rec[31:0];
  wire [KG_CH_W-1:0] dump_chan = dump_word0[13:8];
  wire [KG_CHGEN_W-1:0] dump_gen = dump_word0[23:16];
  wire [CW-1:0] dump_index = dump_chan[CW-1:0];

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

  reg valid_a;
  reg [KG_CH_W-1:0] chan_a;
  reg [KG_CHGEN_W-1:0] gen_a;
  reg [31:0] count_a;
  reg [1:0] band_a;
  reg [TRK_ST_W-1:0] state_a;
  reg [TRK_CFG_W-1:0] cfg_a;
  reg [4:0] lock_a;
  reg [TRK_SHIFT_W-1:0] shift_a;
  reg [4:0] bin_a;
  reg [31:0] tap_a[0:5];

  wire in_flight = (valid_a && (chan_a == dump_chan)) || (valid_b && (chan_b == dump_chan)) ||
      (valid_c && (chan_c == dump_chan)) || (valid_d && (chan_d == dump_chan)) ||
      (valid_e && (chan_e == dump_chan)) || (valid_f && (chan_f == dump_chan));

  assign dump_ready = (ph == TRK_PH_LAST) && !in_flight;
  wire dump_take = dump_valid && dump_ready;
  wire dump_stale = (dump_gen != chan_gen[dump_index*KG_CHGEN_W+:KG_CHGEN_W]) ||
      !tracking[dump_index] || (start_valid && (start_chan == dump_chan));

  // block shift from the largest early, prompt or late word
  reg [31:0] magnitude_or;
  reg [4:0] magnitude_msb;
  integer t;
  always @(*) begin
    magnitude_or = 32'd0;
    for (t = 0; t < 6; t = t + 1) begin
      magnitude_or = magnitude_or | (tap_a[t] ^ {32{tap_a[t][31]}});
    end
    magnitude_msb = 5'd0;
    for (t = 0; t < 32; t = t + 1) begin
      if (magnitude_or[t]) begin
        magnitude_msb = t[4:0];
      end
    end
  end
  wire [4:0] block_shift = (magnitude_msb > 5'd20) ? magnitude_msb - 5'd20 : 5'd0;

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
  wire [CW-1:0] a_index = chan_a[CW-1:0];
  wire [CW-1:0] stat_index = stat_rd_chan[CW-1:0];
  wire [CW-1:0] sel_index = chan_sel[CW-1:0];
  wire wb_fire = valid_f && (ph == TRK_PH_LAST);
  wire wb_ok = wb_fire && tracking[f_index] &&
      (chan_gen[f_index*KG_CHGEN_W+:KG_CHGEN_W] == gen_f) &&
      !(start_valid && (start_chan == chan_f)) &&
      !(chan_stop_valid && (chan_stop_chan == chan_f));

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

  // start state: carrier accumulator at the starting rate, all else zero
  wire [TRK_ST_W-1:0] start_state = {
    {(TRK_ST_W - 64) {1'b0}}, cfg_rd_data[TRK_CFG_CARR_RATE+:32], 32'd0
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a     <= 1'b0;
      chan_a      <= {KG_CH_W{1'b0}};
      stale_event <= 1'b0;
    end else begin
      stale_event <= dump_take && dump_stale;
      if (ph == TRK_PH_LAST) begin
        valid_a <= dump_take && !dump_stale;
        chan_a  <= dump_chan;
      end
    end
  end

  always @(posedge clk) begin
    if (dump_take) begin
      gen_a    <= dump_gen;
      count_a  <= dump_rec[63:32];
      tap_a[0] <= dump_rec[KG_TAP_E*64+128+:32];
      tap_a[1] <= dump_rec[KG_TAP_E*64+160+:32];
      tap_a[2] <= dump_rec[KG_TAP_P*64+128+:32];
      tap_a[3] <= dump_rec[KG_TAP_P*64+160+:32];
      tap_a[4] <= dump_rec[KG_TAP_L*64+128+:32];
      tap_a[5] <= dump_rec[KG_TAP_L*64+160+:32];
    end
    if (ph == 4'd0) begin
      shift_a <= block_shift[TRK_SHIFT_W-1:0];
      bin_a   <= bin_of_count(count_a);
    end
    if (ph == 4'd1) begin
      state_a <= fresh[a_index] ? start_state : state_rd_data;
      cfg_a <= cfg_rd_data;
      band_a <= cfg_rd_data[TRK_CFG_BAND+:2];
      lock_a <= {
        cn0_valid[a_index],
        bit_sync[a_index],
        fll_mode[a_index],
        phase_lock[a_index],
        code_lock[a_index]
      };
    end
  end

  // shared cordic: three vectorings in stage a, one rotation in stage b
  wire rot_valid;
  wire [31:0] rot_angle;
  wire [TRK_CORDIC_DW-1:0] cordic_x;
  wire [TRK_CORDIC_DW-1:0] cordic_y;
  wire [31:0] cordic_angle;
  wire cordic_out_valid;
  wire [1:0] cordic_out_tag;

  // operands normalized a cycle ahead of their vectoring, so that the shift and the negation
  // at the cordic input fall in different cycles
  reg vec_issue;
  reg [1:0] vec_op;
  reg signed [31:0] vec_x;
  reg signed [31:0] vec_y;
  reg signed [31:0] vec_x_next;
  reg signed [31:0] vec_y_next;
  always @(*) begin
    vec_x_next = $signed(tap_a[2]) >>> shift_a;
    vec_y_next = $signed(tap_a[3]) >>> shift_a;
    case (ph)
      TRK_PH_VEC_P: begin
        vec_x_next = $signed(tap_a[0]) >>> shift_a;
        vec_y_next = $signed(tap_a[1]) >>> shift_a;
      end
      TRK_PH_VEC_E: begin
        vec_x_next = $signed(tap_a[4]) >>> shift_a;
        vec_y_next = $signed(tap_a[5]) >>> shift_a;
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    vec_x <= vec_x_next;
    vec_y <= vec_y_next;
  end

  always @(*) begin
    vec_issue = valid_a;
    vec_op = TRK_OP_VEC_P;
    case (ph)
      TRK_PH_VEC_E: vec_op = TRK_OP_VEC_E;
      TRK_PH_VEC_L: vec_op = TRK_OP_VEC_L;
      TRK_PH_VEC_P: ;
      default: vec_issue = 1'b0;
    endcase
  end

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

  // channel flags: a start wins over every other change of its channel
  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_gen   <= {NCH * KG_CHGEN_W{1'b0}};
      tracking   <= {NCH{1'b0}};
      fresh      <= {NCH{1'b0}};
      fll_mode   <= {NCH{1'b0}};
      phase_lock <= {NCH{1'b0}};
      code_lock  <= {NCH{1'b0}};
      bit_sync   <= {NCH{1'b0}};
      lost       <= {NCH{1'b0}};
      cn0_valid  <= {NCH{1'b0}};
      slip       <= {NCH{1'b0}};
      pending    <= {NCH{1'b0}};
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin
        if (start_valid && (start_chan == c[KG_CH_W-1:0])) begin
          chan_gen[c*KG_CHGEN_W+:KG_CHGEN_W] <= start_gen;
          tracking[c] <= 1'b1;
          fresh[c] <= 1'b1;
          fll_mode[c] <= 1'b1;
          phase_lock[c] <= 1'b0;
          code_lock[c] <= 1'b0;
          bit_sync[c] <= 1'b0;
          lost[c] <= 1'b0;
          cn0_valid[c] <= 1'b0;
          slip[c] <= 1'b1;
          pending[c] <= 1'b0;
        end else begin
          if (slip_clear && (slip_clear_chan == c[KG_CH_W-1:0])) begin
            slip[c] <= 1'b0;
          end
          if (chan_stop_valid && (chan_stop_chan == c[KG_CH_W-1:0])) begin
            tracking[c] <= 1'b0;
            slip[c] <= 1'b1;
          end
          if (wb_ok && (chan_f == c[KG_CH_W-1:0])) begin
            fresh[c] <= 1'b0;
            code_lock[c] <= lock_f[0];
            phase_lock[c] <= lock_f[1];
            fll_mode[c] <= lock_f[2];
            bit_sync[c] <= lock_f[3];
            cn0_valid[c] <= lock_f[4];
            if (slip_f) begin
              slip[c] <= 1'b1;
            end
            if (loss_f) begin
              tracking[c] <= 1'b0;
              lost[c] <= 1'b1;
              pending[c] <= ctrl[4];
            end
          end
          if (reacq_take && (reacq_take_chan == c[KG_CH_W-1:0])) begin
            pending[c] <= 1'b0;
          end
        end
      end
    end
  end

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

  // channel status for the measurement unit and the host
  wire [15:0] stat_ram_data;
  reg stat_cn0_valid;

  kg_lib_ram_1r1w #(
      .WIDTH(KG_CN0_W),
      .DEPTH(NCH),
      .AW(CW)
  ) u_stat_ram (
      .clk(clk),
      .wr_en(wb_ok),
      .wr_addr(f_index),
      .wr_data(state_f[TRK_ST_CN0+:16]),
      .rd_en(1'b1),
      .rd_addr(stat_index),
      .rd_data(stat_ram_data)
  );

  wire [15:0] host_ram_data;
  reg host_cn0_valid;

  kg_lib_ram_1r1w #(
      .WIDTH(KG_CN0_W),
      .DEPTH(NCH),
      .AW(CW)
  ) u_host_stat_ram (
      .clk(clk),
      .wr_en(wb_ok),
      .wr_addr(f_index),
      .wr_data(state_f[TRK_ST_CN0+:16]),
      .rd_en(1'b1),
      .rd_addr(sel_index),
      .rd_data(host_ram_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_lock      <= {KG_LOCK_W{1'b0}};
      stat_cn0_valid <= 1'b0;
      status_lock    <= 8'd0;
      host_cn0_valid <= 1'b0;
    end else begin
      stat_lock      <= lock_byte(stat_index);
      stat_cn0_valid <= cn0_valid[stat_index];
      status_lock    <= lock_byte(sel_index);
      host_cn0_valid <= cn0_valid[sel_index];
    end
  end

  wire unused_inputs = ^{
    dump_chan,
    chan_f,
    chan_a,
    stat_rd_chan,
    chan_sel,
    start_chan,
    state_rd_chan,dump_rec[511:384], dump_rec[191:64], start_cfg[KG_CFG_W-1:TRK_CFG_W]};
  wire unused_cordic = ^{cordic_y, cordic_out_valid, cordic_out_tag};

  assign stat_cn0   = stat_cn0_valid ? stat_ram_data : {KG_CN0_W{1'b0}};
  assign status_cn0 = host_cn0_valid ? host_ram_data : 16'd0;

endmodule
