module kg_corr_sched_env #(
    parameter integer NB = 2,
    parameter integer NCH = 4,
    parameter integer NLANE = 2,
    parameter integer BLK_W = 37,
    parameter integer CH_W = 6,
    parameter integer HOLD = 16,
    parameter integer STEP_W = 3,
    parameter integer SPAN_W = 3,
    parameter integer BREAK_RACES = 1,
    parameter integer RESTARTS = 1
) (
    clk,
    rst_n,
    ring_rst,
    ring_gen,
    ring_done,
    ring_step,
    req,
    req_chan,
    req_band,
    req_offset,
    lane_finish,
    lane_stop,
    lane_late,
    ch_sched,
    ch_band,
    ch_next,
    ch_in_lane,
    cmd_clear,
    cmd_clear_chan,
    cmd_drop,
    cmd_drop_chan,
    svc_valid,
    svc_chan,
    lane_abort,
    save_ack,
    band_count,
    band_hold_ok,
    band_hold_span,
    band_in_reset,
    band_broken,
    sched_req,
    sched_chan,
    sched_band,
    sched_block,
    cmd_pend,
    cmd_op,
    cmd_block,
    prep_take,
    prep_chan,
    save_valid,
    save_chan,
    save_stop,
    late_dry
);

  localparam integer HOLD_W = 6;
  localparam integer SPAN_LOW_W = SPAN_W - 1;
  localparam [1:0] OP_START = 2'd1;
  localparam [BLK_W-1:0] COUNT_CAP = {2'b01, {(BLK_W - 2) {1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire [NB-1:0] ring_rst;
  input wire [NB-1:0] ring_gen;
  input wire [NB-1:0] ring_done;
  input wire [NB*STEP_W-1:0] ring_step;
  input wire req;
  input wire [CH_W-1:0] req_chan;
  input wire req_band;
  input wire [2:0] req_offset;
  input wire [NLANE-1:0] lane_finish;
  input wire [NLANE-1:0] lane_stop;
  input wire [NLANE-1:0] lane_late;
  input wire [NCH-1:0] ch_sched;
  input wire [NCH-1:0] ch_band;
  input wire [NCH*BLK_W-1:0] ch_next;
  input wire [NCH-1:0] ch_in_lane;
  input wire cmd_clear;
  input wire [CH_W-1:0] cmd_clear_chan;
  input wire cmd_drop;
  input wire [CH_W-1:0] cmd_drop_chan;
  input wire [NLANE-1:0] svc_valid;
  input wire [CH_W-1:0] svc_chan;
  input wire [NLANE-1:0] lane_abort;
  input wire [NLANE-1:0] save_ack;
  output wire [NB*BLK_W-1:0] band_count;
  output wire [NB-1:0] band_hold_ok;
  output wire [NB*SPAN_W-1:0] band_hold_span;
  output wire [NB-1:0] band_in_reset;
  output reg [NB-1:0] band_broken;
  output reg sched_req;
  output reg [CH_W-1:0] sched_chan;
  output reg sched_band;
  output reg [BLK_W-1:0] sched_block;
  output reg [NCH-1:0] cmd_pend;
  output wire [NCH*2-1:0] cmd_op;
  output wire [NCH*BLK_W-1:0] cmd_block;
  output reg prep_take;
  output reg [CH_W-1:0] prep_chan;
  output wire [NLANE-1:0] save_valid;
  output wire [NLANE*CH_W-1:0] save_chan;
  output wire [NLANE-1:0] save_stop;
  output reg [NLANE-1:0] late_dry;

  integer b;
  integer l;

  reg [NLANE-1:0] busy_q;
  reg [NLANE-1:0] saving_q;
  reg [NLANE-1:0] stop_q;
  reg [NLANE-1:0] late_done_q;
  reg [CH_W-1:0] chan_q[0:NLANE-1];

  // rings: completions with gaps, band resets and timeline changes. The hold base is the
  // count before the first completion of the current hold, cleared with the count.
  reg [NB-1:0] band_rst_q;
  reg [BLK_W-1:0] count_q[0:NB-1];
  reg [HOLD_W-1:0] hold_q[0:NB-1];
  reg [BLK_W-1:0] base_q[0:NB-1];
  wire [NB-1:0] break_now = (ring_rst & ~band_rst_q) | ring_gen;

  genvar g;
  generate
    for (g = 0; g < NB; g = g + 1) begin : g_ring
      assign band_count[g*BLK_W+:BLK_W] = count_q[g];
      assign band_hold_ok[g] = (hold_q[g] == HOLD[HOLD_W-1:0]);

      // hold span a cycle after the count, the top bit for four blocks or more
      wire [BLK_W-1:0] span_diff = count_q[g] - base_q[g];
      reg [SPAN_W-1:0] span_q;

      assign band_hold_span[g*SPAN_W+:SPAN_W] = span_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          span_q <= {SPAN_W{1'b0}};
        end else begin
          span_q <= {span_diff[BLK_W-1:SPAN_LOW_W] != {(BLK_W - SPAN_LOW_W) {1'b0}},
              span_diff[SPAN_LOW_W-1:0]};
        end
      end
    end
  endgenerate

  assign band_in_reset = band_rst_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_rst_q  <= {NB{1'b0}};
      band_broken <= {NB{1'b0}};
      for (b = 0; b < NB; b = b + 1) begin
        count_q[b] <= {BLK_W{1'b0}};
        hold_q[b]  <= HOLD[HOLD_W-1:0];
        base_q[b]  <= {BLK_W{1'b0}};
      end
    end else begin
      band_rst_q  <= ring_rst;
      band_broken <= break_now;
      for (b = 0; b < NB; b = b + 1) begin
        if (break_now[b] || ring_rst[b]) begin
          count_q[b] <= {BLK_W{1'b0}};
          base_q[b]  <= {BLK_W{1'b0}};
        end else if (ring_done[b] && count_q[b] < COUNT_CAP) begin
          count_q[b] <= count_q[b] + ring_step[b*STEP_W+:STEP_W] + 1'b1;
          hold_q[b]  <= {HOLD_W{1'b0}};
          if (hold_q[b] == HOLD[HOLD_W-1:0]) begin
            base_q[b] <= count_q[b];
          end
        end
        if (!(ring_done[b] && !break_now[b] && !ring_rst[b]) && hold_q[b] != HOLD[HOLD_W-1:0]) begin
          hold_q[b] <= hold_q[b] + 1'b1;
        end
      end
    end
  end

  reg req_in_lane;

  always @(*) begin
    req_in_lane = 1'b0;
    for (l = 0; l < NLANE; l = l + 1) begin
      if (busy_q[l] && chan_q[l] == req_chan) begin
        req_in_lane = 1'b1;
      end
    end
  end

  // mailbox: a start for a channel that is not scheduled, at a block that has not passed;
  // the mailbox sees a timeline change at once but a band reset only a cycle later. Without
  // the races, no start meets a band reset or follows one within four cycles, and no start
  // names a channel still in a lane.
  reg [2:0] quiet_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= 3'd0;
    end else if (|(ring_rst & ~band_rst_q) || |ring_gen) begin
      quiet_q <= 3'd5;
    end else if (quiet_q != 3'd0) begin
      quiet_q <= quiet_q - 1'b1;
    end
  end

  wire req_band_in = (NB > 1) ? req_band : 1'b0;
  wire [BLK_W-1:0] req_count = count_q[req_band_in];
  wire [BLK_W-1:0] req_block = (req_count + req_offset < 3) ? {BLK_W{1'b0}} :
      req_count + req_offset - 3;
  wire req_in_range = (req_chan < NCH) && (req_band < NB);
  wire req_band_ok = !band_rst_q[req_band_in] && !band_broken[req_band_in] &&
      !ring_gen[req_band_in] &&
      (BREAK_RACES != 0 || (!(|(ring_rst & ~band_rst_q)) && quiet_q == 3'd0));
  wire req_free = req_in_range && !cmd_pend[req_chan] && !(sched_req && sched_chan == req_chan) &&
      !(prep_take && prep_chan == req_chan);

  // a start for a channel that is not scheduled
  wire req_new = req && req_free && req_band_ok && !ch_sched[req_chan] &&
      (BREAK_RACES != 0 || !req_in_lane);

  // a start for a running channel: same band, at its next block or later, refused as passed
  // at its next block once the channel is in a lane
  wire [BLK_W-1:0] req_next = ch_next[req_chan*BLK_W+:BLK_W];
  wire [BLK_W-1:0] restart_block = req_next + req_offset[1:0];
  wire req_restart = (RESTARTS != 0) && req && req_free && req_band_ok && ch_sched[req_chan] &&
      (ch_band[req_chan] == req_band_in) && !(restart_block == req_next && ch_in_lane[req_chan]);

  // command slots: a start is pending from its acceptance until the scheduler clears or
  // drops it, or its band breaks
  reg [BLK_W-1:0] slot_block_q[0:NCH-1];
  reg [NCH-1:0] slot_band_q;
  integer c;

  generate
    for (g = 0; g < NCH; g = g + 1) begin : g_slot
      assign cmd_op[g*2+:2] = OP_START;
      assign cmd_block[g*BLK_W+:BLK_W] = slot_block_q[g];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_req   <= 1'b0;
      sched_chan  <= {CH_W{1'b0}};
      sched_band  <= 1'b0;
      sched_block <= {BLK_W{1'b0}};
      prep_take   <= 1'b0;
      prep_chan   <= {CH_W{1'b0}};
      cmd_pend    <= {NCH{1'b0}};
      slot_band_q <= {NCH{1'b0}};
      for (c = 0; c < NCH; c = c + 1) begin
        slot_block_q[c] <= {BLK_W{1'b0}};
      end
    end else begin
      sched_req   <= req_new;
      sched_chan  <= req_chan;
      sched_band  <= req_band;
      sched_block <= req_block;
      prep_take   <= req_new | req_restart;
      prep_chan   <= req_chan;
      for (c = 0; c < NCH; c = c + 1) begin
        if ((cmd_clear && cmd_clear_chan == c) || (cmd_drop && cmd_drop_chan == c) ||
            band_broken[slot_band_q[c]]) begin
          cmd_pend[c] <= 1'b0;
        end
      end
      if (req_new | req_restart) begin
        cmd_pend[req_chan] <= 1'b1;
        slot_block_q[req_chan] <= req_new ? req_block : restart_block;
        slot_band_q[req_chan] <= req_band_in;
      end
    end
  end

  // lanes: serve for any time, then save, possibly stopping the channel

  generate
    for (g = 0; g < NLANE; g = g + 1) begin : g_lane
      assign save_chan[g*CH_W+:CH_W] = chan_q[g];
    end
  endgenerate

  assign save_valid = saving_q;
  assign save_stop  = stop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {NLANE{1'b0}};
      saving_q <= {NLANE{1'b0}};
      stop_q <= {NLANE{1'b0}};
      late_done_q <= {NLANE{1'b0}};
      late_dry <= {NLANE{1'b0}};
      for (l = 0; l < NLANE; l = l + 1) begin
        chan_q[l] <= {CH_W{1'b0}};
      end
    end else begin
      late_dry <= {NLANE{1'b0}};
      for (l = 0; l < NLANE; l = l + 1) begin
        if (lane_abort[l] || (saving_q[l] && save_ack[l])) begin
          busy_q[l]   <= 1'b0;
          saving_q[l] <= 1'b0;
        end else if (!busy_q[l] && svc_valid[l]) begin
          busy_q[l] <= 1'b1;
          chan_q[l] <= svc_chan;
          late_done_q[l] <= 1'b0;
        end else if (busy_q[l] && !saving_q[l]) begin
          if (lane_finish[l]) begin
            saving_q[l] <= 1'b1;
            stop_q[l]   <= lane_stop[l];
          end else if (lane_late[l] && !late_done_q[l]) begin
            late_dry[l] <= 1'b1;
            late_done_q[l] <= 1'b1;
          end
        end
      end
    end
  end

endmodule
