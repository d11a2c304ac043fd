`timescale 1ns / 1ps

module tb_fft;

  parameter integer LOG2_MAX = 14;
  parameter integer MAX_CYCLES = 200000;
  parameter integer LATENCY = 4155;

  localparam integer LANES = 4;
  localparam integer BEAT_W = LANES * 44;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg in_valid = 1'b0;
  reg in_first = 1'b0;
  reg in_size = 1'b0;
  reg in_inverse = 1'b0;
  reg [13:0] in_sched = 14'd0;
  reg [BEAT_W-1:0] in_data = {BEAT_W{1'b0}};
  reg flush = 1'b0;
  wire out_valid;
  wire out_first;
  wire out_last;
  wire [BEAT_W-1:0] out_data;
  wire [LANES*LOG2_MAX-1:0] out_index;
  wire [5:0] out_exp;
  wire busy;

  always #1 clk = ~clk;

  kg_fft_engine #(
      .LOG2_MAX(LOG2_MAX)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_size(in_size),
      .in_inverse(in_inverse),
      .in_sched(in_sched),
      .in_data(in_data),
      .flush(flush),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_last(out_last),
      .out_data(out_data),
      .out_index(out_index),
      .out_exp(out_exp),
      .busy(busy)
  );

  string test_name;
  string folder;
  integer stim_file;
  integer expect_file;
  integer out_file;
  integer passed = 0;
  integer failed = 0;
  integer cycles = 0;
  integer expected_left = 0;
  bit stim_done = 1'b0;

  // expected beat
  reg [3:0] exp_first;
  reg [3:0] exp_last;
  reg [7:0] exp_exponent;
  reg [15:0] exp_index[0:LANES-1];
  reg [BEAT_W-1:0] exp_data;

  function automatic bit read_expected();
    integer count;
    count = $fscanf(
        expect_file,
        "%h %h %h %h %h %h %h %h\n",
        exp_first,
        exp_last,
        exp_exponent,
        exp_index[0],
        exp_index[1],
        exp_index[2],
        exp_index[3],
        exp_data
    );
    return count == 8;
  endfunction

  // stimulus, one line a cycle, applied away from the clock edge
  reg [3:0] s_reset;
  reg [3:0] s_valid;
  reg [3:0] s_first;
  reg [3:0] s_size;
  reg [3:0] s_inverse;
  reg [3:0] s_flush;
  reg [15:0] s_sched;
  reg [BEAT_W-1:0] s_data;

  initial begin
    integer count;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fft";
    if (!$value$plusargs("dir=%s", folder)) folder = ".";
    stim_file = $fopen({folder, "/stim.hex"}, "r");
    expect_file = $fopen({folder, "/expect.hex"}, "r");
    out_file = $fopen({folder, "/out.hex"}, "w");
    if (stim_file == 0 || expect_file == 0 || out_file == 0) begin
      $display("%s: cannot open the files in %s", test_name, folder);
      $display("%s: 0 passed, 1 failed", test_name);
      $fatal(1);
    end
    while (!stim_done) begin
      @(negedge clk);
      count = $fscanf(
          stim_file,
          "%h %h %h %h %h %h %h %h\n",
          s_reset,
          s_valid,
          s_first,
          s_size,
          s_inverse,
          s_flush,
          s_sched,
          s_data
      );
      if (count != 8) begin
        stim_done = 1'b1;
        rst_n = 1'b1;
        in_valid = 1'b0;
        in_first = 1'b0;
        flush = 1'b0;
      end else begin
        rst_n = !s_reset[0];
        in_valid = s_valid[0];
        in_first = s_first[0];
        in_size = s_size[0];
        in_inverse = s_inverse[0];
        flush = s_flush[0];
        in_sched = s_sched[13:0];
        in_data = s_valid[0] ? s_data : {BEAT_W{1'bx}};
      end
    end
  end

  // output beats against the model
  always @(negedge clk) begin
    cycles = cycles + 1;
    if (rst_n && out_valid) begin
      integer lane;
      bit match;
      $fwrite(out_file, "%h %h %02h", out_first, out_last, out_exp);
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        $fwrite(out_file, " %04h", out_index[lane*LOG2_MAX+:LOG2_MAX]);
      end
      $fwrite(out_file, " %h\n", out_data);
      if (!read_expected()) begin
        failed = failed + 1;
        if (failed < 10) $display("%s: unexpected output beat at cycle %0d", test_name, cycles);
      end else begin
        match = (out_first == exp_first[0]) && (out_last == exp_last[0]) &&
            (out_exp == exp_exponent[5:0]) && (out_data === exp_data);
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          match = match && (out_index[lane*LOG2_MAX+:LOG2_MAX] == exp_index[lane][LOG2_MAX-1:0]);
        end
        if (match) begin
          passed = passed + 1;
        end else begin
          failed = failed + 1;
          if (failed < 10) begin
            $display("%s: beat mismatch at cycle %0d: got %h %h %h %h data %h", test_name, cycles,
                     out_first, out_last, out_exp, out_index, out_data);
            $display("%s:                     expected %h %h %h %h %h %h %h data %h", test_name,
                     exp_first, exp_last, exp_exponent, exp_index[0], exp_index[1], exp_index[2],
                     exp_index[3], exp_data);
          end
        end
      end
    end
  end

  // cycles from the first input beat to the first output beat of the first transform, which
  // the scenarios feed without gaps
  integer edges = 0;
  integer first_in_edge = -1;
  bit latency_checked = 1'b0;

  always @(posedge clk) begin
    edges = edges + 1;
    if (!rst_n) begin
      first_in_edge = -1;
    end else begin
      if (in_valid && in_first && first_in_edge < 0) first_in_edge = edges;
      if (out_valid && out_first && !latency_checked && first_in_edge >= 0) begin
        latency_checked = 1'b1;
        if (edges - first_in_edge == LATENCY) begin
          passed = passed + 1;
        end else begin
          failed = failed + 1;
          $display("%s: latency %0d cycles, %0d expected", test_name, edges - first_in_edge,
                   LATENCY);
        end
      end
    end
  end

  // end of run: every expected beat seen and the engine idle
  initial begin
    wait (stim_done);
    while (busy && cycles < MAX_CYCLES) @(negedge clk);
    repeat (10) @(negedge clk);
    while (read_expected()) begin
      expected_left = expected_left + 1;
    end
    if (expected_left != 0) begin
      $display("%s: %0d expected output beats never came", test_name, expected_left);
      failed = failed + expected_left;
    end
    if (busy) begin
      $display("%s: engine still busy after %0d cycles", test_name, cycles);
      failed = failed + 1;
    end
    if (!latency_checked) begin
      $display("%s: no output beat to measure the latency", test_name);
      failed = failed + 1;
    end
    $fclose(out_file);
    $display("%s: %0d cycles", test_name, cycles);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    $finish;
  end

endmodule
