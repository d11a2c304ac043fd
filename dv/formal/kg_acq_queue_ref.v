module kg_acq_queue_ref #(
    parameter integer JOB_W = 256,
    parameter integer SIZE = 32,
    parameter integer COUNT_W = 6
) (
    clk,
    rst_n,
    sr_abort,
    host_push,
    host_job,
    reacq_valid,
    reacq_job,
    flush,
    pop,
    track,
    ref_depth,
    ref_full,
    ref_push,
    ref_pop,
    ref_jobs_in,
    ref_marked,
    ref_pop_valid,
    ref_flush_empty,
    track_queued,
    track_ahead,
    track_word,
    track_flushed,
    track_last,
    track_pop,
    check_valid,
    check_word,
    check_flushed,
    check_last
);

  localparam integer WORD_W = JOB_W + 1;

  input wire clk;
  input wire rst_n;
  input wire sr_abort;
  input wire host_push;
  input wire [JOB_W-1:0] host_job;
  input wire reacq_valid;
  input wire [JOB_W-1:0] reacq_job;
  input wire flush;
  input wire pop;
  input wire track;
  output reg [COUNT_W-1:0] ref_depth;
  output wire ref_full;
  output wire ref_push;
  output wire ref_pop;
  output reg [31:0] ref_jobs_in;
  output reg [COUNT_W-1:0] ref_marked;
  output reg ref_pop_valid;
  output reg ref_flush_empty;
  output reg track_queued;
  output reg [COUNT_W-1:0] track_ahead;
  output reg [WORD_W-1:0] track_word;
  output reg track_flushed;
  output reg track_last;
  output wire track_pop;
  output reg check_valid;
  output reg [WORD_W-1:0] check_word;
  output reg check_flushed;
  output reg check_last;

  wire host_taken;
  wire reacq_taken;
  wire [WORD_W-1:0] push_word;
  wire [COUNT_W-1:0] remaining;
  wire [COUNT_W-1:0] behind;
  wire track_start;

  // acceptance as the queue rules give it
  assign ref_full = (ref_depth == SIZE[COUNT_W-1:0]);
  assign host_taken = host_push && !ref_full;
  assign reacq_taken = reacq_valid && !host_push && !ref_full && !sr_abort;
  assign ref_push = host_taken || reacq_taken;
  assign ref_pop = pop && (ref_depth != {COUNT_W{1'b0}});
  assign push_word = host_taken ? {1'b0, host_job} : {1'b1, reacq_job};
  assign remaining = ref_depth - {{(COUNT_W - 1) {1'b0}}, ref_pop};

  // the tracked job is the newest marked one when nothing was pushed after it
  assign behind = ref_depth - track_ahead - 1'b1;
  assign track_pop = track_queued && ref_pop && (track_ahead == {COUNT_W{1'b0}});
  assign track_start = ref_push && track && !(track_queued && !track_pop);

  // counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_depth <= {COUNT_W{1'b0}};
      ref_jobs_in <= 32'd0;
      ref_marked <= {COUNT_W{1'b0}};
      ref_pop_valid <= 1'b0;
      ref_flush_empty <= 1'b0;
    end else begin
      ref_depth <= ref_depth + {{(COUNT_W - 1) {1'b0}}, ref_push} -
          {{(COUNT_W - 1) {1'b0}}, ref_pop};
      ref_pop_valid <= ref_pop;
      ref_flush_empty <= flush && (remaining == {COUNT_W{1'b0}});
      if (ref_push) begin
        ref_jobs_in <= ref_jobs_in + 32'd1;
      end
      if (flush) begin
        ref_marked <= remaining;
      end else if (ref_pop && ref_marked != {COUNT_W{1'b0}}) begin
        ref_marked <= ref_marked - 1'b1;
      end
    end
  end

  // tracked job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_queued <= 1'b0;
      track_ahead <= {COUNT_W{1'b0}};
      track_word <= {WORD_W{1'b0}};
      track_flushed <= 1'b0;
      track_last <= 1'b0;
      check_valid <= 1'b0;
      check_word <= {WORD_W{1'b0}};
      check_flushed <= 1'b0;
      check_last <= 1'b0;
    end else begin
      check_valid <= track_pop;
      if (track_pop) begin
        check_word <= track_word;
        check_flushed <= track_flushed;
        check_last <= track_last;
      end

      if (track_start) begin
        track_queued <= 1'b1;
        track_ahead <= remaining;
        track_word <= push_word;
        track_flushed <= 1'b0;
        track_last <= 1'b0;
      end else if (track_pop) begin
        track_queued <= 1'b0;
      end else if (track_queued) begin
        if (ref_pop) begin
          track_ahead <= track_ahead - 1'b1;
        end
        if (flush) begin
          track_flushed <= 1'b1;
          track_last <= (behind == {COUNT_W{1'b0}});
        end
      end
    end
  end

endmodule
