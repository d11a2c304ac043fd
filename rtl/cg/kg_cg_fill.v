module kg_cg_fill (
    clk,
    rst_n,
    clear,
    start,
    kind,
    period,
    words,
    g1_length,
    g2_length,
    g1_taps,
    g2_taps,
    g1_short,
    g2_short,
    g1_init,
    g2_init,
    g1_mask,
    g2_mask,
    first_chip,
    mem_req,
    mem_addr,
    mem_ack,
    mem_data,
    wr_en,
    wr_addr,
    wr_data,
    done
);

  `include "kg_defs.vh"

  localparam integer LFSR_W = 16;
  localparam integer PERIOD_W = 14;
  localparam integer CHIP_W = 14;
  localparam integer WORDS_W = 9;
  localparam integer BIT_W = 5;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire kind;
  input wire [PERIOD_W-1:0] period;
  input wire [WORDS_W-1:0] words;
  input wire [3:0] g1_length;
  input wire [3:0] g2_length;
  input wire [LFSR_W-1:0] g1_taps;
  input wire [LFSR_W-1:0] g2_taps;
  input wire [LFSR_W-1:0] g1_short;
  input wire [LFSR_W-1:0] g2_short;
  input wire [LFSR_W-1:0] g1_init;
  input wire [LFSR_W-1:0] g2_init;
  input wire [LFSR_W-1:0] g1_mask;
  input wire [LFSR_W-1:0] g2_mask;
  input wire [CHIP_W-1:0] first_chip;
  output wire mem_req;
  output wire [KG_CODEMEM_AW-1:0] mem_addr;
  input wire mem_ack;
  input wire [KG_CODEMEM_WORD_W-1:0] mem_data;
  output reg wr_en;
  output reg [WORDS_W-1:0] wr_addr;
  output reg [KG_CODEMEM_WORD_W-1:0] wr_data;
  output reg done;

  reg active_q;
  reg [WORDS_W-1:0] word_q;
  reg [BIT_W-1:0] bit_q;
  reg [KG_CODEMEM_WORD_W-2:0] partial_q;
  integer lane;
  reg [PERIOD_W-1:0] chip_q;

  // lfsr pair, stage k is bit k-1, bits above the length ignored
  reg [LFSR_W-1:0] g1_q;
  reg [LFSR_W-1:0] g2_q;
  reg [LFSR_W-1:0] g1_count_q;
  reg [LFSR_W-1:0] g2_count_q;

  wire [LFSR_W-1:0] g1_length_mask = {LFSR_W{1'b1}} >> (4'd15 - g1_length);
  wire [LFSR_W-1:0] g2_length_mask = {LFSR_W{1'b1}} >> (4'd15 - g2_length);
  wire [LFSR_W-1:0] g1_next;
  wire [LFSR_W-1:0] g2_next;
  wire g1_out;
  wire g2_out;

  kg_cg_lfsr #(
      .W(LFSR_W)
  ) u_g1 (
      .state(g1_q),
      .taps(g1_taps & g1_length_mask),
      .out_mask(g1_mask & g1_length_mask),
      .next_state(g1_next),
      .out_bit(g1_out)
  );

  kg_cg_lfsr #(
      .W(LFSR_W)
  ) u_g2 (
      .state(g2_q),
      .taps(g2_taps & g2_length_mask),
      .out_mask(g2_mask & g2_length_mask),
      .next_state(g2_next),
      .out_bit(g2_out)
  );

  wire period_end = (chip_q == period - 1'b1);
  wire g1_reload = period_end || ((g1_short != {LFSR_W{1'b0}}) && (g1_count_q == g1_short - 1'b1));
  wire g2_reload = period_end || ((g2_short != {LFSR_W{1'b0}}) && (g2_count_q == g2_short - 1'b1));

  // code memory chips through a one-word cache
  reg [CHIP_W-1:0] mem_chip_q;
  reg [KG_CODEMEM_WORD_W-1:0] cache_q;
  reg [KG_CODEMEM_AW-1:0] cache_addr_q;
  reg cache_valid_q;

  wire cache_hit = cache_valid_q && (cache_addr_q == mem_chip_q[CHIP_W-1:BIT_W]);
  wire chip_ready = !kind || cache_hit;
  wire memory_chip = cache_q[mem_chip_q[BIT_W-1:0]];
  wire chip = kind ? memory_chip : (g1_out ^ g2_out);
  wire advance = active_q && chip_ready;

  // the request is held until its acknowledge; an acknowledge that arrives while idle belongs
  // to a fill that was cleared and is dropped, which is safe because start follows clear by
  // more than the two cycles a granted read takes
  wire mem_fill = active_q && mem_ack;

  assign mem_req  = active_q && kind && !cache_hit;
  assign mem_addr = mem_chip_q[CHIP_W-1:BIT_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      word_q <= {WORDS_W{1'b0}};
      bit_q <= {BIT_W{1'b0}};
      chip_q <= {PERIOD_W{1'b0}};
      g1_q <= {LFSR_W{1'b0}};
      g2_q <= {LFSR_W{1'b0}};
      g1_count_q <= {LFSR_W{1'b0}};
      g2_count_q <= {LFSR_W{1'b0}};
      mem_chip_q <= {CHIP_W{1'b0}};
      cache_valid_q <= 1'b0;
      wr_en <= 1'b0;
      done <= 1'b0;
    end else if (clear) begin
      active_q <= 1'b0;
      cache_valid_q <= 1'b0;
      wr_en <= 1'b0;
      done <= 1'b0;
    end else begin
      wr_en <= 1'b0;
      done  <= 1'b0;

      if (start) begin
        active_q <= 1'b1;
        word_q <= {WORDS_W{1'b0}};
        bit_q <= {BIT_W{1'b0}};
        chip_q <= {PERIOD_W{1'b0}};
        g1_q <= g1_init;
        g2_q <= g2_init;
        g1_count_q <= {LFSR_W{1'b0}};
        g2_count_q <= {LFSR_W{1'b0}};
        mem_chip_q <= first_chip;
        cache_valid_q <= 1'b0;
      end else if (advance) begin
        bit_q <= bit_q + 1'b1;
        chip_q <= period_end ? {PERIOD_W{1'b0}} : chip_q + 1'b1;
        mem_chip_q <= period_end ? first_chip : mem_chip_q + 1'b1;
        g1_q <= g1_reload ? g1_init : g1_next;
        g2_q <= g2_reload ? g2_init : g2_next;
        g1_count_q <= g1_reload ? {LFSR_W{1'b0}} : g1_count_q + 1'b1;
        g2_count_q <= g2_reload ? {LFSR_W{1'b0}} : g2_count_q + 1'b1;
        if (bit_q == {BIT_W{1'b1}}) begin
          wr_en  <= 1'b1;
          word_q <= word_q + 1'b1;
          if (word_q == words - 1'b1) begin
            active_q <= 1'b0;
            done <= 1'b1;
          end
        end
      end

      if (mem_fill) begin
        cache_valid_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (mem_fill) begin
      cache_q <= mem_data;
      cache_addr_q <= mem_addr;
    end
    if (advance) begin
      for (lane = 0; lane < KG_CODEMEM_WORD_W - 1; lane = lane + 1) begin
        if (bit_q == lane[BIT_W-1:0]) begin
          partial_q[lane] <= chip;
        end
      end
      if (bit_q == {BIT_W{1'b1}}) begin
        wr_addr <= word_q;
        wr_data <= {chip, partial_q};
      end
    end
  end

endmodule
