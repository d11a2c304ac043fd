`timescale 1ns / 1ps

module tb_host;

  localparam int NWIN = 9;
  localparam int NRING = 3;

  // host window
  localparam logic [15:0] A_ID = 16'h000;
  localparam logic [15:0] A_BUILD = 16'h004;
  localparam logic [15:0] A_CTRL = 16'h008;
  localparam logic [15:0] A_STATUS = 16'h00C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h010;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h014;
  localparam logic [15:0] A_CYCLES_LO = 16'h018;
  localparam logic [15:0] A_CYCLES_HI = 16'h01C;
  localparam logic [15:0] A_RB_TIMEOUTS = 16'h020;
  localparam logic [15:0] A_IRQ_LEVEL = 16'h024;
  localparam logic [15:0] A_IRQ_LEVEL_EN = 16'h028;
  localparam logic [15:0] R_BASE = 16'h00;
  localparam logic [15:0] R_SIZE = 16'h04;
  localparam logic [15:0] R_WR = 16'h08;
  localparam logic [15:0] R_RD = 16'h0C;
  localparam logic [15:0] R_CTRL = 16'h10;
  localparam logic [15:0] R_STATUS = 16'h14;
  localparam logic [15:0] R_DROPS = 16'h18;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst_n = 1'b1;
  logic eng_rst_n;
  logic [15:0] s_axil_awaddr = '0;
  logic [2:0] s_axil_awprot = '0;
  logic s_axil_awvalid = 1'b0;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata = '0;
  logic [3:0] s_axil_wstrb = '0;
  logic s_axil_wvalid = 1'b0;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready = 1'b0;
  logic [15:0] s_axil_araddr = '0;
  logic [2:0] s_axil_arprot = '0;
  logic s_axil_arvalid = 1'b0;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready = 1'b0;
  logic [3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arlock;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [15:0] rb_addr;
  logic [31:0] rb_wdata;
  logic [3:0] rb_wstrb;
  logic rb_write;
  logic [NWIN-1:0] rb_req;
  logic [NWIN-1:0] rb_ack;
  logic [NWIN-1:0] rb_err;
  logic [NWIN*32-1:0] rb_rdata;
  logic [31:0] evt = '0;
  logic irq;
  logic mon_irq = 1'b0;
  logic res_valid = 1'b0;
  logic res_ready;
  logic [511:0] res_rec = '0;
  logic dump_valid = 1'b0;
  logic [511:0] dump_rec = '0;
  logic meas_valid = 1'b0;
  logic [511:0] meas_rec = '0;
  logic pps_irq = 1'b0;
  logic time_valid = 1'b0;
  logic time_ready;
  logic [511:0] time_rec = '0;
  logic ld_req = 1'b0;
  logic [31:0] ld_addr = '0;
  logic [12:0] ld_words = '0;
  logic ld_done;
  logic ld_err;
  logic ld_wr_valid;
  logic [11:0] ld_wr_addr;
  logic [127:0] ld_wr_data;
  logic sr_abort;
  logic sr_abort_done;

  kg_host_top dut (.*);

  tb_host_axi_mem mem (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  // results
  string test_name;
  string run_name;
  int passed = 0;
  int failed = 0;

  string last_check;

  function automatic void check(bit ok, string what);
    last_check = what;
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 40) $display("%0t FAIL %s", $time, what);
    end
  endfunction

  task automatic tick(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #0.2;
    end
  endtask

  // unit stand-ins
  // windows 1 to 8 answer after 1 to 16 cycles; offsets from 0x800 are refused
  logic [NWIN-1:0] rb_mute = '0;
  logic [31:0] unit_mem[int];
  bit rb_pending = 0;
  int rb_wait = 0;
  int rb_win = 0;
  logic [15:0] rb_addr_q;
  logic rb_write_q;
  int rb_faults = 0;
  int rb_requests = 0;

  // one window can be made to answer late, after the time-out; the others can take a fixed time
  localparam int LATE_CYCLES = 48;
  int rb_late_win = -1;
  int rb_fixed_wait = -1;
  int late_wait = -1;
  int late_win = 0;
  logic [15:0] late_addr;
  logic late_write;
  int late_acks = 0;
  int late_while_busy = 0;

  function automatic logic [31:0] unit_fill(logic [15:0] a);
    return {a, ~a} ^ 32'h3C5A_0F96;
  endfunction

  task automatic rb_answer(output logic [NWIN-1:0] ack, output logic [NWIN-1:0] err,
                           output logic [NWIN*32-1:0] data);
    ack = '0;
    err = '0;
    data = '0;
    ack[rb_win] = 1'b1;
    err[rb_win] = rb_addr_q[11];
    if (!rb_write_q && !rb_addr_q[11]) begin
      data[rb_win*32+:32] = unit_mem.exists(rb_addr_q) ? unit_mem[rb_addr_q] : unit_fill(rb_addr_q);
    end
  endtask

  always @(posedge clk) begin
    logic [NWIN-1:0] ack;
    logic [NWIN-1:0] err;
    logic [NWIN*32-1:0] data;
    ack  = '0;
    err  = '0;
    data = '0;
    if (!eng_rst_n) begin
      rb_pending = 0;
    end else if (rb_pending) begin
      if (rb_wait == 0) begin
        rb_answer(ack, err, data);
        rb_pending = 0;
      end else begin
        rb_wait--;
      end
    end
    if (!eng_rst_n) begin
      late_wait = -1;
    end else if (late_wait > 0) begin
      late_wait--;
    end else if (late_wait == 0) begin
      ack[late_win] = 1'b1;
      if (!late_write) data[late_win*32+:32] = unit_fill(late_addr);
      late_wait = -1;
      late_acks++;
      if (dut.rb_busy) late_while_busy++;
    end
    if (rst_n && |rb_req && rb_late_win >= 0 && rb_req[rb_late_win]) begin
      rb_requests++;
      late_win   = rb_late_win;
      late_addr  = rb_addr;
      late_write = rb_write;
      late_wait  = LATE_CYCLES - 1;
    end else if (rst_n && |rb_req) begin
      rb_requests++;
      if (!$onehot(rb_req) || rb_req[0] || rb_pending || !eng_rst_n) rb_faults++;
      rb_win = 0;
      for (int w = 0; w < NWIN; w++) if (rb_req[w]) rb_win = w;
      if (rb_addr[15:12] != rb_win) rb_faults++;
      if (rb_write && rb_wstrb != 4'hF) rb_faults++;
      rb_addr_q  = rb_addr;
      rb_write_q = rb_write;
      if (rb_write && !rb_addr[11]) unit_mem[rb_addr] = rb_wdata;
      if (!rb_mute[rb_win]) begin
        rb_wait = (rb_fixed_wait >= 0) ? rb_fixed_wait : $urandom_range(0, 15);
        if (rb_wait == 0) rb_answer(ack, err, data);
        else begin
          rb_wait--;
          rb_pending = 1;
        end
      end
    end
    rb_ack   <= ack;
    rb_err   <= err;
    rb_rdata <= data;
  end

  initial begin
    rb_ack   = '0;
    rb_err   = '0;
    rb_rdata = '0;
  end

  // axi4-lite driver
  semaphore axil_lock = new(1);
  int unsigned axil_skew = 2;

  task automatic axil_write(input logic [15:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    int aw_delay = $urandom_range(0, axil_skew);
    int w_delay = $urandom_range(0, axil_skew);
    int b_delay = $urandom_range(0, axil_skew);
    axil_lock.get(1);
    fork
      begin
        tick(aw_delay);
        s_axil_awaddr  = addr;
        s_axil_awvalid = 1'b1;
        while (!s_axil_awready) tick();
        tick();
        s_axil_awvalid = 1'b0;
      end
      begin
        tick(w_delay);
        s_axil_wdata  = data;
        s_axil_wstrb  = strb;
        s_axil_wvalid = 1'b1;
        while (!s_axil_wready) tick();
        tick();
        s_axil_wvalid = 1'b0;
      end
    join
    tick(b_delay);
    s_axil_bready = 1'b1;
    while (!s_axil_bvalid) tick();
    resp = s_axil_bresp;
    tick();
    s_axil_bready = 1'b0;
    axil_lock.put(1);
  endtask

  task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    int r_delay = $urandom_range(0, axil_skew);
    axil_lock.get(1);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    while (!s_axil_arready) tick();
    tick();
    s_axil_arvalid = 1'b0;
    tick(r_delay);
    s_axil_rready = 1'b1;
    while (!s_axil_rvalid) tick();
    data = s_axil_rdata;
    resp = s_axil_rresp;
    tick();
    s_axil_rready = 1'b0;
    axil_lock.put(1);
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input logic [1:0] exp = OKAY);
    logic [1:0] resp;
    axil_write(addr, data, 4'hF, resp);
    check(resp == exp, $sformatf("write 0x%04h response %0d, expected %0d", addr, resp, exp));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data,
                    input logic [1:0] exp = OKAY);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check(resp == exp, $sformatf("read 0x%04h response %0d, expected %0d", addr, resp, exp));
  endtask

  task automatic rd_expect(input logic [15:0] addr, input logic [31:0] exp_data, input string what);
    logic [31:0] data;
    rd(addr, data);
    check(data == exp_data, $sformatf("%s: read 0x%08h, expected 0x%08h", what, data, exp_data));
  endtask

  // ring model
  // records carry their ring in word 0 and their sequence number in word 1
  logic [511:0] offered[NRING][$];
  logic [31:0] m_base[NRING];
  int m_size[NRING];
  logic [31:0] m_rd[NRING];
  int last_seq[NRING];
  int next_res;
  int delivered[NRING];
  longint drops_seen[NRING];

  function automatic logic [15:0] ring_reg(int r, logic [15:0] off);
    return 16'h040 + 16'h020 * r + off;
  endfunction

  function automatic logic [511:0] make_rec(int r, int seq);
    logic [511:0] rec;
    for (int i = 0; i < 16; i++) rec[i*32+:32] = $urandom;
    rec[31:0]  = {$urandom} & 32'hFFFF_FFF0 | (r + 1);
    rec[63:32] = seq;
    return rec;
  endfunction

  function automatic logic [31:0] entry_addr(int r, logic [31:0] index);
    logic [31:0] slot = index & ((32'd1 << m_size[r]) - 1);
    return m_base[r] + slot * 64;
  endfunction

  function automatic logic [511:0] read_entry(int r, logic [31:0] index);
    logic [31:0] a = entry_addr(r, index);
    return {mem.peek(a + 48), mem.peek(a + 32), mem.peek(a + 16), mem.peek(a)};
  endfunction

  task automatic model_clear();
    for (int r = 0; r < NRING; r++) begin
      offered[r].delete();
      m_base[r] = '0;
      m_size[r] = 0;
      m_rd[r] = '0;
      last_seq[r] = -1;
      delivered[r] = 0;
      drops_seen[r] = 0;
    end
    next_res = 0;
  endtask

  task automatic ring_setup(int r, logic [31:0] base, int size);
    logic [31:0] w;
    m_base[r] = base;
    m_size[r] = size;
    wr(ring_reg(r, R_BASE), base);
    wr(ring_reg(r, R_SIZE), size);
    rd(ring_reg(r, R_WR), w);
    m_rd[r] = w;
    wr(ring_reg(r, R_RD), w);
    wr(ring_reg(r, R_CTRL), 32'h1);
  endtask

  // the host side: take every visible record, check it, free some or all entries
  task automatic consume(int r, bit all = 1);
    logic [31:0] w;
    logic [31:0] d;
    int n;
    rd(ring_reg(r, R_WR), w);
    n = w - m_rd[r];
    check(n >= 0 && n <= (1 << m_size[r]), $sformatf(
          "ring %0d occupancy %0d within 2^%0d", r, n, m_size[r]));
    if (n < 0 || n > (1 << m_size[r])) n = 0;
    if (!all && n > 1) n = $urandom_range(1, n);
    for (int i = 0; i < n; i++) begin
      logic [511:0] rec = read_entry(r, m_rd[r] + i);
      int seq = rec[63:32];
      bit known = (rec[3:0] == r + 1) && seq >= 0 && seq < offered[r].size();
      check(known && rec == offered[r][seq], $sformatf(
            "ring %0d index %0d holds an offered record (seq %0d)", r, m_rd[r] + i, seq));
      if (r == 0) begin
        check(seq == next_res, $sformatf(
              "result %0d delivered in order, expected %0d", seq, next_res));
        next_res = seq + 1;
      end else begin
        check(seq > last_seq[r], $sformatf("ring %0d record %0d after %0d", r, seq, last_seq[r]));
        last_seq[r] = seq;
      end
      delivered[r]++;
    end
    m_rd[r] = m_rd[r] + n;
    if (n > 0) wr(ring_reg(r, R_RD), m_rd[r]);
    rd(ring_reg(r, R_DROPS), d);
    drops_seen[r] += d;
  endtask

  task automatic send_dump();
    logic [511:0] rec = make_rec(1, offered[1].size());
    offered[1].push_back(rec);
    dump_rec   = rec;
    dump_valid = 1'b1;
    tick();
    dump_valid = 1'b0;
  endtask

  task automatic send_meas();
    logic [511:0] rec = make_rec(2, offered[2].size());
    offered[2].push_back(rec);
    meas_rec   = rec;
    meas_valid = 1'b1;
    tick();
    meas_valid = 1'b0;
  endtask

  task automatic send_res();
    logic [511:0] rec = make_rec(0, offered[0].size());
    offered[0].push_back(rec);
    res_rec   = rec;
    res_valid = 1'b1;
    while (!res_ready) tick();
    tick();
    res_valid = 1'b0;
  endtask

  task automatic wait_quiet(int cycles = 400);
    int quiet = 0;
    while (quiet < cycles) begin
      tick();
      if (mem.pending() == 0 && !m_axi_awvalid && !m_axi_wvalid) quiet++;
      else quiet = 0;
    end
  endtask

  // every record offered is either delivered or counted as a drop
  task automatic conservation(int r);
    consume(r);
    if (r == 0) begin
      check(delivered[0] == offered[0].size(), $sformatf(
            "every result delivered once: %0d of %0d", delivered[0], offered[0].size()));
    end else begin
      check(delivered[r] + drops_seen[r] == offered[r].size(), $sformatf(
            "ring %0d: %0d delivered + %0d dropped = %0d offered",
            r,
            delivered[r],
            drops_seen[r],
            offered[r].size()
            ));
    end
  endtask

  // snapshot buffer model
  logic [127:0] snap[int];
  int snap_writes = 0;
  int snap_order_faults = 0;
  int ld_dones = 0;
  int ld_errs = 0;

  always @(posedge clk) begin
    if (rst_n && ld_wr_valid) begin
      if (ld_wr_addr != snap_writes[11:0]) snap_order_faults++;
      snap[ld_wr_addr] = ld_wr_data;
      snap_writes++;
    end
    if (rst_n && ld_done) ld_dones++;
    if (rst_n && ld_err) ld_errs++;
  end

  task automatic load_start(logic [31:0] addr, int words);
    snap.delete();
    snap_writes = 0;
    snap_order_faults = 0;
    ld_dones = 0;
    ld_errs = 0;
    ld_addr = addr;
    ld_words = words;
    ld_req = 1'b1;
    tick();
    ld_req = 1'b0;
  endtask

  task automatic load_wait(int limit = 20000);
    int t = 0;
    while (ld_dones + ld_errs == 0 && t < limit) begin
      tick();
      t++;
    end
    tick(4);
  endtask

  // acquisition stand-in: while sr_abort is high it ends its accepted jobs with one result
  // each, and is done once none is left and no result is offered
  int acq_jobs = 0;
  assign sr_abort_done = sr_abort && (acq_jobs == 0) && !res_valid;

  initial begin
    forever begin
      wait (rst_n && sr_abort && acq_jobs > 0);
      tick(2);
      while (acq_jobs > 0) begin
        send_res();
        acq_jobs--;
      end
    end
  end

  // reset
  task automatic core_reset(int cycles = 5);
    rst_n = 1'b0;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_rready = 1'b0;
    res_valid = 1'b0;
    dump_valid = 1'b0;
    meas_valid = 1'b0;
    ld_req = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
  endtask

  // tests
  `include "tb_host_tests.svh"

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("NAME=%s", run_name)) run_name = test_name;
    #0.1 rst_n = 1'b0;
    model_clear();
    tick(4);
    rst_n = 1'b1;
    tick(6);
    case (test_name)
      "regs": test_regs();
      "rings": test_rings();
      "errors": test_errors();
      "reset": test_reset();
      "softrst": test_softrst();
      "abort": test_abort();
      "irq": test_irq();
      "load": test_load();
      "random": test_random();
      default: check(0, {"unknown test ", test_name});
    endcase
    check(mem.faults == 0, $sformatf("memory model saw %0d protocol faults", mem.faults));
    check(rb_faults == 0, $sformatf("unit stand-ins saw %0d register bus faults", rb_faults));
    $display("%s: %0d passed, %0d failed", run_name, passed, failed);
    $finish;
  end

  initial begin
    #4ms;
    check(0, "watchdog: the test did not finish");
    $display("%s: %0d passed, %0d failed", run_name, passed, failed);
    $finish;
  end

endmodule
