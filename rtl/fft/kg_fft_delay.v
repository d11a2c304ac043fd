module kg_fft_delay #(
    parameter integer WIDTH = 8,
    parameter integer DELAY = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             ce,
    input  wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] dout
);

  generate
    if (DELAY < 4) begin : g_shift
      reg [WIDTH-1:0] shift_q[0:DELAY-1];
      integer i;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (i = 0; i < DELAY; i = i + 1) begin
            shift_q[i] <= {WIDTH{1'b0}};
          end
        end else if (ce) begin
          shift_q[0] <= din;
          for (i = 1; i < DELAY; i = i + 1) begin
            shift_q[i] <= shift_q[i-1];
          end
        end
      end

      assign dout = shift_q[DELAY-1];
    end else begin : g_ram
      localparam integer AW = $clog2(DELAY - 1);
      localparam integer DEPTH = 1 << AW;
      localparam integer READ_BACK = DELAY - 2;
      localparam integer RD_START = DEPTH - READ_BACK;
      // the write side runs a tick behind through its input register
      localparam integer WR_START = DEPTH - 1;

      // The pointers that address the memory are copies of the counters, kept apart from them
      // and from the pointers of the other stages, which count alike. The counters then do not
      // read back through the wide address nets, and each pointer drives its own memory. A
      // pointer holds by taking its counter, which equals it, so it never reads itself back
      // either.
      (* keep *) reg [AW-1:0] wr_count;
      (* keep *) reg [AW-1:0] rd_count;
      (* keep *) reg [AW-1:0] wr_addr;
      (* keep *) reg [AW-1:0] rd_addr;
      wire [AW-1:0] wr_count_next = wr_count + 1'b1;
      wire [AW-1:0] rd_count_next = rd_count + 1'b1;
      wire [WIDTH-1:0] ram_data;
      reg [WIDTH-1:0] in_q;
      reg [WIDTH-1:0] out_q;

      // the word in from the butterfly is registered before the memory, which then writes it
      // a tick later at the address it would have had without the register
      always @(posedge clk) begin
        if (ce) begin
          in_q <= din;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_count <= WR_START[AW-1:0];
          rd_count <= RD_START[AW-1:0];
          wr_addr  <= WR_START[AW-1:0];
          rd_addr  <= RD_START[AW-1:0];
        end else if (ce) begin
          wr_count <= wr_count_next;
          rd_count <= rd_count_next;
          wr_addr  <= wr_count_next;
          rd_addr  <= rd_count_next;
        end else begin
          wr_addr <= wr_count;
          rd_addr <= rd_count;
        end
      end

      // the word read now came in DELAY - 2 ticks ago, and the output register adds one
      kg_lib_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH),
          .AW(AW)
      ) u_ram (
          .clk(clk),
          .wr_en(ce),
          .wr_addr(wr_addr),
          .wr_data(in_q),
          .rd_en(ce),
          .rd_addr(rd_addr),
          .rd_data(ram_data)
      );

      always @(posedge clk) begin
        if (ce) begin
          out_q <= ram_data;
        end
      end

      assign dout = out_q;
    end
  endgenerate

endmodule
