module kg_trk_mon_base (
    clk,
    rst_n,
    take,
    entry,
    tracking,
    upd_valid,
    upd_stop,
    upd_chan,
    chan_gen,
    cfg_count,
    start_valid,
    start_chan,
    chan_stop_valid,
    chan_stop_chan,
    recfg_valid,
    recfg_chan,
    recfg_change,
    mon_b,
    mon_smooth,
    mon_n,
    mon_tol,
    mon_lim0,
    mon_lim1,
    mon_sel,
    distort_en,
    distort_clear,
    stat_rd_chan,
    stat_mon,
    mon_irq,
    view_metric0,
    view_metric1,
    view_base0,
    view_base1,
    view_state,
    view_distort,
    outcome,
    outcome_ok,
    weak_window,
    base_set,
    distort_set,
    stale_event,
    windows_event,
    learning
);

  `include "kg_defs.vh"
  `include "kg_trk_defs.vh"

  parameter integer NCH = 64;

  localparam integer CW = (NCH > 1) ? $clog2(NCH) : 1;
  localparam integer MW = TRK_MON_M_W;
  localparam integer BW = TRK_MON_BASE_W;
  localparam integer ALL_M_W = TRK_MON_METRICS * MW;
  localparam integer ALL_B_W = TRK_MON_METRICS * BW;
  localparam [TRK_MON_VIEW_W-1:0] ONE_CHAN = 1;
  localparam [TRK_MON_VIEW_W-1:0] CHAN_MASK = (NCH >= TRK_MON_VIEW_W) ? {TRK_MON_VIEW_W{1'b1}} :
      ((ONE_CHAN << NCH) - ONE_CHAN);

  // metric record: baselines, baseline count, flag and counts
  localparam integer REC_NB = ALL_B_W;
  localparam integer REC_BV = REC_NB + TRK_MON_NB_W;
  localparam integer REC_DEV = REC_BV + 1;
  localparam integer REC_WCNT = REC_DEV + TRK_MON_DEV_W;
  localparam integer REC_W = REC_WCNT + TRK_MON_WCNT_W;

  // status record: latest metrics, flag and counts, then the baselines for the host
  localparam integer STAT_BV = ALL_M_W;
  localparam integer STAT_DEV = STAT_BV + 1;
  localparam integer STAT_WCNT = STAT_DEV + TRK_MON_DEV_W;
  localparam integer STAT_W = STAT_WCNT + TRK_MON_WCNT_W;
  localparam integer HOST_W = STAT_W + ALL_M_W;

  // steps after the take
  localparam integer STEP_W = 7;
  localparam [STEP_W-1:0] STEP_OPERANDS = 7'd1;
  localparam [STEP_W-1:0] STEP_DIV_WA = 7'd2;
  localparam [STEP_W-1:0] STEP_DIV_ELA = 7'd18;
  localparam [STEP_W-1:0] STEP_DIV_RATIO = 7'd34;
  localparam [STEP_W-1:0] STEP_DIV_WRATIO = 7'd50;
  localparam [STEP_W-1:0] STEP_COMPARE = 7'd67;
  localparam [STEP_W-1:0] STEP_DECIDE = 7'd68;
  localparam [STEP_W-1:0] STEP_OUTCOME = 7'd95;

  input wire clk;
  input wire rst_n;
  input wire take;
  input wire [TRK_MON_ENTRY_W-1:0] entry;
  input wire [NCH-1:0] tracking;
  input wire upd_valid;
  input wire upd_stop;
  input wire [KG_CH_W-1:0] upd_chan;
  input wire [NCH*KG_CHGEN_W-1:0] chan_gen;
  input wire [NCH*TRK_MON_CFGCNT_W-1:0] cfg_count;
  input wire start_valid;
  input wire [KG_CH_W-1:0] start_chan;
  input wire chan_stop_valid;
  input wire [KG_CH_W-1:0] chan_stop_chan;
  input wire recfg_valid;
  input wire [KG_CH_W-1:0] recfg_chan;
  input wire recfg_change;
  input wire [TRK_MON_BSEL_W-1:0] mon_b;
  input wire [TRK_MON_SMOOTH_W-1:0] mon_smooth;
  input wire [TRK_MON_DEV_W-1:0] mon_n;
  input wire [ALL_M_W-1:0] mon_tol;
  input wire [ALL_M_W-1:0] mon_lim0;
  input wire [ALL_M_W-1:0] mon_lim1;
  input wire [KG_CH_W-1:0] mon_sel;
  input wire [TRK_MON_VIEW_W-1:0] distort_en;
  input wire [TRK_MON_VIEW_W-1:0] distort_clear;
  input wire [KG_CH_W-1:0] stat_rd_chan;
  output wire [KG_MON_STAT_W-1:0] stat_mon;
  output reg mon_irq;
  output wire [KG_RB_DW-1:0] view_metric0;
  output wire [KG_RB_DW-1:0] view_metric1;
  output wire [KG_RB_DW-1:0] view_base0;
  output wire [KG_RB_DW-1:0] view_base1;
  output wire [KG_RB_DW-1:0] view_state;
  output reg [TRK_MON_VIEW_W-1:0] view_distort;
  output wire outcome;
  output wire outcome_ok;
  output wire weak_window;
  output wire base_set;
  output wire distort_set;
  output reg stale_event;
  output reg windows_event;
  output reg learning;

  // the entry in service
  reg serve_busy;
  reg [STEP_W-1:0] step;
  reg serve_stale;
  reg [KG_TAPS*TRK_MON_C_W-1:0] serve_c;
  reg [KG_CH_W-1:0] serve_chan;
  reg serve_band;

  wire [KG_CH_W-1:0] entry_chan = entry[TRK_MON_EN_CHAN+:KG_CH_W];
  wire [KG_CHGEN_W-1:0] entry_gen = entry[TRK_MON_EN_GEN+:KG_CHGEN_W];
  wire [TRK_MON_CFGCNT_W-1:0] entry_cfg = entry[TRK_MON_EN_CFG+:TRK_MON_CFGCNT_W];
  wire [CW-1:0] entry_index = entry_chan[CW-1:0];
  wire [CW-1:0] serve_index = serve_chan[CW-1:0];

  // a start, a stop or a spacing change of the channel makes its entry stale
  wire entry_notice = (start_valid && (start_chan == entry_chan)) ||
      (chan_stop_valid && (chan_stop_chan == entry_chan)) ||
      (recfg_valid && recfg_change && (recfg_chan == entry_chan));
  wire serve_notice = (start_valid && (start_chan == serve_chan)) ||
      (chan_stop_valid && (chan_stop_chan == serve_chan)) ||
      (recfg_valid && recfg_change && (recfg_chan == serve_chan));
  // A loss of lock clears the tracking flag a cycle before its update leaves, so the channel
  // still counts as tracking in the cycle of that update.
  wire entry_tracking = tracking[entry_index] ||
      (upd_valid && upd_stop && (upd_chan == entry_chan));
  wire entry_stale = !entry_tracking ||
      (chan_gen[entry_index*KG_CHGEN_W+:KG_CHGEN_W] != entry_gen) ||
      (cfg_count[entry_index*TRK_MON_CFGCNT_W+:TRK_MON_CFGCNT_W] != entry_cfg) || entry_notice;

  assign outcome = serve_busy && (step == STEP_OUTCOME);
  assign outcome_ok = outcome && !serve_stale && !serve_notice;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serve_busy    <= 1'b0;
      step          <= {STEP_W{1'b0}};
      serve_stale   <= 1'b0;
      serve_chan    <= {KG_CH_W{1'b0}};
      stale_event   <= 1'b0;
      windows_event <= 1'b0;
    end else begin
      stale_event   <= outcome && !outcome_ok;
      windows_event <= outcome_ok;
      if (take) begin
        serve_busy  <= 1'b1;
        step        <= STEP_OPERANDS;
        serve_stale <= entry_stale;
        serve_chan  <= entry_chan;
      end else if (serve_busy) begin
        step <= step + {{(STEP_W - 1) {1'b0}}, 1'b1};
        if (serve_notice) begin
          serve_stale <= 1'b1;
        end
        if (outcome) begin
          serve_busy <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      serve_c    <= entry[TRK_MON_EN_C+:KG_TAPS*TRK_MON_C_W];
      serve_band <= entry[TRK_MON_EN_BAND];
    end
  end

  // channel record, read at the take
  reg  [  NCH-1:0] mon_valid;
  reg  [  NCH-1:0] distort;
  wire [REC_W-1:0] rec_rd_data;
  reg  [REC_W-1:0] rec_q;

  always @(posedge clk) begin
    if (serve_busy && (step == STEP_OPERANDS)) begin
      rec_q <= mon_valid[serve_index] ? rec_rd_data : {REC_W{1'b0}};
    end
  end

  // operands of the four divisions
  wire signed [TRK_MON_C_W-1:0] c_ve = serve_c[KG_TAP_VE*TRK_MON_C_W+:TRK_MON_C_W];
  wire signed [TRK_MON_C_W-1:0] c_e = serve_c[KG_TAP_E*TRK_MON_C_W+:TRK_MON_C_W];
  wire signed [TRK_MON_C_W-1:0] c_p = serve_c[KG_TAP_P*TRK_MON_C_W+:TRK_MON_C_W];
  wire signed [TRK_MON_C_W-1:0] c_l = serve_c[KG_TAP_L*TRK_MON_C_W+:TRK_MON_C_W];
  wire signed [TRK_MON_C_W-1:0] c_vl = serve_c[KG_TAP_VL*TRK_MON_C_W+:TRK_MON_C_W];
  reg signed [TRK_MON_C_W+1:0] num_wa;
  reg signed [TRK_MON_C_W+1:0] num_ela;
  reg signed [TRK_MON_C_W+1:0] num_ratio;
  reg signed [TRK_MON_C_W+1:0] num_wratio;
  reg [TRK_MON_C_W-2:0] den;
  reg weak_q;

  always @(posedge clk) begin
    if (serve_busy && (step == STEP_OPERANDS)) begin
      num_wa <= {{2{c_ve[TRK_MON_C_W-1]}}, c_ve} - {{2{c_vl[TRK_MON_C_W-1]}}, c_vl};
      num_ela <= {{2{c_e[TRK_MON_C_W-1]}}, c_e} - {{2{c_l[TRK_MON_C_W-1]}}, c_l};
      num_ratio <= {{2{c_e[TRK_MON_C_W-1]}}, c_e} + {{2{c_l[TRK_MON_C_W-1]}}, c_l};
      num_wratio <= {{2{c_ve[TRK_MON_C_W-1]}}, c_ve} + {{2{c_vl[TRK_MON_C_W-1]}}, c_vl};
      weak_q <= (c_p <= $signed({TRK_MON_C_W{1'b0}}));
      den <= (c_p <= $signed(
          {TRK_MON_C_W{1'b0}}
      )) ? {{(TRK_MON_C_W - 2) {1'b0}}, 1'b1} : c_p[TRK_MON_C_W-2:0];
    end
  end

  // one shared divider, four divisions in turn
  wire div_start = serve_busy && ((step == STEP_DIV_WA) || (step == STEP_DIV_ELA) ||
      (step == STEP_DIV_RATIO) || (step == STEP_DIV_WRATIO));
  reg signed [TRK_MON_C_W+1:0] div_num;
  reg div_frac_14;
  wire div_busy;
  wire div_done;
  wire signed [MW-1:0] div_quotient;

  always @(*) begin
    div_num = num_wa;
    div_frac_14 = 1'b1;
    if (step == STEP_DIV_ELA) begin
      div_num = num_ela;
    end else if (step == STEP_DIV_RATIO) begin
      div_num = num_ratio;
      div_frac_14 = 1'b0;
    end else if (step == STEP_DIV_WRATIO) begin
      div_num = num_wratio;
      div_frac_14 = 1'b0;
    end
  end

  kg_trk_mon_div u_div (
      .clk(clk),
      .rst_n(rst_n),
      .start(div_start),
      .numerator(div_num),
      .frac_14(div_frac_14),
      .divisor(den),
      .busy(div_busy),
      .done(div_done),
      .quotient(div_quotient)
  );

  reg [ALL_M_W-1:0] metric_q;

  always @(posedge clk) begin
    if (div_done) begin
      metric_q <= {div_quotient, metric_q[ALL_M_W-1:MW]};
    end
  end

  // baseline and deviations: compare, decide, then the new record
  wire bv = rec_q[REC_BV];
  wire [TRK_MON_NB_W-1:0] nb = rec_q[REC_NB+:TRK_MON_NB_W];
  wire [TRK_MON_DEV_W-1:0] dev_count = rec_q[REC_DEV+:TRK_MON_DEV_W];
  wire [TRK_MON_WCNT_W-1:0] wcount = rec_q[REC_WCNT+:TRK_MON_WCNT_W];
  wire [ALL_M_W-1:0] lim = serve_band ? mon_lim1 : mon_lim0;

  reg [TRK_MON_METRICS-1:0] over_lim;
  reg [TRK_MON_METRICS-1:0] over_tol;
  reg [ALL_B_W-1:0] learn_q;
  reg [ALL_B_W-1:0] move_q;
  reg [ALL_B_W-1:0] scaled_next;
  reg [ALL_B_W-1:0] moved_next;
  reg [ALL_B_W-1:0] learn_next;
  reg [ALL_B_W-1:0] move_next;
  reg [TRK_MON_METRICS-1:0] over_lim_next;
  reg [TRK_MON_METRICS-1:0] over_tol_next;
  reg signed [MW-1:0] metric_k;
  reg signed [BW-1:0] base_k;
  reg signed [MW:0] diff_k;
  reg [MW:0] abs_diff_k;
  reg [MW-1:0] abs_m_k;
  reg signed [BW:0] step_k;
  reg signed [BW:0] move_k;
  integer k;

  always @(*) begin
    for (k = 0; k < TRK_MON_METRICS; k = k + 1) begin
      metric_k = metric_q[k*MW+:MW];
      base_k = rec_q[k*BW+:BW];
      abs_m_k = metric_k[MW-1] ? -metric_k : metric_k;
      diff_k = {metric_k[MW-1], metric_k} - {base_k[BW-1], base_k[BW-1:BW-MW]};
      abs_diff_k = diff_k[MW] ? -diff_k : diff_k;
      over_lim_next[k] = (abs_m_k > lim[k*MW+:MW]);
      over_tol_next[k] = (abs_diff_k > {1'b0, mon_tol[k*MW+:MW]});
      learn_next[k*BW+:BW] = base_k + {{(BW - MW) {metric_k[MW-1]}}, metric_k};
      step_k = {metric_k[MW-1], metric_k, {TRK_MON_BASE_FRAC{1'b0}}} - {base_k[BW-1], base_k};
      move_k = step_k >>> mon_smooth;
      move_next[k*BW+:BW] = move_k[BW-1:0];
      scaled_next[k*BW+:BW] = learn_q[k*BW+:BW] << (TRK_MON_BASE_FRAC[TRK_MON_BSEL_W-1:0] - mon_b);
      moved_next[k*BW+:BW] = rec_q[k*BW+:BW] + move_q[k*BW+:BW];
    end
  end

  always @(posedge clk) begin
    if (serve_busy && (step == STEP_COMPARE)) begin
      over_lim <= over_lim_next;
      over_tol <= over_tol_next;
      learn_q  <= learn_next;
      move_q   <= move_next;
    end
  end

  wire deviation = (|over_lim) || (bv && (|over_tol));
  wire [TRK_MON_NB_W-1:0] nb_inc = nb + {{(TRK_MON_NB_W - 1) {1'b0}}, 1'b1};
  wire [TRK_MON_NB_W:0] nb_target = {{TRK_MON_NB_W{1'b0}}, 1'b1} << mon_b;
  wire reach = ({1'b0, nb_inc} == nb_target);
  wire [TRK_MON_DEV_W-1:0] dev_inc = (dev_count == {TRK_MON_DEV_W{1'b1}}) ? dev_count :
      dev_count + {{(TRK_MON_DEV_W - 1) {1'b0}}, 1'b1};
  wire [TRK_MON_WCNT_W-1:0] wcount_inc = (wcount == {TRK_MON_WCNT_W{1'b1}}) ? wcount :
      wcount + {{(TRK_MON_WCNT_W - 1) {1'b0}}, 1'b1};

  reg [ALL_B_W-1:0] base_new;
  reg [TRK_MON_NB_W-1:0] nb_new;
  reg bv_new;
  reg [TRK_MON_DEV_W-1:0] dev_new;
  reg [ALL_M_W-1:0] latest_new;
  reg set_new;
  reg base_set_q;

  always @(posedge clk) begin
    if (serve_busy && (step == STEP_DECIDE)) begin
      base_new   <= rec_q[0+:ALL_B_W];
      nb_new     <= nb;
      bv_new     <= bv;
      dev_new    <= {TRK_MON_DEV_W{1'b0}};
      set_new    <= 1'b0;
      base_set_q <= 1'b0;
      latest_new <= weak_q ? {ALL_M_W{1'b0}} : metric_q;
      if (!weak_q) begin
        if (!bv) begin
          base_new   <= reach ? scaled_next : learn_q;
          nb_new     <= nb_inc;
          bv_new     <= reach;
          base_set_q <= reach;
        end else if (!deviation) begin
          base_new <= moved_next;
        end
        if (deviation) begin
          dev_new <= dev_inc;
          set_new <= (dev_inc >= mon_n);
        end
      end
    end
  end

  assign weak_window = outcome_ok && weak_q;
  assign base_set = outcome_ok && base_set_q;
  assign distort_set = outcome_ok && set_new;

  // record RAMs: the working copy, the measurement record's and the host's
  wire [REC_W-1:0] rec_wr_data = {wcount_inc, dev_new, bv_new, nb_new, base_new};
  reg [HOST_W-1:0] host_wr_data;
  integer h;

  always @(*) begin
    host_wr_data[0+:STAT_W] = {wcount_inc, dev_new, bv_new, latest_new};
    for (h = 0; h < TRK_MON_METRICS; h = h + 1) begin
      host_wr_data[STAT_W+h*MW+:MW] = base_new[h*BW+BW-MW+:MW];
    end
  end

  kg_lib_ram_1r1w #(
      .WIDTH(REC_W),
      .DEPTH(NCH),
      .AW(CW)
  ) u_rec_ram (
      .clk(clk),
      .wr_en(outcome_ok),
      .wr_addr(serve_index),
      .wr_data(rec_wr_data),
      .rd_en(take),
      .rd_addr(entry_index),
      .rd_data(rec_rd_data)
  );

  wire [CW-1:0] stat_index = stat_rd_chan[CW-1:0];
  wire [STAT_W-1:0] stat_rd_data;
  reg stat_valid_q;
  reg stat_distort_q;

  kg_lib_ram_1r1w #(
      .WIDTH(STAT_W),
      .DEPTH(NCH),
      .AW(CW)
  ) u_stat_ram (
      .clk(clk),
      .wr_en(outcome_ok),
      .wr_addr(serve_index),
      .wr_data(host_wr_data[0+:STAT_W]),
      .rd_en(1'b1),
      .rd_addr(stat_index),
      .rd_data(stat_rd_data)
  );

  wire [CW-1:0] sel_index = mon_sel[CW-1:0];
  wire sel_ok = CHAN_MASK[mon_sel];
  wire [HOST_W-1:0] host_rd_data;
  reg host_valid_q;
  reg host_distort_q;

  kg_lib_ram_1r1w #(
      .WIDTH(HOST_W),
      .DEPTH(NCH),
      .AW(CW)
  ) u_host_ram (
      .clk(clk),
      .wr_en(outcome_ok),
      .wr_addr(serve_index),
      .wr_data(host_wr_data),
      .rd_en(1'b1),
      .rd_addr(sel_index),
      .rd_data(host_rd_data)
  );

  // channel flags: a start or a spacing change clears, a host clear meeting a set leaves it set
  wire [NCH-1:0] enable_mask = distort_en[NCH-1:0];
  wire [NCH-1:0] clear_mask = distort_clear[NCH-1:0];
  reg [NCH-1:0] base_valid;
  reg [NCH-1:0] tracks;
  integer r;
  integer c;

  // a loss of lock counts from the end of its update's cycle, as for a stale entry
  always @(*) begin
    for (r = 0; r < NCH; r = r + 1) begin
      tracks[r] = tracking[r] || (upd_valid && upd_stop && (upd_chan == r[KG_CH_W-1:0]));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_valid      <= {NCH{1'b0}};
      base_valid     <= {NCH{1'b0}};
      distort        <= {NCH{1'b0}};
      learning       <= 1'b0;
      mon_irq        <= 1'b0;
      view_distort   <= {TRK_MON_VIEW_W{1'b0}};
      stat_valid_q   <= 1'b0;
      stat_distort_q <= 1'b0;
      host_valid_q   <= 1'b0;
      host_distort_q <= 1'b0;
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin
        if ((start_valid && (start_chan == c[KG_CH_W-1:0])) ||
            (recfg_valid && recfg_change && (recfg_chan == c[KG_CH_W-1:0]))) begin
          mon_valid[c]  <= 1'b0;
          base_valid[c] <= 1'b0;
          distort[c]    <= 1'b0;
        end else begin
          if (outcome_ok && (serve_chan == c[KG_CH_W-1:0])) begin
            mon_valid[c] <= 1'b1;
          end
          if (base_set && (serve_chan == c[KG_CH_W-1:0])) begin
            base_valid[c] <= 1'b1;
          end
          if (distort_set && (serve_chan == c[KG_CH_W-1:0])) begin
            distort[c] <= 1'b1;
          end else if (clear_mask[c]) begin
            distort[c] <= 1'b0;
          end
        end
      end
      learning              <= |(tracks & ~base_valid);
      mon_irq               <= |(distort & enable_mask);
      view_distort[NCH-1:0] <= distort;
      stat_valid_q          <= mon_valid[stat_index];
      stat_distort_q        <= distort[stat_index];
      host_valid_q          <= sel_ok && mon_valid[sel_index];
      host_distort_q        <= sel_ok && distort[sel_index];
    end
  end

  // word 14 of the measurement record
  localparam integer STATE_PAD_W = KG_RB_DW - TRK_MON_WCNT_W - TRK_MON_DEV_W - 3;

  function [KG_RB_DW-1:0] state_word;
    input valid;
    input distort_bit;
    input [STAT_W-1:0] data;
    begin
      state_word = valid ? {
        data[STAT_WCNT+:TRK_MON_WCNT_W],
        data[STAT_DEV+:TRK_MON_DEV_W],
        {STATE_PAD_W{1'b0}},
        distort_bit,
        data[STAT_BV],
        1'b1
      } : {KG_RB_DW{1'b0}};
    end
  endfunction

  assign stat_mon = {
    state_word(stat_valid_q, stat_distort_q, stat_rd_data),
    stat_valid_q ? stat_rd_data[0+:ALL_M_W] : {ALL_M_W{1'b0}}
  };

  assign view_metric0 = host_valid_q ? host_rd_data[0+:KG_RB_DW] : {KG_RB_DW{1'b0}};
  assign view_metric1 = host_valid_q ? host_rd_data[KG_RB_DW+:KG_RB_DW] : {KG_RB_DW{1'b0}};
  assign view_base0 = host_valid_q ? host_rd_data[STAT_W+:KG_RB_DW] : {KG_RB_DW{1'b0}};
  assign view_base1 = host_valid_q ? host_rd_data[STAT_W+KG_RB_DW+:KG_RB_DW] : {KG_RB_DW{1'b0}};
  assign view_state = state_word(host_valid_q, host_distort_q, host_rd_data[0+:STAT_W]);

  wire unused_inputs = ^{distort_en, distort_clear, div_busy, mon_sel, stat_rd_chan, move_k[BW]};

endmodule
