`timescale 1ns / 1ps

module tb_trk;

  localparam integer NCH = 64;
  localparam real BN = 15.0;
  localparam real FLL_BN = 1.5;
  localparam integer EDGE_COUNT = 32'h1FFF_FFB8;

  import "DPI-C" function void model_reg(
    input int which,
    input int value
  );
  import "DPI-C" function void model_start(
    input int  ch,
    input int  gen,
    input int  seed,
    input real cn0,
    input real doppler,
    input real doppler_err,
    input real code_err,
    input int  data
  );
  import "DPI-C" function int model_cfg_word(
    input int ch,
    input int word
  );
  import "DPI-C" function void model_set_signal(
    input int  ch,
    input int  on,
    input real cn0
  );
  import "DPI-C" function void model_set_gen(
    input int ch,
    input int gen
  );
  import "DPI-C" function void model_dump(
    input  int ch,
    output int w [16]
  );
  import "DPI-C" function int model_check_update(
    input int ch,
    input int tag,
    input int code_rate,
    input int carr_rate,
    input int stop
  );
  import "DPI-C" function void model_set_count(
    input int ch,
    input int count
  );
  import "DPI-C" function int model_expect_hist(
    input int ch,
    input int bin
  );
  import "DPI-C" function int model_expect_bin_edge(input int ch);
  import "DPI-C" function int model_expect_lock(input int ch);
  import "DPI-C" function int model_expect_cn0(input int ch);
  import "DPI-C" function void model_phase_anchor(input int ch);
  import "DPI-C" function real model_phase_err(input int ch);
  import "DPI-C" function real model_freq_err(input int ch);
  import "DPI-C" function real model_code_err(input int ch);
  import "DPI-C" function int model_coef(
    input int  which,
    input real bn
  );
  import "DPI-C" function void model_set_scale(
      input int  ch,
      input real sigma
  );
  import "DPI-C" function real model_cn0_exact(input int ch);
  import "DPI-C" function real model_sigma_formula(
    input real bn,
    input real cn0
  );

  import "DPI-C" function void model_force_prompt(
    input int ch,
    input int ip
  );
  import "DPI-C" function int model_force_window(
    input int ch,
    input int m2,
    input int m4,
    input int seed
  );
  import "DPI-C" function longint model_window(
    input int ch,
    input int which
  );

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.11 clk = ~clk;

  reg rb_req = 1'b0;
  reg rb_write = 1'b0;
  reg [11:0] rb_addr = 12'd0;
  reg [31:0] rb_wdata = 32'd0;
  reg [3:0] rb_wstrb = 4'hF;
  wire rb_ack;
  wire rb_err;
  wire [31:0] rb_rdata;
  reg dump_valid = 1'b0;
  wire dump_ready;
  reg [511:0] dump_rec = 512'd0;
  reg start_valid = 1'b0;
  reg [5:0] start_chan = 6'd0;
  reg [7:0] start_gen = 8'd0;
  reg [127:0] start_cfg = 128'd0;
  reg chan_stop_valid = 1'b0;
  reg [5:0] chan_stop_chan = 6'd0;
  wire upd_valid;
  wire [5:0] upd_chan;
  wire [7:0] upd_gen;
  wire [15:0] upd_tag;
  wire [31:0] upd_code_rate;
  wire [31:0] upd_carr_rate;
  wire upd_stop;
  wire reacq_valid;
  reg reacq_ready = 1'b0;
  wire [255:0] reacq_job;
  reg [5:0] stat_rd_chan = 6'd0;
  wire [15:0] stat_cn0;
  wire [7:0] stat_lock;
  wire [1:0] evt;
  wire [95:0] stat_mon;
  wire mon_irq;

  kg_trk_top #(
      .NCH(NCH)
  ) dut (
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
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .dump_rec(dump_rec),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_gen(start_gen),
      .start_cfg(start_cfg),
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
      .recfg_valid(1'b0),
      .recfg_chan(6'd0),
      .recfg_spacing(10'd0),
      .stat_mon(stat_mon),
      .mon_irq(mon_irq),
      .evt(evt)
  );

  integer passed = 0;
  integer failed = 0;
  integer exact_checks = 0;
  integer exact_fails = 0;
  integer lock_fails = 0;
  integer stops_seen[0:NCH-1];
  integer loss_events = 0;
  integer reacq_events = 0;
  integer updates_seen[0:NCH-1];
  reg [7:0] gen_of[0:NCH-1];
  real dump_count_limit;
  string test_name;
  integer duration_ms;
  integer trial;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed = passed + 1;
    end else begin
      failed = failed + 1;
      $display("FAIL: %s", what);
    end
  endtask

  task automatic rb_access(input bit write, input [11:0] addr, input [31:0] data,
                           output [31:0] rdata, output bit err);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_write <= write;
    rb_addr  <= addr;
    rb_wdata <= data;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    rdata = rb_rdata;
    err   = rb_err;
  endtask

  task automatic reg_write(input [11:0] addr, input [31:0] data);
    reg [31:0] unused;
    bit err;
    rb_access(1'b1, addr, data, unused, err);
    check(!err, $sformatf("register write 0x%03x answered without error", addr));
    model_reg(int'(addr), data);
  endtask

  task automatic reg_read(input [11:0] addr, output [31:0] data);
    bit err;
    rb_access(1'b0, addr, 32'd0, data, err);
    check(!err, $sformatf("register read 0x%03x answered without error", addr));
  endtask

  task automatic start_channel(input integer ch, input integer seed, input real cn0,
                               input real doppler, input real doppler_err, input int data);
    gen_of[ch] = gen_of[ch] + 8'd1;
    model_start(ch, int'(gen_of[ch]), seed, cn0, doppler, doppler_err, 0.1, data);
    @(posedge clk);
    start_valid <= 1'b1;
    start_chan <= ch[5:0];
    start_gen <= gen_of[ch];
    start_cfg <= {
      model_cfg_word(ch, 3), model_cfg_word(ch, 2), model_cfg_word(ch, 1), model_cfg_word(ch, 0)
    };
    @(posedge clk);
    start_valid <= 1'b0;
  endtask

  // valid falls one cycle after the dump is taken, so that a dump sent right after another
  // never writes dump_valid twice in one time step: Verilator's timing mode keeps the first
  // of two such writes, where the language keeps the last
  task automatic send_dump(input int w[16]);
    integer i;
    for (i = 0; i < 16; i = i + 1) dump_rec[32*i+:32] <= w[i];
    dump_valid <= 1'b1;
    @(posedge clk);
    while (!dump_ready) @(posedge clk);
    dump_valid <= 1'b0;
    @(posedge clk);
  endtask

  // update checker: every update is compared with the fixed-point reference
  always @(posedge clk) begin
    if (rst_n && upd_valid) begin
      exact_checks = exact_checks + 1;
      updates_seen[upd_chan] = updates_seen[upd_chan] + 1;
      if (upd_stop) stops_seen[upd_chan] = stops_seen[upd_chan] + 1;
      if (model_check_update(int'(upd_chan), int'(upd_tag), upd_code_rate, upd_carr_rate,
                             int'(upd_stop)) != 0) begin
        exact_fails = exact_fails + 1;
      end
      if (upd_gen != gen_of[upd_chan]) begin
        exact_fails = exact_fails + 1;
        $display("ERROR: update generation %0d, channel generation %0d", upd_gen, gen_of[upd_chan]);
      end
    end
    if (rst_n && evt[0]) loss_events = loss_events + 1;
    if (rst_n && evt[1]) reacq_events = reacq_events + 1;
  end

  // shape monitor bring-up: the sums of the counted dumps of one channel, by the steps of the
  // specification, and the metrics of its first two windows
  localparam integer MON_CH = 50;
  localparam integer MON_SHIFT = 8;
  localparam integer MON_DUMPS = 16;
  bit mon_collect = 1'b0;
  integer mon_counted = 0;
  longint mon_sum[2][5];

  function automatic longint mon_scaled(input int v);
    longint x;
    x = longint'(v) >>> MON_SHIFT;
    if (x > 32767) x = 32767;
    if (x < -32767) x = -32767;
    return x;
  endfunction

  function automatic int mon_div(input longint x, input longint d, input integer frac);
    longint a;
    longint q;
    a = (x < 0) ? -x : x;
    q = (a <<< frac) / d;
    if (q > 32767) q = 32767;
    return int'((x < 0) ? -q : q);
  endfunction

  always @(posedge clk) begin
    if (rst_n && mon_collect && dump_valid && dump_ready && dump_rec[13:8] == 6'(MON_CH) &&
        dump_rec[63:32] != 32'd1 && !dump_rec[27] && !dump_rec[28] &&
        mon_counted < 2 * MON_DUMPS) begin
      for (int t = 0; t < 5; t++) begin
        mon_sum[mon_counted/MON_DUMPS][t] += mon_scaled(int'(dump_rec[(4+2*t)*32+:32])) ** 2 +
            mon_scaled(int'(dump_rec[(5+2*t)*32+:32])) ** 2;
      end
      mon_counted = mon_counted + 1;
    end
  end

  // the four metrics of a window with no noise removed: common scale, then the fractions
  task automatic mon_metrics(input integer window, output int m[4]);
    longint spread;
    longint c[5];
    integer e;
    spread = 0;
    for (int t = 0; t < 5; t++) spread = spread | mon_sum[window][t];
    e = 0;
    for (int b = 0; b < 43; b++) if (spread[b]) e = (b > 22) ? b - 22 : 0;
    for (int t = 0; t < 5; t++) c[t] = mon_sum[window][t] >>> e;
    m[0] = mon_div(c[0] - c[4], c[2], 14);
    m[1] = mon_div(c[1] - c[3], c[2], 14);
    m[2] = mon_div(c[1] + c[3], c[2], 13);
    m[3] = mon_div(c[0] + c[4], c[2], 13);
    $display("shape monitor smoke: window %0d WA %0d, ELA %0d, RATIO %0d, WRATIO %0d", window,
             m[0], m[1], m[2], m[3]);
  endtask

  task automatic mon_smoke();
    reg [31:0] value;
    reg [31:0] windows_before;
    bit err;
    integer chans[$];
    real sum_sq[$];
    integer counted[$];
    int m[4];
    rb_access(1'b0, 12'h0F8, 32'd0, windows_before, err);
    rb_access(1'b1, 12'h0A4, MON_SHIFT, value, err);
    check(!err, "MON_SHIFT written");
    rb_access(1'b1, 12'h0A0, 32'h0001_6241, value, err);
    check(err, "MON_CTRL changing B refused while channels track without a baseline");
    // EN, W = 4, B = 0, SMOOTH = 6, N = 1
    rb_access(1'b1, 12'h0A0, 32'h0001_6041, value, err);
    check(!err, "MON_CTRL written");
    for (int t = 0; t < 5; t++) begin
      mon_sum[0][t] = 0;
      mon_sum[1][t] = 0;
    end
    mon_counted = 0;
    start_channel(MON_CH, 91, 45.0, 1000.0, 0.0, 0);
    chans.push_back(MON_CH);
    sum_sq.push_back(0.0);
    counted.push_back(0);
    mon_collect = 1'b1;
    reset_counts();
    run_loop(chans, MON_DUMPS + 4, 0, sum_sq, counted);
    repeat (400) @(posedge clk);
    mon_metrics(0, m);

    rb_access(1'b1, 12'h0C8, MON_CH, value, err);
    rb_access(1'b0, 12'h0CC, 32'd0, value, err);
    check(!err && value == {m[1][15:0], m[0][15:0]}, $sformatf(
          "shape monitor WA and ELA of the first window (0x%08x)", value));
    rb_access(1'b0, 12'h0D0, 32'd0, value, err);
    check(!err && value == {m[3][15:0], m[2][15:0]}, $sformatf(
          "shape monitor RATIO and WRATIO of the first window (0x%08x)", value));
    rb_access(1'b0, 12'h0DC, 32'd0, value, err);
    check(!err && value[1:0] == 2'b11 && value[2] == 1'b0 && value[15:8] == 8'd0 &&
          value[31:16] == 16'd1, $sformatf(
          "shape monitor state after one window: valid, baseline, window count 1 (0x%08x)", value));
    rb_access(1'b0, 12'h0F8, 32'd0, value, err);
    check(!err && value == windows_before + 32'd1, $sformatf(
          "MON_WINDOWS counts the window (%0d)", value - windows_before));
    stat_rd_chan <= 6'(MON_CH);
    @(posedge clk);
    @(posedge clk);
    check(stat_mon[31:0] == {m[1][15:0], m[0][15:0]} && stat_mon[63:32] == {m[3][15:0], m[2][15:0]}
          && stat_mon[65:64] == 2'b11, "stat_mon words 12 to 14 of the channel");

    // a band 0 RATIO limit of 0 makes the second window a deviation, and N = 1 sets DISTORT
    rb_access(1'b1, 12'h0BC, 32'h7FFF_0000, value, err);
    rb_access(1'b1, 12'h0EC, 32'd1 << (MON_CH - 32), value, err);
    reset_counts();
    run_loop(chans, MON_DUMPS, 0, sum_sq, counted);
    mon_collect = 1'b0;
    repeat (400) @(posedge clk);
    mon_metrics(1, m);
    rb_access(1'b0, 12'h0D0, 32'd0, value, err);
    check(value == {m[3][15:0], m[2][15:0]} && m[2] != 0, $sformatf(
          "shape monitor RATIO and WRATIO of the second window (0x%08x)", value));
    rb_access(1'b0, 12'h0DC, 32'd0, value, err);
    check(value[2:0] == 3'b111 && value[15:8] == 8'd1 && value[31:16] == 16'd2, $sformatf(
          "shape monitor state after a deviation: DISTORT, one deviation, two windows (0x%08x)",
          value));
    rb_access(1'b0, 12'h0E0, 32'd0, value, err);
    check(value == 32'd0, "MON_DISTORT_LO clear");
    rb_access(1'b0, 12'h0E4, 32'd0, value, err);
    check(value == 32'd1 << (MON_CH - 32), $sformatf("MON_DISTORT_HI latched (0x%08x)", value));
    check(mon_irq, "mon_irq with DISTORT and its enable set");
    rb_access(1'b1, 12'h0E4, 32'd1 << (MON_CH - 32), value, err);
    repeat (4) @(posedge clk);
    check(!mon_irq, "mon_irq clear after the write of one to DISTORT");
    rb_access(1'b0, 12'h0DC, 32'd0, value, err);
    check(value[2] == 1'b0 && value[1:0] == 2'b11, $sformatf(
          "DISTORT cleared by the host, the rest kept (0x%08x)", value));

    rb_access(1'b1, 12'h0EC, 32'd0, value, err);
    rb_access(1'b1, 12'h0BC, 32'h7FFF_7FFF, value, err);
    // the reset settings but B, which the other channels hold
    rb_access(1'b1, 12'h0A0, 32'h0004_6080, value, err);
    check(!err, "MON_CTRL back to its reset settings but B");
  endtask

  // runs the listed channels in a closed loop for a number of dumps each
  task automatic run_loop(input integer channels[$], input integer dumps, input integer skip,
                          inout real sum_sq[$], inout integer counted[$]);
    int w[16];
    integer n, i, ch, wait_cycles, prior;
    real e;
    for (n = 0; n < dumps; n = n + 1) begin
      for (i = 0; i < channels.size(); i = i + 1) begin
        ch = channels[i];
        prior = updates_seen[ch];
        model_dump(ch, w);
        send_dump(w);
        if (n == skip) model_phase_anchor(ch);
        if (n >= skip) begin
          e = model_phase_err(ch);
          sum_sq[i] = sum_sq[i] + e * e;
          counted[i] = counted[i] + 1;
        end
      end
      // every update of this round comes back before the next dumps
      for (i = 0; i < channels.size(); i = i + 1) begin
        ch = channels[i];
        wait_cycles = 0;
        while (updates_seen[ch] < n + 1 && wait_cycles < 400 && stops_seen[ch] == 0) begin
          @(posedge clk);
          wait_cycles = wait_cycles + 1;
        end
      end
    end
  endtask

  // one dump of channel ch, then the lock flags of the channel against the reference;
  // one model dump to the channel, then its update or 400 cycles; prior is the update count
  // before it
  task automatic dump_await(input integer ch, output integer prior);
    int w[16];
    integer wait_cycles;
    prior = updates_seen[ch];
    model_dump(ch, w);
    send_dump(w);
    wait_cycles = 0;
    while (updates_seen[ch] == prior && wait_cycles < 400) begin
      @(posedge clk);
      wait_cycles = wait_cycles + 1;
    end
  endtask

  // fll returns the design's FLL mode flag after the update
  task automatic dump_lock_checked(input integer ch, input string what, output bit fll);
    integer prior, reference;
    dump_await(ch, prior);
    stat_rd_chan <= ch[5:0];
    @(posedge clk);
    @(posedge clk);
    reference = model_expect_lock(ch);
    fll = stat_lock[2];
    if (updates_seen[ch] == prior || stat_lock[0] !== reference[0] || stat_lock[1] !== reference[1] ||
        stat_lock[2] !== reference[2] || stat_lock[4] !== reference[3] || stat_lock[7] !== reference[4])
        begin
      lock_fails = lock_fails + 1;
      if (lock_fails < 5) begin
        $display("ERROR: %s: lock flags 0x%02x, reference code %0d phase %0d fll %0d sync %0d",
                 what, stat_lock, reference[0], reference[1], reference[2], reference[3]);
      end
    end
  endtask

  task automatic reset_counts();
    integer c;
    for (c = 0; c < NCH; c = c + 1) begin
      updates_seen[c] = 0;
      stops_seen[c]   = 0;
    end
  endtask

  task automatic setup_loops(input integer fll_dumps, input real fll_bn);
    reg [31:0] v;
    reg_write(12'h040, model_coef(0, BN));
    reg_write(12'h044, model_coef(1, BN));
    reg_write(12'h048, model_coef(2, BN));
    reg_write(12'h04C, model_coef(3, fll_bn));
    reg_write(12'h050, 32'd0);
    reg_write(12'h054, model_coef(5, 1.0));
    reg_write(12'h058, 32'd0);
    reg_write(12'h000, 32'h0000_0000);
    reg_write(12'h004, {16'd500, fll_dumps[15:0]});
    reg_write(12'h014, 32'h0000_0307);
  endtask

  // C/N0 below the offset: windows of four dumps with CN0_OFFSET at 10 dB-Hz and both
  // thresholds below it, so that a window with Pc < Pn reads the offset plus a negative log
  // term. Forced windows have a prompt of (v, 0) and early and late words of (v / 2, 0).
  localparam integer CN0_CH = 30;
  localparam integer CN0_OFFSET = 2562;
  localparam integer CN0_LOCK = 2100;
  localparam integer CN0_LOSS = 1500;

  task automatic cn0_status_check(input integer ch, input string what);
    reg [31:0] status;
    integer reference;
    integer want;
    reference = model_expect_lock(ch);
    want = model_expect_cn0(ch);
    reg_write(12'h080, ch);
    reg_read(12'h084, status);
    check(status[15:0] == want[15:0] && status[16] == reference[0] && status[23] == reference[4],
          $sformatf("%s: CHAN_STATUS 0x%08x, model C/N0 %0d, CODE_LOCK %0d", what, status, want,
                    reference[0]));
    stat_rd_chan <= ch[5:0];
    @(posedge clk);
    @(posedge clk);
    check(stat_cn0 == want[15:0], $sformatf("%s: stat_cn0 %0d, model %0d", what, stat_cn0, want));
  endtask

  task automatic cn0_window(input integer ch, input string what);
    bit fll;
    for (int d = 0; d < 4; d++) dump_lock_checked(ch, $sformatf("%s, dump %0d", what, d), fll);
  endtask

  task automatic cn0_below_offset();
    reg [31:0] losses_before;
    reg [31:0] v;
    integer prior;
    integer below;
    integer below_read;
    integer not_positive;
    integer above;
    bit fll;

    reg_write(12'h014, 32'h0000_0202);
    reg_write(12'h018, CN0_OFFSET);
    reg_write(12'h01C, {16'(CN0_LOSS), 16'(CN0_LOCK)});
    reg_write(12'h000, 32'h0000_0000);
    reset_counts();
    lock_fails = 0;
    reg_read(12'h090, losses_before);
    start_channel(CN0_CH, 401, 30.0, 600.0, 0.0, 1);

    // Pc < Pn with the log term below -CN0_OFFSET: the formula's value is negative and clamps
    // to 0, a loss window, then four equal dumps clear the loss count
    check(model_force_window(CN0_CH, 1200, 2870000, 5) != 0, "window with m2 1200, m4 2870000 formed");
    cn0_window(CN0_CH, "C/N0 window below 0");
    check(model_window(CN0_CH, 3) == 100 && model_window(CN0_CH, 4) == 1100 &&
          model_expect_cn0(CN0_CH) == 0, $sformatf(
          "model window has Pc 100, Pn 1100 and C/N0 0 (%0d)", model_expect_cn0(CN0_CH)));
    cn0_status_check(CN0_CH, "C/N0 window below 0");
    for (int d = 0; d < 4; d++) model_force_prompt(CN0_CH, 32'h0018_0000);
    cn0_window(CN0_CH, "C/N0 window Pc > Pn after a window below 0");
    cn0_status_check(CN0_CH, "C/N0 window Pc > Pn after a window below 0");

    // the window of m2 = 1,256 and m4 = 2,876,261: z = 278,811, Pc = 528, Pn = 728
    check(model_force_window(CN0_CH, 1256, 2876261, 1) != 0, "window with m2 1256, m4 2876261 formed");
    cn0_window(CN0_CH, "C/N0 window Pc 528 Pn 728");
    check(model_window(CN0_CH, 0) == 1256 && model_window(CN0_CH, 1) == 2876261 &&
          model_window(CN0_CH, 3) == 528 && model_window(CN0_CH, 4) == 728, $sformatf(
          "model moments m2 %0d m4 %0d Pc %0d Pn %0d", model_window(CN0_CH, 0),
          model_window(CN0_CH, 1), model_window(CN0_CH, 3), model_window(CN0_CH, 4)));
    check(model_expect_cn0(CN0_CH) == 2209, $sformatf(
          "model C/N0 of Pc 528 and Pn 728 at offset 2562 is 2209 (%0d)", model_expect_cn0(CN0_CH)));
    cn0_status_check(CN0_CH, "C/N0 window Pc 528 Pn 728");

    // one large dump and three small ones: z < 0, a loss window
    model_force_prompt(CN0_CH, 32'h0018_0000);
    for (int d = 0; d < 3; d++) model_force_prompt(CN0_CH, 64);
    cn0_window(CN0_CH, "C/N0 window z < 0");
    check(model_window(CN0_CH, 2) <= 0 && model_expect_cn0(CN0_CH) == 0, $sformatf(
          "model window has z %0d and C/N0 0", model_window(CN0_CH, 2)));
    cn0_status_check(CN0_CH, "C/N0 window z < 0");

    // four equal dumps: Pc > Pn
    for (int d = 0; d < 4; d++) model_force_prompt(CN0_CH, 32'h0018_0000);
    cn0_window(CN0_CH, "C/N0 window Pc > Pn");
    check(model_window(CN0_CH, 3) > model_window(CN0_CH, 4) && model_expect_cn0(CN0_CH) > CN0_OFFSET,
          "model window has Pc > Pn");
    cn0_status_check(CN0_CH, "C/N0 window Pc > Pn");

    // Pc < Pn between LOSS and LOCK
    check(model_force_window(CN0_CH, 1200, 2718396, 2) != 0, "window with m2 1200, m4 2718396 formed");
    cn0_window(CN0_CH, "C/N0 window between the thresholds");
    check(model_window(CN0_CH, 3) < model_window(CN0_CH, 4) && model_expect_cn0(CN0_CH) >= CN0_LOSS &&
          model_expect_cn0(CN0_CH) < CN0_LOCK, $sformatf(
          "model C/N0 %0d between LOSS and LOCK", model_expect_cn0(CN0_CH)));
    cn0_status_check(CN0_CH, "C/N0 window between the thresholds");

    // two windows with Pc < Pn under LOSS and above 0: the second stops the channel
    check(model_force_window(CN0_CH, 1500, 4413000, 3) != 0, "window with m2 1500, m4 4413000 formed");
    cn0_window(CN0_CH, "C/N0 window under LOSS");
    check(model_window(CN0_CH, 3) < model_window(CN0_CH, 4) && model_expect_cn0(CN0_CH) > 0 &&
          model_expect_cn0(CN0_CH) < CN0_LOSS, $sformatf(
          "model C/N0 %0d under LOSS", model_expect_cn0(CN0_CH)));
    cn0_status_check(CN0_CH, "C/N0 window under LOSS");
    check(stops_seen[CN0_CH] == 0, "no stop before the second loss window");
    check(model_force_window(CN0_CH, 1500, 4413000, 4) != 0, "second window under LOSS formed");
    for (int d = 0; d < 3; d++) dump_lock_checked(CN0_CH, "C/N0 second window under LOSS", fll);
    dump_await(CN0_CH, prior);
    check(stops_seen[CN0_CH] == 1, $sformatf(
          "the second window under LOSS stops the channel (%0d stops)", stops_seen[CN0_CH]));
    reg_read(12'h090, v);
    check(v == losses_before + 1, $sformatf("LOSSES counts one loss (%0d)", v - losses_before));

    // noise-like windows: a weak signal, then noise alone, every window against the model,
    // in windows of four dumps and then of sixteen, where Pc < Pn is more frequent
    below = 0;
    below_read = 0;
    not_positive = 0;
    above = 0;
    for (int c = 1; c <= 2; c++) begin
      reg_write(12'h014, (c == 1) ? 32'h0000_FF02 : 32'h0000_FF04);
      start_channel(CN0_CH + c, 401 + c, 27.0, -800.0, 0.0, 1);
      for (int n = 0; n < 64 - 16 * c; n++) begin
        if (n == 32 - 8 * c) model_set_signal(CN0_CH + c, 0, 27.0);
        for (int k = 0; k < c * c; k++) begin
          cn0_window(CN0_CH + c, $sformatf("C/N0 noise-like window %0d of channel %0d", n, CN0_CH + c));
        end
        cn0_status_check(CN0_CH + c, $sformatf("C/N0 noise-like window %0d of channel %0d", n,
                                               CN0_CH + c));
        if (model_window(CN0_CH + c, 2) <= 0) not_positive = not_positive + 1;
        else if (model_window(CN0_CH + c, 3) < model_window(CN0_CH + c, 4)) begin
          below = below + 1;
          if (model_expect_cn0(CN0_CH + c) > 0) below_read = below_read + 1;
        end else above = above + 1;
      end
    end
    $display("C/N0 below the offset: %0d noise-like windows with Pc < Pn (%0d above 0), %0d with z <= 0, %0d with Pc >= Pn",
             below, below_read, not_positive, above);
    check(below_read >= 4, $sformatf("noise-like windows with Pc < Pn and a C/N0 above 0 (%0d)",
                                     below_read));
    check(lock_fails == 0, $sformatf("lock flags equal the reference in the C/N0 windows (%0d differ)",
                                     lock_fails));

    // reset values
    reg_write(12'h014, 32'h0000_0307);
    reg_write(12'h018, 32'd7680);
    reg_write(12'h01C, 32'h1E00_2000);
  endtask

  initial begin : main
    integer c;
    real sum_sq[$];
    integer counted[$];
    integer chans[$];
    real sigma_deg, formula;
    real levels[3];
    reg [31:0] v;
    bit err;
    int w[16];
    integer prior;
    integer n;
    integer pll_run;
    integer pll_runs;
    integer hist_before;
    bit pull_ok;
    bit fll_now;
    bit sync_seen;
    real cn0_error;
    real cn0_worst;
    integer cn0_fails;

    if (!$value$plusargs("duration_ms=%d", duration_ms)) duration_ms = 3000;
    if (!$value$plusargs("trial=%d", trial)) trial = 0;
    for (c = 0; c < NCH; c = c + 1) gen_of[c] = 8'd0;
    reset_counts();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    // register reset values and refused writes
    reg_read(12'h004, v);
    check(v == 32'h01F4_0064, "MODE reset value");
    reg_read(12'h028, v);
    check(v == 32'h6000_4D03, "REACQ_JOB1 reset value");
    rb_access(1'b1, 12'h014, 32'h0000_0301, v, err);
    check(err, "CN0_CTRL with LOG2 = 1 is refused");
    rb_access(1'b0, 12'h0FC, 32'd0, v, err);
    check(err, "undefined offset answers an error");
    rb_access(1'b1, 12'h084, 32'd0, v, err);
    check(err, "write of CHAN_STATUS answers an error");

    // offset 0x05C, one past KD2, is the first coefficient index past the registers
    reg_write(12'h058, 32'h0001_2345);
    rb_access(1'b1, 12'h05C, 32'h0000_7777, v, err);
    check(err, "write one past KD2 answers an error");
    rb_access(1'b0, 12'h05C, 32'd0, v, err);
    check(err && v == 32'd0, "read one past KD2 answers an error and zero");
    reg_read(12'h058, v);
    check(v == 32'h0001_2345, "KD2 keeps its value after the write one past it");
    reg_write(12'h058, 32'd0);

    // a narrow FLL for 400 dumps: at 35 dB-Hz a 10 Hz FLL on 1 ms dumps hands over with
    // errors of 20 Hz and more, which the PLL cannot pull in
    setup_loops(400, FLL_BN);

    // target 3: jitter at 35, 40 and 45 dB-Hz, one channel each, pooled over the run
    levels[0] = 35.0;
    levels[1] = 40.0;
    levels[2] = 45.0;
    for (c = 0; c < 3; c = c + 1) begin
      start_channel(c, 11 + c + 1000 * trial, levels[c], 1500.0 - 700.0 * c, 15.0, 1);
      sum_sq.push_back(0.0);
      counted.push_back(0);
      chans.push_back(c);
    end
    run_loop(chans, duration_ms, 1000, sum_sq, counted);
    for (c = 0; c < 3; c = c + 1) begin
      sigma_deg = 360.0 * $sqrt(sum_sq[c] / counted[c]);
      formula   = model_sigma_formula(BN, levels[c]);
      $display("jitter %0.0f dB-Hz: %0.3f deg over %0d dumps, formula %0.3f deg, ratio %0.3f",
               levels[c], sigma_deg, counted[c], formula, sigma_deg / formula);
      $display("jitter sums %0.0f %0.12e %0d %0.6f", levels[c], sum_sq[c], counted[c], formula);
      check(sigma_deg <= 1.25 * formula && sigma_deg >= 0.75 * formula, $sformatf(
            "jitter at %0.0f dB-Hz within 25%% of the formula", levels[c]));
      stat_rd_chan <= c[5:0];
      @(posedge clk);
      @(posedge clk);
      check(stat_lock[1] && !stat_lock[2], $sformatf("phase lock at %0.0f dB-Hz", levels[c]));
      check(stat_lock[7] && stat_cn0 == model_expect_cn0(c) [15:0], $sformatf(
            "C/N0 read equals the reference (%0d)", stat_cn0));
      $display("C/N0 estimate %0.0f dB-Hz channel: %0.2f dB-Hz", levels[c], stat_cn0 / 256.0);
      check(stat_cn0 / 256.0 > levels[c] - 2.0 && stat_cn0 / 256.0 < levels[c] + 2.0, $sformatf(
            "C/N0 estimate within 2 dB at %0.0f dB-Hz", levels[c]));
      check(stat_lock[4], $sformatf("bit sync at %0.0f dB-Hz", levels[c]));
      check(stat_lock[3], "slip flag set after FLL mode");
    end

    if ($test$plusargs("jitter_only")) begin
      check(exact_checks > 0 && exact_fails == 0, $sformatf(
            "%0d updates equal to the fixed-point reference, %0d differ", exact_checks, exact_fails
            ));
      $display("tb_trk: %0d passed, %0d failed", passed, failed);
      if (failed != 0) $error("tb_trk failed");
      // the block must not go on, since $finish takes effect at the end of the time step
      $finish;
      forever @(posedge clk);
    end

    // slip flag: clear, then a stop sets it
    reg_write(12'h088, 32'd2);
    stat_rd_chan <= 6'd2;
    @(posedge clk);
    @(posedge clk);
    check(!stat_lock[3], "slip flag cleared by SLIP_CLEAR");

    // pull-in from a 250 Hz handoff error with a four-quadrant fll on a pilot signal
    reg_write(12'h000, 32'h0000_0004);
    reg_write(12'h004, {16'd500, 16'd300});
    reg_write(12'h04C, model_coef(3, 10.0));
    sum_sq.delete();
    counted.delete();
    chans.delete();
    start_channel(5, 77, 45.0, -2200.0, 250.0, 0);
    chans.push_back(5);
    sum_sq.push_back(0.0);
    counted.push_back(0);
    run_loop(chans, 700, 500, sum_sq, counted);
    $display("pull-in: frequency error %0.2f Hz, code error %0.3f chips after 700 ms",
             model_freq_err(5), model_code_err(5));
    check(model_freq_err(5) < 2.0 && model_freq_err(5) > -2.0, "pull-in from 250 Hz");
    stat_rd_chan <= 6'd5;
    @(posedge clk);
    @(posedge clk);
    check(stat_lock[1], "phase lock after pull-in");

    // start resets the state and stale dumps are discarded
    reg_write(12'h000, 32'h0000_0000);
    reg_read(12'h08C, v);
    prior = v;
    model_dump(5, w);
    start_channel(5, 78, 45.0, 900.0, 5.0, 1);
    send_dump(w);
    repeat (200) @(posedge clk);
    reg_read(12'h08C, v);
    check(v == prior + 1, "dump of the old generation discarded and counted");
    check(updates_seen[5] == 700, "no update from a stale dump");
    stat_rd_chan <= 6'd5;
    @(posedge clk);
    @(posedge clk);
    check(stat_lock == 8'b0010_1100, $sformatf("start resets the lock flags (0x%02x)", stat_lock));
    reset_counts();
    run_loop(chans, 300, 300, sum_sq, counted);
    check(model_freq_err(5) < 2.0 && model_freq_err(5) > -2.0,
          "restarted channel tracks the new Doppler");

    // loss of lock, stop through the update slot and the reacquisition job
    reg_write(12'h000, 32'h0000_0010);
    reg_write(12'h024, 32'h00C0_0480);
    reacq_ready <= 1'b0;
    model_set_signal(5, 0, 45.0);
    reset_counts();
    run_loop(chans, 10 * 128, 100000, sum_sq, counted);
    check(stops_seen[5] == 1, "loss of lock stops the channel through the update slot");
    check(loss_events == 1, "loss-of-lock event");
    repeat (64) @(posedge clk);
    check(reacq_valid, "reacquisition job offered");
    check(reacq_job[5:0] == 6'd5 && reacq_job[7:6] == 2'b10 && reacq_job[9:8] == 2'd0,
          "job tag and band");
    check(reacq_job[10] && reacq_job[13:12] == 2'd0 && reacq_job[23:22] == 2'b11,
          "job rate, capture source, dwell and chirp");
    check(reacq_job[29:24] == 6'd5 && reacq_job[31], "job hands off to the lost channel");
    check(reacq_job[32+:32] == 32'h6000_4D03 && reacq_job[64+:32] == 32'd260, "job search words");
    check(reacq_job[192+:8] == gen_of[5] && reacq_job[200], "job generation and check bit");
    check($signed(reacq_job[96+:32]) > 850 && $signed(reacq_job[96+:32]) < 950, $sformatf(
          "job centre Doppler near 900 Hz (%0d)", $signed(reacq_job[96+:32])));
    // a restart of the channel while the job waits leaves the job and its generation check
    start_channel(5, 79, 45.0, 100.0, 0.0, 1);
    repeat (20) @(posedge clk);
    check(reacq_valid && reacq_job[192+:8] == gen_of[5] - 8'd1,
          "waiting job keeps the old generation");
    reacq_ready <= 1'b1;
    @(posedge clk);
    reacq_ready <= 1'b0;
    repeat (3) @(posedge clk);
    check(reacq_events == 1 && !reacq_valid, "job taken once with event 1");

    // reset in mid-traffic, then an access right after release
    model_dump(5, w);
    fork
      send_dump(w);
    join_none
    repeat (2) @(posedge clk);
    rst_n = 1'b0;
    disable fork;
    dump_valid <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    rb_access(1'b0, 12'h004, 32'd0, v, err);
    check(!err && v == 32'h01F4_0064, $sformatf(
          "register read in the first cycle after reset (%08x, %0d)", v, err));
    repeat (150) @(posedge clk);
    check(!upd_valid && !reacq_valid, "no update or job after reset");
    model_reg(32'h000, 32'h0000_0008);
    model_reg(32'h004, 32'h01F4_0064);
    model_reg(32'h014, 32'h0000_0307);
    model_reg(32'h024, 32'h0);
    for (c = 0; c < 7; c = c + 1) model_reg(32'h040 + 4 * c, 0);
    setup_loops(100, 10.0);
    // the shape monitor's B is set while no channel tracks, because a change of B is refused
    // while a channel learns its baseline
    rb_access(1'b1, 12'h0A0, 32'h0001_6040, v, err);
    check(!err, "MON_CTRL with B = 0 written before any channel tracks");
    reset_counts();
    start_channel(7, 99, 40.0, 300.0, 10.0, 1);
    chans.delete();
    chans.push_back(7);
    run_loop(chans, 300, 300, sum_sq, counted);
    check(updates_seen[7] == 300, "updates after reset");

    // pull-in limit: with phase lock out of reach the channel goes back to FLL mode after
    // exactly MODE.PULLIN_DUMPS dumps in PLL mode, so with F = 5 and P = 12 the FLL flag
    // after dump n is (n mod 17) < 5
    reg_write(12'h00C, 32'h007F_FFFF);
    reg_write(12'h004, {16'd12, 16'd5});
    reset_counts();
    lock_fails = 0;
    start_channel(10, 123, 45.0, 700.0, 2.0, 1);
    pull_ok  = 1'b1;
    pll_runs = 0;
    pll_run  = 0;
    for (n = 1; n <= 40; n = n + 1) begin
      dump_lock_checked(10, $sformatf("pull-in limit, dump %0d", n), fll_now);
      if (fll_now !== (((n % 17) < 5) ? 1'b1 : 1'b0)) pull_ok = 1'b0;
      if (!fll_now) begin
        pll_run = pll_run + 1;
      end else if (pll_run != 0) begin
        if (pll_run != 12) pull_ok = 1'b0;
        pll_runs = pll_runs + 1;
        pll_run  = 0;
      end
    end
    check(pull_ok && pll_runs == 2, $sformatf(
          "PLL mode lasts exactly PULLIN_DUMPS dumps without phase lock (%0d runs)", pll_runs));
    check(lock_fails == 0, $sformatf(
          "lock flags equal the reference in the pull-in limit (%0d differ)", lock_fails));

    // bit-edge histogram at a code period count whose nibble sum folds to exactly 20
    // (0x1FFFFFB8, k mod 20 = 0, a data bit edge): its transition must count in bin 0, so
    // that the next edge in bin 0 reaches BITSYNC.HIGH
    reg_write(12'h00C, 32'h0008_0000);
    reg_write(12'h004, {16'd500, 16'd100});
    reg_write(12'h020, 32'h0000_3F3F);
    reset_counts();
    lock_fails = 0;
    start_channel(11, 321, 45.0, -900.0, 3.0, 1);
    model_set_count(11, EDGE_COUNT - 401);
    for (n = 0; n < 400; n = n + 1) begin
      dump_lock_checked(11, $sformatf("histogram run-in, dump %0d", n), fll_now);
    end
    stat_rd_chan <= 6'd11;
    @(posedge clk);
    @(posedge clk);
    check(stat_lock[1], "phase lock before the histogram count at a fold of 20");
    hist_before = model_expect_hist(11, 0);
    reg_write(12'h020, {18'd0, 6'd63, 2'd0, hist_before[5:0] + 6'd2});
    dump_lock_checked(11, "histogram at the fold of 20", fll_now);
    check(model_expect_hist(11, 0) == hist_before + 1,
          "the dump at the fold of 20 has a transition counted in bin 0 by the reference");
    sync_seen = 1'b0;
    for (n = 0; n < 200 && !sync_seen; n = n + 1) begin
      dump_lock_checked(11, $sformatf("histogram after the fold, dump %0d", n), fll_now);
      stat_rd_chan <= 6'd11;
      @(posedge clk);
      @(posedge clk);
      sync_seen = stat_lock[4];
    end
    check(sync_seen && model_expect_bin_edge(11) == 0, $sformatf(
          "bit sync in bin 0 after the second edge (bin %0d)", model_expect_bin_edge(11)));
    check(lock_fails == 0, $sformatf(
          "lock flags equal the reference around the fold of 20 (%0d differ)", lock_fails));
    reg_write(12'h020, 32'h0000_030A);

    // C/N0 at -5,000, 0 and +5,000 Hz with dumps a quarter of the usual scale, as the
    // correlator gives them on the top level's target 3 band: every 32-dump window must
    // read within 1 dB of the moments of the same dumps in double precision
    reg_write(12'h004, {16'd500, 16'd1});
    reg_write(12'h014, 32'h0000_0305);
    reset_counts();
    chans.delete();
    sum_sq.delete();
    counted.delete();
    for (c = 0; c < 3; c = c + 1) begin
      start_channel(20 + c, 77 + c, 35.0, -5000.0 + 5000.0 * c, 0.0, 1);
      model_set_scale(20 + c, 16384.0);
      chans.push_back(20 + c);
      sum_sq.push_back(0.0);
      counted.push_back(0);
    end
    cn0_worst = 0.0;
    cn0_fails = 0;
    for (n = 0; n < 16; n = n + 1) begin
      reset_counts();
      run_loop(chans, 32, 0, sum_sq, counted);
      for (c = 0; c < 3; c = c + 1) begin
        stat_rd_chan <= 6'd20 + c[5:0];
        @(posedge clk);
        @(posedge clk);
        cn0_error = stat_cn0 / 256.0 - model_cn0_exact(20 + c);
        if (cn0_error < 0.0) cn0_error = -cn0_error;
        if (cn0_error > cn0_worst) cn0_worst = cn0_error;
        if (cn0_error > 1.0 && cn0_fails < 5) begin
          $display("ERROR: channel %0d window %0d: C/N0 %0.2f dB-Hz, moments %0.2f dB-Hz", 20 + c, n,
                   stat_cn0 / 256.0, model_cn0_exact(20 + c));
        end
        if (cn0_error > 1.0) cn0_fails = cn0_fails + 1;
      end
    end
    $display("C/N0 at +-5 kHz, small dumps: worst %0.2f dB from the moments over 48 windows", cn0_worst);
    check(cn0_fails == 0, $sformatf(
          "C/N0 of small dumps at -5, 0 and +5 kHz within 1 dB of the moments (%0d windows off)",
          cn0_fails));
    setup_loops(400, FLL_BN);
    mon_smoke();
    cn0_below_offset();

    check(exact_checks > 0 && exact_fails == 0, $sformatf(
          "%0d updates equal to the fixed-point reference, %0d differ", exact_checks, exact_fails));
    $display("tb_trk: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_trk failed");
    $finish;
  end

  initial begin
    #(400_000_000);
    $display("tb_trk: %0d passed, %0d failed (watchdog)", passed, failed + 1);
    $error("watchdog");
    $finish;
  end

endmodule
