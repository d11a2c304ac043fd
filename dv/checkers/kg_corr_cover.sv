module kg_corr_cover #(
    parameter integer NB = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             epoch_valid,
    input logic [NB*48-1:0] epoch_index,
    input logic [   NB-1:0] band_in_reset,
    input logic [   NB-1:0] band_idle
);

  // epoch on the first or the last sample of a block of a delivering band
  logic [NB-1:0] at_block_start;
  logic [NB-1:0] at_block_end;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      at_block_start[b] = epoch_index[b*48+:11] == 11'd0 && !band_in_reset[b] && !band_idle[b];
      at_block_end[b]   = epoch_index[b*48+:11] == 11'h7FF && !band_in_reset[b] && !band_idle[b];
    end
  end

  corr_epoch_at_block_start :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_valid && |at_block_start);
  corr_epoch_at_block_end :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_valid && |at_block_end);

endmodule

module kg_corr_lane_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       epoch_valid,
    input logic [2:0] state
);

  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StRun = 3'd4;

  // a switch is every state between the last sample of one service and the first of the next
  wire switching = state != StIdle && state != StRun;

  corr_epoch_in_context_switch :
  cover property (@(posedge clk) disable iff (!rst_n) epoch_valid && switching);

endmodule

bind kg_corr_top kg_corr_cover #(
    .NB(NB)
) u_corr_cover (
    .clk(clk),
    .rst_n(rst_n),
    .epoch_valid(epoch_valid),
    .epoch_index(epoch_index),
    .band_in_reset(band_in_reset),
    .band_idle(band_idle)
);

// the epoch reaches the lanes by an upward reference, because no lane port carries it
bind kg_corr_lane kg_corr_lane_cover u_corr_lane_cover (
    .clk(clk),
    .rst_n(rst_n),
    .epoch_valid(kg_corr_top.epoch_valid),
    .state(state_q)
);
