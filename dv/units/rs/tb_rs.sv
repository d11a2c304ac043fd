`timescale 1ns / 1ps

module tb_rs;

  `include "kg_defs.vh"

  // the small build has one band and no rate 1, and its cases put both captures on band 0
  parameter integer NB = 2;
  parameter integer FFT_LOG2_MAX = 14;
  localparam integer LAST = NB - 1;
  localparam integer BAND0_MAX = (NB > 1) ? 200000 : 1400000;
  localparam integer BAND1_MAX = 900000;
  localparam integer WORDS = 4096;

  // parameter file layout, nine values per capture case
  localparam integer P_BAND = 0;
  localparam integer P_RATE = 1;
  localparam integer P_FREQ = 2;
  localparam integer P_SCALE = 3;
  localparam integer P_START = 4;
  localparam integer P_TAG = 5;
  localparam integer P_ORIGIN = 6;
  localparam integer P_FLAGS = 7;
  localparam integer P_CLIP = 8;
  localparam integer P_CASE = 9;
  localparam integer P_LEN0 = 18;
  localparam integer P_LEN1 = 19;
  localparam integer P_BASE0 = 20;
  localparam integer P_BASE1 = 21;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1.11 clk = ~clk;

  reg rb_req = 1'b0;
  reg rb_write = 1'b0;
  reg [KG_RB_AW-1:0] rb_addr = '0;
  reg [31:0] rb_wdata = '0;
  reg [3:0] rb_wstrb = 4'hF;
  wire rb_ack;
  wire rb_err;
  wire [31:0] rb_rdata;
  reg [NB-1:0] in_valid = '0;
  reg [NB*KG_SMP_W-1:0] in_i = '0;
  reg [NB*KG_SMP_W-1:0] in_q = '0;
  reg [NB*KG_FLAG_W-1:0] in_flags = '0;
  reg [NB*KG_CNT_W-1:0] in_count = '0;
  reg [NB-1:0] band_rst = '0;
  reg [NB*KG_GEN_W-1:0] timeline_gen = '0;
  reg cap_start = 1'b0;
  reg [1:0] cap_band = '0;
  reg cap_rate = 1'b0;
  reg [31:0] cap_freq = '0;
  reg [7:0] cap_tag = '0;
  wire cap_done;
  wire cap_abort;
  wire [KG_ORIGIN_W-1:0] cap_origin;
  reg ld_req = 1'b0;
  reg ld_wr_valid = 1'b0;
  reg [KG_SNAP_AW-1:0] ld_wr_addr = '0;
  reg [KG_SNAP_WORD_W-1:0] ld_wr_data = '0;
  reg ld_done = 1'b0;
  reg ld_err = 1'b0;
  wire snap_valid;
  wire [7:0] snap_tag;
  wire [1:0] snap_band;
  wire snap_rate;
  wire [KG_GEN_W-1:0] snap_gen;
  wire [KG_SNAP_MS_MAX*KG_FLAG_W-1:0] snap_ms_flags;
  reg snap_rd_en = 1'b0;
  reg [KG_SNAP_AW-1:0] snap_rd_addr = '0;
  wire [KG_SNAP_WORD_W-1:0] snap_rd_data;

  kg_rs_top #(
      .NB(NB),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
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
      .in_valid(in_valid),
      .in_i(in_i),
      .in_q(in_q),
      .in_flags(in_flags),
      .in_count(in_count),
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

  // stimulus and expected values from the model
  reg [19:0] band0_mem[0:BAND0_MAX-1];
  reg [19:0] band1_mem[0:BAND1_MAX-1];
  reg [127:0] exp_b[0:WORDS-1];
  reg [127:0] exp_a[0:WORDS-1];
  reg [63:0] params[0:31];
  string case_dir;

  integer passed = 0;
  integer failed = 0;
  bit quick;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s at %0t", what, $time);
    end
  endtask

  // band streams: one sample every 8 to 11 cycles unless stopped
  reg [NB-1:0] band_run = '0;
  integer band_index[NB];
  integer band_wait[NB];
  longint band_base[NB];
  integer band_len[NB];

  always @(posedge clk) begin
    for (int b = 0; b < NB; b++) begin
      in_valid[b] <= 1'b0;
      if (band_run[b] && !band_rst[b]) begin
        if (band_wait[b] == 0) begin
          automatic int k = band_index[b] % band_len[b];
          automatic logic [19:0] s = (b == 0) ? band0_mem[k] : band1_mem[k];
          in_valid[b] <= 1'b1;
          in_i[b*KG_SMP_W+:KG_SMP_W] <= s[7:0];
          in_q[b*KG_SMP_W+:KG_SMP_W] <= s[15:8];
          in_flags[b*KG_FLAG_W+:KG_FLAG_W] <= s[19:16];
          in_count[b*KG_CNT_W+:KG_CNT_W] <= band_base[b] + band_index[b];
          band_index[b] <= band_index[b] + 1;
          band_wait[b] <= 7 + $urandom_range(0, 3);
        end else begin
          band_wait[b] <= band_wait[b] - 1;
        end
      end
    end
  end

  // exactly one answer per capture start
  integer dones = 0;
  integer aborts = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cap_done) dones++;
      if (cap_abort) aborts++;
      if (cap_done && cap_abort) begin
        failed++;
        $display("FAIL done and abort together at %0t", $time);
      end
    end
  end

  task automatic rb_access(input bit write, input [11:0] addr, input [31:0] wdata,
                           input [3:0] strobe, output [31:0] rdata, output bit err);
    integer waited;
    rb_req   <= 1'b1;
    rb_write <= write;
    rb_addr  <= addr;
    rb_wdata <= wdata;
    rb_wstrb <= strobe;
    @(posedge clk);
    rb_req <= 1'b0;
    waited = 0;
    while (!rb_ack && waited < 32) begin
      @(posedge clk);
      waited++;
    end
    check(rb_ack, "register answer");
    rdata = rb_rdata;
    err   = rb_err;
  endtask

  task automatic rb_read_check(input [11:0] addr, input [31:0] expected, input string what);
    logic [31:0] value;
    bit err;
    rb_access(1'b0, addr, 32'd0, 4'hF, value, err);
    check(!err && value == expected, what);
    if (value != expected) $display("  %s read %h expected %h", what, value, expected);
  endtask

  task automatic rb_write_reg(input [11:0] addr, input [31:0] value);
    logic [31:0] unused;
    bit err;
    rb_access(1'b1, addr, value, 4'hF, unused, err);
    check(!err, "register write");
  endtask

  // the timeline generation of a band, zero for a band that the build lacks
  function automatic logic [7:0] gen_of(input int band);
    return (band < NB) ? timeline_gen[band*8+:8] : 8'd0;
  endfunction

  task automatic wait_sample(input int band, input int index);
    while (band_index[band] < index) @(posedge clk);
  endtask

  task automatic start_capture(input int band, input bit rate, input [31:0] freq, input [7:0] tag);
    cap_band  <= band[1:0];
    cap_rate  <= rate;
    cap_freq  <= freq;
    cap_tag   <= tag;
    cap_start <= 1'b1;
    @(posedge clk);
    cap_start <= 1'b0;
  endtask

  // waits for the one answer of a capture; returns 1 for done, 0 for abort, -1 for none
  task automatic wait_answer(input int limit, output int result);
    int waited;
    waited = 0;
    result = -1;
    while (waited < limit) begin
      @(posedge clk);
      waited++;
      if (cap_done) begin
        result = 1;
        break;
      end
      if (cap_abort) begin
        result = 0;
        break;
      end
    end
  endtask

  task automatic read_snapshot(input bit use_a, output int mismatches);
    logic [127:0] expected;
    mismatches = 0;
    for (int w = 0; w < WORDS + 2; w++) begin
      snap_rd_en   <= (w < WORDS);
      snap_rd_addr <= w[KG_SNAP_AW-1:0];
      @(posedge clk);
      if (w >= 2) begin
        expected = use_a ? exp_a[w-2] : exp_b[w-2];
        if (snap_rd_data !== expected) begin
          if (mismatches < 4) begin
            $display("  word %0d read %h expected %h", w - 2, snap_rd_data, expected);
          end
          mismatches++;
        end
      end
    end
    snap_rd_en <= 1'b0;
  endtask

  task automatic run_capture_case(input int first, input bit use_a);
    logic [7:0] gen;
    logic [31:0] count;
    bit err;
    int band;
    int result;
    int mismatches;
    longint origin;
    band = params[first+P_BAND];
    if (band_index[band] > params[first+P_START] - 1) begin
      check(0, "capture case reached before its start sample");
      return;
    end
    rb_write_reg(params[first+P_RATE] ? 12'h024 : 12'h020, params[first+P_SCALE]);
    wait_sample(band, params[first+P_START]);
    // without rate 1 a request for it is taken as rate 0
    start_capture(band, (FFT_LOG2_MAX < 14) ? 1'b1 : params[first+P_RATE][0], params[first+P_FREQ],
                  params[first+P_TAG]);
    @(posedge clk);
    check(!snap_valid, "valid cleared at capture start");
    wait_answer(8000000, result);
    check(result == 1, "capture completes");
    rb_access(1'b0, 12'h030, 32'd0, 4'hF, count, err);
    check(!err && count == dones, "CAP_DONE_COUNT read in the cycle after cap_done");
    origin = params[first+P_ORIGIN];
    check(cap_origin == origin, "origin with group delay removed");
    if (cap_origin != origin) $display("  origin %h expected %h", cap_origin, origin);
    gen = gen_of(band);
    check(
        snap_valid && snap_tag == params[first+P_TAG] && snap_band == band &&
          snap_rate == params[first+P_RATE] && snap_gen == gen,
        "snapshot metadata");
    check(snap_ms_flags == params[first+P_FLAGS], "millisecond flags");
    if (snap_ms_flags != params[first+P_FLAGS]) begin
      $display("  flags %h expected %h", snap_ms_flags, params[first+P_FLAGS]);
    end
    read_snapshot(use_a, mismatches);
    check(mismatches == 0, "snapshot words bit-exact against the model");
    if (mismatches != 0) $display("  %0d words differ", mismatches);
    rb_read_check(12'h014, origin[47:16], "ORIGIN_LO");
    rb_read_check(12'h018, {origin[15:0], origin[63:48]}, "ORIGIN_HI");
    rb_read_check(12'h040, params[first+P_CLIP], "CLIP_COUNT");
    rb_read_check(12'h004, 32'd65536, "PROGRESS");
    rb_read_check(12'h00C, params[first+P_FLAGS][31:0], "SNAP_FLAGS_LO");
    rb_read_check(12'h010, params[first+P_FLAGS][63:32], "SNAP_FLAGS_HI");
  endtask

  task automatic expect_abort(input int cause, input int limit, input string what);
    int result;
    logic [31:0] count;
    bit err;
    wait_answer(limit, result);
    check(result == 0, what);
    // a read requested in the cycle after the pulse sees the new count
    rb_access(1'b0, 12'h034, 32'd0, 4'hF, count, err);
    check(!err && count == aborts, {what, ", CAP_ABORT_COUNT read in the next cycle"});
    check(!snap_valid, {what, ", valid stays clear"});
    rb_read_check(12'h000, {21'd0, cause[2:0], 8'd0}, {what, ", cause"});
  endtask

  initial begin
    logic [31:0] value;
    bit err;
    int result;
    int starts;
    logic [7:0] gen;
    quick = $test$plusargs("quick");
    $display("tb_rs: %0d band(s), largest transform 2^%0d points", NB, FFT_LOG2_MAX);
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "cases";
    $readmemh({case_dir, "/band0.hex"}, band0_mem);
    $readmemh({case_dir, "/band1.hex"}, band1_mem);
    $readmemh({case_dir, "/exp_b.hex"}, exp_b);
    $readmemh({case_dir, "/exp_a.hex"}, exp_a);
    $readmemh({case_dir, "/params.hex"}, params);
    for (int b = 0; b < NB; b++) begin
      band_len[b]   = params[P_LEN0+b];
      band_base[b]  = params[P_BASE0+b];
      band_index[b] = 0;
      band_wait[b]  = b;
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // reset values, refused accesses
    rb_read_check(12'h000, 32'd0, "STATUS reset");
    rb_read_check(12'h020, 32'h0220, "SCALE0 reset");
    rb_read_check(12'h024, 32'h04C0, "SCALE1 reset");
    rb_read_check(12'h028, 32'd900240, "TIMEOUT reset");
    rb_access(1'b1, 12'h000, 32'd1, 4'hF, value, err);
    check(err, "write to a read-only register refused");
    rb_access(1'b1, 12'h020, 32'd1, 4'h3, value, err);
    check(err, "partial write refused");
    rb_read_check(12'h020, 32'h0220, "partial write changes nothing");
    rb_access(1'b0, 12'h044, 32'd0, 4'hF, value, err);
    check(err, "undefined offset refused");
    band_run <= '1;

    // a band the build lacks
    starts = 0;
    start_capture(3, 1'b0, 32'd0, 8'h01);
    starts++;
    expect_abort(4, 10, "capture on a missing band aborts");
    if (NB == 1) begin
      start_capture(1, 1'b1, 32'd0, 8'h0A);
      starts++;
      expect_abort(4, 10, "capture on band 1 of a one-band build aborts");
    end

    // a band in reset at the start
    band_rst[LAST] <= 1'b1;
    timeline_gen[LAST*8+:8] <= timeline_gen[LAST*8+:8] + 1'b1;
    repeat (3) @(posedge clk);
    start_capture(LAST, 1'b1, 32'd0, 8'h02);
    starts++;
    expect_abort(1, 10, "capture on a band in reset aborts");
    band_rst[LAST] <= 1'b0;

    // band reset during a capture
    repeat (20) @(posedge clk);
    start_capture(LAST, 1'b1, 32'd0, 8'h03);
    starts++;
    repeat (500) @(posedge clk);
    band_rst[LAST] <= 1'b1;
    timeline_gen[LAST*8+:8] <= timeline_gen[LAST*8+:8] + 1'b1;
    expect_abort(1, 10, "band reset during a capture aborts");
    repeat (4) @(posedge clk);
    band_rst[LAST] <= 1'b0;

    // timeline generation change alone
    start_capture(LAST, 1'b1, 32'd0, 8'h04);
    starts++;
    repeat (300) @(posedge clk);
    timeline_gen[LAST*8+:8] <= timeline_gen[LAST*8+:8] + 1'b1;
    expect_abort(2, 10, "generation change aborts");

    // silent band
    rb_write_reg(12'h028, 32'd1000);
    rb_read_check(12'h028, 32'd1000, "TIMEOUT write");
    band_run[LAST] <= 1'b0;
    start_capture(LAST, 1'b0, 32'd0, 8'h05);
    starts++;
    wait_answer(999, result);
    check(result == -1, "no abort before the time-out");
    expect_abort(3, 10, "silent band times out");
    band_run[LAST] <= 1'b1;
    rb_write_reg(12'h028, 32'd900240);

    // a new start supersedes a running capture
    start_capture(0, 1'b1, 32'd0, 8'h06);
    starts++;
    repeat (200) @(posedge clk);
    start_capture(0, 1'b1, 32'd0, 8'h07);
    starts++;
    @(posedge clk);
    check(cap_abort, "superseded capture aborts in the next cycle");
    rb_read_check(12'h000, {21'd0, 3'd5, 6'd0, 2'd1}, "superseded cause, capturing");

    // a load ends the capture and fills the buffer
    cap_tag  <= 8'h3C;
    cap_band <= 2'd1;
    cap_rate <= 1'b0;
    ld_req   <= 1'b1;
    @(posedge clk);
    ld_req <= 1'b0;
    @(posedge clk);
    check(cap_abort, "load aborts the running capture");
    for (int w = 0; w < WORDS; w++) begin
      ld_wr_valid <= 1'b1;
      ld_wr_addr  <= w[KG_SNAP_AW-1:0];
      ld_wr_data  <= exp_b[WORDS-1-w];
      @(posedge clk);
    end
    ld_wr_valid <= 1'b0;
    check(!snap_valid, "valid clear during the load");
    ld_done <= 1'b1;
    @(posedge clk);
    ld_done <= 1'b0;
    // the load counters count two cycles after the cycle of ld_done
    rb_read_check(12'h038, 32'd0, "LOAD_DONE_COUNT read in the cycle after ld_done");
    rb_read_check(12'h038, 32'd1, "LOAD_DONE_COUNT read later");
    gen = gen_of(1);
    check(
        snap_valid && snap_tag == 8'h3C && snap_band == 2'd1 && snap_rate == 1'b0 &&
          snap_gen == gen,
        "load metadata and valid");
    check(snap_ms_flags == '0 && cap_origin == '0, "load clears flags and origin");
    begin
      int mismatches;
      mismatches = 0;
      for (int w = 0; w < WORDS + 2; w++) begin
        snap_rd_en   <= (w < WORDS);
        snap_rd_addr <= w[KG_SNAP_AW-1:0];
        @(posedge clk);
        if (w >= 2 && snap_rd_data !== exp_b[WORDS-1-(w-2)]) mismatches++;
      end
      snap_rd_en <= 1'b0;
      check(mismatches == 0, "loaded words read back");
    end

    // writes outside a load are ignored, a load error leaves the buffer invalid
    ld_wr_valid <= 1'b1;
    ld_wr_addr  <= '0;
    ld_wr_data  <= '1;
    @(posedge clk);
    ld_wr_valid <= 1'b0;
    ld_req <= 1'b1;
    @(posedge clk);
    ld_req <= 1'b0;
    @(posedge clk);
    check(!snap_valid, "valid cleared at load start");
    repeat (3) @(posedge clk);
    ld_err <= 1'b1;
    @(posedge clk);
    ld_err <= 1'b0;
    repeat (2) @(posedge clk);
    check(!snap_valid, "load error leaves the buffer invalid");
    snap_rd_en   <= 1'b1;
    snap_rd_addr <= '0;
    @(posedge clk);
    snap_rd_en <= 1'b0;
    repeat (2) @(posedge clk);
    check(snap_rd_data == exp_b[WORDS-1], "write outside a load ignored");
    ld_done <= 1'b1;
    @(posedge clk);
    ld_done <= 1'b0;
    @(posedge clk);
    check(!snap_valid, "load done outside a load ignored");
    rb_read_check(12'h038, 32'd1, "LOAD_DONE_COUNT");
    rb_read_check(12'h03C, 32'd1, "LOAD_ERR_COUNT");

    // a capture start drops a load, whose later done is ignored
    ld_req <= 1'b1;
    @(posedge clk);
    ld_req <= 1'b0;
    repeat (4) @(posedge clk);
    start_capture(3, 1'b0, 32'd0, 8'h09);
    starts++;
    expect_abort(4, 10, "capture start during a load");
    ld_done <= 1'b1;
    @(posedge clk);
    ld_done <= 1'b0;
    repeat (2) @(posedge clk);
    check(!snap_valid, "done of a dropped load ignored");

    // a second load request restarts the load with its own metadata
    cap_tag  <= 8'h11;
    cap_band <= 2'd0;
    cap_rate <= 1'b1;
    ld_req   <= 1'b1;
    @(posedge clk);
    cap_tag <= 8'h22;
    repeat (3) @(posedge clk);
    ld_req <= 1'b0;
    @(posedge clk);
    ld_done <= 1'b1;
    @(posedge clk);
    ld_done <= 1'b0;
    @(posedge clk);
    check(snap_valid && snap_tag == 8'h22 && snap_band == 2'd0 && snap_rate == (FFT_LOG2_MAX >= 14),
          "restarted load takes the last request");
    rb_read_check(12'h038, 32'd2, "LOAD_DONE_COUNT after the restarted load");

    // reset in mid-capture, then an access in the first cycle after release
    start_capture(0, 1'b1, 32'h1234, 8'h08);
    starts++;
    repeat (700) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    rb_req <= 1'b1;
    rb_write <= 1'b0;
    rb_addr <= 12'h008;
    @(posedge clk);
    rb_req <= 1'b0;
    @(posedge clk);
    check(rb_ack && rb_rdata == 32'd0 && !rb_err, "first access after reset");
    check(!snap_valid && !cap_done && !cap_abort, "reset leaves no snapshot and no answer");
    rb_read_check(12'h030, 32'd0, "counters reset");

    // bit-exact captures
    run_capture_case(0, 1'b0);
    if (!quick) begin
      run_capture_case(P_CASE, 1'b1);
    end
    rb_read_check(12'h030, quick ? 32'd1 : 32'd2, "CAP_DONE_COUNT");
    check(aborts == starts - 1 && dones == (quick ? 1 : 2), "one answer per capture start");

    $display("tb_rs: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
