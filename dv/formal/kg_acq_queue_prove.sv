module kg_acq_queue_prove (
    input logic         clk,
    input logic         rst_n,
    input logic         sr_abort,
    input logic         host_push,
    input logic [255:0] host_job,
    input logic         reacq_valid,
    input logic [255:0] reacq_job,
    input logic         flush,
    input logic         pop,
    input logic         track
);

  localparam integer JOB_W = 256;
  localparam integer COUNT_W = 6;

  logic reacq_ready;
  logic pop_valid;
  logic [JOB_W-1:0] pop_job;
  logic pop_reacq;
  logic pop_flushed;
  logic pop_last_flushed;
  logic [COUNT_W-1:0] depth;
  logic full;
  logic flush_pending;
  logic flush_empty;
  logic [31:0] jobs_in;

  logic [COUNT_W-1:0] ref_depth;
  logic ref_full;
  logic ref_push;
  logic ref_pop;
  logic [31:0] ref_jobs_in;
  logic [COUNT_W-1:0] ref_marked;
  logic ref_pop_valid;
  logic ref_flush_empty;
  logic track_queued;
  logic [COUNT_W-1:0] track_ahead;
  logic [JOB_W:0] track_word;
  logic track_flushed;
  logic track_last;
  logic track_pop;
  logic check_valid;
  logic [JOB_W:0] check_word;
  logic check_flushed;
  logic check_last;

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
      .depth(depth),
      .full(full),
      .flush_pending(flush_pending),
      .flush_empty(flush_empty),
      .jobs_in(jobs_in)
  );

  kg_acq_queue_ref #(
      .JOB_W(JOB_W),
      .SIZE(32),
      .COUNT_W(COUNT_W)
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

`ifdef FORMAL
  logic started = 1'b0;
  logic full_push_q = 1'b0;
  logic full_pop_q = 1'b0;
  logic [COUNT_W-1:0] full_depth_q = '0;
  logic [31:0] full_jobs_q = '0;

  // a host push into a full queue, seen one cycle later
  always @(posedge clk) begin
    full_push_q  <= rst_n && host_push && ref_full;
    full_pop_q   <= ref_pop;
    full_depth_q <= depth;
    full_jobs_q  <= jobs_in;
  end

  // reset in the first cycle, and whenever the solver chooses later
  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @* begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  always @* begin
    if (started && rst_n) begin
      // counts
      queue_depth : assert (depth == ref_depth);
      queue_full : assert (full == ref_full);
      queue_reacq_ready : assert (reacq_ready == (!ref_full && !host_push && !sr_abort));
      queue_jobs_in : assert (jobs_in == ref_jobs_in);
      queue_pop_valid : assert (pop_valid == ref_pop_valid);

      // the tracked job leaves exactly at its turn, with its own word and flush marks
      queue_order_data : assert (!check_valid || {pop_reacq, pop_job} == check_word);
      queue_flushed : assert (!check_valid || pop_flushed == check_flushed);
      queue_last_flushed : assert (!check_valid || pop_last_flushed == check_last);

      queue_full_push :
      assert (!full_push_q || (depth == full_depth_q - full_pop_q && jobs_in == full_jobs_q));

      // flush status
      queue_flush_pending : assert (flush_pending == (ref_marked != 0));
      queue_flush_empty : assert (flush_empty == ref_flush_empty);
    end
  end

  // reachability of the checked cases
  always @* begin
    if (started && rst_n) begin
      cover_last_flushed : cover (check_valid && check_last);
      cover_full_push : cover (full_push_q && track_queued && track_ahead == 0);
      cover_wrapped : cover (check_valid && check_word[JOB_W] && ref_jobs_in > 32'd33);
      cover_two_flushes : cover (check_valid && check_flushed && !check_last && ref_marked > 1);
    end
  end

  // induction lemmas on the queue's pointers and memory; they hold from any reset on, so
  // the solver proves them along with the properties above
  logic [4:0] track_slot;
  logic [COUNT_W-1:0] marked_ahead;

  assign track_slot   = u_queue.head + track_ahead[4:0];
  assign marked_ahead = track_ahead + 1'b1;

  always @* begin
    if (started && rst_n) begin
      lemma_depth : assert (ref_depth <= 6'd32);
      lemma_pointers : assert (u_queue.tail - u_queue.head == ref_depth[4:0]);
      lemma_marked : assert (u_queue.flush_count == ref_marked && ref_marked <= ref_depth);
      lemma_track_place : assert (!track_queued || track_ahead < ref_depth);
      lemma_track_word :
      assert (!track_queued || u_queue.u_ram.g_flop.mem[track_slot] == track_word);
      lemma_track_flushed : assert (!track_queued || track_flushed == (track_ahead < ref_marked));
      lemma_track_last : assert (!track_queued || track_last == (marked_ahead == ref_marked));
    end
  end
`endif

endmodule
