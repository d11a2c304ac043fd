module kg_fft_lookup #(
    parameter integer TABLE  = 16,
    parameter integer COPIES = 1
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire [$clog2(TABLE)-1:0] exponent,
    input  wire                     inverse,
    output wire [    COPIES*18-1:0] mul_c,
    output wire [    COPIES*18-1:0] mul_s,
    output reg                      neg_c,
    output reg                      neg_s
);

  localparam integer TB = $clog2(TABLE);
  localparam integer AW = TB - 2;
  localparam integer EIGHTH = TABLE / 8;

  // fold the exponent into the first octant
  wire [2:0] octant = exponent[TB-1:TB-3];
  wire [AW-1:0] rest = {1'b0, exponent[TB-4:0]};
  wire [AW-1:0] index = octant[0] ? EIGHTH[AW-1:0] - rest : rest;

  reg [AW-1:0] index_q;
  reg swap_q;
  reg neg_c_q;
  reg neg_s_q;
  wire [17:0] cos_value;
  wire [17:0] sin_value;

  always @(posedge clk) begin
    if (ce) begin
      index_q <= index;
      swap_q  <= octant[0] ^ octant[1];
      neg_c_q <= octant[1] ^ octant[2];
      neg_s_q <= octant[2] ^ inverse;
    end
  end

  kg_fft_rom #(
      .TABLE(TABLE),
      .AW(AW)
  ) u_rom (
      .index(index_q),
      .cos_value(cos_value),
      .sin_value(sin_value)
  );

  wire [17:0] mul_c_next = swap_q ? sin_value : cos_value;
  wire [17:0] mul_s_next = swap_q ? cos_value : sin_value;

  always @(posedge clk) begin
    if (ce) begin
      neg_c <= neg_c_q;
      neg_s <= neg_s_q;
    end
  end

  // one twiddle register per multiplier lane, kept apart so that synthesis does not join
  // them back into one register with the fanout of every lane
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      (* keep *)reg [17:0] mul_c_q;
      (* keep *)reg [17:0] mul_s_q;

      always @(posedge clk) begin
        if (ce) begin
          mul_c_q <= mul_c_next;
          mul_s_q <= mul_s_next;
        end
      end

      assign mul_c[copy*18+:18] = mul_c_q;
      assign mul_s[copy*18+:18] = mul_s_q;
    end
  endgenerate

endmodule
