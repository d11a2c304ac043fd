module kg_acq_accum (
    clk,
    rst_n,
    size,
    exclusion,
    search_start,
    pass_start,
    tag_push,
    tag_data,
    fft_out_valid,
    fft_out_first,
    fft_out_last,
    fft_out_data,
    fft_out_index,
    fft_out_exp,
    code_wr_valid,
    prod_wr_valid,
    spec_wr_index,
    prod_wr_index,
    spec_wr_data,
    fwd_written,
    code_written,
    search_done,
    pass_done,
    code_exp,
    pair_exp,
    peak_value,
    peak_phase,
    peak_bin,
    second_value,
    second_phase,
    floor_value,
    peak_sum,
    peak_refused
);

  `include "kg_defs.vh"

  parameter integer LOG2_MAX = 14;

  localparam integer LANES = KG_FFT_LANES;
  localparam integer DW = KG_FFT_DW;
  localparam integer SPEC_W = 16;
  localparam integer PROD_W = 2 * SPEC_W;
  localparam integer PAIR_W = 12;
  localparam integer TAG_W = 16;
  localparam integer SUM_W = 32;
  localparam integer MAG_W = 28;
  localparam integer BIN_W = SUM_W + LOG2_MAX;
  localparam integer TAGS = 8;
  localparam [1:0] KIND_CODE = 2'd0;
  localparam [1:0] KIND_FWD = 2'd1;
  localparam [1:0] KIND_INV = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire size;
  input wire [15:0] exclusion;
  input wire search_start;
  input wire pass_start;
  input wire tag_push;
  input wire [TAG_W-1:0] tag_data;
  input wire fft_out_valid;
  input wire fft_out_first;
  input wire fft_out_last;
  input wire [LANES*2*DW-1:0] fft_out_data;
  input wire [LANES*LOG2_MAX-1:0] fft_out_index;
  input wire [KG_FFT_EXP_W-1:0] fft_out_exp;
  output wire code_wr_valid;
  output wire [1:0] prod_wr_valid;
  output wire [LANES*LOG2_MAX-1:0] spec_wr_index;
  output wire [LANES*LOG2_MAX-1:0] prod_wr_index;
  output wire [LANES*PROD_W-1:0] spec_wr_data;
  output reg [PAIR_W-1:0] fwd_written;
  output reg code_written;
  output reg search_done;
  output wire pass_done;
  output reg [KG_FFT_EXP_W-1:0] code_exp;
  output reg [KG_FFT_EXP_W:0] pair_exp;
  output wire [SUM_W-1:0] peak_value;
  output wire [LOG2_MAX-1:0] peak_phase;
  output wire [7:0] peak_bin;
  output wire [SUM_W-1:0] second_value;
  output wire [LOG2_MAX-1:0] second_phase;
  output wire [SUM_W-1:0] floor_value;
  output wire [BIN_W-1:0] peak_sum;
  output wire peak_refused;

  integer l;

  // transform tags, pushed at input and popped at output
  reg [TAG_W-1:0] tag_mem[0:TAGS-1];
  reg [2:0] tag_wr;
  reg [2:0] tag_rd;
  wire [TAG_W-1:0] tag_head;

  assign tag_head = tag_mem[tag_rd];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_wr <= 3'd0;
      tag_rd <= 3'd0;
    end else if (search_start) begin
      tag_wr <= 3'd0;
      tag_rd <= 3'd0;
    end else begin
      if (tag_push) begin
        tag_wr <= tag_wr + 1'b1;
      end
      if (fft_out_valid && fft_out_last) begin
        tag_rd <= tag_rd + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (tag_push) begin
      tag_mem[tag_wr] <= tag_data;
    end
  end

  // stage 1: output beat and its tag
  reg v1;
  reg first1;
  reg last1;
  reg [1:0] kind1;
  reg [1:0] slot1;
  reg first_ms1;
  reg last_ms1;
  reg first_bin1;
  reg last_bin1;
  reg [LANES*2*DW-1:0] data1;
  reg [LANES*LOG2_MAX-1:0] index1;
  reg [KG_FFT_EXP_W-1:0] exp1;
  reg [KG_FFT_EXP_W-1:0] fwd_exp[0:3];
  reg pair_exp_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1 <= 1'b0;
      first1 <= 1'b0;
      last1 <= 1'b0;
    end else begin
      v1 <= fft_out_valid;
      first1 <= fft_out_valid && fft_out_first;
      last1 <= fft_out_valid && fft_out_last;
    end
  end

  always @(posedge clk) begin
    kind1 <= tag_head[15:14];
    slot1 <= tag_head[13:12];
    first_ms1 <= tag_head[3];
    last_ms1 <= tag_head[2];
    first_bin1 <= tag_head[1];
    last_bin1 <= tag_head[0];
    data1 <= fft_out_data;
    index1 <= fft_out_index;
    exp1 <= fft_out_exp;
  end

  // the tag's bin field is for the feed's bookkeeping only
  wire unused_tag_bin = &{1'b0, tag_head[11:4], 1'b0};

  // exponents
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_exp <= {KG_FFT_EXP_W{1'b0}};
      fwd_exp[0] <= {KG_FFT_EXP_W{1'b0}};
      fwd_exp[1] <= {KG_FFT_EXP_W{1'b0}};
      fwd_exp[2] <= {KG_FFT_EXP_W{1'b0}};
      fwd_exp[3] <= {KG_FFT_EXP_W{1'b0}};
      pair_exp <= {(KG_FFT_EXP_W + 1) {1'b0}};
      pair_exp_valid <= 1'b0;
    end else if (search_start) begin
      pair_exp_valid <= 1'b0;
    end else if (v1 && first1) begin
      case (kind1)
        KIND_CODE: code_exp <= exp1;
        KIND_FWD:  fwd_exp[slot1] <= exp1;
        default: begin
          if (!pair_exp_valid) begin
            pair_exp <= fwd_exp[slot1] + exp1;
            pair_exp_valid <= 1'b1;
          end
        end
      endcase
    end
  end

  // stage 2: rounding to 16 bits
  reg v2;
  reg last2;
  reg [1:0] kind2;
  reg [1:0] slot2;
  reg first_ms2;
  reg last_ms2;
  reg first_bin2;
  reg last_bin2;
  reg [LOG2_MAX-1:0] index2[0:LANES-1];
  reg signed [SPEC_W-1:0] re2[0:LANES-1];
  reg signed [SPEC_W-1:0] im2[0:LANES-1];
  reg [KG_FFT_EXP_W:0] pexp2;

  function signed [SPEC_W-1:0] round16;
    input signed [DW-1:0] value;
    reg signed [DW:0] shifted;
    begin
      shifted = ($signed({value[DW-1], value}) + 23'sd32) >>> 6;
      if (shifted > 23'sd32767) begin
        round16 = 16'sd32767;
      end else begin
        round16 = shifted[SPEC_W-1:0];
      end
    end
  endfunction

  // the negated rounding in one step: -floor((v + 32) / 64) = floor((31 - v) / 64), held to
  // plus or minus 32,767 as the negation of the saturated rounding is
  function signed [SPEC_W-1:0] round16_negated;
    input signed [DW-1:0] value;
    reg signed [DW:0] shifted;
    begin
      shifted = ($signed(~{value[DW-1], value}) + 23'sd32) >>> 6;
      if (shifted > 23'sd32767) begin
        round16_negated = 16'sd32767;
      end else if (shifted < -23'sd32767) begin
        round16_negated = -16'sd32767;
      end else begin
        round16_negated = shifted[SPEC_W-1:0];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2 <= 1'b0;
      last2 <= 1'b0;
    end else begin
      v2 <= v1;
      last2 <= last1;
    end
  end

  always @(posedge clk) begin
    kind2 <= kind1;
    slot2 <= slot1;
    first_ms2 <= first_ms1;
    last_ms2 <= last_ms1;
    first_bin2 <= first_bin1;
    last_bin2 <= last_bin1;
    pexp2 <= fwd_exp[slot1] + exp1;
    for (l = 0; l < LANES; l = l + 1) begin
      index2[l] <= index1[l*LOG2_MAX+:LOG2_MAX];
      re2[l] <= round16(data1[l*2*DW+:DW]);
      if (kind1 == KIND_CODE) begin
        im2[l] <= round16_negated(data1[l*2*DW+DW+:DW]);
      end else begin
        im2[l] <= round16(data1[l*2*DW+DW+:DW]);
      end
    end
  end

  // spectrum writes
  wire [LOG2_MAX-1:0] slot_offset2;
  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_spec
      assign spec_wr_index[g*LOG2_MAX+:LOG2_MAX] = index2[g];
      assign prod_wr_index[g*LOG2_MAX+:LOG2_MAX] = index2[g] | slot_offset2;
      assign spec_wr_data[g*PROD_W+:PROD_W] = {im2[g], re2[g]};
    end
  endgenerate

  assign code_wr_valid = v2 && (kind2 == KIND_CODE);
  assign prod_wr_valid[0] = v2 && (kind2 == KIND_FWD) && !slot2[0];
  assign prod_wr_valid[1] = v2 && (kind2 == KIND_FWD) && slot2[0];
  generate
    if (LOG2_MAX > 12) begin : g_slot_high
      assign slot_offset2 = {{(LOG2_MAX - 13) {1'b0}}, slot2[1], 12'd0};
    end else begin : g_slot_none
      wire unused_slot_bit = slot2[1];
      assign slot_offset2 = {LOG2_MAX{1'b0}};
    end
  endgenerate

  // written counts, one cycle after the bank takes the last write
  reg code_last3;
  reg fwd_last3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_last3 <= 1'b0;
      fwd_last3 <= 1'b0;
      code_written <= 1'b0;
      fwd_written <= {PAIR_W{1'b0}};
    end else if (search_start) begin
      code_last3 <= 1'b0;
      fwd_last3 <= 1'b0;
      code_written <= 1'b0;
      fwd_written <= {PAIR_W{1'b0}};
    end else begin
      code_last3 <= last2 && (kind2 == KIND_CODE);
      fwd_last3  <= last2 && (kind2 == KIND_FWD);
      if (code_last3) begin
        code_written <= 1'b1;
      end
      if (fwd_last3) begin
        fwd_written <= fwd_written + 1'b1;
      end
    end
  end

  // stages 3 to 7: squared magnitude and alignment. Each square is split at bit 8 of the
  // operand, and the alignment shifts in one stage and saturates in the next.
  localparam integer PART_W = SPEC_W + 9;
  localparam integer WIDE_W = 2 * MAG_W;
  localparam integer SHIFT_W = KG_FFT_EXP_W + 3;
  localparam integer NC_LOW_W = 16;
  localparam signed [SHIFT_W-1:0] SHIFT_LIMIT = 9'sd27;

  reg [9:3] v_q;
  reg [10:3] last_q;
  reg [7:3] first_ms_q;
  reg [9:3] last_ms_q;
  reg [9:3] first_bin_q;
  reg [9:3] last_bin_q;
  reg [LOG2_MAX-1:0] index_q[3:10][0:LANES-1];
  reg signed [PART_W-1:0] re_high3[0:LANES-1];
  reg signed [PART_W-1:0] re_low3[0:LANES-1];
  reg signed [PART_W-1:0] im_high3[0:LANES-1];
  reg signed [PART_W-1:0] im_low3[0:LANES-1];
  reg [PART_W-2:0] high_sum4[0:LANES-1];
  reg signed [PART_W:0] low_sum4[0:LANES-1];
  reg [MAG_W-1:0] mag5[0:LANES-1];
  reg [WIDE_W-1:0] wide6[0:LANES-1];
  reg [LANES-1:0] zero6;
  reg beyond6;
  reg [MAG_W-1:0] aligned7[0:LANES-1];
  reg signed [SHIFT_W-1:0] shift_q[3:5];
  wire [PART_W-2:0] mag_high_w[0:LANES-1];
  wire signed [8:0] re_high_w[0:LANES-1];
  wire signed [8:0] re_low_w[0:LANES-1];
  wire signed [8:0] im_high_w[0:LANES-1];
  wire signed [8:0] im_low_w[0:LANES-1];

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_mag
      assign re_high_w[g] = {re2[g][SPEC_W-1], re2[g][SPEC_W-1:8]};
      assign re_low_w[g] = {1'b0, re2[g][7:0]};
      assign im_high_w[g] = {im2[g][SPEC_W-1], im2[g][SPEC_W-1:8]};
      assign im_low_w[g] = {1'b0, im2[g][7:0]};
      assign mag_high_w[g] = high_sum4[g] + {
        {(PART_W - 1 - (PART_W - 7)) {low_sum4[g][PART_W]}}, low_sum4[g][PART_W:8]
      };
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_q <= 7'd0;
      last_q <= 8'd0;
    end else begin
      v_q <= {v_q[8:3], v2 && (kind2 == KIND_INV)};
      last_q <= {last_q[9:3], last2 && (kind2 == KIND_INV)};
    end
  end

  always @(posedge clk) begin
    first_ms_q <= {first_ms_q[6:3], first_ms2};
    last_ms_q <= {last_ms_q[8:3], last_ms2};
    first_bin_q <= {first_bin_q[8:3], first_bin2};
    last_bin_q <= {last_bin_q[8:3], last_bin2};
    shift_q[3] <= {1'b0, pexp2, 1'b0} - {1'b0, pair_exp, 1'b0};
    shift_q[4] <= shift_q[3];
    shift_q[5] <= shift_q[4];
    beyond6 <= !shift_q[5][SHIFT_W-1] && (shift_q[5] > SHIFT_LIMIT);
    for (l = 0; l < LANES; l = l + 1) begin
      index_q[3][l] <= index2[l];
      re_high3[l] <= re2[l] * re_high_w[l];
      re_low3[l] <= re2[l] * re_low_w[l];
      im_high3[l] <= im2[l] * im_high_w[l];
      im_low3[l] <= im2[l] * im_low_w[l];
      // the upper and the lower partial products of both squares are summed apart, so the
      // magnitude needs only a 24-bit add in the next stage
      high_sum4[l] <= re_high3[l][PART_W-2:0] + im_high3[l][PART_W-2:0];
      low_sum4[l] <= {re_low3[l][PART_W-1], re_low3[l]} + {im_low3[l][PART_W-1], im_low3[l]};
      mag5[l] <= {mag_high_w[l], low_sum4[l][7:4]};
      zero6[l] <= (mag5[l] == {MAG_W{1'b0}});
      if (!shift_q[5][SHIFT_W-1]) begin
        wide6[l] <= {{MAG_W{1'b0}}, mag5[l]} << shift_q[5][4:0];
      end else begin
        wide6[l] <= {{MAG_W{1'b0}}, mag5[l] >> (-shift_q[5])};
      end
      if (beyond6) begin
        aligned7[l] <= zero6[l] ? {MAG_W{1'b0}} : {MAG_W{1'b1}};
      end else if (wide6[l][WIDE_W-1:MAG_W] != {MAG_W{1'b0}}) begin
        aligned7[l] <= {MAG_W{1'b1}};
      end else begin
        aligned7[l] <= wide6[l][MAG_W-1:0];
      end
    end
    for (l = 0; l < LANES; l = l + 1) begin
      index_q[4][l]  <= index_q[3][l];
      index_q[5][l]  <= index_q[4][l];
      index_q[6][l]  <= index_q[5][l];
      index_q[7][l]  <= index_q[6][l];
      index_q[8][l]  <= index_q[7][l];
      index_q[9][l]  <= index_q[8][l];
      index_q[10][l] <= index_q[9][l];
    end
  end

  // non-coherent sum, read at stage 4, added in stages 8 and 9 and written at stage 9; the
  // add is split at bit 16 and saturates on the carry of the high half
  wire [LANES*LOG2_MAX-1:0] nc_rd_index;
  wire [LANES*LOG2_MAX-1:0] nc_wr_index;
  wire [LANES*SUM_W-1:0] nc_wr_data;
  wire [LANES*SUM_W-1:0] nc_rd_data;
  reg [NC_LOW_W:0] nc_low8[0:LANES-1];
  reg [SUM_W-1:NC_LOW_W] nc_high8[0:LANES-1];
  reg [MAG_W-1:NC_LOW_W] aligned_high8[0:LANES-1];
  reg [SUM_W-1:0] sum9[0:LANES-1];
  wire [SUM_W-1:0] nc_old_w[0:LANES-1];
  wire [SUM_W-NC_LOW_W:0] nc_high_sum_w[0:LANES-1];

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_nc
      assign nc_rd_index[g*LOG2_MAX+:LOG2_MAX] = index_q[4][g];
      assign nc_wr_index[g*LOG2_MAX+:LOG2_MAX] = index_q[9][g];
      assign nc_wr_data[g*SUM_W+:SUM_W] = sum9[g];
      assign nc_old_w[g] = first_ms_q[7] ? {SUM_W{1'b0}} : nc_rd_data[g*SUM_W+:SUM_W];
      assign nc_high_sum_w[g] = {1'b0, nc_high8[g]} +
          {{(SUM_W - MAG_W + 1) {1'b0}}, aligned_high8[g]} +
          {{(SUM_W - NC_LOW_W) {1'b0}}, nc_low8[g][NC_LOW_W]};
    end
  endgenerate

  kg_acq_bank #(
      .WIDTH(SUM_W),
      .LOG2_MAX(LOG2_MAX)
  ) u_nc (
      .clk(clk),
      .rst_n(rst_n),
      .size(size),
      .wr_valid(v_q[9] && !last_ms_q[9]),
      .wr_index(nc_wr_index),
      .wr_data(nc_wr_data),
      .rd_valid(v_q[4] && !first_ms_q[4]),
      .rd_index(nc_rd_index),
      .rd_data(nc_rd_data)
  );

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      nc_low8[l] <= {1'b0, nc_old_w[l][NC_LOW_W-1:0]} + {1'b0, aligned7[l][NC_LOW_W-1:0]};
      nc_high8[l] <= nc_old_w[l][SUM_W-1:NC_LOW_W];
      aligned_high8[l] <= aligned7[l][MAG_W-1:NC_LOW_W];
      if (nc_high_sum_w[l][SUM_W-NC_LOW_W]) begin
        sum9[l] <= {SUM_W{1'b1}};
      end else begin
        sum9[l] <= {nc_high_sum_w[l][SUM_W-NC_LOW_W-1:0], nc_low8[l][NC_LOW_W-1:0]};
      end
    end
  end

  // profile, read at stage 6 or by the pass, written at stage 10
  wire pass_run;
  wire [LANES*LOG2_MAX-1:0] pass_index;
  wire [LANES*LOG2_MAX-1:0] prof_rd_index;
  wire [LANES*LOG2_MAX-1:0] prof_wr_index;
  wire [LANES*SUM_W-1:0] prof_wr_data;
  wire [LANES*SUM_W-1:0] prof_rd_data;
  reg v10;
  reg last_bin10;
  reg [SUM_W-1:0] prof_value10[0:LANES-1];
  reg [SUM_W-1:0] final10[0:LANES-1];
  wire [SUM_W-1:0] old_value_w[0:LANES-1];
  wire [LANES*SUM_W-1:0] peak_final;
  wire [LANES*LOG2_MAX-1:0] peak_index_in;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_prof
      assign prof_rd_index[g*LOG2_MAX+:LOG2_MAX] =
          pass_run ? pass_index[g*LOG2_MAX+:LOG2_MAX] : index_q[6][g];
      assign prof_wr_index[g*LOG2_MAX+:LOG2_MAX] = index_q[10][g];
      assign prof_wr_data[g*SUM_W+:SUM_W] = prof_value10[g];
      assign old_value_w[g] = prof_rd_data[g*SUM_W+:SUM_W];
      assign peak_final[g*SUM_W+:SUM_W] = final10[g];
      assign peak_index_in[g*LOG2_MAX+:LOG2_MAX] = index_q[10][g];
    end
  endgenerate

  kg_acq_bank #(
      .WIDTH(SUM_W),
      .LOG2_MAX(LOG2_MAX)
  ) u_profile (
      .clk(clk),
      .rst_n(rst_n),
      .size(size),
      .wr_valid(v10),
      .wr_index(prof_wr_index),
      .wr_data(prof_wr_data),
      .rd_valid(pass_run || (v_q[6] && last_ms_q[6] && !first_bin_q[6])),
      .rd_index(prof_rd_index),
      .rd_data(prof_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v10 <= 1'b0;
      last_bin10 <= 1'b0;
    end else begin
      v10 <= v_q[9] && last_ms_q[9];
      last_bin10 <= v_q[9] && last_ms_q[9] && last_bin_q[9];
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      final10[l] <= sum9[l];
      if (first_bin_q[9] || (sum9[l] > old_value_w[l])) begin
        prof_value10[l] <= sum9[l];
      end else begin
        prof_value10[l] <= old_value_w[l];
      end
    end
  end

  // the peak against each bin's own sum
  wire peak_done;

  kg_acq_peak #(
      .LOG2_MAX(LOG2_MAX)
  ) u_peak (
      .clk(clk),
      .rst_n(rst_n),
      .search_start(search_start),
      .in_valid(v10),
      .in_last_bin(last_bin10),
      .in_end(last_q[10]),
      .in_final(peak_final),
      .in_index(peak_index_in),
      .peak_value(peak_value),
      .peak_phase(peak_phase),
      .peak_bin(peak_bin),
      .peak_sum(peak_sum),
      .peak_refused(peak_refused),
      .peak_done(peak_done)
  );

  // the noise floor is the mean cell of the peak's bin
  wire [BIN_W-1:0] floor_shift = size ? (peak_sum >> 14) : (peak_sum >> 12);

  assign floor_value = floor_shift[SUM_W-1:0];

  // the shifted sum never reaches past 32 bits
  wire unused_floor_bits = &{1'b0, floor_shift[BIN_W-1:SUM_W], 1'b0};

  // the search ends once the last bin has been weighed against the held peak
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_done <= 1'b0;
    end else begin
      search_done <= peak_done;
    end
  end

  // profile pass
  wire [LANES*SUM_W-1:0] pass_value;

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_pass_value
      assign pass_value[g*SUM_W+:SUM_W] = old_value_w[g];
    end
  endgenerate

  kg_acq_pass #(
      .LOG2_MAX(LOG2_MAX)
  ) u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .size(size),
      .exclusion(exclusion),
      .peak_phase(peak_phase),
      .start(pass_start),
      .rd_valid(pass_run),
      .rd_index(pass_index),
      .rd_value(pass_value),
      .done(pass_done),
      .second_value(second_value),
      .second_phase(second_phase)
  );

endmodule
