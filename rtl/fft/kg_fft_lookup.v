module kg_fft_lookup #(
    parameter integer TABLE = 16
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire [$clog2(TABLE)-1:0] exponent,
    input  wire                     inverse,
    output reg  [             17:0] mul_c,
    output reg  [             17:0] mul_s,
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

  always @(posedge clk) begin
    if (ce) begin
      mul_c <= swap_q ? sin_value : cos_value;
      mul_s <= swap_q ? cos_value : sin_value;
      neg_c <= neg_c_q;
      neg_s <= neg_s_q;
    end
  end

endmodule
