module kg_corr_ring (
    clk,
    rst_n,
    in_valid,
    in_code_i,
    in_code_q,
    in_flags,
    in_count,
    band_rst,
    timeline_gen,
    dead_timeout,
    rd_en,
    rd_addr,
    rd_data,
    complete_count,
    slot_flags,
    broken,
    in_reset,
    idle,
    hold_ok,
    hold_base,
    hold_span
);

  `include "kg_defs.vh"

  localparam integer HOLD_CYCLES = 16;
  localparam integer HOLD_W = 5;
  localparam integer SPAN_LOW_W = KG_HOLD_SPAN_W - 1;
  localparam integer IDLE_W = 24;
  localparam integer BYTE_W = 8;
  localparam integer OFS_W = KG_BLK_LOG2;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [KG_CODE_W-1:0] in_code_i;
  input wire [KG_CODE_W-1:0] in_code_q;
  input wire [KG_FLAG_W-1:0] in_flags;
  input wire [KG_CNT_W-1:0] in_count;
  input wire band_rst;
  input wire [KG_GEN_W-1:0] timeline_gen;
  input wire [IDLE_W-1:0] dead_timeout;
  input wire rd_en;
  input wire [KG_RING_AW-1:0] rd_addr;
  output wire [KG_RING_WORD_W-1:0] rd_data;
  output reg [KG_BLK_W-1:0] complete_count;
  output reg [KG_RING_BLOCKS*KG_FLAG_W-1:0] slot_flags;
  output reg broken;
  output wire in_reset;
  output wire idle;
  output wire hold_ok;
  output wire [KG_BLK_W-1:0] hold_base;
  output reg [KG_HOLD_SPAN_W-1:0] hold_span;

  // timeline break detection
  // band_rst_q resets asserted, so a band reset already held when the engine leaves reset
  // is no break, as the front end does not count it as a new timeline either
  reg band_rst_q;
  reg [KG_GEN_W-1:0] gen_q;
  wire break_now = (band_rst & ~band_rst_q) | (timeline_gen != gen_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_rst_q <= 1'b1;
      gen_q <= {KG_GEN_W{1'b0}};
      broken <= 1'b0;
    end else begin
      band_rst_q <= band_rst;
      gen_q <= timeline_gen;
      broken <= break_now;
    end
  end

  assign in_reset = band_rst_q;

  // sample accepted into the ring
  wire take = in_valid & ~band_rst & ~break_now;
  wire [OFS_W-1:0] offset = in_count[OFS_W-1:0];
  wire [KG_BLK_W-1:0] block = in_count[KG_CNT_W-1:OFS_W];
  wire word_last = (in_count[3:0] == 4'd15);
  wire block_last = (offset == {OFS_W{1'b1}});

  // word assembly
  reg [KG_RING_WORD_W-BYTE_W-1:0] word_q;
  wire [BYTE_W-1:0] sample_byte = {in_code_q, in_code_i};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q <= {(KG_RING_WORD_W - BYTE_W) {1'b0}};
    end else if (take) begin
      word_q[in_count[3:0]*BYTE_W+:BYTE_W] <= sample_byte;
    end
  end

  kg_lib_ram_1r1w #(
      .WIDTH(KG_RING_WORD_W),
      .DEPTH(KG_RING_BLOCKS * KG_RING_BLK_WORDS),
      .AW(KG_RING_AW)
  ) u_ram (
      .clk(clk),
      .wr_en(take & word_last),
      .wr_addr(in_count[KG_RING_AW+3:4]),
      .wr_data({sample_byte, word_q}),
      .rd_en(rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // block flags and completion
  reg [KG_FLAG_W-1:0] flags_q;
  reg [KG_CNT_W-1:0] expect_q;
  reg [KG_CNT_W-1:0] last_q;
  reg expect_valid_q;
  wire continuous = expect_valid_q & (in_count == expect_q);
  wire [KG_FLAG_W-1:0] gap_flag = {{(KG_FLAG_W - 1) {1'b0}}, 1'b1} << KG_FLAG_GAP;
  wire [KG_FLAG_W-1:0] flags_next = (offset == {OFS_W{1'b0}}) ? in_flags :
      (flags_q | in_flags | (continuous ? {KG_FLAG_W{1'b0}} : gap_flag));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flags_q <= {KG_FLAG_W{1'b0}};
      last_q <= {KG_CNT_W{1'b0}};
      expect_valid_q <= 1'b0;
      complete_count <= {KG_BLK_W{1'b0}};
      slot_flags <= {(KG_RING_BLOCKS * KG_FLAG_W) {1'b0}};
    end else begin
      if (break_now | band_rst) begin
        flags_q <= {KG_FLAG_W{1'b0}};
        expect_valid_q <= 1'b0;
        complete_count <= {KG_BLK_W{1'b0}};
        slot_flags <= {(KG_RING_BLOCKS * KG_FLAG_W) {1'b0}};
      end else if (take) begin
        flags_q <= flags_next;
        last_q <= in_count;
        expect_valid_q <= 1'b1;
        if (block_last) begin
          complete_count <= block + 1'b1;
          slot_flags[block[1:0]*KG_FLAG_W+:KG_FLAG_W] <= flags_next;
        end
      end
    end
  end

  // samples are at least eight cycles apart, so the next expected count has time to settle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= {KG_CNT_W{1'b0}};
    end else begin
      expect_q <= last_q + 1'b1;
    end
  end

  // epoch hold after each completion
  reg [HOLD_W-1:0] hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= HOLD_CYCLES[HOLD_W-1:0];
    end else if (take & block_last) begin
      hold_q <= {HOLD_W{1'b0}};
    end else if (hold_q != HOLD_CYCLES[HOLD_W-1:0]) begin
      hold_q <= hold_q + 1'b1;
    end
  end

  assign hold_ok = (hold_q == HOLD_CYCLES[HOLD_W-1:0]);

  // held blocks, from the base up to the complete count. A completion inside the hold keeps
  // the base, so every block completed since the hold last lapsed is held until 16 cycles
  // after the latest completion.
  localparam integer SPAN_HIGH_W = KG_BLK_W - SPAN_LOW_W;
  reg [KG_BLK_W-1:0] base_q;
  reg [SPAN_HIGH_W-1:0] base_next_q;

  assign hold_base = hold_ok ? complete_count : base_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q <= {KG_BLK_W{1'b0}};
      base_next_q <= {{(SPAN_HIGH_W - 1) {1'b0}}, 1'b1};
    end else if (break_now | band_rst) begin
      base_q <= {KG_BLK_W{1'b0}};
      base_next_q <= {{(SPAN_HIGH_W - 1) {1'b0}}, 1'b1};
    end else if (take & block_last) begin
      base_q <= hold_base;
      base_next_q <= hold_base[KG_BLK_W-1:SPAN_LOW_W] + 1'b1;
    end
  end

  // the span is the count minus the base, modulo 2^KG_BLK_W, with the top bit for four or
  // more; it is formed from compares with the base's upper bits and their successor, kept
  // beside the base, so no subtractor of the count's width sits in the cycle
  wire [SPAN_HIGH_W-1:0] count_high = complete_count[KG_BLK_W-1:SPAN_LOW_W];
  wire [SPAN_LOW_W-1:0] count_low = complete_count[SPAN_LOW_W-1:0];
  wire [SPAN_LOW_W-1:0] base_low = base_q[SPAN_LOW_W-1:0];
  wire span_small = ((count_high == base_q[KG_BLK_W-1:SPAN_LOW_W]) & (count_low >= base_low)) |
      ((count_high == base_next_q) & (count_low < base_low));
  wire [SPAN_LOW_W-1:0] span_low = count_low - base_low;

  // span one cycle after the count, as the scheduler's registered distance
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_span <= {KG_HOLD_SPAN_W{1'b0}};
    end else begin
      hold_span <= {~span_small, span_low};
    end
  end

  // idle time-out
  reg [IDLE_W-1:0] idle_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (in_valid) begin
      idle_q <= {IDLE_W{1'b0}};
    end else if (idle_q != {IDLE_W{1'b1}}) begin
      idle_q <= idle_q + 1'b1;
    end
  end

  assign idle = (idle_q >= dead_timeout);

endmodule
