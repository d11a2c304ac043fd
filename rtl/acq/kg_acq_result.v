module kg_acq_result (
    clk,
    rst_n,
    build,
    job,
    job_reacq,
    flush_last,
    status,
    cycles,
    detected,
    cfar_pass,
    dwell_confirm,
    dwell_ran,
    chirp_ran,
    chirp_flip,
    fine_doppler,
    dwell_ms,
    ho_status,
    doppler,
    code_exp,
    pair_exp,
    peak_value,
    peak_phase,
    peak_bin,
    second_value,
    second_phase,
    floor_value,
    origin_valid,
    origin,
    dwell_power,
    dwell_energy,
    dwell_code_phase,
    start_block,
    snap_ms_flags,
    res_valid,
    res_ready,
    res_rec,
    taken,
    jobs_done,
    evt_done,
    evt_handoff_refused,
    evt_flush_done
);

  `include "kg_defs.vh"

  parameter integer LOG2_MAX = 14;

  localparam integer SUM_W = 32;
  localparam [7:0] EXP_OFFSET = 8'd62;

  input wire clk;
  input wire rst_n;
  input wire build;
  input wire [KG_JOB_W-1:0] job;
  input wire job_reacq;
  input wire flush_last;
  input wire [2:0] status;
  input wire [31:0] cycles;
  input wire detected;
  input wire cfar_pass;
  input wire dwell_confirm;
  input wire dwell_ran;
  input wire chirp_ran;
  input wire chirp_flip;
  input wire [31:0] fine_doppler;
  input wire [3:0] dwell_ms;
  input wire [2:0] ho_status;
  input wire [31:0] doppler;
  input wire [KG_FFT_EXP_W-1:0] code_exp;
  input wire [KG_FFT_EXP_W:0] pair_exp;
  input wire [SUM_W-1:0] peak_value;
  input wire [LOG2_MAX-1:0] peak_phase;
  input wire [7:0] peak_bin;
  input wire [SUM_W-1:0] second_value;
  input wire [LOG2_MAX-1:0] second_phase;
  input wire [SUM_W-1:0] floor_value;
  input wire origin_valid;
  input wire [KG_ORIGIN_W-1:0] origin;
  input wire [31:0] dwell_power;
  input wire [31:0] dwell_energy;
  input wire [LOG2_MAX-1:0] dwell_code_phase;
  input wire [36:0] start_block;
  input wire [KG_SNAP_MS_MAX*KG_FLAG_W-1:0] snap_ms_flags;
  output reg res_valid;
  input wire res_ready;
  output reg [KG_REC_W-1:0] res_rec;
  output wire taken;
  output reg [31:0] jobs_done;
  output reg evt_done;
  output reg evt_handoff_refused;
  output reg evt_flush_done;

  wire [7:0] tag = job[7:0];
  wire [1:0] band = job[9:8];
  wire rate = job[10];
  wire [1:0] source = job_reacq ? 2'd0 : job[13:12];
  wire [5:0] code_id = job[21:16];
  wire [5:0] channel = job[29:24];
  wire [3:0] ms_minus_one = job[35:32];
  wire dwell_reused = dwell_ran && (dwell_ms == 4'd0);
  wire chirp_reused = chirp_ran && (rate || (ms_minus_one > 4'd5));
  wire [3:0] chirp_first_ms = rate ? 4'd0 : 4'd6;
  wire [3:0] chirp_last_ms = rate ? 4'd3 : 4'd15;

  // the fields that the record does not carry
  wire unused_bits = &{1'b0, job[255:36], job[31:30], job[23:22], job[15:14], job[11], start_block[36:32], 1'b0};

  // flags of the milliseconds the job read and the exponent, a cycle ahead of the record
  reg [KG_FLAG_W-1:0] used_flags;
  reg [KG_FLAG_W-1:0] used_flags_q;
  reg [7:0] exponent_q;
  integer ms;

  always @(*) begin
    used_flags = {KG_FLAG_W{1'b0}};
    for (ms = 0; ms < KG_SNAP_MS_MAX; ms = ms + 1) begin
      if (ms[3:0] <= ms_minus_one ||
          (dwell_ran && (ms[3:0] == dwell_ms || ms[3:0] == dwell_ms + 4'd1)) ||
          (chirp_ran && ms[3:0] >= chirp_first_ms && ms[3:0] <= chirp_last_ms)) begin
        used_flags = used_flags | snap_ms_flags[ms*KG_FLAG_W+:KG_FLAG_W];
      end
    end
  end

  always @(posedge clk) begin
    used_flags_q <= used_flags;
    exponent_q   <= {1'b0, code_exp, 1'b0} + {pair_exp, 1'b0} + EXP_OFFSET;
  end

  // record
  reg [KG_REC_W-1:0] record;
  wire done = (status == KG_RES_DONE[2:0]);

  always @(*) begin
    record = {KG_REC_W{1'b0}};
    record[3:0] = KG_REC_TYPE_RESULT[3:0];
    record[15:8] = tag;
    record[18:16] = status;
    record[27] = job_reacq;
    record[32+5:32] = code_id;
    record[32+7:32+6] = band;
    record[32+8] = rate;
    record[32+10:32+9] = source;
    record[32+21:32+16] = channel;
    record[9*32+:32] = cycles;
    if (done) begin
      record[19] = detected;
      record[20] = dwell_confirm;
      record[21] = chirp_ran;
      record[22] = chirp_ran && chirp_flip;
      record[23] = dwell_reused || chirp_reused;
      record[26:24] = ho_status;
      record[32+31:32+24] = peak_bin;
      record[64+LOG2_MAX-1:64] = peak_phase;
      record[64+16+LOG2_MAX-1:64+16] = second_phase;
      record[3*32+:32] = doppler;
      if (chirp_ran) begin
        record[4*32+:32] = fine_doppler;
      end
      record[5*32+:32] = peak_value;
      record[6*32+:32] = second_value;
      record[7*32+:32] = floor_value;
      record[8*32+:8]  = exponent_q;
      if (origin_valid) begin
        record[10*32+:32] = origin[47:16];
        record[11*32+:16] = origin[63:48];
        record[11*32+16+:16] = origin[15:0];
      end
      if (dwell_ran) begin
        record[12*32+:32] = dwell_power;
        record[13*32+:32] = dwell_energy;
      end
      record[14*32+LOG2_MAX-1:14*32] = dwell_code_phase;
      record[14*32+16] = cfar_pass;
      record[14*32+17] = dwell_ran;
      record[14*32+20+:KG_FLAG_W] = used_flags_q;
      record[14*32+24+:KG_FFT_EXP_W] = code_exp;
      record[15*32+:32] = start_block[31:0];
    end
  end

  assign taken = res_valid && res_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      res_rec <= {KG_REC_W{1'b0}};
      jobs_done <= 32'd0;
      evt_done <= 1'b0;
      evt_handoff_refused <= 1'b0;
      evt_flush_done <= 1'b0;
    end else begin
      evt_done <= 1'b0;
      evt_handoff_refused <= 1'b0;
      evt_flush_done <= 1'b0;
      if (build) begin
        res_valid <= 1'b1;
        res_rec   <= record;
      end else if (taken) begin
        res_valid <= 1'b0;
        jobs_done <= jobs_done + 1'b1;
        evt_done <= 1'b1;
        evt_handoff_refused <= (res_rec[26:24] == KG_HO_REFUSED_BUSY[2:0]) ||
            (res_rec[26:24] == KG_HO_REFUSED_TIMELINE[2:0]) ||
            (res_rec[26:24] == KG_HO_REFUSED_GENERATION[2:0]);
        evt_flush_done <= flush_last && (res_rec[18:16] != KG_RES_SOFT_RESET[2:0]);
      end
    end
  end

endmodule
