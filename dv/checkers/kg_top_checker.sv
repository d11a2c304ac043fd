module kg_top_checker #(
    parameter integer NB = 2
) (
    input logic        clk,
    input logic        rst_n,
    input logic        eng_rst_n,
    input logic [ 1:0] rb_band,
    input logic        fe_req,
    input logic        fe_ack,
    input logic        fe_err,
    input logic [31:0] fe_rdata,
    input logic        ic_req,
    input logic        ic_ack,
    input logic        ic_err,
    input logic [31:0] ic_rdata
);

  // a flop behind a reset synchronizer that powers up asserted sees no reset edge, so checking
  // starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  localparam logic [2:0] Bands = 3'(NB);
  logic absent;

  assign absent = {1'b0, rb_band} >= Bands;

  // a band the build lacks answers once, two cycles after the request, with an error and zero data
  a_fe_absent_band :
  assert property (@(posedge clk) disable iff (!rst_n || !eng_rst_n || !reset_seen_q)
      fe_req && absent |-> ##1 !fe_ack ##1 fe_ack && fe_err && fe_rdata == '0 ##1 !fe_ack);

  a_ic_absent_band :
  assert property (@(posedge clk) disable iff (!rst_n || !eng_rst_n || !reset_seen_q)
      ic_req && absent |-> ##1 !ic_ack ##1 ic_ack && ic_err && ic_rdata == '0 ##1 !ic_ack);

endmodule

bind kg_top kg_top_checker #(
    .NB(NB)
) u_top_checker (
    .clk(clk),
    .rst_n(core_rst_n),
    .eng_rst_n(eng_rst_n),
    .rb_band(rb_addr[KG_RB_AW-1:KG_BAND_WIN_LOG2]),
    .fe_req(rb_req[KG_WIN_FE]),
    .fe_ack(rb_ack[KG_WIN_FE]),
    .fe_err(rb_err[KG_WIN_FE]),
    .fe_rdata(rb_rdata[KG_WIN_FE*KG_RB_DW+:KG_RB_DW]),
    .ic_req(rb_req[KG_WIN_IC]),
    .ic_ack(rb_ack[KG_WIN_IC]),
    .ic_err(rb_err[KG_WIN_IC]),
    .ic_rdata(rb_rdata[KG_WIN_IC*KG_RB_DW+:KG_RB_DW])
);
