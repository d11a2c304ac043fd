module tb_ram_bound;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  // three banks with a spare select value, one bank of two lanes, one bank and lane of four
  // columns, an array shallower than its tile, and the same for the one-port wrapper
  wire [7:0] done;

  ram_bound_1r1w #(
      .WIDTH(32),
      .DEPTH(768),
      .AW(10),
      .SEED(1)
  ) u_three_banks (
      .clk (clk),
      .done(done[0])
  );
  ram_bound_1r1w #(
      .WIDTH(32),
      .DEPTH(256),
      .AW(8),
      .SEED(2)
  ) u_two_lanes (
      .clk (clk),
      .done(done[1])
  );
  ram_bound_1r1w #(
      .WIDTH(184),
      .DEPTH(32),
      .AW(5),
      .SEED(3)
  ) u_one_lane (
      .clk (clk),
      .done(done[2])
  );
  ram_bound_1r1w #(
      .WIDTH(300),
      .DEPTH(16),
      .AW(4),
      .SEED(7)
  ) u_shallow (
      .clk (clk),
      .done(done[6])
  );
  ram_bound_sp #(
      .WIDTH(40),
      .DEPTH(768),
      .AW(10),
      .SEED(4)
  ) u_sp_three_banks (
      .clk (clk),
      .done(done[3])
  );
  ram_bound_sp #(
      .WIDTH(40),
      .DEPTH(300),
      .AW(9),
      .SEED(5)
  ) u_sp_two_banks (
      .clk (clk),
      .done(done[4])
  );
  ram_bound_sp #(
      .WIDTH(32),
      .DEPTH(256),
      .AW(8),
      .SEED(6)
  ) u_sp_one_bank (
      .clk (clk),
      .done(done[5])
  );
  ram_bound_sp #(
      .WIDTH(64),
      .DEPTH(100),
      .AW(7),
      .SEED(8)
  ) u_sp_shallow (
      .clk (clk),
      .done(done[7])
  );

  integer failures;
  integer checks;

  initial begin
    fork
      wait (&done);
      begin
        repeat (10000) @(posedge clk);
        $error("tb_ram_bound: cycle watchdog");
      end
    join_any
    failures = u_three_banks.failures + u_two_lanes.failures + u_one_lane.failures +
        u_shallow.failures + u_sp_three_banks.failures + u_sp_two_banks.failures +
        u_sp_one_bank.failures + u_sp_shallow.failures;
    checks = u_three_banks.checks + u_two_lanes.checks + u_one_lane.checks +
        u_shallow.checks + u_sp_three_banks.checks + u_sp_two_banks.checks +
        u_sp_one_bank.checks + u_sp_shallow.checks;
`ifdef SYNTHESIS
    $display("tb_ram_bound macro: %0d passed, %0d failed", checks - failures, failures);
`else
    $display("tb_ram_bound flop: %0d passed, %0d failed", checks - failures, failures);
`endif
    if (failures != 0 || !(&done)) $error("tb_ram_bound failed");
    $finish;
  end

endmodule
