module kg_corr_lane_fetch (
    clk,
    rst_n,
    restart,
    active,
    slot,
    pop,
    have,
    head,
    ring_req,
    ring_addr,
    ring_gnt,
    ring_ack,
    ring_data
);

  `include "kg_defs.vh"

  localparam integer WORDS = KG_RING_BLK_WORDS;
  localparam integer WORD_IDX_W = 7;

  input wire clk;
  input wire rst_n;
  input wire restart;
  input wire active;
  input wire [1:0] slot;
  input wire pop;
  output wire have;
  output wire [KG_RING_WORD_W-1:0] head;
  output wire ring_req;
  output wire [KG_RING_AW-1:0] ring_addr;
  input wire ring_gnt;
  input wire ring_ack;
  input wire [KG_RING_WORD_W-1:0] ring_data;

  reg [WORD_IDX_W:0] word_req_q;
  reg ring_pend_q;
  reg [KG_RING_WORD_W-1:0] fifo_q[0:1];
  reg [1:0] fifo_cnt_q;

  wire [WORD_IDX_W:0] words_total = WORDS[WORD_IDX_W:0];
  assign ring_req  = active & ~ring_pend_q & (word_req_q != words_total) & (fifo_cnt_q != 2'd2);
  assign ring_addr = {slot, word_req_q[WORD_IDX_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_req_q  <= {(WORD_IDX_W + 1) {1'b0}};
      ring_pend_q <= 1'b0;
      fifo_cnt_q  <= 2'd0;
      fifo_q[0]   <= {KG_RING_WORD_W{1'b0}};
      fifo_q[1]   <= {KG_RING_WORD_W{1'b0}};
    end else if (restart) begin
      word_req_q  <= {(WORD_IDX_W + 1) {1'b0}};
      ring_pend_q <= 1'b0;
      fifo_cnt_q  <= 2'd0;
    end else begin
      if (ring_req & ring_gnt) begin
        ring_pend_q <= 1'b1;
        word_req_q  <= word_req_q + 1'b1;
      end else if (ring_ack) begin
        ring_pend_q <= 1'b0;
      end
      case ({
        ring_ack & ring_pend_q, pop
      })
        2'b10: begin
          fifo_q[fifo_cnt_q[0]] <= ring_data;
          fifo_cnt_q <= fifo_cnt_q + 1'b1;
        end
        2'b01: begin
          fifo_q[0]  <= fifo_q[1];
          fifo_cnt_q <= fifo_cnt_q - 1'b1;
        end
        2'b11: begin
          if (fifo_cnt_q == 2'd1) begin
            fifo_q[0] <= ring_data;
          end else begin
            fifo_q[0] <= fifo_q[1];
            fifo_q[1] <= ring_data;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign have = (fifo_cnt_q != 2'd0);
  assign head = fifo_q[0];

endmodule
