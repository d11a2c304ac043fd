module kg_meas_pps_sched (
    clk,
    rst_n,
    band_valid,
    band_count,
    band_rst,
    arm,
    disarm,
    start,
    period,
    step,
    step_write,
    width,
    pulse_epoch,
    armed,
    in_flight,
    step_pending,
    next_index,
    entry_free,
    eval_rec_valid,
    eval_reserve,
    flight_rec_valid,
    eval_rec,
    flight_rec,
    hand_valid,
    hand_ready,
    hand_index,
    hand_width,
    report_valid,
    report_late,
    time_err,
    epoch_arm,
    epoch_at
);

  `include "kg_defs.vh"

  localparam integer TW = KG_PPS_TIME_W;
  localparam integer FW = KG_PPS_FRAC_W;
  localparam integer PW = KG_PPS_PERIOD_W + KG_PPS_FRAC_W;
  localparam integer SW = KG_PPS_STEP_W + KG_PPS_FRAC_W;
  localparam integer WW = KG_PPS_WIDTH_W;
  localparam integer HW = KG_CNT_W - 32;
  localparam integer STAGES = 7;
  localparam [KG_CNT_W-1:0] LEAD = {{(KG_CNT_W - 32) {1'b0}}, KG_PPS_LEAD[31:0]};
  localparam integer LEAD_LOG2 = 11;
  localparam integer SPACING_LOG2 = 13;
  localparam [1:0] KIND_FIRED = KG_TIME_KIND_FIRED[1:0];
  localparam [1:0] KIND_MISSED = KG_TIME_KIND_MISSED[1:0];
  localparam [2:0] WHY_NONE = 3'd0;
  localparam [2:0] WHY_SPACING = KG_TIME_SPACING[2:0];
  localparam [2:0] WHY_PASSED = KG_TIME_PASSED[2:0];
  localparam [2:0] WHY_TIMELINE = KG_TIME_TIMELINE[2:0];
  localparam [2:0] WHY_LATE = KG_TIME_LATE[2:0];

  input wire clk;
  input wire rst_n;
  input wire band_valid;
  input wire [KG_CNT_W-1:0] band_count;
  input wire band_rst;
  input wire arm;
  input wire disarm;
  input wire [TW-1:0] start;
  input wire [PW-1:0] period;
  input wire [SW-1:0] step;
  input wire step_write;
  input wire [WW-1:0] width;
  input wire pulse_epoch;
  output reg armed;
  output reg in_flight;
  output reg step_pending;
  output reg [KG_CNT_W-1:0] next_index;
  input wire entry_free;
  output wire eval_rec_valid;
  output wire eval_reserve;
  output wire flight_rec_valid;
  output wire [KG_TIME_ENTRY_W-1:0] eval_rec;
  output wire [KG_TIME_ENTRY_W-1:0] flight_rec;
  output reg hand_valid;
  input wire hand_ready;
  output wire [KG_CNT_W-1:0] hand_index;
  output wire [WW-1:0] hand_width;
  input wire report_valid;
  input wire report_late;
  output reg time_err;
  output reg epoch_arm;
  output reg [KG_CNT_W-1:0] epoch_at;

  // schedule state
  reg first_q;
  reg passed_q;
  reg step_new_q;
  reg [TW-1:0] base_q;
  reg [31:0] seq_q;
  reg last_valid_q;
  reg [KG_CNT_W-1:0] last_q;
  reg [WW-1:0] last_width_q;
  reg band_rst_prev_q;

  // evaluation stages, one sample at a time
  reg [STAGES-1:0] stage_q;
  reg kill_q;
  wire busy = |stage_q;
  wire eval_start = armed & band_valid & ~band_rst & ~busy;
  wire apply_cycle = stage_q[STAGES-1];
  wire killed = kill_q | band_rst | arm;

  // operands taken at the start
  reg [KG_CNT_W-1:0] smp_q;
  reg [TW-1:0] op_base_q;
  reg [TW-1:0] op_period_q;
  reg [TW-1:0] op_step_q;
  reg op_used_step_q;
  reg [PW-1:0] op_record_period_q;
  reg [WW-1:0] op_width_q;

  // base plus period, then plus step, in 32-bit pieces
  reg [31:0] sum0_q;
  reg sum0_c_q;
  reg [31:0] sum1_q;
  reg sum1_c_q;
  reg [HW-1:0] sum2_q;
  reg [31:0] time0_q;
  reg time0_c_q;
  reg [31:0] time1_q;
  reg time1_c_q;
  reg [HW-1:0] time2_q;

  // index differences to the sample and to the last pulse handed over
  reg [31:0] ahead_lo_q;
  reg ahead_b_q;
  reg [31:0] apart_lo_q;
  reg apart_b_q;
  reg [HW-1:0] ahead_hi_q;
  reg [HW-1:0] apart_hi_q;

  // decision
  reg due_q;
  reg passed_now_q;
  reg crowded_q;

  wire [32:0] add_s1 = {1'b0, op_base_q[31:0]} + {1'b0, op_period_q[31:0]};
  wire [32:0] add_s2a = {1'b0, op_base_q[63:32]} + {1'b0, op_period_q[63:32]} + {32'd0, sum0_c_q};
  wire [32:0] add_s2b = {1'b0, sum0_q} + {1'b0, op_step_q[31:0]};
  wire [HW-1:0] add_s3a = op_base_q[TW-1:64] + op_period_q[TW-1:64] + {{(HW - 1) {1'b0}}, sum1_c_q};
  wire [32:0] add_s3b = {1'b0, sum1_q} + {1'b0, op_step_q[63:32]} + {32'd0, time0_c_q};
  wire [HW-1:0] add_s4a = sum2_q + op_step_q[TW-1:64] + {{(HW - 1) {1'b0}}, time1_c_q};
  wire [32:0] add_s4b = {1'b0, time1_q} - {1'b0, smp_q[31:0]};
  wire [32:0] add_s4c = {1'b0, time1_q} - {1'b0, last_q[31:0]};
  wire [HW-1:0] add_s5a = time2_q - smp_q[KG_CNT_W-1:32] - {{(HW - 1) {1'b0}}, ahead_b_q};
  wire [HW-1:0] add_s5b = time2_q - last_q[KG_CNT_W-1:32] - {{(HW - 1) {1'b0}}, apart_b_q};

  wire [KG_CNT_W-1:0] ahead = {ahead_hi_q, ahead_lo_q};
  wire [KG_CNT_W-1:0] apart = {apart_hi_q, apart_lo_q};
  wire [TW-1:0] pulse_time = {time2_q, time1_q, time0_q};
  wire [KG_CNT_W-1:0] pulse_index = pulse_time[TW-1:FW];

  always @(posedge clk) begin
    if (eval_start) begin
      smp_q <= band_count;
      op_base_q <= base_q;
      op_period_q <= first_q ? {TW{1'b0}} : {{(KG_CNT_W - KG_PPS_PERIOD_W) {1'b0}}, period};
      op_step_q <= step_pending ? {{(KG_CNT_W - KG_PPS_STEP_W) {step[SW-1]}}, step} : {TW{1'b0}};
      op_used_step_q <= step_pending;
      op_record_period_q <= period;
      op_width_q <= width;
    end
    if (stage_q[0]) begin
      {sum0_c_q, sum0_q} <= add_s1;
    end
    if (stage_q[1]) begin
      {sum1_c_q, sum1_q}   <= add_s2a;
      {time0_c_q, time0_q} <= add_s2b;
    end
    if (stage_q[2]) begin
      sum2_q <= add_s3a;
      {time1_c_q, time1_q} <= add_s3b;
    end
    if (stage_q[3]) begin
      time2_q <= add_s4a;
      {ahead_b_q, ahead_lo_q} <= add_s4b;
      {apart_b_q, apart_lo_q} <= add_s4c;
    end
    if (stage_q[4]) begin
      ahead_hi_q <= add_s5a;
      apart_hi_q <= add_s5b;
    end
    if (stage_q[5]) begin
      // due exactly one block ahead; before that (or behind the count) the freeze point passed
      due_q <= (ahead == LEAD);
      passed_now_q <= ahead[KG_CNT_W-1] | (ahead[KG_CNT_W-1:LEAD_LOG2] == {(KG_CNT_W - LEAD_LOG2) {1'b0}});
      crowded_q <= last_valid_q & (apart[KG_CNT_W-1] |
          (apart[KG_CNT_W-1:SPACING_LOG2] == {(KG_CNT_W - SPACING_LOG2) {1'b0}}) |
          ((apart[KG_CNT_W-1:WW] == {(KG_CNT_W - WW) {1'b0}}) & (apart[WW-1:0] <= last_width_q)));
    end
  end

  // outcome in the last stage
  wire apply = apply_cycle & ~killed;
  wire need_entry = due_q | passed_now_q;
  wire twice_passed = passed_now_q & passed_q;
  wire no_entry = need_entry & ~entry_free;
  wire self_disarm = apply & (twice_passed | no_entry);
  wire take_passed = apply & passed_now_q & ~twice_passed & ~no_entry;
  wire take_crowded = apply & due_q & crowded_q & ~no_entry;
  wire take_hand = apply & due_q & ~crowded_q & ~no_entry;
  wire advance = take_passed | take_crowded | take_hand;
  wire consume = advance & op_used_step_q & ~step_new_q & ~step_write;

  assign eval_rec_valid = take_passed | take_crowded;
  assign eval_reserve = take_hand;
  assign eval_rec = {
    KIND_MISSED,
    take_passed ? WHY_PASSED : WHY_SPACING,
    seq_q,
    pulse_time,
    op_record_period_q,
    {WW{1'b0}}
  };

  // pulse in flight
  reg [31:0] flight_seq_q;
  reg [TW-1:0] flight_time_q;
  reg [PW-1:0] flight_period_q;
  reg [WW-1:0] flight_width_q;

  wire flight_break = in_flight & band_rst;
  wire flight_report = in_flight & ~band_rst & report_valid;
  wire [1:0] flight_kind = (flight_report && !report_late) ? KIND_FIRED : KIND_MISSED;
  wire [2:0] flight_why = flight_break ? WHY_TIMELINE : (report_late ? WHY_LATE : WHY_NONE);

  assign flight_rec_valid = flight_break | flight_report;
  assign flight_rec = {
    flight_kind, flight_why, flight_seq_q, flight_time_q, flight_period_q, flight_width_q
  };

  assign hand_index = flight_time_q[TW-1:FW];
  assign hand_width = flight_width_q;

  wire break_edge = band_rst & ~band_rst_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_q <= {STAGES{1'b0}};
      kill_q <= 1'b0;
      armed <= 1'b0;
      first_q <= 1'b1;
      passed_q <= 1'b0;
      step_pending <= 1'b0;
      step_new_q <= 1'b0;
      base_q <= {TW{1'b0}};
      seq_q <= 32'd0;
      last_valid_q <= 1'b0;
      last_q <= {KG_CNT_W{1'b0}};
      last_width_q <= {WW{1'b0}};
      next_index <= {KG_CNT_W{1'b0}};
      in_flight <= 1'b0;
      hand_valid <= 1'b0;
      flight_seq_q <= 32'd0;
      flight_time_q <= {TW{1'b0}};
      flight_period_q <= {PW{1'b0}};
      flight_width_q <= {WW{1'b0}};
      time_err <= 1'b0;
      epoch_arm <= 1'b0;
      epoch_at <= {KG_CNT_W{1'b0}};
      band_rst_prev_q <= 1'b1;
    end else begin
      stage_q <= {stage_q[STAGES-2:0], eval_start};
      band_rst_prev_q <= band_rst;
      time_err <= 1'b0;
      epoch_arm <= 1'b0;

      // an evaluation is discarded by a band reset or an arm at any point
      if (eval_start) begin
        kill_q <= 1'b0;
      end else if (busy && (band_rst || arm)) begin
        kill_q <= 1'b1;
      end

      if (step_write) begin
        step_new_q <= 1'b1;
      end else if (eval_start) begin
        step_new_q <= 1'b0;
      end

      if (step_write) begin
        step_pending <= 1'b1;
      end else if (arm) begin
        step_pending <= 1'b0;
      end else if (consume) begin
        step_pending <= 1'b0;
      end

      // arming state
      if (arm) begin
        armed <= 1'b1;
      end else if (disarm || self_disarm || (break_edge && armed)) begin
        armed <= 1'b0;
      end
      if ((self_disarm || (break_edge && armed)) && !arm) begin
        time_err <= 1'b1;
      end

      if (arm) begin
        first_q    <= 1'b1;
        passed_q   <= 1'b0;
        base_q     <= start;
        next_index <= start[TW-1:FW];
      end else if (apply) begin
        next_index <= pulse_index;
        passed_q   <= take_passed;
        if (advance) begin
          first_q <= 1'b0;
          base_q  <= pulse_time;
          seq_q   <= seq_q + 32'd1;
        end
      end

      // last pulse handed over, forgotten at a timeline break
      if (band_rst) begin
        last_valid_q <= 1'b0;
      end else if (take_hand) begin
        last_valid_q <= 1'b1;
        last_q       <= pulse_index;
        last_width_q <= op_width_q;
      end

      // flight: resolved by its report or a break, then the next pulse may be handed over
      if (take_hand) begin
        in_flight       <= 1'b1;
        hand_valid      <= 1'b1;
        flight_seq_q    <= seq_q;
        flight_time_q   <= pulse_time;
        flight_period_q <= op_record_period_q;
        flight_width_q  <= op_width_q;
      end else begin
        if (flight_rec_valid) begin
          in_flight <= 1'b0;
        end
        if (band_rst || hand_ready) begin
          hand_valid <= 1'b0;
        end
      end

      if (take_hand && pulse_epoch) begin
        epoch_arm <= 1'b1;
        epoch_at  <= pulse_index;
      end
    end
  end

endmodule
