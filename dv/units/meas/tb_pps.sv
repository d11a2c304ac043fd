`timescale 1ns / 1ps

module tb_pps;

  `include "kg_defs.vh"
  `include "kg_build.vh"

  localparam integer NB = KG_NB;
  localparam integer NCH = KG_NCH;
  localparam integer IDX_W = KG_CNT_W;
  localparam integer WIDTH_W = 26;

  localparam [11:0] A_CTRL = 12'h000;
  localparam [11:0] A_PPS_CTRL = 12'h080;
  localparam [11:0] A_PPS_STATUS = 12'h084;
  localparam [11:0] A_START_FRAC = 12'h088;
  localparam [11:0] A_START_LO = 12'h08C;
  localparam [11:0] A_START_HI = 12'h090;
  localparam [11:0] A_PERIOD_FRAC = 12'h094;
  localparam [11:0] A_PERIOD_INT = 12'h098;
  localparam [11:0] A_STEP_FRAC = 12'h09C;
  localparam [11:0] A_STEP_INT = 12'h0A0;
  localparam [11:0] A_WIDTH = 12'h0A4;
  localparam [11:0] A_NEXT_LO = 12'h0A8;
  localparam [11:0] A_NEXT_HI = 12'h0AC;
  localparam [11:0] A_MARK_LO = 12'h0B0;
  localparam [11:0] A_MARK_HI = 12'h0B4;
  localparam [11:0] A_PULSES = 12'h0B8;
  localparam [11:0] A_MISSES = 12'h0BC;
  localparam [11:0] A_MARKS = 12'h0C0;
  localparam [11:0] A_OVERRUNS = 12'h0C4;
  localparam [11:0] A_PPS_IRQ = 12'h0C8;
  localparam [11:0] A_PPS_IRQ_EN = 12'h0CC;

  import "DPI-C" function void pps_model_reset();
  import "DPI-C" function int pps_model_step(
    input longint cycle,
    input int flags,
    input int offset,
    input int data,
    input longint index,
    input longint mark_index,
    input int next_offset,
    input int next_data,
    input int read_offset
  );
  import "DPI-C" function int pps_model_read_data();
  import "DPI-C" function longint pps_model_hand_index();
  import "DPI-C" function int pps_model_hand_width();
  import "DPI-C" function int pps_model_taken(input int word);
  import "DPI-C" function int pps_model_state(input int which);
  import "DPI-C" function longint pps_model_due();

  // clocks: the core at 450.12 MHz, band 0 near 40.92 MHz, or at twice that with bursts
  real core_half = 1.1108;
  real fe_half = 12.219;
  reg clk = 1'b0;
  reg fe_clk = 1'b0;
  reg core_run = 1'b1;
  initial begin
    #0.37;
    forever begin
      #(core_half);
      if (core_run) clk = ~clk;
      else if (clk) clk = 1'b0;
    end
  end
  initial forever #(fe_half) fe_clk = ~fe_clk;

  reg rst_n = 1'b0;
  reg fe_rst_n = 1'b0;

  // register bus
  reg rb_req = 1'b0;
  reg rb_write = 1'b0;
  reg [KG_RB_AW-1:0] rb_addr = '0;
  reg [KG_RB_DW-1:0] rb_wdata = '0;
  reg [3:0] rb_wstrb = 4'hF;
  wire meas_rb_ack;
  wire meas_rb_err;
  wire [KG_RB_DW-1:0] meas_rb_rdata;
  wire fe_rb_ack;
  wire fe_rb_err;
  wire [KG_RB_DW-1:0] fe_rb_rdata;

  // band 0 port
  reg fe_valid = 1'b0;
  reg [KG_CODE_W-1:0] fe_i = '0;
  reg [KG_CODE_W-1:0] fe_q = '0;
  wire [KG_GAIN_W-1:0] fe_gain;
  reg time_mark = 1'b0;
  wire pps_out;

  // core side of the band
  wire fe_out_valid;
  wire [KG_SMP_W-1:0] fe_out_i;
  wire [KG_SMP_W-1:0] fe_out_q;
  wire [KG_FLAG_W-1:0] fe_out_flags;
  wire [KG_CNT_W-1:0] fe_out_count;
  wire band_rst;
  wire [KG_GEN_W-1:0] timeline_gen;
  wire timeline_break;
  wire [KG_FE_EVT_W-1:0] fe_evt;

  // the crossings of the time transfer, in the core clock
  wire pps_hand_valid;
  wire pps_hand_ready;
  wire [IDX_W-1:0] pps_hand_index;
  wire [WIDTH_W-1:0] pps_hand_width;
  wire pps_report_valid;
  wire pps_report_late;
  wire pps_mark_valid;
  wire [IDX_W-1:0] pps_mark_index;
  wire pps_overrun;

  // measurement unit
  reg start_valid = 1'b0;
  reg [KG_CH_W-1:0] start_chan = '0;
  reg [KG_CHGEN_W-1:0] start_gen = '0;
  reg [1:0] start_band = '0;
  wire epoch_valid;
  wire [NB*KG_CNT_W-1:0] epoch_index;
  reg latch_valid = 1'b0;
  reg [KG_CH_W-1:0] latch_chan = '0;
  reg [KG_LATCH_ST_W-1:0] latch_status = '0;
  reg [NB-1:0] latch_band_done = '0;
  wire [KG_CH_W-1:0] stat_rd_chan;
  wire meas_valid;
  wire [KG_REC_W-1:0] meas_rec;
  wire epoch_pulse;
  wire [KG_MEAS_EVT_W-1:0] meas_evt;
  wire time_valid;
  wire [KG_REC_W-1:0] time_rec;
  reg time_ready = 1'b0;
  wire pps_irq;

`ifdef PPS_SCHED
  // schedule level: the testbench is band 0's stream and the FE side of the crossings
  reg sched_valid = 1'b0;
  reg [KG_CNT_W-1:0] sched_count = '0;
  reg sched_rst = 1'b0;
  reg sched_ready = 1'b0;
  reg sched_report = 1'b0;
  reg sched_late = 1'b0;
  reg sched_mark = 1'b0;
  reg [IDX_W-1:0] sched_mark_index = '0;
  reg sched_overrun = 1'b0;
  assign fe_out_valid = sched_valid;
  assign fe_out_count = sched_count;
  assign band_rst = sched_rst;
  assign pps_hand_ready = sched_ready;
  assign pps_report_valid = sched_report;
  assign pps_report_late = sched_late;
  assign pps_mark_valid = sched_mark;
  assign pps_mark_index = sched_mark_index;
  assign pps_overrun = sched_overrun;
  assign pps_out = 1'b0;
