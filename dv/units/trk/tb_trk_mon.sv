`timescale 1ns / 1ps

module tb_trk_mon;

  localparam integer NCH = 64;
  localparam real BN = 15.0;
  localparam real FLL_BN = 1.5;

  // monitor settings of every detection and false-flag trial
  localparam [31:0] MON_CTRL_TRIAL = 32'h0005_6281;
  localparam [31:0] MON_SHIFT_TRIAL = 32'h0000_0606;
  localparam integer MON_SH = 6;
  localparam [31:0] MON_TOL0_TRIAL = 32'h07AE_07AE;
  localparam [31:0] MON_TOL1_TRIAL = 32'h02E1_02E1;
  localparam [31:0] MON_LIM_TRIAL = 32'h7FFF_7FFF;

  // directed cases: 16-dump windows, a baseline of two windows, two deviations set DISTORT
  localparam [31:0] MON_CTRL_DIRECTED = 32'h0002_6141;

  localparam [11:0] A_MON_CTRL = 12'h0A0;
  localparam [11:0] A_MON_SHIFT = 12'h0A4;
  localparam [11:0] A_MON_NOISE0 = 12'h0A8;
  localparam [11:0] A_MON_NOISE1 = 12'h0AC;
  localparam [11:0] A_MON_TOL0 = 12'h0B0;
  localparam [11:0] A_MON_TOL1 = 12'h0B4;
  localparam [11:0] A_MON_LIM0_0 = 12'h0B8;
  localparam [11:0] A_MON_LIM1_0 = 12'h0BC;
  localparam [11:0] A_MON_LIM0_1 = 12'h0C0;
  localparam [11:0] A_MON_LIM1_1 = 12'h0C4;
  localparam [11:0] A_MON_SEL = 12'h0C8;
  localparam [11:0] A_MON_METRIC0 = 12'h0CC;
  localparam [11:0] A_MON_BASE0 = 12'h0D4;
  localparam [11:0] A_MON_BASE1 = 12'h0D8;
  localparam [11:0] A_MON_STATE = 12'h0DC;
  localparam [11:0] A_MON_DISTORT_LO = 12'h0E0;
  localparam [11:0] A_MON_DISTORT_HI = 12'h0E4;
  localparam [11:0] A_MON_DISTORT_EN_LO = 12'h0E8;
  localparam [11:0] A_MON_DISTORT_EN_HI = 12'h0EC;
  localparam [11:0] A_MON_STALE = 12'h0F0;
  localparam [11:0] A_MON_OVERRUN = 12'h0F4;
  localparam [11:0] A_MON_WINDOWS = 12'h0F8;

  localparam integer FLAG_GAP = 32'h0100_0000;
  localparam integer FLAG_SAT = 32'h0200_0000;
  localparam integer FLAG_BLANK = 32'h0400_0000;
  localparam integer FLAG_SETTLE = 32'h0800_0000;
  localparam integer FLAG_DEADLINE = 32'h1000_0000;

  import "DPI-C" function void model_reg(
    input int which,
    input int value
  );
  import "DPI-C" function int model_coef(
    input int  which,
    input real bn
  );
  import "DPI-C" function void mon_gen_start(
    input int  ch,
    input int  gen,
    input int  seed,
    input real cn0,
    input real doppler,
    input real doppler_err,
    input real code_err,
    input int  spoof,
    input int  fade,
    input int  early,
    input int  very_early,
    input int  band
  );
  import "DPI-C" function int mon_gen_cfg_word(
    input int ch,
    input int word
  );
  import "DPI-C" function void mon_gen_dump(
    input  int ch,
    output int w [16]
  );
  import "DPI-C" function void mon_gen_flags(
    input int ch,
    input int flags
  );
  import "DPI-C" function void mon_gen_spacings(
    input int ch,
    input int early,
    input int very_early
  );
  import "DPI-C" function int mon_gen_update(
    input int ch,
    input int tag,
    input int code_rate,
    input int carr_rate,
    input int stop
  );
  import "DPI-C" function real mon_gen_delta(input int ch);
  import "DPI-C" function int mon_gen_noise(
    input int ch,
    input int shift
  );
  import "DPI-C" function void mm_reset(input int channels);
  import "DPI-C" function void mm_dump(
    input longint cycle,
    input int     w [16]
  );
  import "DPI-C" function void mm_start(
    input longint cycle,
    input int     ch,
    input int     gen,
    input int     cfg3
  );
  import "DPI-C" function void mm_stop(
    input longint cycle,
    input int     ch
  );
  import "DPI-C" function void mm_recfg(
    input longint cycle,
    input int     ch,
    input int     spacing
  );
  import "DPI-C" function void mm_lost(
    input longint cycle,
    input int     ch
  );
  import "DPI-C" function int mm_claims(input int offset);
  import "DPI-C" function int mm_write(
    input longint cycle,
    input int     offset,
    input int     data,
    input int     strobe
  );
  import "DPI-C" function int mm_read(
    input  longint cycle,
    input  int     offset,
    output int     data
  );
  import "DPI-C" function void mm_stat(
    input  longint cycle,
    input  int     ch,
    output int     w [3]
  );
  import "DPI-C" function int mm_irq(input longint cycle);
  import "DPI-C" function longint mm_chan(
    input longint cycle,
    input int     ch,
    input int     what
  );
  import "DPI-C" function longint mm_pending_outcome(
    input longint cycle,
    input int     ch
  );
  import "DPI-C" function int mm_entry_waiting(
    input longint cycle,
    input int     ch
  );
  import "DPI-C" function longint mm_counter(
    input longint cycle,
    input int     which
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
  reg recfg_valid = 1'b0;
  reg [5:0] recfg_chan = 6'd0;
  reg [9:0] recfg_spacing = 10'd0;
  wire upd_valid;
  wire [5:0] upd_chan;
  wire [7:0] upd_gen;
  wire [15:0] upd_tag;
  wire [31:0] upd_code_rate;
  wire [31:0] upd_carr_rate;
  wire upd_stop;
  wire reacq_valid;
  reg reacq_ready = 1'b1;
  wire [255:0] reacq_job;
  reg [5:0] stat_rd_chan = 6'd0;
  wire [15:0] stat_cn0;
  wire [7:0] stat_lock;
  wire [95:0] stat_mon;
  wire mon_irq;
  wire [1:0] evt;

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
      .recfg_valid(recfg_valid),
      .recfg_chan(recfg_chan),
      .recfg_spacing(recfg_spacing),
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
      .evt(evt)
  );

  integer passed = 0;
  integer failed = 0;
  integer stat_checks = 0;
  integer stat_fails = 0;
  integer irq_checks = 0;
  integer irq_fails = 0;
  integer reg_checks = 0;
  integer reg_fails = 0;
  integer update_checks = 0;
  integer update_fails = 0;
  integer losses = 0;
  integer answer_checks = 0;
  integer answer_fails = 0;
  integer round_updates = 0;
  integer round_missing = 0;
  integer updates_seen[0:NCH-1];
  bit lost[0:NCH-1];
  reg [7:0] gen_of[0:NCH-1];
  reg [7:0] lock_seen[0:NCH-1];
  reg [95:0] mon_seen[0:NCH-1];
  bit ever_distort[0:NCH-1];
  longint cyc = 0;
  longint last_take = 0;
  reg [5:0] prev_rd_chan = 6'd0;
  bit prev_rd_valid = 1'b0;
  integer sweep_n = 1;
  bit active[0:NCH-1];

  // expected register answers, in request order
  int exp_kind[$];
  int exp_ok[$];
  int exp_data[$];
  int exp_addr[$];
  longint exp_cycle[$];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed = passed + 1;
    end else begin
      failed = failed + 1;
      $display("FAIL: %s", what);
    end
  endtask

  // every cycle: stat_mon, mon_irq and the monitor's register answers against the model,
  // then the cycle's events into the model; a query of cycle c comes before the events of c
  always @(posedge clk) begin : observer
    int w[16];
    int s[3];
    int d;
    int ok;
    integer i;
    if (rst_n) begin
      if (prev_rd_valid) begin
        mm_stat(cyc - 1, int'(prev_rd_chan), s);
        stat_checks = stat_checks + 1;
        if (stat_mon !== {s[2], s[1], s[0]}) begin
          stat_fails = stat_fails + 1;
          if (stat_fails <= 10)
            $display("ERROR: cycle %0d: stat_mon of channel %0d %024x, model %08x%08x%08x", cyc, prev_rd_chan,
                     stat_mon, s[2], s[1], s[0]);
        end
        lock_seen[prev_rd_chan] = stat_lock;
        mon_seen[prev_rd_chan] = stat_mon;
        if (stat_mon[66]) ever_distort[prev_rd_chan] = 1'b1;
      end
      irq_checks = irq_checks + 1;
      ok = mm_irq(cyc);
      if (mon_irq !== (ok != 0)) begin
        irq_fails = irq_fails + 1;
        if (irq_fails <= 10) $display("ERROR: cycle %0d: mon_irq %0b, model %0d", cyc, mon_irq, ok);
      end
      if (rb_req) begin
        exp_addr.push_back(int'(rb_addr));
        exp_cycle.push_back(cyc);
        if (mm_claims(int'(rb_addr)) != 0 && rb_write) begin
          exp_kind.push_back(1);
          exp_ok.push_back(mm_write(cyc, int'(rb_addr), rb_wdata, int'(rb_wstrb)));
          exp_data.push_back(0);
        end else if (mm_claims(int'(rb_addr)) != 0) begin
          exp_kind.push_back(2);
          ok = mm_read(cyc, int'(rb_addr), d);
          exp_ok.push_back(ok);
          exp_data.push_back(d);
        end else begin
          exp_kind.push_back(0);
          exp_ok.push_back(0);
          exp_data.push_back(0);
        end
      end
      if (rb_ack) begin
        if (exp_kind.size() == 0) begin
          reg_fails = reg_fails + 1;
          $display("ERROR: cycle %0d: register answer with no request", cyc);
        end else begin
          // every register of the window answers two cycles after its request
          answer_checks = answer_checks + 1;
          if (cyc - exp_cycle[0] != 2) begin
            answer_fails = answer_fails + 1;
            if (answer_fails <= 10)
              $display("ERROR: cycle %0d: answer to the request of 0x%03x in cycle %0d, expected in cycle %0d", cyc,
                       exp_addr[0], exp_cycle[0], exp_cycle[0] + 2);
          end
          if (exp_kind[0] != 0) begin
            reg_checks = reg_checks + 1;
            if (rb_err !== (exp_ok[0] == 0) || (exp_kind[0] == 2 && exp_ok[0] != 0 && rb_rdata !== exp_data[0]))
                begin
              reg_fails = reg_fails + 1;
              if (reg_fails <= 10)
                $display("ERROR: cycle %0d: %s 0x%03x answered err %0b data %08x, model err %0d data %08x", cyc,
                         exp_kind[0] == 1 ? "write" : "read", exp_addr[0], rb_err, rb_rdata, exp_ok[0] == 0,
                         exp_data[0]);
            end
          end
          void'(exp_kind.pop_front());
          void'(exp_ok.pop_front());
          void'(exp_data.pop_front());
          void'(exp_addr.pop_front());
          void'(exp_cycle.pop_front());
        end
      end
      if (dump_valid && dump_ready) begin
        for (i = 0; i < 16; i = i + 1) w[i] = dump_rec[32*i+:32];
        mm_dump(cyc, w);
        last_take = cyc;
      end
      if (start_valid) mm_start(cyc, int'(start_chan), int'(start_gen), start_cfg[127:96]);
      if (chan_stop_valid) mm_stop(cyc, int'(chan_stop_chan));
      if (recfg_valid) mm_recfg(cyc, int'(recfg_chan), int'(recfg_spacing));
      if (upd_valid) begin
        updates_seen[upd_chan] = updates_seen[upd_chan] + 1;
        update_checks = update_checks + 1;
        if (upd_stop) begin
          mm_lost(cyc, int'(upd_chan));
          lost[upd_chan] = 1'b1;
          losses = losses + 1;
        end
        if (mon_gen_update(int'(upd_chan), int'(upd_tag), upd_code_rate, upd_carr_rate, int'(upd_stop)) != 0 ||
            upd_gen != gen_of[upd_chan])
          update_fails = update_fails + 1;
      end
      prev_rd_chan  = stat_rd_chan;
      prev_rd_valid = 1'b1;
    end
    cyc = cyc + 1;
  end

  // stat_rd_chan sweeps the channels in use, one per cycle
  always @(posedge clk) begin
    if (rst_n) stat_rd_chan <= (int'(stat_rd_chan) + 1 >= sweep_n) ? 6'd0 : stat_rd_chan + 6'd1;
  end

  task automatic rb_access(input bit write, input [11:0] addr, input [31:0] data, input [3:0] strobe,
                           output [31:0] rdata, output bit err);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_write <= write;
    rb_addr  <= addr;
    rb_wdata <= data;
    rb_wstrb <= strobe;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    rdata = rb_rdata;
    err   = rb_err;
  endtask

  // a request in exactly the given cycle
  task automatic rb_access_at(input longint at, input bit write, input [11:0] addr, input [31:0] data,
                              output [31:0] rdata, output bit err);
    while (cyc < at) @(negedge clk);
    check(cyc == at, $sformatf("request placed in cycle %0d (%0d)", at, cyc));
    rb_req   = 1'b1;
    rb_write = write;
    rb_addr  = addr;
    rb_wdata = data;
    rb_wstrb = 4'hF;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    rdata = rb_rdata;
    err   = rb_err;
  endtask

  task automatic reg_write(input [11:0] addr, input [31:0] data);
    reg [31:0] unused;
    bit err;
    rb_access(1'b1, addr, data, 4'hF, unused, err);
    check(!err, $sformatf("register write 0x%03x answered without error", addr));
    model_reg(int'(addr), data);
  endtask

  task automatic reg_read(input [11:0] addr, output [31:0] data);
    bit err;
    rb_access(1'b0, addr, 32'd0, 4'hF, data, err);
    check(!err, $sformatf("register read 0x%03x answered without error", addr));
  endtask

  task automatic start_channel(input integer ch, input integer seed, input real cn0, input int spoof,
                               input int fade, input int early, input int very_early, input int band);
    gen_of[ch] = gen_of[ch] + 8'd1;
    mon_gen_start(ch, int'(gen_of[ch]), seed, cn0, 1500.0 - 47.0 * ch, 3.0, 0.0, spoof, fade, early,
                  very_early, band);
    @(posedge clk);
    start_valid <= 1'b1;
    start_chan <= ch[5:0];
    start_gen <= gen_of[ch];
    start_cfg <= {
      mon_gen_cfg_word(ch, 3), mon_gen_cfg_word(ch, 2), mon_gen_cfg_word(ch, 1), mon_gen_cfg_word(ch, 0)
    };
    @(posedge clk);
    start_valid <= 1'b0;
    active[ch] = 1'b1;
    lost[ch] = 1'b0;
    updates_seen[ch] = 0;
  endtask

  task automatic reconfigure(input integer ch, input int early, input int very_early);
    mon_gen_spacings(ch, early, very_early);
    @(posedge clk);
    recfg_valid <= 1'b1;
    recfg_chan <= ch[5:0];
    recfg_spacing <= {very_early[4:0], early[4:0]};
    @(posedge clk);
    recfg_valid <= 1'b0;
  endtask

  // valid falls one cycle after the dump is taken, as in the tracking testbench
  task automatic send_dump(input int w[16]);
    integer i;
    for (i = 0; i < 16; i = i + 1) dump_rec[32*i+:32] <= w[i];
    dump_valid <= 1'b1;
    @(posedge clk);
    while (!dump_ready) @(posedge clk);
    dump_valid <= 1'b0;
    @(posedge clk);
  endtask

  // one dump of every active channel, then every update back; a channel stopped by a loss of
  // lock has its dumps discarded as stale, so none of its updates is expected
  task automatic round();
    int w[16];
    integer ch, wait_cycles;
    integer expect_updates[0:NCH-1];
    bit expected[0:NCH-1];
    for (ch = 0; ch < NCH; ch = ch + 1) begin
      expect_updates[ch] = updates_seen[ch];
      expected[ch] = active[ch] && !lost[ch];
      if (active[ch]) begin
        mon_gen_dump(ch, w);
        send_dump(w);
        if (expected[ch]) expect_updates[ch] = expect_updates[ch] + 1;
      end
    end
    for (ch = 0; ch < NCH; ch = ch + 1) begin
      wait_cycles = 0;
      while (expected[ch] && updates_seen[ch] < expect_updates[ch] && wait_cycles < 400) begin
        @(posedge clk);
        wait_cycles = wait_cycles + 1;
      end
      if (expected[ch]) begin
        round_updates = round_updates + 1;
        if (updates_seen[ch] < expect_updates[ch]) begin
          round_missing = round_missing + 1;
          check(1'b0, $sformatf("cycle %0d: the update of channel %0d's dump of the round did not return", cyc, ch));
        end
      end
    end
  endtask

  task automatic setup_loops();
    reg_write(12'h040, model_coef(0, BN));
    reg_write(12'h044, model_coef(1, BN));
    reg_write(12'h048, model_coef(2, BN));
    reg_write(12'h04C, model_coef(3, FLL_BN));
    reg_write(12'h050, 32'd0);
    reg_write(12'h054, model_coef(5, 1.0));
    reg_write(12'h058, 32'd0);
    reg_write(12'h000, 32'h0000_0000);
    reg_write(12'h004, {16'd500, 16'd400});
    reg_write(12'h014, 32'h0000_0307);
    reg_write(12'h01C, 32'h1000_2000);
  endtask

  task automatic setup_monitor(input [31:0] ctrl);
    reg_write(A_MON_SHIFT, MON_SHIFT_TRIAL);
    reg_write(A_MON_NOISE0, mon_gen_noise(0, MON_SH));
    reg_write(A_MON_NOISE1, mon_gen_noise(0, MON_SH));
    reg_write(A_MON_TOL0, MON_TOL0_TRIAL);
    reg_write(A_MON_TOL1, MON_TOL1_TRIAL);
    reg_write(A_MON_LIM0_0, MON_LIM_TRIAL);
    reg_write(A_MON_LIM1_0, MON_LIM_TRIAL);
    reg_write(A_MON_LIM0_1, MON_LIM_TRIAL);
    reg_write(A_MON_LIM1_1, MON_LIM_TRIAL);
    reg_write(A_MON_CTRL, ctrl);
  endtask

  // register reset values and refused writes, literal from the register table
  task automatic register_checks();
    reg [31:0] v;
    bit err;
    integer i;
    reg [11:0] ro[$];
    reg_read(A_MON_CTRL, v);
    check(v == 32'h0004_6280, $sformatf("MON_CTRL reset value (%08x)", v));
    reg_read(A_MON_SHIFT, v);
    check(v == 32'h0000_0404, $sformatf("MON_SHIFT reset value (%08x)", v));
    reg_read(A_MON_NOISE0, v);
    check(v == 0, "MON_NOISE0 reset value");
    reg_read(A_MON_NOISE1, v);
    check(v == 0, "MON_NOISE1 reset value");
    reg_read(A_MON_TOL0, v);
    check(v == 32'h0333_0333, "MON_TOL0 reset value");
    reg_read(A_MON_TOL1, v);
    check(v == 32'h0333_0333, "MON_TOL1 reset value");
    for (i = 0; i < 4; i = i + 1) begin
      reg_read(12'(A_MON_LIM0_0 + 4 * i), v);
      check(v == 32'h7FFF_7FFF, $sformatf("MON_LIM register %0d reset value", i));
    end
    for (i = 32'h0C8; i <= 32'h0F8; i = i + 4) begin
      reg_read(i[11:0], v);
      check(v == 0, $sformatf("monitor register 0x%03x resets to 0 (%08x)", i, v));
    end
    check(!mon_irq && stat_mon == 96'd0, "mon_irq and stat_mon are 0 after reset");

    // refused values change nothing
    rb_access(1'b1, A_MON_CTRL, 32'h0004_6231, 4'hF, v, err);
    check(err, "MON_CTRL with W = 3 is refused");
    rb_access(1'b1, A_MON_CTRL, 32'h0004_62B1, 4'hF, v, err);
    check(err, "MON_CTRL with W = 11 is refused");
    rb_access(1'b1, A_MON_CTRL, 32'h0004_6981, 4'hF, v, err);
    check(err, "MON_CTRL with B = 9 is refused");
    rb_access(1'b1, A_MON_CTRL, 32'h0000_6281, 4'hF, v, err);
    check(err, "MON_CTRL with N = 0 is refused");
    rb_access(1'b1, A_MON_CTRL, 32'h0004_6281, 4'h7, v, err);
    check(err, "MON_CTRL with a partial strobe is refused");
    reg_read(A_MON_CTRL, v);
    check(v == 32'h0004_6280, "refused MON_CTRL writes leave the reset value");
    rb_access(1'b1, A_MON_SHIFT, 32'h0000_0411, 4'hF, v, err);
    check(err, "MON_SHIFT with SH_0 = 17 is refused");
    rb_access(1'b1, A_MON_SHIFT, 32'h0000_1104, 4'hF, v, err);
    check(err, "MON_SHIFT with SH_1 = 17 is refused");
    reg_read(A_MON_SHIFT, v);
    check(v == 32'h0000_0404, "refused MON_SHIFT writes leave the reset value");
    ro = '{A_MON_METRIC0, 12'h0D0, A_MON_BASE0, A_MON_BASE1, A_MON_STATE, A_MON_STALE, A_MON_OVERRUN,
           A_MON_WINDOWS};
    foreach (ro[i]) begin
      rb_access(1'b1, ro[i], 32'hFFFF_FFFF, 4'hF, v, err);
      check(err, $sformatf("write of read-only 0x%03x is refused", ro[i]));
    end

    // edge values that are taken, and undefined bits that read zero
    rb_access(1'b1, A_MON_CTRL, 32'hFFFF_F0A0, 4'hF, v, err);
    check(!err, "MON_CTRL with W = 10, B = 0, N = 255 is taken");
    reg_read(A_MON_CTRL, v);
    check(v == 32'h00FF_F0A0, $sformatf("MON_CTRL keeps its fields and reads its undefined bits 0 (%08x)", v));
    rb_access(1'b1, A_MON_CTRL, 32'h0001_0841, 4'hF, v, err);
    check(!err, "MON_CTRL with W = 4, B = 8, N = 1 is taken");
    rb_access(1'b1, A_MON_SHIFT, 32'hFFFF_F0F0, 4'hF, v, err);
    check(!err, "MON_SHIFT with SH_0 = 16, SH_1 = 16 is taken");
    reg_read(A_MON_SHIFT, v);
    check(v == 32'h0000_1010, $sformatf("MON_SHIFT reads its fields alone (%08x)", v));
    reg_write(A_MON_DISTORT_EN_LO, 32'hA5A5_5A5A);
    reg_read(A_MON_DISTORT_EN_LO, v);
    check(v == 32'hA5A5_5A5A, "MON_DISTORT_EN_LO reads back");
    reg_write(A_MON_DISTORT_EN_LO, 32'd0);
    reg_write(A_MON_SEL, 32'hFFFF_FFFF);
    reg_read(A_MON_SEL, v);
    check(v == 32'h0000_003F, "MON_SEL holds six bits");
    reg_write(A_MON_SEL, 32'd0);
    rb_access(1'b1, A_MON_DISTORT_LO, 32'hFFFF_FFFF, 4'hF, v, err);
    check(!err, "W1C of MON_DISTORT_LO with nothing set is taken");
  endtask

  // every channel's read-back registers and the counters, compared by the observer
  task automatic register_sweep(input integer channels);
    reg [31:0] v;
    integer c;
    for (c = 0; c < channels; c = c + 1) begin
      reg_write(A_MON_SEL, c);
      reg_read(A_MON_METRIC0, v);
      reg_read(12'h0D0, v);
      reg_read(A_MON_BASE0, v);
      reg_read(A_MON_BASE1, v);
      reg_read(A_MON_STATE, v);
    end
    reg_read(A_MON_DISTORT_LO, v);
    reg_read(A_MON_DISTORT_HI, v);
    reg_read(A_MON_STALE, v);
    reg_read(A_MON_OVERRUN, v);
    reg_read(A_MON_WINDOWS, v);
  endtask

  task automatic report_compare(input bit rounds);
    $display("compared: stat_mon in %0d cycles (%0d differ), mon_irq in %0d (%0d), %0d register answers (%0d), %0d updates (%0d)",
             stat_checks, stat_fails, irq_checks, irq_fails, reg_checks, reg_fails, update_checks, update_fails);
    $display("model: %0d windows formed, %0d stale, %0d overruns", mm_counter(cyc, 2), mm_counter(cyc, 0),
             mm_counter(cyc, 1));
    check(stat_checks > 0 && stat_fails == 0, $sformatf(
          "stat_mon equal to the model in %0d cycles, %0d differ", stat_checks, stat_fails));
    check(irq_checks > 0 && irq_fails == 0, $sformatf(
          "mon_irq equal to the model in %0d cycles, %0d differ", irq_checks, irq_fails));
    check(reg_checks > 0 && reg_fails == 0, $sformatf(
          "monitor register answers equal to the model: %0d, %0d differ", reg_checks, reg_fails));
    check(update_checks > 0 && update_fails == 0, $sformatf(
          "loop updates equal to the fixed-point reference: %0d, %0d differ", update_checks, update_fails));
    check(exp_kind.size() == 0, "every register request answered");
    $display("answers: %0d two cycles after their requests (%0d not), round updates: %0d expected (%0d missing)",
             answer_checks, answer_fails, round_updates, round_missing);
    check(answer_checks > 0 && answer_fails == 0, $sformatf(
          "register answers two cycles after the request: %0d, %0d not", answer_checks, answer_fails));
    check((round_updates > 0 || !rounds) && round_missing == 0, $sformatf(
          "every update of a round returned: %0d expected, %0d missing", round_updates, round_missing));
  endtask

  // detection trials: DISTORT before the replicas are 0.5 chip apart
  task automatic detection(input integer trials, input integer seed0, input integer need);
    integer c, n, flagged, counted_unlocked, counted_pull_in, done;
    longint counted_before[0:NCH-1];
    real delta_at[0:NCH-1];
    bit seen[0:NCH-1];
    real lo, hi;
    sweep_n = trials;
    for (c = 0; c < trials; c = c + 1) begin
      start_channel(c, seed0 + c, 45.0, 1, 0, 8, 16, 0);
      seen[c] = 1'b0;
      counted_before[c] = 0;
    end
    counted_unlocked = 0;
    counted_pull_in = 0;
    done = 0;
    for (n = 0; n < 5100 && done < trials; n = n + 1) begin
      round();
      if (n % 500 == 499) register_sweep(trials);
      for (c = 0; c < trials; c = c + 1) begin
        if (!lock_seen[c][1]) counted_unlocked = counted_unlocked + int'(mm_chan(cyc, c, 0) - counted_before[c]);
        if (!lock_seen[c][1] && !lock_seen[c][2])
          counted_pull_in = counted_pull_in + int'(mm_chan(cyc, c, 0) - counted_before[c]);
        counted_before[c] = mm_chan(cyc, c, 0);
        if (!seen[c] && ever_distort[c]) begin
          seen[c] = 1'b1;
          delta_at[c] = mon_gen_delta(c);
          active[c] = 1'b0;
          done = done + 1;
        end
      end
    end
    register_sweep(trials);
    flagged = 0;
    lo = 10.0;
    hi = 0.0;
    for (c = 0; c < trials; c = c + 1) begin
      if (seen[c] && delta_at[c] < 0.5) flagged = flagged + 1;
      if (seen[c]) begin
        if (delta_at[c] < lo) lo = delta_at[c];
        if (delta_at[c] > hi) hi = delta_at[c];
        $display("detection trial %0d: DISTORT at a separation of %0.3f chip", seed0 + c, delta_at[c]);
      end else begin
        $display("detection trial %0d: no DISTORT up to a separation of %0.3f chip", seed0 + c, mon_gen_delta(c));
      end
    end
    $display("detection at 45 dB-Hz: %0d of %0d trials flagged before 0.5 chip, separations %0.3f to %0.3f chip",
             flagged, trials, lo, hi);
    $display("S1: %0d dumps counted while PHASE_LOCK read clear, %0d of them in PLL mode", counted_unlocked,
             counted_pull_in);
    check(counted_unlocked > 0, "S1: dumps count while PHASE_LOCK is clear");
    // the count over several runs is checked by mon_summary.py
    if (need > 0)
      check(flagged >= need, $sformatf("detection in at least %0d of %0d trials (%0d)", need, trials, flagged));
  endtask

  // clean and fading trials of 20 s: no DISTORT
  task automatic false_flags(input integer set, input integer trials, input integer seed0, input integer seconds);
    integer c, n, flags[2];
    reg [31:0] lo, hi;
    real level[2];
    integer fade[2];
    level[0] = set == 0 ? 35.0 : 45.0;
    level[1] = 40.0;
    fade[0] = 0;
    fade[1] = set == 0 ? 0 : 1;
    sweep_n = 2 * trials;
    for (c = 0; c < 2 * trials; c = c + 1)
      start_channel(c, seed0 + (c % trials), level[c/trials], 0, fade[c/trials], 8, 16, 0);
    for (n = 0; n < 1000 * seconds; n = n + 1) begin
      round();
      if (n % 1000 == 999) register_sweep(2 * trials);
    end
    reg_read(A_MON_DISTORT_LO, lo);
    reg_read(A_MON_DISTORT_HI, hi);
    flags[0] = 0;
    flags[1] = 0;
    for (c = 0; c < 2 * trials; c = c + 1) begin
      if (ever_distort[c]) begin
        flags[c/trials] = flags[c/trials] + 1;
        $display("false flag: trial %0d at %0.0f dB-Hz%s", seed0 + (c % trials), level[c/trials],
                 fade[c/trials] != 0 ? " with fades" : "");
      end
    end
    for (c = 0; c < 2; c = c + 1) begin
      $display("false flags at %0.0f dB-Hz%s: %0d of %0d trials of %0d s", level[c], fade[c] != 0 ? " with fades" : "",
               flags[c], trials, seconds);
      check(flags[c] == 0, $sformatf("no false flag at %0.0f dB-Hz%s", level[c], fade[c] != 0 ? " with fades" : ""));
    end
    check(lo == 0 && hi == 0, "MON_DISTORT reads zero after the clean trials");
    check(losses == 0, $sformatf("no loss of lock in the clean trials (%0d)", losses));
  endtask

  // design review cases S3 to S5, the reconfigures and a W1C meeting a set
  task automatic directed();
    integer c, n, dumps, k_deadline, k_recfg, k_recfg40, restart_dumps;
    reg [31:0] v, lo, hi, stale_before;
    bit err;
    longint t;
    integer expect_windows[0:NCH-1];
    // wide tolerances keep the band 0 channels clear on 16-dump windows
    reg_write(A_MON_TOL0, 32'h2000_2000);
    reg_write(A_MON_TOL1, 32'h2000_2000);
    reg_write(A_MON_LIM1_1, 32'h7FFF_0000);
    sweep_n = 41;
    for (c = 0; c < 40; c = c + 1) start_channel(c, 500 + c, 45.0, 0, 0, 8, 16, 0);
    start_channel(40, 540, 45.0, 0, 0, 8, 16, 1);
    reg_write(A_MON_DISTORT_EN_HI, 32'h0000_0100);

    // S3: flagged dumps in windows of channels 1 to 4; channel 2 is the plain reference
    k_deadline = 1 + 16 * 2 + 10;
    for (n = 1; n <= 60; n = n + 1) begin
      if (n == 20) mon_gen_flags(1, FLAG_BLANK);
      if (n == 21) mon_gen_flags(1, FLAG_GAP);
      if (n == 22) mon_gen_flags(1, FLAG_SAT | FLAG_BLANK | FLAG_GAP);
      if (n == 24) mon_gen_flags(3, FLAG_SETTLE);
      if (n == k_deadline) mon_gen_flags(4, FLAG_DEADLINE);
      round();
    end
    check(mm_chan(cyc, 1, 0) == 59 && mm_chan(cyc, 3, 0) == 58 && mm_chan(cyc, 4, 0) == 58,
          "S3: blank and gap dumps are counted by the model, settle and deadline dumps are not");
    check(mm_chan(cyc, 4, 2) == 1, "S3: the deadline miss discarded a window in the model");

    // a reconfigure with unchanged spacings on channel 5 and with new ones on channel 6
    reg_write(A_MON_SEL, 32'd6);
    reg_read(A_MON_STATE, v);
    check(v[1], $sformatf("channel 6 has its baseline before the reconfigure (%08x)", v));
    k_recfg = 60;
    reconfigure(5, 8, 16);
    reconfigure(6, 6, 12);
    repeat (4) @(posedge clk);
    reg_read(A_MON_STATE, v);
    check(v == 32'd0, $sformatf("a reconfigure with new spacings clears the metric state (%08x)", v));
    reg_read(A_MON_BASE0, v);
    reg_read(A_MON_BASE1, lo);
    check(v == 0 && lo == 0, "a reconfigure with new spacings clears the baseline");
    reg_write(A_MON_SEL, 32'd5);
    reg_read(A_MON_STATE, v);
    check(v[1] && v[31:16] == 3, $sformatf("a reconfigure with the same spacings keeps the metric state (%08x)", v));
    check(mm_chan(cyc, 5, 4) == 2 && mm_chan(cyc, 6, 4) == 2, "both reconfigures set the skip count to 2");

    // S4: channel 39 is restarted while its window's entry waits behind those of the others
    for (n = 61; n <= 64; n = n + 1) round();
    check(mm_chan(cyc, 39, 3) == 15, $sformatf("channel 39 is one dump before its window end (%0d)",
                                                mm_chan(cyc, 39, 3)));
    reg_read(A_MON_STALE, stale_before);
    round();
    repeat (20) @(posedge clk);
    check(mm_entry_waiting(cyc, 39) != 0, "S4: the entry of channel 39 waits in the queue");
    t = mm_pending_outcome(cyc, 39);
    start_channel(39, 939, 45.0, 0, 0, 8, 16, 0);
    while (cyc <= t + 4) @(posedge clk);
    reg_read(A_MON_STALE, v);
    check(v == stale_before + 1, $sformatf("S4: the waiting entry is dropped as stale (%0d, before %0d)", v,
                                           stale_before));
    reg_write(A_MON_SEL, 32'd39);
    reg_read(A_MON_STATE, v);
    reg_read(A_MON_BASE0, lo);
    reg_read(A_MON_BASE1, hi);
    check(v == 0 && lo == 0 && hi == 0, $sformatf(
          "S4: the new generation's state and baseline are untouched (%08x %08x %08x)", v, lo, hi));
    restart_dumps = 0;

    // W1C of DISTORT: channel 40 deviates at every window by its band's limit
    for (n = 66; n <= 100; n = n + 1) begin
      round();
      restart_dumps = restart_dumps + 1;
    end
    reg_read(A_MON_DISTORT_LO, lo);
    reg_read(A_MON_DISTORT_HI, hi);
    check(lo == 0 && hi == 32'h0000_0100, $sformatf("DISTORT of channel 40 alone (%08x %08x)", hi, lo));
    repeat (4) @(posedge clk);
    check(mon_irq, "mon_irq with DISTORT and its enable set");
    t = mm_pending_outcome(cyc, 40);
    while (t != 0 && cyc <= t + 2) @(posedge clk);
    reg_write(A_MON_DISTORT_HI, 32'h0000_0100);
    reg_read(A_MON_DISTORT_LO, lo);
    reg_read(A_MON_DISTORT_HI, hi);
    check(hi == 0, $sformatf("W1C clears DISTORT of channel 40 (%08x)", hi));
    repeat (4) @(posedge clk);
    check(!mon_irq, "mon_irq falls after the W1C");
    for (n = 101; n <= 113; n = n + 1) begin
      round();
      restart_dumps = restart_dumps + 1;
    end
    repeat (20) @(posedge clk);
    t = mm_pending_outcome(cyc, 40);
    check(t > cyc, "an outcome of channel 40 is pending");
    // the clear takes effect in the cycle after its request, the outcome's cycle
    rb_access_at(t - 1, 1'b1, A_MON_DISTORT_HI, 32'h0000_0100, v, err);
    check(!err, "W1C in the cycle of the outcome is taken");
    reg_read(A_MON_DISTORT_LO, lo);
    reg_read(A_MON_DISTORT_HI, hi);
    check(hi == 32'h0000_0100, $sformatf("a W1C meeting a set leaves DISTORT set (%08x)", hi));

    // S5: new tap offsets on channel 40 while its DISTORT, baseline and interrupt are set
    reg_write(A_MON_SEL, 32'd40);
    reg_read(A_MON_STATE, v);
    check(v[2:0] == 3'b111 && v[31:16] != 0, $sformatf("S5: channel 40 is flagged before the reconfigure (%08x)",
                                                       v));
    repeat (4) @(posedge clk);
    check(mon_irq, "S5: mon_irq before the reconfigure");
    k_recfg40 = 113;
    reconfigure(40, 6, 12);
    repeat (4) @(posedge clk);
    reg_read(A_MON_DISTORT_LO, lo);
    reg_read(A_MON_DISTORT_HI, hi);
    check(hi == 0, $sformatf("S5: the reconfigure clears DISTORT of channel 40 (%08x)", hi));
    reg_read(A_MON_STATE, v);
    reg_read(A_MON_BASE0, lo);
    reg_read(A_MON_BASE1, hi);
    check(v == 0 && lo == 0 && hi == 0, $sformatf(
          "S5: the reconfigure clears the state and baseline of channel 40 (%08x %08x %08x)", v, lo, hi));
    check(!mon_irq, "S5: mon_irq falls with the reconfigure");
    check(mm_chan(cyc, 40, 3) == 0 && mm_chan(cyc, 40, 4) == 2,
          "S5: the model's window of channel 40 is empty and two dumps are skipped");
    for (n = 114; n <= 131; n = n + 1) begin
      round();
      restart_dumps = restart_dumps + 1;
    end
    reg_read(A_MON_DISTORT_HI, hi);
    check(hi == 0, $sformatf("S5: one window after the reconfigure leaves DISTORT of channel 40 clear (%08x)", hi));

    // drain the queue, then the window counts of the S3 and reconfigure channels
    for (c = 0; c < NCH; c = c + 1) active[c] = 1'b0;
    repeat (6000) @(posedge clk);
    register_sweep(41);
    dumps = 131;
    expect_windows[2] = (dumps - 1) / 16;
    expect_windows[1] = (dumps - 1) / 16;
    expect_windows[3] = (dumps - 2) / 16;
    expect_windows[4] = 2 + (dumps - k_deadline) / 16;
    expect_windows[5] = (k_recfg - 1) / 16 + (dumps - k_recfg - 2) / 16;
    expect_windows[6] = (dumps - k_recfg - 2) / 16;
    reg_write(A_MON_SEL, 32'd39);
    reg_read(A_MON_STATE, v);
    check(int'(v[31:16]) == (restart_dumps - 1) / 16, $sformatf(
          "channel 39 after its restart: %0d windows, expected %0d", v[31:16], (restart_dumps - 1) / 16));
    expect_windows[40] = (dumps - k_recfg40 - 2) / 16;
    reg_write(A_MON_SEL, 32'd40);
    reg_read(A_MON_STATE, v);
    check(int'(v[31:16]) == expect_windows[40], $sformatf(
          "S5: channel 40 after its reconfigure: %0d windows, expected %0d", v[31:16], expect_windows[40]));
    for (c = 1; c <= 6; c = c + 1) begin
      reg_write(A_MON_SEL, c);
      reg_read(A_MON_STATE, v);
      check(int'(v[31:16]) == expect_windows[c], $sformatf("channel %0d: %0d windows, expected %0d", c, v[31:16],
                                                     expect_windows[c]));
    end
    reg_read(A_MON_OVERRUN, v);
    check(v == 0, "no overrun before the overrun case");

    // overrun: every channel ends a window in one round, then channel 40 alone ends its next
    // window while its entry still waits at the back of the queue
    for (c = 0; c < 40; c = c + 1) start_channel(c, 700 + c, 45.0, 0, 0, 8, 16, 0);
    start_channel(40, 740, 45.0, 0, 0, 8, 16, 1);
    for (n = 1; n <= 17; n = n + 1) round();
    for (c = 0; c < 40; c = c + 1) active[c] = 1'b0;
    for (n = 18; n <= 33; n = n + 1) round();
    repeat (6000) @(posedge clk);
    reg_read(A_MON_OVERRUN, v);
    check(v == 1, $sformatf("MON_OVERRUN counts the dropped window (%0d)", v));
    reg_write(A_MON_SEL, 32'd40);
    reg_read(A_MON_STATE, v);
    check(v[31:16] == 1, $sformatf("channel 40 has the first window alone (%0d)", v[31:16]));
    register_sweep(41);
  endtask

  // the update of a channel's dump, within 400 cycles
  task automatic await_update(input integer ch, input integer updates_before);
    integer wait_cycles;
    wait_cycles = 0;
    while (updates_seen[ch] == updates_before && wait_cycles < 400) begin
      @(posedge clk);
      wait_cycles = wait_cycles + 1;
    end
    check(updates_seen[ch] > updates_before, $sformatf("the update of channel %0d's dump returns", ch));
  endtask

  // one dump of one channel and its update, with a register write placed at a cycle offset
  // from the dump's take when write is set
  task automatic single_dump(input integer ch, input bit write, input integer offset, input [11:0] addr,
                             input [31:0] data);
    int w[16];
    integer updates_before;
    reg [31:0] v;
    bit err;
    updates_before = updates_seen[ch];
    mon_gen_dump(ch, w);
    send_dump(w);
    if (write) begin
      rb_access_at(last_take + offset, 1'b1, addr, data, v, err);
      check(!err, $sformatf("register timing: write of 0x%03x taken", addr));
    end
    await_update(ch, updates_before);
  endtask

  // a field changed at the end of cycle t + 97 + offset around the write-back (t + 97) of the
  // dump taken in cycle t that ends a window, and changed back in the same way around the next
  // dump's; each case starts the channel anew, so a difference stays in its own case
  // a fresh start of channel 41 with its window one dump short of its end, and the fail
  // counts from which the case is judged
  task automatic timing_case_open(input integer seed, output integer stat_mark,
                                  output integer reg_mark);
    integer guard;
    start_channel(41, seed, 45.0, 0, 0, 8, 16, 0);
    repeat (2 * sweep_n) @(posedge clk);
    stat_mark = stat_fails;
    reg_mark = reg_fails;
    guard = 0;
    while (mm_chan(cyc, 41, 3) != 15 && guard < 40) begin
      single_dump(41, 1'b0, 0, 12'd0, 32'd0);
      guard = guard + 1;
    end
    check(mm_chan(cyc, 41, 3) == 15, "register timing: the next dump ends the window");
  endtask

  // dumps until the case's second window has ended, then every channel's registers
  task automatic timing_case_close();
    integer guard;
    bit filled;
    filled = mm_chan(cyc, 41, 3) != 0;
    guard = 0;
    while (!(filled && mm_chan(cyc, 41, 3) == 0) && guard < 40) begin
      single_dump(41, 1'b0, 0, 12'd0, 32'd0);
      if (mm_chan(cyc, 41, 3) != 0) filled = 1'b1;
      guard = guard + 1;
    end
    repeat (400) @(posedge clk);
    register_sweep(42);
    check(mm_chan(cyc, 41, 5) >= 2, "register timing: both windows of the case formed metrics");
  endtask

  task automatic register_timing(input integer first_field, input integer last_field, input integer offset_lo,
                                 input integer offset_hi);
    integer c, field, offset, stat_before, reg_before, case_index;
    reg [11:0] addr;
    reg [31:0] base_value, changed;
    string name;
    for (c = 0; c < NCH; c = c + 1) active[c] = 1'b0;
    repeat (6000) @(posedge clk);
    sweep_n = 42;
    case_index = 0;
    for (field = first_field; field <= last_field; field = field + 1) begin
      case (field)
        0: begin
          name = "EN";
          addr = A_MON_CTRL;
          base_value = MON_CTRL_DIRECTED;
          changed = MON_CTRL_DIRECTED & ~32'd1;
        end
        1: begin
          name = "W";
          addr = A_MON_CTRL;
          base_value = MON_CTRL_DIRECTED;
          changed = (MON_CTRL_DIRECTED & ~32'h0000_00F0) | 32'h0000_0050;
        end
        2: begin
          name = "MON_SHIFT";
          addr = A_MON_SHIFT;
          base_value = MON_SHIFT_TRIAL;
          changed = MON_SHIFT_TRIAL - 32'd1;
        end
        default: begin
          name = "MON_NOISE0";
          addr = A_MON_NOISE0;
          base_value = mon_gen_noise(0, MON_SH);
          changed = 32'(mon_gen_noise(0, MON_SH)) * 32'd3;
        end
      endcase
      for (offset = offset_lo; offset <= offset_hi; offset = offset + 1) begin
        timing_case_open(941 + case_index, stat_before, reg_before);
        case_index = case_index + 1;
        single_dump(41, 1'b1, 96 + offset, addr, changed);
        single_dump(41, 1'b1, 96 + offset, addr, base_value);
        timing_case_close();
        check(stat_fails == stat_before && reg_fails == reg_before, $sformatf(
              "register timing: %s changed at the end of write-back cycle %0s%0d: stat_mon and read-back equal to the model (%0d and %0d differ)",
              name, offset < 0 ? "- " : "+ ", offset < 0 ? -offset : offset, stat_fails - stat_before,
              reg_fails - reg_before));
      end
    end
  endtask

  // one dump of one channel taken in a planned frame end at least 20 cycles ahead, and a
  // register write requested at a cycle offset from that take; dumps are taken only in the
  // last cycle of a frame, 16 cycles apart
  task automatic single_dump_at_take(input integer ch, input integer offset, input [11:0] addr,
                                     input [31:0] data);
    int w[16];
    integer updates_before, i;
    longint take;
    reg [31:0] v;
    bit err;
    updates_before = updates_seen[ch];
    mon_gen_dump(ch, w);
    take = last_take + 16 * ((cyc + 20 - last_take + 15) / 16);
    fork
      begin
        rb_access_at(take + offset, 1'b1, addr, data, v, err);
        check(!err, $sformatf("register timing: write of 0x%03x taken", addr));
      end
      begin
        while (cyc < take) @(negedge clk);
        for (i = 0; i < 16; i = i + 1) dump_rec[32*i+:32] = w[i];
        dump_valid = 1'b1;
        @(posedge clk);
        dump_valid <= 1'b0;
      end
    join

    // the observer records the take at the same edge, so read it at the next negedge
    @(negedge clk);
    check(last_take == take, $sformatf("register timing: the dump is taken in cycle %0d (%0d)", take, last_take));
    await_update(ch, updates_before);
  endtask

  // MON_SHIFT requested in cycle t + offset around the take (t) of a window's last dump, and
  // changed back in the same way around the next dump's take. A write takes effect at the end
  // of the cycle after its request, so offset -2 is the last one that the dump taken in t sees.
  task automatic shift_at_take(input integer offset_lo, input integer offset_hi);
    integer c, offset, stat_before, reg_before, case_index;
    reg [31:0] changed;
    for (c = 0; c < NCH; c = c + 1) active[c] = 1'b0;
    repeat (6000) @(posedge clk);
    sweep_n = 42;
    case_index = 0;
    changed = MON_SHIFT_TRIAL - 32'd1;
    for (offset = offset_lo; offset <= offset_hi; offset = offset + 1) begin
      timing_case_open(1001 + case_index, stat_before, reg_before);
      case_index = case_index + 1;
      single_dump_at_take(41, offset, A_MON_SHIFT, changed);
      single_dump_at_take(41, offset, A_MON_SHIFT, MON_SHIFT_TRIAL);
      timing_case_close();
      check(stat_fails == stat_before && reg_fails == reg_before, $sformatf(
            "register timing: MON_SHIFT requested in take cycle %0s%0d: stat_mon and read-back equal to the model (%0d and %0d differ)",
            offset < 0 ? "- " : "+ ", offset < 0 ? -offset : offset, stat_fails - stat_before, reg_fails - reg_before));
    end
  endtask

  // a notice of one channel in exactly the given cycle: 0 stop, 1 start, 2 new spacings,
  // 3 the same spacings
  task automatic notice_at(input longint at, input integer kind, input integer ch, input integer seed);
    if (kind == 1) begin
      gen_of[ch] = gen_of[ch] + 8'd1;
      mon_gen_start(ch, int'(gen_of[ch]), seed, 45.0, 1500.0 - 47.0 * ch, 3.0, 0.0, 0, 0, 8, 16, 0);
    end
    if (kind == 2) mon_gen_spacings(ch, 6, 12);
    while (cyc < at) @(negedge clk);
    check(cyc == at, $sformatf("notice placed in cycle %0d (%0d)", at, cyc));
    case (kind)
      0: begin
        chan_stop_valid = 1'b1;
        chan_stop_chan = ch[5:0];
      end
      1: begin
        start_valid = 1'b1;
        start_chan = ch[5:0];
        start_gen = gen_of[ch];
        start_cfg = {
          mon_gen_cfg_word(ch, 3), mon_gen_cfg_word(ch, 2), mon_gen_cfg_word(ch, 1), mon_gen_cfg_word(ch, 0)
        };
      end
      2: begin
        recfg_valid = 1'b1;
        recfg_chan = ch[5:0];
        recfg_spacing = {5'd12, 5'd6};
      end
      default: begin
        recfg_valid = 1'b1;
        recfg_chan = ch[5:0];
        recfg_spacing = {5'd16, 5'd8};
      end
    endcase
    @(posedge clk);
    chan_stop_valid <= 1'b0;
    start_valid <= 1'b0;
    recfg_valid <= 1'b0;
    if (kind == 1) updates_seen[ch] = 0;
  endtask

  // notices of channel 41 around the take (T) and the outcome (O) of the entry of a lone
  // window, and reconfigures with the same spacings around a counted dump's take and write-back
  task automatic notice_timing();
    integer c, kind, place, guard, stat_before, reg_before, case_index, expect_stale, updates_before;
    integer offset, windows_before;
    longint taken, at;
    reg [31:0] v, stale_before;
    int w[16];
    string kinds[4];
    kinds = '{"a stop", "a start", "new spacings", "the same spacings"};
    for (c = 0; c < NCH; c = c + 1) active[c] = 1'b0;
    repeat (6000) @(posedge clk);
    sweep_n = 42;
    case_index = 0;
    for (kind = 0; kind < 4; kind = kind + 1) begin
      for (place = 0; place < 4; place = place + 1) begin
        start_channel(41, 961 + case_index, 45.0, 0, 0, 8, 16, 0);
        case_index = case_index + 1;
        repeat (2 * sweep_n) @(posedge clk);
        stat_before = stat_fails;
        reg_before = reg_fails;
        reg_read(A_MON_STALE, stale_before);
        guard = 0;
        while (mm_chan(cyc, 41, 3) != 15 && guard < 40) begin
          single_dump(41, 1'b0, 0, 12'd0, 32'd0);
          guard = guard + 1;
        end
        single_dump(41, 1'b0, 0, 12'd0, 32'd0);
        taken = last_take;
        check(mm_entry_waiting(cyc, 41) != 0 || mm_pending_outcome(cyc, 41) != 0,
              "notice timing: the window's entry is on its way");
        // the entry is written 112 cycles after the take and taken in the next cycle
        case (place)
          0: at = taken + 112;
          1: at = taken + 113;
          2: at = taken + 113 + 95;
          default: at = taken + 113 + 96;
        endcase
        notice_at(at, kind, 41, 981 + case_index);
        repeat (300) @(posedge clk);
        reg_read(A_MON_STALE, v);
        expect_stale = (kind != 3 && place < 3) ? 1 : 0;
        check(v - stale_before == expect_stale, $sformatf(
              "notice timing: %s at %s: MON_STALE counts %0d, expected %0d", kinds[kind],
              place == 0 ? "T - 1" : place == 1 ? "T" : place == 2 ? "O" : "O + 1", v - stale_before, expect_stale));
        register_sweep(42);
        check(stat_fails == stat_before && reg_fails == reg_before, $sformatf(
              "notice timing: %s at %s: stat_mon and read-back equal to the model (%0d and %0d differ)", kinds[kind],
              place == 0 ? "T - 1" : place == 1 ? "T" : place == 2 ? "O" : "O + 1", stat_fails - stat_before,
              reg_fails - reg_before));
      end
    end

    // the same spacings in the take cycle of a window's last dump, the cycle after, and around
    // its write-back; the update is suppressed from the cycle after the take to the write-back
    for (place = 0; place < 5; place = place + 1) begin
      offset = place == 0 ? 0 : place == 1 ? 1 : place == 2 ? 96 : place == 3 ? 97 : 98;
      start_channel(41, 991 + place, 45.0, 0, 0, 8, 16, 0);
      repeat (2 * sweep_n) @(posedge clk);
      stat_before = stat_fails;
      reg_before = reg_fails;
      guard = 0;
      while (mm_chan(cyc, 41, 5) == 0 && guard < 60) begin
        single_dump(41, 1'b0, 0, 12'd0, 32'd0);
        guard = guard + 1;
      end
      guard = 0;
      while (mm_chan(cyc, 41, 3) != 15 && guard < 40) begin
        single_dump(41, 1'b0, 0, 12'd0, 32'd0);
        guard = guard + 1;
      end
      repeat (400) @(posedge clk);
      reg_write(A_MON_SEL, 32'd41);
      reg_read(A_MON_STATE, v);
      windows_before = int'(v[31:16]);
      updates_before = updates_seen[41];
      mon_gen_dump(41, w);
      for (c = 0; c < 16; c = c + 1) dump_rec[32*c+:32] = w[c];
      @(negedge clk);
      dump_valid = 1'b1;
      while (!dump_ready) @(negedge clk);
      at = cyc;
      if (place == 0) begin
        recfg_valid = 1'b1;
        recfg_chan = 6'd41;
        recfg_spacing = {5'd16, 5'd8};
      end
      @(posedge clk);
      recfg_valid <= 1'b0;
      dump_valid <= 1'b0;
      @(posedge clk);
      check(last_take == at, $sformatf("notice timing: the dump is taken in cycle %0d (%0d)", at, last_take));
      if (place > 0) notice_at(last_take + offset, 3, 41, 0);
      guard = 0;
      while (updates_seen[41] == updates_before && guard < 400) begin
        @(posedge clk);
        guard = guard + 1;
      end
      repeat (400) @(posedge clk);
      reg_read(A_MON_STATE, v);
      check(int'(v[31:16]) == windows_before + (place == 4 ? 1 : 0), $sformatf(
            "notice timing: the same spacings at take + %0d: %0d windows, expected %0d", offset, v[31:16],
            windows_before + (place == 4 ? 1 : 0)));
      for (c = 0; c < 36; c = c + 1) single_dump(41, 1'b0, 0, 12'd0, 32'd0);
      repeat (400) @(posedge clk);
      register_sweep(42);
      check(stat_fails == stat_before && reg_fails == reg_before, $sformatf(
            "notice timing: the same spacings at take + %0d: stat_mon and read-back equal to the model (%0d and %0d differ)",
            offset, stat_fails - stat_before, reg_fails - reg_before));
    end
  endtask

  // one dump at a time until the model has formed the given number of windows of a channel
  task automatic dumps_until_windows(input integer ch, input integer count);
    integer guard;
    longint formed;
    repeat (2) @(posedge clk);
    guard = 0;
    formed = mm_chan(cyc, ch, 5);
    while (formed < count && guard < 200) begin
      single_dump(ch, 1'b0, 0, 12'd0, 32'd0);
      guard = guard + 1;
      if (mm_chan(cyc, ch, 3) == 0) repeat (400) @(posedge clk);
      formed = mm_chan(cyc, ch, 5);
    end
    repeat (400) @(posedge clk);
    check(mm_chan(cyc, ch, 5) >= count, $sformatf("channel %0d formed %0d windows (%0d)", ch, count,
                                                  mm_chan(cyc, ch, 5)));
  endtask

  // a deviation by WA's limit, then a weak window from a noise figure far above the taps:
  // the weak window's metrics read 0, it clears the deviation count and leaves the baseline
  task automatic weak_window();
    reg [31:0] v, base0, base1, metric0, metric1;
    integer windows;
    for (windows = 0; windows < NCH; windows = windows + 1) active[windows] = 1'b0;
    start_channel(41, 999, 45.0, 0, 0, 8, 16, 0);
    dumps_until_windows(41, 3);
    reg_write(A_MON_LIM0_0, 32'h7FFF_0000);
    windows = int'(mm_chan(cyc, 41, 5));
    dumps_until_windows(41, windows + 1);
    reg_write(A_MON_LIM0_0, MON_LIM_TRIAL);
    reg_write(A_MON_SEL, 32'd41);
    reg_read(A_MON_STATE, v);
    check(v[15:8] == 8'd1, $sformatf("weak window: one deviation before it (%08x)", v));
    reg_read(A_MON_BASE0, base0);
    reg_read(A_MON_BASE1, base1);
    reg_write(A_MON_NOISE0, 32'hFFFF_FFFF);
    dumps_until_windows(41, windows + 2);
    reg_write(A_MON_NOISE0, mon_gen_noise(0, MON_SH));
    reg_read(A_MON_STATE, v);
    reg_read(A_MON_METRIC0, metric0);
    reg_read(12'h0D0, metric1);
    check(v[0] && v[15:8] == 8'd0 && int'(v[31:16]) == windows + 2, $sformatf(
          "weak window: counted, with the deviation count cleared (%08x)", v));
    check(metric0 == 0 && metric1 == 0, $sformatf("weak window: metrics read 0 (%08x %08x)", metric0, metric1));
    reg_read(A_MON_BASE0, v);
    check(v == base0, $sformatf("weak window: WA and ELA baselines kept (%08x, before %08x)", v, base0));
    reg_read(A_MON_BASE1, v);
    check(v == base1, $sformatf("weak window: RATIO and WRATIO baselines kept (%08x, before %08x)", v, base1));
  endtask

  // DISTORT of channel 41 from MON_DISTORT_HI, the low word read first to latch it
  task automatic distort_41(output bit flagged);
    reg [31:0] lo, hi;
    reg_read(A_MON_DISTORT_LO, lo);
    reg_read(A_MON_DISTORT_HI, hi);
    flagged = hi[9];
  endtask

  // a stop and a reconfigure of channel 41 in one cycle, with new spacings and with the same
  // ones: the channel stops, and the reconfigure clears the window and sets the skip count to
  // 2; new spacings also clear the metric state and DISTORT. A dump of the stopped channel is
  // discarded as stale, and the next start clears the skip count, so that the 17th dump after
  // it ends the first window. RATIO's limit of 0 makes every window a deviation.
  task automatic stop_and_reconfigure();
    integer c, changed, updates_before;
    reg [31:0] v, prior, stale_before, enable_hi;
    bit flagged;
    int w[16];
    for (c = 0; c < NCH; c = c + 1) active[c] = 1'b0;
    sweep_n = 42;
    reg_write(A_MON_LIM1_0, 32'h7FFF_0000);
    reg_read(A_MON_DISTORT_EN_HI, enable_hi);
    reg_write(A_MON_DISTORT_EN_HI, enable_hi | 32'h0000_0200);
    for (changed = 0; changed < 2; changed = changed + 1) begin
      start_channel(41, 1001 + changed, 45.0, 0, 0, 8, 16, 0);
      dumps_until_windows(41, 2);
      for (c = 0; c < 3; c = c + 1) single_dump(41, 1'b0, 0, 12'd0, 32'd0);
      repeat (400) @(posedge clk);
      reg_write(A_MON_SEL, 32'd41);
      reg_read(A_MON_STATE, prior);
      distort_41(flagged);
      check(prior[2:0] == 3'b111 && flagged && mm_chan(cyc, 41, 3) == 3, $sformatf(
            "stop and reconfigure: channel 41 flagged, with three dumps in its window (%08x)", prior));

      @(negedge clk);
      chan_stop_valid = 1'b1;
      chan_stop_chan = 6'd41;
      recfg_valid = 1'b1;
      recfg_chan = 6'd41;
      recfg_spacing = changed ? {5'd12, 5'd6} : {5'd16, 5'd8};
      @(posedge clk);
      chan_stop_valid <= 1'b0;
      recfg_valid <= 1'b0;
      repeat (4) @(posedge clk);
      reg_read(A_MON_STATE, v);
      distort_41(flagged);
      if (changed)
        check(v == 0 && !flagged, $sformatf(
              "stop and new spacings in one cycle: MON_STATE 0x%08x and DISTORT %0b, expected 0 and 0", v, flagged));
      else
        check(v == prior && flagged, $sformatf(
              "stop and the same spacings in one cycle: MON_STATE 0x%08x and DISTORT %0b, expected 0x%08x and 1", v,
              flagged, prior));
      check(mm_chan(cyc, 41, 8) == 0 && mm_chan(cyc, 41, 3) == 0 && mm_chan(cyc, 41, 4) == 2 &&
            mm_chan(cyc, 41, 6) == changed, $sformatf(
            "stop and reconfigure: the model's channel 41 stopped, its window empty, skip count 2, configuration %0d",
            changed));

      // the stopped channel's dump is discarded as stale, with no update
      reg_read(12'h08C, stale_before);
      updates_before = updates_seen[41];
      mon_gen_dump(41, w);
      send_dump(w);
      repeat (400) @(posedge clk);
      reg_read(12'h08C, v);
      check(v == stale_before + 1 && updates_seen[41] == updates_before, $sformatf(
            "stop and reconfigure: the next dump is stale (STALE %0d, before %0d) with no update", v, stale_before));
      reg_read(A_MON_STATE, v);
      check(v == (changed ? 32'd0 : prior), $sformatf("stop and reconfigure: the stale dump leaves MON_STATE (%08x)",
                                                      v));

      // a start clears the skip count
      start_channel(41, 1011 + changed, 45.0, 0, 0, 8, 16, 0);
      for (c = 0; c < 16; c = c + 1) single_dump(41, 1'b0, 0, 12'd0, 32'd0);
      repeat (400) @(posedge clk);
      reg_read(A_MON_STATE, v);
      check(v[31:16] == 0, $sformatf("stop and reconfigure, then a start: no window after 16 dumps (%08x)", v));
      single_dump(41, 1'b0, 0, 12'd0, 32'd0);
      repeat (400) @(posedge clk);
      reg_read(A_MON_STATE, v);
      check(v[31:16] == 1, $sformatf("stop and reconfigure, then a start: the 17th dump ends a window (%08x)", v));
    end
    reg_write(A_MON_DISTORT_EN_HI, enable_hi);
    reg_write(A_MON_LIM1_0, MON_LIM_TRIAL);
  endtask

  // dumps of channel 41 until the one that ends its window is taken; the cycle of the
  // window's outcome
  task automatic window_last_dump(output longint outcome);
    integer guard;
    guard = 0;
    while (mm_chan(cyc, 41, 3) != 15 && guard < 40) begin
      single_dump(41, 1'b0, 0, 12'd0, 32'd0);
      guard = guard + 1;
    end
    single_dump(41, 1'b0, 0, 12'd0, 32'd0);
    // the entry is written 15 cycles after the write-back, and then has its outcome cycle
    guard = 0;
    while (mm_pending_outcome(cyc, 41) == 0 && guard < 40) begin
      @(posedge clk);
      guard = guard + 1;
    end
    outcome = mm_pending_outcome(cyc, 41);
    check(outcome > cyc + 8, $sformatf("B change: the outcome of channel 41 is pending (%0d, now %0d)", outcome,
                                       cyc));
  endtask

  // MON_CTRL writes that change B: refused while a channel tracks with BASE_VALID clear, as
  // the cycle of the request sees it, and taken otherwise. A refused write changes nothing.
  task automatic base_change();
    integer c;
    reg [31:0] v, ctrl, lowered;
    bit err;
    longint t;
    for (c = 0; c < NCH; c = c + 1) active[c] = 1'b0;
    sweep_n = 42;
    for (c = 0; c < NCH; c = c + 1) notice_at(cyc + 2, 0, c, 0);
    repeat (400) @(posedge clk);
    reg_read(A_MON_CTRL, ctrl);
    check(ctrl == MON_CTRL_DIRECTED, $sformatf("B change: MON_CTRL 0x%08x before the case", ctrl));
    lowered = {ctrl[31:12], 4'd0, ctrl[7:0]};
    rb_access(1'b1, A_MON_CTRL, lowered, 4'hF, v, err);
    check(!err, "B change: B lowered while no channel tracks is taken");
    rb_access(1'b1, A_MON_CTRL, ctrl, 4'hF, v, err);
    check(!err, "B change: B raised again while no channel tracks is taken");

    // B lowered while channel 41 learns, before and after its first window of two
    start_channel(41, 1021, 45.0, 0, 0, 8, 16, 0);
    rb_access(1'b1, A_MON_CTRL, lowered, 4'hF, v, err);
    check(err, "B change: refused while channel 41 learns, before its first window");
    dumps_until_windows(41, 1);
    reg_write(A_MON_SEL, 32'd41);
    reg_read(A_MON_STATE, v);
    check(v[1:0] == 2'b01, $sformatf("B change: channel 41 learns after one window (%08x)", v));
    rb_access(1'b1, A_MON_CTRL, lowered, 4'hF, v, err);
    check(err, "B change: refused while channel 41 learns, after its first window");
    reg_read(A_MON_CTRL, v);
    check(v == ctrl, $sformatf("B change: the refused write leaves MON_CTRL at 0x%08x (0x%08x)", ctrl, v));
    reg_write(A_MON_CTRL, {ctrl[31:1], 1'b0});
    reg_write(A_MON_CTRL, ctrl);

    // a write in the cycle of the outcome that sets BASE_VALID is refused
    window_last_dump(t);
    rb_access_at(t, 1'b1, A_MON_CTRL, lowered, v, err);
    check(err, "B change: refused in the cycle of the outcome that sets BASE_VALID");
    repeat (4) @(posedge clk);
    reg_read(A_MON_STATE, v);
    check(v[1:0] == 2'b11 && v[31:16] == 2, $sformatf("B change: BASE_VALID after two windows with B = 1 (%08x)", v));

    // and one in the cycle after it is taken
    start_channel(41, 1022, 45.0, 0, 0, 8, 16, 0);
    dumps_until_windows(41, 1);
    window_last_dump(t);
    rb_access_at(t + 1, 1'b1, A_MON_CTRL, lowered, v, err);
    check(!err, "B change: taken in the cycle after the outcome that sets BASE_VALID");
    reg_read(A_MON_CTRL, v);
    check(v == lowered, $sformatf("B change: MON_CTRL 0x%08x after the write (0x%08x)", lowered, v));

    // a start in the cycle of the request: the write is taken, and the new start learns with
    // the new B, here B = 1 again, from its first window
    t = cyc + 20;
    fork
      notice_at(t, 1, 41, 1031);
      rb_access_at(t, 1'b1, A_MON_CTRL, ctrl, v, err);
    join
    check(!err, "B change: taken with a start of channel 41 in the same cycle");
    active[41] = 1'b1;
    lost[41] = 1'b0;
    dumps_until_windows(41, 1);
    reg_read(A_MON_STATE, v);
    check(v[1:0] == 2'b01, $sformatf("B change: after the start, one window leaves BASE_VALID clear (%08x)", v));
    dumps_until_windows(41, 2);
    reg_read(A_MON_STATE, v);
    check(v[1:0] == 2'b11, $sformatf("B change: after the start, two windows set BASE_VALID (%08x)", v));

    // a spacing change in the cycle of the request: taken, and the channel learns with B = 0
    t = cyc + 20;
    fork
      notice_at(t, 2, 41, 0);
      rb_access_at(t, 1'b1, A_MON_CTRL, lowered, v, err);
    join
    check(!err, "B change: taken with new spacings of channel 41 in the same cycle");
    rb_access(1'b1, A_MON_CTRL, ctrl, 4'hF, v, err);
    check(err, "B change: refused after the new spacings, while channel 41 learns again");
    dumps_until_windows(41, 1);
    reg_read(A_MON_STATE, v);
    check(v[1:0] == 2'b11 && v[31:16] == 1, $sformatf(
          "B change: after the new spacings, one window sets BASE_VALID with B = 0 (%08x)", v));
    rb_access(1'b1, A_MON_CTRL, ctrl, 4'hF, v, err);
    check(!err, "B change: B raised again once channel 41 has its baseline");

    // the stop of the last learning channel in the cycle of the request: still refused
    start_channel(41, 1023, 45.0, 0, 0, 8, 16, 0);
    t = cyc + 20;
    fork
      notice_at(t, 0, 41, 0);
      rb_access_at(t, 1'b1, A_MON_CTRL, lowered, v, err);
    join
    check(err, "B change: refused with the stop of the learning channel 41 in the same cycle");
    active[41] = 1'b0;
    rb_access(1'b1, A_MON_CTRL, lowered, 4'hF, v, err);
    check(!err, "B change: taken after the stop of channel 41");
    rb_access(1'b1, A_MON_CTRL, ctrl, 4'hF, v, err);
    check(!err, "B change: B raised again while no channel tracks");
  endtask

  initial begin : main
    integer c;
    string mode;
    integer trials, seed0, need, set, seconds;
    if (!$value$plusargs("mode=%s", mode)) mode = "directed";
    if (!$value$plusargs("trials=%d", trials)) trials = 20;
    if (!$value$plusargs("seed0=%d", seed0)) seed0 = 1;
    if (!$value$plusargs("need=%d", need)) need = 19;
    if (!$value$plusargs("set=%d", set)) set = 0;
    if (!$value$plusargs("seconds=%d", seconds)) seconds = 20;
    for (c = 0; c < NCH; c = c + 1) begin
      gen_of[c] = 8'd0;
      active[c] = 1'b0;
      updates_seen[c] = 0;
      lost[c] = 1'b0;
      lock_seen[c] = 8'd0;
      mon_seen[c] = 96'd0;
      ever_distort[c] = 1'b0;
    end
    mm_reset(NCH);
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    setup_loops();
    if (mode == "directed") begin
      register_checks();
      setup_monitor(MON_CTRL_DIRECTED);
      directed();
      register_timing(0, 1, -2, 2);
      notice_timing();
      weak_window();
      stop_and_reconfigure();
      base_change();
    end else if (mode == "timing") begin
      setup_monitor(MON_CTRL_DIRECTED);
      register_timing(2, 3, -8, 2);
      shift_at_take(-2, 2);
    end else if (mode == "detect") begin
      setup_monitor(MON_CTRL_TRIAL);
      detection(trials, seed0, need);
    end else begin
      setup_monitor(MON_CTRL_TRIAL);
      false_flags(set, trials, seed0, seconds);
    end
    repeat (200) @(posedge clk);
    report_compare(mode != "timing");
    $display("tb_trk_mon: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_trk_mon failed");
    $finish;
  end

  initial begin
    #(2_000_000_000);
    $display("tb_trk_mon: %0d passed, %0d failed (watchdog)", passed, failed + 1);
    $error("watchdog");
    $finish;
  end

endmodule
