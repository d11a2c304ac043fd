module kg_meas_pps_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [ 0:0] band_rst,
    input logic [ 0:0] band_valid,
    input logic        rb_req,
    input logic        rb_write,
    input logic [11:0] rb_addr,
    input logic        pps_hand_valid,
    input logic        pps_hand_ready,
    input logic        pps_report_valid,
    input logic        pps_report_late,
    input logic        pps_mark_valid,
    input logic        pps_overrun,
    input logic        time_valid,
    input logic        time_ready,
    input logic        epoch_valid,
    input logic        pps_irq
);

  // a pulse handed to band 0's FE side
  meas_pps_hand :
  cover property (@(posedge clk) disable iff (!rst_n) pps_hand_valid && pps_hand_ready);

  // the hand-over waits for the FE side
  meas_pps_hand_waits :
  cover property (@(posedge clk) disable iff (!rst_n) pps_hand_valid && !pps_hand_ready);

  meas_pps_report_fired :
  cover property (@(posedge clk) disable iff (!rst_n) pps_report_valid && !pps_report_late);

  meas_pps_report_late :
  cover property (@(posedge clk) disable iff (!rst_n) pps_report_valid && pps_report_late);

  // band 0's reset or a break while a hand-over waits
  meas_pps_break_in_hand :
  cover property (@(posedge clk) disable iff (!rst_n) pps_hand_valid && band_rst[0]);

  meas_pps_mark :
  cover property (@(posedge clk) disable iff (!rst_n) pps_mark_valid);

  meas_pps_fe_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) pps_overrun);

  // a time record held for 16 cycles, as by a full or stopped ring
  meas_pps_record_held :
  cover property (@(posedge clk) disable iff (!rst_n) (time_valid && !time_ready) [* 16]);

  // a steering write requested while band 0 delivers a sample
  meas_pps_write_at_sample :
  cover property (@(posedge clk) disable iff (!rst_n)
    rb_req && rb_write && band_valid[0] && (rb_addr == 12'h098 || rb_addr == 12'h0A0 || rb_addr == 12'h0A4));

  meas_pps_irq :
  cover property (@(posedge clk) disable iff (!rst_n) pps_irq);

endmodule

bind kg_meas_top kg_meas_pps_cover u_meas_pps_cover (
    .clk(clk),
    .rst_n(rst_n),
    .band_rst(band_rst[0]),
    .band_valid(band_valid[0]),
    .rb_req(rb_req),
    .rb_write(rb_write),
    .rb_addr(rb_addr),
    .pps_hand_valid(pps_hand_valid),
    .pps_hand_ready(pps_hand_ready),
    .pps_report_valid(pps_report_valid),
    .pps_report_late(pps_report_late),
    .pps_mark_valid(pps_mark_valid),
    .pps_overrun(pps_overrun),
    .time_valid(time_valid),
    .time_ready(time_ready),
    .epoch_valid(epoch_valid),
    .pps_irq(pps_irq)
);
