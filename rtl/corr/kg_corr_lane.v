module kg_corr_lane (
    clk,
    rst_n,
    svc_valid,
    svc_chan,
    svc_band,
    svc_block,
    svc_dry,
    svc_gen,
    svc_flags,
    svc_ctx,
    svc_into_code,
    svc_into_carr,
    svc_upd_valid,
    svc_upd_seq,
    svc_upd_tag,
    svc_upd_code,
    svc_upd_carr,
    svc_latch,
    svc_latch_offset,
    band_count,
    late_dry,
    cancel,
    save_valid,
    save_chan,
    save_stop,
    save_ctx,
    save_upd_used,
    save_upd_seq,
    save_ack,
    dump_valid,
    dump_rec,
    dump_ack,
    lat_valid,
    lat_chan,
    lat_band,
    lat_status,
    lat_code_phase,
    lat_carr_phase,
    lat_code_rate,
    lat_carr_rate,
    lat_periods,
    lat_ack,
    ring_band,
    ring_req,
    ring_addr,
    ring_gnt,
    ring_ack,
    ring_data,
    desc_rd_en,
    desc_rd_id,
    desc_rd_data,
    mem_rd_en,
    mem_rd_addr,
    mem_rd_ack,
    mem_rd_data
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"

  parameter integer SEQ_W = 4;

  localparam integer PAIRS = KG_BLK_SAMPLES / 2;
  localparam integer PAIR_W = KG_BLK_LOG2 - 1;
  localparam integer OFS_W = KG_BLK_LOG2;
  localparam integer RATE_W = KG_NCO_W;
  localparam integer PERIOD_MIN = 4;

  localparam integer ST_IDLE = 0;
  localparam integer ST_DESC = 1;
  localparam integer ST_PREP = 2;
  localparam integer ST_SYNC = 3;
  localparam integer ST_RUN = 4;
  localparam integer ST_DRAIN = 5;
  localparam integer ST_SAVE = 6;
  localparam integer ST_W = 3;

  input wire clk;
  input wire rst_n;
  input wire svc_valid;
  input wire [KG_CH_W-1:0] svc_chan;
  input wire [1:0] svc_band;
  input wire [31:0] svc_block;
  input wire svc_dry;
  input wire [KG_CHGEN_W-1:0] svc_gen;
  input wire [KG_FLAG_W-1:0] svc_flags;
  input wire [CTX_W-1:0] svc_ctx;
  input wire [KG_NCO_W-1:0] svc_into_code;
  input wire [KG_NCO_W-1:0] svc_into_carr;
  input wire svc_upd_valid;
  input wire [SEQ_W-1:0] svc_upd_seq;
  input wire [KG_EPOCH_TAG_W-1:0] svc_upd_tag;
  input wire [KG_NCO_W-1:0] svc_upd_code;
  input wire [KG_NCO_W-1:0] svc_upd_carr;
  input wire svc_latch;
  input wire [OFS_W-1:0] svc_latch_offset;
  input wire [31:0] band_count;
  output reg late_dry;
  input wire cancel;
  output wire save_valid;
  output wire [KG_CH_W-1:0] save_chan;
  output wire save_stop;
  output wire [CTX_W-1:0] save_ctx;
  output wire save_upd_used;
  output wire [SEQ_W-1:0] save_upd_seq;
  input wire save_ack;
  output wire dump_valid;
  output wire [KG_REC_W-1:0] dump_rec;
  input wire dump_ack;
  output wire lat_valid;
  output wire [KG_CH_W-1:0] lat_chan;
  output wire [1:0] lat_band;
  output wire [KG_LATCH_ST_W-1:0] lat_status;
  output wire [KG_CPH_W-1:0] lat_code_phase;
  output wire [2*KG_NCO_W-1:0] lat_carr_phase;
  output wire [KG_NCO_W-1:0] lat_code_rate;
  output wire [KG_NCO_W-1:0] lat_carr_rate;
  output wire [31:0] lat_periods;
  input wire lat_ack;
  output wire [1:0] ring_band;
  output wire ring_req;
  output wire [KG_RING_AW-1:0] ring_addr;
  input wire ring_gnt;
  input wire ring_ack;
  input wire [KG_RING_WORD_W-1:0] ring_data;
  output reg desc_rd_en;
  output wire [KG_CODE_ID_W-1:0] desc_rd_id;
  input wire [KG_DESC_W-1:0] desc_rd_data;
  output wire mem_rd_en;
  output wire [KG_CODEMEM_AW-1:0] mem_rd_addr;
  input wire mem_rd_ack;
  input wire [KG_CODEMEM_WORD_W-1:0] mem_rd_data;

  reg [ST_W-1:0] state_q;
  wire st_idle = (state_q == ST_IDLE[ST_W-1:0]);
  wire st_desc = (state_q == ST_DESC[ST_W-1:0]);
  wire st_prep = (state_q == ST_PREP[ST_W-1:0]);
  wire st_sync = (state_q == ST_SYNC[ST_W-1:0]);
  wire st_run = (state_q == ST_RUN[ST_W-1:0]);
  wire st_save = (state_q == ST_SAVE[ST_W-1:0]);

  // service registers
  reg [KG_CH_W-1:0] chan_q;
  reg [1:0] band_q;
  reg [31:0] block_q;
  reg dry_q;
  reg [KG_CHGEN_W-1:0] gen_q;
  reg [KG_FLAG_W-1:0] flags_q;
  reg [CTX_W-1:0] ctx_q;
  reg latch_q;
  reg [OFS_W-1:0] latch_offset_q;
  reg stop_q;

  // descriptor read
  reg [1:0] desc_wait_q;
  wire desc_here = st_desc & (desc_wait_q == KG_DESC_RD_LAT[1:0]);
  reg [CTX_CHIP_W-1:0] period_q;
  reg rate_bad_q;
  reg [CTX_CHIP_W-1:0] last_chip_q;
  reg boc_q;

  // code and carrier ncos
  wire [KG_CPH_FRAC_W-1:0] frac_q;
  wire [CTX_CHIP_W-1:0] chip_q;
  wire epoch0_q;
  wire [31:0] periods_q;
  wire [RATE_W-1:0] code_rate_q;
  wire [KG_NCO_W-1:0] carr_lo_q;
  wire [KG_NCO_W-1:0] carr_hi_q;
  wire carr_up_q;
  wire carr_down_q;
  wire [RATE_W-1:0] carr_rate_q;
  wire [RATE_W-1:0] into_code_q;
  wire [RATE_W-1:0] into_carr_q;
  wire upd_used_q;
  wire [SEQ_W-1:0] upd_seq_q;
  wire late_q;
  wire [KG_CPH_FRAC_W-1:0] frac1;
  wire carry1;
  wire carry2;
  wire [CTX_CHIP_W-1:0] chip1;
  wire epoch1;
  wire applied;
  wire [RATE_W-1:0] code_a;
  wire [RATE_W-1:0] code_b;
  wire [RATE_W-1:0] carr_a;
  wire [RATE_W-1:0] carr_b;
  wire [6:0] carr_top1;

  wire [CTX_CHIP_W-1:0] desc_period = desc_rd_data[31:16];
  wire rate_bad;

  // pair counter and sample words
  wire [KG_RING_WORD_W-1:0] head_word;
  wire fifo_have;
  wire lat_stage_q;
  wire lat_stage2_q;
  reg [PAIR_W-1:0] pair_q;

  wire gen_can_shift;
  wire gen_sync_busy;
  wire [CTX_WIN_W-1:0] gen_window;
  wire [CTX_GEN_W-1:0] gen_state;
  wire acc_busy;

  // one sample pair per cycle
  wire pair_last = (pair_q == PAIRS[PAIR_W-1:0] - 1'b1);
  wire have_samples = dry_q | fifo_have;
  wire step = st_run & have_samples & gen_can_shift;


  wire [2*KG_SMP_W-1:0] pair_samples = dry_q ? {(2 * KG_SMP_W) {1'b0}} :
      head_word[pair_q[2:0]*2*KG_SMP_W+:2*KG_SMP_W];
  wire pop = step & (pair_q[2:0] == 3'd7) & ~dry_q;

  wire [CTX_CHIP_W-1:0] start_n = ctx_q[CTX_CHIP+:CTX_CHIP_W];
  wire desc_bad = (period_q < PERIOD_MIN[CTX_CHIP_W-1:0]) |
      (period_q > KG_CODE_LEN_MAX[CTX_CHIP_W-1:0]) | (start_n >= period_q) | rate_bad_q;
  wire ctx_sync = ctx_q[CTX_SYNC];

  // a memory code's start-up waits for its code memory words, which can take the block past
  // its deadline, so it is checked again when the first pair is due, and the block is then
  // served without samples
  wire run_enter = (st_prep & ~desc_bad & ~ctx_sync) | (st_sync & ~gen_sync_busy);

  // the band's count is registered before the subtraction, for the clock; a count two cycles
  // old is safe, because the first word of block N + 4 is written 176 cycles after block
  // N + 3 completes
  reg [31:0] count_q;
  reg [31:0] block_age_q;
  wire too_old = ~block_age_q[31] & (block_age_q > 32'd3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= 32'd0;
      block_age_q <= 32'd0;
    end else begin
      count_q <= band_count;
      block_age_q <= count_q - block_q;
    end
  end

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE[ST_W-1:0];
      desc_rd_en <= 1'b0;
      desc_wait_q <= 2'd0;
      stop_q <= 1'b0;
    end else if (cancel) begin
      state_q <= ST_IDLE[ST_W-1:0];
      desc_rd_en <= 1'b0;
      stop_q <= 1'b0;
    end else begin
      desc_rd_en <= 1'b0;
      case (state_q)
        ST_IDLE[ST_W-1:0]: begin
          if (svc_valid) begin
            state_q <= ST_DESC[ST_W-1:0];
            desc_rd_en <= 1'b1;
            desc_wait_q <= 2'd0;
            stop_q <= 1'b0;
          end
        end
        ST_DESC[ST_W-1:0]: begin
          desc_wait_q <= desc_wait_q + 1'b1;
          if (desc_here) begin
            state_q <= ST_PREP[ST_W-1:0];
          end
        end
        ST_PREP[ST_W-1:0]: begin
          if (desc_bad) begin
            stop_q  <= 1'b1;
            state_q <= ST_SAVE[ST_W-1:0];
          end else if (ctx_sync) begin
            state_q <= ST_SYNC[ST_W-1:0];
          end else begin
            state_q <= ST_RUN[ST_W-1:0];
          end
        end
        ST_SYNC[ST_W-1:0]: begin
          if (~gen_sync_busy) begin
            state_q <= ST_RUN[ST_W-1:0];
          end
        end
        ST_RUN[ST_W-1:0]: begin
          if (step & pair_last) begin
            state_q <= ST_DRAIN[ST_W-1:0];
          end
        end
        ST_DRAIN[ST_W-1:0]: begin
          if (~acc_busy & ~lat_stage_q & ~lat_stage2_q) begin
            state_q <= ST_SAVE[ST_W-1:0];
          end
        end
        ST_SAVE[ST_W-1:0]: begin
          if (save_ack) begin
            state_q <= ST_IDLE[ST_W-1:0];
          end
        end
        default: state_q <= ST_IDLE[ST_W-1:0];
      endcase
    end
  end

  // service and descriptor registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_q <= {KG_CH_W{1'b0}};
      late_dry <= 1'b0;
      band_q <= 2'd0;
      block_q <= 32'd0;
      dry_q <= 1'b0;
      gen_q <= {KG_CHGEN_W{1'b0}};
      flags_q <= {KG_FLAG_W{1'b0}};
      ctx_q <= {CTX_W{1'b0}};
      latch_q <= 1'b0;
      latch_offset_q <= {OFS_W{1'b0}};
      period_q <= {CTX_CHIP_W{1'b0}};
      rate_bad_q <= 1'b0;
      last_chip_q <= {CTX_CHIP_W{1'b0}};
      boc_q <= 1'b0;
    end else begin
      late_dry <= 1'b0;
      if (run_enter & ~dry_q & too_old & ~cancel) begin
        dry_q <= 1'b1;
        flags_q <= {KG_FLAG_W{1'b0}};
        late_dry <= 1'b1;
      end
      if (st_idle & svc_valid) begin
        chan_q <= svc_chan;
        band_q <= svc_band;
        block_q <= svc_block;
        dry_q <= svc_dry;
        gen_q <= svc_gen;
        flags_q <= svc_dry ? {KG_FLAG_W{1'b0}} : svc_flags;
        ctx_q <= svc_ctx;
        latch_q <= svc_latch;
        latch_offset_q <= svc_latch_offset;
      end
      if (desc_here) begin
        period_q <= desc_period;
        rate_bad_q <= rate_bad;
        last_chip_q <= desc_period - 1'b1;
        boc_q <= desc_rd_data[1];
      end
    end
  end

  assign desc_rd_id = ctx_q[CTX_CODE_ID+:KG_CODE_ID_W];

  kg_corr_lane_nco #(
      .SEQ_W(SEQ_W)
  ) u_nco (
      .clk(clk),
      .rst_n(rst_n),
      .load(st_idle & svc_valid),
      .prepare(st_desc),
      .step(step),
      .last_chip(last_chip_q),
      .period(desc_period),
      .load_ctx(svc_ctx),
      .load_code_new(svc_upd_code),
      .load_carr_new(svc_upd_carr),
      .load_into_code(svc_into_code),
      .load_into_carr(svc_into_carr),
      .load_upd_valid(svc_upd_valid),
      .load_upd_seq(svc_upd_seq),
      .load_upd_tag(svc_upd_tag),
      .rate_bad(rate_bad),
      .frac_q(frac_q),
      .chip_q(chip_q),
      .epoch0_q(epoch0_q),
      .periods_q(periods_q),
      .code_rate_q(code_rate_q),
      .carr_lo_q(carr_lo_q),
      .carr_hi_q(carr_hi_q),
      .carr_up_q(carr_up_q),
      .carr_down_q(carr_down_q),
      .carr_rate_q(carr_rate_q),
      .into_code_q(into_code_q),
      .into_carr_q(into_carr_q),
      .upd_used_q(upd_used_q),
      .upd_seq_q(upd_seq_q),
      .late_q(late_q),
      .frac1(frac1),
      .carry1(carry1),
      .carry2(carry2),
      .chip1(chip1),
      .epoch1(epoch1),
      .applied(applied),
      .code_a(code_a),
      .code_b(code_b),
      .carr_a(carr_a),
      .carr_b(carr_b),
      .carr_top1(carr_top1)
  );

  // pair counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_q <= {PAIR_W{1'b0}};
    end else if (st_idle & svc_valid) begin
      pair_q <= {PAIR_W{1'b0}};
    end else if (step) begin
      pair_q <= pair_q + 1'b1;
    end
  end

  // dump metadata, captured at the epoch
  reg [31:0] meta_periods_q;
  reg [OFS_W-1:0] meta_offset_q;
  reg meta_late_q;
  reg [KG_NCO_W-1:0] meta_code_q;
  reg [KG_NCO_W-1:0] meta_carr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_periods_q <= 32'd0;
      meta_offset_q <= {OFS_W{1'b0}};
      meta_late_q <= 1'b0;
      meta_code_q <= {KG_NCO_W{1'b0}};
      meta_carr_q <= {KG_NCO_W{1'b0}};
    end else if (step & (epoch0_q | epoch1)) begin
      meta_periods_q <= periods_q + 1'b1;
      meta_offset_q <= {pair_q, epoch1};
      meta_late_q <= applied & late_q;
      meta_code_q <= epoch1 ? code_rate_q : into_code_q;
      meta_carr_q <= epoch1 ? carr_rate_q : into_carr_q;
    end
  end

  // pair to the correlator stages
  reg pair_valid_q;
  reg [2*KG_SMP_W-1:0] pair_samples_q;
  reg [CTX_WIN_W-1:0] pair_window_q;
  reg [3:0] pair_frac0_q;
  reg [3:0] pair_frac1_q;
  reg pair_chip1_q;
  reg [6:0] pair_phase0_q;
  reg [6:0] pair_phase1_q;
  reg pair_epoch0_q;
  reg pair_epoch1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q   <= 1'b0;
      pair_samples_q <= {(2 * KG_SMP_W) {1'b0}};
      pair_window_q  <= {CTX_WIN_W{1'b0}};
      pair_frac0_q   <= 4'd0;
      pair_frac1_q   <= 4'd0;
      pair_chip1_q   <= 1'b0;
      pair_phase0_q  <= 7'd0;
      pair_phase1_q  <= 7'd0;
      pair_epoch0_q  <= 1'b0;
      pair_epoch1_q  <= 1'b0;
    end else begin
      pair_valid_q   <= step & ~cancel;
      pair_samples_q <= pair_samples;
      pair_window_q  <= gen_window;
      pair_frac0_q   <= frac_q[KG_CPH_FRAC_W-1-:4];
      pair_frac1_q   <= frac1[KG_CPH_FRAC_W-1-:4];
      pair_chip1_q   <= carry1;
      pair_phase0_q  <= carr_lo_q[KG_NCO_W-1-:7];
      pair_phase1_q  <= carr_top1;
      pair_epoch0_q  <= epoch0_q;
      pair_epoch1_q  <= epoch1;
    end
  end

  // sample words from the ring
  kg_corr_lane_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .restart(cancel | (st_idle & svc_valid)),
      .active((st_prep | st_sync | st_run) & ~dry_q),
      .slot(block_q[1:0]),
      .pop(pop),
      .have(fifo_have),
      .head(head_word),
      .ring_req(ring_req),
      .ring_addr(ring_addr),
      .ring_gnt(ring_gnt),
      .ring_ack(ring_ack),
      .ring_data(ring_data)
  );

  assign ring_band = band_q;

  // code generator
  kg_corr_lane_gen u_gen (
      .clk(clk),
      .rst_n(rst_n),
      .desc_load(desc_here),
      .desc_data(desc_rd_data),
      .restore(st_prep & ~desc_bad & ~ctx_sync),
      .restore_state(ctx_q[CTX_GEN+:CTX_GEN_W]),
      .start_sync(st_prep & ~desc_bad & ctx_sync),
      .shift(step & carry2),
      .flush(cancel),
      .window(gen_window),
      .can_shift(gen_can_shift),
      .sync_busy(gen_sync_busy),
      .save_state(gen_state),
      .mem_rd_en(mem_rd_en),
      .mem_rd_addr(mem_rd_addr),
      .mem_rd_ack(mem_rd_ack),
      .mem_rd_data(mem_rd_data)
  );

  // correlator stages
  wire [CTX_ACC_W-1:0] acc_state;
  wire [KG_FLAG_W-1:0] acc_dflags;
  wire acc_dmiss;

  kg_corr_lane_acc u_acc (
      .clk(clk),
      .rst_n(rst_n),
      .flush(cancel),
      .load(st_prep),
      .load_acc(ctx_sync ? {CTX_ACC_W{1'b0}} : ctx_q[CTX_ACC+:CTX_ACC_W]),
      .load_dflags(ctx_sync ? {KG_FLAG_W{1'b0}} : ctx_q[CTX_DFLAGS+:KG_FLAG_W]),
      .load_dmiss(ctx_sync ? 1'b0 : ctx_q[CTX_DMISS]),
      .spc_e(ctx_q[CTX_SPC_E+:CTX_SPC_W]),
      .spc_v(ctx_q[CTX_SPC_V+:CTX_SPC_W]),
      .boc(boc_q),
      .dry(dry_q),
      .block_flags(flags_q),
      .chan(chan_q),
      .band(band_q),
      .chan_gen(gen_q),
      .block(block_q),
      .in_valid(pair_valid_q),
      .in_samples(pair_samples_q),
      .in_window(pair_window_q),
      .in_frac0(pair_frac0_q),
      .in_frac1(pair_frac1_q),
      .in_chip1(pair_chip1_q),
      .in_phase0(pair_phase0_q),
      .in_phase1(pair_phase1_q),
      .in_epoch0(pair_epoch0_q),
      .in_epoch1(pair_epoch1_q),
      .meta_periods(meta_periods_q),
      .meta_offset(meta_offset_q),
      .meta_late(meta_late_q),
      .meta_code_rate(meta_code_q),
      .meta_carr_rate(meta_carr_q),
      .busy(acc_busy),
      .save_acc(acc_state),
      .save_dflags(acc_dflags),
      .save_dmiss(acc_dmiss),
      .dump_valid(dump_valid),
      .dump_rec(dump_rec),
      .dump_ack(dump_ack)
  );

  // epoch latch capture
  kg_corr_lane_latch u_latch (
      .clk(clk),
      .rst_n(rst_n),
      .cancel(cancel),
      .here(step & latch_q & (pair_q == latch_offset_q[OFS_W-1:1])),
      .second(latch_offset_q[0]),
      .dry(dry_q),
      .phase0({chip_q, frac_q}),
      .phase1({chip1, frac1}),
      .carr_hi(carr_hi_q),
      .carr_up(carr_up_q),
      .carr_down(carr_down_q),
      .carr_lo(carr_lo_q),
      .carr_a(carr_a),
      .carr_b(carr_b),
      .code_a(code_a),
      .code_b(code_b),
      .periods(periods_q),
      .epoch0(epoch0_q),
      .epoch1(epoch1),
      .stage(lat_stage_q),
      .stage2(lat_stage2_q),
      .lat_valid(lat_valid),
      .lat_status(lat_status),
      .lat_code_phase(lat_code_phase),
      .lat_carr_phase(lat_carr_phase),
      .lat_code_rate(lat_code_rate),
      .lat_carr_rate(lat_carr_rate),
      .lat_periods(lat_periods),
      .lat_ack(lat_ack)
  );

  assign lat_chan = chan_q;
  assign lat_band = band_q;

  // context save
  reg [CTX_W-1:0] save_ctx_c;

  always @(*) begin
    save_ctx_c = ctx_q;
    save_ctx_c[CTX_FRAC+:KG_CPH_FRAC_W] = frac_q;
    save_ctx_c[CTX_CHIP+:CTX_CHIP_W] = chip_q;
    save_ctx_c[CTX_CODE_RATE+:RATE_W] = code_rate_q;
    save_ctx_c[CTX_CARR_LO+:KG_NCO_W] = carr_lo_q;
    save_ctx_c[CTX_CARR_HI+:KG_NCO_W] = carr_hi_q;
    save_ctx_c[CTX_CARR_RATE+:RATE_W] = carr_rate_q;
    save_ctx_c[CTX_PERIODS+:32] = periods_q;
    save_ctx_c[CTX_EPOCH0] = epoch0_q;
    save_ctx_c[CTX_SYNC] = 1'b0;
    save_ctx_c[CTX_DFLAGS+:KG_FLAG_W] = acc_dflags;
    save_ctx_c[CTX_DMISS] = acc_dmiss;
    save_ctx_c[CTX_GEN+:CTX_GEN_W] = gen_state;
    save_ctx_c[CTX_ACC+:CTX_ACC_W] = acc_state;
  end

  assign save_valid = st_save;
  assign save_chan = chan_q;
  assign save_stop = stop_q;
  assign save_ctx = save_ctx_c;
  assign save_upd_used = upd_used_q;
  assign save_upd_seq = upd_seq_q;

endmodule
