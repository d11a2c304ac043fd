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
    chirp_start,
    chirp_lag,
    chirp_coarse,
    chirp_done,
    chirp_flip,
    chirp_fine,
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

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_POP = 5'd1;
  localparam [4:0] ST_DECODE = 5'd2;
  localparam [4:0] ST_SETUP = 5'd3;
  localparam [4:0] ST_SOURCE = 5'd5;
  localparam [4:0] ST_CAP_WAIT = 5'd6;
  localparam [4:0] ST_LD_WAIT = 5'd7;
  localparam [4:0] ST_SEARCH = 5'd8;
  localparam [4:0] ST_PASS = 5'd9;
  localparam [4:0] ST_CFAR = 5'd10;
  localparam [4:0] ST_DWELL_RUN = 5'd11;
  localparam [4:0] ST_DWELL_TEST = 5'd12;
  localparam [4:0] ST_HANDOFF = 5'd13;
  localparam [4:0] ST_HO_RUN = 5'd14;
  localparam [4:0] ST_DWELL_PREP = 5'd15;
  localparam [4:0] ST_FINISH = 5'd18;
  localparam [4:0] ST_RESULT = 5'd19;
  localparam [4:0] ST_SEARCH_GO = 5'd20;
  localparam [4:0] ST_CHIRP_CHECK = 5'd21;
  localparam [4:0] ST_CHIRP_PREP = 5'd22;
  localparam [4:0] ST_CHIRP_RUN = 5'd23;

  localparam [1:0] TASK_SETUP = 2'd0;
  localparam [1:0] TASK_CFAR = 2'd1;
  localparam [1:0] TASK_DWELL = 2'd2;
  localparam [1:0] TASK_CONFIRM = 2'd3;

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
  output wire [31:0] jobs_done;
  output wire evt_done;
  output wire evt_handoff_refused;
  output wire evt_flush_done;
  input wire [7:0] dwell_factor;
  input wire [7:0] ho_lead;
  input wire [NB*16-1:0] code_period;
  input wire [NB*32-1:0] code_rate;
  input wire [NB*16-1:0] code_aid;
  input wire [NB-1:0] band_rst;
  input wire [NB*KG_GEN_W-1:0] timeline_gen;
  input wire [NB*KG_CNT_W-1:0] band_count;
  output wire res_valid;
  input wire res_ready;
  output wire [KG_REC_W-1:0] res_rec;
  output reg cap_start;
  output wire [1:0] cap_band;
  output wire cap_rate;
  output wire [KG_NCO_W-1:0] cap_freq;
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
  output wire [KG_NCO_W-1:0] increment_first;
  output wire [KG_NCO_W-1:0] increment_step;
  output wire [KG_NCO_W-1:0] dwell_increment;
  output wire [KG_CPH_W-1:0] dwell_phase;
  output wire [15:0] exclusion;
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
  output wire ho_valid;
  output reg chirp_start;
  output wire [1:0] chirp_lag;
  output wire [31:0] chirp_coarse;
  input wire chirp_done;
  input wire chirp_flip;
  input wire [31:0] chirp_fine;
  output wire [KG_CH_W-1:0] ho_chan;
  output wire [KG_CHGEN_W-1:0] ho_gen;
  output wire ho_gen_check;
  output wire [1:0] ho_band;
  output wire [KG_CODE_ID_W-1:0] ho_code_id;
  output wire [KG_GEN_W-1:0] ho_timeline_gen;
  output wire [KG_BLK_W-1:0] ho_block;
  output wire [KG_CPH_W-1:0] ho_code_phase;
  output wire [KG_NCO_W-1:0] ho_code_rate;
  output wire [KG_NCO_W-1:0] ho_carr_phase;
  output wire [KG_NCO_W-1:0] ho_carr_rate;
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
  wire chirp_enable = job[23];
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

  // band selected fields, padded to four bands so that a job naming a missing band reads zeros;
  // the register values are taken a cycle late, which no step can see
  wire [4*16-1:0] period_all = {{((4 - NB) * 16) {1'b0}}, code_period};
  wire [4*32-1:0] rate_all = {{((4 - NB) * 32) {1'b0}}, code_rate};
  wire [4*16-1:0] aid_all = {{((4 - NB) * 16) {1'b0}}, code_aid};
  wire [4*KG_GEN_W-1:0] gen_all = {{((4 - NB) * KG_GEN_W) {1'b0}}, timeline_gen};
  wire [4*KG_CNT_W-1:0] count_all = {{((4 - NB) * KG_CNT_W) {1'b0}}, band_count};
  wire [3:0] band_rst_all = {{(4 - NB) {1'b0}}, band_rst};
  reg [15:0] band_period;
  reg [31:0] band_rate;
  reg [15:0] band_aid;
  wire band_rst_sel = band_rst_all[band];
  wire [KG_GEN_W-1:0] band_gen = gen_all[band*KG_GEN_W+:KG_GEN_W];
  wire [KG_CNT_W-1:0] band_now = count_all[band*KG_CNT_W+:KG_CNT_W];
  wire [LOG2_MAX:0] cells = rate ? (1 << 14) : (1 << 12);
  wire [LOG2_MAX-1:0] index_mask = cells[LOG2_MAX-1:0] - 1'b1;
  wire [4:0] log2_cells = rate ? 5'd14 : 5'd12;

  always @(posedge clk) begin
    band_period <= period_all[band*16+:16];
    band_rate <= rate_all[band*32+:32];
    band_aid <= aid_all[band*16+:16];
  end

  // validity, judged as the job leaves the queue
  reg [4:0] state;
  wire job_invalid;

  kg_acq_check #(
      .NB(NB),
      .NCH(NCH),
      .FFT_LOG2_MAX(FFT_LOG2_MAX)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .load(state == ST_POP && pop_valid),
      .job(pop_job),
      .reacq(pop_reacq),
      .invalid(job_invalid)
  );

  reg [31:0] cycles;
  reg [2:0] status;
  reg cfar_pass;
  reg dwell_ran;
  reg dwell_confirm;
  reg detected;
  reg arith_start;
  reg [1:0] arith_task;
  wire arith_done;
  wire test_pass;
  wire test_pass_low;
  reg second_chance;
  reg chirp_ran;
  reg chirp_flagged;
  reg [31:0] fine_doppler;
  reg [1:0] dwell_lag;
  reg [31:0] handoff_doppler;
  wire [31:0] doppler;
  reg [KG_ORIGIN_W-1:0] origin;
  reg origin_valid;
  reg [KG_ORIGIN_W-1:0] snap_origin;
  reg snap_from_capture;
  reg [KG_GEN_W-1:0] capture_gen;
  reg band_broken;
  reg [LOG2_MAX-1:0] dwell_code_phase;
  reg [2:0] ho_status;
  reg [KG_BLK_W-1:0] block_now;
  reg ho_start;
  wire result_taken;
  wire ho_done;
  wire [2:0] ho_result;
  wire [36:0] start_block;

  wire [LOG2_MAX-1:0] lag_first = (peak_phase + 1'b1) & index_mask;
  wire [LOG2_MAX-1:0] peak_back = (cells[LOG2_MAX-1:0] - peak_phase) & index_mask;
  assign busy = (state != ST_IDLE);
  assign chirp_lag = dwell_lag;
  assign chirp_coarse = doppler;

  // the handoff takes the fine Doppler when the chirp stage ran; it starts a cycle after either
  // is set
  always @(posedge clk) begin
    handoff_doppler <= chirp_ran ? fine_doppler : doppler;
  end

  assign flushed_in_flight = busy && job_flushed;

  // reserved job bits and the parts of wide results that never matter
  wire unused_bits = &{
    1'b0,
    job[255:201],
    job[191:173],
    job[95:80],
    centre[31],
    job[39:36],
    job[30],
    job[15:14],
    job[11],
    band_now[KG_BLK_LOG2-1:0],
    cells[LOG2_MAX],
    1'b0
  };

  // job sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      pop <= 1'b0;
      job <= {KG_JOB_W{1'b0}};
      job_reacq <= 1'b0;
      job_flushed <= 1'b0;
      job_last_flushed <= 1'b0;
      cycles <= 32'd0;
      status <= 3'd0;
      ho_status <= 3'd0;
      cap_start <= 1'b0;
      ld_req <= 1'b0;
      search_start <= 1'b0;
      pass_start <= 1'b0;
      dwell_start <= 1'b0;
      cfar_pass <= 1'b0;
      dwell_ran <= 1'b0;
      dwell_confirm <= 1'b0;
      detected <= 1'b0;
      origin <= {KG_ORIGIN_W{1'b0}};
      origin_valid <= 1'b0;
      snap_origin <= {KG_ORIGIN_W{1'b0}};
      snap_from_capture <= 1'b0;
      capture_gen <= {KG_GEN_W{1'b0}};
      band_broken <= 1'b0;
      dwell_code_phase <= {LOG2_MAX{1'b0}};
      block_now <= {KG_BLK_W{1'b0}};
      ho_start <= 1'b0;
      arith_start <= 1'b0;
      arith_task <= TASK_SETUP;
      second_chance <= 1'b0;
      chirp_start <= 1'b0;
      chirp_ran <= 1'b0;
      chirp_flagged <= 1'b0;
      fine_doppler <= 32'd0;
      dwell_lag <= 2'd1;
    end else begin
      pop <= 1'b0;
      arith_start <= 1'b0;
      cap_start <= 1'b0;
      ld_req <= 1'b0;
      search_start <= 1'b0;
      pass_start <= 1'b0;
      dwell_start <= 1'b0;
      chirp_start <= 1'b0;
      ho_start <= 1'b0;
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
            dwell_code_phase <= {LOG2_MAX{1'b0}};
            chirp_ran <= 1'b0;
            chirp_flagged <= 1'b0;
            fine_doppler <= 32'd0;
            dwell_lag <= 2'd1;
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
            arith_start <= 1'b1;
            arith_task <= TASK_SETUP;
            state <= ST_SETUP;
          end
        end
        ST_SETUP: begin
          if (arith_done) begin
            state <= ST_SOURCE;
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
            arith_start <= 1'b1;
            arith_task <= TASK_CFAR;
            state <= ST_CFAR;
          end
        end
        // a peak between three quarters of the CFAR threshold and the threshold gets the dwell
        // too, and must then pass twice the dwell factor
        ST_CFAR: begin
          if (arith_done) begin
            cfar_pass <= (peak_value != 32'd0) && test_pass;
            second_chance <= !test_pass;
            if ((peak_value != 32'd0) && test_pass_low && dwell_enable) begin
              arith_start <= 1'b1;
              arith_task <= TASK_DWELL;
              state <= ST_DWELL_PREP;
            end else begin
              detected <= (peak_value != 32'd0) && test_pass;
              state <= ST_CHIRP_CHECK;
            end
          end
        end
        ST_DWELL_PREP: begin
          if (arith_done) begin
            dwell_start <= 1'b1;
            dwell_ran <= 1'b1;
            state <= ST_DWELL_RUN;
          end
        end
        ST_DWELL_RUN: begin
          if (dwell_done) begin
            arith_start <= 1'b1;
            arith_task <= TASK_CONFIRM;
            state <= ST_DWELL_TEST;
            dwell_lag <= dwell_best;
            case (dwell_best)
              2'd0: dwell_code_phase <= lag_first;
              2'd1: dwell_code_phase <= peak_phase;
              default: dwell_code_phase <= (peak_phase - 1'b1) & index_mask;
            endcase
          end
        end
        ST_DWELL_TEST: begin
          if (arith_done) begin
            dwell_confirm <= second_chance ? test_pass_low : test_pass;
            detected <= second_chance ? test_pass_low : test_pass;
            state <= ST_CHIRP_CHECK;
          end
        end

        // chirp stage, with the dwell's carrier and code phase computed when the dwell did not run
        ST_CHIRP_CHECK: begin
          if (!detected || !chirp_enable) begin
            state <= ST_HANDOFF;
          end else if (dwell_ran) begin
            chirp_start <= 1'b1;
            state <= ST_CHIRP_RUN;
          end else begin
            arith_start <= 1'b1;
            arith_task <= TASK_DWELL;
            state <= ST_CHIRP_PREP;
          end
        end
        ST_CHIRP_PREP: begin
          if (arith_done) begin
            chirp_start <= 1'b1;
            state <= ST_CHIRP_RUN;
          end
        end
        ST_CHIRP_RUN: begin
          if (chirp_done) begin
            chirp_ran <= 1'b1;
            chirp_flagged <= chirp_flip;
            fine_doppler <= chirp_fine;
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
            ho_start <= 1'b1;
            state <= ST_HO_RUN;
          end
        end
        ST_HO_RUN: begin
          if (ho_done) begin
            ho_status <= ho_result;
            state <= ST_FINISH;
          end
        end

        // result record
        ST_FINISH: begin
          state <= ST_RESULT;
        end
        ST_RESULT: begin
          if (result_taken) begin
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // search arithmetic and the two tests
  kg_acq_arith #(
      .LOG2_MAX(LOG2_MAX)
  ) u_arith (
      .clk(clk),
      .rst_n(rst_n),
      .start(arith_start),
      .task_id(arith_task),
      .done(arith_done),
      .rate(rate),
      .bin_count(bin_count),
      .spacing(spacing),
      .centre(centre),
      .cfar_factor(cfar_factor),
      .band_period(band_period),
      .peak_value(peak_value),
      .peak_phase(peak_phase),
      .peak_bin(peak_bin),
      .cell_sum(cell_sum),
      .dwell_factor(dwell_factor),
      .dwell_power(dwell_power),
      .dwell_energy(dwell_energy),
      .cap_freq(cap_freq),
      .increment_first(increment_first),
      .increment_step(increment_step),
      .exclusion(exclusion),
      .doppler(doppler),
      .dwell_phase(dwell_phase),
      .dwell_increment(dwell_increment),
      .test_pass(test_pass),
      .test_pass_low(test_pass_low)
  );

  // handoff arithmetic and command
  kg_acq_handoff #(
      .LOG2_MAX(LOG2_MAX)
  ) u_handoff (
      .clk(clk),
      .rst_n(rst_n),
      .clear(state == ST_POP),
      .start(ho_start),
      .log2_cells(log2_cells),
      .doppler(handoff_doppler),
      .peak_back(peak_back),
      .band_period(band_period),
      .band_rate(band_rate),
      .band_aid(band_aid),
      .origin(origin),
      .block_now(block_now),
      .ho_lead(ho_lead),
      .capture_gen(capture_gen),
      .done(ho_done),
      .status(ho_result),
      .start_block(start_block),
      .ho_valid(ho_valid),
      .ho_timeline_gen(ho_timeline_gen),
      .ho_block(ho_block),
      .ho_code_phase(ho_code_phase),
      .ho_code_rate(ho_code_rate),
      .ho_carr_phase(ho_carr_phase),
      .ho_carr_rate(ho_carr_rate),
      .ho_resp_valid(ho_resp_valid),
      .ho_resp_status(ho_resp_status)
  );

  // result record, events and the count of results taken
  kg_acq_result #(
      .LOG2_MAX(LOG2_MAX)
  ) u_result (
      .clk(clk),
      .rst_n(rst_n),
      .build(state == ST_FINISH),
      .job(job),
      .job_reacq(job_reacq),
      .flush_last(job_flushed && job_last_flushed),
      .status(status),
      .cycles(cycles),
      .detected(detected),
      .cfar_pass(cfar_pass),
      .dwell_confirm(dwell_confirm),
      .dwell_ran(dwell_ran),
      .chirp_ran(chirp_ran),
      .chirp_flip(chirp_flagged),
      .fine_doppler(fine_doppler),
      .dwell_ms(job_dwell_ms),
      .ho_status(ho_status),
      .doppler(doppler),
      .code_exp(code_exp),
      .pair_exp(pair_exp),
      .peak_value(peak_value),
      .peak_phase(peak_phase),
      .peak_bin(peak_bin),
      .second_value(second_value),
      .second_phase(second_phase),
      .floor_value(floor_value),
      .origin_valid(origin_valid),
      .origin(origin),
      .dwell_power(dwell_power),
      .dwell_energy(dwell_energy),
      .dwell_code_phase(dwell_code_phase),
      .start_block(start_block),
      .snap_ms_flags(snap_ms_flags),
      .res_valid(res_valid),
      .res_ready(res_ready),
      .res_rec(res_rec),
      .taken(result_taken),
      .jobs_done(jobs_done),
      .evt_done(evt_done),
      .evt_handoff_refused(evt_handoff_refused),
      .evt_flush_done(evt_flush_done)
  );

endmodule
