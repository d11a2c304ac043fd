module kg_acq_ctrl (
    clk,
    rst_n,
    sr_abort,
    sr_abort_done,
    queue_depth,
    pop,
    pop_valid,
    pop_job,
    pop_reacq,
    pop_flushed,
    pop_last_flushed,
    busy,
    flushed_in_flight,
    jobs_done,
    evt_done,
    evt_handoff_refused,
    evt_flush_done,
    dwell_factor,
    ho_lead,
    code_period,
    code_rate,
    code_aid,
    band_rst,
    timeline_gen,
    band_count,
    res_valid,
    res_ready,
    res_rec,
    cap_start,
    cap_band,
    cap_rate,
    cap_freq,
    cap_tag,
    cap_done,
    cap_abort,
    cap_origin,
    snap_valid,
    snap_tag,
    snap_band,
    snap_rate,
    snap_gen,
    snap_ms_flags,
    fft_busy,
    ld_req,
    ld_addr,
    ld_words,
    ld_done,
    ld_err,
    job_size,
    job_bins,
    job_last_ms,
    job_dwell_ms,
    job_code_id,
    gen_start,
    gen_period,
    increment_first,
    increment_step,
    dwell_increment,
    dwell_phase,
    exclusion,
    search_start,
    search_done,
    pass_start,
    pass_done,
    dwell_start,
    dwell_done,
    code_exp,
    pair_exp,
    peak_value,
    peak_phase,
    peak_bin,
    second_value,
    second_phase,
    floor_value,
    peak_sum,
    peak_refused,
    dwell_power,
    dwell_best,
    dwell_energy,
    chirp_start,
    chirp_lag,
    chirp_delay,
    chirp_coarse,
    chirp_done,
    chirp_flip,
    chirp_fine,
    ho_valid,
    ho_chan,
    ho_gen,
    ho_gen_check,
    ho_band,
    ho_code_id,
    ho_timeline_gen,
    ho_block,
    ho_code_phase,
    ho_code_rate,
    ho_carr_phase,
    ho_carr_rate,
    ho_resp_valid,
    ho_resp_status
);

  `include "kg_defs.vh"

  parameter integer NB = 2;
  parameter integer NCH = 64;
  parameter integer FFT_LOG2_MAX = 14;

  localparam integer LOG2_MAX = FFT_LOG2_MAX;
  localparam integer SUM_W = 32;
  localparam integer BIN_W = SUM_W + LOG2_MAX;

  input wire clk;
  input wire rst_n;
  input wire sr_abort;
  output wire sr_abort_done;
  input wire [5:0] queue_depth;
  output wire pop;
  input wire pop_valid;
  input wire [KG_JOB_W-1:0] pop_job;
  input wire pop_reacq;
  input wire pop_flushed;
  input wire pop_last_flushed;
  output wire busy;
  output wire flushed_in_flight;
  output wire [31:0] jobs_done;
  output wire evt_done;
  output wire evt_handoff_refused;
  output wire evt_flush_done;
  input wire [7:0] dwell_factor;
  input wire [7:0] ho_lead;
  input wire [NB*16-1:0] code_period;
  input wire [NB*32-1:0] code_rate;
  input wire [NB*16-1:0] code_aid;
  input wire [NB-1:0] band_rst;
  input wire [NB*KG_GEN_W-1:0] timeline_gen;
  input wire [NB*KG_CNT_W-1:0] band_count;
  output wire res_valid;
  input wire res_ready;
  output wire [KG_REC_W-1:0] res_rec;
  output wire cap_start;
  output wire [1:0] cap_band;
  output wire cap_rate;
  output wire [KG_NCO_W-1:0] cap_freq;
  output wire [7:0] cap_tag;
  input wire cap_done;
  input wire cap_abort;
  input wire [KG_ORIGIN_W-1:0] cap_origin;
  input wire snap_valid;
  input wire [7:0] snap_tag;
  input wire [1:0] snap_band;
  input wire snap_rate;
  input wire [KG_GEN_W-1:0] snap_gen;
  input wire [KG_SNAP_MS_MAX*KG_FLAG_W-1:0] snap_ms_flags;
  input wire fft_busy;
  output wire ld_req;
  output wire [KG_AXI_AW-1:0] ld_addr;
  output wire [KG_LD_WORDS_W-1:0] ld_words;
  input wire ld_done;
  input wire ld_err;
  output wire job_size;
  output wire [7:0] job_bins;
  output wire [3:0] job_last_ms;
  output wire [3:0] job_dwell_ms;
  output wire [KG_CODE_ID_W-1:0] job_code_id;
  input wire gen_start;
  input wire [KG_CODE_PERIOD_W-1:0] gen_period;
  output wire [KG_NCO_W-1:0] increment_first;
  output wire [KG_NCO_W-1:0] increment_step;
  output wire [KG_NCO_W-1:0] dwell_increment;
  output wire [KG_CPH_W-1:0] dwell_phase;
  output wire [15:0] exclusion;
  output wire search_start;
  input wire search_done;
  output wire pass_start;
  input wire pass_done;
  output wire dwell_start;
  input wire dwell_done;
  input wire [KG_FFT_EXP_W-1:0] code_exp;
  input wire [KG_FFT_EXP_W:0] pair_exp;
  input wire [SUM_W-1:0] peak_value;
  input wire [LOG2_MAX-1:0] peak_phase;
  input wire [7:0] peak_bin;
  input wire [SUM_W-1:0] second_value;
  input wire [LOG2_MAX-1:0] second_phase;
  input wire [SUM_W-1:0] floor_value;
  input wire [BIN_W-1:0] peak_sum;
  input wire peak_refused;
  input wire [31:0] dwell_power;
  input wire [1:0] dwell_best;
  input wire [31:0] dwell_energy;
  output wire ho_valid;
  output wire chirp_start;
  output wire [1:0] chirp_lag;
  output wire [LOG2_MAX-1:0] chirp_delay;
  output wire [31:0] chirp_coarse;
  input wire chirp_done;
  input wire chirp_flip;
  input wire [31:0] chirp_fine;
  output wire [KG_CH_W-1:0] ho_chan;
  output wire [KG_CHGEN_W-1:0] ho_gen;
  output wire ho_gen_check;
  output wire [1:0] ho_band;
  output wire [KG_CODE_ID_W-1:0] ho_code_id;
  output wire [KG_GEN_W-1:0] ho_timeline_gen;
  output wire [KG_BLK_W-1:0] ho_block;
  output wire [KG_CPH_W-1:0] ho_code_phase;
  output wire [KG_NCO_W-1:0] ho_code_rate;
  output wire [KG_NCO_W-1:0] ho_carr_phase;
  output wire [KG_NCO_W-1:0] ho_carr_rate;
  input wire ho_resp_valid;
  input wire [KG_HO_ST_W-1:0] ho_resp_status;

  // job fields
  wire [KG_JOB_W-1:0] job;
  wire job_reacq;
  wire job_flushed;
  wire job_last_flushed;
  wire [7:0] tag = job[7:0];
  wire [1:0] band = job[9:8];
  wire rate = job[10];
  wire [1:0] source = job_reacq ? 2'd0 : job[13:12];
  wire [5:0] code_id = job[21:16];
  wire dwell_enable = job[22];
  wire chirp_enable = job[23];
  wire [5:0] channel = job[29:24];
  wire handoff_enable = job[31];
  wire [3:0] ms_minus_one = job[35:32];
  wire [7:0] bin_count = job[47:40];
  wire [7:0] expected_tag = job[55:48];
  wire [7:0] cfar_factor = job[63:56];
  wire [15:0] spacing = job[79:64];
  wire [31:0] centre = job[127:96];
  wire [31:0] load_address = job[159:128];
  wire [12:0] load_words = job[172:160];
  wire [7:0] expected_gen = job[199:192];
  wire gen_check = job[200];

  assign cap_band = band;
  assign cap_rate = rate;
  assign cap_tag = tag;
  assign ld_addr = load_address;
  assign ld_words = load_words;
  assign job_size = rate;
  assign job_bins = bin_count;
  assign job_last_ms = ms_minus_one;
  assign job_code_id = code_id;
  assign ho_chan = channel;
  assign ho_gen = expected_gen;
  assign ho_gen_check = gen_check;
  assign ho_band = band;
  assign ho_code_id = code_id;

  // the dwell reads milliseconds 4 and 5 unless the search used them
  wire dwell_reuses = rate || (ms_minus_one > 4'd3);
  assign job_dwell_ms = dwell_reuses ? 4'd0 : 4'd4;

  // band selected fields, padded to four bands so that a job naming a missing band reads zeros;
  // the register values are taken a cycle late, which no step can see
  wire [4*16-1:0] period_all = {{((4 - NB) * 16) {1'b0}}, code_period};
  wire [4*32-1:0] rate_all = {{((4 - NB) * 32) {1'b0}}, code_rate};
  wire [4*16-1:0] aid_all = {{((4 - NB) * 16) {1'b0}}, code_aid};
  wire [4*KG_GEN_W-1:0] gen_all = {{((4 - NB) * KG_GEN_W) {1'b0}}, timeline_gen};
  wire [4*KG_CNT_W-1:0] count_all = {{((4 - NB) * KG_CNT_W) {1'b0}}, band_count};
  wire [3:0] band_rst_all = {{(4 - NB) {1'b0}}, band_rst};
  reg [15:0] band_period;
  reg [31:0] band_rate;
  reg [15:0] band_aid;
  wire band_rst_sel = band_rst_all[band];
  wire [KG_GEN_W-1:0] band_gen = gen_all[band*KG_GEN_W+:KG_GEN_W];
  wire [KG_CNT_W-1:0] band_now = count_all[band*KG_CNT_W+:KG_CNT_W];
  wire [LOG2_MAX:0] cells = rate ? (1 << 14) : (1 << 12);
  wire [LOG2_MAX-1:0] index_mask = cells[LOG2_MAX-1:0] - 1'b1;
  wire [4:0] log2_cells = rate ? 5'd14 : 5'd12;

  always @(posedge clk) begin
    band_period <= period_all[band*16+:16];
    band_rate <= rate_all[band*32+:32];
    band_aid <= aid_all[band*16+:16];
  end

  // validity, judged as the job leaves the queue
  wire check_load;
  wire job_invalid;

  kg_acq_check #(
      .NB(NB),
      .NCH(NCH),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .load(check_load),
      .job(pop_job),
      .reacq(pop_reacq),
      .invalid(job_invalid)
  );

  wire [31:0] cycles;
  wire job_clear;
  wire result_build;
  wire [2:0] status;
  wire cfar_pass;
  wire dwell_ran;
  wire dwell_confirm;
  wire detected;
  wire arith_start;
  wire [1:0] arith_task;
  wire arith_done;
  wire test_pass;
  wire test_pass_low;
  wire chirp_ran;
  wire chirp_flagged;
  wire [31:0] fine_doppler;
  wire [1:0] dwell_lag;
  reg [31:0] handoff_doppler;
  wire [31:0] doppler;
  wire [KG_ORIGIN_W-1:0] origin;
  wire origin_valid;
  wire [KG_GEN_W-1:0] capture_gen;
  wire [LOG2_MAX-1:0] dwell_code_phase;
  wire [2:0] ho_status;
  wire [KG_BLK_W-1:0] block_now;
  wire ho_start;
  wire result_taken;
  wire ho_done;
  wire [2:0] ho_result;
  wire [36:0] start_block;

  wire [LOG2_MAX-1:0] peak_back = (cells[LOG2_MAX-1:0] - peak_phase) & index_mask;
  assign chirp_lag = dwell_lag;
  assign chirp_delay = dwell_ran ? dwell_code_phase : peak_phase;
  assign chirp_coarse = doppler;

  // the handoff takes the fine Doppler when the chirp stage ran; it starts a cycle after either
  // is set
  always @(posedge clk) begin
    handoff_doppler <= chirp_ran ? fine_doppler : doppler;
  end

  assign flushed_in_flight = busy && job_flushed;

  // reserved job bits and the parts of wide results that never matter
  wire unused_bits = &{
    1'b0,
    job[255:201],
    job[191:173],
    job[95:80],
    centre[31],
    job[39:36],
    job[30],
    job[15:14],
    job[11],
    band_now[KG_BLK_LOG2-1:0],
    cells[LOG2_MAX],
    1'b0
  };

  // job sequence
  kg_acq_seq #(
      .LOG2_MAX(LOG2_MAX)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .sr_abort(sr_abort),
      .sr_abort_done(sr_abort_done),
      .queue_depth(queue_depth),
      .pop(pop),
      .pop_valid(pop_valid),
      .pop_job(pop_job),
      .pop_reacq(pop_reacq),
      .pop_flushed(pop_flushed),
      .pop_last_flushed(pop_last_flushed),
      .busy(busy),
      .check_load(check_load),
      .job_clear(job_clear),
      .result_build(result_build),
      .job(job),
      .job_reacq(job_reacq),
      .job_flushed(job_flushed),
      .job_last_flushed(job_last_flushed),
      .job_invalid(job_invalid),
      .source(source),
      .band(band),
      .rate(rate),
      .expected_tag(expected_tag),
      .dwell_enable(dwell_enable),
      .chirp_enable(chirp_enable),
      .handoff_enable(handoff_enable),
      .index_mask(index_mask),
      .band_rst_sel(band_rst_sel),
      .band_gen(band_gen),
      .band_block(band_now[KG_CNT_W-1:KG_BLK_LOG2]),
      .cycles(cycles),
      .status(status),
      .ho_status(ho_status),
      .res_valid(res_valid),
      .result_taken(result_taken),
      .cap_start(cap_start),
      .cap_done(cap_done),
      .cap_abort(cap_abort),
      .cap_origin(cap_origin),
      .snap_valid(snap_valid),
      .snap_tag(snap_tag),
      .snap_band(snap_band),
      .snap_rate(snap_rate),
      .snap_gen(snap_gen),
      .ld_req(ld_req),
      .ld_done(ld_done),
      .ld_err(ld_err),
      .origin(origin),
      .origin_valid(origin_valid),
      .capture_gen(capture_gen),
      .fft_busy(fft_busy),
      .search_start(search_start),
      .search_done(search_done),
      .pass_start(pass_start),
      .pass_done(pass_done),
      .arith_start(arith_start),
      .arith_task(arith_task),
      .arith_done(arith_done),
      .test_pass(test_pass),
      .test_pass_low(test_pass_low),
      .peak_refused(peak_refused),
      .peak_value(peak_value),
      .peak_phase(peak_phase),
      .cfar_pass(cfar_pass),
      .detected(detected),
      .dwell_start(dwell_start),
      .dwell_done(dwell_done),
      .dwell_best(dwell_best),
      .dwell_ran(dwell_ran),
      .dwell_confirm(dwell_confirm),
      .dwell_lag(dwell_lag),
      .dwell_code_phase(dwell_code_phase),
      .chirp_start(chirp_start),
      .chirp_done(chirp_done),
      .chirp_flip(chirp_flip),
      .chirp_fine(chirp_fine),
      .chirp_ran(chirp_ran),
      .chirp_flagged(chirp_flagged),
      .fine_doppler(fine_doppler),
      .ho_start(ho_start),
      .ho_done(ho_done),
      .ho_result(ho_result),
      .block_now(block_now)
  );

  // search arithmetic and the two tests
  kg_acq_arith #(
      .LOG2_MAX(LOG2_MAX)
  ) u_arith (
      .clk(clk),
      .rst_n(rst_n),
      .start(arith_start),
      .task_id(arith_task),
      .done(arith_done),
      .rate(rate),
      .bin_count(bin_count),
      .spacing(spacing),
      .centre(centre),
      .cfar_factor(cfar_factor),
      .search_start(search_start),
      .gen_start(gen_start),
      .gen_period(gen_period),
      .peak_value(peak_value),
      .peak_phase(peak_phase),
      .peak_bin(peak_bin),
      .peak_sum(peak_sum),
      .dwell_factor(dwell_factor),
      .dwell_power(dwell_power),
      .dwell_energy(dwell_energy),
      .cap_freq(cap_freq),
      .increment_first(increment_first),
      .increment_step(increment_step),
      .exclusion(exclusion),
      .doppler(doppler),
      .dwell_phase(dwell_phase),
      .dwell_increment(dwell_increment),
      .test_pass(test_pass),
      .test_pass_low(test_pass_low)
  );

  // handoff arithmetic and command
  kg_acq_handoff #(
      .LOG2_MAX(LOG2_MAX)
  ) u_handoff (
      .clk(clk),
      .rst_n(rst_n),
      .clear(job_clear),
      .start(ho_start),
      .log2_cells(log2_cells),
      .doppler(handoff_doppler),
      .peak_back(peak_back),
      .band_period(band_period),
      .band_rate(band_rate),
      .band_aid(band_aid),
      .origin(origin),
      .block_now(block_now),
      .ho_lead(ho_lead),
      .capture_gen(capture_gen),
      .done(ho_done),
      .status(ho_result),
      .start_block(start_block),
      .ho_valid(ho_valid),
      .ho_timeline_gen(ho_timeline_gen),
      .ho_block(ho_block),
      .ho_code_phase(ho_code_phase),
      .ho_code_rate(ho_code_rate),
      .ho_carr_phase(ho_carr_phase),
      .ho_carr_rate(ho_carr_rate),
      .ho_resp_valid(ho_resp_valid),
      .ho_resp_status(ho_resp_status)
  );

  // result record, events and the count of results taken
  kg_acq_result #(
      .LOG2_MAX(LOG2_MAX)
  ) u_result (
      .clk(clk),
      .rst_n(rst_n),
      .build(result_build),
      .job(job),
      .job_reacq(job_reacq),
      .flush_last(job_flushed && job_last_flushed),
      .status(status),
      .cycles(cycles),
      .detected(detected),
      .cfar_pass(cfar_pass),
      .dwell_confirm(dwell_confirm),
      .dwell_ran(dwell_ran),
      .chirp_ran(chirp_ran),
      .chirp_flip(chirp_flagged),
      .fine_doppler(fine_doppler),
      .dwell_ms(job_dwell_ms),
      .ho_status(ho_status),
      .doppler(doppler),
      .code_exp(code_exp),
      .pair_exp(pair_exp),
      .peak_value(peak_value),
      .peak_phase(peak_phase),
      .peak_bin(peak_bin),
      .second_value(second_value),
      .second_phase(second_phase),
      .floor_value(floor_value),
      .origin_valid(origin_valid),
      .origin(origin),
      .dwell_power(dwell_power),
      .dwell_energy(dwell_energy),
      .dwell_code_phase(dwell_code_phase),
      .start_block(start_block),
      .snap_ms_flags(snap_ms_flags),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_rec(res_rec),
      .taken(result_taken),
      .jobs_done(jobs_done),
      .evt_done(evt_done),
      .evt_handoff_refused(evt_handoff_refused),
      .evt_flush_done(evt_flush_done)
  );

endmodule
