module kg_trk_checker #(
    parameter integer NCH = 64
) (
    input wire clk,
    input wire rst_n,
    input wire [3:0] ph,
    input wire dump_valid,
    input wire dump_ready,
    input wire stale_event,
    input wire reacq_valid,
    input wire reacq_ready,
    input wire [255:0] reacq_job,
    input wire upd_valid,
    input wire rb_req,
    input wire rb_ack,
    input wire vec_issue,
    input wire rot_valid,
    input wire cordic_out_valid,
    input wire [15:0] disc_at,
    input wire [15:0] loop_at,
    input wire [511:0] dump_rec,
    input wire [5:0] upd_chan,
    input wire start_valid,
    input wire [5:0] start_chan,
    input wire chan_stop_valid,
    input wire [5:0] chan_stop_chan,
    input wire recfg_valid,
    input wire [5:0] recfg_chan,
    input wire mon_upd_slot,
    input wire [5:0] mon_upd_chan,
    input wire mon_window_end,
    input wire mon_overrun,
    input wire mon_entry_valid,
    input wire [5:0] mon_entry_chan,
    input wire [7:0] mon_entry_gen,
    input wire [1:0] mon_entry_cfg,
    input wire mon_entry_band,
    input wire [NCH-1:0] mon_queued,
    input wire mon_take,
    input wire [5:0] mon_head_chan,
    input wire [7:0] mon_head_gen,
    input wire [1:0] mon_head_cfg,
    input wire mon_head_band,
    input wire mon_head_valid,
    input wire mon_fetch,
    input wire [6:0] mon_ram_count,
    input wire mon_ram_wr,
    input wire [6:0] mon_gap,
    input wire mon_outcome,
    input wire mon_serve_busy,
    input wire div_start,
    input wire div_busy,
    input wire div_done
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // dumps are taken only in the last cycle of a frame
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) dump_ready |-> (ph == 4'd15));

  // a reacquisition job is held unchanged until it is taken
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      reacq_valid && !reacq_ready |=> reacq_valid && $stable(
      reacq_job
  ));

  // the shared cordic never gets two operations in one cycle
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !(vec_issue && rot_valid));

  // every update leaves at a frame boundary, one cycle after the write-back
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) upd_valid |-> (ph == 4'd0));

  // a register request is answered two cycles later
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rb_req |-> ##2 rb_ack);

  // an operation issued in a frame returns 21 cycles later
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (vec_issue || rot_valid) |-> ##21 cordic_out_valid);

  // the phase flags of the discriminator and loop stages decode the frame counter
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) disc_at == (16'd1 << ph));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) loop_at == (16'd1 << ph));

  localparam integer CW = $clog2(NCH);

  // channel numbers select per-channel state by their low bits
  initial begin
    assert (NCH == (1 << CW))
    else $error("kg_trk_checker: NCH %0d is not a power of two", NCH);
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      dump_valid |-> (32'(dump_rec[13:8]) < NCH));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      start_valid |-> (32'(start_chan) < NCH));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      chan_stop_valid |-> (32'(chan_stop_chan) < NCH));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      recfg_valid |-> (32'(recfg_chan) < NCH));

  // monitor: histories of the events that the timing rules start from, newest in bit 0
  wire dump_take = dump_valid && dump_ready;
  logic [111:0] take_hist_q;
  logic [5:0] take_chan_hist_q[97];
  logic [14:0] end_hist_q;
  logic [94:0] mon_take_hist_q;
  logic [15:0] div_start_hist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_hist_q      <= '0;
      end_hist_q       <= '0;
      mon_take_hist_q  <= '0;
      div_start_hist_q <= '0;
    end else begin
      take_hist_q      <= {take_hist_q[110:0], dump_take};
      end_hist_q       <= {end_hist_q[13:0], mon_window_end && !mon_overrun};
      mon_take_hist_q  <= {mon_take_hist_q[93:0], mon_take};
      div_start_hist_q <= {div_start_hist_q[14:0], div_start};
    end
  end

  always_ff @(posedge clk) begin
    take_chan_hist_q[0] <= dump_rec[13:8];
    for (int i = 1; i < 97; i++) take_chan_hist_q[i] <= take_chan_hist_q[i-1];
  end

  // a dump's monitor update 97 cycles after its take, in the cycle of its nco update
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_upd_slot |-> upd_valid && (upd_chan == mon_upd_chan));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_upd_slot |-> take_hist_q[96] && (take_chan_hist_q[96] == mon_upd_chan));

  // a window end reaches the queue 112 cycles after its last dump was taken, unless dropped
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_window_end && !mon_overrun |-> ##15 mon_entry_valid);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_entry_valid |-> end_hist_q[14] && take_hist_q[111]);

  // the window is read at a dump's take and written at its update, so no dump of the channel
  // may be taken in between. A stale dump is dropped at its take and never reaches the update,
  // so it is left out of the history. Its stale flag comes a cycle after the take.
  logic [95:0] pipe_hist_q;
  logic take_chan_in_flight;
  wire pipe_take_last = take_hist_q[0] && !stale_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pipe_hist_q <= '0;
    else pipe_hist_q <= {pipe_hist_q[94:0], pipe_take_last};
  end

  always_comb begin
    take_chan_in_flight = pipe_take_last && (take_chan_hist_q[0][CW-1:0] == dump_rec[8+:CW]);
    for (int i = 0; i < 96; i++) begin
      if (pipe_hist_q[i] && (take_chan_hist_q[i+1][CW-1:0] == dump_rec[8+:CW])) begin
        take_chan_in_flight = 1'b1;
      end
    end
  end

  mon_take_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      dump_take |-> !take_chan_in_flight)
  else
    $error(
        "kg_trk_checker: dump of channel %0d taken before its previous dump's monitor update",
        dump_rec[13:8]
    );

  // window ends come with a dump's monitor update, at the frame boundary, and the end stage
  // holds one end until its entry is written
  mon_end_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_window_end |-> mon_upd_slot && (ph == 4'd0))
  else
    $error("kg_trk_checker: window end in frame cycle %0d, monitor update %0b", ph, mon_upd_slot);

  mon_end_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_window_end |-> (end_hist_q[13:0] == '0))
  else
    $error(
        "kg_trk_checker: window end while the end stage holds one (history %b)", end_hist_q[13:0]
    );

  // queue: one entry per channel, no overflow
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_entry_valid |-> !mon_queued[mon_entry_chan[CW-1:0]]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_ram_wr |-> (32'(mon_ram_count) < NCH));
  wire [7:0] queued_count = 8'($countones(mon_queued));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      queued_count == 8'(mon_ram_count) + 8'(mon_head_valid) + 8'(mon_fetch));
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_take |-> mon_queued[mon_head_chan[CW-1:0]]);

  // queue: entries leave in the order they came, with the fields they were written with
  logic [5:0] order_q[NCH];
  logic [10:0] order_tag_q[NCH];
  logic [CW-1:0] order_wr_q;
  logic [CW-1:0] order_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_wr_q <= '0;
      order_rd_q <= '0;
    end else begin
      if (mon_entry_valid) begin
        order_q[order_wr_q] <= mon_entry_chan;
        order_tag_q[order_wr_q] <= {mon_entry_band, mon_entry_cfg, mon_entry_gen};
        order_wr_q <= order_wr_q + 1'b1;
      end
      if (mon_take) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_take |-> (mon_head_chan == order_q[order_rd_q]));

  mon_take_payload :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_take |-> ({mon_head_band, mon_head_cfg, mon_head_gen} == order_tag_q[order_rd_q]))
  else
    $error(
        "kg_trk_checker: channel %0d taken as band %0b, count %0d, generation %0d, written as %h",
        mon_head_chan,
        mon_head_band,
        mon_head_cfg,
        mon_head_gen,
        order_tag_q[order_rd_q]
    );

  // queue: a take at most every 96 cycles, and at once when the queue is idle
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_take |=> !mon_take [* 95]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_entry_valid && !mon_head_valid && !mon_fetch && (mon_ram_count == 0) && (mon_gap <= 1)
      |=> mon_take);

  // queue: the oldest entry is taken in the cycle after its write or 96 cycles after the
  // previous take, whichever is later. The waiting count is kept here rather than taken from
  // the queue's RAM count and head, so that an entry on its way to the head still counts.
  logic [7:0] wait_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_count_q <= '0;
    else wait_count_q <= wait_count_q + 8'(mon_entry_valid) - 8'(mon_take);
  end

  mon_take_due :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (wait_count_q != 0) && (mon_take_hist_q == '0) |-> mon_take)
  else
    $error(
        "kg_trk_checker: %0d entries wait and the last take is 96 or more cycles old, no take",
        wait_count_q
    );

  mon_take_written :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_take |-> (wait_count_q != 0))
  else
    $error(
        "kg_trk_checker: take of channel %0d with no entry written in an earlier cycle",
        mon_head_chan
    );

  mon_fetch_due :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      !mon_head_valid && !mon_fetch && (mon_ram_count != 0) |=> mon_fetch)
  else
    $error("kg_trk_checker: no fetch in the cycle after the head emptied with entries in the RAM");

  // an entry's outcome 95 cycles after its take
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_take |-> ##95 mon_outcome);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_outcome |-> mon_take_hist_q[94]);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      mon_take |-> !mon_serve_busy);

  // divider: started only when idle, one result 16 cycles after each start
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) div_start |-> !div_busy);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) div_start |-> ##16 div_done);
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      div_done |-> div_start_hist_q[15]);

