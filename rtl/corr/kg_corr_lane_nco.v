module kg_corr_lane_nco (
    clk,
    rst_n,
    load,
    prepare,
    step,
    last_chip,
    period,
    load_ctx,
    load_code_new,
    load_carr_new,
    load_into_code,
    load_into_carr,
    load_upd_valid,
    load_upd_seq,
    load_upd_tag,
    rate_bad,
    frac_q,
    chip_q,
    epoch0_q,
    periods_q,
    code_rate_q,
    carr_lo_q,
    carr_hi_q,
    carr_up_q,
    carr_down_q,
    carr_rate_q,
    into_code_q,
    into_carr_q,
    upd_used_q,
    upd_seq_q,
    late_q,
    frac1,
    carry1,
    carry2,
    chip1,
    epoch1,
    applied,
    code_a,
    code_b,
    carr_a,
    carr_b,
    carr_top1
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"

  parameter integer SEQ_W = 4;

  localparam integer RATE_W = KG_NCO_W;
  localparam integer RATE_LO_W = KG_NCO_W - KG_BLK_LOG2;
  localparam integer RATE_HI_W = RATE_W - 1 - RATE_LO_W;

  input wire clk;
  input wire rst_n;
  input wire load;
  input wire prepare;
  input wire step;
  input wire [CTX_CHIP_W-1:0] last_chip;
  input wire [CTX_CHIP_W-1:0] period;
  input wire [CTX_W-1:0] load_ctx;
  input wire [RATE_W-1:0] load_code_new;
  input wire [RATE_W-1:0] load_carr_new;
  input wire [RATE_W-1:0] load_into_code;
  input wire [RATE_W-1:0] load_into_carr;
  input wire load_upd_valid;
  input wire [SEQ_W-1:0] load_upd_seq;
  input wire [KG_EPOCH_TAG_W-1:0] load_upd_tag;
  output wire rate_bad;
  output reg [KG_CPH_FRAC_W-1:0] frac_q;
  output reg [CTX_CHIP_W-1:0] chip_q;
  output reg epoch0_q;
  output reg [31:0] periods_q;
  output reg [RATE_W-1:0] code_rate_q;
  output reg [KG_NCO_W-1:0] carr_lo_q;
  output reg [KG_NCO_W-1:0] carr_hi_q;
  output reg carr_up_q;
  output reg carr_down_q;
  output reg [RATE_W-1:0] carr_rate_q;
  output reg [RATE_W-1:0] into_code_q;
  output reg [RATE_W-1:0] into_carr_q;
  output reg upd_used_q;
  output reg [SEQ_W-1:0] upd_seq_q;
  output reg late_q;
  output wire [KG_CPH_FRAC_W-1:0] frac1;
  output wire carry1;
  output wire carry2;
  output wire [CTX_CHIP_W-1:0] chip1;
  output wire epoch1;
  output wire applied;
  output wire [RATE_W-1:0] code_a;
  output wire [RATE_W-1:0] code_b;
  output wire [RATE_W-1:0] carr_a;
  output wire [RATE_W-1:0] carr_b;
  output wire [6:0] carr_top1;

  // pair step rate sums, code
  reg [RATE_W-1:0] code_twice_q;
  reg [RATE_W-1:0] code_twice_new_q;
  reg [RATE_W-1:0] code_mixed_q;

  // pair step rate sums, carrier
  reg [RATE_W-1:0] carr_new_q;
  reg [RATE_W:0] carr_twice_q;
  reg [RATE_W:0] carr_twice_new_q;
  reg [RATE_W:0] carr_mixed_q;

  // update copy
  reg [RATE_W-1:0] code_new_q;
  reg upd_pend_q;
  reg due_q;
  reg [KG_EPOCH_TAG_W-1:0] upd_tag_q;

  // a code period shorter than a block: the rate needs more than the period in units of 2^21
  wire [RATE_HI_W:0] need_cur = {1'b0, code_rate_q[RATE_W-2:RATE_LO_W]} +
      {{RATE_HI_W{1'b0}}, |code_rate_q[RATE_LO_W-1:0]};
  wire [RATE_HI_W:0] need_new = {1'b0, code_new_q[RATE_W-2:RATE_LO_W]} +
      {{RATE_HI_W{1'b0}}, |code_new_q[RATE_LO_W-1:0]};
  assign rate_bad = ({{(CTX_CHIP_W - RATE_HI_W - 1) {1'b0}}, need_cur} > period) |
      (upd_pend_q & ({{(CTX_CHIP_W - RATE_HI_W - 1) {1'b0}}, need_new} > period));

  // update due when (K - tag) mod 2^16 is below 2^15
  wire [KG_EPOCH_TAG_W-1:0] upd_dist = periods_q[KG_EPOCH_TAG_W-1:0] - upd_tag_q;

  wire chip_end = (chip_q == last_chip);
  wire [CTX_CHIP_W-1:0] chip_inc = chip_end ? {CTX_CHIP_W{1'b0}} : chip_q + 1'b1;
  // the flag that the update applies at the pair's first sample, epoch0_q & due_q, is kept as
  // a register of its own, set from the next values of both, so that its wide fan-out starts
  // at a register rather than behind a gate
  reg apply0_q;
  wire apply0 = apply0_q;
  // the carry of the first sample's step is a register too, set from the next phase and rate,
  // because the update select behind it reaches every rate and phase register of the lane
  reg carry1_q;

  wire [KG_CPH_FRAC_W:0] f1_cur;
  wire [KG_CPH_FRAC_W:0] f1_new;
  wire [KG_CPH_FRAC_W:0] f2_cc;
  wire [KG_CPH_FRAC_W:0] f2_cn;
  wire [KG_CPH_FRAC_W:0] f2_nn;

  kg_corr_add32 u_add_cur (
      .a  (frac_q),
      .b  ({1'b0, code_rate_q[RATE_W-2:0]}),
      .sum(f1_cur)
  );

  kg_corr_add32 u_add_new (
      .a  (frac_q),
      .b  ({1'b0, code_new_q[RATE_W-2:0]}),
      .sum(f1_new)
  );

  kg_corr_add32 u_add_cc (
      .a  (frac_q),
      .b  (code_twice_q),
      .sum(f2_cc)
  );

  kg_corr_add32 u_add_cn (
      .a  (frac_q),
      .b  (code_mixed_q),
      .sum(f2_cn)
  );

  kg_corr_add32 u_add_nn (
      .a  (frac_q),
      .b  (code_twice_new_q),
      .sum(f2_nn)
  );
  assign frac1  = apply0 ? f1_new[KG_CPH_FRAC_W-1:0] : f1_cur[KG_CPH_FRAC_W-1:0];
  assign carry1 = carry1_q;
  assign epoch1 = carry1 & chip_end;
  wire apply1 = epoch1 & due_q;
  wire [KG_CPH_FRAC_W:0] f2 = apply0 ? f2_nn : (apply1 ? f2_cn : f2_cc);
  assign carry2 = f2[KG_CPH_FRAC_W];
  assign chip1  = carry1 ? chip_inc : chip_q;
  wire [CTX_CHIP_W-1:0] chip2 = carry2 ? chip_inc : chip_q;
  wire epoch2 = carry2 & ~carry1 & chip_end;
  assign applied = apply0 | apply1;

  wire due_next = upd_pend_q & ~upd_dist[KG_EPOCH_TAG_W-1];
  wire epoch0_next = load ? load_ctx[CTX_EPOCH0] : ((~prepare & step) ? epoch2 : epoch0_q);

  wire apply0_next = epoch0_next & due_next;

  // next first-sample carry. The top of the three-word sum frac + pair step + rate exceeds
  // the pair step's own carry exactly when the rate carries out of the stepped phase. Without
  // an update the pair step's carry also decides whether the next pair applies one, so it
  // picks last.
  wire [RATE_W-1:0] rate_cur = {1'b0, code_rate_q[RATE_W-2:0]};
  wire [RATE_W-1:0] rate_new = {1'b0, code_new_q[RATE_W-2:0]};
  wire [1:0] top_nn;
  wire [1:0] top_cn;
  wire [1:0] top_cc_new;
  wire [1:0] top_cc_cur;

  kg_corr_lane_carry u_next_nn (
      .frac(frac_q),
      .step(code_twice_new_q),
      .rate(rate_new),
      .top (top_nn)
  );

  kg_corr_lane_carry u_next_cn (
      .frac(frac_q),
      .step(code_mixed_q),
      .rate(rate_new),
      .top (top_cn)
  );

  kg_corr_lane_carry u_next_cc_new (
      .frac(frac_q),
      .step(code_twice_q),
      .rate(rate_new),
      .top (top_cc_new)
  );

  kg_corr_lane_carry u_next_cc_cur (
      .frac(frac_q),
      .step(code_twice_q),
      .rate(rate_cur),
      .top (top_cc_cur)
  );

  wire next_nn = (top_nn > {1'b0, f2_nn[KG_CPH_FRAC_W]});
  wire next_cn = (top_cn > {1'b0, f2_cn[KG_CPH_FRAC_W]});
  wire apply_if_carry = ~carry1_q & chip_end & due_next;
  wire [1:0] top_cc_wrap = apply_if_carry ? top_cc_new : top_cc_cur;
  wire next_cc = f2_cc[KG_CPH_FRAC_W] ? (top_cc_wrap == 2'd2) : (top_cc_cur != 2'd0);

  wire [KG_CPH_FRAC_W:0] load_sum_cur;
  wire [KG_CPH_FRAC_W:0] load_sum_new;

  kg_corr_add32 u_add_load_cur (
      .a  (load_ctx[CTX_FRAC+:KG_CPH_FRAC_W]),
      .b  ({1'b0, load_ctx[CTX_CODE_RATE+:RATE_W-1]}),
      .sum(load_sum_cur)
  );

  kg_corr_add32 u_add_load_new (
      .a  (load_ctx[CTX_FRAC+:KG_CPH_FRAC_W]),
      .b  ({1'b0, load_code_new[RATE_W-2:0]}),
      .sum(load_sum_new)
  );

  reg carry1_next;

  always @(*) begin
    if (load) begin
      carry1_next = apply0_next ? load_sum_new[KG_CPH_FRAC_W] : load_sum_cur[KG_CPH_FRAC_W];
    end else if (~prepare & step) begin
      carry1_next = applied ? (apply0 ? next_nn : next_cn) : next_cc;
    end else begin
      carry1_next = apply0_next ? f1_new[KG_CPH_FRAC_W] : f1_cur[KG_CPH_FRAC_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply0_q <= 1'b0;
      carry1_q <= 1'b0;
    end else begin
      apply0_q <= apply0_next;
      carry1_q <= carry1_next;
    end
  end

  assign carr_a = apply0 ? carr_new_q : carr_rate_q;
  // the table index of the second sample needs only the top bits of its carrier phase
  wire carr_low_carry = (carr_a[24:0] > ~carr_lo_q[24:0]);
  assign carr_top1 = carr_lo_q[31:25] + carr_a[31:25] + {6'd0, carr_low_carry};
  // the three pair steps are added in parallel, then chosen once the epoch is known
  wire [KG_NCO_W:0] carr_sum_cc;
  wire [KG_NCO_W:0] carr_sum_cn;
  wire [KG_NCO_W:0] carr_sum_nn;

  kg_corr_add32 u_add_carr_cc (
      .a  (carr_lo_q),
      .b  (carr_twice_q[RATE_W-1:0]),
      .sum(carr_sum_cc)
  );

  kg_corr_add32 u_add_carr_cn (
      .a  (carr_lo_q),
      .b  (carr_mixed_q[RATE_W-1:0]),
      .sum(carr_sum_cn)
  );

  kg_corr_add32 u_add_carr_nn (
      .a  (carr_lo_q),
      .b  (carr_twice_new_q[RATE_W-1:0]),
      .sum(carr_sum_nn)
  );

  wire [KG_NCO_W-1:0] carr_lo2 = apply0 ? carr_sum_nn[KG_NCO_W-1:0] :
      (apply1 ? carr_sum_cn[KG_NCO_W-1:0] : carr_sum_cc[KG_NCO_W-1:0]);
  // the high word follows one cycle behind the low word, from the carry or borrow of each
  // pair step, because the low word's carry and the epoch select leave no time for its add;
  // the lane saves the context and the latch completes its high word only after that cycle
  wire carr_up_cc = ~carr_twice_q[RATE_W] & carr_sum_cc[KG_NCO_W];
  wire carr_up_cn = ~carr_mixed_q[RATE_W] & carr_sum_cn[KG_NCO_W];
  wire carr_up_nn = ~carr_twice_new_q[RATE_W] & carr_sum_nn[KG_NCO_W];
  wire carr_down_cc = carr_twice_q[RATE_W] & ~carr_sum_cc[KG_NCO_W];
  wire carr_down_cn = carr_mixed_q[RATE_W] & ~carr_sum_cn[KG_NCO_W];
  wire carr_down_nn = carr_twice_new_q[RATE_W] & ~carr_sum_nn[KG_NCO_W];
  wire carr_up2 = apply0 ? carr_up_nn : (apply1 ? carr_up_cn : carr_up_cc);
  wire carr_down2 = apply0 ? carr_down_nn : (apply1 ? carr_down_cn : carr_down_cc);

  wire [KG_NCO_W:0] carr_hi_sum;

  kg_corr_add32 u_add_carr_hi (
      .a  (carr_hi_q),
      .b  ({{(KG_NCO_W - 1) {carr_down_q}}, carr_up_q | carr_down_q}),
      .sum(carr_hi_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carr_hi_q   <= {KG_NCO_W{1'b0}};
      carr_up_q   <= 1'b0;
      carr_down_q <= 1'b0;
    end else if (load) begin
      carr_hi_q   <= load_ctx[CTX_CARR_HI+:KG_NCO_W];
      carr_up_q   <= 1'b0;
      carr_down_q <= 1'b0;
    end else begin
      carr_up_q   <= step & carr_up2;
      carr_down_q <= step & carr_down2;
      carr_hi_q   <= carr_hi_sum[KG_NCO_W-1:0];
    end
  end

  assign code_a = apply0 ? code_new_q : code_rate_q;
  assign code_b = applied ? code_new_q : code_rate_q;
  assign carr_b = applied ? carr_new_q : carr_rate_q;

  // the mixed rate sums: the carrier's is signed, so its top bit takes the carry of the
  // unsigned sum of the low words
  wire [RATE_W:0] code_mixed_sum;
  wire [RATE_W:0] carr_mixed_sum;

  kg_corr_add32 u_add_code_mixed (
      .a  ({1'b0, code_rate_q[RATE_W-2:0]}),
      .b  ({1'b0, code_new_q[RATE_W-2:0]}),
      .sum(code_mixed_sum)
  );

  kg_corr_add32 u_add_carr_mixed (
      .a  (carr_rate_q),
      .b  (carr_new_q),
      .sum(carr_mixed_sum)
  );

  // nco state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_q <= {KG_CPH_FRAC_W{1'b0}};
      chip_q <= {CTX_CHIP_W{1'b0}};
      epoch0_q <= 1'b0;
      periods_q <= 32'd0;
      code_rate_q <= {RATE_W{1'b0}};
      code_new_q <= {RATE_W{1'b0}};
      code_twice_q <= {RATE_W{1'b0}};
      code_twice_new_q <= {RATE_W{1'b0}};
      code_mixed_q <= {RATE_W{1'b0}};
      carr_lo_q <= {KG_NCO_W{1'b0}};
      carr_rate_q <= {RATE_W{1'b0}};
      carr_new_q <= {RATE_W{1'b0}};
      carr_twice_q <= {(RATE_W + 1) {1'b0}};
      carr_twice_new_q <= {(RATE_W + 1) {1'b0}};
      carr_mixed_q <= {(RATE_W + 1) {1'b0}};
      into_code_q <= {RATE_W{1'b0}};
      into_carr_q <= {RATE_W{1'b0}};
      upd_pend_q <= 1'b0;
      upd_used_q <= 1'b0;
      upd_seq_q <= {SEQ_W{1'b0}};
      upd_tag_q <= {KG_EPOCH_TAG_W{1'b0}};
      due_q <= 1'b0;
      late_q <= 1'b0;
    end else begin
      due_q  <= due_next;
      late_q <= (upd_dist != {KG_EPOCH_TAG_W{1'b0}});
      if (load) begin
        frac_q <= load_ctx[CTX_FRAC+:KG_CPH_FRAC_W];
        chip_q <= load_ctx[CTX_CHIP+:CTX_CHIP_W];
        epoch0_q <= load_ctx[CTX_EPOCH0];
        periods_q <= load_ctx[CTX_PERIODS+:32];
        code_rate_q <= load_ctx[CTX_CODE_RATE+:RATE_W];
        code_new_q <= load_code_new;
        carr_lo_q <= load_ctx[CTX_CARR_LO+:KG_NCO_W];
        carr_rate_q <= load_ctx[CTX_CARR_RATE+:RATE_W];
        carr_new_q <= load_carr_new;
        into_code_q <= load_into_code;
        into_carr_q <= load_into_carr;
        upd_pend_q <= load_upd_valid;
        upd_used_q <= 1'b0;
        upd_seq_q <= load_upd_seq;
        upd_tag_q <= load_upd_tag;
      end else if (prepare) begin
        // rate sums for the pair step, one add per cycle
        code_twice_q <= {code_rate_q[RATE_W-2:0], 1'b0};
        code_twice_new_q <= {code_new_q[RATE_W-2:0], 1'b0};
        code_mixed_q <= code_mixed_sum[RATE_W-1:0];
        carr_twice_q <= {carr_rate_q, 1'b0};
        carr_twice_new_q <= {carr_new_q, 1'b0};
        carr_mixed_q <= {
          carr_rate_q[RATE_W-1] ^ carr_new_q[RATE_W-1] ^ carr_mixed_sum[RATE_W],
          carr_mixed_sum[RATE_W-1:0]
        };
      end else if (step) begin
        frac_q <= f2[KG_CPH_FRAC_W-1:0];
        chip_q <= chip2;
        epoch0_q <= epoch2;
        carr_lo_q <= carr_lo2;
        into_code_q <= code_b;
        into_carr_q <= carr_b;
        if (epoch0_q | epoch1) begin
          periods_q <= periods_q + 1'b1;
        end
        if (applied) begin
          code_rate_q  <= code_new_q;
          code_twice_q <= code_twice_new_q;
          carr_rate_q  <= carr_new_q;
          carr_twice_q <= carr_twice_new_q;
          upd_pend_q   <= 1'b0;
          upd_used_q   <= 1'b1;
        end
      end
    end
  end


endmodule
