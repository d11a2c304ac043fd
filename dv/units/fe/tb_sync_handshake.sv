`timescale 1ns / 1ps

module tb_sync_handshake;

  localparam int WIDTH = 6;
  localparam logic [WIDTH-1:0] RESET_VALUE = 6'd32;
  localparam int WORDS = 1500;
  localparam int RESETS = 40;

  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  real src_half = 1.11;
  real dst_half = 3.3;
  real dst_half_set[3] = '{3.3, 0.7, 1.7};

  always #(src_half) src_clk = ~src_clk;
  always #(dst_half) dst_clk = ~dst_clk;

  logic src_rst_n = 1'b0;
  logic dst_rst_n = 1'b0;
  logic src_valid = 1'b0;
  logic [WIDTH-1:0] src_data = '0;
  logic src_ready;
  logic dst_valid;
  logic [WIDTH-1:0] dst_data;

  kg_lib_sync_handshake #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .src_clk  (src_clk),
      .src_rst_n(src_rst_n),
      .src_valid(src_valid),
      .src_data (src_data),
      .src_ready(src_ready),
      .dst_clk  (dst_clk),
      .dst_rst_n(dst_rst_n),
      .dst_valid(dst_valid),
      .dst_data (dst_data)
  );

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("%0t FAIL %s", $time, what);
    end
  endfunction

  // channel model: every word taken at the source arrives exactly once and in order, through
  // any reset of one side alone. A reset of both sides at once empties the channel.
  logic [WIDTH-1:0] sent[$];
  int taken = 0;
  int delivered = 0;
  int dropped = 0;
  int src_resets = 0;
  int dst_resets = 0;
  int both_resets = 0;
  int presented_resets = 0;
  int taken_mark;

  always @(posedge src_clk) begin
    if (src_rst_n && src_valid && src_ready) begin
      sent.push_back(src_data);
      taken++;
    end
  end

  always @(posedge dst_clk) begin
    if (dst_rst_n && dst_valid) begin
      if (sent.size() > 0 && dst_data == sent[0]) begin
        void'(sent.pop_front());
        delivered++;
        check(1, "word in order");
      end else begin
        check(0, $sformatf(
              "word %0d lost or repeated: next expected %0d of %0d waiting",
              dst_data,
              sent.size() > 0 ? sent[0] : 0,
              sent.size()
              ));
      end
    end
  end

  always @(src_rst_n or dst_rst_n) begin
    if (!src_rst_n && !dst_rst_n) begin
      dropped += sent.size();
      sent.delete();
    end
  end

  // destination word holds between words and takes its reset value in reset
  logic [WIDTH-1:0] dst_prev;
  always @(posedge dst_clk) begin
    if (dst_rst_n && !dst_valid && dst_data !== dst_prev) check(0, "destination word held");
    dst_prev <= dst_data;
  end

  always @(negedge dst_rst_n) begin
    #0.01 check(dst_data === RESET_VALUE && dst_valid === 1'b0, "destination reset value");
    dst_prev = RESET_VALUE;
  end

  always @(posedge src_clk) begin
    if (!src_rst_n && src_ready === 1'b1) check(0, "source ready in reset");
  end

  // one-cycle valid, and a source that holds its ready until it takes a word
  valid_pulse :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid |=> !dst_valid);

  ready_holds :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
      (src_ready && !src_valid) |=> src_ready);

  task automatic src_ticks(int n);
    repeat (n) @(posedge src_clk);
    #0.1;
  endtask

  // the source offers consecutive words, so that a lost or repeated word never matches, at
  // random times, and holds each until it is taken
  logic [WIDTH-1:0] next_word = '0;

  task automatic traffic(int words, int idle_max);
    int taken_before;
    for (int k = 0; k < words; k++) begin
      src_data  = next_word;
      src_valid = 1'b1;
      taken_before    = taken;
      do src_ticks(1); while (taken == taken_before);
      next_word++;
      src_valid = 1'b0;
      if (idle_max > 0) src_ticks($urandom_range(0, idle_max));
    end
  endtask

  // resets of one side, both sides together or overlapping, at random times off the edges
  task automatic reset_pulse(int which);
    real width;
    width = 0.37 + $urandom_range(0, 60) * 1.3;
    #($urandom_range(0, 997) * 0.0131);
    case (which)
      0: begin
        src_resets++;
        src_rst_n = 1'b0;
        #(width) src_rst_n = 1'b1;
      end
      1: begin
        dst_resets++;
        dst_rst_n = 1'b0;
        #(width) dst_rst_n = 1'b1;
      end
      default: begin
        both_resets++;
        src_rst_n = 1'b0;
        #($urandom_range(0, 40) * 0.7) dst_rst_n = 1'b0;
        #(width) src_rst_n = 1'b1;
        #($urandom_range(0, 40) * 0.9) dst_rst_n = 1'b1;
      end
    endcase
  endtask

  task automatic resets_during_traffic(int count, int single_only);
    for (int k = 0; k < count; k++) begin
      #($urandom_range(20, 400) * 1.0);
      reset_pulse(single_only ? $urandom_range(0, 1) : ($urandom_range(0, 9) < 8 ? $urandom_range(
                  0, 1) : 2));
    end
  endtask

  task automatic drain();
    int t = 0;
    while (sent.size() > 0 && t < 4000) begin
      src_ticks(1);
      t++;
    end
    src_ticks(40);
    check(sent.size() == 0, $sformatf("every word delivered, %0d left", sent.size()));
  endtask

  initial begin
    int base;
    src_ticks(5);
    check(dst_data == RESET_VALUE && !dst_valid, "destination reset value");
    check(src_ready !== 1'b1, "source not ready in reset");
    src_rst_n = 1'b1;
    dst_rst_n = 1'b1;

    // slow destination, then fast destination, back to back and with gaps
    traffic(WORDS / 3, 0);
    drain();
    dst_half = 0.7;
    traffic(WORDS / 3, 3);
    drain();
    dst_half = 1.7;
    traffic(WORDS / 3, 1);
    drain();
    check(taken == delivered, $sformatf("%0d taken, %0d delivered", taken, delivered));

    // resets of one side alone in mid-traffic, at three clock ratios
    foreach (dst_half_set[n]) begin
      dst_half = dst_half_set[n];
      base = delivered;
      fork
        traffic(WORDS / 3, 2);
        resets_during_traffic(RESETS / 3, 1);
      join
      drain();
      check(delivered - base >= WORDS / 3, "traffic resumed after the resets");
    end
    // a destination reset inside the cycle that presents a word, and a source reset right
    // after the edge that takes one
    dst_half = 1.9;
    fork
      traffic(60, 1);
      begin
        for (int k = 0; k < 10; k++) begin
          do begin
            @(posedge dst_clk);
            #0.1;
          end while (dst_valid !== 1'b1 || !dst_rst_n);
          dst_rst_n = 1'b0;
          dst_resets++;
          presented_resets++;
          repeat ($urandom_range(1, 4)) @(posedge dst_clk);
          #0.3 dst_rst_n = 1'b1;
          taken_mark = taken;
          wait (taken != taken_mark);
          #0.05 src_rst_n = 1'b0;
          src_resets++;
          repeat ($urandom_range(1, 4)) @(posedge src_clk);
          #0.3 src_rst_n = 1'b1;
        end
      end
    join
    drain();
    check(dropped == 0, $sformatf("%0d words dropped without a reset of both sides", dropped));
    check(taken == delivered, $sformatf("%0d taken, %0d delivered", taken, delivered));

    // overlapping resets too: only a reset of both sides at once may drop words
    dst_half = 2.3;
    base = delivered;
    fork
      traffic(WORDS / 3, 2);
      resets_during_traffic(RESETS, 0);
    join
    drain();
    check(delivered - base > WORDS / 4, "traffic resumed after overlapping resets");
    check(taken == delivered + dropped, $sformatf(
          "%0d taken, %0d delivered, %0d dropped", taken, delivered, dropped));

    $display(
        "sync_handshake: %0d words, %0d source, %0d destination and %0d joint resets, %0d words dropped by joint resets",
        taken, src_resets, dst_resets, both_resets, dropped);
    check(src_resets > 5 && dst_resets > 5 && presented_resets == 10,
          "resets of each side were applied");
    $display("sync_handshake: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #5ms;
    check(0, "watchdog");
    $display("sync_handshake: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
