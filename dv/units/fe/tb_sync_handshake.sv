`timescale 1ns / 1ps

module tb_sync_handshake;

  localparam int WIDTH = 6;
  localparam logic [WIDTH-1:0] RESET_VALUE = 6'd32;
  localparam int WORDS = 3000;

  logic src_clk = 1'b0;
  logic dst_clk = 1'b0;
  real  src_half = 1.11;
  real  dst_half = 3.3;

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

  // the channel model: every word taken at the source arrives once, in order. Around a reset
  // of either side the last word taken may arrive once more, and the word in flight and
  // words taken while the reset is asserted may be lost: a destination reset clears the
  // acknowledge, which the source can take for the acknowledge of a word it has just sent.
  logic [WIDTH-1:0] sent[$];
  logic [WIDTH-1:0] in_flight[$];
  bit lossy = 0;
  int lost = 0;
  logic [WIDTH-1:0] last_taken;
  bit any_taken = 0;
  bit repeat_allowed = 0;
  int taken = 0;
  int delivered = 0;
  int repeats = 0;

  always @(posedge src_clk) begin
    if (src_rst_n && src_valid && src_ready) begin
      if (lossy) in_flight.push_back(src_data);
      else sent.push_back(src_data);
      last_taken = src_data;
      any_taken  = 1;
      taken++;
    end
  end

  always @(posedge dst_clk) begin
    if (dst_rst_n && dst_valid) begin
      if (in_flight.size() > 0 && dst_data == in_flight[0]) begin
        void'(in_flight.pop_front());
        delivered++;
        check(1, "word in flight at the source reset");
      end else if (sent.size() > 0 && dst_data == sent[0]) begin
        lost += in_flight.size();
        in_flight.delete();
        void'(sent.pop_front());
        delivered++;
        check(1, "word in order");
      end else if (repeat_allowed && any_taken && dst_data == last_taken) begin
        repeats++;
        repeat_allowed = 0;
        check(1, "repeat of the last word after a reset");
      end else begin
        check(0, $sformatf(
              "unexpected word %0d, next expected %0d of %0d waiting",
              dst_data,
              sent.size() > 0 ? sent[0] : 0,
              sent.size()
              ));
      end
    end
  end

  // destination output holds between words
  logic [WIDTH-1:0] dst_prev;
  always @(posedge dst_clk) begin
    if (dst_rst_n && !dst_valid && dst_data !== dst_prev) check(0, "destination word held");
    dst_prev <= dst_data;
  end

  task automatic src_ticks(int n);
    repeat (n) @(posedge src_clk);
    #0.1;
  endtask

  // the source offers a new random word at random times and holds it until it is taken
  task automatic traffic(int words, int idle_max);
    for (int k = 0; k < words; k++) begin
      src_data  = WIDTH'($urandom);
      src_valid = 1'b1;
      do src_ticks(1); while (!(src_ready === 1'b1) || !src_rst_n);
      src_ticks(0);
      src_valid = 1'b0;
      if (idle_max > 0) src_ticks($urandom_range(0, idle_max));
    end
  endtask

  task automatic drain();
    int t = 0;
    while (sent.size() > 0 && t < 2000) begin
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
    src_ticks(1);
    check(src_ready !== 1'b1, "source waits after its reset");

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

    // a source reset in mid-traffic
    fork
      traffic(200, 2);
      begin
        src_ticks(300);
        repeat_allowed = 1;
        check(sent.size() <= 1, "at most one word in flight");
        in_flight = sent;
        sent.delete();
        lossy = 1;
        src_rst_n = 1'b0;
        src_ticks(3);
        src_rst_n = 1'b1;
        src_ticks(4);
        lossy = 0;
      end
    join
    drain();

    // a destination reset in mid-traffic
    base = delivered;
    fork
      traffic(200, 2);
      begin
        src_ticks(250);
        repeat_allowed = 1;
        @(posedge dst_clk);
        #0.1 check(sent.size() <= 1, "at most one word in flight");
        in_flight = sent;
        sent.delete();
        lossy = 1;
        dst_rst_n = 1'b0;
        @(posedge dst_clk);
        #0.1 check(dst_data == RESET_VALUE && !dst_valid, "destination reset in traffic");
        repeat (2) @(posedge dst_clk);
        #0.1 dst_rst_n = 1'b1;
        src_ticks(4);
        lossy = 0;
      end
    join
    drain();
    check(delivered - base > 150, "traffic resumed after the destination reset");

    $display("sync_handshake: %0d words lost around the two resets", lost);
    check(lost <= 6, $sformatf("%0d words lost around the two resets", lost));
    $display("sync_handshake: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2ms;
    check(0, "watchdog");
    $display("sync_handshake: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
