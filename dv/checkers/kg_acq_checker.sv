module kg_acq_checker #(
    parameter int FFT_LOG2_MAX = 14
) (
    input logic         clk,
    input logic         rst_n,
    input logic         res_valid,
    input logic         res_ready,
    input logic [511:0] res_rec,
    input logic         reacq_ready,
    input logic         host_push,
    input logic         queue_full,
    input logic [  5:0] queue_depth,
    input logic [ 31:0] jobs_in,
    input logic [ 31:0] jobs_done,
    input logic [  4:0] ctrl_state,
    input logic         pop,
    input logic         pop_valid,
    input logic         fft_in_valid,
    input logic         fft_in_first,
    input logic         fft_in_size,
    input logic         ho_valid,
    input logic         cap_start,
    input logic         ld_req,
    input logic         search_start,
    input logic         pass_start,
    input logic         exclusion_done,
    input logic         dwell_start,
    input logic         chirp_start,
    input logic [  7:0] host_tag,
    input logic         reacq_valid,
    input logic [  7:0] reacq_tag,
    input logic         sr_abort,
    input logic         sr_abort_done
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  localparam logic [4:0] ST_IDLE = 5'd0;
  localparam logic [4:0] ST_POP = 5'd1;
  localparam logic [4:0] ST_HANDOFF = 5'd13;
  localparam logic [4:0] ST_HO_RUN = 5'd14;
  localparam logic [2:0] STATUS_SOFT_RESET = 3'd7;

  // jobs in the queue plus the one in progress
  logic in_flight;
  assign in_flight = (ctrl_state != ST_IDLE && ctrl_state != ST_POP) ||
      (ctrl_state == ST_POP && pop_valid);

  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      jobs_in == jobs_done + 32'(queue_depth) + 32'(in_flight))
  else $error("acquisition queue lost or duplicated a job");

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) queue_depth <= 6'd32);

  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) host_push |-> !queue_full);

  a_reacq_ready_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) queue_full |-> !reacq_ready);

  a_reacq_host_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) host_push |-> !reacq_ready);

  // one result per job, held until taken
  a_result_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      res_valid && !res_ready |=> res_valid && $stable(
      res_rec
  ));

  a_result_in_job :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) res_valid |-> in_flight);

  a_result_type :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) res_valid |-> res_rec[3:0] == 4'd1);

  int unsigned results_of_job;
  int unsigned handoffs_of_job;
  int unsigned starts_of_job;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results_of_job  <= 0;
      handoffs_of_job <= 0;
      starts_of_job   <= 0;
    end else if (ctrl_state == ST_IDLE) begin
      results_of_job  <= 0;
      handoffs_of_job <= 0;
      starts_of_job   <= 0;
    end else begin
      if (res_valid && res_ready) results_of_job <= results_of_job + 1;
      if (ho_valid) handoffs_of_job <= handoffs_of_job + 1;
      if (cap_start || ld_req) starts_of_job <= starts_of_job + 1;
    end
  end

  a_one_result :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) results_of_job <= 1);

  a_one_handoff :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) handoffs_of_job <= 1);

  a_one_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) starts_of_job <= 1);

  // engine input: whole transforms of N/4 beats, first beat marked
  int unsigned beats_open;
  int unsigned beats_needed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_open   <= 0;
      beats_needed <= 0;
    end else if (fft_in_valid) begin
      if (fft_in_first) begin
        beats_needed <= fft_in_size ? 4096 : 1024;
        beats_open   <= ((fft_in_size ? 4096 : 1024) == 1) ? 0 : 1;
      end else if (beats_open + 1 == beats_needed) begin
        beats_open <= 0;
      end else begin
        beats_open <= beats_open + 1;
      end
    end
  end

  a_first_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      fft_in_valid && beats_open == 0 |-> fft_in_first)
  else $error("engine beat without an open transform");

  a_no_first_when_open :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      fft_in_valid && beats_open != 0 |-> !fft_in_first)
  else $error("engine transform restarted while open");

  a_size_supported :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      fft_in_valid && fft_in_first |-> (FFT_LOG2_MAX == 14) || !fft_in_size);

  // soft reset: no push is entered and no step of a job starts while sr_abort is high
  a_abort_no_push :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      sr_abort |-> !host_push && !reacq_ready);

  a_abort_no_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      sr_abort |=> !(cap_start || ld_req || search_start || pass_start || dwell_start ||
                     chirp_start))
  else $error("a job step started during the soft reset abort");

  // the second-peak exclusion of a job is formed from its own code period before the profile
  // pass reads it
  logic exclusion_formed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exclusion_formed_q <= 1'b0;
    end else if (search_start) begin
      exclusion_formed_q <= 1'b0;
    end else if (exclusion_done) begin
      exclusion_formed_q <= 1'b1;
    end
  end

  a_exclusion_formed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      pass_start |-> exclusion_formed_q)
  else $error("profile pass started before the job's exclusion was formed");

  // a job that reached its handoff step keeps its own result
  logic job_in_handoff;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) job_in_handoff <= 1'b0;
    else if (ctrl_state == ST_IDLE) job_in_handoff <= 1'b0;
    else if (ctrl_state == ST_HANDOFF || ctrl_state == ST_HO_RUN) job_in_handoff <= 1'b1;
  end

  a_abort_status :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      $rose(res_valid) && $past(sr_abort) && $past(sr_abort, 2) && !job_in_handoff |->
      res_rec[18:16] == STATUS_SOFT_RESET)
  else $error("result offered during the soft reset abort without status 7");

  a_abort_status_only :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      res_valid && res_rec[18:16] == STATUS_SOFT_RESET |-> sr_abort);

  // exactly one result per accepted tag: a result needs an open job of its tag, and when the
  // abort is done no accepted job is left without its result
  int unsigned pushed_of_tag[256];
  int unsigned results_of_tag[256];
  int unsigned pushed_total;
  int unsigned results_total;
  logic pushed;
  logic [7:0] pushed_tag;
  logic [7:0] taken_tag;
  assign pushed = host_push || (reacq_valid && reacq_ready);
  assign pushed_tag = host_push ? host_tag : reacq_tag;
  assign taken_tag = res_rec[15:8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < 256; t++) pushed_of_tag[t] <= 0;
      pushed_total <= 0;
    end else if (pushed) begin
      pushed_of_tag[pushed_tag] <= pushed_of_tag[pushed_tag] + 1;
      pushed_total <= pushed_total + 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < 256; t++) results_of_tag[t] <= 0;
      results_total <= 0;
    end else if (res_valid && res_ready) begin
      results_of_tag[taken_tag] <= results_of_tag[taken_tag] + 1;
      results_total <= results_total + 1;
    end
  end

  a_result_of_open_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      res_valid && res_ready |-> results_of_tag[taken_tag] < pushed_of_tag[taken_tag])
  else $error("result for a tag with no job waiting");

  a_abort_done_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      sr_abort_done |-> sr_abort && results_total == pushed_total && !res_valid && queue_depth == 6'd0 &&
      jobs_in == jobs_done)
  else $error("soft reset abort done with a job left without its result");

  a_pop_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) pop |-> ctrl_state == ST_POP);

