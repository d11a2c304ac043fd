module kg_fe_cover #(
    parameter integer NB  = 2,
    parameter integer NCH = 64
) (
    input logic            clk,
    input logic            rst_n,
    input logic [  NB-1:0] out_valid,
    input logic [NB*4-1:0] out_flags,
    input logic [NB*4-1:0] evt,
    input logic [ NCH-1:0] tracking
);

  localparam integer FlagSat = 1;
  localparam integer EvtGap = 1;
  localparam integer BurstSamples = 8;

  // saturated samples in a row, per band
  logic [3:0] sat_run_q[NB];
  logic [NB-1:0] gap;
  logic [NB-1:0] burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NB; b++) sat_run_q[b] <= '0;
    end else begin
      for (int b = 0; b < NB; b++) begin
        if (out_valid[b]) begin
          if (!out_flags[b*4+FlagSat]) sat_run_q[b] <= '0;
          else if (sat_run_q[b] < 4'(BurstSamples)) sat_run_q[b] <= sat_run_q[b] + 4'd1;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      gap[b]   = evt[b*4+EvtGap];
      burst[b] = out_valid[b] && out_flags[b*4+FlagSat] && sat_run_q[b] == 4'(BurstSamples - 1);
    end
  end

  // fifo overflow and saturation bursts while a channel is tracked
  fe_gap_while_tracking :
  cover property (@(posedge clk) disable iff (!rst_n) |gap && |tracking);
  fe_sat_burst_while_tracking :
  cover property (@(posedge clk) disable iff (!rst_n) |burst && |tracking);

endmodule

bind kg_top kg_fe_cover #(
    .NB (NB),
    .NCH(NCH)
) u_fe_cover (
    .clk(clk),
    .rst_n(eng_rst_n),
    .out_valid(fe_out_valid),
    .out_flags(fe_out_flags),
    .evt(fe_evt),
    .tracking(u_trk.tracking)
);
