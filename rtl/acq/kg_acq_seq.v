module kg_acq_seq (
    clk,
    rst_n,
    sr_abort,
    sr_abort_done,
    queue_depth,
    pop,
    pop_valid,
    pop_job,
    pop_reacq,
    pop_flushed,
    pop_last_flushed,
    busy,
    check_load,
    job_clear,
    result_build,
    job,
    job_reacq,
    job_flushed,
    job_last_flushed,
    job_invalid,
    source,
    band,
    rate,
    expected_tag,
    dwell_enable,
    chirp_enable,
    handoff_enable,
    index_mask,
    band_rst_sel,
    band_gen,
    band_block,
    cycles,
    status,
    ho_status,
    res_valid,
    result_taken,
    cap_start,
    cap_done,
    cap_abort,
    cap_origin,
    snap_valid,
    snap_tag,
    snap_band,
    snap_rate,
    snap_gen,
    ld_req,
    ld_done,
    ld_err,
    origin,
    origin_valid,
    capture_gen,
    fft_busy,
    search_start,
    search_done,
    pass_start,
    pass_done,
    arith_start,
    arith_task,
    arith_done,
    test_pass,
    test_pass_low,
    peak_refused,
    peak_value,
    peak_phase,
    cfar_pass,
    detected,
    dwell_start,
    dwell_done,
    dwell_best,
    dwell_ran,
    dwell_confirm,
    dwell_lag,
    dwell_code_phase,
    chirp_start,
    chirp_done,
    chirp_flip,
    chirp_fine,
    chirp_ran,
    chirp_flagged,
    fine_doppler,
    ho_start,
    ho_done,
    ho_result,
    block_now
);

  `include "kg_defs.vh"

  parameter integer LOG2_MAX = 14;

  localparam integer SUM_W = 32;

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
  input wire sr_abort;
  output wire sr_abort_done;
  input wire [5:0] queue_depth;
  output reg pop;
  input wire pop_valid;
  input wire [KG_JOB_W-1:0] pop_job;
  input wire pop_reacq;
  input wire pop_flushed;
  input wire pop_last_flushed;
  output wire busy;
  output wire check_load;
  output wire job_clear;
  output wire result_build;
  output reg [KG_JOB_W-1:0] job;
  output reg job_reacq;
  output reg job_flushed;
  output reg job_last_flushed;
  input wire job_invalid;
  input wire [1:0] source;
  input wire [1:0] band;
  input wire rate;
  input wire [7:0] expected_tag;
  input wire dwell_enable;
  input wire chirp_enable;
  input wire handoff_enable;
  input wire [LOG2_MAX-1:0] index_mask;
  input wire band_rst_sel;
  input wire [KG_GEN_W-1:0] band_gen;
  input wire [KG_BLK_W-1:0] band_block;
  output reg [31:0] cycles;
  output reg [2:0] status;
  output reg [2:0] ho_status;
  input wire res_valid;
  input wire result_taken;
  output reg cap_start;
  input wire cap_done;
  input wire cap_abort;
  input wire [KG_ORIGIN_W-1:0] cap_origin;
  input wire snap_valid;
  input wire [7:0] snap_tag;
  input wire [1:0] snap_band;
  input wire snap_rate;
  input wire [KG_GEN_W-1:0] snap_gen;
  output reg ld_req;
  input wire ld_done;
  input wire ld_err;
  output reg [KG_ORIGIN_W-1:0] origin;
  output reg origin_valid;
  output reg [KG_GEN_W-1:0] capture_gen;
  input wire fft_busy;
  output reg search_start;
  input wire search_done;
  output reg pass_start;
  input wire pass_done;
  output reg arith_start;
  output reg [1:0] arith_task;
  input wire arith_done;
  input wire test_pass;
  input wire test_pass_low;
  input wire peak_refused;
  input wire [SUM_W-1:0] peak_value;
  input wire [LOG2_MAX-1:0] peak_phase;
  output reg cfar_pass;
  output reg detected;
  output reg dwell_start;
  input wire dwell_done;
  input wire [1:0] dwell_best;
  output reg dwell_ran;
  output reg dwell_confirm;
  output reg [1:0] dwell_lag;
  output reg [LOG2_MAX-1:0] dwell_code_phase;
  output reg chirp_start;
  input wire chirp_done;
  input wire chirp_flip;
  input wire [31:0] chirp_fine;
  output reg chirp_ran;
  output reg chirp_flagged;
  output reg [31:0] fine_doppler;
  output reg ho_start;
  input wire ho_done;
  input wire [2:0] ho_result;
  output reg [KG_BLK_W-1:0] block_now;

  reg [4:0] state;
  reg second_chance;
  reg [KG_ORIGIN_W-1:0] snap_origin;
  reg snap_from_capture;
  reg band_broken;

  wire [LOG2_MAX-1:0] lag_first = (peak_phase + 1'b1) & index_mask;

  assign busy = (state != ST_IDLE);
  assign sr_abort_done = sr_abort && (state == ST_IDLE) && (queue_depth == 6'd0);
  assign check_load = (state == ST_POP) && pop_valid;
  assign job_clear = (state == ST_POP);
  assign result_build = (state == ST_FINISH);

  // a soft reset ends the job at once, except in the handoff step or once its result is decided
  wire abortable = (state != ST_IDLE) && (state != ST_POP) && (state != ST_HANDOFF) &&
      (state != ST_HO_RUN) && (state != ST_FINISH) && (state != ST_RESULT);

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

      if (sr_abort && abortable) begin
        status <= KG_RES_SOFT_RESET[2:0];
        state  <= ST_FINISH;
      end else begin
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
              if (sr_abort) begin
                status <= KG_RES_SOFT_RESET[2:0];
                state  <= ST_FINISH;
              end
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
          // too, and must then pass twice the dwell factor; a peak in a bin refused as
          // interference gets neither
          ST_CFAR: begin
            if (arith_done) begin
              cfar_pass <= (peak_value != 32'd0) && test_pass && !peak_refused;
              second_chance <= !test_pass;
              if ((peak_value != 32'd0) && !peak_refused && test_pass_low && dwell_enable) begin
                arith_start <= 1'b1;
                arith_task <= TASK_DWELL;
                state <= ST_DWELL_PREP;
              end else begin
                detected <= (peak_value != 32'd0) && test_pass && !peak_refused;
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
            block_now <= band_block;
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
  end

endmodule
