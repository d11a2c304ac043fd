module kg_corr_sched_pick (
    clk,
    rst_n,
    band_count,
    band_hold_ok,
    band_hold_span,
    band_in_reset,
    band_broken,
    sched,
    in_lane,
    changed,
    band,
    next,
    prep_pend,
    lane_busy,
    grant,
    pick,
    free_lane,
    dry
);

  `include "kg_defs.vh"

  parameter integer NB = 2;
  parameter integer NCH = 64;
  parameter integer NLANE = 4;

  localparam integer LANE_W = (NLANE > 1) ? $clog2(NLANE) : 1;
  localparam integer SPAN_LOW_W = KG_HOLD_SPAN_W - 1;

  input wire clk;
  input wire rst_n;
  input wire [NB*KG_BLK_W-1:0] band_count;
  input wire [NB-1:0] band_hold_ok;
  input wire [NB*KG_HOLD_SPAN_W-1:0] band_hold_span;
  input wire [NB-1:0] band_in_reset;
  input wire [NB-1:0] band_broken;
  input wire [NCH-1:0] sched;
  input wire [NCH-1:0] in_lane;
  input wire [NCH-1:0] changed;
  input wire [NCH-1:0] band;
  input wire [NCH*KG_BLK_W-1:0] next;
  input wire [NCH-1:0] prep_pend;
  input wire [NLANE-1:0] lane_busy;
  output wire grant;
  output reg [KG_CH_W-1:0] pick;
  output reg [LANE_W-1:0] free_lane;
  output reg [NCH-1:0] dry;

  integer c;
  integer l;

  wire [KG_BLK_W-1:0] count_of[0:1];
  assign count_of[0] = band_count[0+:KG_BLK_W];
  assign count_of[1] = band_count[(NB-1)*KG_BLK_W+:KG_BLK_W];
  wire [1:0] hold_of = {band_hold_ok[NB-1], band_hold_ok[0]};
  wire [KG_HOLD_SPAN_W-1:0] span_of[0:1];
  assign span_of[0] = band_hold_span[0+:KG_HOLD_SPAN_W];
  assign span_of[1] = band_hold_span[(NB-1)*KG_HOLD_SPAN_W+:KG_HOLD_SPAN_W];
  wire [1:0] reset_of = {band_in_reset[NB-1], band_in_reset[0]};
  wire [1:0] broken_of = (NB > 1) ? {band_broken[NB-1], band_broken[0]} : {1'b0, band_broken[0]};

  reg [KG_BLK_W-1:0] next_q[0:NCH-1];
  reg [KG_BLK_W-1:0] diff_q[0:NCH-1];

  always @(*) begin
    for (c = 0; c < NCH; c = c + 1) begin
      next_q[c] = next[c*KG_BLK_W+:KG_BLK_W];
    end
  end

  // distance to the complete count, carry-select in two halves for the clock
  localparam integer LO_W = KG_BLK_W / 2;
  localparam integer HI_W = KG_BLK_W - LO_W;
  reg [LO_W:0] diff_lo_q[0:NCH-1];
  reg [HI_W-1:0] diff_hi0_q[0:NCH-1];
  reg [HI_W-1:0] diff_hi1_q[0:NCH-1];
  reg [KG_BLK_W-1:0] count_sel;
  reg [LO_W:0] diff_lo_c[0:NCH-1];
  reg [HI_W-1:0] diff_hi0_c[0:NCH-1];
  reg [HI_W-1:0] diff_hi1_c[0:NCH-1];

  always @(*) begin
    for (c = 0; c < NCH; c = c + 1) begin
      count_sel = count_of[band[c]];
      diff_lo_c[c] = {1'b0, count_sel[LO_W-1:0]} - {1'b0, next_q[c][LO_W-1:0]};
      diff_hi0_c[c] = count_sel[KG_BLK_W-1:LO_W] - next_q[c][KG_BLK_W-1:LO_W];
      diff_hi1_c[c] = count_sel[KG_BLK_W-1:LO_W] + ~next_q[c][KG_BLK_W-1:LO_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < NCH; c = c + 1) begin
        diff_lo_q[c]  <= {(LO_W + 1) {1'b0}};
        diff_hi0_q[c] <= {HI_W{1'b0}};
        diff_hi1_q[c] <= {HI_W{1'b0}};
      end
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin
        diff_lo_q[c]  <= diff_lo_c[c];
        diff_hi0_q[c] <= diff_hi0_c[c];
        diff_hi1_q[c] <= diff_hi1_c[c];
      end
    end
  end

  always @(*) begin
    for (c = 0; c < NCH; c = c + 1) begin
      diff_q[c] = {diff_lo_q[c][LO_W] ? diff_hi1_q[c] : diff_hi0_q[c], diff_lo_q[c][LO_W-1:0]};
    end
  end

  // a completion lowers the hold in the cycle the count moves on, while the registered
  // distance still counts from the old count, so the hold of the cycle before also counts
  reg [1:0] hold_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_prev_q <= 2'b00;
    end else begin
      hold_prev_q <= hold_of;
    end
  end

  wire [1:0] hold_seen = hold_of | hold_prev_q;

  // eligibility, from the registered distance to the band's complete count, registered once
  // more and then masked by the channel bits that can change in between. A block within the
  // band's hold span waits for the hold, and a span of four or more holds every block.
  reg [NCH-1:0] elig_c;
  reg [NCH-1:0] dry_c;
  reg [NCH-1:0] elig_q;
  reg [NCH-1:0] elig;
  reg [KG_BLK_W-1:0] distance;
  reg [KG_HOLD_SPAN_W-1:0] span;
  reg beyond_span;

  always @(*) begin
    for (c = 0; c < NCH; c = c + 1) begin
      distance = diff_q[c];
      span = span_of[band[c]];
      beyond_span = ~span[KG_HOLD_SPAN_W-1] &
          ((distance[KG_BLK_W-1:SPAN_LOW_W] != {(KG_BLK_W - SPAN_LOW_W) {1'b0}}) |
          (distance[SPAN_LOW_W-1:0] > span[SPAN_LOW_W-1:0]));
      dry_c[c] = ~distance[KG_BLK_W-1] & (distance[KG_BLK_W-1:2] != {(KG_BLK_W - 2) {1'b0}});
      elig_c[c] = sched[c] & ~in_lane[c] & ~changed[c] & ~reset_of[band[c]] &
          ~distance[KG_BLK_W-1] & (distance != {KG_BLK_W{1'b0}}) &
          (beyond_span | hold_seen[band[c]]);
      elig[c] = elig_q[c] & sched[c] & ~in_lane[c] & ~changed[c] & ~broken_of[band[c]] &
          ~prep_pend[c];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elig_q <= {NCH{1'b0}};
      dry <= {NCH{1'b0}};
    end else begin
      elig_q <= elig_c;
      dry <= dry_c;
    end
  end

  // lowest free lane
  reg lane_free;

  always @(*) begin
    lane_free = 1'b0;
    free_lane = {LANE_W{1'b0}};
    for (l = NLANE - 1; l >= 0; l = l - 1) begin
      if (~lane_busy[l]) begin
        lane_free = 1'b1;
        free_lane = l[LANE_W-1:0];
      end
    end
  end

  // round-robin pick, starting after the last channel granted
  reg [NCH-1:0] upper_q;
  reg [NCH-1:0] upper;
  wire pick_valid;
  wire upper_valid;
  wire [KG_CH_W-1:0] pick_low;
  wire [KG_CH_W-1:0] pick_upper;

  always @(*) begin
    for (c = 0; c < NCH; c = c + 1) begin
      upper[c] = elig[c] & upper_q[c];
    end
  end

  kg_corr_first #(
      .W(NCH),
      .INDEX_W(KG_CH_W)
  ) u_first_low (
      .bits (elig),
      .any  (pick_valid),
      .index(pick_low)
  );

  kg_corr_first #(
      .W(NCH),
      .INDEX_W(KG_CH_W)
  ) u_first_upper (
      .bits (upper),
      .any  (upper_valid),
      .index(pick_upper)
  );

  always @(*) begin
    pick = upper_valid ? pick_upper : pick_low;
  end

  assign grant = lane_free & pick_valid;

  // the mask resets to zeros, which picks exactly as ones do. Reset to ones, bit NCH/2 would
  // be the complement of g_chan_q's top bit from reset on, and synthesis would merge the two
  // and hang the pick on the loads of the granted channel.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upper_q <= {NCH{1'b0}};
    end else if (grant) begin
      for (c = 0; c < NCH; c = c + 1) begin
        upper_q[c] <= (c > pick);
      end
    end
  end

endmodule
