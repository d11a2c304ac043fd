module kg_corr_sched_ref #(
    parameter integer NB = 2,
    parameter integer NCH = 4,
    parameter integer NLANE = 2,
    parameter integer BLK_W = 37,
    parameter integer CH_W = 6,
    parameter integer IDLE_LIMIT = 6,
    parameter integer LANE_CNT_W = 3,
    parameter integer ORDER_LAG = 3
) (
    clk,
    rst_n,
    band_count,
    band_hold_ok,
    band_in_reset,
    band_broken,
    sched_req,
    sched_chan,
    sched_band,
    sched_block,
    rd_en,
    rd_chan,
    svc_valid,
    svc_chan,
    svc_band,
    svc_block,
    lane_abort,
    save_valid,
    save_chan,
    save_stop,
    save_ack,
    ch_sched,
    ch_band,
    cmd_pend,
    cmd_op,
    cmd_block,
    prep_pend,
    svc_dry,
    late_dry,
    deadline_count,
    start_valid,
    start_chan,
    svc_any,
    svc_lanes_one,
    svc_lane_idle,
    svc_chan_free,
    svc_active,
    svc_stray,
    svc_in_order,
    svc_late,
    wait_over,
    order_kept,
    order_choice,
    stale_sched,
    grant_prepared,
    start_prepared,
    count_exact,
    hold_kept
);

  localparam integer WAIT_W = 8;
  localparam integer HIST = 6;
  localparam [BLK_W-1:0] SPAN_ALL = 4;
  localparam [1:0] OP_START = 2'd1;
  localparam [CH_W-1:0] LAST_CHAN = NCH - 1;

  input wire clk;
  input wire rst_n;
  input wire [NB*BLK_W-1:0] band_count;
  input wire [NB-1:0] band_hold_ok;
  input wire [NB-1:0] band_in_reset;
  input wire [NB-1:0] band_broken;
  input wire sched_req;
  input wire [CH_W-1:0] sched_chan;
  input wire sched_band;
  input wire [BLK_W-1:0] sched_block;
  input wire rd_en;
  input wire [CH_W-1:0] rd_chan;
  input wire [NLANE-1:0] svc_valid;
  input wire [CH_W-1:0] svc_chan;
  input wire [1:0] svc_band;
  input wire [31:0] svc_block;
  input wire [NLANE-1:0] lane_abort;
  input wire [NLANE-1:0] save_valid;
  input wire [NLANE*CH_W-1:0] save_chan;
  input wire [NLANE-1:0] save_stop;
  input wire [NLANE-1:0] save_ack;
  input wire [NCH-1:0] ch_sched;
  input wire [NCH-1:0] ch_band;
  input wire [NCH-1:0] cmd_pend;
  input wire [NCH*2-1:0] cmd_op;
  input wire [NCH*BLK_W-1:0] cmd_block;
  input wire [NCH-1:0] prep_pend;
  input wire svc_dry;
  input wire [NLANE-1:0] late_dry;
  input wire [LANE_CNT_W-1:0] deadline_count;
  input wire start_valid;
  input wire [CH_W-1:0] start_chan;
  output wire svc_any;
  output reg svc_lanes_one;
  output reg svc_lane_idle;
  output reg svc_chan_free;
  output reg svc_active;
  output reg svc_stray;
  output reg svc_in_order;
  output reg svc_late;
  output reg wait_over;
  output reg order_kept;
  output reg order_choice;
  output reg stale_sched;
  output reg grant_prepared;
  output reg start_prepared;
  output reg count_exact;
  output reg hold_kept;

  integer c;
  integer l;
  integer h;

  // lanes as seen at the ports
  reg [NLANE-1:0] lane_busy;
  reg [CH_W-1:0] lane_chan[0:NLANE-1];
  reg [NLANE-1:0] lane_band;

  // channels as the scheduler rules give them
  reg [NCH-1:0] active;
  reg [NCH-1:0] band_of;
  reg [BLK_W-1:0] next_block[0:NCH-1];
  reg [NCH-1:0] in_lane;
  reg [NCH-1:0] in_flight;
  reg [1:0] flight_age[0:NCH-1];
  reg [WAIT_W-1:0] passed_over[0:NCH-1];
  reg [WAIT_W-1:0] idle_wait[0:NCH-1];
  reg [NCH-1:0] break_stop;
  reg [2:0] break_age[0:NCH-1];

  // round-robin order: the channel granted last, the cycles each channel has been owed a
  // grant without a break, and whether that run began as the channel left its lane
  reg [CH_W-1:0] last_grant;
  reg [2:0] owed_age[0:NCH-1];
  reg [NCH-1:0] in_lane_prev;
  reg [NCH-1:0] run_after_lane;

  // complete counts of the last cycles, newest first
  reg [BLK_W-1:0] count_hist[0:1][0:HIST-1];
  reg [1:0] broken_q;

  // epoch hold of the last cycles, newest first: the base (the count before the first
  // completion of the hold) and whether the hold had lapsed
  reg [BLK_W-1:0] base_hist[0:1][0:2];
  reg [1:0] hold_ok_hist[0:2];

  // preparations and late blocks of the cycle before, and stops seen at the save that take
  // effect a cycle later
  reg [NCH-1:0] prep_q;
  reg [LANE_CNT_W-1:0] late_q;
  reg [NCH-1:0] stop_rel;
  reg [LANE_CNT_W-1:0] late_sum;

  // band signals widened to two bands, the second one idle in a one-band build
  wire [BLK_W-1:0] count_now[0:1];
  wire [1:0] hold_ok2 = (NB > 1) ? band_hold_ok : {1'b0, band_hold_ok[0]};
  wire [1:0] in_reset2 = (NB > 1) ? band_in_reset : {1'b0, band_in_reset[0]};
  wire [1:0] broken2 = (NB > 1) ? band_broken : {1'b0, band_broken[0]};

  assign count_now[0] = band_count[0+:BLK_W];
  assign count_now[1] = (NB > 1) ? band_count[(NB-1)*BLK_W+:BLK_W] : {BLK_W{1'b0}};

  assign svc_any = |svc_valid;

  // a completion while the hold has lapsed starts a new hold from the count before it, and a
  // band reset or timeline change clears the base with the count
  reg [BLK_W-1:0] base_now[0:1];

  always @(*) begin
    for (c = 0; c < 2; c = c + 1) begin
      if (in_reset2[c] || broken2[c]) begin
        base_now[c] = {BLK_W{1'b0}};
      end else if (count_now[c] != count_hist[c][0] && hold_ok_hist[0][c]) begin
        base_now[c] = count_hist[c][0];
      end else begin
        base_now[c] = base_hist[c][0];
      end
    end
  end

  // checks on the service of this cycle
  reg [NLANE-1:0] svc_lane_onehot;
  reg [CH_W-1:0] svc_lane;
  reg svc_band_ok;
  reg [BLK_W-1:0] count_at_grant;
  reg [BLK_W:0] svc_block_late;
  reg lane_free;
  reg [BLK_W-1:0] count_sel;

  always @(*) begin
    svc_lanes_one = ((svc_valid & (svc_valid - 1'b1)) == {NLANE{1'b0}});
    svc_lane_idle = 1'b1;
    svc_chan_free = 1'b1;
    for (l = 0; l < NLANE; l = l + 1) begin
      if (svc_valid[l] && lane_busy[l]) begin
        svc_lane_idle = 1'b0;
      end
      if (lane_busy[l] && lane_chan[l] == svc_chan) begin
        svc_chan_free = 1'b0;
      end
    end

    svc_active = 1'b0;
    svc_stray = 1'b0;
    svc_in_order = 1'b0;
    svc_late = 1'b0;
    svc_band_ok = 1'b0;
    count_at_grant = {BLK_W{1'b0}};
    svc_block_late = {(BLK_W + 1) {1'b0}};
    if (svc_chan < NCH) begin
      svc_active = active[svc_chan];
      svc_stray = !active[svc_chan] && break_stop[svc_chan] && (break_age[svc_chan] < 3'd4);
      svc_band_ok = (svc_band == {1'b0, band_of[svc_chan]});
      svc_in_order = svc_band_ok && (svc_block == next_block[svc_chan][31:0]);

      // the grant was three cycles before the service, and it reads the distance to the
      // complete count one cycle late
      count_at_grant = count_hist[band_of[svc_chan]][3];
      svc_block_late = {1'b0, next_block[svc_chan]} + 4;
      svc_late = ({1'b0, count_at_grant} >= svc_block_late);
    end

    lane_free = ~&lane_busy;
    wait_over = 1'b0;
    for (c = 0; c < NCH; c = c + 1) begin
      if (passed_over[c] > NCH - 1 + NLANE || idle_wait[c] > IDLE_LIMIT) begin
        wait_over = 1'b1;
      end
    end

    stale_sched = 1'b0;
    for (c = 0; c < NCH; c = c + 1) begin
      if (ch_sched[c] && broken_q[ch_band[c]]) begin
        stale_sched = 1'b1;
      end
    end

    // no grant and no start while the channel's preparation is pending, and the deadline
    // count holds the late blocks and the dry services, so a service handed back counts none.
    // The miss is recorded at the grant, so a service dropped by a band break in the cycle it
    // is due may still count one.
    grant_prepared = !(rd_en && rd_chan < NCH && prep_q[rd_chan]);
    start_prepared = !(start_valid && start_chan < NCH && prep_q[start_chan]);
    count_exact = (broken_q != 2'b00) ||
        (deadline_count == late_q + {{(LANE_CNT_W - 1) {1'b0}}, svc_any && svc_dry}) ||
        ((broken2 != 2'b00) && !svc_any &&
        (deadline_count == late_q + {{(LANE_CNT_W - 1) {1'b0}}, 1'b1}));
  end

  always @(*) begin
    late_sum = {LANE_CNT_W{1'b0}};
    for (l = 0; l < NLANE; l = l + 1) begin
      late_sum = late_sum + {{(LANE_CNT_W - 1) {1'b0}}, late_dry[l]};
    end
  end

  // a channel owed a grant: active, idle, its next block complete and not held. While the
  // hold runs it covers every block completed since it last lapsed, and every complete block
  // once four or more completed within it.
  reg [NCH-1:0] owed;
  reg [BLK_W-1:0] base_sel;
  reg held;

  always @(*) begin
    for (c = 0; c < NCH; c = c + 1) begin
      count_sel = count_now[band_of[c]];
      base_sel = base_now[band_of[c]];
      held = !hold_ok2[band_of[c]] && ((next_block[c] >= base_sel) ||
          (count_sel - base_sel >= SPAN_ALL));
      owed[c] = active[c] && !in_lane[c] && !in_flight[c] && !prep_pend[c] &&
          !stop_rel[c] && !in_reset2[band_of[c]] &&
          !broken2[band_of[c]] && (count_sel > next_block[c]) &&
          !held;
    end
  end

  // a grant seen on the slot read takes no block that the hold covered both in the cycle
  // whose count the pick read and in the cycle after, as the eligibility also takes the
  // hold of the cycle after that count
  reg [BLK_W-1:0] hold_block;
  reg hold_band;
  reg [1:0] held_then;

  always @(*) begin
    hold_kept = 1'b1;
    hold_band = 1'b0;
    hold_block = {BLK_W{1'b0}};
    held_then = 2'b00;
    if (rd_en && rd_chan < NCH) begin
      hold_band = band_of[rd_chan];
      hold_block = next_block[rd_chan];
      held_then[0] = !hold_ok_hist[1][hold_band] && (count_hist[hold_band][1] > hold_block) &&
          ((hold_block >= base_hist[hold_band][1]) ||
          (count_hist[hold_band][1] - base_hist[hold_band][1] >= SPAN_ALL));
      held_then[1] = !hold_ok_hist[2][hold_band] && (count_hist[hold_band][2] > hold_block) &&
          ((hold_block >= base_hist[hold_band][2]) ||
          (count_hist[hold_band][2] - base_hist[hold_band][2] >= SPAN_ALL));
      hold_kept = !(&held_then);
    end
  end

  // a grant seen on the slot read passes over no channel that lies cyclically between the
  // channel granted before it and itself and was owed a grant in each of the last ORDER_LAG
  // cycles up to the pick, one cycle before the read. The lag covers the two registers of
  // the eligibility. A run that began as the channel left its lane needs one cycle more,
  // because the release clears the channel a cycle after its save.
  reg order_between;
  reg [2:0] order_need;

  always @(*) begin
    order_kept = 1'b1;
    order_choice = 1'b0;
    for (c = 0; c < NCH; c = c + 1) begin
      if (rd_en && rd_chan < NCH && c != rd_chan && owed_age[c] >= ORDER_LAG) begin
        order_choice = 1'b1;
      end
      if (last_grant < rd_chan) begin
        order_between = (c > last_grant) && (c < rd_chan);
      end else begin
        order_between = (c > last_grant) || (c < rd_chan);
      end
      order_need = run_after_lane[c] ? ORDER_LAG + 1 : ORDER_LAG;
      if (rd_en && rd_chan < NCH && order_between && owed_age[c] >= order_need) begin
        order_kept = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_busy <= {NLANE{1'b0}};
      lane_band <= {NLANE{1'b0}};
      for (l = 0; l < NLANE; l = l + 1) begin
        lane_chan[l] <= {CH_W{1'b0}};
      end
      active <= {NCH{1'b0}};
      band_of <= {NCH{1'b0}};
      in_lane <= {NCH{1'b0}};
      in_flight <= {NCH{1'b0}};
      for (c = 0; c < NCH; c = c + 1) begin
        next_block[c]  <= {BLK_W{1'b0}};
        flight_age[c]  <= 2'd0;
        passed_over[c] <= {WAIT_W{1'b0}};
        idle_wait[c]   <= {WAIT_W{1'b0}};
        break_age[c]   <= 3'd0;
      end
      for (c = 0; c < 2; c = c + 1) begin
        for (h = 0; h < HIST; h = h + 1) begin
          count_hist[c][h] <= {BLK_W{1'b0}};
        end
        for (h = 0; h < 3; h = h + 1) begin
          base_hist[c][h] <= {BLK_W{1'b0}};
        end
      end
      for (h = 0; h < 3; h = h + 1) begin
        hold_ok_hist[h] <= 2'b00;
      end
      broken_q   <= 2'b00;
      break_stop <= {NCH{1'b0}};
      last_grant <= LAST_CHAN;
      in_lane_prev <= {NCH{1'b0}};
      run_after_lane <= {NCH{1'b0}};
      for (c = 0; c < NCH; c = c + 1) begin
        owed_age[c] <= 3'd0;
      end
      prep_q     <= {NCH{1'b0}};
      late_q     <= {LANE_CNT_W{1'b0}};
      stop_rel   <= {NCH{1'b0}};
    end else begin
      broken_q <= broken2;
      prep_q   <= prep_pend;
      late_q   <= late_sum;

      // a stop takes effect at the release, a cycle after the save; a start pending then
      // keeps the channel scheduled for the start's block
      stop_rel <= {NCH{1'b0}};
      for (c = 0; c < NCH; c = c + 1) begin
        if (stop_rel[c]) begin
          if (cmd_pend[c] && cmd_op[c*2+:2] == OP_START) begin
            next_block[c] <= cmd_block[c*BLK_W+:BLK_W];
          end else begin
            active[c] <= 1'b0;
          end
        end
      end
      for (c = 0; c < 2; c = c + 1) begin
        count_hist[c][0] <= count_now[c];
        for (h = 1; h < HIST; h = h + 1) begin
          count_hist[c][h] <= count_hist[c][h-1];
        end
        base_hist[c][0] <= base_now[c];
        for (h = 1; h < 3; h = h + 1) begin
          base_hist[c][h] <= base_hist[c][h-1];
        end
      end
      hold_ok_hist[0] <= hold_ok2;
      for (h = 1; h < 3; h = h + 1) begin
        hold_ok_hist[h] <= hold_ok_hist[h-1];
      end

      // grants seen on the slot read, until the service or a band reset
      for (c = 0; c < NCH; c = c + 1) begin
        if (in_flight[c]) begin
          flight_age[c] <= flight_age[c] + 1'b1;
          if (flight_age[c] == 2'd3) begin
            in_flight[c] <= 1'b0;
          end
        end
      end
      if (rd_en && rd_chan < NCH) begin
        in_flight[rd_chan]  <= 1'b1;
        flight_age[rd_chan] <= 2'd0;
      end

      // services
      for (l = 0; l < NLANE; l = l + 1) begin
        if (svc_valid[l]) begin
          lane_busy[l] <= 1'b1;
          lane_chan[l] <= svc_chan;
          lane_band[l] <= svc_band[0];
          if (svc_chan < NCH) begin
            in_lane[svc_chan]   <= 1'b1;
            in_flight[svc_chan] <= 1'b0;
          end
        end
      end

      // saves and aborts
      for (l = 0; l < NLANE; l = l + 1) begin
        if ((save_ack[l] || lane_abort[l]) && lane_busy[l]) begin
          lane_busy[l] <= 1'b0;
          if (lane_chan[l] < NCH) begin
            in_lane[lane_chan[l]] <= 1'b0;
          end
        end
        if (save_ack[l] && lane_busy[l] && lane_chan[l] < NCH) begin
          if (save_stop[l]) begin
            stop_rel[lane_chan[l]] <= 1'b1;
          end else begin
            next_block[lane_chan[l]] <= next_block[lane_chan[l]] + 1'b1;
          end
        end
      end

      // new channels
      for (c = 0; c < NCH; c = c + 1) begin
        if (break_age[c] != 3'd7) begin
          break_age[c] <= break_age[c] + 1'b1;
        end
      end
      if (sched_req && sched_chan < NCH) begin
        break_stop[sched_chan] <= 1'b0;
        active[sched_chan] <= 1'b1;
        band_of[sched_chan] <= sched_band;
        next_block[sched_chan] <= sched_block;
      end

      // a band reset stops every channel of the band, a start taken in the same cycle too
      for (c = 0; c < NCH; c = c + 1) begin
        if ((sched_req && sched_chan == c) ? broken2[sched_band] : broken2[band_of[c]]) begin
          active[c] <= 1'b0;
          in_lane[c] <= 1'b0;
          in_flight[c] <= 1'b0;
          stop_rel[c] <= 1'b0;
          if (active[c] || (sched_req && sched_chan == c)) begin
            break_stop[c] <= 1'b1;
            break_age[c]  <= 3'd0;
          end
        end
      end
      for (l = 0; l < NLANE; l = l + 1) begin
        if (svc_valid[l] ? broken2[svc_band[0]] : broken2[lane_band[l]]) begin
          lane_busy[l] <= 1'b0;
        end
      end

      // the last grant, and the run of owed cycles of every channel; a channel whose grant is
      // seen in this cycle is not yet marked in flight, so its run ends here
      if (rd_en && rd_chan < NCH) begin
        last_grant <= rd_chan;
      end
      in_lane_prev <= in_lane;
      for (c = 0; c < NCH; c = c + 1) begin
        if (!owed[c] || (rd_en && rd_chan == c)) begin
          owed_age[c] <= 3'd0;
        end else if (owed_age[c] != 3'd7) begin
          owed_age[c] <= owed_age[c] + 1'b1;
        end
        if (owed[c] && owed_age[c] == 3'd0) begin
          run_after_lane[c] <= in_lane_prev[c];
        end
      end

      // grants to other channels while a channel is owed one, and cycles with a lane free
      // and no grant at all
      for (c = 0; c < NCH; c = c + 1) begin
        if (!owed[c]) begin
          passed_over[c] <= {WAIT_W{1'b0}};
          idle_wait[c]   <= {WAIT_W{1'b0}};
        end else begin
          if (rd_en && passed_over[c] != {WAIT_W{1'b1}}) begin
            passed_over[c] <= passed_over[c] + 1'b1;
          end
          if (lane_free && !rd_en) begin
            idle_wait[c] <= idle_wait[c] + 1'b1;
          end else begin
            idle_wait[c] <= {WAIT_W{1'b0}};
          end
        end
      end
    end
  end

endmodule