endmodule

module kg_acq_bank_checker #(
    parameter int LOG2_MAX = 14
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  size,
    input logic                  wr_valid,
    input logic [4*LOG2_MAX-1:0] wr_index,
    input logic                  rd_valid,
    input logic [4*LOG2_MAX-1:0] rd_index
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  function automatic logic [3:0] banks(logic [4*LOG2_MAX-1:0] index, logic size_16k);
    logic [3:0] hit = '0;
    for (int l = 0; l < 4; l++) begin
      logic [1:0] top = size_16k ? index[l*LOG2_MAX+LOG2_MAX-2+:2] : index[l*LOG2_MAX+10+:2];
      hit[top^index[l*LOG2_MAX+:2]] = 1'b1;
    end
    return hit;
  endfunction

  a_write_banks :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) wr_valid |-> banks(
      wr_index, size
  ) == 4'hF)
  else $error("four writes of a beat meet in one bank");

  a_read_banks :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rd_valid |-> banks(
      rd_index, size
  ) == 4'hF)
  else $error("four reads of a beat meet in one bank");

endmodule

bind kg_acq_top kg_acq_checker #(
    .FFT_LOG2_MAX(FFT_LOG2_MAX)
) u_acq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_rec(res_rec),
    .reacq_ready(reacq_ready),
    .host_push(host_push),
    .queue_full(queue_full),
    .queue_depth(queue_depth),
    .jobs_in(jobs_in),
    .jobs_done(jobs_done),
    .ctrl_state(u_ctrl.u_seq.state),
    .pop(pop),
    .pop_valid(pop_valid),
    .fft_in_valid(fft_in_valid),
    .fft_in_first(fft_in_first),
    .fft_in_size(fft_in_size),
    .ho_valid(ho_valid),
    .cap_start(cap_start),
    .ld_req(ld_req),
    .search_start(search_start),
    .pass_start(pass_start),
    .exclusion_done(u_ctrl.u_arith.div_done),
    .dwell_start(dwell_start),
    .chirp_start(chirp_start),
    .host_tag(host_job[7:0]),
    .reacq_valid(reacq_valid),
    .reacq_tag(reacq_job[7:0]),
    .sr_abort(sr_abort),
    .sr_abort_done(sr_abort_done)
);

