module kg_lib_sync_reset #(
    parameter integer STAGES = 3
) (
    input  wire clk,
    input  wire arst_n,
    output wire rst_n
);

  reg [STAGES-1:0] sync_q;

  // asserted asynchronously, released on the clock
  always @(posedge clk or negedge arst_n) begin
    if (!arst_n) begin
      sync_q <= {STAGES{1'b0}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n = sync_q[STAGES-1];

endmodule