`else
  kg_fe_band #(
      .BAND(0)
  ) u_fe (
      .fe_clk(fe_clk),
      .fe_rst_n(fe_rst_n),
      .fe_valid(fe_valid),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .fe_gain(fe_gain),
      .time_mark(time_mark),
      .pps_out(pps_out),
      .clk(clk),
      .rst_n(rst_n),
      .rb_req(1'b0),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(fe_rb_ack),
      .rb_err(fe_rb_err),
      .rb_rdata(fe_rb_rdata),
      .out_valid(fe_out_valid),
      .out_i(fe_out_i),
      .out_q(fe_out_q),
      .out_flags(fe_out_flags),
      .out_count(fe_out_count),
      .band_rst(band_rst),
      .timeline_gen(timeline_gen),
      .timeline_break(timeline_break),
      .pps_hand_valid(pps_hand_valid),
      .pps_hand_ready(pps_hand_ready),
      .pps_hand_index(pps_hand_index),
      .pps_hand_width(pps_hand_width),
      .pps_report_valid(pps_report_valid),
      .pps_report_late(pps_report_late),
      .pps_mark_valid(pps_mark_valid),
      .pps_mark_index(pps_mark_index),
      .pps_overrun(pps_overrun),
      .evt(fe_evt)
  );

`endif

  kg_meas_top #(
      .NB (NB),
      .NCH(NCH)
  ) u_meas (
      .clk(clk),
      .rst_n(rst_n),
      .rb_req(rb_req),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(meas_rb_ack),
      .rb_err(meas_rb_err),
      .rb_rdata(meas_rb_rdata),
      .time_mark(time_mark),
      .band_valid(fe_out_valid),
      .band_count(fe_out_count),
      .band_rst(band_rst),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_gen(start_gen),
      .start_band(start_band),
      .epoch_valid(epoch_valid),
      .epoch_index(epoch_index),
      .latch_valid(latch_valid),
      .latch_chan(latch_chan),
      .latch_status(latch_status),
      .latch_code_phase('0),
      .latch_carr_phase('0),
      .latch_code_rate('0),
      .latch_carr_rate('0),
      .latch_periods('0),
      .latch_band_done(latch_band_done),
      .stat_rd_chan(stat_rd_chan),
      .stat_cn0('0),
      .stat_lock('0),
      .stat_mon('0),
      .meas_valid(meas_valid),
      .meas_rec(meas_rec),
      .epoch_pulse(epoch_pulse),
      .evt(meas_evt),
      .pps_hand_valid(pps_hand_valid),
      .pps_hand_ready(pps_hand_ready),
      .pps_hand_index(pps_hand_index),
      .pps_hand_width(pps_hand_width),
      .pps_report_valid(pps_report_valid),
      .pps_report_late(pps_report_late),
      .pps_mark_valid(pps_mark_valid),
      .pps_mark_index(pps_mark_index),
      .pps_overrun(pps_overrun),
      .time_valid(time_valid),
      .time_rec(time_rec),
      .time_ready(time_ready),
      .pps_irq(pps_irq)
  );

  // results
  longint cycle = 0;
  integer checks = 0;
  integer errors = 0;
  integer max_errors = 1000;
  integer seed = 1;
  logic debug = 1'b0;
  string mode = "pulses";

  task automatic check(input logic ok, input string what);
    checks = checks + 1;
    if (!ok) begin
      errors = errors + 1;
      if (errors <= 40) $display("error at %0t (core cycle %0d): %s", $time, cycle, what);
      // a run that has failed this often ends, so that a broken design cannot run on to the
      // watchdog
      if (errors == max_errors) finish_run();
    end
  endtask

  // counts of the cases the run reached
  integer n_fired = 0, n_late = 0, n_spacing = 0, n_passed = 0, n_timeline = 0, n_marks = 0;
  integer n_records = 0, n_edges = 0, n_time_err = 0, n_epochs = 0, n_write_freeze = 0;
  integer n_refused = 0, n_fe_overruns = 0, n_queue_full = 0, n_write_near = 0;

  // ---------------------------------------------------------------------------------------
  // core side: the register bus, the queue's taker and the model, cycle by cycle

  longint max_cycles = 64'd400000000;
  typedef struct {
    logic write;
    logic [11:0] addr;
    logic [31:0] data;
  } request_t;
  request_t requests[$];
  logic busy = 1'b0;
  request_t current;
  longint request_cycle = 0;
  integer read_value;
  logic [31:0] last_read;
  logic last_read_err;
  logic last_done = 1'b0;
  logic meas_excludes = 1'b0;
  logic last_irq = 1'b0;
  logic irq_before = 1'b0;
  logic irq_known = 1'b0;

  // time_ready: the DMA engine's take, at random or held off
  integer ready_percent = 60;
  logic ready_hold = 1'b0;

  // freezes the model decided, for aiming writes at them
  longint freeze_cycle = -1;
  longint steer_cycles[$];
  longint latch_at = -1;
  longint done_at = -1;
  longint freeze_sample = -1;

  // hand-overs the model made, and the ones seen on the crossing
  longint hand_index_q[$];
  integer hand_width_q[$];

  // epochs at pulses that the model expects
  longint epoch_expect_q[$];
  longint epoch_due_cycle[$];


  logic [31:0] model_rec[16];

  always @(posedge clk) begin
    integer flags;
    integer result;
    longint mark_ts;
    logic take;
    flags = 0;
    if (busy && meas_rb_ack && current.write) flags |= 1;
    if (band_rst) flags |= 2;
    if (fe_out_valid) flags |= 4;
    if (pps_report_valid) flags |= 8;
    if (pps_report_late) flags |= 16;
    if (pps_mark_valid) flags |= 32;
    if (pps_overrun) flags |= 64;
    take = time_valid && time_ready;
    if (debug && (pps_report_valid || pps_mark_valid || pps_irq != last_irq))
      $display("debug cycle %0d: report %b late %b mark %b irq %b time_valid %b", cycle, pps_report_valid,
               pps_report_late, pps_mark_valid, pps_irq, time_valid);
    last_irq = pps_irq;
    if (take) flags |= 128;
    if (meas_excludes) flags |= 256;
    if (busy && current.write && cycle == request_cycle + 1) flags |= 512;

    // the model as it stands after the cycle before: the irq level of this cycle, and a
    // read returns the value of the cycle after its request
    // pps_irq follows the enabled PPS_IRQ bits of the cycle before
    if (rst_n) begin
      if (irq_known)
        check(pps_irq == irq_before, $sformatf("pps_irq %b, model %b (PPS_IRQ %0h)", pps_irq, irq_before,
                                               pps_model_state(7)));
    end else begin
      irq_known = 1'b0;
    end
    // a read returns the value of the cycle after its request
    if (busy && !current.write && cycle == request_cycle + 1) flags |= 1024;
    if (cycle > max_cycles) begin
      check(1'b0, $sformatf("cycle watchdog: %0d core cycles", max_cycles));
      finish_run();
    end

    if (rst_n) begin
      result = pps_model_step(cycle, flags, {20'd0, current.addr}, current.data, {16'd0, fe_out_count},
                              {16'd0, pps_mark_index}, {20'd0, current.addr}, current.data, {20'd0, current.addr});
      irq_before = result[6];
      irq_known = 1'b1;
      if (flags & 1024) read_value = pps_model_read_data();
      if (flags & 1) begin
        check(meas_rb_err == result[0], $sformatf("write 0x%03h of 0x%08h: error %0d, model %0d", current.addr,
                                                   current.data, meas_rb_err, result[0]));
        if (result[0]) n_refused++;
        if (current.addr == A_PERIOD_INT || current.addr == A_STEP_INT || current.addr == A_WIDTH ||
            current.addr == A_PPS_CTRL)
          steer_cycles.push_back(cycle);
        while (steer_cycles.size() > 8) void'(steer_cycles.pop_front());
      end
      if (result[1]) begin
        hand_index_q.push_back(pps_model_hand_index());
        hand_width_q.push_back(pps_model_hand_width());
        freeze_cycle = cycle - 7;
        foreach (steer_cycles[i]) begin
          if (steer_cycles[i] == freeze_cycle) n_write_freeze++;
          if (steer_cycles[i] > freeze_cycle && steer_cycles[i] <= freeze_cycle + 8) n_write_near++;
        end
      end
      if (result[3]) check(1'b0, "a time record was taken that the model has not made");
      if (result[4]) check(1'b0, "a report reached the core with no pulse in flight");
      if (result[5]) begin
        epoch_due_cycle.push_back(cycle + 1);
        epoch_expect_q.push_back({16'd0, fe_out_count});
      end
      if (result[2]) begin
        logic same;
        same = 1'b1;
        for (int w = 0; w < 16; w++) begin
          model_rec[w] = pps_model_taken(w);
          if (time_rec[32*w+:32] !== model_rec[w]) same = 1'b0;
        end
        n_records++;
        check(same, $sformatf("time record %0d: seen %08h %08h %08h %08h %08h %08h %08h %08h, model %08h %08h %08h %08h %08h %08h %08h %08h",
                              n_records, time_rec[31:0], time_rec[63:32], time_rec[95:64], time_rec[127:96],
                              time_rec[159:128], time_rec[191:160], time_rec[223:192], time_rec[255:224],
                              model_rec[0], model_rec[1], model_rec[2], model_rec[3], model_rec[4],
                              model_rec[5], model_rec[6], model_rec[7]));
        if (model_rec[0][5:4] == 0) n_fired++;
        if (model_rec[0][5:4] == 2) n_marks++;
        if (model_rec[0][5:4] == 1) begin
          case (model_rec[0][10:8])
            1: n_spacing++;
            2: n_passed++;
            3: n_timeline++;
            4: n_late++;
            default: ;
          endcase
        end
      end
    end

    // the crossing toward band 0 carries the model's hand-overs in order
    if (rst_n && pps_hand_valid && pps_hand_ready) begin
      if (hand_index_q.size() == 0) check(1'b0, $sformatf("hand-over of %0d that the model did not make", pps_hand_index));
      else begin
        check(pps_hand_index == hand_index_q[0][IDX_W-1:0] && pps_hand_width == hand_width_q[0][WIDTH_W-1:0],
              $sformatf("hand-over %0d width %0d, model %0d width %0d", pps_hand_index, pps_hand_width,
                        hand_index_q[0], hand_width_q[0]));
        void'(hand_index_q.pop_front());
        void'(hand_width_q.pop_front());
      end
    end

`ifndef PPS_SCHED
    // a fired report follows a raised output
    if (rst_n && pps_report_valid && !band_rst) begin
      if (!pps_report_late) begin
        check(fired_q.size() > 0, "a fired report with no edge at pps_out");
        if (fired_q.size() > 0) void'(fired_q.pop_front());
      end
    end
`endif

    if (band_rst) begin
      hand_index_q.delete();
      hand_width_q.delete();
    end

    // pulse epochs: sent in the cycle after the decision, at the pulse's index, and no other
    if (rst_n && epoch_valid && !(epoch_due_cycle.size() > 0 && cycle == epoch_due_cycle[0]))
      check(1'b0, $sformatf("an epoch at %0d that the model did not arm", epoch_index[IDX_W-1:0]));
    if (rst_n && epoch_due_cycle.size() > 0 && cycle == epoch_due_cycle[0]) begin
      check(epoch_valid && epoch_pulse, $sformatf("no epoch at the pulse of %0d", epoch_expect_q.size() ? epoch_expect_q[0] : -1));
      if (epoch_expect_q.size() > 0) begin
        check(epoch_index[IDX_W-1:0] == epoch_expect_q[0][IDX_W-1:0],
              $sformatf("pulse epoch at %0d, expected %0d", epoch_index[IDX_W-1:0], epoch_expect_q[0]));
        void'(epoch_expect_q.pop_front());
      end
      void'(epoch_due_cycle.pop_front());
      n_epochs++;
    end

    if (rst_n && epoch_valid) begin
      latch_at = cycle + 1;
      done_at = cycle + 4;
    end

    // the bus: a request in cycle R is answered in R+2
    if (busy && meas_rb_ack) begin
      if (!current.write) begin
        last_read = meas_rb_rdata;
        last_read_err = meas_rb_err;
        check(!meas_rb_err && meas_rb_rdata == read_value,
              $sformatf("read 0x%03h: 0x%08h err %0d, model 0x%08h", current.addr, meas_rb_rdata, meas_rb_err,
                        read_value));
      end
      busy = 1'b0;
      last_done = 1'b1;
    end

    cycle = cycle + 1;
    #0.1;
    rb_req <= 1'b0;
    latch_valid <= rst_n && cycle == latch_at;
    latch_chan <= '0;
    latch_status <= 3'd1;
    latch_band_done <= {NB{rst_n && cycle == done_at}};
    if (!busy && requests.size() > 0 && rst_n) begin
      current = requests.pop_front();
      busy = 1'b1;
      request_cycle = cycle;
      rb_req <= 1'b1;
      rb_write <= current.write;
      rb_addr <= current.addr;
      rb_wdata <= current.data;
      rb_wstrb <= 4'hF;
    end
    time_ready <= !ready_hold && ($urandom_range(99) < ready_percent);
  end

  // an epoch's collection: one not-latched report of channel 0, whose record must carry the
  // pulse's index and bit 17 of word 3, and the band closes a few cycles later
  longint meas_expect_q[$];
  always @(posedge clk) begin
    if (rst_n && epoch_valid) meas_expect_q.push_back({16'd0, epoch_index[IDX_W-1:0]});
    if (rst_n && meas_valid) begin
      check(meas_expect_q.size() > 0, "a measurement record with no epoch");
      if (meas_expect_q.size() > 0) begin
        check(meas_rec[3:0] == 4'd3 && meas_rec[95:64] == meas_expect_q[0][31:0] &&
              meas_rec[111:96] == meas_expect_q[0][47:32] && meas_rec[113] && !meas_rec[112],
              $sformatf("measurement record at a pulse: words 0, 2, 3 %08h %08h %08h, pulse %0d", meas_rec[31:0],
                        meas_rec[95:64], meas_rec[127:96], meas_expect_q[0]));
        void'(meas_expect_q.pop_front());
      end
    end
  end

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    request_t r;
    r.write = 1'b1;
    r.addr = addr;
    r.data = data;
    requests.push_back(r);
    if (addr == A_CTRL) meas_excludes = data[0] | data[1];
  endtask

  task automatic read_reg(input logic [11:0] addr);
    request_t r;
    r.write = 1'b0;
    r.addr = addr;
    r.data = '0;
    requests.push_back(r);
  endtask

  task automatic drain();
    while (requests.size() > 0 || busy) @(posedge clk);
  endtask

  // the FE side's state that the scenarios set; valid patterns: 0 every cycle, 1 bursts of
  // up to 12 at eight times the clock, 2 random
  integer valid_mode = 0;
  longint fe_next = 0;        // index of the next accepted sample
  logic fe_known = 1'b0;      // fe_next follows the timeline
  logic out_loose = 1'b0;     // the level may differ for this pulse (late or broken)
  longint mark_expect_q[$];
  longint mark_edge_q[$];     // FE edge number of each expected mark
  integer skipped_marks = 0;
  integer close_skips = 0;
  integer mark_gap = 0;
  integer mark_high = 2;
  integer mark_min = 200;
  integer mark_max = 3000;
  logic marks_on = 1'b0;
  longint fired_q[$];

`ifdef PPS_SCHED
  // ---------------------------------------------------------------------------------------
  // schedule level: band 0's stream jumps between the points where the schedule acts, and
  // the testbench answers for the FE side

  logic jumps = 1'b1;
  logic breaks = 1'b0;
  integer late_percent = 0;
  longint sched_next = 0;
  integer spacing_left = 0;
  longint flight_q[$];
  longint report_at = -1;
  integer mark_period = 3000;
  integer n_breaks = 0;
  logic break_pending = 1'b0;

  always @(posedge clk) begin
    longint n;
    longint due;
    // a hand-over that meets a break carries a stale timeline tag, which the FE side drops
    if (rst_n && pps_hand_valid && pps_hand_ready && !band_rst) flight_q.push_back({16'd0, pps_hand_index});
    if (debug && (pps_hand_valid && pps_hand_ready || pps_report_valid || band_rst))
      $display("debug cycle %0d: hand %b %0d, report %b late %b, band_rst %b, model in flight %0d armed %0d", cycle,
               pps_hand_valid && pps_hand_ready, pps_hand_index, pps_report_valid, pps_report_late, band_rst,
               pps_model_state(6), pps_model_state(0));
    #0.1;
    sched_valid <= 1'b0;
    sched_report <= 1'b0;
    sched_late <= 1'b0;
    sched_mark <= 1'b0;
    sched_overrun <= 1'b0;
    sched_rst <= 1'b0;
    sched_ready <= $urandom_range(1);
    if (!rst_n) begin
      flight_q.delete();
      report_at = -1;
      sched_next = 0;
      spacing_left = 4;
    end else if (break_pending) begin
      // a timeline break: one cycle of band_rst, and the count restarts at 0
      sched_rst <= 1'b1;
      break_pending = 1'b0;
      flight_q.delete();
      report_at = -1;
      sched_next = 0;
      spacing_left = 10;
      n_breaks++;
    end else begin
      if (report_at >= 0 && cycle >= report_at) begin
        sched_report <= 1'b1;
        sched_late <= ($urandom_range(99) < late_percent);
        void'(flight_q.pop_front());
        report_at = -1;
      end
      if (spacing_left > 0) begin
        spacing_left--;
      end else begin
        sched_valid <= 1'b1;
        sched_count <= sched_next[IDX_W-1:0];
        spacing_left = 10;
        if (flight_q.size() > 0 && report_at < 0 && ahead(sched_next, flight_q[0]) >= 0)
          report_at = cycle + 3 + $urandom_range(40);
        n = sched_next + 1;
        if (jumps && flight_q.size() > 0) begin
          if (ahead(flight_q[0], n) > 12) n = flight_q[0] - $urandom_range(6, 1);
        end else if (jumps && pps_model_state(0) && !pps_model_state(8) && !pps_model_state(6)) begin
          due = pps_model_due();
          if (ahead(due - 2048, n) > 40) n = due - 2048 - $urandom_range(12, 1);
        end else if (jumps && !pps_model_state(0)) begin
          n = n + $urandom_range(50);
        end
        sched_next = n & 64'hFFFF_FFFF_FFFF;
      end
      if (mark_period > 0 && $urandom_range(mark_period) == 0) begin
        sched_mark <= 1'b1;
        sched_mark_index <= sched_next[IDX_W-1:0] - $urandom_range(5);
      end
      if (mark_period > 0 && $urandom_range(mark_period * 8) == 0) sched_overrun <= 1'b1;
    end
  end

  // a break now and then between a freeze and its report, and while a hand-over waits
  always @(posedge clk) begin
    if (breaks && rst_n && pps_hand_valid && !pps_hand_ready && $urandom_range(40) == 0) break_pending = 1'b1;
    if (breaks && rst_n && pps_hand_valid && pps_hand_ready && $urandom_range(30) == 0) begin
      fork
        begin
          repeat ($urandom_range(200, 1)) @(posedge clk);
          break_pending = 1'b1;
        end
      join_none
    end
  end

  // the exact 2 s runs: every time record into a log for the rational check
  integer rational_fd = 0;
  always @(posedge clk) begin
    if (rational_fd != 0 && time_valid && time_ready)
      $fdisplay(rational_fd, "R %08h %08h %08h %08h %08h %08h %08h", time_rec[31:0], time_rec[63:32],
                time_rec[95:64], time_rec[127:96], time_rec[159:128], time_rec[191:160], time_rec[223:192]);
  end
`else
  // ---------------------------------------------------------------------------------------
  // FE side: samples, time marks and the expected pulse output

  // valid patterns: 0 every cycle, 1 bursts of up to 12 at twice the clock, 2 random
  integer burst_left = 0;
  integer burst_gap = 0;
  logic mark_level = 1'b0;

  integer edges_high = 0;     // rising edges with both resets high
  longint pulse_i[$];         // pulses the FE side holds or will hold
  integer pulse_w[$];
  logic out_expect = 1'b0;
  longint out_end = 0;        // the index whose acceptance ends the pulse
  logic mark_prev = 1'b0;
  longint fe_edge = 0;

  // the pulses that reach the FE side, from the core's crossing
  always @(posedge clk) begin
    if (rst_n && pps_hand_valid && pps_hand_ready) begin
      if (debug) $display("debug %0t: hand-over %0d width %0d, fe_rst_n %b, FE next %0d", $time, pps_hand_index,
                          pps_hand_width, fe_rst_n, fe_next);
      pulse_i.push_back({16'd0, pps_hand_index});
      pulse_w.push_back({6'd0, pps_hand_width});
    end
  end

  always @(posedge fe_clk) begin
    logic accepted;
    logic both;
    logic sync_in;
    fe_edge++;
    both = fe_rst_n && rst_n;
    if (!both) begin
      edges_high = 0;
      out_expect = 1'b0;
      out_loose = 1'b0;
      pulse_i.delete();
      pulse_w.delete();
      mark_prev = 1'b0;
    end else if (edges_high < 8) begin
      edges_high++;
    end
    accepted = both && edges_high >= 4 && fe_valid;
    sync_in = time_mark;

    // a mark: the first stage samples high after low; its timestamp is the next index
    if (both && edges_high >= 4 && sync_in && !mark_prev && fe_known) begin
      mark_expect_q.push_back(fe_next);
      mark_edge_q.push_back(fe_edge);
    end
    if (both && edges_high >= 4) mark_prev = sync_in;

    if (accepted) begin
      if (fe_known) begin
        if (out_expect && fe_next == out_end) out_expect = 1'b0;
        while (pulse_i.size() > 0 && $signed(pulse_i[0][IDX_W-1:0] - fe_next[IDX_W-1:0]) < 0) begin
          // passed before it arrived: the FE side reports it late
          void'(pulse_i.pop_front());
          void'(pulse_w.pop_front());
        end
        if (pulse_i.size() > 0 && pulse_i[0][IDX_W-1:0] == fe_next[IDX_W-1:0]) begin
          out_expect = 1'b1;
          out_end = fe_next + pulse_w[0];
          void'(pulse_i.pop_front());
          void'(pulse_w.pop_front());
        end
      end
      fe_next++;
    end

  end

  // either reset clears the FE side at once
  always @(negedge rst_n or negedge fe_rst_n) begin
    edges_high = 0;
    out_expect = 1'b0;
    pulse_i.delete();
    pulse_w.delete();
    mark_prev = 1'b0;
  end

  // the level after each edge, seen half a cycle later
  always @(negedge fe_clk) begin
    if (fe_known && !out_loose && fe_rst_n && rst_n)
      check(pps_out === out_expect, $sformatf("pps_out %b after FE edge %0d, expected %b (next index %0d)", pps_out,
                                              fe_edge, out_expect, fe_next));
    if (!(fe_rst_n && rst_n)) check(pps_out === 1'b0, "pps_out high in reset");
  end

  // pps_out rises: the FE side fired the pulse
  always @(posedge pps_out) begin
    n_edges++;
    fired_q.push_back(fe_next - 1);
  end

  // marks at the core: each one names an expected timestamp; those skipped were dropped
  always @(posedge clk) begin
    if (rst_n && pps_mark_valid) begin
      integer skipped;
      skipped = 0;
      while (mark_expect_q.size() > 1 && mark_expect_q[0][IDX_W-1:0] != pps_mark_index) begin
        if (mark_edge_q.size() > 1 && mark_edge_q[1] - mark_edge_q[0] <= 6) close_skips++;
        void'(mark_expect_q.pop_front());
        void'(mark_edge_q.pop_front());
        skipped++;
      end
      check(mark_expect_q.size() > 0 && mark_expect_q[0][IDX_W-1:0] == pps_mark_index,
            $sformatf("mark at %0d, expected %0d", pps_mark_index, mark_expect_q.size() ? mark_expect_q[0] : -1));
      if (mark_expect_q.size() > 0) begin
        void'(mark_expect_q.pop_front());
        void'(mark_edge_q.pop_front());
      end
      skipped_marks += skipped;
    end
    if (rst_n && pps_overrun) n_fe_overruns++;
  end

  // the port: samples and marks change half a cycle before the edge that takes them
  always @(negedge fe_clk) begin
    logic v;
    case (valid_mode)
      0: v = 1'b1;
      1: begin
        if (burst_left > 0) begin
          v = 1'b1;
          burst_left--;
        end else if (burst_gap > 0) begin
          v = 1'b0;
          burst_gap--;
        end else begin
          burst_left = $urandom_range(12, 1);
          burst_gap = 7 * burst_left;
          v = 1'b1;
          burst_left--;
        end
      end
      default: v = $urandom_range(99) < 45;
    endcase
    fe_valid <= v;
    fe_i <= $urandom;
    fe_q <= $urandom;
    if (marks_on) begin
      if (mark_gap > 0) mark_gap--;
      else begin
        mark_level = ~mark_level;
        mark_gap = mark_level ? 1 + $urandom_range(mark_high) : $urandom_range(mark_max, mark_min);
      end
    end else if (mark_gap == 0) begin
      mark_level = 1'b0;
    end
    time_mark <= mark_level;
  end

`endif

  // ---------------------------------------------------------------------------------------
  // scenario steps

  task automatic wait_core(input longint n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_fe(input longint n);
    repeat (n) @(posedge fe_clk);
  endtask

  // both resets low for a while, then released apart, the FE side first
  task automatic power_on();
    rst_n = 1'b0;
    fe_rst_n = 1'b0;
    pps_model_reset();
    wait_fe(4);
    #3.3 fe_rst_n = 1'b1;
    wait_fe(2);
    #5.1 rst_n = 1'b1;
    fe_next = 0;
    fe_known = 1'b1;
    wait_core(4);
  endtask

  // the core's band 0 count: waits until sample index is delivered
  task automatic wait_sample(input longint index);
    while (!(fe_out_valid && fe_out_count == index[IDX_W-1:0])) @(posedge clk);
    @(posedge clk);
  endtask

  // a - b on the 48-bit timeline, as two's complement
  function automatic longint ahead(input longint a, input longint b);
    logic [IDX_W-1:0] d;
    d = a[IDX_W-1:0] - b[IDX_W-1:0];
    return d[IDX_W-1] ? longint'({16'hFFFF, d}) : longint'({16'h0, d});
  endfunction

  // until the count reaches index, or the schedule is disarmed
  task automatic wait_past(input longint index);
    while (pps_model_state(0) && !(fe_out_valid && ahead(core_count(), index) >= 0)) @(posedge clk);
    @(posedge clk);
  endtask

  // the core count now
  function automatic longint core_count();
    return {16'd0, fe_out_count};
  endfunction

  logic pulse_epoch_on = 1'b0;
  logic [31:0] period_int = 40920000;
  logic [31:0] width_now = 4092000;

  // period and width in an order the refusal rules accept
  task automatic set_period_width(input logic [25:0] p, input logic [31:0] pf, input logic [25:0] w);
    if (w < period_int) begin
      write_reg(A_WIDTH, w);
      write_reg(A_PERIOD_FRAC, pf);
      write_reg(A_PERIOD_INT, p);
    end else begin
      write_reg(A_PERIOD_FRAC, pf);
      write_reg(A_PERIOD_INT, p);
      write_reg(A_WIDTH, w);
    end
    period_int = p;
    width_now = w;
    drain();
  endtask

  task automatic arm_at(input longint start, input logic [31:0] frac);
    write_reg(A_START_FRAC, frac);
    write_reg(A_START_LO, start[31:0]);
    write_reg(A_START_HI, {16'd0, start[47:32]});
    write_reg(A_PPS_CTRL, {29'd0, pulse_epoch_on, 2'b01});
    drain();
  endtask

  function automatic logic [31:0] step_word(input longint step);
    return step[26:0];
  endfunction

  // waits for the next pulse's freeze, then aims a write near it
  task automatic aimed_write(input logic [11:0] addr, input logic [31:0] data, input integer offset);
    longint due;
    due = pps_model_due();
    if (!pps_model_state(0) || ahead(due - 2049, core_count()) <= 2) begin
      write_reg(addr, data);
      drain();
      return;
    end
    // the request goes in two cycles before the answer; the freeze sample follows the one
    // before it by about eleven cycles
    wait_past(due - 2049);
    wait_core(11 - 2 - 3 + offset);
    write_reg(addr, data);
    drain();
  endtask

  logic [11:0] reg_list[$] = '{A_PPS_CTRL, A_PPS_STATUS, A_START_FRAC, A_START_LO, A_START_HI, A_PERIOD_FRAC,
                               A_PERIOD_INT, A_STEP_FRAC, A_STEP_INT, A_WIDTH, A_NEXT_LO, A_NEXT_HI,
                               A_MARK_LO, A_MARK_HI, A_PULSES, A_MISSES, A_MARKS, A_OVERRUNS, A_PPS_IRQ,
                               A_PPS_IRQ_EN};

  // the registers and counters against the model
  task automatic compare_registers();
    drain();
    wait_core(20);
    foreach (reg_list[i]) read_reg(reg_list[i]);
    drain();
  endtask

  // the random pulse run: segments of random periods, widths and steering
  task automatic run_pulses(input integer pulses);
    integer done;
    done = 0;
    write_reg(A_PPS_IRQ_EN, 32'h7);
    while (n_fired < pulses) begin
      logic [25:0] p;
      logic [31:0] pf;
      logic [25:0] w;
      integer count;
      longint lead;
      integer pick;
      p = 8192 + $urandom_range(3000);
      pf = $urandom;
      pick = $urandom_range(9);
      if (pick < 3) w = p - 1 - $urandom_range(2);
      else if (pick < 5) w = 1 + $urandom_range(3);
      else w = $urandom_range(p - 1, 1);
      if (w >= p) w = p - 1;
      if (pps_model_state(0)) begin
        write_reg(A_PPS_CTRL, 32'h2);
        drain();
        wait_core(20);
      end
      set_period_width(p, pf, w);
      // refused values now and then
      if ($urandom_range(3) == 0) begin
        write_reg(A_PERIOD_INT, w);
        write_reg(A_WIDTH, p);
        write_reg(A_PERIOD_INT, 8191);
        write_reg(A_PPS_CTRL, 32'h3);
        drain();
      end
      pulse_epoch_on = $urandom_range(3) == 0;
      write_reg(A_PPS_CTRL, {29'd0, pulse_epoch_on, 2'b00});
      drain();
      // arm ahead, or in the past: near it, or far
      pick = $urandom_range(19);
      if (pick == 0) lead = -$urandom_range(60000, 30000);
      else if (pick == 1) lead = -$urandom_range(3000, 100);
      else if (pick == 2) lead = 2048 + $urandom_range(20);
      else lead = 2100 + $urandom_range(12000);
      arm_at(core_count() + lead, $urandom);
      count = 2 + $urandom_range(12);
      for (int k = 0; k < count && pps_model_state(0); k++) begin
        pick = $urandom_range(9);
        if (pick == 0) begin
          // a step of almost a period either way
          longint s;
          s = $urandom_range(p - 1, 1);
          if ($urandom_range(1)) s = -s;
          write_reg(A_STEP_FRAC, $urandom);
          aimed_write(A_STEP_INT, step_word(s), $urandom_range(11) - 3);
        end else if (pick == 1) begin
          logic [25:0] p2;
          p2 = (w + 1 > 8192 ? w + 1 : 8192) + $urandom_range(2000);
          write_reg(A_PERIOD_FRAC, $urandom);
          p2 = (width_now + 1 > 8192 ? width_now + 1 : 8192) + $urandom_range(2000);
          aimed_write(A_PERIOD_INT, p2, $urandom_range(11) - 3);
          period_int = p2;
        end else if (pick == 2) begin
          logic [25:0] w2;
          w2 = $urandom_range(period_int - 1, 1);
          aimed_write(A_WIDTH, w2, $urandom_range(11) - 3);
          width_now = w2;
        end else if (pick == 3) begin
          aimed_write(A_PPS_CTRL, 32'h2, $urandom_range(11) - 3);
        end
        if (pps_model_state(0)) wait_past(pps_model_due() - 2040);
      end
      // let the last pulse fire
      for (longint c = 0; c < 11 * (2048 + width_now + 300); c++) begin
        @(posedge clk);
        if (!pps_model_state(6) && !pps_model_state(8) && c > 11 * 300) break;
      end
      if ($urandom_range(4) == 0) compare_registers();
    end
  endtask

  // time marks with the FE side delivering every cycle, in bursts and at random
  task automatic run_marks(input integer seconds_of_marks);
    marks_on = 1'b1;
    mark_min = 20;
    mark_max = 400;
    wait_fe(seconds_of_marks);
    marks_on = 1'b0;
    wait_fe(100);
    // marks four cycles apart, the closest the input allows, for overruns
    marks_on = 1'b1;
    mark_min = 1;
    mark_max = 1;
    mark_high = 0;
    wait_fe(seconds_of_marks / 4);
    marks_on = 1'b0;
    mark_high = 2;
    wait_fe(200);
  endtask

  // the queue held full: a freeze that finds no entry, marks that find none
  task automatic run_queue();
    set_period_width(8192, 32'h1234_5678, 100);
    write_reg(A_PPS_IRQ_EN, 32'h7);
    ready_hold = 1'b1;
    arm_at(core_count() + 2500, 32'h0);
    // four pulses fill the queue; the fifth freeze disarms
    for (int k = 0; k < 6 && pps_model_state(0); k++) wait_past(pps_model_due() - 2040);
    wait_core(11 * 3000);
    check(!pps_model_state(0), "the schedule still armed with the queue full");
    marks_on = 1'b1;
    mark_min = 200;
    mark_max = 400;
    wait_fe(3000);
    marks_on = 1'b0;
    wait_fe(100);
    compare_registers();
    ready_hold = 1'b0;
    wait_core(400);
    compare_registers();
    // again, with a mark arriving next to the freeze that takes the last entry
    ready_hold = 1'b1;
    arm_at(core_count() + 2500, 32'h0);
    marks_on = 1'b1;
    mark_min = 100;
    mark_max = 900;
    for (int k = 0; k < 6 && pps_model_state(0); k++) wait_past(pps_model_due() - 2040);
    marks_on = 1'b0;
    wait_core(11 * 3000);
    compare_registers();
    ready_hold = 1'b0;
    wait_core(400);
  endtask

  // each reset alone, in mid-pulse, with a hand-over or a report in flight; an access in
  // the first cycle after the release
  task automatic reset_case(input integer which, input integer when);
    set_period_width(8192 + $urandom_range(500), $urandom, 2000);
    arm_at(core_count() + 2100 + $urandom_range(3000), $urandom);
    case (when)
      0: begin  // a hand-over crossing: just after the freeze
        wait_past(pps_model_due() - 2048);
        wait_core(8 + $urandom_range(6));
      end
      1: begin  // in mid-pulse
        wait_past(pps_model_due() - 2048);
        wait_fe(2048 + $urandom_range(1900));
      end
      default: begin  // a report crossing: just after the edge
        wait_past(pps_model_due() - 2048);
        while (!pps_out) @(posedge fe_clk);
        wait_fe($urandom_range(2));
      end
    endcase
    #($urandom_range(1000) * 0.01);
    if (debug) $display("debug %0t: reset %0d at %0d, FE next %0d, pps_out %b", $time, which, when, fe_next, pps_out);
    if (which == 0) begin
      fe_rst_n = 1'b0;
      wait_fe(6);
      #($urandom_range(1000) * 0.01);
      fe_rst_n = 1'b1;
      fe_next = 0;
      fe_known = 1'b1;
      // the first cycle after the core sees the release
      @(posedge clk);
      @(posedge clk);
      read_reg(A_PPS_STATUS);
      drain();
      wait_core(50);
      check(!pps_model_state(0), "armed after a band 0 reset");
    end else begin
      rst_n = 1'b0;
      pps_model_reset();
      period_int = 40920000;
      width_now = 4092000;
      meas_excludes = 1'b0;
      hand_index_q.delete();
      hand_width_q.delete();
      epoch_expect_q.delete();
      epoch_due_cycle.delete();
      fired_q.delete();
      mark_expect_q.delete();
      mark_edge_q.delete();
      wait_core(5);
      #($urandom_range(100) * 0.01);
      rst_n = 1'b1;
      fe_next = 0;
      fe_known = 1'b1;
      // a request valid in the first cycle after the release
      read_reg(A_PPS_STATUS);
      drain();
    end
    compare_registers();
  endtask

  // a timeline break between a freeze and its edge: the core clock stops until the FE
  // writer's drops pass the marker's count
  task automatic settle();
    for (int c = 0; c < 20000 && (pps_model_state(1) != 0 || busy || requests.size() > 0); c++) @(posedge clk);
    wait_core(20);
  endtask

  task automatic break_case();
    integer timeline_before;
    integer edges_before;
    timeline_before = n_timeline;
    edges_before = n_edges;
    set_period_width(8192, 0, 100);
    arm_at(core_count() + 2500, 0);
    wait_past(pps_model_due() - 2048 - 6);
    fe_known = 1'b0;
    out_loose = 1'b1;
    core_run = 1'b0;
    wait_fe(4300);
    core_run = 1'b1;
    wait_core(11 * 5000);
    check(!pps_model_state(0), "armed after a timeline break");
    settle();
    check(n_timeline == timeline_before + 1 && n_edges == edges_before,
          $sformatf("a break between a freeze and its edge: %0d timeline records, %0d edges", n_timeline - timeline_before,
                    n_edges - edges_before));
    // a band 0 reset puts the FE index back in step
    fe_rst_n = 1'b0;
    wait_fe(6);
    fe_rst_n = 1'b1;
    fe_next = 0;
    fe_known = 1'b1;
    out_loose = 1'b0;
    wait_core(200);
    compare_registers();
  endtask

  // a pulse reported late: the core lags the FE side by more than a block when it freezes
  task automatic late_case();
    integer late_before;
    late_before = n_late;
    set_period_width(8192, 0, 100);
    arm_at(core_count() + 6000, 0);
    wait_past(pps_model_due() - 2600);
    out_loose = 1'b1;
    core_run = 1'b0;
    wait_fe(2800);
    core_run = 1'b1;
    wait_core(11 * 9000);
    out_loose = 1'b0;
    write_reg(A_PPS_CTRL, 32'h2);
    drain();
    settle();
    check(n_late == late_before + 1, $sformatf("%0d late records after a lag of a block", n_late - late_before));
    compare_registers();
  endtask

`ifdef PPS_SCHED
  // 2 s of timeline at three periods (the smallest, 1 s and the largest, each with a random
  // fraction), every record logged for the check in exact rational arithmetic
  task automatic run_rational();
    string name;
    logic [25:0] periods[3] = '{26'd8192, 26'd40920000, 26'h3FF_FFFF};
    if (!$value$plusargs("rational=%s", name)) name = "rational.txt";
    rational_fd = $fopen(name, "w");
    mark_period = 0;
    for (int k = 0; k < 3; k++) begin
      logic [31:0] pf;
      logic [31:0] sf;
      longint start;
      pf = $urandom;
      sf = $urandom;
      if (pps_model_state(0)) write_reg(A_PPS_CTRL, 32'h2);
      set_period_width(periods[k], pf, 26'd1000);
      start = core_count() + 10000;
      drain();
      $fdisplay(rational_fd, "S %0d %08h %0d %08h", start, sf, periods[k], pf);
      arm_at(start, sf);
      while (pps_model_state(0) && ahead(pps_model_due(), start + 81840000 + periods[k] / 2) <= 0) @(posedge clk);
      write_reg(A_PPS_CTRL, 32'h2);
      drain();
      while (pps_model_state(6) || pps_model_state(8)) @(posedge clk);
      wait_core(200);
    end
    $fclose(rational_fd);
    rational_fd = 0;
  endtask

  // pulses across the 48-bit wrap, then an arm far in the past
  task automatic run_wrap();
    integer misses_before;
    mark_period = 0;
    sched_next = 64'hFFFF_FFFD_0000;
    wait_core(100);
    set_period_width(26'd9000, 32'h9E37_79B9, 26'd500);
    arm_at(64'hFFFF_FFFE_0000, 32'h7F4A_7C15);
    while (pps_model_state(0) && !(core_count() < 64'h1_0000_0000 && core_count() > 64'd200000)) @(posedge clk);
    check(pps_model_state(0) && n_passed == 0 && n_spacing == 0 && pps_model_state(3) == 0,
          $sformatf("misses across the wrap: passed %0d, spacing %0d", n_passed, n_spacing));
    check(n_fired > 15, $sformatf("%0d pulses fired across the wrap", n_fired));
    write_reg(A_PPS_CTRL, 32'h2);
    drain();
    wait_core(2000);
    // far in the past: one miss, then the disarm with TIME_ERR
    misses_before = pps_model_state(3);
    write_reg(A_PPS_IRQ, 32'h7);
    arm_at(64'hFFFF_FFFF_0000, 32'h0);
    wait_core(400);
    check(!pps_model_state(0) && pps_model_state(3) == misses_before + 1 && (pps_model_state(7) & 4),
          "an arm far in the past: one miss, a disarm and TIME_ERR");
    compare_registers();
  endtask
`endif

  task automatic finish_run();
    $display("tb_pps %s: fired %0d, late %0d, spacing %0d, passed %0d, timeline %0d, marks %0d, records %0d",
             mode, n_fired, n_late, n_spacing, n_passed, n_timeline, n_marks, n_records);
    $display("tb_pps %s: edges %0d, epochs %0d, writes in a freeze cycle %0d, in cycles d+1 to d+8 %0d, refused %0d",
             mode, n_edges, n_epochs, n_write_freeze, n_write_near, n_refused);
    $display("tb_pps %s: marks dropped at the FE side %0d (counted %0d, %0d of them close), core cycles %0d",
             mode, skipped_marks, n_fe_overruns, close_skips, cycle);
    $display("tb_pps: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("tb_pps failed");
    $finish;
  endtask

  initial begin
    integer pulses;
    if ($value$plusargs("max_cycles=%d", max_cycles)) ;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    debug = $test$plusargs("debug");
    void'($urandom(seed));
    if (!$value$plusargs("mode=%s", mode)) mode = "pulses";
    if (!$value$plusargs("pulses=%d", pulses)) pulses = 1000;
    if (mode == "burst") begin
      fe_half = 1.53 + 0.01 * $urandom_range(10);
      valid_mode = 1;
    end else if (mode == "sparse") begin
      fe_half = 10.0 + 0.01 * $urandom_range(40);
      valid_mode = 2;
    end else begin
      fe_half = 12.15 + 0.001 * $urandom_range(150);
    end
    power_on();
    start_valid <= 1'b1;
    @(posedge clk);
    #0.1 start_valid <= 1'b0;
    wait_core(200);
    if (mode == "pulses") begin
      run_pulses(pulses);
    end else if (mode == "marks" || mode == "burst" || mode == "sparse") begin
      run_marks(mode == "marks" ? 60000 : 30000);
      set_period_width(9000, 32'h8000_0000, 50);
      write_reg(A_PPS_IRQ_EN, 32'h7);
      arm_at(core_count() + 3000, 32'h4000_0000);
      marks_on = 1'b1;
      mark_min = 300;
      mark_max = 2000;
      for (int k = 0; k < 8 && pps_model_state(0); k++) wait_past(pps_model_due() - 2040);
      marks_on = 1'b0;
      wait_core(11 * 3000);
`ifdef PPS_SCHED
    end else if (mode == "sched") begin
      breaks = 1'b1;
      late_percent = 5;
      run_pulses(pulses);
    end else if (mode == "rational") begin
      run_rational();
    end else if (mode == "wrap") begin
      run_wrap();
`else
    end else if (mode == "queue") begin
      run_queue();
    end else if (mode == "resets") begin
      for (int which = 0; which < 2; which++)
        for (int when = 0; when < 3; when++) reset_case(which, when);
      break_case();
      late_case();
`endif
    end else begin
      check(1'b0, {"unknown mode ", mode});
    end
    compare_registers();
    wait_core(100);
    check(hand_index_q.size() == 0, $sformatf("%0d hand-overs of the model never crossed", hand_index_q.size()));
    check(skipped_marks == n_fe_overruns, "dropped marks differ from the FE side's overrun count");
    if (mode == "pulses") check(n_fired >= pulses, $sformatf("%0d pulses fired, %0d asked", n_fired, pulses));
    finish_run();
  end

endmodule