bind kg_acq_bank kg_acq_bank_checker #(
    .LOG2_MAX(LOG2_MAX)
) u_bank_checker (
    .clk(clk),
    .rst_n(rst_n),
    .size(size),
    .wr_valid(wr_valid),
    .wr_index(wr_index),
    .rd_valid(rd_valid),
    .rd_index(rd_index)
);

// the first dwell beat after reset opens a millisecond, so the energy accumulators never add to
// their reset values (the energy reset proof assumes this)
module kg_acq_dwell_checker #(
    parameter int SIDE_W = 12
) (
    input logic              clk,
    input logic              rst_n,
    input logic              in_valid,
    input logic [SIDE_W-1:0] in_side
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  logic started;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (in_valid && in_side[SIDE_W-2]) begin
      started <= 1'b1;
    end
  end

  a_first_beat_opens :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) in_valid && !started |-> in_side[SIDE_W-2])
  else $error("dwell beat before the first beat of a millisecond");

endmodule

bind kg_acq_dwell kg_acq_dwell_checker #(
    .SIDE_W(SIDE_W)
) u_dwell_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_side(in_side)
);

// the peak's bin: the largest cell of a bin is held until the bin's sum is whole, so bin ends
// are at least eight cycles apart, and each bin is weighed before the next one ends
module kg_acq_peak_checker #(
    parameter int SUM_W = 32,
    parameter int LOG2_MAX = 14
) (
    input logic       clk,
    input logic       rst_n,
    input logic       search_start,
    input logic       in_valid,
    input logic       in_end,
    input logic       in_last_bin,
    input logic       bin_done,
    input logic [2:0] cross_state,
    input logic       peak_done
);

  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  a_bin_ends_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      in_valid && in_end |=> !(in_valid && in_end) [* 8])
  else $error("two bin ends within eight cycles");

  // a bin's sums are complete only while the previous bin's decision is over
  a_bin_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      bin_done |-> cross_state == 3'd0)
  else $error("a bin ended while the previous one was still being weighed");

  // the last bin's decision ends 107 cycles after its last beat in the large build
  a_done_follows_last_bin :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || search_start)
      in_valid && in_end && in_last_bin |-> ##[1:128] peak_done)
  else $error("no peak decision within 128 cycles of the last bin");

endmodule

