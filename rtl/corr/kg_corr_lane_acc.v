module kg_corr_lane_acc (
    clk,
    rst_n,
    flush,
    load,
    load_acc,
    load_dflags,
    load_dmiss,
    spc_e,
    spc_v,
    boc,
    dry,
    block_flags,
    chan,
    band,
    chan_gen,
    block,
    in_valid,
    in_samples,
    in_window,
    in_frac0,
    in_frac1,
    in_chip1,
    in_phase0,
    in_phase1,
    in_epoch0,
    in_epoch1,
    meta_periods,
    meta_offset,
    meta_late,
    meta_code_rate,
    meta_carr_rate,
    busy,
    save_acc,
    save_dflags,
    save_dmiss,
    dump_valid,
    dump_rec,
    dump_ack
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"

  localparam integer TOP_W = 4;
  localparam integer PH_W = 7;
  localparam integer VAL_W = 5;
  localparam integer TAB_W = 6;
  localparam integer MIX_W = 11;
  localparam integer SUM_W = 12;
  localparam integer OFS_W = KG_BLK_LOG2;
  localparam integer OFFSET_W = 7;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire load;
  input wire [CTX_ACC_W-1:0] load_acc;
  input wire [KG_FLAG_W-1:0] load_dflags;
  input wire load_dmiss;
  input wire [CTX_SPC_W-1:0] spc_e;
  input wire [CTX_SPC_W-1:0] spc_v;
  input wire boc;
  input wire dry;
  input wire [KG_FLAG_W-1:0] block_flags;
  input wire [KG_CH_W-1:0] chan;
  input wire [1:0] band;
  input wire [KG_CHGEN_W-1:0] chan_gen;
  input wire [31:0] block;
  input wire in_valid;
  input wire [2*KG_SMP_W-1:0] in_samples;
  input wire [CTX_WIN_W-1:0] in_window;
  input wire [TOP_W-1:0] in_frac0;
  input wire [TOP_W-1:0] in_frac1;
  input wire in_chip1;
  input wire [PH_W-1:0] in_phase0;
  input wire [PH_W-1:0] in_phase1;
  input wire in_epoch0;
  input wire in_epoch1;
  input wire [31:0] meta_periods;
  input wire [OFS_W-1:0] meta_offset;
  input wire meta_late;
  input wire [KG_NCO_W-1:0] meta_code_rate;
  input wire [KG_NCO_W-1:0] meta_carr_rate;
  output wire busy;
  output wire [CTX_ACC_W-1:0] save_acc;
  output wire [KG_FLAG_W-1:0] save_dflags;
  output wire save_dmiss;
  output reg dump_valid;
  output reg [KG_REC_W-1:0] dump_rec;
  input wire dump_ack;

  integer t;
  integer s;

  // tap offsets in sixteenths of a chip
  wire [CTX_SPC_W-1:0] e_lim = (spc_e > 5'd24) ? 5'd24 : spc_e;
  wire [CTX_SPC_W-1:0] v_lim = (spc_v > 5'd24) ? 5'd24 : spc_v;
  reg signed [OFFSET_W-1:0] tap_offset[0:KG_TAPS-1];

  always @(*) begin
    tap_offset[KG_TAP_VE] = $signed({2'b00, v_lim});
    tap_offset[KG_TAP_E]  = $signed({2'b00, e_lim});
    tap_offset[KG_TAP_P]  = {OFFSET_W{1'b0}};
    tap_offset[KG_TAP_L]  = -$signed({2'b00, e_lim});
    tap_offset[KG_TAP_VL] = -$signed({2'b00, v_lim});
  end

  // stage 1: tap chips and carrier table
  wire [TOP_W-1:0] frac_top [0:1];
  wire [ PH_W-1:0] phase_top[0:1];
  assign frac_top[0]  = in_frac0;
  assign frac_top[1]  = in_frac1;
  assign phase_top[0] = in_phase0;
  assign phase_top[1] = in_phase1;

  wire [7:0] window_pad = {2'b00, in_window};
  reg [KG_TAPS-1:0] chips_s1[0:1];
  reg [KG_TAPS-1:0] chips_c[0:1];
  reg [5:0] table_index[0:1];
  reg signed [OFFSET_W-1:0] tap_pos;
  reg [2:0] win_index;

  always @(*) begin
    for (s = 0; s < 2; s = s + 1) begin
      for (t = 0; t < KG_TAPS; t = t + 1) begin
        tap_pos = $signed({3'b000, frac_top[s]}) + tap_offset[t];
        win_index = 3'd2 + ((s == 1) ? {2'b00, in_chip1} : 3'd0) + {tap_pos[OFFSET_W-1], tap_pos[5:4]};
        chips_c[s][t] = window_pad[win_index] ^ (boc & tap_pos[3]);
      end
      table_index[s] = phase_top[s][PH_W-1:1] + {5'd0, phase_top[s][0]};
    end
  end

  wire signed [TAB_W-1:0] cos0;
  wire signed [TAB_W-1:0] sin0;
  wire signed [TAB_W-1:0] cos1;
  wire signed [TAB_W-1:0] sin1;

  kg_corr_sincos u_table0 (
      .index  (table_index[0]),
      .cos_val(cos0),
      .sin_val(sin0)
  );

  kg_corr_sincos u_table1 (
      .index  (table_index[1]),
      .cos_val(cos1),
      .sin_val(sin1)
  );

  reg valid_s1;
  reg ep0_s1;
  reg ep1_s1;
  reg signed [VAL_W-1:0] i_s1[0:1];
  reg signed [VAL_W-1:0] q_s1[0:1];
  reg signed [TAB_W-1:0] cos_s1[0:1];
  reg signed [TAB_W-1:0] sin_s1[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      ep0_s1   <= 1'b0;
      ep1_s1   <= 1'b0;
      for (s = 0; s < 2; s = s + 1) begin
        chips_s1[s] <= {KG_TAPS{1'b0}};
        i_s1[s] <= {VAL_W{1'b0}};
        q_s1[s] <= {VAL_W{1'b0}};
        cos_s1[s] <= {TAB_W{1'b0}};
        sin_s1[s] <= {TAB_W{1'b0}};
      end
    end else begin
      valid_s1 <= in_valid & ~flush;
      ep0_s1 <= in_epoch0;
      ep1_s1 <= in_epoch1;
      chips_s1[0] <= chips_c[0];
      chips_s1[1] <= chips_c[1];
      // sample value 2c + 1
      i_s1[0] <= $signed({in_samples[3:0], 1'b1});
      q_s1[0] <= $signed({in_samples[7:4], 1'b1});
      i_s1[1] <= $signed({in_samples[11:8], 1'b1});
      q_s1[1] <= $signed({in_samples[15:12], 1'b1});
      cos_s1[0] <= cos0;
      sin_s1[0] <= sin0;
      cos_s1[1] <= cos1;
      sin_s1[1] <= sin1;
    end
  end

  // stage 2: carrier wipe-off
  reg valid_s2;
  reg ep0_s2;
  reg ep1_s2;
  reg [KG_TAPS-1:0] chips_s2[0:1];
  reg signed [MIX_W-1:0] wi_s2[0:1];
  reg signed [MIX_W-1:0] wq_s2[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      ep0_s2   <= 1'b0;
      ep1_s2   <= 1'b0;
      for (s = 0; s < 2; s = s + 1) begin
        chips_s2[s] <= {KG_TAPS{1'b0}};
        wi_s2[s] <= {MIX_W{1'b0}};
        wq_s2[s] <= {MIX_W{1'b0}};
      end
    end else begin
      valid_s2 <= valid_s1 & ~flush;
      ep0_s2   <= ep0_s1;
      ep1_s2   <= ep1_s1;
      for (s = 0; s < 2; s = s + 1) begin
        chips_s2[s] <= chips_s1[s];
        if (dry) begin
          wi_s2[s] <= {MIX_W{1'b0}};
          wq_s2[s] <= {MIX_W{1'b0}};
        end else begin
          wi_s2[s] <= i_s1[s] * cos_s1[s] + q_s1[s] * sin_s1[s];
          wq_s2[s] <= q_s1[s] * cos_s1[s] - i_s1[s] * sin_s1[s];
        end
      end
    end
  end

  // stage 3: code wipe-off, split at the epoch
  reg valid_s3;
  reg epoch_s3;
  reg signed [SUM_W-1:0] old_i_s3[0:KG_TAPS-1];
  reg signed [SUM_W-1:0] old_q_s3[0:KG_TAPS-1];
  reg signed [SUM_W-1:0] new_i_s3[0:KG_TAPS-1];
  reg signed [SUM_W-1:0] new_q_s3[0:KG_TAPS-1];
  reg signed [SUM_W-1:0] xi[0:KG_TAPS-1][0:1];
  reg signed [SUM_W-1:0] xq[0:KG_TAPS-1][0:1];

  always @(*) begin
    for (t = 0; t < KG_TAPS; t = t + 1) begin
      for (s = 0; s < 2; s = s + 1) begin
        xi[t][s] = chips_s2[s][t] ? -$signed({wi_s2[s][MIX_W-1], wi_s2[s]}) :
            $signed({wi_s2[s][MIX_W-1], wi_s2[s]});
        xq[t][s] = chips_s2[s][t] ? -$signed({wq_s2[s][MIX_W-1], wq_s2[s]}) :
            $signed({wq_s2[s][MIX_W-1], wq_s2[s]});
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      epoch_s3 <= 1'b0;
      for (t = 0; t < KG_TAPS; t = t + 1) begin
        old_i_s3[t] <= {SUM_W{1'b0}};
        old_q_s3[t] <= {SUM_W{1'b0}};
        new_i_s3[t] <= {SUM_W{1'b0}};
        new_q_s3[t] <= {SUM_W{1'b0}};
      end
    end else begin
      valid_s3 <= valid_s2 & ~flush;
      epoch_s3 <= valid_s2 & (ep0_s2 | ep1_s2);
      for (t = 0; t < KG_TAPS; t = t + 1) begin
        if (ep0_s2) begin
          old_i_s3[t] <= {SUM_W{1'b0}};
          old_q_s3[t] <= {SUM_W{1'b0}};
          new_i_s3[t] <= xi[t][0] + xi[t][1];
          new_q_s3[t] <= xq[t][0] + xq[t][1];
        end else if (ep1_s2) begin
          old_i_s3[t] <= xi[t][0];
          old_q_s3[t] <= xq[t][0];
          new_i_s3[t] <= xi[t][1];
          new_q_s3[t] <= xq[t][1];
        end else begin
          old_i_s3[t] <= xi[t][0] + xi[t][1];
          old_q_s3[t] <= xq[t][0] + xq[t][1];
          new_i_s3[t] <= {SUM_W{1'b0}};
          new_q_s3[t] <= {SUM_W{1'b0}};
        end
      end
    end
  end

  // stage 4: accumulate, close the dump at the epoch
  reg [KG_ACC_W-1:0] acc_i[0:KG_TAPS-1];
  reg [KG_ACC_W-1:0] acc_q[0:KG_TAPS-1];
  reg [KG_FLAG_W-1:0] dflags_q;
  reg dmiss_q;
  reg [KG_ACC_W-1:0] close_i[0:KG_TAPS-1];
  reg [KG_ACC_W-1:0] close_q[0:KG_TAPS-1];

  genvar g;
  generate
    for (g = 0; g < KG_TAPS; g = g + 1) begin : g_sum
      wire [KG_ACC_W:0] sum_i;
      wire [KG_ACC_W:0] sum_q;

      kg_corr_add32 u_add_i (
          .a  (acc_i[g]),
          .b  ({{(KG_ACC_W - SUM_W) {old_i_s3[g][SUM_W-1]}}, old_i_s3[g]}),
          .sum(sum_i)
      );

      kg_corr_add32 u_add_q (
          .a  (acc_q[g]),
          .b  ({{(KG_ACC_W - SUM_W) {old_q_s3[g][SUM_W-1]}}, old_q_s3[g]}),
          .sum(sum_q)
      );

      always @(*) begin
        close_i[g] = sum_i[KG_ACC_W-1:0];
        close_q[g] = sum_q[KG_ACC_W-1:0];
      end
    end
  endgenerate

  wire touched = (meta_offset != {OFS_W{1'b0}});
  wire [KG_FLAG_W-1:0] close_flags = dflags_q | (touched ? block_flags : {KG_FLAG_W{1'b0}});
  wire close_miss = dmiss_q | (touched & dry);
  reg [KG_REC_W-1:0] rec_c;

  always @(*) begin
    rec_c = {KG_REC_W{1'b0}};
    rec_c[3:0] = KG_REC_TYPE_DUMP[3:0];
    rec_c[13:8] = chan;
    rec_c[15:14] = band;
    rec_c[23:16] = chan_gen;
    rec_c[27:24] = close_flags;
    rec_c[28] = close_miss;
    rec_c[29] = meta_late;
    rec_c[32+:32] = meta_periods;
    rec_c[64+:32] = block;
    rec_c[96+:OFS_W] = meta_offset;
    for (t = 0; t < KG_TAPS; t = t + 1) begin
      rec_c[(4+2*t)*32+:32] = close_i[t];
      rec_c[(5+2*t)*32+:32] = close_q[t];
    end
    rec_c[14*32+:32] = meta_code_rate;
    rec_c[15*32+:32] = meta_carr_rate;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 0; t < KG_TAPS; t = t + 1) begin
        acc_i[t] <= {KG_ACC_W{1'b0}};
        acc_q[t] <= {KG_ACC_W{1'b0}};
      end
      dflags_q <= {KG_FLAG_W{1'b0}};
      dmiss_q <= 1'b0;
      dump_valid <= 1'b0;
      dump_rec <= {KG_REC_W{1'b0}};
    end else begin
      if (dump_ack) begin
        dump_valid <= 1'b0;
      end
      if (load) begin
        for (t = 0; t < KG_TAPS; t = t + 1) begin
          acc_i[t] <= load_acc[(2*t)*KG_ACC_W+:KG_ACC_W];
          acc_q[t] <= load_acc[(2*t+1)*KG_ACC_W+:KG_ACC_W];
        end
        dflags_q <= load_dflags;
        dmiss_q  <= load_dmiss;
      end else if (valid_s3 & ~flush) begin
        if (epoch_s3) begin
          for (t = 0; t < KG_TAPS; t = t + 1) begin
            acc_i[t] <= {{(KG_ACC_W - SUM_W) {new_i_s3[t][SUM_W-1]}}, new_i_s3[t]};
            acc_q[t] <= {{(KG_ACC_W - SUM_W) {new_q_s3[t][SUM_W-1]}}, new_q_s3[t]};
          end
          dflags_q <= block_flags;
          dmiss_q <= dry;
          dump_valid <= 1'b1;
          dump_rec <= rec_c;
        end else begin
          for (t = 0; t < KG_TAPS; t = t + 1) begin
            acc_i[t] <= close_i[t];
            acc_q[t] <= close_q[t];
          end
        end
      end
    end
  end

  assign busy = valid_s1 | valid_s2 | valid_s3;
  assign save_dflags = dflags_q | block_flags;
  assign save_dmiss = dmiss_q | dry;

  generate
    for (g = 0; g < KG_TAPS; g = g + 1) begin : g_save
      assign save_acc[(2*g)*KG_ACC_W+:KG_ACC_W]   = acc_i[g];
      assign save_acc[(2*g+1)*KG_ACC_W+:KG_ACC_W] = acc_q[g];
    end
  endgenerate

endmodule
