module kg_ram_check_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer AW = 8,
    parameter integer SEED = 1
) (
    input wire clk
);

  reg en = 1'b0;
  reg we = 1'b0;
  reg [AW-1:0] addr = '0;
  reg [WIDTH-1:0] wdata = '0;
  wire [WIDTH-1:0] rdata;

  kg_lib_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .AW(AW)
  ) u_dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // reference array; the read word holds through writes and idle cycles
  reg [WIDTH-1:0] model[0:DEPTH-1];
  reg [WIDTH-1:0] expected;
  reg expected_known = 1'b0;
  reg written[0:DEPTH-1];
  integer failures = 0;
  integer checks = 0;
  integer index;

  initial begin
    for (index = 0; index < DEPTH; index = index + 1) written[index] = 1'b0;
  end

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
      if (rdata !== expected) begin
        failures <= failures + 1;
        if (failures < 5) $display("%m: read %h, expected %h", rdata, expected);
      end
    end

    if (en && !we) begin
      expected <= model[addr];
      expected_known <= written[addr];
    end
    if (en && we) begin
      model[addr]   <= wdata;
      written[addr] <= 1'b1;
    end

    en <= ($urandom % 4) != 0;
    we <= ($urandom % 2) != 0;
    addr <= ($urandom % 4 == 0) ? 7 % DEPTH : $urandom % DEPTH;
    wdata <= random_word(0);
  end

  initial begin
    void'($urandom(SEED));
  end

endmodule