bind kg_acq_peak kg_acq_peak_checker #(
    .SUM_W(SUM_W),
    .LOG2_MAX(LOG2_MAX)
) u_peak_checker (
    .clk(clk),
    .rst_n(rst_n),
    .search_start(search_start),
    .in_valid(in_valid),
    .in_end(in_end),
    .in_last_bin(in_last_bin),
    .bin_done(bin_done),
    .cross_state(cross_state),
    .peak_done(peak_done)
);

// the chirp stage takes the engine idle, keeps it to itself and runs exactly its three
// transforms of 1,024 beats, filter and data forward, then the inverse
module kg_acq_chirp_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       done,
    input logic       active,
    input logic       size,
    input logic       in_valid,
    input logic       front_done,
    input logic       flip_done,
    input logic [3:0] boundary,
    input logic [3:0] seg_count,
    input logic [3:0] seg_stored,
    input logic [3:0] alt_stored,
    input logic       peak_done,
    input logic [8:0] delta,
    input logic       fft_in_valid,
    input logic       fft_in_first,
    input logic       fft_in_inverse
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  int unsigned beats;
  int unsigned window_beats;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats <= 0;
      window_beats <= 0;
    end else if (start) begin
      beats <= 0;
      window_beats <= 0;
    end else begin
      if (fft_in_valid) beats <= beats + 1;
      if (in_valid) window_beats <= window_beats + 1;
    end
  end

  a_chirp_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) start |-> !active)
  else $error("chirp stage started while running");

  a_chirp_engine_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) fft_in_valid |-> active)
  else $error("chirp beat outside a chirp run");

  a_chirp_first_beats :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      fft_in_valid |-> fft_in_first == (beats % 1024 == 0))
  else $error("chirp transform not 1,024 beats long");

  a_chirp_inverse_third :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      fft_in_valid |-> fft_in_inverse == (beats >= 2048))
  else $error("chirp transform direction out of order");

  a_chirp_three_transforms :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) done |-> beats == 3072)
  else $error("chirp run ended after %0d beats", beats);

  a_chirp_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      front_done |-> window_beats == (size ? 16384 : 10240))
  else $error("chirp window of %0d beats", window_beats);

  a_chirp_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      flip_done |-> boundary < seg_count)
  else $error("flip boundary outside the window");

  // every window yields a sum for each segment and an alternate for each boundary
  a_chirp_segments :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      front_done |-> seg_stored == seg_count && alt_stored == seg_count - 4'd1)
  else $error("chirp window with %0d segment sums and %0d alternates", seg_stored, alt_stored);

  a_chirp_offset :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      peak_done |=> $signed(delta) >= -128 && $signed(delta) <= 128)
  else $error("interpolation offset out of range");

endmodule

bind kg_acq_chirp kg_acq_chirp_checker u_chirp_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .done(done),
    .active(active),
    .size(size),
    .in_valid(in_valid),
    .front_done(front_done),
    .flip_done(flip_done),
    .boundary(boundary),
    .seg_count(seg_count),
    .seg_stored(u_front.seg_index),
    .alt_stored(u_front.alt_index),
    .peak_done(peak_done),
    .delta(delta),
    .fft_in_valid(fft_in_valid),
    .fft_in_first(fft_in_first),
    .fft_in_inverse(fft_in_inverse)
);

// the feed leaves the engine to the chirp stage, which starts on a drained engine
module kg_acq_share_checker (
    input logic clk,
    input logic rst_n,
    input logic chirp_start,
    input logic chirp_active,
    input logic feed_fft_in_valid,
    input logic fft_busy
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  a_share_feed_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      chirp_active |-> !feed_fft_in_valid)
  else $error("search feed drove the engine during a chirp run");

  a_share_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) chirp_start |-> !fft_busy)
  else $error("chirp stage started before the engine drained");

endmodule

bind kg_acq_top kg_acq_share_checker u_share_checker (
    .clk(clk),
    .rst_n(rst_n),
    .chirp_start(chirp_start),
    .chirp_active(chirp_active),
    .feed_fft_in_valid(feed_fft_in_valid),
    .fft_busy(fft_busy)
);
