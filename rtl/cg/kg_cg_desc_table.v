module kg_cg_desc_table (
    clk,
    wr_en,
    wr_index,
    wr_word,
    wr_data,
    rd_en,
    rd_index,
    rd_data
);

  `include "kg_defs.vh"

  localparam integer WORD_W = 32;
  localparam integer WORD_SEL_W = 3;

  input wire clk;
  input wire wr_en;
  input wire [KG_CODE_ID_W-1:0] wr_index;
  input wire [WORD_SEL_W-1:0] wr_word;
  input wire [WORD_W-1:0] wr_data;
  input wire rd_en;
  input wire [KG_CODE_ID_W-1:0] rd_index;
  output wire [KG_DESC_W-1:0] rd_data;

  // one ram per descriptor word, so a host word write needs no read-modify-write
  genvar word;

  generate
    for (word = 0; word < KG_DESC_WORDS; word = word + 1) begin : g_word
      kg_lib_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(KG_CODE_DESCS),
          .AW(KG_CODE_ID_W)
      ) u_ram (
          .clk(clk),
          .wr_en(wr_en && (wr_word == word)),
          .wr_addr(wr_index),
          .wr_data(wr_data),
          .rd_en(rd_en),
          .rd_addr(rd_index),
          .rd_data(rd_data[word*WORD_W+:WORD_W])
      );
    end
  endgenerate

endmodule
