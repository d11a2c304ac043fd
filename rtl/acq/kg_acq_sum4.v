module kg_acq_sum4 #(
    parameter integer WIDTH = 32
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               in_valid,
    input  wire [4*WIDTH-1:0] in_value,
    output reg                out_valid,
    output wire [  WIDTH+1:0] out_sum
);

  // the sum of four values in four stages; each add is split at bit 16, with the carry of the
  // low half registered, so that no stage holds a carry chain longer than WIDTH - 14 bits
  localparam integer LOW_W = 16;
  localparam integer PAIR_W = WIDTH + 1;
  localparam integer BEAT_W = WIDTH + 2;

  integer                  p;

  reg     [           3:1] valid_q;
  reg     [       LOW_W:0] pair_low1 [0:1];
  reg     [ WIDTH-1:LOW_W] high_a1   [0:1];
  reg     [ WIDTH-1:LOW_W] high_b1   [0:1];
  reg     [    PAIR_W-1:0] pair2     [0:1];
  reg     [       LOW_W:0] beat_low3;
  reg     [PAIR_W-1:LOW_W] high_a3;
  reg     [PAIR_W-1:LOW_W] high_b3;
  reg     [    BEAT_W-1:0] beat4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= 3'd0;
      out_valid <= 1'b0;
    end else begin
      valid_q   <= {valid_q[2:1], in_valid};
      out_valid <= valid_q[3];
    end
  end

  // pairs
  always @(posedge clk) begin
    for (p = 0; p < 2; p = p + 1) begin
      pair_low1[p] <= {1'b0, in_value[2*p*WIDTH+:LOW_W]} + {1'b0, in_value[(2*p+1)*WIDTH+:LOW_W]};
      high_a1[p] <= in_value[2*p*WIDTH+LOW_W+:WIDTH-LOW_W];
      high_b1[p] <= in_value[(2*p+1)*WIDTH+LOW_W+:WIDTH-LOW_W];
      pair2[p] <= {
        {1'b0, high_a1[p]} + {1'b0, high_b1[p]} + {{(WIDTH - LOW_W) {1'b0}}, pair_low1[p][LOW_W]},
        pair_low1[p][LOW_W-1:0]
      };
    end
  end

  // beat
  always @(posedge clk) begin
    beat_low3 <= {1'b0, pair2[0][LOW_W-1:0]} + {1'b0, pair2[1][LOW_W-1:0]};
    high_a3 <= pair2[0][PAIR_W-1:LOW_W];
    high_b3 <= pair2[1][PAIR_W-1:LOW_W];
    beat4 <= {
      {1'b0, high_a3} + {1'b0, high_b3} + {{(PAIR_W - LOW_W) {1'b0}}, beat_low3[LOW_W]},
      beat_low3[LOW_W-1:0]
    };
  end

  assign out_sum = beat4;

endmodule
