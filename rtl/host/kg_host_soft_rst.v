module kg_host_soft_rst #(
    parameter integer RESET_CYCLES = 16,
    parameter integer SYNC_STAGES  = 3
) (
    input  wire clk,
    input  wire rst_n,
    input  wire start,
    input  wire abort_done,
    input  wire res_empty,
    input  wire dma_idle,
    input  wire load_idle,
    input  wire rb_busy,
    output wire eng_rst_n,
    output wire drain,
    output wire unit_block,
    output wire abort,
    output reg  job_abort,
    output wire busy,
    output reg  done
);

  // the request is shorter than the reset by the synchronizer's release delay
  localparam integer REQ_CYCLES = RESET_CYCLES - SYNC_STAGES;
  localparam integer COUNT_W = 5;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DRAIN = 3'd1;
  localparam [2:0] ST_QUIESCE = 3'd2;
  localparam [2:0] ST_RESET = 3'd3;
  localparam [2:0] ST_RELEASE = 3'd4;
  localparam [2:0] ST_ABORT = 3'd5;

  reg [2:0] state_q;
  reg [COUNT_W-1:0] count_q;
  reg [SYNC_STAGES-1:0] eng_rst_q;

  wire enter_reset = (state_q == ST_QUIESCE) & ~rb_busy;
  wire in_reset = (state_q == ST_RESET);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      count_q <= {COUNT_W{1'b0}};
      job_abort <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q   <= ST_ABORT;
            job_abort <= 1'b1;
          end
        end

        // every accepted job ends with a result, and the last one is written
        ST_ABORT: begin
          if (abort_done & res_empty) begin
            state_q <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          if (dma_idle & load_idle) begin
            state_q <= ST_QUIESCE;
          end
        end
        ST_QUIESCE: begin
          if (enter_reset) begin
            state_q   <= ST_RESET;
            job_abort <= 1'b0;
            count_q   <= REQ_CYCLES[COUNT_W-1:0] - 1'b1;
          end
        end
        ST_RESET: begin
          count_q <= count_q - 1'b1;
          if (count_q == {COUNT_W{1'b0}}) begin
            state_q <= ST_RELEASE;
          end
        end
        ST_RELEASE: begin
          if (eng_rst_n) begin
            state_q <= ST_IDLE;
            done <= 1'b1;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // engine reset, asserted by the core reset at once and by the request on the clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_rst_q <= {SYNC_STAGES{1'b0}};
    end else if (enter_reset | in_reset) begin
      eng_rst_q <= {SYNC_STAGES{1'b0}};
    end else begin
      eng_rst_q <= {eng_rst_q[SYNC_STAGES-2:0], 1'b1};
    end
  end

  assign eng_rst_n = eng_rst_q[SYNC_STAGES-1];

  assign drain = (state_q == ST_DRAIN) | unit_block;
  assign unit_block = (state_q == ST_QUIESCE) | in_reset | (state_q == ST_RELEASE);
  assign abort = in_reset;
  assign busy = (state_q != ST_IDLE);

endmodule
