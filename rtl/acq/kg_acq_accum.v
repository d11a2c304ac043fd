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
    cell_sum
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
  localparam integer PROF_W = SUM_W + 8;
  localparam integer CELL_W = 54;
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
  output reg [SUM_W-1:0] peak_value;
  output reg [LOG2_MAX-1:0] peak_phase;
  output reg [7:0] peak_bin;
  output wire [SUM_W-1:0] second_value;
  output wire [LOG2_MAX-1:0] second_phase;
  output wire [SUM_W-1:0] floor_value;
  output wire [CELL_W-1:0] cell_sum;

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
  reg [7:0] bin1;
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
    bin1 <= tag_head[11:4];
    first_ms1 <= tag_head[3];
    last_ms1 <= tag_head[2];
    first_bin1 <= tag_head[1];
    last_bin1 <= tag_head[0];
    data1 <= fft_out_data;
    index1 <= fft_out_index;
    exp1 <= fft_out_exp;
  end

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
  reg [7:0] bin2;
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

  function signed [SPEC_W-1:0] negate16;
    input signed [SPEC_W-1:0] value;
    begin
      if (value == -16'sd32768) begin
        negate16 = 16'sd32767;
      end else begin
        negate16 = -value;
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
    bin2 <= bin1;
    first_ms2 <= first_ms1;
    last_ms2 <= last_ms1;
    first_bin2 <= first_bin1;
    last_bin2 <= last_bin1;
    pexp2 <= fwd_exp[slot1] + exp1;
    for (l = 0; l < LANES; l = l + 1) begin
      index2[l] <= index1[l*LOG2_MAX+:LOG2_MAX];
      re2[l] <= round16(data1[l*2*DW+:DW]);
      if (kind1 == KIND_CODE) begin
        im2[l] <= negate16(round16(data1[l*2*DW+DW+:DW]));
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

  // stages 3 to 5: squared magnitude and alignment
  reg v3;
  reg v4;
  reg v5;
  reg [6:3] last_q;
  reg [5:3] first_ms_q;
  reg [6:3] last_ms_q;
  reg [6:3] first_bin_q;
  reg [6:3] last_bin_q;
  reg [7:0] bin_q[3:6];
  reg [LOG2_MAX-1:0] index_q[3:7][0:LANES-1];
  reg [2*SPEC_W-1:0] sq_re3[0:LANES-1];
  reg [2*SPEC_W-1:0] sq_im3[0:LANES-1];
  reg signed [KG_FFT_EXP_W+2:0] shift3;
  reg signed [KG_FFT_EXP_W+2:0] shift4;
  reg [MAG_W-1:0] mag4[0:LANES-1];
  reg [MAG_W-1:0] aligned5[0:LANES-1];
  wire [2*SPEC_W:0] mag_w[0:LANES-1];

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_mag
      assign mag_w[g] = sq_re3[g] + sq_im3[g];
    end
  endgenerate

  localparam signed [KG_FFT_EXP_W+2:0] SHIFT_LIMIT = 9'sd27;

  function [MAG_W-1:0] align;
    input [MAG_W-1:0] value;
    input signed [KG_FFT_EXP_W+2:0] shift;
    reg [2*MAG_W-1:0] wide;
    begin
      if (!shift[KG_FFT_EXP_W+2]) begin
        wide = {{MAG_W{1'b0}}, value} << shift;
        if (shift > SHIFT_LIMIT) begin
          align = (value == {MAG_W{1'b0}}) ? {MAG_W{1'b0}} : {MAG_W{1'b1}};
        end else if (wide[2*MAG_W-1:MAG_W] != {MAG_W{1'b0}}) begin
          align = {MAG_W{1'b1}};
        end else begin
          align = wide[MAG_W-1:0];
        end
      end else begin
        align = value >> (-shift);
      end
    end
  endfunction


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3 <= 1'b0;
      v4 <= 1'b0;
      v5 <= 1'b0;
      last_q <= 4'd0;
    end else begin
      v3 <= v2 && (kind2 == KIND_INV);
      v4 <= v3;
      v5 <= v4;
      last_q <= {last_q[5:3], last2 && (kind2 == KIND_INV)};
    end
  end

  always @(posedge clk) begin
    first_ms_q <= {first_ms_q[4:3], first_ms2};
    last_ms_q <= {last_ms_q[5:3], last_ms2};
    first_bin_q <= {first_bin_q[5:3], first_bin2};
    last_bin_q <= {last_bin_q[5:3], last_bin2};
    bin_q[3] <= bin2;
    bin_q[4] <= bin_q[3];
    bin_q[5] <= bin_q[4];
    bin_q[6] <= bin_q[5];
    shift3 <= {1'b0, pexp2, 1'b0} - {1'b0, pair_exp, 1'b0};
    shift4 <= shift3;
    for (l = 0; l < LANES; l = l + 1) begin
      index_q[3][l] <= index2[l];
      index_q[4][l] <= index_q[3][l];
      index_q[5][l] <= index_q[4][l];
      index_q[6][l] <= index_q[5][l];
      index_q[7][l] <= index_q[6][l];
      sq_re3[l] <= re2[l] * re2[l];
      sq_im3[l] <= im2[l] * im2[l];
      mag4[l] <= mag_w[l][2*SPEC_W-1:4];
      aligned5[l] <= align(mag4[l], shift4);
    end
  end

  // non-coherent sum, read at stage 3, written at stage 6
  wire [LANES*LOG2_MAX-1:0] nc_rd_index;
  wire [LANES*LOG2_MAX-1:0] nc_wr_index;
  wire [LANES*SUM_W-1:0] nc_wr_data;
  wire [LANES*SUM_W-1:0] nc_rd_data;
  reg v6;
  reg [SUM_W-1:0] sum6[0:LANES-1];
  wire [SUM_W:0] nc_add_w[0:LANES-1];

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_nc
      assign nc_rd_index[g*LOG2_MAX+:LOG2_MAX] = index_q[3][g];
      assign nc_wr_index[g*LOG2_MAX+:LOG2_MAX] = index_q[6][g];
      assign nc_wr_data[g*SUM_W+:SUM_W] = sum6[g];
      assign nc_add_w[g] = nc_rd_data[g*SUM_W+:SUM_W] + {{(SUM_W - MAG_W) {1'b0}}, aligned5[g]};
    end
  endgenerate

  kg_acq_bank #(
      .WIDTH(SUM_W),
      .LOG2_MAX(LOG2_MAX)
  ) u_nc (
      .clk(clk),
      .rst_n(rst_n),
      .size(size),
      .wr_valid(v6 && !last_ms_q[6]),
      .wr_index(nc_wr_index),
      .wr_data(nc_wr_data),
      .rd_valid(v3 && !first_ms_q[3]),
      .rd_index(nc_rd_index),
      .rd_data(nc_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v6 <= 1'b0;
    end else begin
      v6 <= v5;
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (first_ms_q[5]) begin
        sum6[l] <= {{(SUM_W - MAG_W) {1'b0}}, aligned5[l]};
      end else if (nc_add_w[l][SUM_W]) begin
        sum6[l] <= {SUM_W{1'b1}};
      end else begin
        sum6[l] <= nc_add_w[l][SUM_W-1:0];
      end
    end
  end

  // profile, read at stage 4 or by the pass, written at stage 7
  wire pass_run;
  wire [LANES*LOG2_MAX-1:0] pass_index;
  wire [LANES*LOG2_MAX-1:0] prof_rd_index;
  wire [LANES*LOG2_MAX-1:0] prof_wr_index;
  wire [LANES*PROF_W-1:0] prof_wr_data;
  wire [LANES*PROF_W-1:0] prof_rd_data;
  reg v7;
  reg last_bin7;
  reg [SUM_W-1:0] prof_value7[0:LANES-1];
  reg [7:0] prof_bin7[0:LANES-1];
  wire [SUM_W-1:0] old_value_w[0:LANES-1];
  wire [7:0] old_bin_w[0:LANES-1];

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_prof
      assign prof_rd_index[g*LOG2_MAX+:LOG2_MAX] =
          pass_run ? pass_index[g*LOG2_MAX+:LOG2_MAX] : index_q[4][g];
      assign prof_wr_index[g*LOG2_MAX+:LOG2_MAX] = index_q[7][g];
      assign prof_wr_data[g*PROF_W+:PROF_W] = {prof_bin7[g], prof_value7[g]};
      assign old_value_w[g] = prof_rd_data[g*PROF_W+:SUM_W];
      assign old_bin_w[g] = prof_rd_data[g*PROF_W+SUM_W+:8];
    end
  endgenerate

  kg_acq_bank #(
      .WIDTH(PROF_W),
      .LOG2_MAX(LOG2_MAX)
  ) u_profile (
      .clk(clk),
      .rst_n(rst_n),
      .size(size),
      .wr_valid(v7),
      .wr_index(prof_wr_index),
      .wr_data(prof_wr_data),
      .rd_valid(pass_run || (v4 && last_ms_q[4] && !first_bin_q[4])),
      .rd_index(prof_rd_index),
      .rd_data(prof_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v7 <= 1'b0;
      last_bin7 <= 1'b0;
    end else begin
      v7 <= v6 && last_ms_q[6];
      last_bin7 <= v6 && last_ms_q[6] && last_bin_q[6];
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      if (first_bin_q[6] || (sum6[l] > old_value_w[l])) begin
        prof_value7[l] <= sum6[l];
        prof_bin7[l]   <= bin_q[6];
      end else begin
        prof_value7[l] <= old_value_w[l];
        prof_bin7[l]   <= old_bin_w[l];
      end
    end
  end

  // cell sum over every final non-coherent sum
  reg [SUM_W:0] cell_pair8[0:1];
  reg [SUM_W+1:0] cell_beat9;
  reg cell_v8;
  reg cell_v9;
  reg [31:0] cell_lo;
  reg cell_carry;
  reg [CELL_W-33:0] cell_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_v8 <= 1'b0;
      cell_v9 <= 1'b0;
      cell_lo <= 32'd0;
      cell_carry <= 1'b0;
      cell_hi <= {(CELL_W - 32) {1'b0}};
    end else if (search_start) begin
      cell_v8 <= 1'b0;
      cell_v9 <= 1'b0;
      cell_lo <= 32'd0;
      cell_carry <= 1'b0;
      cell_hi <= {(CELL_W - 32) {1'b0}};
    end else begin
      cell_v8 <= v7;
      cell_v9 <= cell_v8;
      if (cell_v9) begin
        {cell_carry, cell_lo} <= {1'b0, cell_lo} + {1'b0, cell_beat9[31:0]};
      end else begin
        cell_carry <= 1'b0;
      end
      cell_hi <= cell_hi + {{(CELL_W - 34) {1'b0}}, (cell_v9 ? cell_beat9[SUM_W+1:SUM_W] : 2'd0)} +
          {{(CELL_W - 33) {1'b0}}, cell_carry};
    end
  end

  reg [SUM_W-1:0] final7[0:LANES-1];

  always @(posedge clk) begin
    for (l = 0; l < LANES; l = l + 1) begin
      final7[l] <= sum6[l];
    end
    cell_pair8[0] <= final7[0] + final7[1];
    cell_pair8[1] <= final7[2] + final7[3];
    cell_beat9 <= cell_pair8[0] + cell_pair8[1];
  end

  assign cell_sum = {cell_hi, cell_lo};

  // peak of the final profile, ties to the lowest code phase
  function better;
    input [SUM_W-1:0] value_a;
    input [LOG2_MAX-1:0] index_a;
    input [SUM_W-1:0] value_b;
    input [LOG2_MAX-1:0] index_b;
    begin
      better = (value_a > value_b) || ((value_a == value_b) && (index_a < index_b));
    end
  endfunction

  reg peak_v8;
  reg peak_v9;
  reg [SUM_W-1:0] pk_value8[0:1];
  reg [LOG2_MAX-1:0] pk_index8[0:1];
  reg [7:0] pk_bin8[0:1];
  reg [SUM_W-1:0] pk_value9;
  reg [LOG2_MAX-1:0] pk_index9;
  reg [7:0] pk_bin9;
  reg peak_seen;

  always @(posedge clk) begin
    if (better(prof_value7[1], index_q[7][1], prof_value7[0], index_q[7][0])) begin
      pk_value8[0] <= prof_value7[1];
      pk_index8[0] <= index_q[7][1];
      pk_bin8[0]   <= prof_bin7[1];
    end else begin
      pk_value8[0] <= prof_value7[0];
      pk_index8[0] <= index_q[7][0];
      pk_bin8[0]   <= prof_bin7[0];
    end
    if (better(prof_value7[3], index_q[7][3], prof_value7[2], index_q[7][2])) begin
      pk_value8[1] <= prof_value7[3];
      pk_index8[1] <= index_q[7][3];
      pk_bin8[1]   <= prof_bin7[3];
    end else begin
      pk_value8[1] <= prof_value7[2];
      pk_index8[1] <= index_q[7][2];
      pk_bin8[1]   <= prof_bin7[2];
    end
    if (better(pk_value8[1], pk_index8[1], pk_value8[0], pk_index8[0])) begin
      pk_value9 <= pk_value8[1];
      pk_index9 <= pk_index8[1];
      pk_bin9   <= pk_bin8[1];
    end else begin
      pk_value9 <= pk_value8[0];
      pk_index9 <= pk_index8[0];
      pk_bin9   <= pk_bin8[0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_v8 <= 1'b0;
      peak_v9 <= 1'b0;
      peak_seen <= 1'b0;
      peak_value <= {SUM_W{1'b0}};
      peak_phase <= {LOG2_MAX{1'b0}};
      peak_bin <= 8'd0;
    end else if (search_start) begin
      peak_v8 <= 1'b0;
      peak_v9 <= 1'b0;
      peak_seen <= 1'b0;
      peak_value <= {SUM_W{1'b0}};
      peak_phase <= {LOG2_MAX{1'b0}};
      peak_bin <= 8'd0;
    end else begin
      peak_v8 <= last_bin7;
      peak_v9 <= peak_v8;
      if (peak_v9 && (!peak_seen || better(pk_value9, pk_index9, peak_value, peak_phase))) begin
        peak_seen  <= 1'b1;
        peak_value <= pk_value9;
        peak_phase <= pk_index9;
        peak_bin   <= pk_bin9;
      end
    end
  end

  // end of the search once the last beat has left the peak stage
  reg [8:0] done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 9'd0;
      search_done <= 1'b0;
    end else begin
      done_q <= {done_q[7:0], last_q[6] && last_ms_q[6] && last_bin_q[6]};
      search_done <= done_q[8];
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
      .second_phase(second_phase),
      .floor_value(floor_value)
  );

endmodule
