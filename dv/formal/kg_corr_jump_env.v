module kg_corr_jump (
    clk,
    rst_n,
    start,
    desc_data,
    start_chip,
    start_phase,
    done,
    sync,
    state
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"

  // stand-in for the jump engine in the scheduler proof: done comes one to JUMP_MAX cycles
  // after the start, when the free descriptor word says so; the engine takes 42
  localparam integer JUMP_MAX = 42;
  localparam integer COUNT_W = 6;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [KG_DESC_W-1:0] desc_data;
  input wire [CTX_CHIP_W-1:0] start_chip;
  input wire [CTX_OVL_W-1:0] start_phase;
  output reg done;
  output reg sync;
  output reg [CTX_GEN_W-1:0] state;

  reg busy_q;
  reg [COUNT_W-1:0] count_q;

  wire unused_inputs = &{start_chip, start_phase, desc_data[KG_DESC_W-1:1]};
  wire finish = busy_q & (desc_data[0] | (count_q == JUMP_MAX[COUNT_W-1:0] - 1'b1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      count_q <= {COUNT_W{1'b0}};
      done    <= 1'b0;
      sync    <= 1'b0;
      state   <= {CTX_GEN_W{1'b0}};
    end else begin
      done <= finish;
      if (start) begin
        busy_q  <= 1'b1;
        count_q <= {COUNT_W{1'b0}};
      end else if (finish) begin
        busy_q <= 1'b0;
      end else if (busy_q) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

endmodule