endmodule

bind kg_trk_top kg_trk_checker #(
    .NCH(NCH)
) u_trk_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ph(ph),
    .dump_valid(dump_valid),
    .dump_ready(dump_ready),
    .stale_event(stale_event),
    .reacq_valid(reacq_valid),
    .reacq_ready(reacq_ready),
    .reacq_job(reacq_job),
    .upd_valid(upd_valid),
    .rb_req(rb_req),
    .rb_ack(rb_ack),
    .vec_issue(vec_issue),
    .rot_valid(rot_valid),
    .cordic_out_valid(cordic_out_valid),
    .disc_at(u_disc.at),
    .loop_at(u_loop.at),
    .dump_rec(dump_rec),
    .upd_chan(upd_chan),
    .start_valid(start_valid),
    .start_chan(start_chan),
    .chan_stop_valid(chan_stop_valid),
    .chan_stop_chan(chan_stop_chan),
    .recfg_valid(recfg_valid),
    .recfg_chan(recfg_chan),
    .mon_upd_slot(u_mon.upd_slot),
    .mon_upd_chan(u_mon.upd_chan),
    .mon_window_end(mon_window_end),
    .mon_overrun(u_mon.overrun),
    .mon_entry_valid(mon_entry_valid),
    .mon_entry_chan(mon_entry[TRK_MON_EN_CHAN+:6]),
    .mon_entry_gen(mon_entry[TRK_MON_EN_GEN+:8]),
    .mon_entry_cfg(mon_entry[TRK_MON_EN_CFG+:2]),
    .mon_entry_band(mon_entry[TRK_MON_EN_BAND]),
    .mon_queued(mon_queued),
    .mon_take(mon_take),
    .mon_head_chan(mon_head[TRK_MON_EN_CHAN+:6]),
    .mon_head_gen(mon_head[TRK_MON_EN_GEN+:8]),
    .mon_head_cfg(mon_head[TRK_MON_EN_CFG+:2]),
    .mon_head_band(mon_head[TRK_MON_EN_BAND]),
    .mon_head_valid(u_mon_queue.head_valid),
    .mon_fetch(u_mon_queue.fetch_q),
    .mon_ram_count(7'(u_mon_queue.ram_count)),
    .mon_ram_wr(u_mon_queue.ram_wr),
    .mon_gap(u_mon_queue.gap),
    .mon_outcome(mon_outcome),
    .mon_serve_busy(u_mon_base.serve_busy),
    .div_start(u_mon_base.div_start),
    .div_busy(u_mon_base.div_busy),
    .div_done(u_mon_base.div_done)
);
