module kg_acq_queue (
    clk,
    rst_n,
    sr_abort,
    host_push,
    host_job,
    reacq_valid,
    reacq_ready,
    reacq_job,
    flush,
    pop,
    pop_valid,
    pop_job,
    pop_reacq,
    pop_flushed,
    pop_last_flushed,
    depth,
    full,
    flush_pending,
    flush_empty,
    jobs_in
);

  `include "kg_defs.vh"

  localparam integer QAW = 5;
  localparam integer QW = KG_JOB_W + 1;
  localparam integer DEPTH_W = QAW + 1;
  localparam [DEPTH_W-1:0] QUEUE_SIZE = KG_JOB_QUEUE_DEPTH[DEPTH_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire sr_abort;
  input wire host_push;
  input wire [KG_JOB_W-1:0] host_job;
  input wire reacq_valid;
  output wire reacq_ready;
  input wire [KG_JOB_W-1:0] reacq_job;
  input wire flush;
  input wire pop;
  output reg pop_valid;
  output wire [KG_JOB_W-1:0] pop_job;
  output wire pop_reacq;
  output reg pop_flushed;
  output reg pop_last_flushed;
  output reg [DEPTH_W-1:0] depth;
  output wire full;
  output wire flush_pending;
  output reg flush_empty;
  output wire [31:0] jobs_in;

  reg  [    QAW-1:0] head;
  reg  [    QAW-1:0] tail;
  reg  [DEPTH_W-1:0] flush_count;
  reg  [        5:0] jobs_in_low;
  reg                jobs_in_carry;
  reg  [       31:6] jobs_in_high;
  wire               push;
  wire               reacq_push;
  wire               do_pop;
  wire [     QW-1:0] wr_word;
  wire [     QW-1:0] rd_word;

  // host first; the tracking unit retries while its ready is low
  assign full = (depth == QUEUE_SIZE);
  assign reacq_ready = !full && !host_push && !sr_abort;
  assign reacq_push = reacq_valid && reacq_ready;
  assign push = (host_push && !full) || reacq_push;
  assign do_pop = pop && (depth != 0);
  assign wr_word = host_push ? {1'b0, host_job} : {1'b1, reacq_job};
  assign flush_pending = (flush_count != 0);

  kg_lib_ram_1r1w #(
      .WIDTH(QW),
      .DEPTH(KG_JOB_QUEUE_DEPTH),
      .AW(QAW)
  ) u_ram (
      .clk(clk),
      .wr_en(push),
      .wr_addr(tail),
      .wr_data(wr_word),
      .rd_en(do_pop),
      .rd_addr(head),
      .rd_data(rd_word)
  );

  // the count of pushes: the low bits count at once, the high bits take the carry a cycle later
  // and are read with it
  assign jobs_in   = {jobs_in_high + {25'd0, jobs_in_carry}, jobs_in_low};

  assign pop_job   = rd_word[KG_JOB_W-1:0];
  assign pop_reacq = rd_word[KG_JOB_W];

  // pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= {QAW{1'b0}};
      tail <= {QAW{1'b0}};
      depth <= {DEPTH_W{1'b0}};
      jobs_in_low <= 6'd0;
      jobs_in_carry <= 1'b0;
      jobs_in_high <= 26'd0;
      pop_valid <= 1'b0;
      pop_flushed <= 1'b0;
      pop_last_flushed <= 1'b0;
      flush_count <= {DEPTH_W{1'b0}};
      flush_empty <= 1'b0;
    end else begin
      pop_valid <= do_pop;
      flush_empty <= flush && (depth == {{(DEPTH_W - 1) {1'b0}}, do_pop});
      jobs_in_high <= jobs_in_high + {25'd0, jobs_in_carry};
      jobs_in_carry <= push && (jobs_in_low == 6'h3F);
      if (push) begin
        tail <= tail + 1'b1;
        jobs_in_low <= jobs_in_low + 1'b1;
      end
      if (do_pop) begin
        head <= head + 1'b1;
        pop_flushed <= (flush_count != 0);
        pop_last_flushed <= (flush_count == 1);
      end
      depth <= depth + {{(DEPTH_W - 1) {1'b0}}, push} - {{(DEPTH_W - 1) {1'b0}}, do_pop};
      if (flush) begin
        flush_count <= depth - {{(DEPTH_W - 1) {1'b0}}, do_pop};
      end else if (do_pop && flush_count != 0) begin
        flush_count <= flush_count - 1'b1;
      end
    end
  end

endmodule
