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
      .scale(scale)
  );

  // notch positions
  wire [NOTCHES:0] stage_valid;
  wire [(NOTCHES+1)*KG_SMP_W-1:0] stage_i;
  wire [(NOTCHES+1)*KG_SMP_W-1:0] stage_q;
  wire [(NOTCHES+1)*KG_FLAG_W-1:0] stage_flags;
  wire [(NOTCHES+1)*KG_CNT_W-1:0] stage_count;

  assign stage_valid[0] = in_valid;
  assign stage_i[0+:KG_SMP_W] = in_i;
  assign stage_q[0+:KG_SMP_W] = in_q;
  assign stage_flags[0+:KG_FLAG_W] = in_flags;
  assign stage_count[0+:KG_CNT_W] = in_count;

  genvar n;
  generate
    for (n = 0; n < NOTCHES; n = n + 1) begin : g_notch
      kg_ic_notch_stage u_notch (
          .clk(clk),
          .rst_n(rst_n),
          .band_rst(band_rst),
          .in_valid(stage_valid[n]),
          .in_i(stage_i[n*KG_SMP_W+:KG_SMP_W]),
          .in_q(stage_q[n*KG_SMP_W+:KG_SMP_W]),
          .in_flags(stage_flags[n*KG_FLAG_W+:KG_FLAG_W]),
          .in_count(stage_count[n*KG_CNT_W+:KG_CNT_W]),
          .out_valid(stage_valid[n+1]),
          .out_i(stage_i[(n+1)*KG_SMP_W+:KG_SMP_W]),
          .out_q(stage_q[(n+1)*KG_SMP_W+:KG_SMP_W]),
          .out_flags(stage_flags[(n+1)*KG_FLAG_W+:KG_FLAG_W]),
          .out_count(stage_count[(n+1)*KG_CNT_W+:KG_CNT_W])
      );
    end
  endgenerate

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

  // notch engage and release never fire until the notches exist
  assign evt = {KG_IC_EVT_W{1'b0}};

endmodule
