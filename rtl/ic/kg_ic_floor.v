module kg_ic_floor (
    clk,
    rst_n,
    band_rst,
    in_valid,
    in_i,
    in_q,
    in_flags,
    floor_sum
);

  `include "kg_defs.vh"

  localparam integer F_W = 19;
  localparam integer F_SHIFT = 10;
  localparam integer MAG_W = KG_SMP_W + 1;

  input wire clk;
  input wire rst_n;
  input wire band_rst;
  input wire in_valid;
  input wire [KG_SMP_W-1:0] in_i;
  input wire [KG_SMP_W-1:0] in_q;
  input wire [KG_FLAG_W-1:0] in_flags;
  output reg [F_W-1:0] floor_sum;

  // magnitude average of the shadow cascade output
  wire held = in_flags[KG_FLAG_GAP] | in_flags[KG_FLAG_SAT] | in_flags[KG_FLAG_BLANK];
  wire i_neg = in_i[KG_SMP_W-1];
  wire q_neg = in_q[KG_SMP_W-1];
  wire [MAG_W-1:0] mag = {1'b0, in_i ^ {KG_SMP_W{i_neg}}} + {1'b0, in_q ^ {KG_SMP_W{q_neg}}} +
      {{(MAG_W - 1) {1'b0}}, i_neg} + {{(MAG_W - 1) {1'b0}}, q_neg};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) floor_sum <= {F_W{1'b0}};
    else if (band_rst) floor_sum <= {F_W{1'b0}};
    else if (in_valid & ~held) begin
      floor_sum <= floor_sum - (floor_sum >> F_SHIFT) + {{(F_W - MAG_W) {1'b0}}, mag};
    end
  end

endmodule
