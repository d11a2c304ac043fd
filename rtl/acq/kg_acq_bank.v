module kg_acq_bank #(
    parameter integer WIDTH = 32,
    parameter integer LOG2_MAX = 14
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  size,
    input  wire                  wr_valid,
    input  wire [4*LOG2_MAX-1:0] wr_index,
    input  wire [   4*WIDTH-1:0] wr_data,
    input  wire                  rd_valid,
    input  wire [4*LOG2_MAX-1:0] rd_index,
    output reg  [   4*WIDTH-1:0] rd_data
);

  localparam integer AW = LOG2_MAX - 2;
  localparam integer DEPTH = 1 << AW;
  localparam integer LANES = 4;

  // bank of an index: top two bits xor bottom two bits
  function [1:0] bank_of;
    input [1:0] top_16k;
    input [1:0] top_4k;
    input [1:0] bottom;
    input size_16k;
    begin
      bank_of = (size_16k ? top_16k : top_4k) ^ bottom;
    end
  endfunction

  reg     [      1:0] wr_bank       [0:LANES-1];
  reg     [      1:0] rd_bank       [0:LANES-1];
  reg     [      1:0] rd_bank_q     [0:LANES-1];
  reg     [      1:0] rd_bank_q2    [0:LANES-1];
  reg     [   AW-1:0] bank_rd_addr_q[0:LANES-1];
  reg     [LANES-1:0] bank_rd_en_q;
  reg     [LANES-1:0] bank_wr_en_q;
  reg     [   AW-1:0] bank_wr_addr_q[0:LANES-1];
  reg     [WIDTH-1:0] bank_wr_data_q[0:LANES-1];
  reg     [   AW-1:0] bank_rd_addr  [0:LANES-1];
  reg     [LANES-1:0] bank_rd_en;
  wire    [WIDTH-1:0] bank_rd_data  [0:LANES-1];

  integer             l;
  integer             k;

  // lane to bank steering
  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      wr_bank[l] = bank_of(
        wr_index[l*LOG2_MAX+LOG2_MAX-2+:2],
        wr_index[l*LOG2_MAX+10+:2],
        wr_index[l*LOG2_MAX+:2],
        size
      );
      rd_bank[l] = bank_of(
        rd_index[l*LOG2_MAX+LOG2_MAX-2+:2],
        rd_index[l*LOG2_MAX+10+:2],
        rd_index[l*LOG2_MAX+:2],
        size
      );
    end
    for (k = 0; k < LANES; k = k + 1) begin
      bank_rd_addr[k] = {AW{1'b0}};
      bank_rd_en[k]   = 1'b0;
      for (l = 0; l < LANES; l = l + 1) begin
        if (rd_bank[l] == k[1:0]) begin
          bank_rd_addr[k] = rd_index[l*LOG2_MAX+2+:AW];
          bank_rd_en[k]   = rd_valid;
        end
      end
    end
  end

  // crossbar registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_wr_en_q <= {LANES{1'b0}};
      bank_rd_en_q <= {LANES{1'b0}};
    end else begin
      bank_rd_en_q <= bank_rd_en;
      for (k = 0; k < LANES; k = k + 1) begin
        bank_wr_en_q[k] <= 1'b0;
        for (l = 0; l < LANES; l = l + 1) begin
          if (wr_valid && wr_bank[l] == k[1:0]) begin
            bank_wr_en_q[k] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < LANES; k = k + 1) begin
      bank_rd_addr_q[k] <= bank_rd_addr[k];
      for (l = 0; l < LANES; l = l + 1) begin
        if (wr_valid && wr_bank[l] == k[1:0]) begin
          bank_wr_addr_q[k] <= wr_index[l*LOG2_MAX+2+:AW];
          bank_wr_data_q[k] <= wr_data[l*WIDTH+:WIDTH];
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_bank
      kg_lib_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .AW(AW)
      ) u_ram (
          .clk(clk),
          .wr_en(bank_wr_en_q[g]),
          .wr_addr(bank_wr_addr_q[g]),
          .wr_data(bank_wr_data_q[g]),
          .rd_en(bank_rd_en_q[g]),
          .rd_addr(bank_rd_addr_q[g]),
          .rd_data(bank_rd_data[g])
      );
    end
  endgenerate

  // bank to lane steering of the read data
  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      rd_bank_q[l] <= rd_bank[l];
      rd_bank_q2[l] <= rd_bank_q[l];
      rd_data[l*WIDTH+:WIDTH] <= bank_rd_data[rd_bank_q2[l]];
    end
  end

endmodule
