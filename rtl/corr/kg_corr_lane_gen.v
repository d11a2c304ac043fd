module kg_corr_lane_gen (
    clk,
    rst_n,
    desc_load,
    desc_data,
    restore,
    restore_state,
    start_sync,
    shift,
    flush,
    window,
    can_shift,
    sync_busy,
    save_state,
    mem_rd_en,
    mem_rd_addr,
    mem_rd_ack,
    mem_rd_data
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"

  localparam integer LFSR_W = 16;
  localparam integer CHIP_AW = 14;
  localparam integer OVL_BITS = 20;
  localparam integer CACHE_WAYS = 2;

  input wire clk;
  input wire rst_n;
  input wire desc_load;
  input wire [KG_DESC_W-1:0] desc_data;
  input wire restore;
  input wire [CTX_GEN_W-1:0] restore_state;
  input wire start_sync;
  input wire shift;
  input wire flush;
  output wire [CTX_WIN_W-1:0] window;
  output wire can_shift;
  output wire sync_busy;
  output wire [CTX_GEN_W-1:0] save_state;
  output reg mem_rd_en;
  output reg [KG_CODEMEM_AW-1:0] mem_rd_addr;
  input wire mem_rd_ack;
  input wire [KG_CODEMEM_WORD_W-1:0] mem_rd_data;

  // descriptor fields
  reg kind_q;
  reg [CTX_CHIP_W-1:0] last_chip_q;
  reg [LFSR_W-1:0] g1_taps_q;
  reg [LFSR_W-1:0] g2_taps_q;
  reg [LFSR_W-1:0] g1_mask_q;
  reg [LFSR_W-1:0] g2_mask_q;
  reg [LFSR_W-1:0] g1_init_q;
  reg [LFSR_W-1:0] g2_init_q;
  reg [LFSR_W-1:0] g1_short_q;
  reg [LFSR_W-1:0] g2_short_q;
  reg [CHIP_AW-1:0] first_q;
  reg [OVL_BITS-1:0] ovl_bits_q;
  reg [CTX_OVL_W-1:0] ovl_last_q;
  reg ovl_en_q;

  // descriptor words 5 to 7 hold more than the lane uses
  wire unused_desc = &{desc_data[255:217], desc_data[191:174], desc_data[15:12], desc_data[3:1]};
  wire [3:0] g1_len = desc_data[7:4];
  wire [3:0] g2_len = desc_data[11:8];
  wire [LFSR_W-1:0] g1_len_mask = {LFSR_W{1'b1}} >> (4'd15 - g1_len);
  wire [LFSR_W-1:0] g2_len_mask = {LFSR_W{1'b1}} >> (4'd15 - g2_len);
  wire [CTX_OVL_W-1:0] ovl_len = desc_data[6*32+20+:CTX_OVL_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q <= 1'b0;
      last_chip_q <= {CTX_CHIP_W{1'b0}};
      g1_taps_q <= {LFSR_W{1'b0}};
      g2_taps_q <= {LFSR_W{1'b0}};
      g1_mask_q <= {LFSR_W{1'b0}};
      g2_mask_q <= {LFSR_W{1'b0}};
      g1_init_q <= {LFSR_W{1'b0}};
      g2_init_q <= {LFSR_W{1'b0}};
      g1_short_q <= {LFSR_W{1'b0}};
      g2_short_q <= {LFSR_W{1'b0}};
      first_q <= {CHIP_AW{1'b0}};
      ovl_bits_q <= {OVL_BITS{1'b0}};
      ovl_last_q <= {CTX_OVL_W{1'b0}};
      ovl_en_q <= 1'b0;
    end else if (desc_load) begin
      kind_q <= desc_data[0];
      last_chip_q <= desc_data[31:16] - 1'b1;
      g1_taps_q <= desc_data[32+:LFSR_W] & g1_len_mask;
      g1_short_q <= desc_data[48+:LFSR_W];
      g2_taps_q <= desc_data[64+:LFSR_W] & g2_len_mask;
      g2_short_q <= desc_data[80+:LFSR_W];
      g1_init_q <= desc_data[96+:LFSR_W];
      g2_init_q <= desc_data[112+:LFSR_W];
      g1_mask_q <= desc_data[128+:LFSR_W] & g1_len_mask;
      g2_mask_q <= desc_data[144+:LFSR_W] & g2_len_mask;
      first_q <= desc_data[160+:CHIP_AW];
      ovl_bits_q <= desc_data[192+:OVL_BITS];
      ovl_last_q <= ovl_len - 1'b1;
      ovl_en_q <= (ovl_len != {CTX_OVL_W{1'b0}});
    end
  end

  // generator state, for the next chip to enter the window
  reg [CTX_CHIP_W-1:0] chip_q;
  reg [LFSR_W-1:0] g1_q;
  reg [LFSR_W-1:0] g2_q;
  reg [LFSR_W-1:0] g1_cnt_q;
  reg [LFSR_W-1:0] g2_cnt_q;
  reg [CTX_OVL_W-1:0] ovl_q;
  reg [CTX_WIN_W-1:0] win_q;

  wire [CTX_CHIP_W-1:0] chip_adv;
  wire [LFSR_W-1:0] g1_adv;
  wire [LFSR_W-1:0] g2_adv;
  wire [LFSR_W-1:0] g1_cnt_adv;
  wire [LFSR_W-1:0] g2_cnt_adv;
  wire [CTX_OVL_W-1:0] ovl_adv;
  wire lfsr_bit;
  wire ovl_bit;

  // advance by one chip
  kg_corr_lane_chip u_chip (
      .chip(chip_q),
      .last_chip(last_chip_q),
      .g1_state(g1_q),
      .g2_state(g2_q),
      .g1_count(g1_cnt_q),
      .g2_count(g2_cnt_q),
      .ovl(ovl_q),
      .g1_taps(g1_taps_q),
      .g2_taps(g2_taps_q),
      .g1_mask(g1_mask_q),
      .g2_mask(g2_mask_q),
      .g1_init(g1_init_q),
      .g2_init(g2_init_q),
      .g1_short(g1_short_q),
      .g2_short(g2_short_q),
      .ovl_bits(ovl_bits_q),
      .ovl_last(ovl_last_q),
      .ovl_en(ovl_en_q),
      .chip_next(chip_adv),
      .g1_next(g1_adv),
      .g2_next(g2_adv),
      .g1_count_next(g1_cnt_adv),
      .g2_count_next(g2_cnt_adv),
      .ovl_next(ovl_adv),
      .lfsr_bit(lfsr_bit),
      .ovl_bit(ovl_bit)
  );

  // code memory cache, two ways
  reg [KG_CODEMEM_AW-1:0] tag_q[0:CACHE_WAYS-1];
  reg [KG_CODEMEM_WORD_W-1:0] data_q[0:CACHE_WAYS-1];
  reg [CACHE_WAYS-1:0] way_valid_q;
  reg victim_q;

  // the code memory address (first chip plus chip count) is a counter of its own, and the
  // word hit and the advance are registers set from the next values of their inputs, because
  // the sum, the tag compare and the wide advance enable did not fit in one cycle
  reg [CHIP_AW-1:0] addr_q;
  reg [CACHE_WAYS-1:0] hit_q;
  reg advance_q;

  wire [KG_CODEMEM_AW-1:0] mem_word = addr_q[CHIP_AW-1:5];
  wire [KG_CODEMEM_WORD_W-1:0] hit_word = hit_q[0] ? data_q[0] : data_q[1];
  wire mem_chip = hit_word[addr_q[4:0]];
  wire next_chip = (kind_q ? mem_chip : lfsr_bit) ^ ovl_bit;

  // a start of a memory code fills the window from its first chip; the start of an lfsr
  // code arrives prepared, window and all
  localparam integer ST_RUN = 0;
  localparam integer ST_FILL = 1;
  localparam integer ST_W = 1;
  reg [ST_W-1:0] state_q;
  reg [2:0] fill_q;
  wire [CTX_CHIP_W-1:0] start_chip = restore_state[0+:CTX_CHIP_W];
  wire [CTX_OVL_W-1:0] start_ovl = restore_state[CTX_CHIP_W+4*CTX_LFSR_W+:CTX_OVL_W];

  // the generator runs up to two chips ahead of the window, so the window shift that follows
  // the code nco in the same cycle only takes a chip that is already there
  reg [1:0] ahead_q;
  reg [1:0] ahead_cnt_q;

  wire filling = (state_q == ST_FILL[ST_W-1:0]);
  wire have = (ahead_cnt_q != 2'd0);
  wire take = have & (filling | ((state_q == ST_RUN[ST_W-1:0]) & shift));

  // a flush, a load (restore or start) and a take are decided late in the cycle, so the next
  // address, hit and advance are formed for every case from registers, and these pick last
  wire gen_load = restore | start_sync;
  wire period_end = (chip_q == last_chip_q);
  wire [CHIP_AW-1:0] desc_first = desc_data[160+:CHIP_AW];
  wire [CHIP_AW-1:0] first_next = desc_load ? desc_first : first_q;

  localparam integer CAND = 5;
  localparam integer C_HOLD = 0;
  localparam integer C_STEP = 1;
  localparam integer C_DESC_HOLD = 2;
  localparam integer C_DESC_STEP = 3;
  localparam integer C_LOAD = 4;
  wire [CHIP_AW-1:0] addr_cand[0:CAND-1];
  wire [CHIP_AW-1:0] desc_sum = desc_first + chip_q[CHIP_AW-1:0];

  assign addr_cand[C_HOLD] = addr_q;
  assign addr_cand[C_STEP] = period_end ? first_q : addr_q + 1'b1;
  assign addr_cand[C_DESC_HOLD] = desc_sum;
  assign addr_cand[C_DESC_STEP] = period_end ? desc_first : desc_sum + 1'b1;
  assign addr_cand[C_LOAD] = first_next + start_chip[CHIP_AW-1:0];

  // next cache tags: a fill writes the victim way, a descriptor load with no read open
  // clears both ways
  wire fill = mem_rd_en & mem_rd_ack;
  wire clear = ~mem_rd_en & desc_load;
  wire kind_next = desc_load ? desc_data[0] : kind_q;
  wire [CACHE_WAYS-1:0] hit_cand[0:CAND-1];

  genvar way;
  genvar cand;
  generate
    for (way = 0; way < CACHE_WAYS; way = way + 1) begin : g_way
      wire fill_way = fill & (victim_q == way);
      wire valid_next = ~clear & (fill_way | way_valid_q[way]);
      wire [KG_CODEMEM_AW-1:0] tag_next = fill_way ? mem_rd_addr : tag_q[way];
      for (cand = 0; cand < CAND; cand = cand + 1) begin : g_cand
        assign hit_cand[cand][way] = valid_next & (tag_next == addr_cand[cand][CHIP_AW-1:5]);
      end
    end
  endgenerate

  // a flush keeps the chip, a running generator steps with its advance
  wire [CHIP_AW-1:0] addr_flush = desc_load ? addr_cand[C_DESC_HOLD] : addr_cand[C_HOLD];
  wire [CHIP_AW-1:0] addr_run = desc_load ?
      (advance_q ? addr_cand[C_DESC_STEP] : addr_cand[C_DESC_HOLD]) :
      (advance_q ? addr_cand[C_STEP] : addr_cand[C_HOLD]);
  wire [CACHE_WAYS-1:0] hit_flush = desc_load ? hit_cand[C_DESC_HOLD] : hit_cand[C_HOLD];
  wire [CACHE_WAYS-1:0] hit_run = desc_load ?
      (advance_q ? hit_cand[C_DESC_STEP] : hit_cand[C_DESC_HOLD]) :
      (advance_q ? hit_cand[C_STEP] : hit_cand[C_HOLD]);

  // room for the next chip; a take only lowers the count
  wire [1:0] start_ahead_cnt = restore_state[CTX_GEN_W-1-:2];
  wire [1:0] run_cnt_kept = ahead_cnt_q + {1'b0, advance_q};
  wire [1:0] run_cnt_taken = run_cnt_kept - 1'b1;
  wire room_flush = (ahead_cnt_q != 2'd2);
  wire room_load = ~restore | (start_ahead_cnt != 2'd2);
  wire room_run = take ? (run_cnt_taken != 2'd2) : (run_cnt_kept != 2'd2);

  wire ready_flush = ~kind_next | (|hit_flush);
  wire ready_load = ~kind_next | (|hit_cand[C_LOAD]);
  wire ready_run = ~kind_next | (|hit_run);
  wire advance_next = flush ? (ready_flush & room_flush) :
      (gen_load ? (ready_load & room_load) : (ready_run & room_run));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q <= {CHIP_AW{1'b0}};
      hit_q <= {CACHE_WAYS{1'b0}};
      advance_q <= 1'b1;
    end else begin
      addr_q <= flush ? addr_flush : (gen_load ? addr_cand[C_LOAD] : addr_run);
      hit_q <= flush ? hit_flush : (gen_load ? hit_cand[C_LOAD] : hit_run);
      advance_q <= advance_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_RUN[ST_W-1:0];
      fill_q <= 3'd0;
      chip_q <= {CTX_CHIP_W{1'b0}};
      g1_q <= {LFSR_W{1'b0}};
      g2_q <= {LFSR_W{1'b0}};
      g1_cnt_q <= {LFSR_W{1'b0}};
      g2_cnt_q <= {LFSR_W{1'b0}};
      ovl_q <= {CTX_OVL_W{1'b0}};
      win_q <= {CTX_WIN_W{1'b0}};
      ahead_q <= 2'd0;
      ahead_cnt_q <= 2'd0;
    end else if (flush) begin
      state_q <= ST_RUN[ST_W-1:0];
    end else if (restore) begin
      state_q <= ST_RUN[ST_W-1:0];
      {ahead_cnt_q, ahead_q, win_q, ovl_q, g2_cnt_q, g1_cnt_q, g2_q, g1_q, chip_q} <= restore_state;
    end else if (start_sync) begin
      state_q <= ST_FILL[ST_W-1:0];
      fill_q <= 3'd0;
      chip_q <= start_chip;
      g1_q <= g1_init_q;
      g2_q <= g2_init_q;
      g1_cnt_q <= {LFSR_W{1'b0}};
      g2_cnt_q <= {LFSR_W{1'b0}};
      ovl_q <= start_ovl;
      ahead_cnt_q <= 2'd0;
    end else begin
      if (advance_q) begin
        chip_q <= chip_adv;
        g1_q <= g1_adv;
        g2_q <= g2_adv;
        g1_cnt_q <= g1_cnt_adv;
        g2_cnt_q <= g2_cnt_adv;
        ovl_q <= ovl_adv;
      end
      if (take) begin
        win_q <= {ahead_q[0], win_q[CTX_WIN_W-1:1]};
      end
      case ({
        advance_q, take
      })
        2'b10: begin
          ahead_q[ahead_cnt_q[0]] <= next_chip;
          ahead_cnt_q <= ahead_cnt_q + 1'b1;
        end
        2'b01: begin
          ahead_q[0]  <= ahead_q[1];
          ahead_cnt_q <= ahead_cnt_q - 1'b1;
        end
        2'b11: begin
          if (ahead_cnt_q == 2'd1) begin
            ahead_q[0] <= next_chip;
          end else begin
            ahead_q[0] <= ahead_q[1];
            ahead_q[1] <= next_chip;
          end
        end
        default: begin
        end
      endcase
      if (filling & take) begin
        fill_q <= fill_q + 1'b1;
        if (fill_q == CTX_WIN_W[2:0] - 1'b1) begin
          state_q <= ST_RUN[ST_W-1:0];
        end
      end
    end
  end

  assign window = win_q;
  assign can_shift = have;
  assign sync_busy = (state_q != ST_RUN[ST_W-1:0]);
  assign save_state = {ahead_cnt_q, ahead_q, win_q, ovl_q, g2_cnt_q, g1_cnt_q, g2_q, g1_q, chip_q};

  // code memory words, two ways with a prefetch of the following word
  wire [KG_CODEMEM_AW-1:0] next_word = mem_word + 1'b1;
  wire next_present = (way_valid_q[0] & (tag_q[0] == next_word)) |
      (way_valid_q[1] & (tag_q[1] == next_word));
  wire fetch_miss = kind_q & ~(|hit_q);
  wire fetch_ahead = kind_q & (|hit_q) & ~next_present;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_rd_en <= 1'b0;
      mem_rd_addr <= {KG_CODEMEM_AW{1'b0}};
      way_valid_q <= {CACHE_WAYS{1'b0}};
      victim_q <= 1'b0;
      tag_q[0] <= {KG_CODEMEM_AW{1'b0}};
      tag_q[1] <= {KG_CODEMEM_AW{1'b0}};
      data_q[0] <= {KG_CODEMEM_WORD_W{1'b0}};
      data_q[1] <= {KG_CODEMEM_WORD_W{1'b0}};
    end else if (mem_rd_en) begin
      if (mem_rd_ack) begin
        mem_rd_en <= 1'b0;
        tag_q[victim_q] <= mem_rd_addr;
        data_q[victim_q] <= mem_rd_data;
        way_valid_q[victim_q] <= 1'b1;
      end
    end else if (desc_load) begin
      way_valid_q <= {CACHE_WAYS{1'b0}};
    end else if (fetch_miss) begin
      mem_rd_en   <= 1'b1;
      mem_rd_addr <= mem_word;
    end else if (fetch_ahead) begin
      mem_rd_en <= 1'b1;
      mem_rd_addr <= next_word;
      victim_q <= hit_q[0];
    end
  end

endmodule
