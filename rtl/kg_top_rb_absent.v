module kg_top_rb_absent (
    clk,
    rst_n,
    rb_req,
    rb_band,
    rb_ack,
    rb_err,
    rb_rdata
);

  `include "kg_defs.vh"

  parameter integer NB = 2;

  localparam integer BAND_W = KG_RB_AW - KG_BAND_WIN_LOG2;
  localparam [BAND_W:0] BANDS = NB[BAND_W:0];

  input wire clk;
  input wire rst_n;
  input wire rb_req;
  input wire [BAND_W-1:0] rb_band;
  output reg rb_ack;
  output wire rb_err;
  output wire [KG_RB_DW-1:0] rb_rdata;

  // a band the build lacks has no register, so every access to it is refused
  wire absent_req = rb_req & ({1'b0, rb_band} >= BANDS);
  reg  req_q;

  // two stages, as in the band units, so the error comes two cycles after the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q  <= 1'b0;
      rb_ack <= 1'b0;
    end else begin
      req_q  <= absent_req;
      rb_ack <= req_q;
    end
  end

  assign rb_err   = rb_ack;
  assign rb_rdata = {KG_RB_DW{1'b0}};

endmodule
