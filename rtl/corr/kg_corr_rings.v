module kg_corr_rings (
    clk,
    rst_n,
    ring_valid,
    ring_code_i,
    ring_code_q,
    ring_flags,
    ring_count,
    band_rst,
    timeline_gen,
    dead_timeout,
    lane_ring_band,
    lane_ring_req,
    lane_ring_addr,
    ring_gnt,
    ring_ack,
    ring_rd_data,
    band_count,
    band_flags,
    band_broken,
    band_in_reset,
    band_idle,
    band_hold_ok,
    band_hold_base,
    band_hold_span
);

  `include "kg_defs.vh"

  parameter integer NB = 2;
  parameter integer NLANE = 4;
  parameter integer IDLE_W = 24;

  localparam integer FLAGS_W = KG_RING_BLOCKS * KG_FLAG_W;

  input wire clk;
  input wire rst_n;
  input wire [NB-1:0] ring_valid;
  input wire [NB*KG_CODE_W-1:0] ring_code_i;
  input wire [NB*KG_CODE_W-1:0] ring_code_q;
  input wire [NB*KG_FLAG_W-1:0] ring_flags;
  input wire [NB*KG_CNT_W-1:0] ring_count;
  input wire [NB-1:0] band_rst;
  input wire [NB*KG_GEN_W-1:0] timeline_gen;
  input wire [IDLE_W-1:0] dead_timeout;
  input wire [NLANE*2-1:0] lane_ring_band;
  input wire [NLANE-1:0] lane_ring_req;
  input wire [NLANE*KG_RING_AW-1:0] lane_ring_addr;
  output wire [NB*NLANE-1:0] ring_gnt;
  output wire [NB*NLANE-1:0] ring_ack;
  output wire [NB*KG_RING_WORD_W-1:0] ring_rd_data;
  output wire [NB*KG_BLK_W-1:0] band_count;
  output wire [NB*FLAGS_W-1:0] band_flags;
  output wire [NB-1:0] band_broken;
  output wire [NB-1:0] band_in_reset;
  output wire [NB-1:0] band_idle;
  output wire [NB-1:0] band_hold_ok;
  output wire [NB*KG_BLK_W-1:0] band_hold_base;
  output wire [NB*KG_HOLD_SPAN_W-1:0] band_hold_span;

  wire [NB-1:0] ring_rd_en;
  wire [NB*KG_RING_AW-1:0] ring_rd_addr;

  genvar b;
  genvar l;
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_band
      wire [NLANE-1:0] lane_on_band;
      for (l = 0; l < NLANE; l = l + 1) begin : g_sel
        assign lane_on_band[l] = lane_ring_req[l] & (lane_ring_band[l*2+:2] == b);
      end

      kg_corr_ring u_ring (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(ring_valid[b]),
          .in_code_i(ring_code_i[b*KG_CODE_W+:KG_CODE_W]),
          .in_code_q(ring_code_q[b*KG_CODE_W+:KG_CODE_W]),
          .in_flags(ring_flags[b*KG_FLAG_W+:KG_FLAG_W]),
          .in_count(ring_count[b*KG_CNT_W+:KG_CNT_W]),
          .band_rst(band_rst[b]),
          .timeline_gen(timeline_gen[b*KG_GEN_W+:KG_GEN_W]),
          .dead_timeout(dead_timeout),
          .rd_en(ring_rd_en[b]),
          .rd_addr(ring_rd_addr[b*KG_RING_AW+:KG_RING_AW]),
          .rd_data(ring_rd_data[b*KG_RING_WORD_W+:KG_RING_WORD_W]),
          .complete_count(band_count[b*KG_BLK_W+:KG_BLK_W]),
          .slot_flags(band_flags[b*FLAGS_W+:FLAGS_W]),
          .broken(band_broken[b]),
          .in_reset(band_in_reset[b]),
          .idle(band_idle[b]),
          .hold_ok(band_hold_ok[b]),
          .hold_base(band_hold_base[b*KG_BLK_W+:KG_BLK_W]),
          .hold_span(band_hold_span[b*KG_HOLD_SPAN_W+:KG_HOLD_SPAN_W])
      );

      kg_corr_ring_arb #(
          .NLANE(NLANE),
          .AW(KG_RING_AW)
      ) u_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(lane_on_band),
          .addr(lane_ring_addr),
          .gnt(ring_gnt[b*NLANE+:NLANE]),
          .ack(ring_ack[b*NLANE+:NLANE]),
          .rd_en(ring_rd_en[b]),
          .rd_addr(ring_rd_addr[b*KG_RING_AW+:KG_RING_AW])
      );
    end
  endgenerate

endmodule
