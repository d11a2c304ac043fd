module kg_ic_notch_stage (
    clk,
    rst_n,
    band_rst,
    in_valid,
    in_i,
    in_q,
    in_flags,
    in_count,
    out_valid,
    out_i,
    out_q,
    out_flags,
    out_count
);

  `include "kg_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire band_rst;
  input wire in_valid;
  input wire [KG_SMP_W-1:0] in_i;
  input wire [KG_SMP_W-1:0] in_q;
  input wire [KG_FLAG_W-1:0] in_flags;
  input wire [KG_CNT_W-1:0] in_count;
  output reg out_valid;
  output reg [KG_SMP_W-1:0] out_i;
  output reg [KG_SMP_W-1:0] out_q;
  output reg [KG_FLAG_W-1:0] out_flags;
  output reg [KG_CNT_W-1:0] out_count;

  // notch position; the adaptive notch is not built, so samples pass unchanged
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_i     <= {KG_SMP_W{1'b0}};
      out_q     <= {KG_SMP_W{1'b0}};
      out_flags <= {KG_FLAG_W{1'b0}};
      out_count <= {KG_CNT_W{1'b0}};
    end else begin
      out_valid <= in_valid & ~band_rst;
      if (in_valid) begin
        out_i     <= in_i;
        out_q     <= in_q;
        out_flags <= in_flags;
        out_count <= in_count;
      end
    end
  end

endmodule
