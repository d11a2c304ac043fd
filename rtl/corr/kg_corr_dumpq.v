module kg_corr_dumpq (
    clk,
    rst_n,
    lane_valid,
    lane_rec,
    lane_ack,
    dma_dump_valid,
    dma_dump_rec,
    dump_valid,
    dump_ready,
    dump_rec,
    overrun_ev,
    late_ev,
    late_chan
);

  `include "kg_defs.vh"

  parameter integer NCH = 64;
  parameter integer NLANE = 4;

  localparam integer CH_AW = (NCH > 1) ? $clog2(NCH) : 1;

  localparam integer LANE_W = (NLANE > 1) ? $clog2(NLANE) : 1;
  localparam integer PTR_W = CH_AW;
  localparam integer LATE_BIT = 29;

  input wire clk;
  input wire rst_n;
  input wire [NLANE-1:0] lane_valid;
  input wire [NLANE*KG_REC_W-1:0] lane_rec;
  output reg [NLANE-1:0] lane_ack;
  output reg dma_dump_valid;
  output reg [KG_REC_W-1:0] dma_dump_rec;
  output reg dump_valid;
  input wire dump_ready;
  output reg [KG_REC_W-1:0] dump_rec;
  output reg overrun_ev;
  output reg late_ev;
  output reg [KG_CH_W-1:0] late_chan;

  integer l;

  // one lane dump per cycle
  reg take;
  reg [LANE_W-1:0] take_lane;
  // with one lane or one band every select of them is entry 0
  wire [LANE_W-1:0] take_slot = (NLANE > 1) ? take_lane : {LANE_W{1'b0}};
  wire [KG_REC_W-1:0] lane_pick = lane_rec[take_slot*KG_REC_W+:KG_REC_W];
  reg [NCH-1:0] take_hot;
  integer c;

  always @(*) begin
    take = 1'b0;
    take_lane = {LANE_W{1'b0}};
    for (l = NLANE - 1; l >= 0; l = l - 1) begin
      if (lane_valid[l]) begin
        take = 1'b1;
        take_lane = l[LANE_W-1:0];
      end
    end
    lane_ack = {NLANE{1'b0}};
    lane_ack[take_slot] = take;
    // each lane's channel decoded before the lane select
    take_hot = {NCH{1'b0}};
    for (l = 0; l < NLANE; l = l + 1) begin
      for (c = 0; c < NCH; c = c + 1) begin
        take_hot[c] = take_hot[c] | (lane_ack[l] & (lane_rec[l*KG_REC_W+8+:CH_AW] == c[CH_AW-1:0]));
      end
    end
  end

  // the dump taken is registered before it is queued, for the clock
  reg take_q;
  reg [KG_REC_W-1:0] take_rec;
  // The taken channel is also kept one-hot so that the queued test and set stay per entry,
  // off the channel bits that load the order array.
  reg [NCH-1:0] take_hot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q     <= 1'b0;
      take_rec   <= {KG_REC_W{1'b0}};
      take_hot_q <= {NCH{1'b0}};
    end else begin
      take_q     <= take;
      take_hot_q <= take_hot;
      if (take) begin
        take_rec <= lane_pick;
      end
    end
  end

  wire [KG_CH_W-1:0] take_chan = take_rec[13:8];

  // one queue entry per channel
  reg [NCH-1:0] queued_q;
  reg [KG_CH_W-1:0] order_q[0:NCH-1];
  reg [PTR_W-1:0] head_q;
  reg [PTR_W-1:0] tail_q;
  reg [PTR_W:0] count_q;
  reg read_q;
  reg [NCH-1:0] dump_hot_q;
  reg leave_q;

  // A dump that leaves clears its queued bit a cycle late, off the ready input, so the clear
  // still pending is masked here.
  wire [NCH-1:0] clear_hot = leave_q ? dump_hot_q : {NCH{1'b0}};
  wire [NCH-1:0] queued = queued_q & ~clear_hot;
  wire [NCH-1:0] push_hot = take_hot_q & ~queued;
  wire push = |push_hot;
  wire full = (count_q == NCH[PTR_W:0]);
  wire ready_free = (count_q != {(PTR_W + 1) {1'b0}}) & ~read_q;
  wire out_free = ~dump_valid | dump_ready;
  wire pop = ready_free & out_free;
  wire [PTR_W:0] count_keep = count_q + {{PTR_W{1'b0}}, push};
  wire [PTR_W:0] count_less = count_keep - 1'b1;
  wire [KG_CH_W-1:0] head_chan = order_q[head_q];
  wire [KG_REC_W-1:0] ram_rd;
  wire leave = dump_valid & dump_ready;
  reg [NCH-1:0] read_hot;

  // channel numbers are below NCH, a power of two, so their low bits index the entries
  always @(*) begin
    read_hot = {NCH{1'b0}};
    read_hot[ram_rd[8+:CH_AW]] = 1'b1;
  end

  kg_lib_ram_1r1w #(
      .WIDTH(KG_REC_W),
      .DEPTH(NCH),
      .AW(CH_AW)
  ) u_rec (
      .clk(clk),
      .wr_en(push),
      .wr_addr(take_chan[CH_AW-1:0]),
      .wr_data(take_rec),
      .rd_en(pop),
      .rd_addr(head_chan[CH_AW-1:0]),
      .rd_data(ram_rd)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= {NCH{1'b0}};
      head_q <= {PTR_W{1'b0}};
      tail_q <= {PTR_W{1'b0}};
      count_q <= {(PTR_W + 1) {1'b0}};
      read_q <= 1'b0;
      dump_hot_q <= {NCH{1'b0}};
      leave_q <= 1'b0;
      dump_valid <= 1'b0;
      dump_rec <= {KG_REC_W{1'b0}};
      dma_dump_valid <= 1'b0;
      dma_dump_rec <= {KG_REC_W{1'b0}};
      overrun_ev <= 1'b0;
      late_ev <= 1'b0;
      late_chan <= {KG_CH_W{1'b0}};
    end else begin
      dma_dump_valid <= take_q;
      if (take_q) begin
        dma_dump_rec <= take_rec;
      end
      overrun_ev <= take_q & ~push;
      late_ev <= take_q & take_rec[LATE_BIT];
      late_chan <= take_chan;

      queued_q <= queued | push_hot;
      if (push) begin
        tail_q <= (tail_q == NCH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : tail_q + 1'b1;
      end
      if (pop) begin
        head_q <= (head_q == NCH[PTR_W-1:0] - 1'b1) ? {PTR_W{1'b0}} : head_q + 1'b1;
      end
      count_q <= pop ? count_less : count_keep;

      read_q  <= pop;
      leave_q <= leave;
      if (leave) begin
        dump_valid <= 1'b0;
      end
      if (read_q) begin
        dump_valid <= 1'b1;
        dump_rec   <= ram_rd;
        dump_hot_q <= read_hot;
      end
    end
  end

  // The free slot at the tail takes the last channel in every cycle the queue is not full,
  // without the push, because a push writes the same slot before moving the tail.
  always @(posedge clk) begin
    if (!full) begin
      order_q[tail_q] <= take_chan;
    end
  end

endmodule
