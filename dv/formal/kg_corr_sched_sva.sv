module kg_corr_sched_sva #(
    parameter int NB = 2,
    parameter int NCH = 4,
    parameter int NLANE = 2,
    parameter int BLK_W = 37,
    parameter int CH_W = 6,
    parameter int LANE_CNT_W = 3,
    parameter int IDLE_LIMIT = 6,
    parameter int BREAK_RACES = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [  NB*BLK_W-1:0] band_count,
    input logic [        NB-1:0] band_hold_ok,
    input logic [        NB-1:0] band_in_reset,
    input logic [        NB-1:0] band_broken,
    input logic                  sched_req,
    input logic [      CH_W-1:0] sched_chan,
    input logic                  sched_band,
    input logic [     BLK_W-1:0] sched_block,
    input logic                  rd_en,
    input logic [      CH_W-1:0] rd_chan,
    input logic [     NLANE-1:0] svc_valid,
    input logic [      CH_W-1:0] svc_chan,
    input logic [           1:0] svc_band,
    input logic [          31:0] svc_block,
    input logic                  svc_dry,
    input logic [     NLANE-1:0] lane_abort,
    input logic [     NLANE-1:0] save_valid,
    input logic [NLANE*CH_W-1:0] save_chan,
    input logic [     NLANE-1:0] save_stop,
    input logic [     NLANE-1:0] save_ack,
    input logic [LANE_CNT_W-1:0] deadline_count,
    input logic [       NCH-1:0] ch_sched,
    input logic [       NCH-1:0] ch_band,
    input logic [     NCH*5-1:0] ch_sticky,
    input logic [       NCH-1:0] cmd_pend,
    input logic [     NCH*2-1:0] cmd_op,
    input logic [ NCH*BLK_W-1:0] cmd_block,
    input logic [       NCH-1:0] prep_pend,
    input logic [     NLANE-1:0] late_dry,
    input logic                  start_valid,
    input logic [      CH_W-1:0] start_chan
);

  logic svc_any;
  logic svc_lanes_one;
  logic svc_lane_idle;
  logic svc_chan_free;
  logic svc_active;
  logic svc_stray;
  logic svc_in_order;
  logic svc_late;
  logic wait_over;
  logic order_kept;
  logic order_choice;
  logic stale_sched;
  logic grant_prepared;
  logic start_prepared;
  logic count_exact;
  logic hold_kept;

  kg_corr_sched_ref #(
      .NB(NB),
      .NCH(NCH),
      .NLANE(NLANE),
      .BLK_W(BLK_W),
      .CH_W(CH_W),
      .IDLE_LIMIT(IDLE_LIMIT),
      .LANE_CNT_W(LANE_CNT_W)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .band_count(band_count),
      .band_hold_ok(band_hold_ok),
      .band_in_reset(band_in_reset),
      .band_broken(band_broken),
      .sched_req(sched_req),
      .sched_chan(sched_chan),
      .sched_band(sched_band),
      .sched_block(sched_block),
      .rd_en(rd_en),
      .rd_chan(rd_chan),
      .svc_valid(svc_valid),
      .svc_chan(svc_chan),
      .svc_band(svc_band),
      .svc_block(svc_block),
      .lane_abort(lane_abort),
      .save_valid(save_valid),
      .save_chan(save_chan),
      .save_stop(save_stop),
      .save_ack(save_ack),
      .ch_sched(ch_sched),
      .ch_band(ch_band),
      .cmd_pend(cmd_pend),
      .cmd_op(cmd_op),
      .cmd_block(cmd_block),
      .prep_pend(prep_pend),
      .svc_dry(svc_dry),
      .late_dry(late_dry),
      .deadline_count(deadline_count),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .svc_any(svc_any),
      .svc_lanes_one(svc_lanes_one),
      .svc_lane_idle(svc_lane_idle),
      .svc_chan_free(svc_chan_free),
      .svc_active(svc_active),
      .svc_stray(svc_stray),
      .svc_in_order(svc_in_order),
      .svc_late(svc_late),
      .wait_over(wait_over),
      .order_kept(order_kept),
      .order_choice(order_choice),
      .stale_sched(stale_sched),
      .grant_prepared(grant_prepared),
      .start_prepared(start_prepared),
      .count_exact(count_exact),
      .hold_kept(hold_kept)
  );

  // failed assertions, reported at the end of the run
  int failures = 0;

  generate
    if (BREAK_RACES == 0) begin : g_main
      // lanes
      sched_lanes_one :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(svc_valid))
      else begin
        failures++;
        $error("sched_lanes_one");
      end

      sched_lane_idle :
      assert property (@(posedge clk) disable iff (!rst_n) svc_any |-> svc_lane_idle)
      else begin
        failures++;
        $error("sched_lane_idle");
      end

      sched_one_lane :
      assert property (@(posedge clk) disable iff (!rst_n) svc_any |-> svc_chan_free)
      else begin
        failures++;
        $error("sched_one_lane");
      end

      // each block of an active channel, in order and once
      sched_active :
      assert property (@(posedge clk) disable iff (!rst_n) svc_any |-> svc_active || svc_stray)
      else begin
        failures++;
        $error("sched_active");
      end

      sched_in_order :
      assert property (@(posedge clk) disable iff (!rst_n) svc_any && svc_active |-> svc_in_order)
      else begin
        failures++;
        $error("sched_in_order");
      end

      // a block granted after its slot was reused is served dry and counted
      sched_deadline :
      assert property (@(posedge clk) disable iff (!rst_n)
          svc_any && svc_active |-> svc_dry == svc_late)
      else begin
        failures++;
        $error("sched_deadline");
      end

      sched_counted :
      assert property (@(posedge clk) disable iff (!rst_n)
          svc_any && svc_dry |-> deadline_count != 0)
      else begin
        failures++;
        $error("sched_counted");
      end

      sched_sticky :
      assert property (@(posedge clk) disable iff (!rst_n)
          svc_any && svc_dry && !(|band_broken) |=> ch_sticky[5*$past(
          svc_chan
      )])
      else begin
        failures++;
        $error("sched_sticky");
      end

      // a channel owed a grant gets one while a lane is free
      sched_grant_bound :
      assert property (@(posedge clk) disable iff (!rst_n) !wait_over)
      else begin
        failures++;
        $error("sched_grant_bound");
      end

      // eligible channels are granted in round-robin order
      sched_round_robin :
      assert property (@(posedge clk) disable iff (!rst_n) order_kept)
      else begin
        failures++;
        $error("sched_round_robin");
      end

      // no block is granted while the band's epoch hold covers it
      sched_hold :
      assert property (@(posedge clk) disable iff (!rst_n) hold_kept)
      else begin
        failures++;
        $error("sched_hold");
      end

      // a start is applied with a prepared state only, and a service handed back for its
      // preparation counts no deadline
      sched_prep_grant :
      assert property (@(posedge clk) disable iff (!rst_n) grant_prepared)
      else begin
        failures++;
        $error("sched_prep_grant");
      end

      sched_prep_start :
      assert property (@(posedge clk) disable iff (!rst_n) start_prepared)
      else begin
        failures++;
        $error("sched_prep_start");
      end

      sched_deadline_count :
      assert property (@(posedge clk) disable iff (!rst_n) count_exact)
      else begin
        failures++;
        $error("sched_deadline_count");
      end
    end else begin : g_band_reset
      // a band reset leaves no channel scheduled on the band, and no channel it stopped is served
      sched_band_reset :
      assert property (@(posedge clk) disable iff (!rst_n) !stale_sched)
      else begin
        failures++;
        $error("sched_band_reset");
      end

      sched_break_service :
      assert property (@(posedge clk) disable iff (!rst_n) svc_any |-> !svc_stray)
      else begin
        failures++;
        $error("sched_break_service");
      end
    end
  endgenerate

  // reachability, reported at the end of the run
  int services = 0;
  int dry_services = 0;
  int aborts = 0;
  int stops = 0;
  int starts = 0;
  int restarts = 0;
  int hand_backs = 0;
  int order_choices = 0;
  logic [NCH-1:0] running = '0;
  logic [1:0] rd_hist = '0;
  logic [CH_W-1:0] rd_chan_hist[2];
  logic [2:0] break_hist = '0;

  // a grant whose service does not follow, with no band break, while its start is prepared
  wire handed_back = rd_hist[1] && !svc_any && break_hist == 3'b000 && !(|band_broken) &&
      rd_chan_hist[1] < NCH && cmd_pend[rd_chan_hist[1]] && prep_pend[rd_chan_hist[1]];

  always @(posedge clk) begin
    rd_hist <= {rd_hist[0], rd_en};
    rd_chan_hist[0] <= rd_chan;
    rd_chan_hist[1] <= rd_chan_hist[0];
    break_hist <= {break_hist[1:0], |band_broken};
    if (!rst_n) begin
      running <= '0;
    end else begin
      if (start_valid && start_chan < NCH) begin
        starts <= starts + 1;
        if (running[start_chan]) restarts <= restarts + 1;
        running[start_chan] <= 1'b1;
      end
      for (int c = 0; c < NCH; c++) begin
        if (!ch_sched[c]) running[c] <= 1'b0;
      end
      if (handed_back) hand_backs <= hand_backs + 1;
    end
    if (rst_n) begin
      if (svc_any) services <= services + 1;
      if (svc_any && svc_dry) dry_services <= dry_services + 1;
      if (|lane_abort) aborts <= aborts + 1;
      if (|(save_ack & save_stop)) stops <= stops + 1;
      if (order_choice) order_choices <= order_choices + 1;
    end
  end

endmodule
