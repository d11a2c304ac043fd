module kg_fe_hist (
    clk,
    rst_n,
    start,
    window,
    in_valid,
    in_i,
    in_q,
    busy,
    done,
    rd_index,
    rd_bin
);

  `include "kg_defs.vh"

  localparam integer BINS = 1 << KG_CODE_W;
  localparam integer WIN_W = 5;
  localparam integer BIN_W = 25;
  localparam integer WIN_MAX_INT = BIN_W - 1;
  localparam [WIN_W-1:0] WIN_MAX = WIN_MAX_INT[WIN_W-1:0];
  localparam integer INDEX_W = KG_CODE_W + 1;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [WIN_W-1:0] window;
  input wire in_valid;
  input wire [KG_CODE_W-1:0] in_i;
  input wire [KG_CODE_W-1:0] in_q;
  output reg busy;
  output reg done;
  input wire [INDEX_W-1:0] rd_index;
  output wire [BIN_W-1:0] rd_bin;

  // bin k counts code k-8, so the bin index is the code with its sign bit inverted
  reg [BIN_W-1:0] bin_i_q[0:BINS-1];
  reg [BIN_W-1:0] bin_q_q[0:BINS-1];
  reg s1_valid;
  reg [KG_CODE_W-1:0] s1_bin_i;
  reg [KG_CODE_W-1:0] s1_bin_q;
  reg [BIN_W-1:0] seen_q;
  reg [BIN_W-1:0] last_q;
  wire [WIN_W-1:0] win = (window > WIN_MAX) ? WIN_MAX : window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_bin_i <= {KG_CODE_W{1'b0}};
      s1_bin_q <= {KG_CODE_W{1'b0}};
      busy     <= 1'b0;
      done     <= 1'b0;
      seen_q   <= {BIN_W{1'b0}};
      last_q   <= {BIN_W{1'b0}};
    end else begin
      s1_valid <= in_valid & busy & ~start;
      s1_bin_i <= {~in_i[KG_CODE_W-1], in_i[KG_CODE_W-2:0]};
      s1_bin_q <= {~in_q[KG_CODE_W-1], in_q[KG_CODE_W-2:0]};
      if (start) begin
        busy   <= 1'b1;
        done   <= 1'b0;
        seen_q <= {BIN_W{1'b0}};
        last_q <= ({{(BIN_W - 1) {1'b0}}, 1'b1} << win) - 1'b1;
      end else if (in_valid && busy) begin
        seen_q <= seen_q + 1'b1;
        if (seen_q == last_q) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  genvar k;
  generate
    for (k = 0; k < BINS; k = k + 1) begin : g_bin
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bin_i_q[k] <= {BIN_W{1'b0}};
          bin_q_q[k] <= {BIN_W{1'b0}};
        end else if (start) begin
          bin_i_q[k] <= {BIN_W{1'b0}};
          bin_q_q[k] <= {BIN_W{1'b0}};
        end else if (s1_valid) begin
          if (s1_bin_i == k) begin
            bin_i_q[k] <= bin_i_q[k] + 1'b1;
          end
          if (s1_bin_q == k) begin
            bin_q_q[k] <= bin_q_q[k] + 1'b1;
          end
        end
      end
    end
  endgenerate

  assign rd_bin = rd_index[KG_CODE_W] ? bin_q_q[rd_index[KG_CODE_W-1:0]] :
      bin_i_q[rd_index[KG_CODE_W-1:0]];

endmodule
