module kg_cg_mem_arb (
    clk,
    rst_n,
    req,
    req_addr,
    ack,
    rd_data,
    wr_en,
    wr_addr,
    wr_data
);

  `include "kg_defs.vh"

  parameter integer NREQ = 6;

  localparam integer PTR_W = 3;
  localparam integer SEL_N = 1 << PTR_W;

  input wire clk;
  input wire rst_n;
  input wire [NREQ-1:0] req;
  input wire [NREQ*KG_CODEMEM_AW-1:0] req_addr;
  output reg [NREQ-1:0] ack;
  output wire [KG_CODEMEM_WORD_W-1:0] rd_data;
  input wire wr_en;
  input wire [KG_CODEMEM_AW-1:0] wr_addr;
  input wire [KG_CODEMEM_WORD_W-1:0] wr_data;

  reg [NREQ-1:0] grant_s1;
  reg [KG_CODEMEM_AW-1:0] addr_s1;
  reg [PTR_W-1:0] last_q;

  // a requester waits for its answer before it can win again
  wire [NREQ-1:0] eligible = req & ~grant_s1 & ~ack;

  // The search index reaches 2^PTR_W - 1 for a pointer past the last requester, which no
  // grant writes but the flops can hold. The search reads the eligible word padded with zeros
  // to 2^PTR_W bits, so every index is in range and the padding never wins.
  wire [SEL_N-1:0] eligible_sel;

  generate
    if (SEL_N > NREQ) begin : g_pad
      assign eligible_sel = {{(SEL_N - NREQ) {1'b0}}, eligible};
    end else begin : g_full
      assign eligible_sel = eligible;
    end
  endgenerate

  // round robin, the search starts after the last winner
  reg [NREQ-1:0] grant;
  reg [PTR_W-1:0] winner;
  reg found;
  integer step;
  integer candidate;

  always @(*) begin
    grant  = {NREQ{1'b0}};
    winner = last_q;
    found  = 1'b0;
    for (step = 1; step <= NREQ; step = step + 1) begin
      candidate = step + {{(32 - PTR_W) {1'b0}}, last_q};
      if (candidate >= NREQ) begin
        candidate = candidate - NREQ;
      end
      if (!found && eligible_sel[candidate[PTR_W-1:0]]) begin
        found  = 1'b1;
        winner = candidate[PTR_W-1:0];
      end
    end
    for (step = 0; step < NREQ; step = step + 1) begin
      grant[step] = found && (winner == step[PTR_W-1:0]);
    end
  end

  reg [KG_CODEMEM_AW-1:0] winner_addr;
  integer r;

  always @(*) begin
    winner_addr = {KG_CODEMEM_AW{1'b0}};
    for (r = 0; r < NREQ; r = r + 1) begin
      if (grant[r]) begin
        winner_addr = req_addr[r*KG_CODEMEM_AW+:KG_CODEMEM_AW];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_s1 <= {NREQ{1'b0}};
      ack <= {NREQ{1'b0}};
      last_q <= NREQ[PTR_W-1:0] - 1'b1;
    end else begin
      grant_s1 <= grant;
      ack <= grant_s1;
      if (found) begin
        last_q <= winner;
      end
    end
  end

  always @(posedge clk) begin
    if (found) begin
      addr_s1 <= winner_addr;
    end
  end

  kg_lib_ram_1r1w #(
      .WIDTH(KG_CODEMEM_WORD_W),
      .DEPTH(KG_CODEMEM_CHIPS / KG_CODEMEM_WORD_W),
      .AW(KG_CODEMEM_AW)
  ) u_ram (
      .clk(clk),
      .wr_en(wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en(|grant_s1),
      .rd_addr(addr_s1),
      .rd_data(rd_data)
  );

endmodule
