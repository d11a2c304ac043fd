bit stop_sources = 0;

function automatic logic [31:0] build_value();
  int bands = 1;
  int chans = 16;
  int lanes = 1;
  int fft = 12;
  if ($test$plusargs("LARGE")) begin
    bands = 2;
    chans = 64;
    lanes = 4;
    fft   = 14;
  end
  return {8'd0, fft[3:0], lanes[3:0], chans[7:0], bands[7:0]};
endfunction

task automatic poll(logic [15:0] addr, logic [31:0] mask, logic [31:0] value, int limit = 4000);
  logic [31:0] d;
  int n = 0;
  do begin
    rd(addr, d);
    n++;
  end while ((d & mask) != value && n < limit);
  check((d & mask) == value, $sformatf("poll 0x%04h for 0x%08h", addr, value));
endtask

// a read and a write in the first cycle after the core reset is released
task automatic first_cycle_access();
  logic [31:0] d;
  rst_n = 1'b0;
  tick(3);
  rst_n = 1'b1;
  s_axil_araddr = A_ID;
  s_axil_arvalid = 1'b1;
  s_axil_awaddr = A_IRQ_ENABLE;
  s_axil_awvalid = 1'b1;
  s_axil_wdata = 32'h0000_5A00;
  s_axil_wstrb = 4'hF;
  s_axil_wvalid = 1'b1;
  s_axil_bready = 1'b1;
  s_axil_rready = 1'b1;
  fork
    begin
      while (!s_axil_arready) tick();
      tick();
      s_axil_arvalid = 1'b0;
      while (!s_axil_rvalid) tick();
      check(s_axil_rdata == 32'h4B474E53 && s_axil_rresp == OKAY, "first-cycle read of ID");
      tick();
      s_axil_rready = 1'b0;
    end
    begin
      while (!s_axil_awready) tick();
      tick();
      s_axil_awvalid = 1'b0;
      s_axil_wvalid  = 1'b0;
      while (!s_axil_bvalid) tick();
      check(s_axil_bresp == OKAY, "first-cycle write");
      tick();
      s_axil_bready = 1'b0;
    end
  join
  rd_expect(A_IRQ_ENABLE, 32'h0000_5A00, "first-cycle write landed");
  wr(A_IRQ_ENABLE, 0);
endtask

task automatic test_regs();
  logic [31:0] d;
  logic [31:0] v;
  logic [1:0] resp;
  logic [15:0] a;
  logic [31:0] expect_unit[logic [15:0]];
  int rb_before;
  int t0;
  logic [31:0] lo1;
  logic [31:0] lo2;
  logic [15:0] read_only[7] = '{
      A_ID, A_BUILD, A_STATUS, A_IRQ_LEVEL, A_CYCLES_LO, A_CYCLES_HI, A_RB_TIMEOUTS
  };
  logic [15:0] undefined[7] = '{16'h02C, 16'h030, 16'h03C, 16'h0A0, 16'h100, 16'h400, 16'hFFC};

  first_cycle_access();

  // reset values
  rd_expect(A_ID, 32'h4B474E53, "ID");
  rd_expect(A_BUILD, build_value(), "BUILD");
  rd_expect(A_CTRL, 0, "CTRL reset");
  rd_expect(A_STATUS, 0, "STATUS reset");
  rd_expect(A_IRQ_STATUS, 0, "IRQ_STATUS reset");
  rd_expect(A_IRQ_ENABLE, 0, "IRQ_ENABLE reset");
  rd_expect(A_IRQ_LEVEL, 0, "IRQ_LEVEL reset");
  rd_expect(A_IRQ_LEVEL_EN, 0, "IRQ_LEVEL_EN reset");
  rd_expect(A_RB_TIMEOUTS, 0, "RB_TIMEOUTS reset");
  for (int r = 0; r < NRING; r++) begin
    for (int o = 0; o < 7; o++)
    rd_expect(ring_reg(r, o * 4), 0, $sformatf("ring %0d +%0h reset", r, o * 4));
  end

  // writable registers
  for (int r = 0; r < NRING; r++) begin
    v = $urandom;
    wr(ring_reg(r, R_BASE), v);
    rd_expect(ring_reg(r, R_BASE), v & 32'hFFFF_FFC0, "BASE low bits read 0");
    wr(ring_reg(r, R_SIZE), 16);
    rd_expect(ring_reg(r, R_SIZE), 16, "SIZE 16");
    wr(ring_reg(r, R_SIZE), 17, SLVERR);
    rd_expect(ring_reg(r, R_SIZE), 16, "SIZE 17 refused");
    wr(ring_reg(r, R_SIZE), 32'hFFFF_FFE5);
    rd_expect(ring_reg(r, R_SIZE), 5, "SIZE upper bits ignored");
    v = $urandom;
    wr(ring_reg(r, R_RD), v);
    rd_expect(ring_reg(r, R_RD), v, "RD_INDEX");
    wr(ring_reg(r, R_CTRL), 3);
    rd_expect(ring_reg(r, R_CTRL), 1, "CTRL RESTART reads 0");
    wr(ring_reg(r, R_CTRL), 0);
    rd_expect(ring_reg(r, R_CTRL), 0, "CTRL cleared");
    wr(ring_reg(r, R_RD), 0);
    rd_expect(ring_reg(r, R_STATUS), 0, "ring STATUS idle");
  end
  v = $urandom;
  wr(A_IRQ_ENABLE, v);
  rd_expect(A_IRQ_ENABLE, v, "IRQ_ENABLE");
  wr(A_IRQ_ENABLE, 0);
  wr(A_IRQ_LEVEL_EN, 32'hFFFF_FFFF);
  rd_expect(A_IRQ_LEVEL_EN, 3, "IRQ_LEVEL_EN keeps bits 1 and 0 only");
  wr(A_IRQ_LEVEL_EN, 32'hFFFF_FFFC);
  rd_expect(A_IRQ_LEVEL_EN, 0, "IRQ_LEVEL_EN cleared");
  wr(A_CTRL, 32'hFFFF_FFFE);
  rd_expect(A_CTRL, 0, "CTRL reads 0");

  // refused writes change nothing
  foreach (read_only[i]) wr(read_only[i], 32'hFFFF_FFFF, SLVERR);
  rd_expect(A_ID, 32'h4B474E53, "ID after refused write");
  rd_expect(A_STATUS, 0, "STATUS after refused write");
  for (int r = 0; r < NRING; r++) begin
    wr(ring_reg(r, R_WR), 32'h55, SLVERR);
    wr(ring_reg(r, R_STATUS), 32'h55, SLVERR);
    wr(ring_reg(r, R_DROPS), 32'h55, SLVERR);
    rd_expect(ring_reg(r, R_WR), 0, "WR_INDEX after refused write");
    rd(ring_reg(r, 16'h1C), d, SLVERR);
    wr(ring_reg(r, 16'h1C), 0, SLVERR);
  end

  // undefined offsets, windows and alignment never reach the register bus
  rb_before = rb_requests;
  foreach (undefined[i]) begin
    rd(undefined[i], d, SLVERR);
    wr(undefined[i], 0, SLVERR);
  end
  for (int w = 9; w < 16; w++) begin
    rd({w[3:0], 12'h004}, d, SLVERR);
    wr({w[3:0], 12'h000}, 1, SLVERR);
  end
  rd(16'h0002, d, SLVERR);
  rd(16'h5011, d, SLVERR);
  wr(16'h0016, 0, SLVERR);
  wr(16'h6003, 0, SLVERR);
  v = $urandom;
  wr(A_IRQ_ENABLE, v);
  axil_write(A_IRQ_ENABLE, ~v, 4'b0111, resp);
  check(resp == SLVERR, "partial strobe answered SLVERR");
  rd_expect(A_IRQ_ENABLE, v, "partial strobe changed nothing");
  axil_write(16'h5010, 32'h1234, 4'b1110, resp);
  check(resp == SLVERR, "partial strobe to a unit answered SLVERR");
  wr(A_IRQ_ENABLE, 0);
  check(rb_requests == rb_before, "refused requests never reach the register bus");

  // unit windows through the register bus
  for (int i = 0; i < 60; i++) begin
    a = {4'(1 + $urandom_range(0, 7)), 1'b0, 9'($urandom), 2'b00};
    v = $urandom;
    wr(a, v);
    expect_unit[a] = v;
  end
  foreach (expect_unit[k]) rd_expect(k, expect_unit[k], $sformatf("unit register 0x%04h", k));
  for (int i = 0; i < 10; i++) begin
    a = {4'(1 + $urandom_range(0, 7)), 1'b0, 9'($urandom), 2'b00};
    if (!expect_unit.exists(a)) rd_expect(a, unit_fill(a), "unit register never written");
    a[11] = 1'b1;
    rd(a, d, SLVERR);
    wr(a, 0, SLVERR);
  end

  // time-out on a window that never answers
  rb_mute[3] = 1'b1;
  t0 = $time;
  rd(16'h3000, d, SLVERR);
  check(($time - t0) / 2 >= 32, $sformatf("time-out after %0d cycles", ($time - t0) / 2));
  wr(16'h3004, 1, SLVERR);
  rb_mute[3] = 1'b0;
  rd_expect(A_RB_TIMEOUTS, 2, "RB_TIMEOUTS counts");
  rd_expect(A_RB_TIMEOUTS, 0, "RB_TIMEOUTS clears on read");

  // RB_TIMEOUTS holds at its largest value
  force dut.u_regs.timeouts_q = 32'hFFFF_FFFE;
  tick();
  release dut.u_regs.timeouts_q;
  rb_mute[3] = 1'b1;
  repeat (2) rd(16'h3000, d, SLVERR);
  rb_mute[3] = 1'b0;
  rd_expect(A_RB_TIMEOUTS, 32'hFFFF_FFFF, "RB_TIMEOUTS saturates");
  rd_expect(A_RB_TIMEOUTS, 0, "RB_TIMEOUTS clears after saturating");

  // a late acknowledge answers nothing: another window's request that waits gets its own
  // answer, and with no request waiting it is dropped
  a = 16'h6020;
  v = unit_mem.exists(a) ? unit_mem[a] : unit_fill(a);
  rb_late_win = 4;
  rb_fixed_wait = 15;
  rd(16'h4010, d, SLVERR);
  rd_expect(a, v, "read answered by its own window while a late acknowledge arrives");
  check(late_acks == 1 && late_while_busy == 1, $sformatf(
        "the late acknowledge met a waiting request (%0d of %0d)", late_while_busy, late_acks));
  wr(16'h4014, 32'h1234, SLVERR);
  tick(LATE_CYCLES + 10);
  check(late_acks == 2 && late_while_busy == 1, "a late acknowledge with no request waiting");
  rd_expect(a, v, "unit window after a dropped acknowledge");
  rd_expect(A_ID, 32'h4B474E53, "host window after a dropped acknowledge");
  rb_late_win = -1;
  rb_fixed_wait = -1;
  rd_expect(A_RB_TIMEOUTS, 2, "late windows counted as time-outs");

  // DROPS holds at its largest value
  force dut.u_regs.g_drops[1].drops_q = 32'hFFFF_FFFD;
  tick();
  release dut.u_regs.g_drops[1].drops_q;
  repeat (5) begin
    send_dump();
    tick(3);
  end
  rd_expect(ring_reg(1, R_DROPS), 32'hFFFF_FFFF, "DROPS saturates");
  rd_expect(ring_reg(1, R_DROPS), 0, "DROPS clears after saturating");
  offered[1].delete();

  // address and data in either order
  axil_skew = 5;
  for (int i = 0; i < 30; i++) begin
    v = $urandom;
    wr(A_IRQ_ENABLE, v);
    rd_expect(A_IRQ_ENABLE, v, "IRQ_ENABLE with skewed channels");
  end
  axil_skew = 2;
  wr(A_IRQ_ENABLE, 0);

  // a read and a write accepted together: the write first
  for (int i = 0; i < 6; i++) begin
    a = (i % 2 == 0) ? A_IRQ_ENABLE : {4'd7, 1'b0, 9'($urandom), 2'b00};
    v = $urandom;
    axil_lock.get(1);
    s_axil_awaddr  = a;
    s_axil_araddr  = a;
    s_axil_wdata   = v;
    s_axil_wstrb   = 4'hF;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid  = 1'b1;
    s_axil_arvalid = 1'b1;
    s_axil_bready  = 1'b1;
    s_axil_rready  = 1'b1;
    check(s_axil_awready && s_axil_wready && s_axil_arready, "all three channels ready");
    tick();
    s_axil_awvalid = 1'b0;
    s_axil_wvalid  = 1'b0;
    s_axil_arvalid = 1'b0;
    fork
      begin
        while (!s_axil_bvalid) tick();
        check(s_axil_bresp == OKAY, "same-cycle write response");
      end
      begin
        while (!s_axil_rvalid) tick();
        check(s_axil_rdata == v && s_axil_rresp == OKAY, $sformatf(
              "same-cycle read of 0x%04h returns the new value", a));
      end
    join
    tick();
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    axil_lock.put(1);
  end
  wr(A_IRQ_ENABLE, 0);

  // a read taken before the write is complete is served first
  axil_lock.get(1);
  v = $urandom;
  s_axil_awaddr = A_IRQ_ENABLE;
  s_axil_awvalid = 1'b1;
  s_axil_araddr = A_IRQ_ENABLE;
  s_axil_arvalid = 1'b1;
  tick();
  s_axil_awvalid = 1'b0;
  s_axil_arvalid = 1'b0;
  tick(3);
  s_axil_wdata  = v;
  s_axil_wstrb  = 4'hF;
  s_axil_wvalid = 1'b1;
  tick();
  s_axil_wvalid = 1'b0;
  s_axil_bready = 1'b1;
  s_axil_rready = 1'b1;
  fork
    begin
      while (!s_axil_bvalid) tick();
    end
    begin
      while (!s_axil_rvalid) tick();
      check(s_axil_rdata == 0, "older read returns the value before the write");
    end
  join
  tick();
  s_axil_bready = 1'b0;
  s_axil_rready = 1'b0;
  axil_lock.put(1);
  rd_expect(A_IRQ_ENABLE, v, "write after the older read");
  wr(A_IRQ_ENABLE, 0);

  // 64-bit cycle count, the low word latches the high word
  rd(A_CYCLES_LO, lo1);
  rd(A_CYCLES_LO, lo2);
  check(lo2 > lo1 && lo2 - lo1 < 64, "CYCLES_LO counts");
  rd_expect(A_CYCLES_HI, 0, "CYCLES_HI");
  force dut.u_regs.cycles_lo_q = 32'hFFFF_FF80;
  tick();
  release dut.u_regs.cycles_lo_q;
  rd(A_CYCLES_LO, lo1);
  check(lo1 >= 32'hFFFF_FF80, "CYCLES_LO before the carry");
  tick(200);
  rd_expect(A_CYCLES_HI, 0, "CYCLES_HI stays latched until the next low read");
  rd(A_CYCLES_LO, lo2);
  check(lo2 < 32'h100, "CYCLES_LO wrapped");
  rd_expect(A_CYCLES_HI, 1, "CYCLES_HI carried");
endtask

// sources for the stress runs
task automatic run_dump(int count, int gap_max);
  for (int i = 0; i < count && !stop_sources; i++) begin
    send_dump();
    tick($urandom_range(0, gap_max));
  end
endtask

task automatic run_meas(int count, int gap_max);
  for (int i = 0; i < count && !stop_sources; i++) begin
    send_meas();
    tick($urandom_range(0, gap_max));
  end
endtask

task automatic run_res(int count, int gap_max);
  for (int i = 0; i < count && !stop_sources; i++) begin
    send_res();
    tick($urandom_range(1, gap_max));
  end
endtask

bit consumer_run = 0;

task automatic run_consumer();
  while (consumer_run) begin
    for (int r = 0; r < NRING; r++) consume(r, $urandom_range(0, 1));
    tick($urandom_range(0, 60));
  end
endtask

task automatic stress(int n_dump, int n_meas, int n_res, int gap);
  consumer_run = 1;
  fork
    run_consumer();
    begin
      fork
        run_dump(n_dump, gap);
        run_meas(n_meas, gap);
        run_res(n_res, 40 * gap);
      join
      wait_quiet();
      consumer_run = 0;
    end
  join
  for (int r = 0; r < NRING; r++) conservation(r);
endtask

task automatic test_rings();
  logic [31:0] d;
  longint drops0;

  // exact outcomes with sparse records: four entries, ten records
  for (int r = 1; r < NRING; r++) begin
    ring_setup(r, 32'h1000_0000 + r * 32'h0100_0000, 2);
    drops0 = drops_seen[r];
    repeat (10) begin
      if (r == 1) send_dump();
      else send_meas();
      tick(80);
    end
    wait_quiet();
    rd_expect(ring_reg(r, R_WR), m_rd[r] + 4, "ring filled to four entries");
    rd(ring_reg(r, R_STATUS), d);
    check(d[1] == 1'b1, "STATUS.FULL when full");
    consume(r);
    check(drops_seen[r] - drops0 == 6, $sformatf(
          "six drops on a full ring, %0d", drops_seen[r] - drops0));
    check(last_seq[r] == 3, "the first four records are kept");
    rd(ring_reg(r, R_STATUS), d);
    check(d[1] == 1'b0, "STATUS.FULL clear after RD_INDEX update");

    // nine more records into four free entries
    drops0 = drops_seen[r];
    for (int k = 0; k < 3; k++) begin
      repeat (3) begin
        if (r == 1) send_dump();
        else send_meas();
        tick(80);
      end
      wait_quiet();
    end
    consume(r);
    check(drops_seen[r] - drops0 == 5, $sformatf(
          "nine records into four entries drop five, %0d", drops_seen[r] - drops0));

    // a disabled ring takes nothing
    wr(ring_reg(r, R_CTRL), 0);
    drops0 = drops_seen[r];
    repeat (3) begin
      if (r == 1) send_dump();
      else send_meas();
      tick(20);
    end
    wait_quiet();
    rd_expect(ring_reg(r, R_WR), m_rd[r], "disabled ring keeps WR_INDEX");
    consume(r);
    check(drops_seen[r] - drops0 == 3, "disabled ring drops every record");
    wr(ring_reg(r, R_CTRL), 1);
    conservation(r);
  end

  // a full result ring stalls the source and loses nothing
  ring_setup(0, 32'h2000_0000, 2);
  fork
    run_res(7, 4);
    begin
      poll(ring_reg(0, R_WR), 32'hFFFF_FFFF, m_rd[0] + 4);
      tick(200);
      check(res_valid && !res_ready, "result source stalled on a full ring");
      rd(ring_reg(0, R_STATUS), d);
      check(d[1] == 1'b1, "result ring FULL");
      consume(0);
      poll(ring_reg(0, R_WR), 32'hFFFF_FFFF, m_rd[0] + 3);
    end
  join
  conservation(0);

  // wraps, drops and host updates under random latency and backpressure
  mem.ready_pct = 50;
  mem.lat_min   = 1;
  mem.lat_max   = 80;
  ring_setup(0, 32'h3000_0FC0 & 32'hFFFF_FFC0, 2);
  ring_setup(1, 32'h4000_0000, 3);
  ring_setup(2, 32'h5000_0000, 4);
  stress(500, 500, 30, 6);
  check(delivered[1] > 40 && delivered[2] > 40, "rings wrapped several times");
  check(drops_seen[1] > 0, "the dump ring dropped records under load");
endtask

task automatic error_case(logic [1:0] resp);
  logic [31:0] d;
  logic [31:0] fail_index;
  int first_after;

  // result ring: kept, stalled, rewritten at the same index after RESTART
  ring_setup(0, 32'h6000_0000, 3);
  fail_index = m_rd[0] + 2;
  mem.wr_err[entry_addr(0, fail_index)>>4] = resp;
  fork
    run_res(5, 3);
  join_none
  poll(ring_reg(0, R_STATUS), 32'h1, 32'h1);
  rd(ring_reg(0, R_STATUS), d);
  check(d[3:2] == resp, $sformatf("result ring error response %0d", d[3:2]));
  rd_expect(ring_reg(0, R_WR), fail_index, "WR_INDEX stops at the failed result");
  rd(A_IRQ_STATUS, d);
  check(d[1], "IRQ RES_RING_ERR");
  tick(100);
  check(!res_ready, "no result taken while stopped");
  wr(ring_reg(0, R_CTRL), 3);
  poll(ring_reg(0, R_WR), 32'hFFFF_FFFF, m_rd[0] + 5);
  wait fork;
  conservation(0);
  rd_expect(ring_reg(0, R_STATUS), 0, "result ring running after RESTART");
  wr(A_IRQ_STATUS, 32'h2);
  rd(A_IRQ_STATUS, d);
  check(!d[1], "RES_RING_ERR cleared");

  // dump and measurement rings: the record is lost and counted, the ring restarts at its index
  for (int r = 1; r < NRING; r++) begin
    ring_setup(r, 32'h7000_0000 + r * 32'h10_0000, 4);
    fail_index = m_rd[r] + 3;
    mem.wr_err[entry_addr(r, fail_index)>>4] = resp;
    if (r == 1) run_dump(12, 3);
    else run_meas(12, 3);
    wait_quiet();
    rd(ring_reg(r, R_STATUS), d);
    check(d[0] && d[3:2] == resp, $sformatf("ring %0d stopped with response %0d", r, d[3:2]));
    rd_expect(ring_reg(r, R_WR), fail_index, "WR_INDEX stops at the failed record");
    rd(A_IRQ_STATUS, d);
    check(d[1+r] && d[3+r], "ring error and drop interrupts");
    consume(r);
    check(delivered[r] + drops_seen[r] == offered[r].size(),
          "records before the error kept, the rest counted");
    first_after = offered[r].size();
    wr(ring_reg(r, R_CTRL), 3);
    repeat (4) begin
      if (r == 1) send_dump();
      else send_meas();
      tick(30);
    end
    wait_quiet();
    d = read_entry(r, fail_index) >> 32;
    check(d == first_after, "first record after RESTART at the failed index");
    conservation(r);
    wr(A_IRQ_STATUS, 32'hFF);
  end
endtask

task automatic test_errors();
  error_case(SLVERR);
  error_case(DECERR);
  // errors under load on every ring at once
  mem.ready_pct = 60;
  ring_setup(0, 32'h0800_0000, 3);
  ring_setup(1, 32'h0900_0000, 3);
  ring_setup(2, 32'h0A00_0000, 3);
  for (int i = 0; i < 6; i++) begin
    mem.wr_err[entry_addr(1, m_rd[1]+5+9*i)>>4] = (i % 2) ? SLVERR : DECERR;
    mem.wr_err[entry_addr(2, m_rd[2]+4+7*i)>>4] = (i % 2) ? DECERR : SLVERR;
  end
  consumer_run = 1;
  fork
    run_consumer();
    begin
      fork
        run_dump(150, 8);
        run_meas(150, 8);
        run_res(12, 200);
        repeat (60) begin
          tick(100);
          for (int r = 0; r < NRING; r++) wr(ring_reg(r, R_CTRL), 3);
        end
      join
      for (int r = 0; r < NRING; r++) wr(ring_reg(r, R_CTRL), 3);
      wait_quiet();
      consumer_run = 0;
    end
  join
  for (int r = 0; r < NRING; r++) conservation(r);
endtask

task automatic test_reset();
  logic [31:0] d;

  // core reset in the middle of a write burst, the memory model reset alongside
  ring_setup(1, 32'h1100_0000, 4);
  mem.lat_min  = 20;
  mem.lat_max  = 60;
  stop_sources = 0;
  fork
    run_dump(200, 2);
  join_none
  while (!(m_axi_wvalid && m_axi_wready && !m_axi_wlast)) tick();
  tick();
  stop_sources = 1;
  check(mem.pending() > 0, "writes outstanding at the reset");
  first_cycle_access();
  wait fork;
  model_clear();
  stop_sources = 0;
  rd_expect(ring_reg(1, R_WR), 0, "WR_INDEX reset");
  rd_expect(ring_reg(1, R_CTRL), 0, "ring CTRL reset");
  rd_expect(ring_reg(1, R_BASE), 0, "ring BASE reset");
  rd_expect(A_IRQ_STATUS, 0, "IRQ_STATUS reset");
  ring_setup(1, 32'h1100_0000, 4);
  run_dump(12, 80);
  wait_quiet();
  conservation(1);
  check(delivered[1] == 12, "every record after the reset delivered");

  // core reset in the middle of a snapshot load
  load_start(32'h1200_0000, 300);
  while (!(m_axi_rvalid && m_axi_rready && !m_axi_rlast)) tick();
  tick();
  first_cycle_access();
  ld_dones = 0;
  ld_errs  = 0;
  tick(300);
  check(ld_dones == 0 && ld_errs == 0, "no load answer after the reset");
  rd_expect(A_STATUS, 0, "STATUS reset after a load");
  load_start(32'h1200_0400, 50);
  load_wait();
  check(ld_dones == 1 && snap_writes == 50, "load after the reset");
  for (int k = 0; k < 50; k++)
    check(snap[k] == mem.peek(32'h1200_0400 + 16 * k), "load data after the reset");

  // reset while both directions are busy
  model_clear();
  ring_setup(2, 32'h1300_0000, 3);
  fork
    run_meas(100, 1);
  join_none
  load_start(32'h1400_0000, 500);
  tick($urandom_range(20, 120));
  stop_sources = 1;
  first_cycle_access();
  wait fork;
  stop_sources = 0;
  model_clear();
  ring_setup(2, 32'h1300_0000, 3);
  run_meas(12, 30);
  wait_quiet();
  conservation(2);
endtask

task automatic test_softrst();
  logic [31:0] d;
  int low_cycles = 0;
  int busy_reads = 0;
  bit drained_ok = 1;
  bit fell = 0;
  mem.lat_min   = 5;
  mem.lat_max   = 50;
  mem.ready_pct = 50;
  ring_setup(0, 32'h2100_0000, 3);
  ring_setup(1, 32'h2200_0000, 5);
  ring_setup(2, 32'h2300_0000, 5);
  fork
    begin
      // engine reset watcher
      while (eng_rst_n) tick();
      fell = 1;
      drained_ok = (mem.pending() == 0) && !m_axi_wvalid && !m_axi_awvalid && !m_axi_arvalid;
      while (!eng_rst_n) begin
        low_cycles++;
        tick();
      end
    end
    begin
      fork
        run_dump(150, 6);
        run_meas(100, 8);
        run_res(5, 150);
      join_none
      load_start(32'h2400_0000, 400);
      while (!(m_axi_wvalid && m_axi_wready && !m_axi_wlast)) tick();
      tick();
      wr(A_CTRL, 1);
      rd(A_STATUS, d);
      check(d[0], "SOFT_RST_BUSY set");
      while (eng_rst_n) tick();
      rd(16'h5000, d, SLVERR);
      rd_expect(ring_reg(1, R_BASE), 32'h2200_0000, "ring BASE kept through the soft reset");
      do begin
        rd(A_STATUS, d);
        busy_reads++;
      end while (d[0]);
      rd(A_IRQ_STATUS, d);
      check(d[6], "IRQ SOFT_RESET_DONE");
      wait fork;
    end
  join
  check(fell, "engine reset asserted");
  check(drained_ok, "every burst finished and answered before the engine reset");
  check(low_cycles == 16, $sformatf("engine reset low for %0d cycles", low_cycles));
  check(busy_reads > 0, "registers answered during the soft reset");
  wait_quiet();
  for (int r = 0; r < NRING; r++) conservation(r);
  check(ld_dones + ld_errs <= 1, "at most one load answer");
  if (ld_dones == 1) begin
    for (int k = 0; k < 400; k++) check(snap[k] == mem.peek(32'h2400_0000 + 16 * k), "load data");
  end

  // a unit request after the release is served again
  wr(16'h5004, 32'h77);
  rd_expect(16'h5004, 32'h77, "unit window after the soft reset");
endtask

// soft reset with accepted acquisition jobs: their results are written in order before the
// drain, and the abort step waits while the result ring is full, stopped or disabled
task automatic abort_case(string name, int jobs, int hold);
  logic [31:0] d;
  logic [31:0] first_index;
  logic [31:0] wr_at_reset;
  bit abort_before_reset = 0;
  bit fell = 0;
  model_clear();
  ring_setup(0, 32'h2500_0000, (hold == 1) ? 1 : 4);
  first_index = m_rd[0];
  if (hold == 1) begin
    send_res();
    send_res();
    poll(ring_reg(0, R_STATUS), 32'h2, 32'h2);
  end else if (hold == 2) begin
    mem.wr_err[entry_addr(0, first_index)>>4] = SLVERR;
  end else if (hold == 3) begin
    wr(ring_reg(0, R_CTRL), 0);
  end
  acq_jobs = jobs;
  fork
    begin
      while (eng_rst_n) begin
        abort_before_reset = sr_abort;
        tick();
      end
      fell = 1;
      wr_at_reset = dut.ring_wr[31:0];
    end
    begin
      wr(A_CTRL, 1);
      rd(A_STATUS, d);
      check(d[0], {name, ": SOFT_RST_BUSY set"});
      if (jobs > 0) check(sr_abort, {name, ": sr_abort held while jobs are left"});
      if (hold != 0) begin
        tick(3000);
        check(eng_rst_n && sr_abort && !sr_abort_done, {name, ": abort step waits for the ring"});
        rd(A_STATUS, d);
        check(d[0], {name, ": SOFT_RST_BUSY while the ring holds the results back"});
        if (hold == 1) consume(0);
        if (hold == 2) begin
          rd(ring_reg(0, R_STATUS), d);
          check(d[0], {name, ": result ring stopped"});
          wr(ring_reg(0, R_CTRL), 3);
        end
        if (hold == 3) wr(ring_reg(0, R_CTRL), 1);
      end
      // a ring of two entries is read until the soft reset ends
      for (int n = 0; n < 2000; n++) begin
        rd(A_STATUS, d);
        if (!d[0]) break;
        if (hold == 1) consume(0);
        tick(20);
      end
      check(!d[0], {name, ": SOFT_RST_BUSY cleared"});
      rd(A_IRQ_STATUS, d);
      check(d[6], {name, ": IRQ SOFT_RESET_DONE"});
      wr(A_IRQ_STATUS, 32'hFF);
    end
  join
  check(fell && abort_before_reset, {name, ": sr_abort high up to the engine reset"});
  check(!sr_abort, {name, ": sr_abort low after the soft reset"});
  check(acq_jobs == 0, {name, ": every job ended"});
  check(wr_at_reset == first_index + jobs + ((hold == 1) ? 2 : 0), $sformatf(
        "%s: %0d results written before the engine reset, expected %0d", name,
        wr_at_reset - first_index, jobs + ((hold == 1) ? 2 : 0)));
  wait_quiet();
  conservation(0);
endtask

task automatic test_abort();
  mem.lat_min = 5;
  mem.lat_max = 40;
  abort_case("abort_idle", 0, 0);
  abort_case("abort_jobs", 5, 0);
  abort_case("abort_ring_full", 3, 1);
  abort_case("abort_ring_stopped", 3, 2);
  abort_case("abort_ring_disabled", 3, 3);
endtask

task automatic test_irq();
  logic [31:0] d;
  logic [31:0] model;
  logic [31:0] enable;
  model = 0;

  // unit events
  for (int i = 0; i < 20; i++) begin
    logic [31:0] e = $urandom & 32'hFFFF_FF00;
    evt = e;
    tick();
    evt = 0;
    model |= e;
    rd_expect(A_IRQ_STATUS, model, "sticky unit events");
    check(!irq, "irq low while nothing is enabled");
  end
  enable = $urandom & 32'hFFFF_FF00;
  wr(A_IRQ_ENABLE, enable);
  tick(2);
  check(irq == |(model & enable), "irq follows status and enable");
  wr(A_IRQ_STATUS, model & enable);
  model &= ~enable;
  rd_expect(A_IRQ_STATUS, model, "write one to clear");
  tick(2);
  check(!irq, "irq low after clear");

  // an event in the cycle of the clear keeps the bit
  wr(A_IRQ_ENABLE, 32'h200);
  evt = 32'h200;
  tick();
  evt = 0;
  tick(2);
  check(irq, "irq on enabled event");
  fork
    begin
      while (!(dut.host_acc && dut.host_write && dut.host_offset == 12'h010)) tick();
      evt = 32'h200;
      tick();
      evt = 0;
    end
    wr(A_IRQ_STATUS, 32'h200);
  join
  rd(A_IRQ_STATUS, d);
  check(d[9], "set wins over clear in the same cycle");
  wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
  rd_expect(A_IRQ_STATUS, 0, "all cleared");
  tick(2);
  check(!irq, "irq low");

  // host events
  wr(A_IRQ_ENABLE, 32'hFF);
  ring_setup(0, 32'h3100_0000, 2);
  run_res(1, 2);
  poll(A_IRQ_STATUS, 32'h1, 32'h1);
  tick(2);
  check(irq, "irq on RESULT");
  conservation(0);
  send_dump();
  send_meas();
  tick(10);
  rd(A_IRQ_STATUS, d);
  check(d[4] && d[5], "DUMP_DROP and MEAS_DROP on disabled rings");
  consume(1);
  consume(2);
  mem.rd_err[32'h3200_0040>>4] = SLVERR;
  load_start(32'h3200_0000, 10);
  load_wait();
  rd(A_IRQ_STATUS, d);
  check(d[7], "LOAD_ERR");
  wr(A_CTRL, 1);
  poll(A_STATUS, 32'h1, 32'h0);
  rd(A_IRQ_STATUS, d);
  check(d[6], "SOFT_RESET_DONE");
  check(d[3:1] == 0, "no ring error without an error response");
  wr(A_IRQ_STATUS, 32'hFF);
  rd_expect(A_IRQ_STATUS, 0, "host bits cleared");
  tick(2);
  check(!irq, "irq low at the end");
  irq_level_case();
endtask

// the level input shows in IRQ_LEVEL and drives irq through its enable, one cycle behind
task automatic irq_level_case();
  logic [31:0] d;
  logic [1:0] resp;
  wr(A_IRQ_ENABLE, 0);
  wr(A_IRQ_LEVEL_EN, 0);
  rd_expect(A_IRQ_LEVEL, 0, "IRQ_LEVEL low");
  mon_irq = 1'b1;
  tick();
  rd_expect(A_IRQ_LEVEL, 1, "IRQ_LEVEL follows mon_irq");
  check(!irq, "irq low while IRQ_LEVEL_EN is clear");
  rd_expect(A_IRQ_STATUS, 0, "a level sets no IRQ_STATUS bit");
  wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
  rd_expect(A_IRQ_LEVEL, 1, "IRQ_STATUS W1C leaves IRQ_LEVEL");
  axil_write(A_IRQ_LEVEL, 32'h0, 4'hF, resp);
  check(resp == SLVERR, "IRQ_LEVEL write refused");
  rd_expect(A_IRQ_LEVEL, 1, "refused write leaves IRQ_LEVEL");
  check(!irq, "irq low after the refused write");

  // irq is registered: one edge after the enable write lands, and one edge after the level
  fork
    wr(A_IRQ_LEVEL_EN, 1);
    begin
      while (!(dut.host_acc && dut.host_write && dut.host_offset == 12'h028)) tick();
      check(!irq, "irq low in the cycle of the enable write");
      tick();
      check(!irq, "irq low in the cycle after the enable write");
      tick();
      check(irq, "irq one cycle after the enable");
    end
  join
  rd_expect(A_IRQ_LEVEL_EN, 1, "IRQ_LEVEL_EN set");
  @(negedge clk);
  mon_irq = 1'b0;
  check(irq, "irq high in the cycle mon_irq falls");
  @(posedge clk);
  #0.2;
  check(!irq, "irq low one cycle after mon_irq");
  rd_expect(A_IRQ_LEVEL, 0, "IRQ_LEVEL clear");
  @(negedge clk);
  mon_irq = 1'b1;
  check(!irq, "irq low in the cycle mon_irq rises");
  @(posedge clk);
  #0.2;
  check(irq, "irq high one cycle after mon_irq");

  // the level and the enabled status bits are ORed
  wr(A_IRQ_ENABLE, 32'h100);
  evt = 32'h100;
  tick();
  evt = 0;
  mon_irq = 1'b0;
  tick(2);
  check(irq, "irq held by the status bit alone");
  wr(A_IRQ_STATUS, 32'h100);
  tick(2);
  check(!irq, "irq low with both cleared");
  mon_irq = 1'b1;
  tick(2);
  check(irq, "irq back on the level");
  wr(A_IRQ_LEVEL_EN, 0);
  tick(2);
  check(!irq, "irq low with the level disabled");
  rd(A_IRQ_STATUS, d);
  check(d == 0, "IRQ_STATUS untouched by the level");
  mon_irq = 1'b0;
  wr(A_IRQ_ENABLE, 0);
endtask

task automatic load_case(logic [31:0] addr, int words, int err_beat, logic [1:0] resp);
  logic [31:0] d;
  int reads0 = mem.reads_done;
  if (err_beat >= 0) mem.rd_err[(addr+16*err_beat)>>4] = resp;
  load_start(addr, words);
  load_wait();
  if (err_beat < 0) begin
    check(ld_dones == 1 && ld_errs == 0, $sformatf("load of %0d words at 0x%08h done", words, addr
          ));
    check(snap_writes == words, $sformatf("%0d of %0d words written", snap_writes, words));
    rd(A_STATUS, d);
    check(d[2] == 1'b0, "LOAD_ERROR clear after a good load");
  end else begin
    check(ld_dones == 0 && ld_errs == 1, "load ends with ld_err");
    check(snap_writes == err_beat, $sformatf(
          "words before the error written: %0d of %0d", snap_writes, err_beat));
    rd(A_STATUS, d);
    check(d[2] && d[5:4] == resp, "LOAD_ERROR and LOAD_RESP");
  end
  check(snap_order_faults == 0, "snapshot words written in order from 0");
  for (int k = 0; k < snap_writes; k++) begin
    check(snap[k] == mem.peek(addr + 16 * k), $sformatf("snapshot word %0d", k));
  end
  if (words == 0) check(mem.reads_done == reads0, "no read for an empty load");
endtask

task automatic test_load();
  logic [31:0] d;
  mem.ready_pct = 60;
  mem.lat_min   = 1;
  mem.lat_max   = 30;
  load_case(32'h4000_0000, 1, -1, OKAY);
  load_case(32'h4000_0FC0, 100, -1, OKAY);
  load_case(32'h4000_1F00, 33, -1, OKAY);
  load_case(32'h4000_2000, 0, -1, OKAY);
  for (int i = 0; i < 4; i++) begin
    load_case({8'h41, 18'($urandom), 6'd0}, $urandom_range(1, 700), -1, OKAY);
  end
  load_case(32'h4200_0000, 4096, -1, OKAY);
  load_case(32'h4300_0FC0, 200, 77, SLVERR);
  load_case(32'h4300_2000, 200, 0, DECERR);
  load_case(32'h4300_4000, 64, 63, SLVERR);
  load_case(32'h4300_6000, 50, -1, OKAY);

  // a request during a load is refused at once, and the load goes on
  wr(A_IRQ_STATUS, 32'hFF);
  load_start(32'h4400_0000, 300);
  tick(10);
  ld_addr = 32'h4500_0000;
  ld_req  = 1'b1;
  tick();
  ld_req = 1'b0;
  check(ld_err && ld_errs == 0 && ld_dones == 0, "second request refused in the next cycle");
  tick();
  check(ld_errs == 1, "one refusal");
  ld_errs = 0;
  load_wait();
  tick(200);
  check(ld_dones == 1 && ld_errs == 0 && snap_writes == 300, "first load completes");
  for (int k = 0; k < 300; k++)
    check(snap[k] == mem.peek(32'h4400_0000 + 16 * k), "first load data");
  rd(A_STATUS, d);
  check(d[2] == 1'b0, "a refusal leaves LOAD_ERROR clear");
  rd(A_IRQ_STATUS, d);
  check(d[7] == 1'b0, "a refusal sets no LOAD_ERR");

  // a request in the cycle a load ends starts the next load
  load_start(32'h4600_0000, 40);
  while (!(dut.u_load.finish_ok)) tick();
  ld_addr  = 32'h4700_0000;
  ld_words = 24;
  ld_req   = 1'b1;
  tick();
  ld_req = 1'b0;
  check(ld_done && !ld_err, "the first load ends");
  tick();
  snap.delete();
  snap_writes = 0;
  snap_order_faults = 0;
  ld_dones = 0;
  ld_errs = 0;
  load_wait();
  check(ld_dones == 1 && ld_errs == 0 && snap_writes == 24, "the next load runs at once");
  check(snap_order_faults == 0, "the next load writes from word 0");
  for (int k = 0; k < 24; k++)
    check(snap[k] == mem.peek(32'h4700_0000 + 16 * k), "next load data");
endtask

task automatic test_random();
  logic [31:0] d;
  rd_expect(A_ID, 32'h4B474E53, "ID after a random start");
  for (int r = 0; r < NRING; r++) begin
    for (int o = 0; o < 7; o++) rd_expect(ring_reg(r, o * 4), 0, "ring register reset");
  end
  rd_expect(A_IRQ_STATUS, 0, "IRQ_STATUS reset");
  rd_expect(A_STATUS, 0, "STATUS reset");
  check(!irq && !ld_done && !ld_err && !ld_wr_valid && !res_ready, "outputs reset");
  ring_setup(0, 32'h5100_0000, 2);
  ring_setup(1, 32'h5200_0000, 3);
  ring_setup(2, 32'h5300_0000, 3);
  fork
    stress(150, 150, 8, 6);
    begin
      load_start(32'h5400_0000, 200);
      load_wait();
    end
  join
  check(ld_dones == 1 && snap_writes == 200, "load next to ring traffic");
  for (int k = 0; k < 200; k++) check(snap[k] == mem.peek(32'h5400_0000 + 16 * k), "load data");
endtask
