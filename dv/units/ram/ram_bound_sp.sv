module ram_bound_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer AW = 8,
    parameter integer SEED = 1
) (
    input  wire clk,
    output reg  done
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

  integer failures = 0;
  integer checks = 0;

  localparam integer PARTS = (WIDTH + 31) / 32;

  function automatic [WIDTH-1:0] word(input integer address, input integer pass);
    logic [PARTS*32-1:0] parts;
    for (int part = 0; part < PARTS; part++) begin
      parts[part*32+:32] = 32'(address * 32'h9E3779B1) ^ 32'(part * 32'h85EBCA6B) ^
          32'(SEED * 32'hC2B2AE35) ^ 32'(pass * 32'h27D4EB2F);
    end
    return parts[WIDTH-1:0];
  endfunction

  task automatic expect_word(input [WIDTH-1:0] expected, input string what);
    checks++;
    if (rdata !== expected) begin
      failures++;
      if (failures <= 5) $display("%m: %s word %h, expected %h", what, rdata, expected);
    end
  endtask

  // every word from the last down, then the last word held through idle cycles and a write
  initial begin
    done = 1'b0;
    @(negedge clk);
    for (int address = 0; address < DEPTH; address++) begin
      en = 1'b1;
      we = 1'b1;
      addr = AW'(address);
      wdata = word(address, 0);
      @(negedge clk);
    end

    we = 1'b0;
    for (int address = DEPTH - 1; address >= 0; address--) begin
      addr = AW'(address);
      @(negedge clk);
      expect_word(word(address, 0), "read");
    end

    addr = AW'(DEPTH - 1);
    @(negedge clk);
    we = 1'b1;
    wdata = word(DEPTH - 1, 1);
    @(negedge clk);
    en = 1'b0;
    we = 1'b0;
    repeat (3) begin
      expect_word(word(DEPTH - 1, 0), "held");
      @(negedge clk);
    end
    en = 1'b1;
    @(negedge clk);
    en = 1'b0;
    expect_word(word(DEPTH - 1, 1), "rewritten");
    done = 1'b1;
  end

endmodule
