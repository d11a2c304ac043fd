module kg_meas_pps_prove (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  band_valid,
    input logic [          47:0] band_count,
    input logic                  band_rst,
    input logic                  arm,
    input logic                  disarm,
    input logic [          79:0] start,
    input logic [          57:0] period,
    input logic [          58:0] step,
    input logic                  step_write,
    input logic [          25:0] width,
    input logic                  pulse_epoch,
    input logic                  hand_ready,
    input logic                  report_valid,
    input logic                  report_late,
    input logic                  mark_valid,
    input logic [          31:0] mark_number,
    input logic [          47:0] mark_index,
    input logic                  time_ready
);

  `include "kg_defs.vh"

  localparam integer EW = KG_TIME_ENTRY_W;
  localparam integer QW = KG_PPS_QUEUE_W;

  logic armed;
  logic in_flight;
  logic step_pending;
  logic [47:0] next_index;
  logic entry_free;
  logic eval_rec_valid;
  logic eval_reserve;
  logic flight_rec_valid;
  logic [EW-1:0] eval_rec;
  logic [EW-1:0] flight_rec;
  logic hand_valid;
  logic [47:0] hand_index;
  logic [25:0] hand_width;
  logic time_err;
  logic epoch_arm;
  logic [47:0] epoch_at;
  logic mark_dropped;
  logic [QW-1:0] used;
  logic time_valid;
  logic [KG_REC_W-1:0] time_rec;

  kg_meas_pps_sched u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .band_valid(band_valid),
      .band_count(band_count),
      .band_rst(band_rst),
      .arm(arm),
      .disarm(disarm),
      .start(start),
      .period(period),
      .step(step),
      .step_write(step_write),
      .width(width),
      .pulse_epoch(pulse_epoch),
      .armed(armed),
      .in_flight(in_flight),
      .step_pending(step_pending),
      .next_index(next_index),
      .entry_free(entry_free),
      .eval_rec_valid(eval_rec_valid),
      .eval_reserve(eval_reserve),
      .flight_rec_valid(flight_rec_valid),
      .eval_rec(eval_rec),
      .flight_rec(flight_rec),
      .hand_valid(hand_valid),
      .hand_ready(hand_ready),
      .hand_index(hand_index),
      .hand_width(hand_width),
      .report_valid(report_valid),
      .report_late(report_late),
      .time_err(time_err),
      .epoch_arm(epoch_arm),
      .epoch_at(epoch_at)
  );

  kg_meas_pps_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flight_valid(flight_rec_valid),
      .flight_rec(flight_rec),
      .eval_valid(eval_rec_valid),
      .eval_reserve(eval_reserve),
      .eval_rec(eval_rec),
      .mark_valid(mark_valid),
      .mark_number(mark_number),
      .mark_index(mark_index),
      .entry_free(entry_free),
      .mark_dropped(mark_dropped),
      .used(used),
      .time_valid(time_valid),
      .time_ready(time_ready),
      .time_rec(time_rec)
  );

  // the environment: the register block's values and band 0's stream as the specification
  // allows them, and an FE side that holds one pulse and reports only that one. The count
  // goes up by one per sample, and jumps only while no pulse is in flight, which stands for
  // a long run of samples between pulses, so that several pulses fit in the depth.
  logic past_valid = 1'b0;
  logic [3:0] since_sample;
  logic count_known;
  logic [47:0] count_next;
  logic fe_holds;
  logic fe_taken_while_held;

  always @(posedge clk) past_valid <= 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      since_sample <= 4'd8;
      fe_holds <= 1'b0;
      count_known <= 1'b0;
      count_next <= 48'd0;
    end else begin
      since_sample <= band_valid ? 4'd1 : (since_sample == 4'd8 ? 4'd8 : since_sample + 4'd1);
      if (band_rst) begin
        count_known <= 1'b1;
        count_next <= 48'd0;
      end else if (band_valid) begin
        count_known <= 1'b1;
        count_next <= band_count + 48'd1;
      end
      if (band_rst) fe_holds <= 1'b0;
      else if (hand_valid && hand_ready) fe_holds <= 1'b1;
      else if (report_valid) fe_holds <= 1'b0;
    end
  end

  always @(*) begin
    assume (!past_valid || rst_n || !band_valid);
    if (!past_valid) assume (!rst_n);
    assume (!(arm && disarm));
    assume (!(arm && armed));
    assume (period[57:32] >= 26'd8192);
    assume (width != 26'd0 && width < period[57:32]);
    if (band_valid) assume (since_sample == 4'd8 && !band_rst);
    if (band_valid && count_known && (in_flight || hand_valid)) assume (band_count == count_next);
    if (report_valid) assume (fe_holds && !(hand_valid && hand_ready));
  end

  // reference counts: records made and taken, and hand-overs of the current flight
  logic [3:0] made_waiting;  // records made before this cycle and not yet taken
  logic [1:0] hands_in_flight;
  logic [3:0] made_now;

  always @(*) begin
    made_now = {3'd0, eval_rec_valid} + {3'd0, flight_rec_valid} + {3'd0, mark_valid && !mark_dropped};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      made_waiting <= 4'd0;
      hands_in_flight <= 2'd0;
    end else begin
      made_waiting <= made_waiting + made_now - {3'd0, time_valid && time_ready};
      if (in_flight && !$past(in_flight)) hands_in_flight <= {1'b0, hand_valid && hand_ready};
      else if (hand_valid && hand_ready) hands_in_flight <= hands_in_flight + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (past_valid && rst_n && $past(rst_n)) begin
      // the hand-over holds its pulse until the FE side takes it, or a break ends it
      if ($past(hand_valid && !hand_ready && !band_rst))
        assert (hand_valid && hand_index == $past(hand_index) && hand_width == $past(hand_width));
      // a hand-over only for a pulse in flight, and one per flight: nothing duplicated
      if (hand_valid) assert (in_flight);
      assert (hands_in_flight <= 2'd1);
      // a flight ends only with its record, and a flight record only ends a flight
      if ($past(in_flight) && !in_flight) assert ($past(flight_rec_valid) || $past(band_rst));
      if (flight_rec_valid) assert (in_flight);
      // the queue never holds more than its entries, a flight's entry included, and loses
      // nothing: a record made in m waits from m+1 until it is taken
      assert ({1'b0, made_waiting} + {4'd0, in_flight} <= 5'd4);
      assert (time_valid == (made_waiting != 4'd0));
      if (time_valid && time_ready) assert (made_waiting != 4'd0);
      if (flight_rec_valid || eval_rec_valid) assert (!mark_dropped || made_waiting + made_now <= 4'd4);
    end
  end

  always @(posedge clk) begin
    if (past_valid && rst_n) begin
      cover (hand_valid && hand_ready);
      cover (flight_rec_valid && !report_late);
      cover (flight_rec_valid && band_rst);
      cover (time_err);
      cover (made_waiting == 4'd4);
    end
  end

endmodule
