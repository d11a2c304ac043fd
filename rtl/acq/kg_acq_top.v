module kg_acq_top (
    clk,
    rst_n,
    rb_req,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_ack,
    rb_err,
    rb_rdata,
    band_rst,
    timeline_gen,
    band_count,
    reacq_valid,
    reacq_ready,
    reacq_job,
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
    snap_rd_en,
    snap_rd_addr,
    snap_rd_data,
    ld_req,
    ld_addr,
    ld_words,
    ld_done,
    ld_err,
    gen_start,
    gen_code_id,
    gen_rate,
    gen_phase,
    gen_valid,
    gen_ready,
    gen_chips,
    gen_last,
    gen_period,
    fft_in_valid,
    fft_in_first,
    fft_in_size,
    fft_in_inverse,
    fft_in_sched,
    fft_in_data,
    fft_flush,
    fft_out_valid,
    fft_out_first,
    fft_out_last,
    fft_out_data,
    fft_out_index,
    fft_out_exp,
    fft_busy,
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
    ho_resp_status,
    sr_abort,
    sr_abort_done,
    evt
);

  `include "kg_defs.vh"

  parameter integer NB = 2;
  parameter integer NCH = 64;
  parameter integer FFT_LOG2_MAX = 14;

  localparam integer LANES = KG_FFT_LANES;
  localparam integer DW = KG_FFT_DW;
  localparam integer PROD_W = 32;
  localparam integer WIPE_W = 14;
  localparam integer SIDE_W = 12;
  localparam integer TAG_W = 16;
  localparam integer PAIR_W = 12;

  input wire clk;
  input wire rst_n;
  input wire rb_req;
  input wire rb_write;
  input wire [KG_RB_AW-1:0] rb_addr;
  input wire [KG_RB_DW-1:0] rb_wdata;
  input wire [3:0] rb_wstrb;
  output wire rb_ack;
  output wire rb_err;
  output wire [KG_RB_DW-1:0] rb_rdata;
  input wire [NB-1:0] band_rst;
  input wire [NB*KG_GEN_W-1:0] timeline_gen;
  input wire [NB*KG_CNT_W-1:0] band_count;
  input wire reacq_valid;
  output wire reacq_ready;
  input wire [KG_JOB_W-1:0] reacq_job;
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
  output wire snap_rd_en;
  output wire [KG_SNAP_AW-1:0] snap_rd_addr;
  input wire [KG_SNAP_WORD_W-1:0] snap_rd_data;
  output wire ld_req;
  output wire [KG_AXI_AW-1:0] ld_addr;
  output wire [KG_LD_WORDS_W-1:0] ld_words;
  input wire ld_done;
  input wire ld_err;
  output wire gen_start;
  output wire [KG_CODE_ID_W-1:0] gen_code_id;
  output wire gen_rate;
  output wire [KG_CPH_W-1:0] gen_phase;
  input wire gen_valid;
  output wire gen_ready;
  input wire [LANES-1:0] gen_chips;
  input wire gen_last;
  input wire [KG_CODE_PERIOD_W-1:0] gen_period;
  output wire fft_in_valid;
  output wire fft_in_first;
  output wire fft_in_size;
  output wire fft_in_inverse;
  output wire [KG_FFT_SCHED_W-1:0] fft_in_sched;
  output wire [LANES*2*DW-1:0] fft_in_data;
  output wire fft_flush;
  input wire fft_out_valid;
  input wire fft_out_first;
  input wire fft_out_last;
  input wire [LANES*2*DW-1:0] fft_out_data;
  input wire [LANES*FFT_LOG2_MAX-1:0] fft_out_index;
  input wire [KG_FFT_EXP_W-1:0] fft_out_exp;
  input wire fft_busy;
  output wire ho_valid;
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
  input wire sr_abort;
  output wire sr_abort_done;
  output wire [KG_ACQ_EVT_W-1:0] evt;

  // registers and queue
  wire host_push;
  wire [KG_JOB_W-1:0] host_job;
  wire flush;
  wire push_refused;
  wire [KG_FFT_SCHED_W-1:0] sched_code;
  wire [KG_FFT_SCHED_W-1:0] sched_fwd;
  wire [KG_FFT_SCHED_W-1:0] sched_inv;
  wire [7:0] dwell_factor;
  wire [7:0] ho_lead;
  wire [NB*16-1:0] code_period;
  wire [NB*32-1:0] code_rate;
  wire [NB*16-1:0] code_aid;
  wire queue_full;
  wire [5:0] queue_depth;
  wire flush_pending;
  wire flush_empty;
  wire [31:0] jobs_in;
  wire [31:0] jobs_done;
  wire pop;
  wire pop_valid;
  wire [KG_JOB_W-1:0] pop_job;
  wire pop_reacq;
  wire pop_flushed;
  wire pop_last_flushed;
  wire busy;
  wire flushed_in_flight;
  wire evt_done;
  wire evt_handoff_refused;
  wire evt_flush_done;

  kg_acq_regs #(
      .NB(NB)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .sr_abort(sr_abort),
      .rb_req(rb_req),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack),
      .rb_err(rb_err),
      .rb_rdata(rb_rdata),
      .queue_full(queue_full),
      .queue_depth(queue_depth),
      .queue_flushing(flush_pending || flushed_in_flight),
      .busy(busy),
      .jobs_in(jobs_in),
      .jobs_done(jobs_done),
      .host_push(host_push),
      .host_job(host_job),
      .flush(flush),
      .push_refused(push_refused),
      .sched_code(sched_code),
      .sched_fwd(sched_fwd),
      .sched_inv(sched_inv),
      .dwell_factor(dwell_factor),
      .ho_lead(ho_lead),
      .code_period(code_period),
      .code_rate(code_rate),
      .code_aid(code_aid)
  );

  kg_acq_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .sr_abort(sr_abort),
      .host_push(host_push),
      .host_job(host_job),
      .reacq_valid(reacq_valid),
      .reacq_ready(reacq_ready),
      .reacq_job(reacq_job),
      .flush(flush),
      .pop(pop),
      .pop_valid(pop_valid),
      .pop_job(pop_job),
      .pop_reacq(pop_reacq),
      .pop_flushed(pop_flushed),
      .pop_last_flushed(pop_last_flushed),
      .depth(queue_depth),
      .full(queue_full),
      .flush_pending(flush_pending),
      .flush_empty(flush_empty),
      .jobs_in(jobs_in)
  );

  // job control
  wire job_size;
  wire [7:0] job_bins;
  wire [3:0] job_last_ms;
  wire [3:0] job_dwell_ms;
  wire [KG_CODE_ID_W-1:0] job_code_id;
  wire [KG_NCO_W-1:0] increment_first;
  wire [KG_NCO_W-1:0] increment_step;
  wire [KG_NCO_W-1:0] dwell_increment;
  wire [KG_CPH_W-1:0] dwell_phase;
  wire [15:0] exclusion;
  wire search_start;
  wire search_done;
  wire pass_start;
  wire pass_done;
  wire dwell_start;
  wire dwell_done;
  wire [KG_FFT_EXP_W-1:0] code_exp;
  wire [KG_FFT_EXP_W:0] pair_exp;
  wire [31:0] peak_value;
  wire [FFT_LOG2_MAX-1:0] peak_phase;
  wire [7:0] peak_bin;
  wire [31:0] second_value;
  wire [FFT_LOG2_MAX-1:0] second_phase;
  wire [31:0] floor_value;
  wire [FFT_LOG2_MAX+31:0] peak_sum;
  wire peak_refused;
  wire [31:0] dwell_power;
  wire [1:0] dwell_best;
  wire [31:0] dwell_energy;
  wire chirp_start;
  wire [1:0] chirp_lag;
  wire [FFT_LOG2_MAX-1:0] chirp_delay;
  wire [31:0] chirp_coarse;
  wire chirp_done;
  wire chirp_flip;
  wire [31:0] chirp_fine;

  kg_acq_ctrl #(
      .NB(NB),
      .NCH(NCH),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_ctrl (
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
      .flushed_in_flight(flushed_in_flight),
      .jobs_done(jobs_done),
      .evt_done(evt_done),
      .evt_handoff_refused(evt_handoff_refused),
      .evt_flush_done(evt_flush_done),
      .dwell_factor(dwell_factor),
      .ho_lead(ho_lead),
      .code_period(code_period),
      .code_rate(code_rate),
      .code_aid(code_aid),
      .band_rst(band_rst),
      .timeline_gen(timeline_gen),
      .band_count(band_count),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_rec(res_rec),
      .cap_start(cap_start),
      .cap_band(cap_band),
      .cap_rate(cap_rate),
      .cap_freq(cap_freq),
      .cap_tag(cap_tag),
      .cap_done(cap_done),
      .cap_abort(cap_abort),
      .cap_origin(cap_origin),
      .snap_valid(snap_valid),
      .snap_tag(snap_tag),
      .snap_band(snap_band),
      .snap_rate(snap_rate),
      .snap_gen(snap_gen),
      .snap_ms_flags(snap_ms_flags),
      .fft_busy(fft_busy),
      .ld_req(ld_req),
      .ld_addr(ld_addr),
      .ld_words(ld_words),
      .ld_done(ld_done),
      .ld_err(ld_err),
      .job_size(job_size),
      .job_bins(job_bins),
      .job_last_ms(job_last_ms),
      .job_dwell_ms(job_dwell_ms),
      .job_code_id(job_code_id),
      .gen_start(gen_start),
      .gen_period(gen_period),
      .increment_first(increment_first),
      .increment_step(increment_step),
      .dwell_increment(dwell_increment),
      .dwell_phase(dwell_phase),
      .exclusion(exclusion),
      .search_start(search_start),
      .search_done(search_done),
      .pass_start(pass_start),
      .pass_done(pass_done),
      .dwell_start(dwell_start),
      .dwell_done(dwell_done),
      .code_exp(code_exp),
      .pair_exp(pair_exp),
      .peak_value(peak_value),
      .peak_phase(peak_phase),
      .peak_bin(peak_bin),
      .second_value(second_value),
      .second_phase(second_phase),
      .floor_value(floor_value),
      .peak_sum(peak_sum),
      .peak_refused(peak_refused),
      .dwell_power(dwell_power),
      .dwell_best(dwell_best),
      .dwell_energy(dwell_energy),
      .chirp_start(chirp_start),
      .chirp_lag(chirp_lag),
      .chirp_delay(chirp_delay),
      .chirp_coarse(chirp_coarse),
      .chirp_done(chirp_done),
      .chirp_flip(chirp_flip),
      .chirp_fine(chirp_fine),
      .ho_valid(ho_valid),
      .ho_chan(ho_chan),
      .ho_gen(ho_gen),
      .ho_gen_check(ho_gen_check),
      .ho_band(ho_band),
      .ho_code_id(ho_code_id),
      .ho_timeline_gen(ho_timeline_gen),
      .ho_block(ho_block),
      .ho_code_phase(ho_code_phase),
      .ho_code_rate(ho_code_rate),
      .ho_carr_phase(ho_carr_phase),
      .ho_carr_rate(ho_carr_rate),
      .ho_resp_valid(ho_resp_valid),
      .ho_resp_status(ho_resp_status)
  );

  // transform feed
  wire [PAIR_W-1:0] fwd_written;
  wire code_written;
  wire tag_push;
  wire [TAG_W-1:0] tag_data;
  wire code_rd_valid;
  wire prod_rd_valid;
  wire prod_rd_buffer;
  wire [LANES*FFT_LOG2_MAX-1:0] code_rd_index;
  wire [LANES*FFT_LOG2_MAX-1:0] prod_rd_index;
  wire [LANES*PROD_W-1:0] code_rd_data;
  wire [LANES*PROD_W-1:0] prod_rd_data0;
  wire [LANES*PROD_W-1:0] prod_rd_data1;
  wire dwell_valid;
  wire [LANES*WIPE_W-1:0] dwell_re;
  wire [LANES*WIPE_W-1:0] dwell_im;
  wire [SIDE_W-1:0] dwell_side;
  wire feed_chirp_start;
  wire chirp_valid;
  wire chirp_first;
  wire [2*LANES-1:0] chirp_chips;
  wire feed_fft_in_valid;
  wire feed_fft_in_first;
  wire feed_fft_in_size;
  wire feed_fft_in_inverse;
  wire [KG_FFT_SCHED_W-1:0] feed_fft_in_sched;
  wire [LANES*2*DW-1:0] feed_fft_in_data;

  kg_acq_feed #(
      .LOG2_MAX(FFT_LOG2_MAX)
  ) u_feed (
      .clk(clk),
      .rst_n(rst_n),
      .size(job_size),
      .bin_count(job_bins),
      .last_ms(job_last_ms),
      .dwell_ms(job_dwell_ms),
      .increment_first(increment_first),
      .increment_step(increment_step),
      .dwell_increment(dwell_increment),
      .dwell_phase(dwell_phase),
      .code_id(job_code_id),
      .sched_code(sched_code),
      .sched_fwd(sched_fwd),
      .sched_inv(sched_inv),
      .search_start(search_start),
      .dwell_start(dwell_start),
      .chirp_start(feed_chirp_start),
      .fwd_written(fwd_written),
      .code_written(code_written),
      .tag_push(tag_push),
      .tag_data(tag_data),
      .gen_start(gen_start),
      .gen_code_id(gen_code_id),
      .gen_rate(gen_rate),
      .gen_phase(gen_phase),
      .gen_valid(gen_valid),
      .gen_ready(gen_ready),
      .gen_chips(gen_chips),
      .snap_rd_en(snap_rd_en),
      .snap_rd_addr(snap_rd_addr),
      .snap_rd_data(snap_rd_data),
      .code_rd_valid(code_rd_valid),
      .prod_rd_valid(prod_rd_valid),
      .prod_rd_buffer(prod_rd_buffer),
      .code_rd_index(code_rd_index),
      .prod_rd_index(prod_rd_index),
      .code_rd_data(code_rd_data),
      .prod_rd_data0(prod_rd_data0),
      .prod_rd_data1(prod_rd_data1),
      .dwell_valid(dwell_valid),
      .dwell_re(dwell_re),
      .dwell_im(dwell_im),
      .dwell_side(dwell_side),
      .chirp_valid(chirp_valid),
      .chirp_first(chirp_first),
      .chirp_chips(chirp_chips),
      .fft_in_valid(feed_fft_in_valid),
      .fft_in_first(feed_fft_in_first),
      .fft_in_size(feed_fft_in_size),
      .fft_in_inverse(feed_fft_in_inverse),
      .fft_in_sched(feed_fft_in_sched),
      .fft_in_data(feed_fft_in_data)
  );

  // chirp stage; it owns the engine from its start to its result
  wire chirp_active;
  wire chirp_fft_in_valid;
  wire chirp_fft_in_first;
  wire chirp_fft_in_inverse;
  wire [KG_FFT_SCHED_W-1:0] chirp_fft_in_sched;
  wire [LANES*2*DW-1:0] chirp_fft_in_data;

  kg_acq_chirp #(
      .LOG2_MAX(FFT_LOG2_MAX)
  ) u_chirp (
      .clk(clk),
      .rst_n(rst_n),
      .start(chirp_start),
      .size(job_size),
      .lag(chirp_lag),
      .delay(chirp_delay),
      .coarse(chirp_coarse),
      .feed_start(feed_chirp_start),
      .in_valid(chirp_valid),
      .in_first(chirp_first),
      .in_re(dwell_re),
      .in_im(dwell_im),
      .in_chips(chirp_chips),
      .active(chirp_active),
      .fft_in_valid(chirp_fft_in_valid),
      .fft_in_first(chirp_fft_in_first),
      .fft_in_inverse(chirp_fft_in_inverse),
      .fft_in_sched(chirp_fft_in_sched),
      .fft_in_data(chirp_fft_in_data),
      .fft_out_valid(fft_out_valid),
      .fft_out_first(fft_out_first),
      .fft_out_last(fft_out_last),
      .fft_out_data(fft_out_data),
      .fft_out_index(fft_out_index),
      .done(chirp_done),
      .flip(chirp_flip),
      .fine(chirp_fine)
  );

  assign fft_in_valid = chirp_active ? chirp_fft_in_valid : feed_fft_in_valid;
  assign fft_in_first = chirp_active ? chirp_fft_in_first : feed_fft_in_first;
  assign fft_in_size = chirp_active ? 1'b0 : feed_fft_in_size;
  assign fft_in_inverse = chirp_active ? chirp_fft_in_inverse : feed_fft_in_inverse;
  assign fft_in_sched = chirp_active ? chirp_fft_in_sched : feed_fft_in_sched;
  assign fft_in_data = chirp_active ? chirp_fft_in_data : feed_fft_in_data;

  // the engine drains its last transforms by itself
  assign fft_flush = 1'b0;

  // code spectrum and product buffers
  wire code_wr_valid;
  wire [1:0] prod_wr_valid;
  wire [LANES*FFT_LOG2_MAX-1:0] spec_wr_index;
  wire [LANES*FFT_LOG2_MAX-1:0] prod_wr_index;
  wire [LANES*PROD_W-1:0] spec_wr_data;

  kg_acq_bank #(
      .WIDTH(PROD_W),
      .LOG2_MAX(FFT_LOG2_MAX)
  ) u_code_spectrum (
      .clk(clk),
      .rst_n(rst_n),
      .size(job_size),
      .wr_valid(code_wr_valid),
      .wr_index(spec_wr_index),
      .wr_data(spec_wr_data),
      .rd_valid(code_rd_valid),
      .rd_index(code_rd_index),
      .rd_data(code_rd_data)
  );

  kg_acq_bank #(
      .WIDTH(PROD_W),
      .LOG2_MAX(FFT_LOG2_MAX)
  ) u_product0 (
      .clk(clk),
      .rst_n(rst_n),
      .size(job_size),
      .wr_valid(prod_wr_valid[0]),
      .wr_index(prod_wr_index),
      .wr_data(spec_wr_data),
      .rd_valid(prod_rd_valid && !prod_rd_buffer),
      .rd_index(prod_rd_index),
      .rd_data(prod_rd_data0)
  );

  kg_acq_bank #(
      .WIDTH(PROD_W),
      .LOG2_MAX(FFT_LOG2_MAX)
  ) u_product1 (
      .clk(clk),
      .rst_n(rst_n),
      .size(job_size),
      .wr_valid(prod_wr_valid[1]),
      .wr_index(prod_wr_index),
      .wr_data(spec_wr_data),
      .rd_valid(prod_rd_valid && prod_rd_buffer),
      .rd_index(prod_rd_index),
      .rd_data(prod_rd_data1)
  );

  // transform outputs
  kg_acq_accum #(
      .LOG2_MAX(FFT_LOG2_MAX)
  ) u_accum (
      .clk(clk),
      .rst_n(rst_n),
      .size(job_size),
      .exclusion(exclusion),
      .search_start(search_start),
      .pass_start(pass_start),
      .tag_push(tag_push),
      .tag_data(tag_data),
      .fft_out_valid(fft_out_valid && !chirp_active),
      .fft_out_first(fft_out_first),
      .fft_out_last(fft_out_last),
      .fft_out_data(fft_out_data),
      .fft_out_index(fft_out_index),
      .fft_out_exp(fft_out_exp),
      .code_wr_valid(code_wr_valid),
      .prod_wr_valid(prod_wr_valid),
      .spec_wr_index(spec_wr_index),
      .prod_wr_index(prod_wr_index),
      .spec_wr_data(spec_wr_data),
      .fwd_written(fwd_written),
      .code_written(code_written),
      .search_done(search_done),
      .pass_done(pass_done),
      .code_exp(code_exp),
      .pair_exp(pair_exp),
      .peak_value(peak_value),
      .peak_phase(peak_phase),
      .peak_bin(peak_bin),
      .second_value(second_value),
      .second_phase(second_phase),
      .floor_value(floor_value),
      .peak_sum(peak_sum),
      .peak_refused(peak_refused)
  );

  // verification dwell
  kg_acq_dwell #(
      .LANES (LANES),
      .WIPE_W(WIPE_W),
      .SIDE_W(SIDE_W)
  ) u_dwell (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dwell_valid),
      .in_re(dwell_re),
      .in_im(dwell_im),
      .in_side(dwell_side),
      .done(dwell_done),
      .power(dwell_power),
      .best_lag(dwell_best),
      .energy(dwell_energy)
  );

  // events
  reg flush_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_done_q <= 1'b0;
    end else begin
      flush_done_q <= evt_flush_done || flush_empty;
    end
  end

  assign evt[0] = evt_done;
  assign evt[1] = push_refused;
  assign evt[2] = evt_handoff_refused;
  assign evt[3] = flush_done_q;

endmodule
