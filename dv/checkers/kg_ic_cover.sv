module kg_ic_cover (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] evt
);

  localparam integer EvtEngage = 0;
  localparam integer EvtRelease = 1;

  logic engaged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) engaged_q <= 1'b0;
    else if (evt[EvtEngage]) engaged_q <= 1'b1;
  end

  // a jammer that engages a notch and then goes away
  ic_notch_engaged_then_released :
  cover property (@(posedge clk) disable iff (!rst_n) engaged_q && evt[EvtRelease]);

endmodule

bind kg_ic_band kg_ic_cover u_ic_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .evt  (evt)
);
