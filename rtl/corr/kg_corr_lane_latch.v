module kg_corr_lane_latch (
    clk,
    rst_n,
    cancel,
    here,
    second,
    dry,
    phase0,
    phase1,
    carr_hi,
    carr_up,
    carr_down,
    carr_lo,
    carr_a,
    carr_b,
    code_a,
    code_b,
    periods,
    epoch0,
    epoch1,
    stage,
    stage2,
    lat_valid,
    lat_status,
    lat_code_phase,
    lat_carr_phase,
    lat_code_rate,
    lat_carr_rate,
    lat_periods,
    lat_ack
);

  `include "kg_defs.vh"

  localparam integer RATE_W = KG_NCO_W;
  localparam integer WIDE_W = KG_NCO_W + 2;

  input wire clk;
  input wire rst_n;
  input wire cancel;
  input wire here;
  input wire second;
  input wire dry;
  input wire [KG_CPH_W-1:0] phase0;
  input wire [KG_CPH_W-1:0] phase1;
  input wire [KG_NCO_W-1:0] carr_hi;
  input wire carr_up;
  input wire carr_down;
  input wire [KG_NCO_W-1:0] carr_lo;
  input wire [RATE_W-1:0] carr_a;
  input wire [RATE_W-1:0] carr_b;
  input wire [RATE_W-1:0] code_a;
  input wire [RATE_W-1:0] code_b;
  input wire [31:0] periods;
  input wire epoch0;
  input wire epoch1;
  output reg stage;
  output reg stage2;
  output reg lat_valid;
  output reg [KG_LATCH_ST_W-1:0] lat_status;
  output reg [KG_CPH_W-1:0] lat_code_phase;
  output reg [2*KG_NCO_W-1:0] lat_carr_phase;
  output reg [KG_NCO_W-1:0] lat_code_rate;
  output reg [KG_NCO_W-1:0] lat_carr_rate;
  output reg [31:0] lat_periods;
  input wire lat_ack;

  reg lat_which_q;
  reg [KG_CPH_W-1:0] lat_phase_q;
  reg [KG_NCO_W-1:0] lat_hi_q;
  reg [KG_NCO_W-1:0] lat_base_q;
  reg [RATE_W-1:0] lat_step_q;
  reg [RATE_W-1:0] lat_code_q;
  reg [RATE_W-1:0] lat_carr_q;
  reg [31:0] lat_periods_q;
  reg lat_epoch_q;
  wire [KG_NCO_W:0] lat_wide_sum;

  kg_corr_add32 u_add_wide (
      .a  (lat_base_q),
      .b  (lat_step_q),
      .sum(lat_wide_sum)
  );

  // the step is signed: its sign and the carry of the low word give the two top bits
  wire [1:0] lat_wide_top = lat_step_q[RATE_W-1] ? (lat_wide_sum[KG_NCO_W] ? 2'b00 : 2'b11) :
      {1'b0, lat_wide_sum[KG_NCO_W]};
  wire [WIDE_W-1:0] lat_wide = {lat_wide_top, lat_wide_sum[KG_NCO_W-1:0]};
  reg [WIDE_W-1:0] lat_wide_q;
  // the high word arrives a pair step late, so the step it still owes is added at the first
  // stage, together with the carry or borrow of the second sample
  reg lat_up_q;
  reg lat_down_q;
  reg [KG_NCO_W-1:0] lat_hi0_q;
  reg [KG_NCO_W-1:0] lat_hi_up_q;
  reg [KG_NCO_W-1:0] lat_hi_down_q;
  wire [1:0] lat_owed = lat_up_q ? 2'b01 : (lat_down_q ? 2'b11 : 2'b00);
  wire [1:0] lat_owed_up = lat_up_q ? 2'b10 : (lat_down_q ? 2'b00 : 2'b01);
  wire [1:0] lat_owed_down = lat_up_q ? 2'b00 : (lat_down_q ? 2'b10 : 2'b11);
  wire [KG_NCO_W:0] lat_hi0_sum;
  wire [KG_NCO_W:0] lat_hi_up_sum;
  wire [KG_NCO_W:0] lat_hi_down_sum;

  kg_corr_add32 u_add_hi0 (
      .a  (lat_hi_q),
      .b  ({{(KG_NCO_W - 2) {lat_owed[1]}}, lat_owed}),
      .sum(lat_hi0_sum)
  );

  kg_corr_add32 u_add_hi_up (
      .a  (lat_hi_q),
      .b  ({{(KG_NCO_W - 2) {1'b0}}, lat_owed_up}),
      .sum(lat_hi_up_sum)
  );

  kg_corr_add32 u_add_hi_down (
      .a  (lat_hi_q),
      .b  ({{(KG_NCO_W - 2) {lat_owed_down[1]}}, lat_owed_down}),
      .sum(lat_hi_down_sum)
  );

  wire [KG_NCO_W-1:0] lat_hi1 = (lat_wide_q[WIDE_W-1:WIDE_W-2] == 2'b01) ? lat_hi_up_q :
      ((lat_wide_q[WIDE_W-1:WIDE_W-2] == 2'b11) ? lat_hi_down_q : lat_hi0_q);
  wire [KG_NCO_W-1:0] lat_lo1 = lat_wide_q[KG_NCO_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= 1'b0;
      stage2 <= 1'b0;
      lat_wide_q <= {WIDE_W{1'b0}};
      lat_which_q <= 1'b0;
      lat_phase_q <= {KG_CPH_W{1'b0}};
      lat_hi_q <= {KG_NCO_W{1'b0}};
      lat_up_q <= 1'b0;
      lat_down_q <= 1'b0;
      lat_hi0_q <= {KG_NCO_W{1'b0}};
      lat_hi_up_q <= {KG_NCO_W{1'b0}};
      lat_hi_down_q <= {KG_NCO_W{1'b0}};
      lat_base_q <= {KG_NCO_W{1'b0}};
      lat_step_q <= {RATE_W{1'b0}};
      lat_code_q <= {RATE_W{1'b0}};
      lat_carr_q <= {RATE_W{1'b0}};
      lat_periods_q <= 32'd0;
      lat_epoch_q <= 1'b0;
      lat_valid <= 1'b0;
      lat_status <= {KG_LATCH_ST_W{1'b0}};
      lat_code_phase <= {KG_CPH_W{1'b0}};
      lat_carr_phase <= {(2 * KG_NCO_W) {1'b0}};
      lat_code_rate <= {KG_NCO_W{1'b0}};
      lat_carr_rate <= {KG_NCO_W{1'b0}};
      lat_periods <= 32'd0;
    end else if (cancel) begin
      stage <= 1'b0;
      stage2 <= 1'b0;
      lat_valid <= 1'b0;
    end else begin
      stage  <= here;
      stage2 <= stage;
      if (stage) begin
        lat_wide_q <= lat_wide;
        lat_hi0_q <= lat_hi0_sum[KG_NCO_W-1:0];
        lat_hi_up_q <= lat_hi_up_sum[KG_NCO_W-1:0];
        lat_hi_down_q <= lat_hi_down_sum[KG_NCO_W-1:0];
        lat_periods_q <= lat_periods_q + {31'd0, lat_epoch_q};
      end
      if (here) begin
        lat_which_q <= second;
        lat_phase_q <= second ? phase1 : phase0;
        lat_hi_q <= carr_hi;
        lat_up_q <= carr_up;
        lat_down_q <= carr_down;
        lat_base_q <= carr_lo;
        lat_step_q <= carr_a;
        lat_code_q <= second ? code_b : code_a;
        lat_carr_q <= second ? carr_b : carr_a;
        lat_periods_q <= periods;
        lat_epoch_q <= epoch0 | (second & epoch1);
      end
      if (lat_ack) begin
        lat_valid <= 1'b0;
      end
      if (stage2) begin
        lat_valid <= 1'b1;
        lat_status <= dry ? KG_LATCH_DEADLINE[KG_LATCH_ST_W-1:0] : KG_LATCH_OK[KG_LATCH_ST_W-1:0];
        lat_code_phase <= dry ? {KG_CPH_W{1'b0}} : lat_phase_q;
        lat_carr_phase <= dry ? {(2 * KG_NCO_W) {1'b0}} :
            (lat_which_q ? {lat_hi1, lat_lo1} : {lat_hi0_q, lat_base_q});
        lat_code_rate <= dry ? {KG_NCO_W{1'b0}} : lat_code_q;
        lat_carr_rate <= dry ? {KG_NCO_W{1'b0}} : lat_carr_q;
        lat_periods <= dry ? 32'd0 : lat_periods_q;
      end
    end
  end

endmodule
