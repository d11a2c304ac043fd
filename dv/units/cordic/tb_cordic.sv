`timescale 1ns / 1ps

module tb_cordic;

  localparam integer DW = 24;
  localparam integer ITER = 20;
  localparam integer TW = 8;
  localparam real TURN = 4294967296.0;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg in_valid = 1'b0;
  reg in_rotate = 1'b0;
  reg [DW-1:0] in_x = {DW{1'b0}};
  reg [DW-1:0] in_y = {DW{1'b0}};
  reg [31:0] in_angle = 32'd0;
  reg [TW-1:0] in_tag = {TW{1'b0}};
  wire out_valid;
  wire [DW-1:0] out_x;
  wire [DW-1:0] out_y;
  wire [31:0] out_angle;
  wire [TW-1:0] out_tag;

  always #1 clk = ~clk;

  kg_lib_cordic #(
      .DW  (DW),
      .ITER(ITER),
      .TW  (TW)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_rotate(in_rotate),
      .in_x(in_x),
      .in_y(in_y),
      .in_angle(in_angle),
      .in_tag(in_tag),
      .out_valid(out_valid),
      .out_x(out_x),
      .out_y(out_y),
      .out_angle(out_angle),
      .out_tag(out_tag)
  );

  string test_name;
  string folder;
  integer stim_file;
  integer expect_file;
  integer passed = 0;
  integer failed = 0;
  integer exact_fails = 0;
  integer bound_fails = 0;
  integer results = 0;
  integer cycles = 0;
  bit stim_done = 1'b0;
  real worst_xy = 0.0;
  real worst_angle = 0.0;

  // expected result
  reg [TW-1:0] e_tag;
  reg [DW-1:0] e_x;
  reg [DW-1:0] e_y;
  reg [31:0] e_angle;
  real ideal_x;
  real ideal_y;
  real ideal_angle;
  real bound_xy;
  real bound_angle;
  integer check_angle;

  function automatic bit read_expected();
    integer count;
    count = $fscanf(
        expect_file,
        "%h %h %h %h %f %f %f %f %f %d\n",
        e_tag,
        e_x,
        e_y,
        e_angle,
        ideal_x,
        ideal_y,
        ideal_angle,
        bound_xy,
        bound_angle,
        check_angle
    );
    return count == 10;
  endfunction

  function automatic real abs_real(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  // angle distance modulo a turn
  function automatic real angle_error(input [31:0] angle, input real ideal);
    real difference;
    difference = angle - ideal;
    while (difference > TURN / 2.0) difference = difference - TURN;
    while (difference < -TURN / 2.0) difference = difference + TURN;
    return abs_real(difference);
  endfunction

  // stimulus, one line a cycle, applied away from the clock edge
  reg [3:0] s_reset;
  reg [3:0] s_valid;
  reg [3:0] s_rotate;
  reg [DW-1:0] s_x;
  reg [DW-1:0] s_y;
  reg [31:0] s_angle;
  reg [TW-1:0] s_tag;

  initial begin
    integer count;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cordic";
    if (!$value$plusargs("dir=%s", folder)) folder = ".";
    stim_file   = $fopen({folder, "/stim.hex"}, "r");
    expect_file = $fopen({folder, "/expect.txt"}, "r");
    if (stim_file == 0 || expect_file == 0) begin
      $display("%s: cannot open the files in %s", test_name, folder);
      $display("%s: 0 passed, 1 failed", test_name);
      $fatal(1);
    end
    while (!stim_done) begin
      @(negedge clk);
      count = $fscanf(stim_file, "%h %h %h %h %h %h %h\n", s_reset, s_valid, s_rotate, s_x, s_y,
                      s_angle, s_tag);
      if (count != 7) begin
        stim_done = 1'b1;
        rst_n = 1'b1;
        in_valid = 1'b0;
      end else begin
        rst_n = !s_reset[0];
        in_valid = s_valid[0];
        in_rotate = s_rotate[0];
        in_x = s_x;
        in_y = s_y;
        in_angle = s_angle;
        in_tag = s_tag;
      end
    end
  end

  // clock edge of every operation taken, by tag
  integer edges = 0;
  integer issue_edge[0:(1<<TW)-1];

  always @(posedge clk) begin
    edges = edges + 1;
    if (rst_n && in_valid) issue_edge[in_tag] = edges;
  end

  // results against the model, bit for bit and within the bounds of the exact result
  always @(negedge clk) begin
    cycles = cycles + 1;
    if (rst_n && out_valid) begin
      real error_x;
      real error_y;
      real error_angle;
      results = results + 1;
      if (!read_expected()) begin
        failed = failed + 1;
        if (failed < 10) $display("%s: unexpected result at cycle %0d", test_name, cycles);
      end else begin
        if (out_tag === e_tag && out_x === e_x && out_y === e_y && out_angle === e_angle) begin
          passed = passed + 1;
        end else begin
          failed = failed + 1;
          exact_fails = exact_fails + 1;
          if (exact_fails < 10) begin
            $display("%s: result %0d tag %h x %h y %h angle %h, model tag %h x %h y %h angle %h",
                     test_name, results, out_tag, out_x, out_y, out_angle, e_tag, e_x, e_y,
                     e_angle);
          end
        end
        error_x = abs_real($signed(out_x) - ideal_x);
        error_y = abs_real($signed(out_y) - ideal_y);
        error_angle = (check_angle != 0) ? angle_error(out_angle, ideal_angle) : 0.0;
        if (error_x / bound_xy > worst_xy) worst_xy = error_x / bound_xy;
        if (error_y / bound_xy > worst_xy) worst_xy = error_y / bound_xy;
        if (error_angle / bound_angle > worst_angle) worst_angle = error_angle / bound_angle;
        if (edges - issue_edge[out_tag] == ITER) begin
          passed = passed + 1;
        end else begin
          failed = failed + 1;
          $display("%s: result %0d after %0d cycles, %0d expected", test_name, results,
                   edges - issue_edge[out_tag] + 1, ITER + 1);
        end
        if (error_x <= bound_xy && error_y <= bound_xy && error_angle <= bound_angle) begin
          passed = passed + 1;
        end else begin
          failed = failed + 1;
          bound_fails = bound_fails + 1;
          if (bound_fails < 10) begin
            $display(
                "%s: result %0d off the exact one by x %0.1f y %0.1f angle %0.1f (bounds %0.1f, %0.1f)",
                test_name, results, error_x, error_y, error_angle, bound_xy, bound_angle);
          end
        end
      end
    end
  end

  // end of run: every expected result seen
  initial begin
    integer left;
    wait (stim_done);
    repeat (ITER + 10) @(negedge clk);
    left = 0;
    while (read_expected()) left = left + 1;
    if (left != 0) begin
      $display("%s: %0d expected results never came", test_name, left);
      failed = failed + left;
    end
    if (results == 0) begin
      $display("%s: no result", test_name);
      failed = failed + 1;
    end
    $display("%s: %0d results, largest error %0.3f of the x and y bound, %0.3f of the angle bound",
             test_name, results, worst_xy, worst_angle);
    $display("%s: %0d passed, %0d failed", test_name, passed, failed);
    $finish;
  end

endmodule
