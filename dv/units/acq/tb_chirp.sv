`timescale 1ns / 1ps

module tb_chirp;

  `include "kg_defs.vh"
  `include "kg_build.vh"

  localparam int LOG2_MAX = KG_FFT_LOG2_MAX;
  localparam int WIPE_W = 14;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

  logic start = 1'b0;
  logic size = 1'b0;
  logic [31:0] coarse = '0;
  logic [LOG2_MAX-1:0] delay = '0;
  logic feed_start;
  logic in_valid = 1'b0;
  logic in_first = 1'b0;
  logic [4*WIPE_W-1:0] in_re = '0;
  logic [4*WIPE_W-1:0] in_im = '0;
  logic active;
  logic fft_in_valid;
  logic fft_in_first;
  logic fft_in_inverse;
  logic [KG_FFT_SCHED_W-1:0] fft_in_sched;
  logic [4*2*KG_FFT_DW-1:0] fft_in_data;
  logic fft_out_valid;
  logic fft_out_first;
  logic fft_out_last;
  logic [4*2*KG_FFT_DW-1:0] fft_out_data;
  logic [4*LOG2_MAX-1:0] fft_out_index;
  logic [KG_FFT_EXP_W-1:0] fft_out_exp;
  logic fft_busy;
  logic done;
  logic flip;
  logic [31:0] fine;

  kg_acq_chirp #(
      .LOG2_MAX(LOG2_MAX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .size(size),
      .lag(2'd0),
      .delay(delay),
      .coarse(coarse),
      .feed_start(feed_start),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_re(in_re),
      .in_im(in_im),
      .in_chips(8'd0),
      .active(active),
      .fft_in_valid(fft_in_valid),
      .fft_in_first(fft_in_first),
      .fft_in_inverse(fft_in_inverse),
      .fft_in_sched(fft_in_sched),
      .fft_in_data(fft_in_data),
      .fft_out_valid(fft_out_valid),
      .fft_out_first(fft_out_first),
      .fft_out_last(fft_out_last),
      .fft_out_data(fft_out_data),
      .fft_out_index(fft_out_index),
      .done(done),
      .flip(flip),
      .fine(fine)
  );

  kg_fft_engine #(
      .LOG2_MAX(LOG2_MAX)
  ) u_fft (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(fft_in_valid),
      .in_first(fft_in_first),
      .in_size(1'b0),
      .in_inverse(fft_in_inverse),
      .in_sched(fft_in_sched),
      .in_data(fft_in_data),
      .flush(1'b0),
      .out_valid(fft_out_valid),
      .out_first(fft_out_first),
      .out_last(fft_out_last),
      .out_data(fft_out_data),
      .out_index(fft_out_index),
      .out_exp(fft_out_exp),
      .busy(fft_busy)
  );

  int passed = 0;
  int failed = 0;
  int result_file;
  string label = "none";

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s (time %0t)", what, $time);
    end
  endtask

  // chirp outputs and block exponents
  always @(posedge clk) begin
    if (rst_n && dut.u_peak.v1) begin
      $fwrite(result_file, "z %s %0d %0d %0d\n", label, dut.u_peak.j1, $signed(dut.u_peak.re1),
              $signed(dut.u_peak.im1));
    end
    if (rst_n && fft_out_valid && fft_out_first) begin
      $fwrite(result_file, "exp %s %0d\n", label, fft_out_exp);
    end
  end

  // segment sums and alternates at the start of the flip test, the stored phase steps w_s at
  // its end, and the steps t_s along and q_s across each reference as each is formed
  always @(posedge clk) begin
    if (rst_n && dut.flip_start) begin
      for (int m = 0; m < dut.seg_count; m++) begin
        $fwrite(result_file, "c %s %0d %0d %0d\n", label, m, $signed(dut.u_front.seg_re[m]),
                $signed(dut.u_front.seg_im[m]));
      end
      for (int m = 0; m + 1 < dut.seg_count; m++) begin
        $fwrite(result_file, "v %s %0d %0d %0d\n", label, m + 1, $signed(dut.u_front.alt_re[m]),
                $signed(dut.u_front.alt_im[m]));
      end
    end
    if (rst_n && dut.u_flip.done) begin
      for (int m = 1; m < dut.u_flip.seg_count; m++) begin
        $fwrite(result_file, "w %s %0d %0d %0d\n", label, m, $signed(dut.u_flip.w_re[m]),
                $signed(dut.u_flip.w_im[m]));
      end
    end
    if (rst_n && dut.u_flip.state == 3'd3 && dut.u_flip.term == 5'd21) begin
      $fwrite(result_file, "t %s %0d %0d %0d\n", label, dut.u_flip.item, dut.u_flip.test,
              dut.u_flip.across);
    end
  end

  // The sum behind each decimated sample enters as 64 or 256 wiped samples. The first cut of
  // them share the head sum evenly and the rest the tail sum; the chips are all zero, so
  // nothing is despread.
  int head_re[$];
  int head_im[$];
  int tail_re[$];
  int tail_im[$];
  int cut[$];

  function automatic int share(int value, int parts, int index);
    int base = (value >= 0) ? value / parts : -((-value + parts - 1) / parts);
    int rest = value - base * parts;
    return base + ((index < rest) ? 1 : 0);
  endfunction

  task automatic stream(input int per_sample);
    int beats = per_sample / 4;
    for (int n = 0; n < cut.size(); n++) begin
      for (int b = 0; b < beats; b++) begin
        @(posedge clk);
        in_valid <= 1'b1;
        in_first <= (n == 0 && b == 0);
        for (int l = 0; l < 4; l++) begin
          int j = 4 * b + l;
          if (j < cut[n]) begin
            in_re[l*WIPE_W+:WIPE_W] <= share(head_re[n], cut[n], j);
            in_im[l*WIPE_W+:WIPE_W] <= share(head_im[n], cut[n], j);
          end else begin
            in_re[l*WIPE_W+:WIPE_W] <= share(tail_re[n], per_sample - cut[n], j - cut[n]);
            in_im[l*WIPE_W+:WIPE_W] <= share(tail_im[n], per_sample - cut[n], j - cut[n]);
          end
        end
      end
    end
    @(posedge clk);
    in_valid <= 1'b0;
    in_first <= 1'b0;
  endtask

  initial begin
    string cases_file;
    string out_file;
    string name;
    int list;
    int rate;
    int count;
    int coarse_value;
    int delay_value;
    int re;
    int im;
    int re2;
    int im2;
    int cut_value;
    int cycles;
    if (!$value$plusargs("cases=%s", cases_file)) $fatal(1, "no +cases");
    if (!$value$plusargs("out=%s", out_file)) $fatal(1, "no +out");
    list = $fopen(cases_file, "r");
    if (list == 0) $fatal(1, "no case list");
    result_file = $fopen(out_file, "w");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    while ($fscanf(
        list, "%s %d %d %d %d", name, rate, count, coarse_value, delay_value
    ) == 5) begin
      head_re.delete();
      head_im.delete();
      tail_re.delete();
      tail_im.delete();
      cut.delete();
      for (int n = 0; n < count; n++) begin
        if ($fscanf(list, "%d %d %d %d %d", re, im, re2, im2, cut_value) != 5) begin
          $fatal(1, "short case %s", name);
        end
        head_re.push_back(re);
        head_im.push_back(im);
        tail_re.push_back(re2);
        tail_im.push_back(im2);
        cut.push_back(cut_value);
      end
      label = name;
      size   <= rate[0];
      coarse <= coarse_value;
      delay  <= delay_value[LOG2_MAX-1:0];
      @(posedge clk);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      cycles = 1;
      fork
        begin
          @(posedge clk iff feed_start);
          stream(rate ? 256 : 64);
        end
        begin
          while (!done && cycles < 200000) begin
            @(posedge clk);
            cycles++;
          end
        end
      join
      check(done, $sformatf("%s: chirp stage done within %0d cycles", name, cycles));
      check(!active, {name, ": engine released"});
      $fwrite(result_file, "result %s %08x %0d %0d\n", name, fine, flip, cycles);
      repeat (10) @(posedge clk);
    end
    $fclose(list);
    $fclose(result_file);
    $display("acq_chirp_tb: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #20ms;
    $display("acq_chirp_tb: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "time-out");
  end

endmodule
