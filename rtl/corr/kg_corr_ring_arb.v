module kg_corr_ring_arb #(
    parameter integer NLANE = 4,
    parameter integer AW = 9
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire [   NLANE-1:0] req,
    input  wire [NLANE*AW-1:0] addr,
    output reg  [   NLANE-1:0] gnt,
    output reg  [   NLANE-1:0] ack,
    output reg                 rd_en,
    output reg  [      AW-1:0] rd_addr
);

  localparam integer LANE_W = (NLANE > 1) ? $clog2(NLANE) : 1;

  integer l;
  reg [LANE_W-1:0] ptr_q;
  reg found;
  reg [LANE_W-1:0] pick;

  // round robin from the lane after the last one served
  always @(*) begin
    found = 1'b0;
    pick  = {LANE_W{1'b0}};
    for (l = NLANE - 1; l >= 0; l = l - 1) begin
      if (req[l]) begin
        found = 1'b1;
        pick  = l[LANE_W-1:0];
      end
    end
    for (l = NLANE - 1; l >= 0; l = l - 1) begin
      if (req[l] & (l >= ptr_q)) begin
        pick = l[LANE_W-1:0];
      end
    end
    gnt = {NLANE{1'b0}};
    gnt[pick] = found;
    rd_en = found;
    rd_addr = addr[pick*AW+:AW];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ptr_q <= {LANE_W{1'b0}};
      ack   <= {NLANE{1'b0}};
    end else begin
      ack <= gnt;
      if (found) begin
        ptr_q <= pick + 1'b1;
      end
    end
  end

endmodule
