`timescale 1ns / 1ps

module tb_acq;

  `include "kg_defs.vh"
  `include "kg_build.vh"

  localparam int NB = KG_NB;
  localparam int NCH = KG_NCH;
  localparam int LOG2_MAX = KG_FFT_LOG2_MAX;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

  // acquisition register bus
  logic rb_req = 1'b0;
  logic rb_write = 1'b0;
  logic [KG_RB_AW-1:0] rb_addr = '0;
  logic [31:0] rb_wdata = '0;
  logic [3:0] rb_wstrb = 4'hF;
  logic rb_ack;
  logic rb_err;
  logic [31:0] rb_rdata;

  // code generator register bus
  logic cg_req = 1'b0;
  logic cg_write = 1'b0;
  logic [KG_RB_AW-1:0] cg_addr = '0;
  logic [31:0] cg_wdata = '0;
  logic cg_ack;
  logic cg_err;
  logic [31:0] cg_rdata;

  // band timeline
  logic [NB-1:0] band_rst = '0;
  logic [NB*KG_GEN_W-1:0] timeline_gen = '0;
  logic [NB*KG_CNT_W-1:0] band_count = '0;

  logic reacq_valid = 1'b0;
  logic reacq_ready;
  logic [KG_JOB_W-1:0] reacq_job = '0;
  logic res_valid;
  logic res_ready = 1'b0;
  logic [KG_REC_W-1:0] res_rec;

  logic cap_start;
  logic [1:0] cap_band;
  logic cap_rate;
  logic [KG_NCO_W-1:0] cap_freq;
  logic [7:0] cap_tag;
  logic cap_done = 1'b0;
  logic cap_abort = 1'b0;
  logic [KG_ORIGIN_W-1:0] cap_origin = '0;
  logic snap_valid = 1'b0;
  logic [7:0] snap_tag = '0;
  logic [1:0] snap_band = '0;
  logic snap_rate = 1'b0;
  logic [KG_GEN_W-1:0] snap_gen = '0;
  logic [KG_SNAP_MS_MAX*KG_FLAG_W-1:0] snap_ms_flags = '0;
  logic snap_rd_en;
  logic [KG_SNAP_AW-1:0] snap_rd_addr;
  logic [KG_SNAP_WORD_W-1:0] snap_rd_data;
  logic ld_req;
  logic [KG_AXI_AW-1:0] ld_addr;
  logic [KG_LD_WORDS_W-1:0] ld_words;
  logic ld_done = 1'b0;
  logic ld_err = 1'b0;

  logic gen_start;
  logic [KG_CODE_ID_W-1:0] gen_code_id;
  logic gen_rate;
  logic [KG_CPH_W-1:0] gen_phase;
  logic gen_valid;
  logic gen_ready;
  logic [3:0] gen_chips;
  logic gen_last;
  logic [KG_CODE_PERIOD_W-1:0] gen_period;

  logic fft_in_valid;
  logic fft_in_first;
  logic fft_in_size;
  logic fft_in_inverse;
  logic [KG_FFT_SCHED_W-1:0] fft_in_sched;
  logic [4*2*KG_FFT_DW-1:0] fft_in_data;
  logic fft_flush;
  logic fft_out_valid;
  logic fft_out_first;
  logic fft_out_last;
  logic [4*2*KG_FFT_DW-1:0] fft_out_data;
  logic [4*LOG2_MAX-1:0] fft_out_index;
  logic [KG_FFT_EXP_W-1:0] fft_out_exp;
  logic fft_busy;

  logic ho_valid;
  logic [KG_CH_W-1:0] ho_chan;
  logic [KG_CHGEN_W-1:0] ho_gen;
  logic ho_gen_check;
  logic [1:0] ho_band;
  logic [KG_CODE_ID_W-1:0] ho_code_id;
  logic [KG_GEN_W-1:0] ho_timeline_gen;
  logic [KG_BLK_W-1:0] ho_block;
  logic [KG_CPH_W-1:0] ho_code_phase;
  logic [KG_NCO_W-1:0] ho_code_rate;
  logic [KG_NCO_W-1:0] ho_carr_phase;
  logic [KG_NCO_W-1:0] ho_carr_rate;
  logic ho_resp_valid = 1'b0;
  logic [KG_HO_ST_W-1:0] ho_resp_status = '0;
  logic [KG_ACQ_EVT_W-1:0] evt;

  // soft reset abort from the host
  logic sr_abort = 1'b0;
  logic sr_abort_done;

  kg_acq_top #(
      .NB(NB),
      .NCH(NCH),
      .FFT_LOG2_MAX(LOG2_MAX)
  ) dut (
      .*
  );

  kg_fft_engine #(
      .LOG2_MAX(LOG2_MAX)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fft_in_valid),
      .in_first(fft_in_first),
      .in_size(fft_in_size),
      .in_inverse(fft_in_inverse),
      .in_sched(fft_in_sched),
      .in_data(fft_in_data),
      .flush(fft_flush),
      .out_valid(fft_out_valid),
      .out_first(fft_out_first),
      .out_last(fft_out_last),
      .out_data(fft_out_data),
      .out_index(fft_out_index),
      .out_exp(fft_out_exp),
      .busy(fft_busy)
  );


  logic [KG_DESC_W-1:0] lane_desc_rd_data;
  logic lane_mem_rd_ack;
  logic [KG_CODEMEM_WORD_W-1:0] lane_mem_rd_data;

  kg_cg_top #(
      .NLANE(1)
  ) u_cg (
      .clk(clk),
      .rst_n(rst_n),
      .rb_req(cg_req),
      .rb_write(cg_write),
      .rb_addr(cg_addr),
      .rb_wdata(cg_wdata),
      .rb_wstrb(4'hF),
      .rb_ack(cg_ack),
      .rb_err(cg_err),
      .rb_rdata(cg_rdata),
      .acq_gen_start(gen_start),
      .acq_gen_code_id(gen_code_id),
      .acq_gen_rate(gen_rate),
      .acq_gen_phase(gen_phase),
      .acq_gen_valid(gen_valid),
      .acq_gen_ready(gen_ready),
      .acq_gen_chips(gen_chips),
      .acq_gen_last(gen_last),
      .acq_gen_period(gen_period),
      .lane_desc_rd_en(1'b0),
      .lane_desc_rd_id('0),
      .lane_desc_rd_data(lane_desc_rd_data),
      .lane_mem_rd_en(1'b0),
      .lane_mem_rd_addr('0),
      .lane_mem_rd_ack(lane_mem_rd_ack),
      .lane_mem_rd_data(lane_mem_rd_data)
  );

  // snapshot buffer, two-cycle read
  logic [127:0] snap_mem  [0:4095];
  logic [127:0] snap_pipe;
  always @(posedge clk) begin
    snap_pipe <= snap_rd_en ? snap_mem[snap_rd_addr] : 128'hx;
    snap_rd_data <= snap_pipe;
  end

  // band timelines, one sample every 11 cycles
  int tick = 0;
  always @(posedge clk) begin
    tick <= (tick == 10) ? 0 : tick + 1;
    if (tick == 10) begin
      for (int b = 0; b < NB; b++) begin
        band_count[b*KG_CNT_W+:KG_CNT_W] <= band_count[b*KG_CNT_W+:KG_CNT_W] + 1;
      end
    end
  end

  // test bookkeeping
  int passed = 0;
  int failed = 0;
  int result_file;
  string label = "none";
  int backpressure = 30;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s (time %0t)", what, $time);
    end
  endtask

  // results
  logic [KG_REC_W-1:0] results[$];
  int result_count = 0;
  always @(posedge clk) begin
    res_ready <= ($urandom_range(99) >= backpressure);
    if (rst_n && res_valid && res_ready) begin
      results.push_back(res_rec);
      result_count++;
      $fwrite(result_file, "result %s", label);
      for (int w = 0; w < 16; w++) $fwrite(result_file, " %08x", res_rec[w*32+:32]);
      $fwrite(result_file, "\n");
      $fwrite(result_file, "bins %s %012x\n", label, dut.peak_sum);
    end
  end

  // result port holds its record while stalled
  logic [KG_REC_W-1:0] held_rec;
  logic held_valid = 1'b0;
  always @(posedge clk) begin
    if (rst_n && held_valid) begin
      if (!(res_valid && res_rec == held_rec)) begin
        failed++;
        $display("FAIL result changed while stalled (time %0t)", $time);
      end
    end
    held_valid <= res_valid && !res_ready;
    held_rec   <= res_rec;
  end

  // events
  int evt_count[4] = '{0, 0, 0, 0};
  always @(posedge clk) begin
    for (int e = 0; e < 4; e++) if (rst_n && evt[e]) evt_count[e]++;
    if (trace && rst_n && evt[0]) $display("%0t event job done", $time);
    if (trace && rst_n && res_valid && res_ready) $display("%0t result taken", $time);
  end

  // capture and load
  int cap_mode = 0;
  bit cap_release = 0;
  bit cap_release_abort = 0;
  bit load_fail = 0;
  int cap_starts = 0;

  // one-cycle answers, requested by the processes below
  bit cap_done_req = 0;
  bit cap_abort_req = 0;
  bit ld_done_req = 0;
  bit ld_err_req = 0;
  always @(negedge clk) begin
    cap_done <= cap_done_req;
    cap_abort <= cap_abort_req;
    ld_done <= ld_done_req;
    ld_err <= ld_err_req;
    cap_done_req = 0;
    cap_abort_req = 0;
    ld_done_req = 0;
    ld_err_req = 0;
  end

  initial begin
    forever begin
      @(posedge clk);
      if (cap_start) begin
        cap_starts++;
        snap_valid <= 1'b0;
        fork
          begin
            automatic int mode = cap_mode;
            automatic bit abort = cap_release_abort;
            if (mode == 1) begin
              wait (cap_release);
              cap_release = 0;
            end else begin
              repeat (200) @(posedge clk);
            end
            if (mode == 1 && abort) begin
              cap_abort_req = 1;
            end else begin
              cap_done_req = 1;
              cap_origin <= {band_count[cap_band*KG_CNT_W+:KG_CNT_W] >> 1, 16'h4321};
              snap_valid <= 1'b1;
              snap_tag   <= cap_tag;
              snap_band  <= cap_band;
              snap_rate  <= cap_rate;
              snap_gen   <= timeline_gen[cap_band*KG_GEN_W+:KG_GEN_W];
            end
          end
        join_none
      end
      if (ld_req) begin
        snap_valid <= 1'b0;
        fork
          begin
            repeat (100) @(posedge clk);
            if (load_fail) begin
              ld_err_req = 1;
            end else begin
              ld_done_req = 1;
              snap_valid <= 1'b1;
              snap_tag   <= cap_tag;
              snap_band  <= cap_band;
              snap_rate  <= cap_rate;
            end
          end
        join_none
      end
    end
  end

  // correlator side of the handoff
  int corr_status = 1;
  int corr_delay = 4;
  logic [7:0] chan_gen = 8'd7;
  int handoffs = 0;
  logic [KG_CH_W-1:0] last_ho_chan = '0;
  logic [KG_CHGEN_W-1:0] last_ho_gen = '0;
  logic last_ho_gen_check = 1'b0;
  initial begin
    forever begin
      @(posedge clk);
      ho_resp_valid <= 1'b0;
      if (ho_valid) begin
        handoffs++;
        last_ho_chan = ho_chan;
        last_ho_gen = ho_gen;
        last_ho_gen_check = ho_gen_check;
        $fwrite(result_file, "handoff %s %0d %0d %0d %0d %012x %012x %08x %08x %08x %08x %016x\n",
                label, ho_chan, ho_band, ho_code_id, ho_timeline_gen, ho_block, ho_code_phase,
                ho_code_rate, ho_carr_phase, ho_carr_rate, 0,
                band_count[ho_band*KG_CNT_W+:KG_CNT_W]);
        repeat (corr_delay) @(posedge clk);
        ho_resp_valid <= 1'b1;
        if (ho_gen_check && ho_gen != chan_gen) begin
          ho_resp_status <= KG_HO_REFUSED_GENERATION[2:0];
        end else begin
          ho_resp_status <= corr_status[2:0];
        end
      end
    end
  end

  // soft reset: the cycle sr_abort rose and the first rise of res_valid after it
  longint cycle = 0;
  longint abort_rise = -1;
  longint abort_offer = -1;
  logic sr_abort_q = 1'b0;
  logic res_valid_q = 1'b0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    sr_abort_q <= sr_abort;
    res_valid_q <= res_valid;
    if (sr_abort && !sr_abort_q) begin
      abort_rise  <= cycle;
      abort_offer <= -1;
    end
    if (rst_n && sr_abort && res_valid && !res_valid_q && abort_offer < 0) abort_offer <= cycle;
  end

  // bus access
  task automatic acq_access(input bit write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output bit err);
    int waited = 0;
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_write <= write;
    rb_addr  <= addr;
    rb_wdata <= data;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack && waited < 32) begin
      @(posedge clk);
      waited++;
    end
    check(rb_ack, $sformatf("acknowledge of 0x%03x", addr));
    rdata = rb_rdata;
    err   = rb_err;
  endtask

  task automatic acq_write(input logic [11:0] addr, input logic [31:0] data, input bit expect_err);
    logic [31:0] rdata;
    bit err;
    acq_access(1'b1, addr, data, rdata, err);
    check(err == expect_err, $sformatf("write 0x%03x answered %0d", addr, err));
  endtask

  task automatic acq_read(input logic [11:0] addr, output logic [31:0] value);
    bit err;
    acq_access(1'b0, addr, 32'd0, value, err);
    check(!err, $sformatf("read 0x%03x", addr));
  endtask

  task automatic cg_write_word(input logic [11:0] addr, input logic [31:0] data);
    @(posedge clk);
    cg_req   <= 1'b1;
    cg_write <= 1'b1;
    cg_addr  <= addr;
    cg_wdata <= data;
    @(posedge clk);
    cg_req <= 1'b0;
    while (!cg_ack) @(posedge clk);
  endtask

  // C/A descriptor: G1 taps 3 and 10, G2 taps 2, 3, 6, 8, 9, 10, phase selects per satellite
  task automatic program_ca(input int id, input int first, input int second);
    cg_write_word(12'h000 + 32 * id, {16'd1023, 4'd0, 4'd9, 4'd9, 4'd0});
    cg_write_word(12'h004 + 32 * id, {16'd0, 16'h0204});
    cg_write_word(12'h008 + 32 * id, {16'd0, 16'h03A6});
    cg_write_word(12'h00C + 32 * id, {16'h03FF, 16'h03FF});
    cg_write_word(12'h010 + 32 * id, {16'((1 << (first - 1)) | (1 << (second - 1))), 16'h0200});
    cg_write_word(12'h014 + 32 * id, 32'd0);
    cg_write_word(12'h018 + 32 * id, 32'd0);
    cg_write_word(12'h01C + 32 * id, 32'd0);
  endtask

  typedef struct {
    int tag;
    int band;
    int rate;
    int source;
    int code;
    bit dwell;
    bit chirp;
    int channel;
    bit handoff;
    int ms;
    int bin_count;
    int expected_tag;
    int cfar;
    int spacing;
    int centre;
    int load_address;
    int load_words;
    int expected_gen;
    bit gen_check;
  } job_t;

  function automatic job_t default_job(int tag);
    job_t j;
    j.tag = tag;
    j.band = 0;
    j.rate = 0;
    j.source = 2;
    j.code = 0;
    j.dwell = 1;
    j.chirp = 0;
    j.channel = 3;
    j.handoff = 0;
    j.ms = 2;
    j.bin_count = 5;
    j.expected_tag = 0;
    j.cfar = 8'h40;
    j.spacing = 500;
    j.centre = 0;
    j.load_address = 32'h0001_0000;
    j.load_words = 4096;
    j.expected_gen = 0;
    j.gen_check = 0;
    return j;
  endfunction

  function automatic logic [KG_JOB_W-1:0] pack(job_t j);
    logic [KG_JOB_W-1:0] w = '0;
    w[7:0] = j.tag;
    w[9:8] = j.band;
    w[10] = j.rate;
    w[13:12] = j.source;
    w[21:16] = j.code;
    w[22] = j.dwell;
    w[23] = j.chirp;
    w[29:24] = j.channel;
    w[31] = j.handoff;
    w[35:32] = j.ms - 1;
    w[47:40] = j.bin_count;
    w[55:48] = j.expected_tag;
    w[63:56] = j.cfar;
    w[79:64] = j.spacing;
    w[127:96] = j.centre;
    w[159:128] = j.load_address;
    w[172:160] = j.load_words;
    w[199:192] = j.expected_gen;
    w[200] = j.gen_check;
    return w;
  endfunction

  task automatic push(input job_t j, input bit expect_err);
    logic [KG_JOB_W-1:0] w = pack(j);
    for (int k = 0; k < 8; k++) acq_write(12'h000 + 4 * k, w[32*k+:32], 1'b0);
    acq_write(12'h020, 32'd1, expect_err);
  endtask

  // one job from the tracking unit, entered at the first edge that sees it
  task automatic reacq_push(input job_t j);
    @(posedge clk);
    reacq_job   <= pack(j);
    reacq_valid <= 1'b1;
    @(posedge clk);
    while (!reacq_ready) @(posedge clk);
    reacq_valid <= 1'b0;
  endtask

  task automatic wait_results(input int count, input int limit);
    int waited = 0;
    while (results.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(results.size() >= count, $sformatf(
          "%0d results within %0d cycles (%s)", count, limit, label));
  endtask

  function automatic int field(logic [KG_REC_W-1:0] rec, int word, int hi, int lo);
    return (rec[word*32+:32] >> lo) & ((64'd1 << (hi - lo + 1)) - 1);
  endfunction

  task automatic expect_result(input int tag, input int status, input string what);
    logic [KG_REC_W-1:0] rec;
    if (results.size() == 0) begin
      check(1'b0, {what, ": result missing"});
      return;
    end
    rec = results.pop_front();
    check(field(rec, 0, 3, 0) == 1, {what, ": record type"});
    check(field(rec, 0, 15, 8) == tag, $sformatf(
          "%s: tag %0d, expected %0d", what, field(rec, 0, 15, 8), tag));
    check(field(rec, 0, 18, 16) == status, $sformatf(
          "%s: status %0d, expected %0d", what, field(rec, 0, 18, 16), status));
  endtask

  // state trace on request
  bit trace = 0;
  initial trace = $test$plusargs("trace");
  always @(posedge clk) begin
    if (trace && dut.u_ctrl.u_seq.state != $past(dut.u_ctrl.u_seq.state)) begin
      $display("%0t ctrl state %0d op %0d", $time, dut.u_ctrl.u_seq.state, dut.u_ctrl.u_arith.op);
    end
    if (trace && dut.u_feed.state != $past(dut.u_feed.state)) begin
      $display("%0t feed state %0d kind %0d fwd %0d inv %0d written %0d code %0d", $time,
               dut.u_feed.state, dut.u_feed.kind, dut.u_feed.fwd_count, dut.u_feed.inv_count,
               dut.fwd_written, dut.code_written);
    end
  end

  int out_max = 0;
  int in_max = 0;
  always @(posedge clk) begin
    if (fft_out_valid) begin
      for (int l = 0; l < 8; l++) begin
        int v = $signed(fft_out_data[l*22+:22]);
        if (v < 0) v = -v;
        if (v > out_max) out_max = v;
      end
      if (fft_out_last) begin
        if (trace) $display("%0t transform output max %0d exp %0d", $time, out_max, fft_out_exp);
        out_max = 0;
      end
    end
    if (fft_in_valid) begin
      for (int l = 0; l < 8; l++) begin
        int v = $signed(fft_in_data[l*22+:22]);
        if (v < 0) v = -v;
        if (v > in_max) in_max = v;
      end
      if (trace && fft_in_first) begin
        $display("%0t previous transform input max %0d", $time, in_max);
        in_max = 0;
      end
    end
  end
  int fft_in_beats = 0;
  int fft_out_beats = 0;
  always @(posedge clk) begin
    if (fft_in_valid) fft_in_beats++;
    if (fft_out_valid) fft_out_beats++;
    if (trace && fft_out_valid && fft_out_first) begin
      $display("%0t fft output first, exp %0d, in beats %0d", $time, fft_out_exp, fft_in_beats);
    end
    if (trace && fft_out_valid && fft_out_last) begin
      $display("%0t fft output last, head tag %h rd %0d wr %0d", $time, dut.u_accum.tag_head,
               dut.u_accum.tag_rd, dut.u_accum.tag_wr);
    end
    if (trace && dut.u_accum.code_last3) $display("%0t code written", $time);
    if (trace && dut.tag_push) $display("%0t tag push %h", $time, dut.tag_data);
    if (trace && fft_in_valid && fft_in_first) begin
      $display("%0t fft input first, inverse %0d sched %h", $time, fft_in_inverse, fft_in_sched);
    end
  end

  // chirp stage: the decimated samples, the block exponents and the chirp outputs of each run
  always @(posedge clk) begin
    if (rst_n && dut.u_chirp.u_front.y_v5) begin
      $fwrite(result_file, "chirp_y %s %0d %0d %0d\n", label, dut.u_chirp.u_front.sample,
              $signed(dut.u_chirp.u_front.y_re5), $signed(dut.u_chirp.u_front.y_im5));
    end
    if (rst_n && dut.chirp_active && fft_out_valid && fft_out_first) begin
      $fwrite(result_file, "chirp_exp %s %0d\n", label, fft_out_exp);
    end
    if (rst_n && dut.u_chirp.u_peak.v1) begin
      $fwrite(result_file, "chirp_z %s %0d %0d %0d\n", label, dut.u_chirp.u_peak.j1,
              $signed(dut.u_chirp.u_peak.re1), $signed(dut.u_chirp.u_peak.im1));
    end
  end

  // target 1 and target 4 trials: one load job per snapshot of the list. Target 4's job
  // (kind tone) leaves the chirp stage off.
  task automatic run_trials(input string list_file);
    int list;
    string path;
    string kind;
    int index;
    job_t j;
    list = $fopen(list_file, "r");
    if (list == 0) $fatal(1, "no trial list");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    program_ca(0, 2, 6);
    backpressure = 10;
    while ($fscanf(
        list, "%s %s %d", path, kind, index
    ) == 3) begin
      $readmemh(path, snap_mem);
      label = $sformatf("%s_%0d", kind, index);
      j = default_job(index);
      j.bin_count = 77;
      j.spacing = 263;
      j.ms = 4;
      j.cfar = 8'h60;
      j.dwell = 1;
      j.chirp = (kind != "tone");
      push(j, 1'b0);
      wait_results(1, 2000000);
      if (results.size() > 0) begin
        check(field(results[0], 0, 18, 16) == 0, {label, ": completed"});
        void'(results.pop_front());
      end
    end
    $fclose(list);
  endtask

  // soft reset with a job at the given controller state (none for a job still queued behind a
  // held capture), two jobs queued behind it and, when asked, the result port stalled; the
  // engine reset that follows is applied here as the host interface would
  task automatic soft_reset_case(input string name, input job_t first, input int at_state,
                                 input int first_status, input bit stall);
    logic [31:0] value;
    logic [31:0] jobs_in;
    logic [KG_REC_W-1:0] rec;
    job_t queued[2];
    int waited;
    int tags[3];
    bit aborted_at_once;

    label = name;
    results.delete();
    tags[0] = first.tag;
    if (stall) backpressure = 100;
    push(first, 1'b0);
    for (int k = 0; k < 2; k++) begin
      queued[k] = default_job(first.tag + 1 + k);
      queued[k].source = k;
      queued[k].expected_tag = first.tag;
      queued[k].channel = 9 + k;
      queued[k].code = 1 + k;
      tags[1+k] = queued[k].tag;
      push(queued[k], 1'b0);
    end
    if (at_state >= 0) begin
      waited = 0;
      while (dut.u_ctrl.u_seq.state != at_state && waited < 2000000) begin
        @(posedge clk);
        waited++;
      end
      check(dut.u_ctrl.u_seq.state == at_state, $sformatf("%s: controller reached state %0d",
                                                         name, at_state));
      repeat (3) @(posedge clk);
    end
    aborted_at_once = (at_state != 13 && at_state != 14 && !stall);
    if (stall) begin
      wait (res_valid);
      repeat (5) @(posedge clk);
    end
    @(posedge clk);
    sr_abort <= 1'b1;
    @(posedge clk);

    // refused pushes while the abort is on
    check(!reacq_ready, {name, ": reacquisition ready low"});
    acq_read(12'h02C, jobs_in);
    acq_write(12'h020, 32'd1, 1'b1);
    acq_read(12'h02C, value);
    check(value == jobs_in, {name, ": push refused"});
    if (stall) begin
      repeat (200) @(posedge clk);
      check(!sr_abort_done && res_valid, {name, ": abort waits for the stalled result"});
      backpressure = 30;
    end

    // late answers of an abandoned capture or load change nothing
    cap_release = 1;
    waited = 0;
    while (!sr_abort_done && waited < 100000) begin
      @(posedge clk);
      waited++;
    end
    check(sr_abort_done, {name, ": abort done"});
    repeat (300) @(posedge clk);
    check(sr_abort_done && !res_valid, {name, ": no result after the abort is done"});
    if (aborted_at_once) begin
      check(abort_offer == abort_rise + 2, $sformatf(
            "%s: result offered %0d cycles after sr_abort rose, expected 2", name,
            abort_offer - abort_rise));
    end
    acq_read(12'h028, value);
    check(value[5:0] == 6'd0 && !value[8], {name, ": queue empty and idle"});
    acq_read(12'h02C, jobs_in);
    acq_read(12'h030, value);
    check(value == jobs_in, $sformatf("%s: JOBS_DONE %0d, JOBS_IN %0d", name, value, jobs_in));

    // one result per job in queue order, status 7 with words 0, 1 and 9 alone
    check(results.size() == 3, $sformatf("%s: %0d results, expected 3", name, results.size()));
    for (int k = 0; k < 3 && results.size() > 0; k++) begin
      rec = results.pop_front();
      check(field(rec, 0, 15, 8) == tags[k], $sformatf("%s: result %0d tag %0d, expected %0d",
                                                       name, k, field(rec, 0, 15, 8), tags[k]));
      if (k == 0) begin
        check(field(rec, 0, 18, 16) == first_status, $sformatf(
              "%s: first status %0d, expected %0d", name, field(rec, 0, 18, 16), first_status));
      end else begin
        check(field(rec, 0, 18, 16) == KG_RES_SOFT_RESET, $sformatf(
              "%s: queued job %0d status %0d", name, k, field(rec, 0, 18, 16)));
      end
      if (field(rec, 0, 18, 16) == KG_RES_SOFT_RESET) begin
        job_t want = (k == 0) ? first : queued[k-1];
        check(field(rec, 0, 27, 19) == 0 && field(rec, 0, 7, 4) == 0, {
              name, ": word 0 holds type, tag and status only"});
        check(field(rec, 1, 5, 0) == want.code && field(rec, 1, 7, 6) == want.band &&
                  field(rec, 1, 8, 8) == want.rate && field(rec, 1, 10, 9) == want.source &&
                  field(rec, 1, 21, 16) == want.channel && field(rec, 1, 31, 22) == 0 &&
                  field(rec, 1, 15, 11) == 0, {name, ": word 1 holds the job fields"});
        check(rec[9*32+:32] != 0, {name, ": word 9 counts cycles"});
        for (int w = 2; w < 16; w++) begin
          if (w != 9) check(rec[w*32+:32] == 0, $sformatf("%s: word %0d zero", name, w));
        end
      end
    end

    // engine reset as the host applies it, then the codes again
    rst_n <= 1'b0;
    repeat (16) @(posedge clk);
    sr_abort <= 1'b0;
    rst_n <= 1'b1;
    cap_mode = 0;
    cap_release = 0;
    cap_release_abort = 0;
    repeat (300) @(posedge clk);
    results.delete();
    for (int c = 0; c < 4; c++) program_ca(c, 2 + c, 6 + c);
  endtask

  // descriptor period: descriptor 5 holds satellite 6's C/A code (period 1,023) and
  // CODE_PERIOD(0) holds ten times that, so that only the descriptor gives the code the search
  // used. For each snapshot of the list (path, seed, code phase, Doppler) a job with the dwell,
  // one with the dwell and the chirp stage, one with the chirp stage alone, and in a build with
  // band 1, whose CODE_PERIOD(1) resets to 10,230, a band 1 job with the dwell; checked against
  // the model afterwards.
  task automatic period_cases(input string list_file);
    int list;
    string path;
    int seed;
    int phase;
    real doppler;
    int kinds;
    logic [31:0] value;
    job_t j;
    list = $fopen(list_file, "r");
    check(list != 0, {"descriptor period list ", list_file});
    if (list == 0) return;
    program_ca(5, 2, 10);
    acq_write(12'h100, 32'd10230, 1'b0);
    acq_read(12'h100, value);
    check(value == 32'd10230, "CODE_PERIOD(0) holds 10,230");
    if (NB > 1) begin
      acq_read(12'h110, value);
      check(value == 32'd10230, "CODE_PERIOD(1) reset value 10,230");
    end
    kinds = (NB > 1) ? 4 : 3;
    while ($fscanf(
        list, "%s %d %d %f", path, seed, phase, doppler
    ) == 4) begin
      $readmemh(path, snap_mem);
      for (int k = 0; k < kinds; k++) begin
        label = $sformatf("%s_%0d", (k == 0) ? "period_dwell" : (k == 1) ? "period_chirp" :
                          (k == 2) ? "period_nodwell" : "period_band1", seed);
        j = default_job(8'h21 + k);
        j.band = (k == 3) ? 1 : 0;
        j.code = 5;
        j.dwell = (k != 2);
        j.chirp = (k == 1 || k == 2);
        j.ms = 1;
        j.bin_count = 1;
        j.cfar = 8'h60;
        j.load_words = (k == 1 || k == 2) ? 4096 : 1536;
        push(j, 1'b0);
        wait_results(1, 400000);
        if (results.size() > 0) begin
          check(field(results[0], 0, 18, 16) == KG_RES_DONE, {label, ": completed"});
          check(field(results[0], 2, 15, 0) == phase, $sformatf(
                "%s: code phase %0d, snapshot %0d", label, field(results[0], 2, 15, 0), phase));
          check(field(results[0], 0, 19, 19) == 1, $sformatf(
                "%s: detected (word 0 0x%08x, words 12 and 13 %0d %0d)", label, results[0][31:0],
                results[0][12*32+:32], results[0][13*32+:32]));
          void'(results.pop_front());
        end
      end
    end
    $fclose(list);
    acq_write(12'h100, 32'd1023, 1'b0);
  endtask

  // directed sequence
  initial begin

    string snap_file;
    string out_file;
    logic [31:0] value;
    job_t j;
    int seed;

    if (!$value$plusargs("out=%s", out_file)) $fatal(1, "no +out");
    result_file = $fopen(out_file, "w");
    if ($value$plusargs("trials=%s", snap_file)) begin
      run_trials(snap_file);
      $fclose(result_file);
      $display("acq_target1_tb: %0d passed, %0d failed", passed, failed);
      // the block must not go on, since $finish takes effect at the end of the time step
      $finish;
      forever @(posedge clk);
    end
    if (!$value$plusargs("snap=%s", snap_file)) $fatal(1, "no +snap");
    $readmemh(snap_file, snap_mem);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // reset values and refused accesses
    label = "registers";
    acq_read(12'h028, value);
    check(value == 32'd0, "STATUS reset");
    acq_read(12'h034, value);
    check(value == 32'h7F, "SCHED_CODE reset");
    acq_read(12'h03C, value);
    check(value == 32'h1, "SCHED_INV reset");
    acq_read(12'h040, value);
    check(value == 32'h30, "DWELL_FACTOR reset");
    acq_read(12'h044, value);
    check(value == 32'd2, "HO_LEAD reset");
    acq_read(12'h100, value);
    check(value == 32'd1023, "CODE_PERIOD(0) reset");
    acq_read(12'h104, value);
    check(value == 32'd107374182, "CODE_RATE(0) reset");
    acq_write(12'h028, 32'd1, 1'b1);
    acq_write(12'h800, 32'd1, 1'b1);
    acq_write(12'h044, 32'd3, 1'b0);
    acq_read(12'h044, value);
    check(value == 32'd3, "HO_LEAD write");
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_write <= 1'b1;
    rb_addr  <= 12'h044;
    rb_wdata <= 32'd9;
    rb_wstrb <= 4'h3;
    @(posedge clk);
    rb_req   <= 1'b0;
    rb_wstrb <= 4'hF;
    wait (rb_ack);
    check(rb_err, "partial write refused");
    acq_read(12'h044, value);
    check(value == 32'd3, "partial write changed nothing");

    program_ca(0, 2, 6);
    program_ca(1, 3, 7);
    program_ca(2, 4, 8);
    program_ca(3, 5, 9);

    // full queue, refusal and flush
    label = "queue";
    cap_mode = 1;
    cap_release_abort = 1;
    j = default_job(1);
    j.source = 0;
    push(j, 1'b0);
    wait (dut.u_ctrl.u_seq.state == 5'd6);
    for (int k = 0; k < 32; k++) begin
      j = default_job(10 + k);
      j.bin_count = 0;
      push(j, 1'b0);
    end
    acq_read(12'h028, value);
    check(value[5:0] == 6'd32 && value[9] && value[8], "STATUS full and busy");
    j = default_job(99);
    push(j, 1'b1);
    check(evt_count[1] == 1, "queue-full event");
    acq_read(12'h02C, value);
    check(value == 32'd33, "JOBS_IN after refusal");
    reacq_job   <= pack(default_job(60));
    reacq_valid <= 1'b1;
    repeat (3) @(posedge clk);
    check(!reacq_ready, "reacquisition ready low while full");
    acq_write(12'h024, 32'd1, 1'b0);
    acq_read(12'h028, value);
    check(value[10], "STATUS flushing");
    cap_release = 1;
    repeat (2) @(posedge clk);
    cap_mode = 0;
    wait (reacq_ready);
    @(posedge clk);
    reacq_valid <= 1'b0;
    wait_results(34, 400000);
    expect_result(1, KG_RES_ABORT_NO_SAMPLES, "capture without samples");
    for (int k = 0; k < 32; k++) expect_result(10 + k, KG_RES_FLUSHED, "flushed job");
    check(evt_count[3] == 1, "flush-done event");
    check(results.size() > 0 && field(results[0], 0, 27, 27) == 1, "reacquisition bit");
    expect_result(60, KG_RES_DONE, "reacquisition job searched");
    acq_read(12'h030, value);
    check(value == 32'd34, "JOBS_DONE");
    acq_read(12'h028, value);
    check(value == 32'd0, "STATUS idle after flush");

    // band reset in mid-capture
    label = "band_reset";
    cap_mode = 1;
    cap_release_abort = 1;
    j = default_job(2);
    j.source = 0;
    push(j, 1'b0);
    wait (dut.u_ctrl.u_seq.state == 5'd6);
    repeat (20) @(posedge clk);
    band_rst[0] <= 1'b1;
    repeat (5) @(posedge clk);
    band_rst[0] <= 1'b0;
    timeline_gen[7:0] <= timeline_gen[7:0] + 1;
    repeat (5) @(posedge clk);
    cap_release = 1;
    wait_results(1, 100000);
    expect_result(2, KG_RES_ABORT_BAND, "band reset in capture");
    cap_mode = 0;

    // reuse mismatches, load error, invalid load
    label = "reject";
    snap_valid <= 1'b1;
    snap_tag   <= 8'd7;
    snap_band  <= 2'd0;
    snap_rate  <= 1'b0;
    j = default_job(3);
    j.source = 1;
    j.expected_tag = 8;
    push(j, 1'b0);
    j = default_job(4);
    j.source = 1;
    j.expected_tag = 7;
    j.band = 1;
    push(j, 1'b0);
    load_fail = 1;
    j = default_job(5);
    push(j, 1'b0);
    j = default_job(6);
    j.load_words = 0;
    push(j, 1'b0);
    wait_results(4, 100000);
    expect_result(3, KG_RES_REJECT_REUSE, "reuse with another tag");
    expect_result(4, (NB > 1) ? KG_RES_REJECT_REUSE : KG_RES_BAD_JOB, "reuse of another band");
    expect_result(5, KG_RES_LOAD_ERROR, "load error");
    expect_result(6, KG_RES_BAD_JOB, "load of zero words");
    load_fail = 0;

    // centre Doppler at the ends of its range: a reuse with another tag passes the job
    // checks and is rejected for the tag, a centre past the range fails them
    for (int k = 0; k < 4; k++) begin
      j = default_job(80 + k);
      j.source = 1;
      j.expected_tag = 8;
      j.centre = (k == 0) ? 32'sh007F_FFFF : (k == 1) ? -32'sh0080_0000 :
          (k == 2) ? 32'sh0080_0000 : -32'sh0080_0001;
      push(j, 1'b0);
    end
    wait_results(4, 100000);
    expect_result(80, KG_RES_REJECT_REUSE, "centre 2^23 - 1 Hz");
    expect_result(81, KG_RES_REJECT_REUSE, "centre -2^23 Hz");
    expect_result(82, KG_RES_BAD_JOB, "centre 2^23 Hz");
    expect_result(83, KG_RES_BAD_JOB, "centre -2^23 - 1 Hz");

    // searches of the loaded snapshot, checked against the model afterwards
    label = "search_edge";
    j = default_job(20);
    j.code = 0;
    j.handoff = 1;
    push(j, 1'b0);
    wait_results(1, 200000);
    void'(results.pop_front());
    label = "search_wrap";
    j = default_job(21);
    j.code = 1;
    push(j, 1'b0);
    wait_results(1, 200000);
    void'(results.pop_front());
    label = "search_flip";
    j = default_job(22);
    j.code = 2;
    j.dwell = 0;
    push(j, 1'b0);
    wait_results(1, 200000);
    void'(results.pop_front());

    // a 16,384-point job on its own snapshot, refused by the small build
    if ($value$plusargs("snap16=%s", snap_file)) begin
      $readmemh(snap_file, snap_mem);
      label = "search_16k";
      j = default_job(23);
      j.rate = 1;
      j.code = 3;
      j.bin_count = 3;
      push(j, 1'b0);
      wait_results(1, 400000);
      if (LOG2_MAX == 14) begin
        void'(results.pop_front());
        label   = "chirp_16k";
        j.tag   = 24;
        j.chirp = 1;
        push(j, 1'b0);
        wait_results(1, 400000);
        if (results.size() > 0) begin
          check(field(results[0], 0, 21, 21) == 1, {label, ": fine Doppler valid"});
          check(field(results[0], 0, 23, 23) == 1, {label, ": reuse bit"});
          void'(results.pop_front());
        end
      end else begin
        expect_result(23, KG_RES_BAD_JOB, "16,384-point job in the small build");
      end
      if (!$value$plusargs("snap=%s", snap_file)) $fatal(1, "no +snap");
      $readmemh(snap_file, snap_mem);
    end

    // chirp stage on a snapshot of its own, with and without the dwell, with a data-bit flip in
    // its window, from a capture with handoff, after eight search milliseconds, for a code
    // that is absent, and with the flip inside all sixteen search milliseconds; checked
    // against the model afterwards
    if ($value$plusargs("snapchirp=%s", snap_file)) begin
      $readmemh(snap_file, snap_mem);
      corr_status = 1;
      for (int k = 0; k < 7; k++) begin
        label = (k == 0) ? "chirp_dwell" : (k == 1) ? "chirp_nodwell" : (k == 2) ? "chirp_flip" :
            (k == 3) ? "chirp_handoff" : (k == 4) ? "chirp_long" : (k == 5) ? "chirp_absent" :
            "chirp_flip_all";
        j = default_job(70 + k);
        j.chirp = 1;
        j.code = (k == 2 || k == 6) ? 1 : (k == 5) ? 3 : 0;
        j.dwell = (k != 1);
        j.ms = (k == 4) ? 8 : (k == 6) ? 16 : 2;
        if (k == 3) begin
          j.source  = 0;
          j.handoff = 1;
          j.channel = 5;
        end
        push(j, 1'b0);
        wait_results(1, 400000);
        if (results.size() > 0) begin
          check(field(results[0], 0, 18, 16) == KG_RES_DONE, {label, ": completed"});
          check(field(results[0], 0, 21, 21) == field(results[0], 0, 19, 19), {
                label, ": fine Doppler valid exactly when detected"});
          check(k == 5 || field(results[0], 0, 19, 19) == 1, {label, ": detected"});
          void'(results.pop_front());
        end
      end
      if (!$value$plusargs("snap=%s", snap_file)) $fatal(1, "no +snap");
      $readmemh(snap_file, snap_mem);
    end

    // a strong tone that raises the bins of both codes, each peak weighed against its own bin's
    // floor; then a tone on a line of code 0's spectrum, which raises bin 2 nine times over the
    // quietest bin, with satellite 1 in bin 0 at code phase 1,500. Checked against the model
    // afterwards. The forward transforms halve in their first two stages, so that the tone does
    // not saturate them.
    if ($value$plusargs("snaptone=%s", snap_file)) begin
      $readmemh(snap_file, snap_mem);
      acq_write(12'h038, 32'h3, 1'b0);
      for (int k = 0; k < 2; k++) begin
        label = (k == 0) ? "tone_raised" : "tone_kept";
        j = default_job(78 + k);
        j.code = k;
        push(j, 1'b0);
        wait_results(1, 200000);
        if (results.size() > 0) begin
          check(field(results[0], 0, 18, 16) == KG_RES_DONE, {label, ": completed"});
          void'(results.pop_front());
        end
      end
      if ($value$plusargs("snapline=%s", snap_file)) begin
        $readmemh(snap_file, snap_mem);
        label = "tone_satellite";
        j = default_job(77);
        push(j, 1'b0);
        wait_results(1, 200000);
        if (results.size() > 0) begin
          check(field(results[0], 0, 18, 16) == KG_RES_DONE, {label, ": completed"});
          check(field(results[0], 0, 19, 19) == 1, {label, ": detected"});
          check(field(results[0], 2, 15, 0) == 1500 && field(results[0], 1, 31, 24) == 0, $sformatf(
                "%s: code phase %0d in bin %0d, satellite at 1500 in bin 0", label, field(
                    results[0], 2, 15, 0), field(results[0], 1, 31, 24)));
          void'(results.pop_front());
        end
      end
      acq_write(12'h038, 32'h0, 1'b0);
      if (!$value$plusargs("snap=%s", snap_file)) $fatal(1, "no +snap");
      $readmemh(snap_file, snap_mem);
    end

    // capture and handoff
    label = "handoff_accept";
    corr_status = 1;
    j = default_job(30);
    j.source = 0;
    j.handoff = 1;
    j.channel = 5;
    push(j, 1'b0);
    wait_results(1, 200000);
    void'(results.pop_front());
    label = "handoff_timeline";
    timeline_gen[7:0] <= timeline_gen[7:0] + 1;
    j = default_job(31);
    j.source = 1;
    j.expected_tag = 30;
    j.handoff = 1;
    push(j, 1'b0);
    wait_results(1, 200000);
    void'(results.pop_front());
    label = "handoff_busy";
    corr_status = 2;
    j = default_job(32);
    j.source = 0;
    j.handoff = 1;
    push(j, 1'b0);
    wait_results(1, 200000);
    void'(results.pop_front());
    label = "handoff_generation";
    corr_status = 1;
    j = default_job(33);
    j.source = 1;
    j.expected_tag = 32;
    j.handoff = 1;
    j.gen_check = 1;
    j.expected_gen = 3;
    push(j, 1'b0);
    wait_results(1, 200000);
    void'(results.pop_front());

    repeat (3) @(posedge clk);
    check(evt_count[2] == 4, $sformatf("handoff-refused events %0d, expected 4", evt_count[2]));
    check(evt_count[0] == result_count, $sformatf(
          "job-done events %0d, results %0d", evt_count[0], result_count));

    // reacquisition jobs with the generation check: the command carries the job's generation
    // and check bit, and the correlator's answer decides the handoff status
    label = "reacq_generation";
    begin
      logic [KG_REC_W-1:0] rec;
      int starts_before;
      int refused_before;
      int handoffs_before;
      corr_status = 1;
      for (int k = 0; k < 2; k++) begin
        j = default_job(34 + k);
        j.source = 2;
        j.handoff = 1;
        j.channel = 6;
        j.gen_check = 1;
        j.expected_gen = (k == 0) ? 5 : chan_gen;
        label = (k == 0) ? "reacq_generation" : "reacq_generation_match";
        starts_before = cap_starts;
        refused_before = evt_count[2];
        handoffs_before = handoffs;
        reacq_push(j);
        wait_results(1, 200000);
        repeat (3) @(posedge clk);
        if (results.size() > 0) begin
          rec = results.pop_front();
          check(field(rec, 0, 15, 8) == 34 + k, {label, ": tag"});
          check(field(rec, 0, 18, 16) == KG_RES_DONE, {label, ": completed"});
          check(field(rec, 0, 27, 27) == 1, {label, ": reacquisition bit"});
          check(field(rec, 1, 10, 9) == 0, {label, ": source reads capture"});
          check(cap_starts == starts_before + 1, {label, ": one capture"});
          check(field(rec, 0, 19, 19) == 1, {label, ": detected"});
          check(handoffs == handoffs_before + 1, {label, ": one start command"});
          check(last_ho_chan == 6 && last_ho_gen == j.expected_gen && last_ho_gen_check, $sformatf(
                "%s: command channel %0d generation %0d check %0d",
                label,
                last_ho_chan,
                last_ho_gen,
                last_ho_gen_check
                ));
          check(field(rec, 0, 26, 24) == ((k == 0) ? KG_HO_REFUSED_GENERATION : KG_HO_ACCEPTED),
                $sformatf("%s: handoff status %0d", label, field(rec, 0, 26, 24)));
          check(evt_count[2] == refused_before + ((k == 0) ? 1 : 0), {
                label, ": handoff-refused event"});
        end
      end
    end

    // host and tracking pushes in one cycle, host first
    label = "same_cycle";
    cap_mode = 1;
    cap_release_abort = 1;
    j = default_job(40);
    j.source = 0;
    push(j, 1'b0);
    wait (dut.u_ctrl.u_seq.state == 5'd6);
    j = default_job(41);
    j.bin_count = 0;
    for (int k = 0; k < 8; k++) acq_write(12'h000 + 4 * k, pack(j) >> (32 * k), 1'b0);
    j = default_job(42);
    j.bin_count = 0;
    reacq_job <= pack(j);
    fork
      acq_write(12'h020, 32'd1, 1'b0);
      begin
        @(posedge clk);
        @(posedge clk);
        reacq_valid <= 1'b1;
        while (!(reacq_valid && reacq_ready)) @(posedge clk);
        reacq_valid <= 1'b0;
      end
    join
    cap_release = 1;
    wait_results(3, 100000);
    expect_result(40, KG_RES_ABORT_NO_SAMPLES, "blocking capture");
    expect_result(41, KG_RES_BAD_JOB, "host push first");
    expect_result(42, KG_RES_BAD_JOB, "tracking push second");
    cap_mode = 0;

    // reset in mid-job, then an access in the first cycle after release
    label = "reset";
    j = default_job(50);
    push(j, 1'b0);
    repeat (3000) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    results.delete();
    acq_read(12'h028, value);
    check(value == 32'd0, "STATUS after reset");
    j = default_job(51);
    j.bin_count = 0;
    program_ca(0, 2, 6);
    push(j, 1'b0);
    wait_results(1, 100000);
    expect_result(51, KG_RES_BAD_JOB, "job after reset");

    // band reset in mid-capture without a new generation, a new generation alone, and a reset
    // seen only in the cycle that starts the capture
    for (int k = 0; k < 3; k++) begin
      label = (k == 0) ? "band_reset_pulse" : (k == 1) ? "band_generation" : "band_reset_start";
      cap_mode = 1;
      cap_release_abort = 1;
      j = default_job(52 + k);
      j.source = 0;
      if (k == 2) begin
        band_rst[0] <= 1'b1;
        fork
          push(j, 1'b0);
          begin
            @(posedge clk iff dut.u_ctrl.u_seq.state == 5'd5);
            band_rst[0] <= 1'b0;
          end
        join
      end else begin
        push(j, 1'b0);
      end
      wait (dut.u_ctrl.u_seq.state == 5'd6);
      repeat (20) @(posedge clk);
      if (k == 0) begin
        band_rst[0] <= 1'b1;
        repeat (5) @(posedge clk);
        band_rst[0] <= 1'b0;
      end else if (k == 1) begin
        timeline_gen[7:0] <= timeline_gen[7:0] + 1;
      end
      repeat (5) @(posedge clk);
      cap_release = 1;
      wait_results(1, 100000);
      expect_result(52 + k, KG_RES_ABORT_BAND, {label, ": aborted by band reset"});
    end
    cap_mode = 0;

    // second-chance dwell on a noise peak between three quarters of the CFAR factor and the
    // factor, refused and confirmed by the doubled dwell factor, then left without the dwell
    // by a higher CFAR factor or a job without the dwell; checked against the model afterwards
    program_ca(3, 5, 9);
    for (int k = 0; k < 4; k++) begin
      label = (k == 0) ? "second_chance_reject" : (k == 1) ? "second_chance_confirm" :
          (k == 2) ? "second_chance_below" : "second_chance_off";
      acq_write(12'h040, (k == 1) ? 32'h1C : 32'h30, 1'b0);
      j = default_job(56 + k);
      j.code = 3;
      j.cfar = (k == 2) ? 8'hA0 : 8'h80;
      j.dwell = (k != 3);
      push(j, 1'b0);
      wait_results(1, 200000);
      if (results.size() > 0) begin
        check(field(results[0], 0, 18, 16) == KG_RES_DONE, {label, ": completed"});
        void'(results.pop_front());
      end
    end
    acq_write(12'h040, 32'h30, 1'b0);

    // sixteen bins
    label = "search_wide";
    j = default_job(60);
    j.bin_count = 16;
    push(j, 1'b0);
    wait_results(1, 400000);
    if (results.size() > 0) begin
      check(field(results[0], 0, 18, 16) == KG_RES_DONE, {label, ": completed"});
      void'(results.pop_front());
    end

    // one millisecond per bin, so that the last bins' final transforms leave the engine back
    // to back and their bin sums follow each other without a gap
    label = "search_single";
    j = default_job(61);
    j.ms = 1;
    j.bin_count = 16;
    push(j, 1'b0);
    wait_results(1, 400000);
    if (results.size() > 0) begin
      check(field(results[0], 0, 18, 16) == KG_RES_DONE, {label, ": completed"});
      void'(results.pop_front());
    end

    if ($value$plusargs("period=%s", snap_file)) begin
      period_cases(snap_file);
      if (!$value$plusargs("snap=%s", snap_file)) $fatal(1, "no +snap");
      $readmemh(snap_file, snap_mem);
    end

    // soft reset in each phase of a job, with two jobs queued behind it
    j = default_job(80);
    j.bin_count = 0;
    soft_reset_case("softrst_queued", j, -1, KG_RES_BAD_JOB, 1'b1);
    cap_mode = 1;
    cap_release_abort = 1;
    j = default_job(83);
    j.source = 0;
    soft_reset_case("softrst_capture_abort", j, 6, KG_RES_SOFT_RESET, 1'b0);
    cap_mode = 1;
    j = default_job(86);
    j.source = 0;
    soft_reset_case("softrst_capture_done", j, 6, KG_RES_SOFT_RESET, 1'b0);
    j = default_job(89);
    soft_reset_case("softrst_load", j, 7, KG_RES_SOFT_RESET, 1'b0);
    j = default_job(92);
    soft_reset_case("softrst_search", j, 8, KG_RES_SOFT_RESET, 1'b0);
    j = default_job(95);
    soft_reset_case("softrst_dwell", j, 11, KG_RES_SOFT_RESET, 1'b0);
    corr_delay = 12;
    j = default_job(98);
    j.source = 0;
    j.handoff = 1;
    j.channel = 5;
    soft_reset_case("softrst_handoff", j, 14, KG_RES_DONE, 1'b0);
    corr_delay = 4;
    if ($value$plusargs("snapchirp=%s", snap_file)) begin
      $readmemh(snap_file, snap_mem);
      j = default_job(101);
      j.chirp = 1;
      soft_reset_case("softrst_chirp", j, 23, KG_RES_SOFT_RESET, 1'b0);
    end

    $fclose(result_file);
    $display("acq_directed_tb: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    int limit_ms = 50;
    void'($value$plusargs("limit_ms=%d", limit_ms));
    repeat (limit_ms) #1ms;
    $display("acq_directed_tb: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "time-out");
  end

endmodule
