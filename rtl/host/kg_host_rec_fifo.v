module kg_host_rec_fifo #(
    parameter integer WIDTH = 512,
    parameter integer DEPTH_LOG2 = 3
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop,
    input  wire             pop_read,
    output wire [WIDTH-1:0] read_data,
    output wire             empty,
    output wire             full
);

  localparam integer DEPTH = 1 << DEPTH_LOG2;
  localparam integer PTR_W = DEPTH_LOG2 + 1;

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;

  assign empty = (wr_ptr_q == rd_ptr_q);
  assign full = (wr_ptr_q[DEPTH_LOG2-1:0] == rd_ptr_q[DEPTH_LOG2-1:0]) &
      (wr_ptr_q[DEPTH_LOG2] != rd_ptr_q[DEPTH_LOG2]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // the read data holds until the next read, and the record streams out of it
  kg_lib_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .AW(DEPTH_LOG2)
  ) u_ram (
      .clk(clk),
      .wr_en(push),
      .wr_addr(wr_ptr_q[DEPTH_LOG2-1:0]),
      .wr_data(push_data),
      .rd_en(pop & pop_read),
      .rd_addr(rd_ptr_q[DEPTH_LOG2-1:0]),
      .rd_data(read_data)
  );

endmodule
