`timescale 1ns / 1ps

module tb_cg;

  `include "kg_defs.vh"

  parameter integer NLANE = 4;
  localparam integer MAX_BEATS = 200000;
  localparam integer MAX_CASES = 64;
  localparam integer CASE_FIELDS = 8;
  localparam integer WAIT_LIMIT = NLANE + 3;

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
  reg gen_start = 1'b0;
  reg [KG_CODE_ID_W-1:0] gen_code_id = '0;
  reg gen_rate = 1'b0;
  reg [KG_CPH_W-1:0] gen_phase = '0;
  wire gen_valid;
  reg gen_ready = 1'b0;
  wire [3:0] gen_chips;
  wire gen_last;
  wire [KG_CODE_PERIOD_W-1:0] gen_period;
  reg [NLANE-1:0] lane_desc_rd_en = '0;
  reg [NLANE*KG_CODE_ID_W-1:0] lane_desc_rd_id = '0;
  wire [NLANE*KG_DESC_W-1:0] lane_desc_rd_data;
  reg [NLANE-1:0] lane_mem_rd_en = '0;
  reg [NLANE*KG_CODEMEM_AW-1:0] lane_mem_rd_addr = '0;
  wire [NLANE-1:0] lane_mem_rd_ack;
  wire [NLANE*KG_CODEMEM_WORD_W-1:0] lane_mem_rd_data;

  kg_cg_top #(
      .NLANE(NLANE)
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
      .acq_gen_start(gen_start),
      .acq_gen_code_id(gen_code_id),
      .acq_gen_rate(gen_rate),
      .acq_gen_phase(gen_phase),
      .acq_gen_valid(gen_valid),
      .acq_gen_ready(gen_ready),
      .acq_gen_chips(gen_chips),
      .acq_gen_last(gen_last),
      .acq_gen_period(gen_period),
      .lane_desc_rd_en(lane_desc_rd_en),
      .lane_desc_rd_id(lane_desc_rd_id),
      .lane_desc_rd_data(lane_desc_rd_data),
      .lane_mem_rd_en(lane_mem_rd_en),
      .lane_mem_rd_addr(lane_mem_rd_addr),
      .lane_mem_rd_ack(lane_mem_rd_ack),
      .lane_mem_rd_data(lane_mem_rd_data)
  );

  reg [43:0] writes[0:1023];
  reg [4:0] expected[0:MAX_BEATS-1];
  reg [63:0] case_words[0:1+MAX_CASES*CASE_FIELDS-1];
  reg [31:0] desc_words[0:511];
  reg [31:0] mem_words[0:511];
  string case_dir;
  string out_dir;
  integer passed = 0;
  integer failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s at %0t", what, $time);
    end
  endtask

  task automatic rb_access(input bit write, input [11:0] addr, input [31:0] wdata,
                           input [3:0] strobe, output [31:0] rdata, output bit err,
                           output int waited);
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
    rdata = rb_rdata;
    err   = rb_err;
  endtask

  // lane traffic: random descriptor and code memory reads from every lane at once
  bit traffic_on = 0;
  integer lane_reads[NLANE];
  integer lane_errors[NLANE];
  integer lane_late = 0;
  integer lane_spurious = 0;
  integer resets = 0;

  always @(negedge rst_n) resets++;

  for (genvar l = 0; l < NLANE; l++) begin : g_lane
    initial begin
      lane_reads[l]  = 0;
      lane_errors[l] = 0;
      forever begin
        @(posedge clk);
        if (traffic_on && rst_n) begin
          automatic int id = $urandom_range(0, 63);
          automatic int addr = $urandom_range(0, 511);
          automatic int waited = 0;
          automatic int resets_before = resets;
          automatic int errors_before = lane_errors[l];
          // descriptor read, fixed latency
          lane_desc_rd_en[l] <= 1'b1;
          lane_desc_rd_id[l*KG_CODE_ID_W+:KG_CODE_ID_W] <= id[5:0];
          @(posedge clk);
          lane_desc_rd_en[l] <= 1'b0;
          // code memory read, held until the acknowledge
          lane_mem_rd_en[l] <= 1'b1;
          lane_mem_rd_addr[l*KG_CODEMEM_AW+:KG_CODEMEM_AW] <= addr[8:0];
          @(posedge clk);
          @(posedge clk);
          begin
            automatic logic [255:0] desc = lane_desc_rd_data[l*KG_DESC_W+:KG_DESC_W];
            for (int w = 0; w < 8; w++) begin
              if (desc[32*w+:32] !== desc_words[8*id+w]) lane_errors[l]++;
            end
          end
          waited = 2;
          while (!lane_mem_rd_ack[l] && waited < 64) begin
            @(posedge clk);
            waited++;
          end
          // waited counts one more than the cycles from the request to the acknowledge
          if (resets != resets_before) begin
            // a read cut by the reset has no answer to check
            lane_errors[l] = errors_before;
          end else begin
            if (waited - 1 > WAIT_LIMIT) lane_late++;
            if (lane_mem_rd_data[l*32+:32] !== mem_words[addr]) lane_errors[l]++;
          end
          lane_mem_rd_en[l] <= 1'b0;
          lane_reads[l]++;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n && lane_mem_rd_ack[l] && !lane_mem_rd_en[l]) lane_spurious++;
    end
  end

  // runs one generator case and compares every beat with the model
  task automatic run_case(input int index, input int fd);
    int base;
    int beats;
    int ready_pct;
    int taken;
    int mismatches;
    int waited;
    base = 1 + index * CASE_FIELDS;
    beats = case_words[base+3];
    ready_pct = case_words[base+4];
    if (case_words[base+6] != 0) begin
      gen_code_id <= case_words[base+5];
      gen_rate <= 1'b0;
      gen_phase <= '0;
      gen_start <= 1'b1;
      @(posedge clk);
      gen_start <= 1'b0;
      taken = 0;
      gen_ready <= 1'b1;
      while (taken < case_words[base+6]) begin
        @(posedge clk);
        if (gen_valid && gen_ready) taken++;
      end
    end
    gen_ready <= 1'b0;
    gen_code_id <= case_words[base];
    gen_rate <= case_words[base+1];
    gen_phase <= case_words[base+2];
    gen_start <= 1'b1;
    @(posedge clk);
    gen_start <= 1'b0;
    taken = 0;
    mismatches = 0;
    waited = 0;
    while (taken < beats && waited < 100000) begin
      gen_ready <= ($urandom_range(1, 100) <= ready_pct);
      @(posedge clk);
      waited++;
      if (gen_valid && gen_ready) begin
        if ({gen_last, gen_chips} !== expected[case_words[base+7]+taken]) begin
          if (mismatches < 3) begin
            $display("  case %0d beat %0d read %h expected %h", index, taken, {gen_last, gen_chips
                     }, expected[case_words[base+7]+taken]);
          end
          mismatches++;
        end
        $fwrite(fd, "%02x\n", {gen_last, gen_chips});
        taken++;
        waited = 0;
      end
    end
    gen_ready <= 1'b0;
    check(taken == beats, $sformatf("case %0d delivers its beats", index));
    check(mismatches == 0, $sformatf("case %0d beats against the model", index));
  endtask

  initial begin
    logic [31:0] value;
    bit err;
    int waited;
    int fd;
    int cases;
    if (!$value$plusargs("cases=%s", case_dir)) case_dir = "cases";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    $readmemh({case_dir, "/writes.hex"}, writes);
    $readmemh({case_dir, "/expected.hex"}, expected);
    $readmemh({case_dir, "/cases.hex"}, case_words);
    cases = case_words[0];
    for (int n = 0; n < 1024; n++) begin
      if (writes[n][43]) mem_words[writes[n][42:34]] = writes[n][31:0];
      else desc_words[writes[n][42:34]] = writes[n][31:0];
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // host writes and read-back, refused accesses
    for (int n = 0; n < 1024; n++) begin
      rb_access(1'b1, writes[n][43:32], writes[n][31:0], 4'hF, value, err, waited);
      if (err || waited != 1) check(0, "host write answered in the next cycle");
    end
    rb_access(1'b0, 12'h0A4, 32'd0, 4'hF, value, err, waited);
    check(!err && value == desc_words[41] && waited >= 3 && waited <= 4, "descriptor read-back");
    rb_access(1'b0, 12'hFFC, 32'd0, 4'hF, value, err, waited);
    check(!err && value == mem_words[511] && waited <= NLANE + 5, "code memory read-back");
    rb_access(1'b1, 12'h804, 32'hFFFF_FFFF, 4'h1, value, err, waited);
    check(err, "partial write refused");
    rb_access(1'b0, 12'h804, 32'd0, 4'hF, value, err, waited);
    check(value == mem_words[1], "partial write changes nothing");
    rb_access(1'b0, 12'h806, 32'd0, 4'hF, value, err, waited);
    check(err, "unaligned read refused");

    // generator cases with every lane reading at once
    traffic_on = 1;
    fd = $fopen({out_dir, "/gen_out.hex"}, "w");
    for (int c = 0; c < cases; c++) begin
      run_case(c, fd);
      if (c == 35) begin
        rb_access(1'b0, 12'h800, 32'd0, 4'hF, value, err, waited);
        check(!err && value == mem_words[0] && waited <= NLANE + 5,
              "host code memory read under lane load");
      end
    end
    $fclose(fd);

    // reset in mid-traffic, then an access in the first cycle after release
    gen_code_id <= 6'd35;
    gen_rate <= 1'b1;
    gen_phase <= '0;
    gen_start <= 1'b1;
    @(posedge clk);
    gen_start <= 1'b0;
    gen_ready <= 1'b1;
    repeat (12000) @(posedge clk);
    rst_n <= 1'b0;
    traffic_on = 0;
    repeat (3) @(posedge clk);
    lane_desc_rd_en <= '0;
    lane_mem_rd_en <= '0;
    rst_n <= 1'b1;
    rb_access(1'b0, 12'h004, 32'd0, 4'hF, value, err, waited);
    check(!err && value == desc_words[1], "first access after reset");
    check(!gen_valid, "no beat offered after reset");
    traffic_on = 1;
    fd = $fopen({out_dir, "/gen_after_reset.hex"}, "w");
    run_case(0, fd);
    $fclose(fd);
    traffic_on = 0;
    repeat (40) @(posedge clk);

    for (int l = 0; l < NLANE; l++) begin
      check(lane_reads[l] > 100, $sformatf("lane %0d served under load", l));
      check(lane_errors[l] == 0, $sformatf("lane %0d descriptor and code memory data", l));
    end
    check(lane_late == 0, "every code memory read answered within the bound");
    check(lane_spurious == 0, "no acknowledge without a request");
    check(dut.u_cg_checker.arb_wraps > 0, "arbiter search wrapped past the last requester");
    $display("  %0d arbiter grants wrapped", dut.u_cg_checker.arb_wraps);
    if (lane_late) $display("  %0d late answers", lane_late);
    $display("tb_cg: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
