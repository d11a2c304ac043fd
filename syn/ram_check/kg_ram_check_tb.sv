module kg_ram_check_tb;

  localparam integer CYCLES = 6000;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  integer failures = 0;
  integer checks = 0;

  // shapes of the large build, one of each tile kind and fold, and an uneven depth
  kg_ram_check_1r1w #(
      .WIDTH(32),
      .DEPTH(4096),
      .AW(12),
      .SEED(1)
  ) u_fold (
      .clk(clk)
  );
  kg_ram_check_1r1w #(
      .WIDTH(40),
      .DEPTH(4096),
      .AW(12),
      .SEED(2)
  ) u_wide (
      .clk(clk)
  );
  kg_ram_check_1r1w #(
      .WIDTH(184),
      .DEPTH(2048),
      .AW(11),
      .SEED(3)
  ) u_cols (
      .clk(clk)
  );
  kg_ram_check_1r1w #(
      .WIDTH(184),
      .DEPTH(32),
      .AW(5),
      .SEED(4)
  ) u_narrow (
      .clk(clk)
  );
  kg_ram_check_1r1w #(
      .WIDTH(642),
      .DEPTH(64),
      .AW(6),
      .SEED(5)
  ) u_ctx (
      .clk(clk)
  );
  kg_ram_check_1r1w #(
      .WIDTH(32),
      .DEPTH(256),
      .AW(8),
      .SEED(6)
  ) u_one (
      .clk(clk)
  );
  kg_ram_check_1r1w #(
      .WIDTH(20),
      .DEPTH(1000),
      .AW(10),
      .SEED(7)
  ) u_uneven (
      .clk(clk)
  );
  kg_ram_check_1r1w #(
      .WIDTH(16),
      .DEPTH(64),
      .AW(6),
      .SEED(8)
  ) u_flop (
      .clk(clk)
  );
  kg_ram_check_sp #(
      .WIDTH(128),
      .DEPTH(4096),
      .AW(12),
      .SEED(9)
  ) u_snap (
      .clk(clk)
  );
  kg_ram_check_sp #(
      .WIDTH(40),
      .DEPTH(300),
      .AW(9),
      .SEED(10)
  ) u_small_sp (
      .clk(clk)
  );

  initial begin
    repeat (CYCLES) @(posedge clk);
    #0.5;
    failures = u_fold.failures + u_wide.failures + u_cols.failures + u_narrow.failures +
        u_ctx.failures + u_one.failures + u_uneven.failures + u_flop.failures +
        u_snap.failures + u_small_sp.failures;
    checks = u_fold.checks + u_wide.checks + u_cols.checks + u_narrow.checks + u_ctx.checks +
        u_one.checks + u_uneven.checks + u_flop.checks + u_snap.checks + u_small_sp.checks;
`ifdef SYNTHESIS
    $display("ram_check_macro: %0d passed, %0d failed", checks - failures, failures);
`else
    $display("ram_check_flop: %0d passed, %0d failed", checks - failures, failures);
`endif
    if (failures != 0 || checks < CYCLES) $error("ram check failed");
    $finish;
  end

endmodule
