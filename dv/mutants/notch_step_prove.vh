// included at the end of a copy of kg_ic_notch for the proof of mutant row 33: the
// normalized step (d_delta_i, d_delta_q) is written in every cycle with g_valid and read
// only in the stage that d_valid enables, so d_valid must follow a write after the reset
reg step_written;
reg step_started = 1'b0;

// the proof starts in reset, as at power-on
always @(posedge clk) begin
  step_started <= 1'b1;
end

always @* begin
  if (!step_started) begin
    assume (!rst_n);
  end
end

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    step_written <= 1'b0;
  end else if (g_valid) begin
    step_written <= 1'b1;
  end
end

always @* begin
  if (rst_n) begin
    step_written_before_read : assert (!d_valid || step_written);
  end
end
