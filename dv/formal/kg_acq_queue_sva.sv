module kg_acq_queue_sva #(
    parameter int JOB_W = 256
) (
    input logic             clk,
    input logic             rst_n,
    input logic             sr_abort,
    input logic             host_push,
    input logic [JOB_W-1:0] host_job,
    input logic             reacq_valid,
    input logic             reacq_ready,
    input logic [JOB_W-1:0] reacq_job,
    input logic             flush,
    input logic             pop,
    input logic             pop_valid,
    input logic [JOB_W-1:0] pop_job,
    input logic             pop_reacq,
    input logic             pop_flushed,
    input logic             pop_last_flushed,
    input logic [      5:0] depth,
    input logic             full,
    input logic             flush_pending,
    input logic             flush_empty,
    input logic [     31:0] jobs_in
);

  logic track;
  logic [5:0] ref_depth;
  logic ref_full;
  logic ref_push;
  logic ref_pop;
  logic [31:0] ref_jobs_in;
  logic [5:0] ref_marked;
  logic ref_pop_valid;
  logic ref_flush_empty;
  logic track_queued;
  logic [5:0] track_ahead;
  logic [JOB_W:0] track_word;
  logic track_flushed;
  logic track_last;
  logic track_pop;
  logic check_valid;
  logic [JOB_W:0] check_word;
  logic check_flushed;
  logic check_last;

  // a new job is tracked on about one push in three
  always @(posedge clk) begin
    track <= ($urandom_range(2) == 0);
  end

  kg_acq_queue_ref #(
      .JOB_W(JOB_W),
      .SIZE(32),
      .COUNT_W(6)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .sr_abort(sr_abort),
      .host_push(host_push),
      .host_job(host_job),
      .reacq_valid(reacq_valid),
      .reacq_job(reacq_job),
      .flush(flush),
      .pop(pop),
      .track(track),
      .ref_depth(ref_depth),
      .ref_full(ref_full),
      .ref_push(ref_push),
      .ref_pop(ref_pop),
      .ref_jobs_in(ref_jobs_in),
      .ref_marked(ref_marked),
      .ref_pop_valid(ref_pop_valid),
      .ref_flush_empty(ref_flush_empty),
      .track_queued(track_queued),
      .track_ahead(track_ahead),
      .track_word(track_word),
      .track_flushed(track_flushed),
      .track_last(track_last),
      .track_pop(track_pop),
      .check_valid(check_valid),
      .check_word(check_word),
      .check_flushed(check_flushed),
      .check_last(check_last)
  );

  // failed assertions, reported at the end of the run
  int failures = 0;

  // counts
  queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) depth == ref_depth)
  else begin
    failures++;
    $error("queue_depth");
  end

  queue_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == ref_full)
  else begin
    failures++;
    $error("queue_full");
  end

  queue_reacq_ready :
  assert property (@(posedge clk) disable iff (!rst_n) reacq_ready == (!ref_full && !host_push && !sr_abort))
  else begin
    failures++;
    $error("queue_reacq_ready");
  end

  queue_jobs_in :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_in == ref_jobs_in)
  else begin
    failures++;
    $error("queue_jobs_in");
  end

  queue_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) ref_pop |=> pop_valid)
  else begin
    failures++;
    $error("queue_pop_valid");
  end

  queue_no_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !ref_pop |=> !pop_valid)
  else begin
    failures++;
    $error("queue_no_pop_valid");
  end

  // the tracked job leaves exactly at its turn, with its own word and flush marks
  queue_order_data :
  assert property (@(posedge clk) disable iff (!rst_n) track_pop |=> {pop_reacq, pop_job} == $past(
      track_word
  ))
  else begin
    failures++;
    $error("queue_order_data");
  end

  queue_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) track_pop |=> pop_flushed == $past(
      track_flushed
  ))
  else begin
    failures++;
    $error("queue_flushed");
  end

  queue_last_flushed :
  assert property (@(posedge clk) disable iff (!rst_n) track_pop |=> pop_last_flushed == $past(
      track_last
  ))
  else begin
    failures++;
    $error("queue_last_flushed");
  end

  // a host push into a full queue changes nothing
  queue_full_push :
  assert property (@(posedge clk) disable iff (!rst_n) host_push && full |=> depth == $past(
      depth
  ) - 6'($past(
      ref_pop
  )) && $stable(
      jobs_in
  ))
  else begin
    failures++;
    $error("queue_full_push");
  end

  // flush status
  queue_flush_pending :
  assert property (@(posedge clk) disable iff (!rst_n) flush_pending == (ref_marked != 0))
  else begin
    failures++;
    $error("queue_flush_pending");
  end

  queue_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush && ref_depth == 6'(ref_pop) |=> flush_empty)
  else begin
    failures++;
    $error("queue_flush_empty");
  end

  queue_no_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(flush && ref_depth == 6'(ref_pop)) |=> !flush_empty)
  else begin
    failures++;
    $error("queue_no_flush_empty");
  end

  // reachability, reported at the end of the run
  int checked_jobs = 0;
  int checked_flushed = 0;
  int checked_last = 0;
  int full_pushes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (check_valid) checked_jobs <= checked_jobs + 1;
      if (check_valid && check_flushed) checked_flushed <= checked_flushed + 1;
      if (check_valid && check_last) checked_last <= checked_last + 1;
      if (host_push && full) full_pushes <= full_pushes + 1;
    end
  end

endmodule
