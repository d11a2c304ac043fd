module kg_ram_check_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer AW = 8,
    parameter integer SEED = 1
) (
    input wire clk
);

  reg wr_en = 1'b0;
  reg [AW-1:0] wr_addr = '0;
  reg [WIDTH-1:0] wr_data = '0;
  reg rd_en = 1'b0;
  reg [AW-1:0] rd_addr = '0;
  wire [WIDTH-1:0] rd_data;

  kg_lib_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .AW(AW)
  ) u_dut (
      .clk(clk),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // reference array and expected read word
  reg [WIDTH-1:0] model[0:DEPTH-1];
  reg [WIDTH-1:0] expected;
  reg expected_known = 1'b0;
  reg written[0:DEPTH-1];
  integer failures = 0;
  integer checks = 0;
  integer seed = SEED;
  integer index;

  initial begin
    for (index = 0; index < DEPTH; index = index + 1) written[index] = 1'b0;
  end

  function [AW-1:0] pick_addr;
    input integer near;
    begin
      // a quarter of the accesses go to a few hot words, so reads meet writes often
      if ($urandom % 4 == 0) pick_addr = near % DEPTH;
      else pick_addr = $urandom % DEPTH;
    end
  endfunction

  function [WIDTH-1:0] random_word;
    input integer unused;
    integer part;
    begin
      random_word = '0;
      for (part = 0; part < WIDTH; part = part + 32) random_word = (random_word << 32) | $urandom;
    end
  endfunction

  always @(posedge clk) begin
    if (expected_known) begin
      checks <= checks + 1;
      if (rd_data !== expected) begin
        failures <= failures + 1;
        if (failures < 5) $display("%m: read %h, expected %h", rd_data, expected);
      end
    end

    if (rd_en && written[rd_addr]) begin
      expected <= model[rd_addr];
      expected_known <= 1'b1;
    end else if (rd_en) begin
      expected_known <= 1'b0;
    end
    if (wr_en) begin
      model[wr_addr]   <= wr_data;
      written[wr_addr] <= 1'b1;
    end

    wr_en   <= ($urandom % 3) != 0;
    wr_addr <= pick_addr($urandom % 3);
    wr_data <= random_word(0);
    rd_en   <= ($urandom % 2) != 0;
    rd_addr <= pick_addr($urandom % 3);
  end

  initial begin
    void'($urandom(SEED));
  end

endmodule
