module kg_corr_latch (
    clk,
    rst_n,
    epoch_valid,
    epoch_index,
    band_count,
    band_hold_ok,
    band_hold_base,
    band_in_reset,
    band_idle,
    band_broken,
    ch_sched,
    ch_band,
    ch_next,
    query_chan,
    query_band,
    query_block,
    query_hit,
    query_offset,
    stop_a,
    stop_a_chan,
    stop_a_band,
    stop_a_block,
    stop_b,
    stop_b_chan,
    stop_b_band,
    stop_b_block,
    lane_valid,
    lane_chan,
    lane_band,
    lane_status,
    lane_code_phase,
    lane_carr_phase,
    lane_code_rate,
    lane_carr_rate,
    lane_periods,
    lane_ack,
    latch_valid,
    latch_chan,
    latch_status,
    latch_code_phase,
    latch_carr_phase,
    latch_code_rate,
    latch_carr_rate,
    latch_periods,
    latch_band_done,
    dead_ev,
    ignored_count
);

  `include "kg_defs.vh"

  parameter integer NB = 2;
  parameter integer NCH = 64;
  parameter integer NLANE = 4;

  localparam integer OFS_W = KG_BLK_LOG2;
  localparam integer LANE_W = (NLANE > 1) ? $clog2(NLANE) : 1;
  localparam integer CH_AW = (NCH > 1) ? $clog2(NCH) : 1;
  localparam integer MODE_IDLE = 0;
  localparam integer MODE_WAIT = 1;
  localparam integer MODE_FIXED = 2;
  localparam integer MODE_W = 2;

  input wire clk;
  input wire rst_n;
  input wire epoch_valid;
  input wire [NB*KG_CNT_W-1:0] epoch_index;
  input wire [NB*KG_BLK_W-1:0] band_count;
  input wire [NB-1:0] band_hold_ok;
  input wire [NB*KG_BLK_W-1:0] band_hold_base;
  input wire [NB-1:0] band_in_reset;
  input wire [NB-1:0] band_idle;
  input wire [NB-1:0] band_broken;
  input wire [NCH-1:0] ch_sched;
  input wire [NCH-1:0] ch_band;
  input wire [NCH*KG_BLK_W-1:0] ch_next;
  input wire [KG_CH_W-1:0] query_chan;
  input wire query_band;
  input wire [KG_BLK_W-1:0] query_block;
  output wire query_hit;
  output wire [OFS_W-1:0] query_offset;
  input wire stop_a;
  input wire [KG_CH_W-1:0] stop_a_chan;
  input wire stop_a_band;
  input wire [KG_BLK_W-1:0] stop_a_block;
  input wire stop_b;
  input wire [KG_CH_W-1:0] stop_b_chan;
  input wire stop_b_band;
  input wire [KG_BLK_W-1:0] stop_b_block;
  input wire [NLANE-1:0] lane_valid;
  input wire [NLANE*KG_CH_W-1:0] lane_chan;
  input wire [NLANE*2-1:0] lane_band;
  input wire [NLANE*KG_LATCH_ST_W-1:0] lane_status;
  input wire [NLANE*KG_CPH_W-1:0] lane_code_phase;
  input wire [NLANE*2*KG_NCO_W-1:0] lane_carr_phase;
  input wire [NLANE*KG_NCO_W-1:0] lane_code_rate;
  input wire [NLANE*KG_NCO_W-1:0] lane_carr_rate;
  input wire [NLANE*32-1:0] lane_periods;
  output reg [NLANE-1:0] lane_ack;
  output reg latch_valid;
  output reg [KG_CH_W-1:0] latch_chan;
  output reg [KG_LATCH_ST_W-1:0] latch_status;
  output reg [KG_CPH_W-1:0] latch_code_phase;
  output reg [2*KG_NCO_W-1:0] latch_carr_phase;
  output reg [KG_NCO_W-1:0] latch_code_rate;
  output reg [KG_NCO_W-1:0] latch_carr_rate;
  output reg [31:0] latch_periods;
  output reg [NB-1:0] latch_band_done;
  output reg dead_ev;
  output reg [1:0] ignored_count;

  integer b;
  integer c;
  integer l;

  // epochs are taken one cycle after they arrive
  reg epoch_q;
  reg [KG_CNT_W-1:0] index_q[0:NB-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= 1'b0;
      for (b = 0; b < NB; b = b + 1) begin
        index_q[b] <= {KG_CNT_W{1'b0}};
      end
    end else begin
      epoch_q <= epoch_valid;
      if (epoch_valid) begin
        for (b = 0; b < NB; b = b + 1) begin
          index_q[b] <= epoch_index[b*KG_CNT_W+:KG_CNT_W];
        end
      end
    end
  end

  // collection state per band
  reg [MODE_W-1:0] mode_q[0:NB-1];
  reg [KG_BLK_W-1:0] block_q[0:NB-1];
  // the epoch's block is compared with the hold base as the epoch arrives, for the clock; the
  // base given in that cycle is the one the band holds in the next, whenever it is in hold
  reg [NB-1:0] spanned_q;
  reg [NB-1:0] idle_next;
  reg [OFS_W-1:0] offset_q[0:NB-1];
  reg [NCH-1:0] owed_q[0:NB-1];
  reg [NCH-1:0] nl_q[0:NB-1];
  reg [KG_LATCH_ST_W-1:0] nl_status_q[0:NB-1][0:NCH-1];

  // channels of each band, and those owing the collection's block
  reg [NCH-1:0] on_band[0:NB-1];
  reg [NCH-1:0] owing_wait[0:NB-1];

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      for (c = 0; c < NCH; c = c + 1) begin
        on_band[b][c] = ch_sched[c] & (ch_band[c] == b[0]);
        owing_wait[b][c] = on_band[b][c] & (ch_next[c*KG_BLK_W+:KG_BLK_W] <= block_q[b]);
      end
    end
  end

  // report selection: lanes first, then not-latched reports
  reg lane_pick_valid;
  reg [LANE_W-1:0] lane_pick;
  reg nl_pick_valid;
  reg nl_pick_band;
  reg [KG_CH_W-1:0] nl_pick_chan;
  reg [KG_LATCH_ST_W-1:0] nl_pick_status;
  reg [NB-1:0] band_any;
  reg [KG_CH_W-1:0] band_first[0:NB-1];
  reg [KG_LATCH_ST_W-1:0] band_status[0:NB-1];
  reg [KG_CH_W-1:0] l_chan;
  reg l_band;

  // with one lane or one band every select of them is entry 0
  wire [LANE_W-1:0] lane_slot = (NLANE > 1) ? lane_pick : {LANE_W{1'b0}};
  wire l_band_index = (NB > 1) ? l_band : 1'b0;
  wire nl_pick_band_index = (NB > 1) ? nl_pick_band : 1'b0;
  wire stop_a_band_index = (NB > 1) ? stop_a_band : 1'b0;
  wire stop_b_band_index = (NB > 1) ? stop_b_band : 1'b0;
  wire query_band_index = (NB > 1) ? query_band : 1'b0;
  // channel numbers are below NCH, a power of two, so their low bits index the arrays
  wire [CH_AW-1:0] l_chan_index = l_chan[CH_AW-1:0];
  wire [CH_AW-1:0] nl_pick_chan_index = nl_pick_chan[CH_AW-1:0];
  wire [CH_AW-1:0] stop_a_chan_index = stop_a_chan[CH_AW-1:0];
  wire [CH_AW-1:0] stop_b_chan_index = stop_b_chan[CH_AW-1:0];
  wire [CH_AW-1:0] query_chan_index = query_chan[CH_AW-1:0];

  always @(*) begin
    lane_pick_valid = 1'b0;
    lane_pick = {LANE_W{1'b0}};
    for (l = NLANE - 1; l >= 0; l = l - 1) begin
      if (lane_valid[l]) begin
        lane_pick_valid = 1'b1;
        lane_pick = l[LANE_W-1:0];
      end
    end
    // lowest channel of each band, then band 0 first; the statuses are selected per band
    // in parallel, for the clock
    for (b = 0; b < NB; b = b + 1) begin
      band_any[b]   = 1'b0;
      band_first[b] = {KG_CH_W{1'b0}};
      for (c = NCH - 1; c >= 0; c = c - 1) begin
        if (nl_q[b][c]) begin
          band_any[b]   = 1'b1;
          band_first[b] = c[KG_CH_W-1:0];
        end
      end
      band_status[b] = nl_status_q[b][band_first[b]];
    end
    nl_pick_valid = |band_any;
    nl_pick_band = ~band_any[0] & (NB > 1);
    nl_pick_chan = band_any[0] ? band_first[0] : band_first[NB-1];
    nl_pick_status = band_any[0] ? band_status[0] : band_status[NB-1];
    lane_ack = {NLANE{1'b0}};
    lane_ack[lane_slot] = lane_pick_valid;
  end

  // a lane report is registered first, and leaves the next cycle
  reg li_valid;
  reg [KG_LATCH_ST_W-1:0] li_status;
  reg [KG_CPH_W-1:0] li_code_phase;
  reg [2*KG_NCO_W-1:0] li_carr_phase;
  reg [KG_NCO_W-1:0] li_code_rate;
  reg [KG_NCO_W-1:0] li_carr_rate;
  reg [31:0] li_periods;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      li_valid <= 1'b0;
      l_chan <= {KG_CH_W{1'b0}};
      l_band <= 1'b0;
      li_status <= {KG_LATCH_ST_W{1'b0}};
      li_code_phase <= {KG_CPH_W{1'b0}};
      li_carr_phase <= {(2 * KG_NCO_W) {1'b0}};
      li_code_rate <= {KG_NCO_W{1'b0}};
      li_carr_rate <= {KG_NCO_W{1'b0}};
      li_periods <= 32'd0;
    end else begin
      li_valid <= lane_pick_valid;
      l_chan <= lane_chan[lane_slot*KG_CH_W+:KG_CH_W];
      l_band <= lane_band[lane_slot*2];
      li_status <= lane_status[lane_slot*KG_LATCH_ST_W+:KG_LATCH_ST_W];
      li_code_phase <= lane_code_phase[lane_slot*KG_CPH_W+:KG_CPH_W];
      li_carr_phase <= lane_carr_phase[lane_slot*2*KG_NCO_W+:2*KG_NCO_W];
      li_code_rate <= lane_code_rate[lane_slot*KG_NCO_W+:KG_NCO_W];
      li_carr_rate <= lane_carr_rate[lane_slot*KG_NCO_W+:KG_NCO_W];
      li_periods <= lane_periods[lane_slot*32+:32];
    end
  end

  wire lane_owed = owed_q[l_band_index][l_chan_index];
  wire [NCH-1:0] lane_bit = {{(NCH - 1) {1'b0}}, 1'b1} << l_chan;
  wire emit_lane = li_valid & lane_owed;
  wire emit_nl = ~li_valid & nl_pick_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_valid <= 1'b0;
      latch_chan <= {KG_CH_W{1'b0}};
      latch_status <= {KG_LATCH_ST_W{1'b0}};
      latch_code_phase <= {KG_CPH_W{1'b0}};
      latch_carr_phase <= {(2 * KG_NCO_W) {1'b0}};
      latch_code_rate <= {KG_NCO_W{1'b0}};
      latch_carr_rate <= {KG_NCO_W{1'b0}};
      latch_periods <= 32'd0;
    end else begin
      latch_valid <= emit_lane | emit_nl;
      latch_chan <= emit_lane ? l_chan : nl_pick_chan;
      latch_status <= emit_lane ? li_status : nl_pick_status;
      latch_code_phase <= emit_lane ? li_code_phase : {KG_CPH_W{1'b0}};
      latch_carr_phase <= emit_lane ? li_carr_phase : {(2 * KG_NCO_W) {1'b0}};
      latch_code_rate <= emit_lane ? li_code_rate : {KG_NCO_W{1'b0}};
      latch_carr_rate <= emit_lane ? li_carr_rate : {KG_NCO_W{1'b0}};
      latch_periods <= emit_lane ? li_periods : 32'd0;
    end
  end

  // a band that is idle in the next cycle takes the epoch's block when the epoch arrives, so
  // the collection that opens a cycle later compares the channels with block_q alone; an
  // idle band reads block_q nowhere else
  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      idle_next[b] = ((mode_q[b] == MODE_IDLE[MODE_W-1:0]) & ~epoch_q) |
          ((mode_q[b] != MODE_IDLE[MODE_W-1:0]) & (mode_q[b] != MODE_WAIT[MODE_W-1:0]) &
          (owed_q[b] == {NCH{1'b0}}));
    end
  end

  // stops before the collection's block, compared per band so that the band of a stop selects
  // only the result and not the compared block
  reg [NB-1:0] stop_a_hit;
  reg [NB-1:0] stop_b_hit;

  always @(*) begin
    for (b = 0; b < NB; b = b + 1) begin
      stop_a_hit[b] = stop_a & (stop_a_band_index == b[0]) & (mode_q[b] == MODE_FIXED[MODE_W-1:0]) &
          owed_q[b][stop_a_chan_index] & (stop_a_block <= block_q[b]);
      stop_b_hit[b] = stop_b & (stop_b_band_index == b[0]) & (mode_q[b] == MODE_FIXED[MODE_W-1:0]) &
          owed_q[b][stop_b_chan_index] & (stop_b_block <= block_q[b]);
    end
  end

  // closures and ignored epochs
  reg [NB-1:0] dead_now;
  reg [1:0] ignored_now;

  always @(*) begin
    ignored_now = 2'd0;
    for (b = 0; b < NB; b = b + 1) begin
      dead_now[b] = ((mode_q[b] == MODE_IDLE[MODE_W-1:0]) & epoch_q &
          (band_in_reset[b] | band_idle[b] | band_broken[b])) |
          ((mode_q[b] == MODE_WAIT[MODE_W-1:0]) & (band_broken[b] | band_in_reset[b] | band_idle[b]));
      if ((mode_q[b] != MODE_IDLE[MODE_W-1:0]) & epoch_q) begin
        ignored_now = ignored_now + 1'b1;
      end
    end
  end

  // collections
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NB; b = b + 1) begin
        mode_q[b] <= MODE_IDLE[MODE_W-1:0];
        block_q[b] <= {KG_BLK_W{1'b0}};
        spanned_q[b] <= 1'b0;
        offset_q[b] <= {OFS_W{1'b0}};
        owed_q[b] <= {NCH{1'b0}};
        nl_q[b] <= {NCH{1'b0}};
        for (c = 0; c < NCH; c = c + 1) begin
          nl_status_q[b][c] <= {KG_LATCH_ST_W{1'b0}};
        end
      end
      latch_band_done <= {NB{1'b0}};
      dead_ev <= 1'b0;
      ignored_count <= 2'd0;
    end else begin
      latch_band_done <= {NB{1'b0}};
      dead_ev <= |dead_now;
      ignored_count <= ignored_now;

      // reports leave the owed set
      if (emit_lane) begin
        owed_q[l_band_index][l_chan_index] <= 1'b0;
        nl_q[l_band_index][l_chan_index]   <= 1'b0;
      end
      if (emit_nl) begin
        owed_q[nl_pick_band_index][nl_pick_chan_index] <= 1'b0;
        nl_q[nl_pick_band_index][nl_pick_chan_index]   <= 1'b0;
      end

      // stops before the collection's block
      for (b = 0; b < NB; b = b + 1) begin
        if (stop_a_hit[b]) begin
          nl_q[b][stop_a_chan_index] <= 1'b1;
          nl_status_q[b][stop_a_chan_index] <= KG_LATCH_STOPPED[KG_LATCH_ST_W-1:0];
        end
        if (stop_b_hit[b]) begin
          nl_q[b][stop_b_chan_index] <= 1'b1;
          nl_status_q[b][stop_b_chan_index] <= KG_LATCH_STOPPED[KG_LATCH_ST_W-1:0];
        end
      end

      for (b = 0; b < NB; b = b + 1) begin
        if (epoch_valid & idle_next[b]) begin
          block_q[b] <= epoch_index[b*KG_CNT_W+OFS_W+:KG_BLK_W];
          spanned_q[b] <= epoch_index[b*KG_CNT_W+OFS_W+:KG_BLK_W] >=
              band_hold_base[b*KG_BLK_W+:KG_BLK_W];
        end
        case (mode_q[b])
          MODE_IDLE[MODE_W-1:0]: begin
            if (epoch_q) begin
              offset_q[b] <= index_q[b][OFS_W-1:0];
              if (band_in_reset[b] | band_idle[b] | band_broken[b]) begin
                mode_q[b] <= MODE_FIXED[MODE_W-1:0];
                owed_q[b] <= on_band[b];
                nl_q[b]   <= on_band[b];
                for (c = 0; c < NCH; c = c + 1) begin
                  nl_status_q[b][c] <= KG_LATCH_BAND_DEAD[KG_LATCH_ST_W-1:0];
                end
              end else if (block_q[b] < band_count[b*KG_BLK_W+:KG_BLK_W]) begin
                mode_q[b] <= MODE_FIXED[MODE_W-1:0];
                if (~band_hold_ok[b] & spanned_q[b]) begin
                  owed_q[b] <= owing_wait[b];
                end else begin
                  // too late to latch: the block may already have been served
                  owed_q[b] <= on_band[b];
                  nl_q[b]   <= on_band[b];
                  for (c = 0; c < NCH; c = c + 1) begin
                    nl_status_q[b][c] <= KG_LATCH_DEADLINE[KG_LATCH_ST_W-1:0];
                  end
                end
              end else begin
                mode_q[b] <= MODE_WAIT[MODE_W-1:0];
              end
            end
          end
          MODE_WAIT[MODE_W-1:0]: begin
            if (band_broken[b] | band_in_reset[b]) begin
              mode_q[b] <= MODE_FIXED[MODE_W-1:0];
              owed_q[b] <= on_band[b];
              nl_q[b]   <= on_band[b];
              for (c = 0; c < NCH; c = c + 1) begin
                nl_status_q[b][c] <= KG_LATCH_BAND_RESET[KG_LATCH_ST_W-1:0];
              end
            end else if (band_idle[b]) begin
              mode_q[b] <= MODE_FIXED[MODE_W-1:0];
              owed_q[b] <= on_band[b];
              nl_q[b]   <= on_band[b];
              for (c = 0; c < NCH; c = c + 1) begin
                nl_status_q[b][c] <= KG_LATCH_BAND_DEAD[KG_LATCH_ST_W-1:0];
              end
            end else if (block_q[b] < band_count[b*KG_BLK_W+:KG_BLK_W]) begin
              mode_q[b] <= MODE_FIXED[MODE_W-1:0];
              owed_q[b] <= owing_wait[b];
            end
          end
          default: begin
            if (band_broken[b]) begin
              // a lane report leaving in this cycle is not reported again
              nl_q[b] <= owed_q[b] & ~((emit_lane & (l_band == b[0])) ? lane_bit : {NCH{1'b0}});
              for (c = 0; c < NCH; c = c + 1) begin
                if (owed_q[b][c] & ~nl_q[b][c]) begin
                  nl_status_q[b][c] <= KG_LATCH_BAND_RESET[KG_LATCH_ST_W-1:0];
                end
              end
            end
            if (owed_q[b] == {NCH{1'b0}}) begin
              mode_q[b] <= MODE_IDLE[MODE_W-1:0];
              latch_band_done[b] <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  assign query_hit = (mode_q[query_band_index] == MODE_FIXED[MODE_W-1:0]) & owed_q[query_band_index][query_chan_index] &
      ~nl_q[query_band_index][query_chan_index] & (block_q[query_band_index] == query_block);
  assign query_offset = offset_q[query_band_index];

endmodule
