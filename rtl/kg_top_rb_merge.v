module kg_top_rb_merge #(
    parameter integer N = 2
) (
    input  wire [   N-1:0] ack_in,
    input  wire [   N-1:0] err_in,
    input  wire [N*32-1:0] rdata_in,
    output wire            ack,
    output wire            err,
    output wire [    31:0] rdata
);

  // only the addressed band answers, so the responses are ORed
  reg [31:0] rdata_or;
  integer k;

  always @(*) begin
    rdata_or = 32'd0;
    for (k = 0; k < N; k = k + 1) begin
      rdata_or = rdata_or | (rdata_in[k*32+:32] & {32{ack_in[k]}});
    end
  end

  assign ack   = |ack_in;
  assign err   = |(err_in & ack_in);
  assign rdata = rdata_or;

endmodule
