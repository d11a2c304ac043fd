module kg_acq_ctrl (
    clk,
    rst_n,
    queue_depth,
    pop,
    pop_valid,
    pop_job,
    pop_reacq,
    pop_flushed,
    pop_last_flushed,
    busy,
    flushed_in_flight,
    jobs_done,
    evt_done,
    evt_handoff_refused,
    evt_flush_done,
    dwell_factor,
    ho_lead,
    code_period,
    code_rate,
    code_aid,
    band_rst,
    timeline_gen,
    band_count,
    res_valid,
    res_ready,
    res_rec,
    cap_start,
    cap_band,
    cap_rate,
    cap_freq,
    cap_tag,
    cap_done,
    cap_abort,
    cap_origin,
    snap_valid,
    snap_tag,
    snap_band,
    snap_rate,
    snap_gen,
    snap_ms_flags,
    fft_busy,
    ld_req,
    ld_addr,
    ld_words,
    ld_done,
    ld_err,
    job_size,
    job_bins,
    job_last_ms,
    job_dwell_ms,
    job_code_id,
    increment_first,
    increment_step,
    dwell_increment,
    dwell_phase,
    exclusion,
    search_start,
    search_done,
    pass_start,
    pass_done,
    dwell_start,
    dwell_done,
    code_exp,
    pair_exp,
    peak_value,
    peak_phase,
    peak_bin,
    second_value,
    second_phase,
    floor_value,
    cell_sum,
    dwell_power,
    dwell_best,
    dwell_energy,
    ho_valid,
    ho_chan,
    ho_gen,
    ho_gen_check,
    ho_band,
    ho_code_id,
    ho_timeline_gen,
    ho_block,
    ho_code_phase,
    ho_code_rate,
    ho_carr_phase,
    ho_carr_rate,
    ho_resp_valid,
    ho_resp_status
);

  `include "kg_defs.vh"

  parameter integer NB = 2;
  parameter integer NCH = 64;
  parameter integer FFT_LOG2_MAX = 14;

  localparam integer LOG2_MAX = FFT_LOG2_MAX;
  localparam integer SUM_W = 32;
  localparam integer CELL_W = 54;
  localparam [63:0] CARR_SCALE = 64'd6878665;
  localparam [63:0] RATE_SCALE_4K = 64'd8796093022;
  localparam [63:0] RATE_SCALE_16K = 64'd2199023256;
  localparam [31:0] ROUND_24 = 32'd8388608;
  localparam [31:0] ROUND_16 = 32'd32768;
  localparam [7:0] EXP_OFFSET = 8'd62;
  localparam [4:0] HO_TIMEOUT = 5'd16;
  localparam [2:0] BANDS = NB[2:0];
  localparam [6:0] CHANNELS = NCH[6:0];

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_POP = 5'd1;
  localparam [4:0] ST_DECODE = 5'd2;
  localparam [4:0] ST_OP = 5'd3;
  localparam [4:0] ST_OP_WAIT = 5'd4;
  localparam [4:0] ST_SOURCE = 5'd5;
  localparam [4:0] ST_CAP_WAIT = 5'd6;
  localparam [4:0] ST_LD_WAIT = 5'd7;
  localparam [4:0] ST_SEARCH = 5'd8;
  localparam [4:0] ST_PASS = 5'd9;
  localparam [4:0] ST_CFAR = 5'd10;
  localparam [4:0] ST_DWELL_RUN = 5'd11;
  localparam [4:0] ST_DWELL_TEST = 5'd12;
  localparam [4:0] ST_HANDOFF = 5'd13;
  localparam [4:0] ST_DELTA = 5'd14;
  localparam [4:0] ST_PHASE_ADD = 5'd15;
  localparam [4:0] ST_HO_SEND = 5'd16;
  localparam [4:0] ST_HO_WAIT = 5'd17;
  localparam [4:0] ST_FINISH = 5'd18;
  localparam [4:0] ST_RESULT = 5'd19;
  localparam [4:0] ST_SEARCH_GO = 5'd20;

  localparam [4:0] OP_CAPF = 5'd0;
  localparam [4:0] OP_F2FIRST = 5'd1;
  localparam [4:0] OP_D0 = 5'd2;
  localparam [4:0] OP_DSTEP = 5'd3;
  localparam [4:0] OP_EXCL = 5'd4;
  localparam [4:0] OP_LHS = 5'd5;
  localparam [4:0] OP_RHS = 5'd6;
  localparam [4:0] OP_F2PEAK = 5'd7;
  localparam [4:0] OP_DWPHASE = 5'd8;
  localparam [4:0] OP_DWINC = 5'd9;
  localparam [4:0] OP_DWRHS = 5'd10;
  localparam [4:0] OP_CARR = 5'd11;
  localparam [4:0] OP_AID = 5'd12;
  localparam [4:0] OP_PHI0 = 5'd13;
  localparam [4:0] OP_CP = 5'd14;
  localparam [4:0] OP_CPH = 5'd15;
  localparam [4:0] OP_MOD = 5'd16;

  input wire clk;
  input wire rst_n;
  input wire [5:0] queue_depth;
  output reg pop;
  input wire pop_valid;
  input wire [KG_JOB_W-1:0] pop_job;
  input wire pop_reacq;
  input wire pop_flushed;
  input wire pop_last_flushed;
  output wire busy;
  output wire flushed_in_flight;
  output reg [31:0] jobs_done;
  output reg evt_done;
  output reg evt_handoff_refused;
  output reg evt_flush_done;
  input wire [7:0] dwell_factor;
  input wire [7:0] ho_lead;
  input wire [NB*16-1:0] code_period;
  input wire [NB*32-1:0] code_rate;
  input wire [NB*16-1:0] code_aid;
  input wire [NB-1:0] band_rst;
  input wire [NB*KG_GEN_W-1:0] timeline_gen;
  input wire [NB*KG_CNT_W-1:0] band_count;
  output reg res_valid;
  input wire res_ready;
  output reg [KG_REC_W-1:0] res_rec;
  output reg cap_start;
  output wire [1:0] cap_band;
  output wire cap_rate;
  output reg [KG_NCO_W-1:0] cap_freq;
  output wire [7:0] cap_tag;
  input wire cap_done;
  input wire cap_abort;
  input wire [KG_ORIGIN_W-1:0] cap_origin;
  input wire snap_valid;
  input wire [7:0] snap_tag;
  input wire [1:0] snap_band;
  input wire snap_rate;
  input wire [KG_GEN_W-1:0] snap_gen;
  input wire [KG_SNAP_MS_MAX*KG_FLAG_W-1:0] snap_ms_flags;
  input wire fft_busy;
  output reg ld_req;
  output wire [KG_AXI_AW-1:0] ld_addr;
  output wire [KG_LD_WORDS_W-1:0] ld_words;
  input wire ld_done;
  input wire ld_err;
  output wire job_size;
  output wire [7:0] job_bins;
  output wire [3:0] job_last_ms;
  output wire [3:0] job_dwell_ms;
  output wire [KG_CODE_ID_W-1:0] job_code_id;
  output reg [KG_NCO_W-1:0] increment_first;
  output reg [KG_NCO_W-1:0] increment_step;
  output reg [KG_NCO_W-1:0] dwell_increment;
  output reg [KG_CPH_W-1:0] dwell_phase;
  output reg [15:0] exclusion;
  output reg search_start;
  input wire search_done;
  output reg pass_start;
  input wire pass_done;
  output reg dwell_start;
  input wire dwell_done;
  input wire [KG_FFT_EXP_W-1:0] code_exp;
  input wire [KG_FFT_EXP_W:0] pair_exp;
  input wire [SUM_W-1:0] peak_value;
  input wire [LOG2_MAX-1:0] peak_phase;
  input wire [7:0] peak_bin;
  input wire [SUM_W-1:0] second_value;
  input wire [LOG2_MAX-1:0] second_phase;
  input wire [SUM_W-1:0] floor_value;
  input wire [CELL_W-1:0] cell_sum;
  input wire [31:0] dwell_power;
  input wire [1:0] dwell_best;
  input wire [31:0] dwell_energy;
  output reg ho_valid;
  output wire [KG_CH_W-1:0] ho_chan;
  output wire [KG_CHGEN_W-1:0] ho_gen;
  output wire ho_gen_check;
  output wire [1:0] ho_band;
  output wire [KG_CODE_ID_W-1:0] ho_code_id;
  output reg [KG_GEN_W-1:0] ho_timeline_gen;
  output reg [KG_BLK_W-1:0] ho_block;
  output reg [KG_CPH_W-1:0] ho_code_phase;
  output reg [KG_NCO_W-1:0] ho_code_rate;
  output reg [KG_NCO_W-1:0] ho_carr_phase;
  output reg [KG_NCO_W-1:0] ho_carr_rate;
  input wire ho_resp_valid;
  input wire [KG_HO_ST_W-1:0] ho_resp_status;

  // job fields
  reg [KG_JOB_W-1:0] job;
  reg job_reacq;
  reg job_flushed;
  reg job_last_flushed;
  wire [7:0] tag = job[7:0];
  wire [1:0] band = job[9:8];
  wire rate = job[10];
  wire [1:0] source = job_reacq ? 2'd0 : job[13:12];
  wire [5:0] code_id = job[21:16];
  wire dwell_enable = job[22];
  wire [5:0] channel = job[29:24];
  wire handoff_enable = job[31];
  wire [3:0] ms_minus_one = job[35:32];
  wire [7:0] bin_count = job[47:40];
  wire [7:0] expected_tag = job[55:48];
  wire [7:0] cfar_factor = job[63:56];
  wire [15:0] spacing = job[79:64];
  wire [31:0] centre = job[127:96];
  wire [31:0] load_address = job[159:128];
  wire [12:0] load_words = job[172:160];
  wire [7:0] expected_gen = job[199:192];
  wire gen_check = job[200];

  assign cap_band = band;
  assign cap_rate = rate;
  assign cap_tag = tag;
  assign ld_addr = load_address;
  assign ld_words = load_words;
  assign job_size = rate;
  assign job_bins = bin_count;
  assign job_last_ms = ms_minus_one;
  assign job_code_id = code_id;
  assign ho_chan = channel;
  assign ho_gen = expected_gen;
  assign ho_gen_check = gen_check;
  assign ho_band = band;
  assign ho_code_id = code_id;

  // the dwell reads milliseconds 4 and 5 unless the search used them
  wire dwell_reuses = rate || (ms_minus_one > 4'd3);
  assign job_dwell_ms = dwell_reuses ? 4'd0 : 4'd4;

  // band selected fields
  // padded to four bands, so that a job naming a missing band reads zeros
  wire [4*16-1:0] period_all = {{((4 - NB) * 16) {1'b0}}, code_period};
  wire [4*32-1:0] rate_all = {{((4 - NB) * 32) {1'b0}}, code_rate};
  wire [4*16-1:0] aid_all = {{((4 - NB) * 16) {1'b0}}, code_aid};
  wire [4*KG_GEN_W-1:0] gen_all = {{((4 - NB) * KG_GEN_W) {1'b0}}, timeline_gen};
  wire [4*KG_CNT_W-1:0] count_all = {{((4 - NB) * KG_CNT_W) {1'b0}}, band_count};
  wire [3:0] band_rst_all = {{(4 - NB) {1'b0}}, band_rst};
  wire [15:0] band_period = period_all[band*16+:16];
  wire [31:0] band_rate = rate_all[band*32+:32];
  wire [15:0] band_aid = aid_all[band*16+:16];
  wire band_rst_sel = band_rst_all[band];
  wire [KG_GEN_W-1:0] band_gen = gen_all[band*KG_GEN_W+:KG_GEN_W];
  wire [KG_CNT_W-1:0] band_now = count_all[band*KG_CNT_W+:KG_CNT_W];
  wire [LOG2_MAX:0] cells = rate ? (1 << 14) : (1 << 12);
  wire [LOG2_MAX-1:0] index_mask = cells[LOG2_MAX-1:0] - 1'b1;
  wire [4:0] log2_cells = rate ? 5'd14 : 5'd12;

  // validity
  reg job_invalid;
  always @(*) begin
    job_invalid = 1'b0;
    if ({1'b0, band} >= BANDS) job_invalid = 1'b1;
    if (rate && (FFT_LOG2_MAX < 14)) job_invalid = 1'b1;
    if (!job_reacq && job[13:12] == 2'd3) job_invalid = 1'b1;
    if (bin_count == 8'd0) job_invalid = 1'b1;
    if (rate && ms_minus_one > 4'd3) job_invalid = 1'b1;
    if (centre[31:23] != {9{centre[22]}}) job_invalid = 1'b1;
    if (source == 2'd2 && (load_address[5:0] != 6'd0 || load_words == 13'd0 ||
                           load_words > 13'd4096)) begin
      job_invalid = 1'b1;
    end
    if (handoff_enable && {1'b0, channel} >= CHANNELS) job_invalid = 1'b1;
  end

  // arithmetic units
  reg mul_start;
  reg signed [31:0] mul_a;
  reg [63:0] mul_b;
  reg [31:0] mul_c;
  wire mul_done;
  wire signed [95:0] product;
  reg div_start;
  reg [63:0] div_dividend;
  wire div_done;
  wire [63:0] quotient;
  wire [15:0] remainder;

  kg_acq_mul u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .start(mul_start),
      .a(mul_a),
      .b(mul_b),
      .c(mul_c),
      .done(mul_done),
      .product(product)
  );

  kg_acq_div u_div (
      .clk(clk),
      .rst_n(rst_n),
      .start(div_start),
      .dividend(div_dividend),
      .divisor(band_period),
      .done(div_done),
      .quotient(quotient),
      .remainder(remainder)
  );

  reg [4:0] state;
  reg [4:0] op;
  reg [31:0] cycles;
  reg [2:0] status;
  reg [2:0] ho_status;
  reg [31:0] f2;
  reg [31:0] doppler;
  reg [63:0] lhs;
  reg [63:0] rhs;
  reg cfar_pass;
  reg dwell_ran;
  reg dwell_confirm;
  reg detected;
  reg cmp_hi_gt;
  reg cmp_hi_eq;
  reg cmp_lo_ge;
  reg cmp_stage;
  reg [KG_ORIGIN_W-1:0] origin;
  reg origin_valid;
  reg [KG_ORIGIN_W-1:0] snap_origin;
  reg snap_from_capture;
  reg [KG_GEN_W-1:0] capture_gen;
  reg band_broken;
  reg [63:0] delta;
  reg delta_borrow;
  reg [47:0] phi0;
  reg [31:0] cp_frac;
  reg [47:0] cp_whole;
  reg [32:0] frac_sum;
  reg [32:0] whole_lo;
  reg [1:0] add_stage;
  reg [LOG2_MAX-1:0] dwell_code_phase;
  reg [4:0] ho_wait;
  reg [KG_CNT_W-KG_BLK_LOG2-1:0] block_now;
  reg [36:0] start_block;

  wire [LOG2_MAX-1:0] lag_first = (peak_phase + 1'b1) & index_mask;
  wire [LOG2_MAX-1:0] lag_first_back = (cells[LOG2_MAX-1:0] - lag_first) & index_mask;
  wire [LOG2_MAX-1:0] peak_back = (cells[LOG2_MAX-1:0] - peak_phase) & index_mask;
  wire [63:0] block_start = {start_block, 27'd0};
  wire [95:0] product_u = product;

  // chips times 2^32 / N, the product of a sample count and the code period
  wire [63:0] phase_of_product = {16'd0, product_u[47:0]} << (6'd32 - {1'b0, log2_cells});

  assign busy = (state != ST_IDLE);

  // reserved job bits and the parts of wide results that never matter
  wire unused_bits = &{
    1'b0,
    job[255:201],
    job[191:173],
    job[95:80],
    job[39:36],
    job[30],
    job[23],
    job[15:14],
    job[11],
    band_now[KG_BLK_LOG2-1:0],
    quotient[63:16],
    phase_of_product[63:48],
    1'b0
  };

  // flags of the milliseconds the job read
  reg [KG_FLAG_W-1:0] used_flags;
  integer ms;
  always @(*) begin
    used_flags = {KG_FLAG_W{1'b0}};
    for (ms = 0; ms < KG_SNAP_MS_MAX; ms = ms + 1) begin
      if (ms[3:0] <= ms_minus_one ||
          (dwell_ran && (ms[3:0] == job_dwell_ms || ms[3:0] == job_dwell_ms + 4'd1))) begin
        used_flags = used_flags | snap_ms_flags[ms*KG_FLAG_W+:KG_FLAG_W];
      end
    end
  end
  assign flushed_in_flight = busy && job_flushed;

  // operand selection
  always @(*) begin
    mul_a = 32'sd0;
    mul_b = 64'd0;
    mul_c = 32'd0;
    div_dividend = 64'd0;
    case (op)
      OP_CAPF: begin
        mul_a = {centre[23:0], 8'd0};
        mul_b = CARR_SCALE;
        mul_c = ROUND_24;
      end
      OP_F2FIRST: begin
        mul_a = 32'sd1 - {24'd0, bin_count};
        mul_b = {48'd0, spacing};
      end
      OP_D0: begin
        mul_a = f2;
        mul_b = rate ? RATE_SCALE_16K : RATE_SCALE_4K;
        mul_c = ROUND_24;
      end
      OP_DSTEP: begin
        mul_a = {15'd0, spacing, 1'b0};
        mul_b = rate ? RATE_SCALE_16K : RATE_SCALE_4K;
        mul_c = ROUND_24;
      end
      OP_EXCL: div_dividend = {{(63 - LOG2_MAX) {1'b0}}, cells} + {48'd0, band_period} - 64'd1;
      OP_LHS: begin
        mul_a = {24'd0, bin_count};
        mul_b = {32'd0, peak_value};
      end
      OP_RHS: begin
        mul_a = {24'd0, cfar_factor};
        mul_b = {{(64 - CELL_W) {1'b0}}, cell_sum};
      end
      OP_F2PEAK: begin
        mul_a = {23'd0, peak_bin, 1'b1} - {24'd0, bin_count};
        mul_b = {48'd0, spacing};
      end
      OP_DWPHASE: begin
        mul_a = {{(32 - LOG2_MAX) {1'b0}}, lag_first_back};
        mul_b = {48'd0, band_period};
      end
      OP_DWINC: begin
        mul_a = {24'd0, peak_bin};
        mul_b = {32'd0, increment_step};
      end
      OP_DWRHS: begin
        mul_a = {24'd0, dwell_factor};
        mul_b = {32'd0, dwell_energy};
      end
      OP_CARR: begin
        mul_a = doppler;
        mul_b = CARR_SCALE;
        mul_c = ROUND_24;
      end
      OP_AID: begin
        mul_a = doppler;
        mul_b = {48'd0, band_aid};
        mul_c = ROUND_24;
      end
      OP_PHI0: begin
        mul_a = {{(32 - LOG2_MAX) {1'b0}}, peak_back};
        mul_b = {48'd0, band_period};
      end
      OP_CP: begin
        mul_a = ho_code_rate;
        mul_b = delta;
        mul_c = ROUND_16;
      end
      OP_CPH: begin
        mul_a = ho_carr_rate;
        mul_b = delta;
        mul_c = ROUND_16;
      end
      default: div_dividend = {16'd0, cp_whole};
    endcase
  end

  // job sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      op <= OP_CAPF;
      pop <= 1'b0;
      job <= {KG_JOB_W{1'b0}};
      job_reacq <= 1'b0;
      job_flushed <= 1'b0;
      job_last_flushed <= 1'b0;
      cycles <= 32'd0;
      status <= 3'd0;
      ho_status <= 3'd0;
      mul_start <= 1'b0;
      div_start <= 1'b0;
      cap_start <= 1'b0;
      cap_freq <= {KG_NCO_W{1'b0}};
      ld_req <= 1'b0;
      search_start <= 1'b0;
      pass_start <= 1'b0;
      dwell_start <= 1'b0;
      increment_first <= {KG_NCO_W{1'b0}};
      increment_step <= {KG_NCO_W{1'b0}};
      dwell_increment <= {KG_NCO_W{1'b0}};
      dwell_phase <= {KG_CPH_W{1'b0}};
      exclusion <= 16'd0;
      f2 <= 32'd0;
      doppler <= 32'd0;
      lhs <= 64'd0;
      rhs <= 64'd0;
      cfar_pass <= 1'b0;
      dwell_ran <= 1'b0;
      dwell_confirm <= 1'b0;
      detected <= 1'b0;
      cmp_hi_gt <= 1'b0;
      cmp_hi_eq <= 1'b0;
      cmp_lo_ge <= 1'b0;
      cmp_stage <= 1'b0;
      origin <= {KG_ORIGIN_W{1'b0}};
      origin_valid <= 1'b0;
      snap_origin <= {KG_ORIGIN_W{1'b0}};
      snap_from_capture <= 1'b0;
      capture_gen <= {KG_GEN_W{1'b0}};
      band_broken <= 1'b0;
      delta <= 64'd0;
      delta_borrow <= 1'b0;
      phi0 <= 48'd0;
      cp_frac <= 32'd0;
      cp_whole <= 48'd0;
      frac_sum <= 33'd0;
      whole_lo <= 33'd0;
      add_stage <= 2'd0;
      dwell_code_phase <= {LOG2_MAX{1'b0}};
      ho_valid <= 1'b0;
      ho_wait <= 5'd0;
      ho_timeline_gen <= {KG_GEN_W{1'b0}};
      ho_block <= {KG_BLK_W{1'b0}};
      ho_code_phase <= {KG_CPH_W{1'b0}};
      ho_code_rate <= {KG_NCO_W{1'b0}};
      ho_carr_phase <= {KG_NCO_W{1'b0}};
      ho_carr_rate <= {KG_NCO_W{1'b0}};
      block_now <= {(KG_CNT_W - KG_BLK_LOG2) {1'b0}};
      start_block <= 37'd0;
      res_valid <= 1'b0;
      res_rec <= {KG_REC_W{1'b0}};
      jobs_done <= 32'd0;
      evt_done <= 1'b0;
      evt_handoff_refused <= 1'b0;
      evt_flush_done <= 1'b0;
    end else begin
      pop <= 1'b0;
      mul_start <= 1'b0;
      div_start <= 1'b0;
      cap_start <= 1'b0;
      ld_req <= 1'b0;
      search_start <= 1'b0;
      pass_start <= 1'b0;
      dwell_start <= 1'b0;
      ho_valid <= 1'b0;
      evt_done <= 1'b0;
      evt_handoff_refused <= 1'b0;
      evt_flush_done <= 1'b0;
      if (state != ST_IDLE && !res_valid) begin
        cycles <= cycles + 1'b1;
      end

      // snapshot bookkeeping, seen whatever the state
      if (ld_req) begin
        snap_from_capture <= 1'b0;
      end
      if (state == ST_CAP_WAIT && band_rst_sel) begin
        band_broken <= 1'b1;
      end

      case (state)
        ST_IDLE: begin
          if (queue_depth != 6'd0 && !pop) begin
            pop <= 1'b1;
            state <= ST_POP;
            cycles <= 32'd0;
          end
        end
        ST_POP: begin
          if (pop_valid) begin
            job <= pop_job;
            job_reacq <= pop_reacq;
            job_flushed <= pop_flushed;
            job_last_flushed <= pop_last_flushed;
            status <= 3'd0;
            ho_status <= 3'd0;
            cfar_pass <= 1'b0;
            dwell_ran <= 1'b0;
            dwell_confirm <= 1'b0;
            detected <= 1'b0;
            origin <= {KG_ORIGIN_W{1'b0}};
            origin_valid <= 1'b0;
            doppler <= 32'd0;
            start_block <= 37'd0;
            dwell_code_phase <= {LOG2_MAX{1'b0}};
            state <= ST_DECODE;
          end
        end
        ST_DECODE: begin
          if (job_flushed) begin
            status <= KG_RES_FLUSHED[2:0];
            state  <= ST_FINISH;
          end else if (job_invalid) begin
            status <= KG_RES_BAD_JOB[2:0];
            state  <= ST_FINISH;
          end else begin
            op <= OP_CAPF;
            state <= ST_OP;
          end
        end

        // one multiply or division, then the next step
        ST_OP: begin
          if (op == OP_EXCL || op == OP_MOD) begin
            div_start <= 1'b1;
          end else begin
            mul_start <= 1'b1;
          end
          state <= ST_OP_WAIT;
        end
        ST_OP_WAIT: begin
          if (mul_done || div_done) begin
            state <= ST_OP;
            case (op)
              OP_CAPF: begin
                cap_freq <= product_u[55:24];
                op <= OP_F2FIRST;
              end
              OP_F2FIRST: begin
                f2 <= product_u[31:0];
                op <= OP_D0;
              end
              OP_D0: begin
                increment_first <= product_u[55:24];
                op <= OP_DSTEP;
              end
              OP_DSTEP: begin
                increment_step <= product_u[55:24];
                op <= OP_EXCL;
              end
              OP_EXCL: begin
                exclusion <= quotient[15:0];
                state <= ST_SOURCE;
              end
              OP_LHS: begin
                lhs <= product_u[63:0] << (log2_cells + 5'd4);
                op  <= OP_RHS;
              end
              OP_RHS: begin
                rhs <= product_u[63:0];
                op  <= OP_F2PEAK;
              end
              OP_F2PEAK: begin
                doppler <= ({centre[30:0], 1'b0} + product_u[31:0]) << 7;
                state <= ST_CFAR;
                cmp_stage <= 1'b0;
              end
              OP_DWPHASE: begin
                dwell_phase <= phase_of_product[KG_CPH_W-1:0];
                op <= OP_DWINC;
              end
              OP_DWINC: begin
                dwell_increment <= increment_first + product_u[31:0];
                dwell_start <= 1'b1;
                dwell_ran <= 1'b1;
                state <= ST_DWELL_RUN;
              end
              OP_DWRHS: begin
                rhs <= product_u[63:0];
                lhs <= {28'd0, dwell_power, 4'd0};
                state <= ST_DWELL_TEST;
                cmp_stage <= 1'b0;
              end
              OP_CARR: begin
                ho_carr_rate <= product_u[55:24];
                op <= OP_AID;
              end
              OP_AID: begin
                ho_code_rate <= band_rate + product_u[55:24];
                op <= OP_PHI0;
              end
              OP_PHI0: begin
                phi0 <= phase_of_product[KG_CPH_W-1:0];
                state <= ST_DELTA;
                add_stage <= 2'd0;
              end
              OP_CP: begin
                cp_frac <= product_u[47:16];
                cp_whole <= product_u[95:48];
                op <= OP_CPH;
              end
              OP_CPH: begin
                ho_carr_phase <= product_u[47:16];
                state <= ST_PHASE_ADD;
                add_stage <= 2'd0;
              end
              default: begin
                ho_code_phase <= {remainder, frac_sum[31:0]};
                state <= ST_HO_SEND;
              end
            endcase
          end
        end

        // snapshot source
        ST_SOURCE: begin
          case (source)
            2'd0: begin
              cap_start <= 1'b1;
              capture_gen <= band_gen;
              band_broken <= band_rst_sel;
              state <= ST_CAP_WAIT;
            end
            2'd1: begin
              if (snap_valid && snap_tag == expected_tag && snap_band == band &&
                  snap_rate == rate) begin
                origin <= snap_origin;
                origin_valid <= snap_from_capture;
                capture_gen <= snap_gen;
                state <= ST_SEARCH_GO;
              end else begin
                status <= KG_RES_REJECT_REUSE[2:0];
                state  <= ST_FINISH;
              end
            end
            default: begin
              ld_req <= 1'b1;
              state  <= ST_LD_WAIT;
            end
          endcase
        end
        ST_CAP_WAIT: begin
          if (cap_done) begin
            origin <= cap_origin;
            origin_valid <= 1'b1;
            snap_origin <= cap_origin;
            snap_from_capture <= 1'b1;
            state <= ST_SEARCH_GO;
          end else if (cap_abort) begin
            if (band_broken || band_rst_sel || band_gen != capture_gen) begin
              status <= KG_RES_ABORT_BAND[2:0];
            end else begin
              status <= KG_RES_ABORT_NO_SAMPLES[2:0];
            end
            snap_from_capture <= 1'b0;
            state <= ST_FINISH;
          end
        end
        ST_LD_WAIT: begin
          if (ld_done) begin
            state <= ST_SEARCH_GO;
          end else if (ld_err) begin
            status <= KG_RES_LOAD_ERROR[2:0];
            state  <= ST_FINISH;
          end
        end

        // search, profile pass and tests
        ST_SEARCH_GO: begin
          if (!fft_busy) begin
            search_start <= 1'b1;
            state <= ST_SEARCH;
          end
        end
        ST_SEARCH: begin
          if (search_done) begin
            pass_start <= 1'b1;
            state <= ST_PASS;
          end
        end
        ST_PASS: begin
          if (pass_done) begin
            op <= OP_LHS;
            state <= ST_OP;
          end
        end
        ST_CFAR: begin
          cmp_stage <= 1'b1;
          cmp_hi_gt <= lhs[63:32] > rhs[63:32];
          cmp_hi_eq <= lhs[63:32] == rhs[63:32];
          cmp_lo_ge <= lhs[31:0] >= rhs[31:0];
          if (cmp_stage) begin
            cfar_pass <= (peak_value != 32'd0) && (cmp_hi_gt || (cmp_hi_eq && cmp_lo_ge));
            if ((peak_value != 32'd0) && (cmp_hi_gt || (cmp_hi_eq && cmp_lo_ge)) &&
                dwell_enable) begin
              op <= OP_DWPHASE;
              state <= ST_OP;
            end else begin
              detected <= (peak_value != 32'd0) && (cmp_hi_gt || (cmp_hi_eq && cmp_lo_ge));
              state <= ST_HANDOFF;
            end
          end
        end
        ST_DWELL_RUN: begin
          if (dwell_done) begin
            op <= OP_DWRHS;
            state <= ST_OP;
            case (dwell_best)
              2'd0: dwell_code_phase <= lag_first;
              2'd1: dwell_code_phase <= peak_phase;
              default: dwell_code_phase <= (peak_phase - 1'b1) & index_mask;
            endcase
          end
        end
        ST_DWELL_TEST: begin
          cmp_stage <= 1'b1;
          cmp_hi_gt <= lhs[63:32] > rhs[63:32];
          cmp_hi_eq <= lhs[63:32] == rhs[63:32];
          cmp_lo_ge <= lhs[31:0] >= rhs[31:0];
          if (cmp_stage) begin
            dwell_confirm <= cmp_hi_gt || (cmp_hi_eq && cmp_lo_ge);
            detected <= cmp_hi_gt || (cmp_hi_eq && cmp_lo_ge);
            state <= ST_HANDOFF;
          end
        end

        // handoff
        ST_HANDOFF: begin
          block_now <= band_now[KG_CNT_W-1:KG_BLK_LOG2];
          if (!handoff_enable) begin
            ho_status <= KG_HO_NONE[2:0];
            state <= ST_FINISH;
          end else if (!detected) begin
            ho_status <= KG_HO_NOT_DETECTED[2:0];
            state <= ST_FINISH;
          end else if (!origin_valid || band_gen != capture_gen) begin
            ho_status <= KG_HO_REFUSED_TIMELINE[2:0];
            state <= ST_FINISH;
          end else begin
            op <= OP_CARR;
            state <= ST_OP;
          end
        end
        ST_DELTA: begin
          add_stage <= add_stage + 1'b1;
          case (add_stage)
            2'd0: start_block <= block_now + {29'd0, ho_lead};
            2'd1: {delta_borrow, delta[31:0]} <= {1'b0, block_start[31:0]} - {1'b0, origin[31:0]};
            default: begin
              delta[63:32] <= block_start[63:32] - origin[63:32] - {31'd0, delta_borrow};
              op <= OP_CP;
              state <= ST_OP;
            end
          endcase
        end
        ST_PHASE_ADD: begin
          add_stage <= add_stage + 1'b1;
          case (add_stage)
            2'd0: frac_sum <= {1'b0, cp_frac} + {1'b0, phi0[31:0]};
            2'd1: whole_lo <= {1'b0, cp_whole[31:0]} + {17'd0, phi0[47:32]} + frac_sum[32];
            default: begin
              cp_whole <= {cp_whole[47:32] + whole_lo[32], whole_lo[31:0]};
              op <= OP_MOD;
              state <= ST_OP;
            end
          endcase
        end
        ST_HO_SEND: begin
          ho_valid <= 1'b1;
          ho_timeline_gen <= capture_gen;
          ho_block <= start_block[KG_BLK_W-1:0];
          ho_wait <= 5'd0;
          state <= ST_HO_WAIT;
        end
        ST_HO_WAIT: begin
          ho_wait <= ho_wait + 1'b1;
          if (ho_resp_valid) begin
            ho_status <= ho_resp_status;
            state <= ST_FINISH;
          end else if (ho_wait == HO_TIMEOUT) begin
            ho_status <= KG_HO_REFUSED_BUSY[2:0];
            state <= ST_FINISH;
          end
        end

        // result record
        ST_FINISH: begin
          res_valid <= 1'b1;
          res_rec <= {KG_REC_W{1'b0}};
          res_rec[3:0] <= KG_REC_TYPE_RESULT[3:0];
          res_rec[15:8] <= tag;
          res_rec[18:16] <= status;
          res_rec[27] <= job_reacq;
          res_rec[32+5:32] <= code_id;
          res_rec[32+7:32+6] <= band;
          res_rec[32+8] <= rate;
          res_rec[32+10:32+9] <= source;
          res_rec[32+21:32+16] <= channel;
          res_rec[9*32+:32] <= cycles;
          if (status == KG_RES_DONE[2:0]) begin
            res_rec[19] <= detected;
            res_rec[20] <= dwell_confirm;
            res_rec[23] <= dwell_ran && dwell_reuses;
            res_rec[26:24] <= ho_status;
            res_rec[32+31:32+24] <= peak_bin;
            res_rec[64+LOG2_MAX-1:64] <= peak_phase;
            res_rec[64+16+LOG2_MAX-1:64+16] <= second_phase;
            res_rec[3*32+:32] <= doppler;
            res_rec[5*32+:32] <= peak_value;
            res_rec[6*32+:32] <= second_value;
            res_rec[7*32+:32] <= floor_value;
            res_rec[8*32+:8] <= {code_exp, 1'b0} + {pair_exp, 1'b0} + EXP_OFFSET;
            if (origin_valid) begin
              res_rec[10*32+:32] <= origin[47:16];
              res_rec[11*32+:16] <= origin[63:48];
              res_rec[11*32+16+:16] <= origin[15:0];
            end
            res_rec[12*32+:32] <= dwell_ran ? dwell_power : 32'd0;
            res_rec[13*32+:32] <= dwell_ran ? dwell_energy : 32'd0;
            res_rec[14*32+LOG2_MAX-1:14*32] <= dwell_code_phase;
            res_rec[14*32+16] <= cfar_pass;
            res_rec[14*32+17] <= dwell_ran;
            res_rec[14*32+20+:KG_FLAG_W] <= used_flags;
            res_rec[14*32+24+:KG_FFT_EXP_W] <= code_exp;
            res_rec[15*32+:32] <= start_block[31:0];
          end
          state <= ST_RESULT;
        end
        ST_RESULT: begin
          if (res_ready) begin
            res_valid <= 1'b0;
            jobs_done <= jobs_done + 1'b1;
            evt_done <= 1'b1;
            evt_handoff_refused <= (res_rec[26:24] == KG_HO_REFUSED_BUSY[2:0]) ||
                (res_rec[26:24] == KG_HO_REFUSED_TIMELINE[2:0]) ||
                (res_rec[26:24] == KG_HO_REFUSED_GENERATION[2:0]);
            evt_flush_done <= job_flushed && job_last_flushed;
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
