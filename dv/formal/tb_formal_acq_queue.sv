module tb_formal_acq_queue;

  localparam int JOB_W = 256;
  localparam int SIZE = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sr_abort = 1'b0;
  logic host_push = 1'b0;
  logic [JOB_W-1:0] host_job = '0;
  logic reacq_valid = 1'b0;
  logic reacq_ready;
  logic [JOB_W-1:0] reacq_job = '0;
  logic flush = 1'b0;
  logic pop = 1'b0;
  logic pop_valid;
  logic [JOB_W-1:0] pop_job;
  logic pop_reacq;
  logic pop_flushed;
  logic pop_last_flushed;
  logic [5:0] depth;
  logic full;
  logic flush_pending;
  logic flush_empty;
  logic [31:0] jobs_in;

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

  always #1 clk = ~clk;

  // scoreboard: every accepted job with its flush marks, oldest first
  typedef struct {
    logic [JOB_W:0] word;
    bit flushed;
    bit last;
  } entry_t;

  entry_t expected[$];
  entry_t popped;
  bit pop_due = 1'b0;
  int passed = 0;
  int failed = 0;
  int cycles = 3_000_000;
  int mode = 0;

  function automatic logic [JOB_W-1:0] random_job();
    logic [JOB_W-1:0] job;
    for (int w = 0; w < JOB_W / 32; w++) job[w*32+:32] = $urandom;
    return job;
  endfunction

  always @(posedge clk) begin
    entry_t pushed;
    bit host_taken;
    bit reacq_taken;
    bit pop_taken;
    if (!rst_n) begin
      expected.delete();
      pop_due <= 1'b0;
    end else begin
      if (pop_due) begin
        if (!pop_valid || {pop_reacq, pop_job} != popped.word ||
            pop_flushed != popped.flushed || pop_last_flushed != popped.last) begin
          failed++;
          $display("FAIL %0t: popped %0d/%0b/%0b/%0b, expected %0d/%0b/%0b/%0b", $time,
                   pop_job[31:0], pop_reacq, pop_flushed, pop_last_flushed, popped.word[31:0],
                   popped.word[JOB_W], popped.flushed, popped.last);
        end else begin
          passed++;
        end
      end

      host_taken  = host_push && expected.size() < SIZE;
      reacq_taken = reacq_valid && !host_push && !sr_abort && expected.size() < SIZE;
      pop_taken   = pop && expected.size() > 0;
      pop_due <= pop_taken;
      if (pop_taken) popped <= expected.pop_front();

      // a flush marks what stays in the queue after this cycle's pop
      if (flush) begin
        foreach (expected[i]) begin
          expected[i].flushed = 1'b1;
          expected[i].last = (i == expected.size() - 1);
        end
      end

      if (host_taken || reacq_taken) begin
        pushed.word = host_taken ? {1'b0, host_job} : {1'b1, reacq_job};
        pushed.flushed = 1'b0;
        pushed.last = 1'b0;
        expected.push_back(pushed);
      end
    end
  end

  // stimulus in phases that fill, drain and flush the queue
  task automatic drive();
    int fill;
    int drain;
    int flush_rate;
    case (mode)
      0: begin
        fill = 80;
        drain = 20;
        flush_rate = 400;
      end
      1: begin
        fill = 20;
        drain = 80;
        flush_rate = 400;
      end
      2: begin
        fill = 50;
        drain = 50;
        flush_rate = 30;
      end
      default: begin
        fill = 95;
        drain = 5;
        flush_rate = 1000;
      end
    endcase
    sr_abort  <= ($urandom_range(199) == 0);
    host_push <= ($urandom_range(99) < fill / 2);
    host_job  <= random_job();
    // the tracking unit holds its job until it is taken
    if (!reacq_valid || reacq_ready) begin
      reacq_valid <= ($urandom_range(99) < fill / 2);
      reacq_job   <= random_job();
    end
    pop   <= ($urandom_range(99) < drain);
    flush <= ($urandom_range(flush_rate) == 0);
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(negedge clk);
      if (cycle % 500 == 0) mode = $urandom_range(3);
      if ($urandom_range(20_000) == 0) begin
        rst_n <= 1'b0;
        sr_abort <= 1'b0;
        host_push <= 1'b0;
        reacq_valid <= 1'b0;
        pop <= 1'b0;
        flush <= 1'b0;
        @(negedge clk);
        rst_n <= 1'b1;
      end else begin
        drive();
      end
    end
    @(negedge clk);
    if (u_queue.u_sva.checked_jobs == 0 || u_queue.u_sva.checked_flushed == 0 ||
        u_queue.u_sva.checked_last == 0 || u_queue.u_sva.full_pushes == 0) begin
      failed++;
      $display("FAIL: a checked case was never reached");
    end
    $display("tracked %0d, flushed %0d, last flushed %0d, full pushes %0d",
             u_queue.u_sva.checked_jobs, u_queue.u_sva.checked_flushed, u_queue.u_sva.checked_last,
             u_queue.u_sva.full_pushes);
    failed += u_queue.u_sva.failures;
    $display("formal_acq_queue_sva: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("scoreboard mismatch");
    $finish;
  end

endmodule

bind kg_acq_queue kg_acq_queue_sva u_sva (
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
