module ram_bound_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer AW = 8,
    parameter integer SEED = 1
) (
    input  wire clk,
    output reg  done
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
    if (rd_data !== expected) begin
      failures++;
      if (failures <= 5) $display("%m: %s word %h, expected %h", what, rd_data, expected);
    end
  endtask

  // every word from the last down, then the last word held through idle cycles and a write
  initial begin
    done = 1'b0;
    @(negedge clk);
    for (int address = 0; address < DEPTH; address++) begin
      wr_en   = 1'b1;
      wr_addr = AW'(address);
      wr_data = word(address, 0);
      @(negedge clk);
    end
    wr_en = 1'b0;

    for (int address = DEPTH - 1; address >= 0; address--) begin
      rd_en   = 1'b1;
      rd_addr = AW'(address);
      @(negedge clk);
      expect_word(word(address, 0), "read");
    end

    rd_en   = 1'b1;
    rd_addr = AW'(DEPTH - 1);
    @(negedge clk);
    rd_en   = 1'b0;
    rd_addr = '0;
    wr_en   = 1'b1;
    wr_addr = AW'(DEPTH - 1);
    wr_data = word(DEPTH - 1, 1);
    @(negedge clk);
    wr_en = 1'b0;
    repeat (3) begin
      expect_word(word(DEPTH - 1, 0), "held");
      @(negedge clk);
    end
    rd_en   = 1'b1;
    rd_addr = AW'(DEPTH - 1);
    @(negedge clk);
    rd_en = 1'b0;
    expect_word(word(DEPTH - 1, 1), "rewritten");
    done = 1'b1;
  end

endmodule
