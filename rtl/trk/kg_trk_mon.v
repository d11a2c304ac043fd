module kg_trk_mon (
    clk,
    rst_n,
    ph,
    dump_take,
    dump_rec,
    wb_ok,
    chan_f,
    gen_f,
    start_valid,
    start_chan,
    start_cfg,
    chan_stop_valid,
    chan_stop_chan,
    recfg_valid,
    recfg_chan,
    recfg_spacing,
    mon_en,
    mon_w,
    mon_shift0,
    mon_shift1,
    mon_noise0,
    mon_noise1,
    queued,
    cfg_count,
    recfg_change,
    win_wr,
    win_wr_chan,
    window_end,
    skip_used,
    entry_valid,
    entry_data,
    overrun_event
);

  `include "kg_defs.vh"
  `include "kg_trk_defs.vh"

  parameter integer NCH = 64;
  parameter integer NB = 2;

  localparam integer CW = (NCH > 1) ? $clog2(NCH) : 1;
  localparam integer TAP_WORDS = 2 * KG_TAPS;
  localparam integer POW_ALL_W = KG_TAPS * TRK_MON_POW_W;
  localparam integer SUM_ALL_W = KG_TAPS * TRK_MON_SUM_W;
  localparam integer NOISE_SH_W = TRK_MON_NOISE_W + TRK_MON_N_W;
  localparam integer C_TOP = TRK_MON_C_W - 2;
  localparam integer MSB_W = 6;
  localparam integer SCALE_W = 5;
  localparam signed [TRK_DR_WORD_W-1:0] TAP_MAX = 32767;
  localparam signed [TRK_DR_WORD_W-1:0] TAP_MIN = -32767;
  localparam [TRK_DR_WORD_W-1:0] ONE_PERIOD = 1;

  input wire clk;
  input wire rst_n;
  input wire [TRK_PH_W-1:0] ph;
  input wire dump_take;
  input wire [KG_REC_W-1:0] dump_rec;
  input wire wb_ok;
  input wire [KG_CH_W-1:0] chan_f;
  input wire [KG_CHGEN_W-1:0] gen_f;
  input wire start_valid;
  input wire [KG_CH_W-1:0] start_chan;
  input wire [KG_CFG_W-1:0] start_cfg;
  input wire chan_stop_valid;
  input wire [KG_CH_W-1:0] chan_stop_chan;
  input wire recfg_valid;
  input wire [KG_CH_W-1:0] recfg_chan;
  input wire [KG_SPACING_W-1:0] recfg_spacing;
  input wire mon_en;
  input wire [TRK_MON_WSEL_W-1:0] mon_w;
  input wire [TRK_MON_SHIFT_W-1:0] mon_shift0;
  input wire [TRK_MON_SHIFT_W-1:0] mon_shift1;
  input wire [TRK_MON_NOISE_W-1:0] mon_noise0;
  input wire [TRK_MON_NOISE_W-1:0] mon_noise1;
  input wire [NCH-1:0] queued;
  output reg [NCH*TRK_MON_CFGCNT_W-1:0] cfg_count;
  output reg recfg_change;
  output wire win_wr;
  output wire [KG_CH_W-1:0] win_wr_chan;
  output wire window_end;
  output wire skip_used;
  output wire entry_valid;
  output wire [TRK_MON_ENTRY_W-1:0] entry_data;
  output reg overrun_event;

  // dump capture at the take
  reg [TRK_DR_WORD_W-1:0] tap_q[0:TAP_WORDS-1];
  reg count_ok_a;
  reg settle_a;
  reg deadline_a;
  reg band_a;
  reg [TRK_MON_SHIFT_W-1:0] shift_a;
  integer t;

  always @(posedge clk) begin
    if (dump_take) begin
      for (t = 0; t < TAP_WORDS; t = t + 1) begin
        tap_q[t] <= dump_rec[TRK_DR_TAPS+t*TRK_DR_WORD_W+:TRK_DR_WORD_W];
      end
      count_ok_a <= (dump_rec[TRK_DR_COUNT+:TRK_DR_WORD_W] != ONE_PERIOD);
      settle_a   <= dump_rec[TRK_DR_FLAGS+KG_FLAG_SETTLE];
      deadline_a <= dump_rec[TRK_DR_DEADLINE];
      band_a     <= (NB > 1) && dump_rec[TRK_DR_BAND];
      shift_a    <= ((NB > 1) && dump_rec[TRK_DR_BAND]) ? mon_shift1 : mon_shift0;
    end else if (ph <= TRK_PH_MON_TAP_LAST) begin
      for (t = 0; t < TAP_WORDS - 1; t = t + 1) begin
        tap_q[t] <= tap_q[t+1];
      end
    end
  end

  // tap powers in frame a: scale in cycles 0 to 9, square in 1 to 10, pair sums in 2 to 11
  wire signed [TRK_DR_WORD_W-1:0] scaled_a = $signed(tap_q[0]) >>> shift_a;
  wire [TRK_MON_MAG_W-1:0] negated_a = -scaled_a[TRK_MON_MAG_W-1:0];
  reg [TRK_MON_MAG_W-1:0] mag_a;
  reg [2*TRK_MON_MAG_W-1:0] square_a;
  reg [2*TRK_MON_MAG_W-1:0] half_a;
  reg [POW_ALL_W-1:0] power_a;

  always @(posedge clk) begin
    if (scaled_a > TAP_MAX || scaled_a < TAP_MIN) begin
      mag_a <= {TRK_MON_MAG_W{1'b1}};
    end else if (scaled_a[TRK_DR_WORD_W-1]) begin
      mag_a <= negated_a;
    end else begin
      mag_a <= scaled_a[TRK_MON_MAG_W-1:0];
    end
    square_a <= mag_a * mag_a;
    if (ph >= TRK_PH_MON_PAIR_FIRST && ph <= TRK_PH_MON_PAIR_LAST) begin
      if (!ph[0]) begin
        half_a <= square_a;
      end else begin
        power_a <= {{1'b0, half_a} + {1'b0, square_a}, power_a[POW_ALL_W-1:TRK_MON_POW_W]};
      end
    end
  end

  // powers and flags carried to the write-back, one set per frame
  localparam integer CARRY_W = POW_ALL_W + 4;
  reg [CARRY_W-1:0] carry_b;
  reg [CARRY_W-1:0] carry_c;
  reg [CARRY_W-1:0] carry_d;
  reg [CARRY_W-1:0] carry_e;
  reg [CARRY_W-1:0] carry_f;

  always @(posedge clk) begin
    if (ph == TRK_PH_LAST) begin
      carry_b <= {band_a, deadline_a, settle_a, count_ok_a, power_a};
      carry_c <= carry_b;
      carry_d <= carry_c;
      carry_e <= carry_d;
      carry_f <= carry_e;
    end
  end

  // window sums, read at the start of frame f
  wire [CW-1:0] f_index = chan_f[CW-1:0];
  wire [TRK_MON_WIN_W-1:0] win_rd_data;
  wire [TRK_MON_WIN_W-1:0] win_wr_data;
  reg [NCH-1:0] win_clear;
  reg [TRK_MON_WIN_W-1:0] win_old;
  reg [SUM_ALL_W-1:0] sums_next;
  reg [TRK_MON_N_W:0] count_next;
  integer x;

  // each sum is added in two halves in cycles 2 and 3, the carry between them registered
  localparam integer LOW_W = 21;
  localparam integer HIGH_W = TRK_MON_SUM_W - LOW_W;
  reg [KG_TAPS-1:0] sum_carry;

  always @(posedge clk) begin
    if (ph == TRK_PH_MON_WIN_OLD) begin
      win_old <= win_clear[f_index] ? {TRK_MON_WIN_W{1'b0}} : win_rd_data;
    end
    if (ph == TRK_PH_MON_SUM_LOW) begin
      for (x = 0; x < KG_TAPS; x = x + 1) begin
        {sum_carry[x], sums_next[x*TRK_MON_SUM_W+:LOW_W]} <=
            {1'b0, win_old[x*TRK_MON_SUM_W+:LOW_W]} + {1'b0, carry_f[x*TRK_MON_POW_W+:LOW_W]};
      end
      count_next <= {1'b0, win_old[SUM_ALL_W+:TRK_MON_N_W]} + {{TRK_MON_N_W{1'b0}}, 1'b1};
    end
    if (ph == TRK_PH_MON_SUM_HIGH) begin
      for (x = 0; x < KG_TAPS; x = x + 1) begin
        sums_next[x*TRK_MON_SUM_W+LOW_W+:HIGH_W] <= win_old[x*TRK_MON_SUM_W+LOW_W+:HIGH_W] +
            {{(HIGH_W - TRK_MON_POW_W + LOW_W) {1'b0}},
             carry_f[x*TRK_MON_POW_W+LOW_W+:TRK_MON_POW_W-LOW_W]} +
            {{(HIGH_W - 1) {1'b0}}, sum_carry[x]};
      end
    end
  end

  // write-back slot, the cycle after the tracking write-back
  reg upd_slot;
  reg [KG_CH_W-1:0] upd_chan;
  reg [KG_CHGEN_W-1:0] upd_gen;
  reg upd_count_ok;
  reg upd_settle;
  reg upd_deadline;
  reg upd_band;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_slot <= 1'b0;
      upd_chan <= {KG_CH_W{1'b0}};
    end else begin
      upd_slot <= (ph == TRK_PH_LAST) && wb_ok;
      if (ph == TRK_PH_LAST) begin
        upd_chan <= chan_f;
      end
    end
  end

  always @(posedge clk) begin
    if (ph == TRK_PH_LAST) begin
      upd_gen      <= gen_f;
      upd_count_ok <= carry_f[POW_ALL_W];
      upd_settle   <= carry_f[POW_ALL_W+1];
      upd_deadline <= carry_f[POW_ALL_W+2];
      upd_band     <= carry_f[POW_ALL_W+3];
    end
  end

  // per-channel notice and skip state
  reg [NCH-1:0] hit;
  reg [NCH*TRK_MON_SKIP_W-1:0] skip;
  reg [NCH*KG_SPACING_W-1:0] spacing;
  wire [KG_CH_W-1:0] dump_chan = dump_rec[TRK_DR_CHAN+:KG_CH_W];
  wire [KG_SPACING_W-1:0] start_spacing = {
    start_cfg[KG_CFG_SP_V+:KG_SP_W], start_cfg[KG_CFG_SP_E+:KG_SP_W]
  };
  wire [CW-1:0] upd_index = upd_chan[CW-1:0];

  wire upd_notice = (start_valid && (start_chan == upd_chan)) ||
      (chan_stop_valid && (chan_stop_chan == upd_chan)) ||
      (recfg_valid && (recfg_chan == upd_chan));
  wire upd_ok = upd_slot && !hit[upd_index] && !upd_notice;
  wire [TRK_MON_SKIP_W-1:0] upd_skip = skip[upd_index*TRK_MON_SKIP_W+:TRK_MON_SKIP_W];
  wire skipping = (upd_skip != {TRK_MON_SKIP_W{1'b0}});
  wire counted = mon_en && upd_count_ok && !upd_settle && !upd_deadline && !skipping;
  wire [TRK_MON_N_W:0] window_len = {{TRK_MON_N_W{1'b0}}, 1'b1} << mon_w;
  wire ends = counted && (count_next >= window_len);

  assign win_wr = upd_ok && (counted || upd_deadline);
  assign win_wr_chan = upd_chan;
  assign win_wr_data = (counted && !ends) ? {count_next[TRK_MON_N_W-1:0], sums_next} :
      {TRK_MON_WIN_W{1'b0}};
  assign window_end = upd_ok && ends;
  assign skip_used = upd_ok && skipping;

  wire overrun = window_end && queued[upd_index];
  wire end_start = window_end && !queued[upd_index];

  integer r;
  always @(*) begin
    recfg_change = 1'b0;
    for (r = 0; r < NCH; r = r + 1) begin
      if (recfg_valid && (recfg_chan == r[KG_CH_W-1:0]) &&
          (recfg_spacing != spacing[r*KG_SPACING_W+:KG_SPACING_W])) begin
        recfg_change = 1'b1;
      end
    end
  end

  // a start wins over a reconfigure or stop, and a notice over the write-back of its cycle
  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_clear <= {NCH{1'b1}};
      hit       <= {NCH{1'b0}};
      skip      <= {NCH * TRK_MON_SKIP_W{1'b0}};
      spacing   <= {NCH * KG_SPACING_W{1'b0}};
      cfg_count <= {NCH * TRK_MON_CFGCNT_W{1'b0}};
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin
        if ((start_valid && (start_chan == c[KG_CH_W-1:0])) ||
            (chan_stop_valid && (chan_stop_chan == c[KG_CH_W-1:0])) ||
            (recfg_valid && (recfg_chan == c[KG_CH_W-1:0]))) begin
          win_clear[c] <= 1'b1;
        end else if (win_wr && (upd_chan == c[KG_CH_W-1:0])) begin
          win_clear[c] <= 1'b0;
        end

        if (dump_take && (dump_chan == c[KG_CH_W-1:0])) begin
          hit[c] <= 1'b0;
        end else if ((start_valid && (start_chan == c[KG_CH_W-1:0])) ||
                     (chan_stop_valid && (chan_stop_chan == c[KG_CH_W-1:0])) ||
                     (recfg_valid && (recfg_chan == c[KG_CH_W-1:0]))) begin
          hit[c] <= 1'b1;
        end

        if (start_valid && (start_chan == c[KG_CH_W-1:0])) begin
          skip[c*TRK_MON_SKIP_W+:TRK_MON_SKIP_W] <= {TRK_MON_SKIP_W{1'b0}};
          spacing[c*KG_SPACING_W+:KG_SPACING_W]  <= start_spacing;
        end else if (recfg_valid && (recfg_chan == c[KG_CH_W-1:0])) begin
          skip[c*TRK_MON_SKIP_W+:TRK_MON_SKIP_W] <= TRK_MON_RECFG_SKIPS[TRK_MON_SKIP_W-1:0];
          if (recfg_spacing != spacing[c*KG_SPACING_W+:KG_SPACING_W]) begin
            spacing[c*KG_SPACING_W+:KG_SPACING_W] <= recfg_spacing;
            cfg_count[c*TRK_MON_CFGCNT_W+:TRK_MON_CFGCNT_W] <=
                cfg_count[c*TRK_MON_CFGCNT_W+:TRK_MON_CFGCNT_W] +
                {{(TRK_MON_CFGCNT_W - 1) {1'b0}}, 1'b1};
          end
        end else if (chan_stop_valid && (chan_stop_chan == c[KG_CH_W-1:0])) begin
          skip[c*TRK_MON_SKIP_W+:TRK_MON_SKIP_W] <= {TRK_MON_SKIP_W{1'b0}};
        end else if (upd_ok && skipping && (upd_chan == c[KG_CH_W-1:0])) begin
          skip[c*TRK_MON_SKIP_W+:TRK_MON_SKIP_W] <=
              upd_skip - {{(TRK_MON_SKIP_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  kg_lib_ram_1r1w #(
      .WIDTH(TRK_MON_WIN_W),
      .DEPTH(NCH),
      .AW(CW)
  ) u_win_ram (
      .clk(clk),
      .wr_en(win_wr),
      .wr_addr(upd_index),
      .wr_data(win_wr_data),
      .rd_en(ph == TRK_PH_MON_WIN_RD),
      .rd_addr(f_index),
      .rd_data(win_rd_data)
  );

  // window end: noise removal in cycles 2 and 3 of the next frame, common scale in 4 and 5,
  // queue entry in 15. Each half of sums_next is read in the cycle that overwrites it with the
  // next frame's sums, so the noise removal still sees the ended window.
  reg end_busy;
  reg [TRK_MON_WSEL_W-1:0] end_w;
  reg end_band;
  reg [TRK_MON_NOISE_W-1:0] end_noise;
  reg [KG_CH_W-1:0] end_chan;
  reg [KG_CHGEN_W-1:0] end_gen;
  reg [TRK_MON_CFGCNT_W-1:0] end_cfg;
  reg [NOISE_SH_W-1:0] noise_shifted;
  reg [TRK_MON_CORR_W-1:0] corr[0:KG_TAPS-1];
  reg [KG_TAPS-1:0] corr_borrow;
  reg [SCALE_W-1:0] scale_shift;
  reg [KG_TAPS*TRK_MON_C_W-1:0] scaled_sums;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_busy      <= 1'b0;
      overrun_event <= 1'b0;
    end else begin
      overrun_event <= overrun;
      if (end_start) begin
        end_busy <= 1'b1;
      end else if (ph == TRK_PH_LAST) begin
        end_busy <= 1'b0;
      end
    end
  end

  // the highest bit that differs from the sign, over the five corrected sums
  reg [TRK_MON_CORR_W-2:0] spread;
  reg [MSB_W-1:0] spread_msb;
  reg [KG_TAPS*TRK_MON_C_W-1:0] shifted;
  reg signed [TRK_MON_CORR_W-1:0] shifted_full;
  integer m;
  always @(*) begin
    spread = {(TRK_MON_CORR_W - 1) {1'b0}};
    for (m = 0; m < KG_TAPS; m = m + 1) begin
      spread = spread |
          (corr[m][TRK_MON_CORR_W-2:0] ^ {(TRK_MON_CORR_W - 1) {corr[m][TRK_MON_CORR_W-1]}});
    end
    spread_msb = {MSB_W{1'b0}};
    for (m = 0; m < TRK_MON_CORR_W - 1; m = m + 1) begin
      if (spread[m]) begin
        spread_msb = m[MSB_W-1:0];
      end
    end
    shifted = {KG_TAPS * TRK_MON_C_W{1'b0}};
    for (m = 0; m < KG_TAPS; m = m + 1) begin
      shifted_full = $signed(corr[m]) >>> scale_shift;
      shifted[m*TRK_MON_C_W+:TRK_MON_C_W] = shifted_full[TRK_MON_C_W-1:0];
    end
  end

  integer e;
  always @(posedge clk) begin
    if (end_start) begin
      end_w    <= mon_w;
      end_band <= upd_band;
      end_noise <= upd_band ? mon_noise1 : mon_noise0;
      end_chan <= upd_chan;
      end_gen  <= upd_gen;
      end_cfg  <= cfg_count[upd_index*TRK_MON_CFGCNT_W+:TRK_MON_CFGCNT_W];
    end
    if (ph == TRK_PH_MON_WIN_OLD) begin
      noise_shifted <= {{TRK_MON_N_W{1'b0}}, end_noise} << end_w;
    end
    if (ph == TRK_PH_MON_SUM_LOW) begin
      for (e = 0; e < KG_TAPS; e = e + 1) begin
        {corr_borrow[e], corr[e][LOW_W-1:0]} <= {1'b0, sums_next[e*TRK_MON_SUM_W+:LOW_W]} -
            {1'b0, noise_shifted[LOW_W-1:0]};
      end
    end
    if (ph == TRK_PH_MON_SUM_HIGH) begin
      for (e = 0; e < KG_TAPS; e = e + 1) begin
        corr[e][TRK_MON_CORR_W-1:LOW_W] <= {2'b00, sums_next[e*TRK_MON_SUM_W+LOW_W+:HIGH_W]} -
            {1'b0, noise_shifted[NOISE_SH_W-1:LOW_W]} -
            {{(TRK_MON_CORR_W - LOW_W - 1) {1'b0}}, corr_borrow[e]};
      end
    end
    if (ph == TRK_PH_MON_SCALE) begin
      scale_shift <= (spread_msb > C_TOP[MSB_W-1:0]) ?
          spread_msb[SCALE_W-1:0] - C_TOP[SCALE_W-1:0] : {SCALE_W{1'b0}};
    end
    if (ph == TRK_PH_MON_SCALED) begin
      scaled_sums <= shifted;
    end
  end

  assign entry_valid = end_busy && (ph == TRK_PH_LAST);
  assign entry_data  = {end_band, end_cfg, end_gen, end_chan, scaled_sums};

  wire unused_inputs = ^{
    dump_rec, start_cfg, chan_f, count_next[TRK_MON_N_W], spread_msb[MSB_W-1],
    shifted_full[TRK_MON_CORR_W-1:TRK_MON_C_W]
  };

endmodule
