module kg_ic_band (
    clk,
    rst_n,
    rb_req,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_ack,
    rb_err,
    rb_rdata,
    band_rst,
    in_valid,
    in_i,
    in_q,
    in_flags,
    in_count,
    out_valid,
    out_i,
    out_q,
    out_code_i,
    out_code_q,
    out_flags,
    out_count,
    evt
);

  `include "kg_defs.vh"

  parameter integer BAND = 0;

  localparam integer NOTCHES = 2;
  localparam integer SCALE_W = 12;
  localparam integer CTRL_W = 12;
  localparam integer LEVEL_W = 10;
  localparam integer COUNT_W = 16;
  localparam integer SETTLE_W = 20;
  localparam integer FREQ_W = 32;
  localparam integer W_W = 18;
  localparam integer F_W = 19;
  localparam integer CTRL_ENABLE = 0;
  localparam integer CTRL_FREEZE = 1;
  localparam integer CTRL_BYPASS = 2;
  localparam integer CTRL_STEP = 8;
  localparam integer FIELD_W = 4;

  input wire clk;
  input wire rst_n;
  input wire rb_req;
  input wire rb_write;
  input wire [KG_RB_AW-1:0] rb_addr;
  input wire [KG_RB_DW-1:0] rb_wdata;
  input wire [3:0] rb_wstrb;
  output wire rb_ack;
  output wire rb_err;
  output wire [KG_RB_DW-1:0] rb_rdata;
  input wire band_rst;
  input wire in_valid;
  input wire [KG_SMP_W-1:0] in_i;
  input wire [KG_SMP_W-1:0] in_q;
  input wire [KG_FLAG_W-1:0] in_flags;
  input wire [KG_CNT_W-1:0] in_count;
  output wire out_valid;
  output wire [KG_SMP_W-1:0] out_i;
  output wire [KG_SMP_W-1:0] out_q;
  output wire [KG_CODE_W-1:0] out_code_i;
  output wire [KG_CODE_W-1:0] out_code_q;
  output wire [KG_FLAG_W-1:0] out_flags;
  output wire [KG_CNT_W-1:0] out_count;
  output wire [KG_IC_EVT_W-1:0] evt;

  // registers
  wire [3:0] req_shift;
  wire req_freeze;
  wire [15:0] req_target;
  wire scale_wr;
  wire [SCALE_W-1:0] scale_wdata;
  wire [SCALE_W-1:0] scale;
  wire [NOTCHES*CTRL_W-1:0] notch_ctrl;
  wire [NOTCHES*FIELD_W-1:0] notch_pole;
  wire [LEVEL_W-1:0] engage_level;
  wire [LEVEL_W-1:0] release_level;
  wire [COUNT_W-1:0] hold;
  wire [SETTLE_W-1:0] settle;
  wire [NOTCHES*FREQ_W-1:0] freq;
  wire [NOTCHES*LEVEL_W-1:0] depth;
  wire [NOTCHES-1:0] engaged;
  wire [NOTCHES-1:0] settling;
  wire [NOTCHES*COUNT_W-1:0] count;

  kg_ic_regs #(
      .BAND(BAND)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .rb_req(rb_req),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack),
      .rb_err(rb_err),
      .rb_rdata(rb_rdata),
      .req_shift(req_shift),
      .req_freeze(req_freeze),
      .req_target(req_target),
      .scale_wr(scale_wr),
      .scale_wdata(scale_wdata),
      .scale(scale),
      .notch_ctrl(notch_ctrl),
      .notch_pole(notch_pole),
      .engage_level(engage_level),
      .release_level(release_level),
      .hold(hold),
      .settle(settle),
      .freq(freq),
      .depth(depth),
      .engaged(engaged),
      .settling(settling),
      .count(count)
  );

  // notches in cascade
  wire [NOTCHES:0] stage_valid;
  wire [(NOTCHES+1)*KG_SMP_W-1:0] stage_i;
  wire [(NOTCHES+1)*KG_SMP_W-1:0] stage_q;
  wire [(NOTCHES+1)*KG_FLAG_W-1:0] stage_flags;
  wire [(NOTCHES+1)*KG_CNT_W-1:0] stage_count;
  wire [(NOTCHES+1)*KG_SMP_W-1:0] shadow_i;
  wire [(NOTCHES+1)*KG_SMP_W-1:0] shadow_q;
  wire [F_W-1:0] floor_sum;
  wire [NOTCHES-1:0] enable;
  wire [NOTCHES-1:0] engage_allowed;
  wire [NOTCHES-1:0] coef_valid;
  wire [NOTCHES*W_W-1:0] coef_i;
  wire [NOTCHES*W_W-1:0] coef_q;
  wire [NOTCHES-1:0] evt_engage;
  wire [NOTCHES-1:0] evt_release;

  assign stage_valid[0] = in_valid;
  assign stage_i[0+:KG_SMP_W] = in_i;
  assign stage_q[0+:KG_SMP_W] = in_q;
  assign stage_flags[0+:KG_FLAG_W] = in_flags;
  assign stage_count[0+:KG_CNT_W] = in_count;
  assign shadow_i[0+:KG_SMP_W] = in_i;
  assign shadow_q[0+:KG_SMP_W] = in_q;

  // notch 1 filters the shadow output of notch 0 and applies its estimate to the output of
  // notch 0; it is kept for a second tone until notch 0 has one or is out of the path
  assign engage_allowed[0] = 1'b1;
  assign engage_allowed[1] = engaged[0] | ~enable[0] | notch_ctrl[CTRL_BYPASS];

  genvar n;
  generate
    for (n = 0; n < NOTCHES; n = n + 1) begin : g_notch
      wire [CTRL_W-1:0] ctrl = notch_ctrl[n*CTRL_W+:CTRL_W];

      assign enable[n] = ctrl[CTRL_ENABLE];

      kg_ic_notch u_notch (
          .clk(clk),
          .rst_n(rst_n),
          .band_rst(band_rst),
          .enable(ctrl[CTRL_ENABLE]),
          .freeze(ctrl[CTRL_FREEZE]),
          .bypass(ctrl[CTRL_BYPASS]),
          .pole(notch_pole[n*FIELD_W+:FIELD_W]),
          .step(ctrl[CTRL_STEP+:FIELD_W]),
          .engage_level(engage_level),
          .release_level(release_level),
          .hold(hold),
          .settle(settle),
          .engage_allowed(engage_allowed[n]),
          .in_valid(stage_valid[n]),
          .in_i(shadow_i[n*KG_SMP_W+:KG_SMP_W]),
          .in_q(shadow_q[n*KG_SMP_W+:KG_SMP_W]),
          .in_flags(stage_flags[n*KG_FLAG_W+:KG_FLAG_W]),
          .in_count(stage_count[n*KG_CNT_W+:KG_CNT_W]),
          .pass_i(stage_i[n*KG_SMP_W+:KG_SMP_W]),
          .pass_q(stage_q[n*KG_SMP_W+:KG_SMP_W]),
          .floor_sum(floor_sum),
          .out_valid(stage_valid[n+1]),
          .out_i(stage_i[(n+1)*KG_SMP_W+:KG_SMP_W]),
          .out_q(stage_q[(n+1)*KG_SMP_W+:KG_SMP_W]),
          .out_flags(stage_flags[(n+1)*KG_FLAG_W+:KG_FLAG_W]),
          .out_count(stage_count[(n+1)*KG_CNT_W+:KG_CNT_W]),
          .shadow_i(shadow_i[(n+1)*KG_SMP_W+:KG_SMP_W]),
          .shadow_q(shadow_q[(n+1)*KG_SMP_W+:KG_SMP_W]),
          .engaged(engaged[n]),
          .settling(settling[n]),
          .count(count[n*COUNT_W+:COUNT_W]),
          .depth(depth[n*LEVEL_W+:LEVEL_W]),
          .coef_valid(coef_valid[n]),
          .coef_i(coef_i[n*W_W+:W_W]),
          .coef_q(coef_q[n*W_W+:W_W]),
          .evt_engage(evt_engage[n]),
          .evt_release(evt_release[n])
      );
    end
  endgenerate

  // residual floor of the shadow cascade
  kg_ic_floor u_floor (
      .clk(clk),
      .rst_n(rst_n),
      .band_rst(band_rst),
      .in_valid(stage_valid[NOTCHES]),
      .in_i(shadow_i[NOTCHES*KG_SMP_W+:KG_SMP_W]),
      .in_q(shadow_q[NOTCHES*KG_SMP_W+:KG_SMP_W]),
      .in_flags(stage_flags[NOTCHES*KG_FLAG_W+:KG_FLAG_W]),
      .floor_sum(floor_sum)
  );

  // frequency reports
  kg_ic_freq u_freq (
      .clk(clk),
      .rst_n(rst_n),
      .band_rst(band_rst),
      .enable(enable),
      .coef_valid(coef_valid),
      .coef_i(coef_i),
      .coef_q(coef_q),
      .freq(freq)
  );

  // requantizer to ring codes
  kg_ic_requant u_requant (
      .clk(clk),
      .rst_n(rst_n),
      .band_rst(band_rst),
      .freeze(req_freeze),
      .shift(req_shift),
      .target(req_target),
      .scale_wr(scale_wr),
      .scale_wdata(scale_wdata),
      .scale(scale),
      .in_valid(stage_valid[NOTCHES]),
      .in_i(stage_i[NOTCHES*KG_SMP_W+:KG_SMP_W]),
      .in_q(stage_q[NOTCHES*KG_SMP_W+:KG_SMP_W]),
      .in_flags(stage_flags[NOTCHES*KG_FLAG_W+:KG_FLAG_W]),
      .in_count(stage_count[NOTCHES*KG_CNT_W+:KG_CNT_W]),
      .out_valid(out_valid),
      .out_i(out_i),
      .out_q(out_q),
      .out_code_i(out_code_i),
      .out_code_q(out_code_q),
      .out_flags(out_flags),
      .out_count(out_count)
  );

  // the notches decide in different cycles, so no pulse hides another
  assign evt = {|evt_release, |evt_engage};

endmodule
