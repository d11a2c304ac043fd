module kg_meas_top (
    clk,
    rst_n,
    rb_req,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_ack,
    rb_err,
    rb_rdata,
    time_mark,
    band_valid,
    band_count,
    band_rst,
    start_valid,
    start_chan,
    start_gen,
    start_band,
    epoch_valid,
    epoch_index,
    latch_valid,
    latch_chan,
    latch_status,
    latch_code_phase,
    latch_carr_phase,
    latch_code_rate,
    latch_carr_rate,
    latch_periods,
    latch_band_done,
    stat_rd_chan,
    stat_cn0,
    stat_lock,
    stat_mon,
    meas_valid,
    meas_rec,
    epoch_pulse,
    evt,
    pps_hand_valid,
    pps_hand_ready,
    pps_hand_index,
    pps_hand_width,
    pps_report_valid,
    pps_report_late,
    pps_mark_valid,
    pps_mark_index,
    pps_overrun,
    time_valid,
    time_ready,
    time_rec,
    pps_irq
);

  `include "kg_defs.vh"

  parameter integer NB = 2;
  parameter integer NCH = 64;

  localparam [11:0] A_CTRL = 12'h000;
  localparam [11:0] A_PERIOD = 12'h004;
  localparam [11:0] A_EPOCH_COUNT = 12'h008;
  localparam [11:0] A_REFUSED = 12'h00C;
  localparam [11:0] A_STATUS = 12'h010;
  localparam [11:0] A_TM_COUNT = 12'h014;
  localparam [11:0] A_LATE = 12'h018;
  localparam [11:0] A_TIMEOUT = 12'h01C;
  localparam [11:0] A_TM_BASE = 12'h020;
  localparam [11:0] A_EPOCH_BASE = 12'h040;
  localparam [11:0] A_TIMEOUTS = 12'h060;
  localparam [11:0] A_NEXT_HI = 12'h0AC;
  localparam [11:0] A_MARK_HI = 12'h0B4;
  localparam [31:0] PERIOD_MIN = 32'd8192;
  localparam [31:0] PERIOD_RESET = 32'd4092000;
  localparam [31:0] TIMEOUT_MIN = 32'h0002_0000;
  localparam [31:0] TIMEOUT_RESET = 32'h0200_0000;
  localparam integer TABLE_W = 2 + KG_CHGEN_W;
  localparam integer CHAN_AW = (NCH > 1) ? $clog2(NCH) : 1;
  localparam [2:0] BANDS = NB[2:0];

  input wire clk;
  input wire rst_n;
  input wire rb_req;
  input wire rb_write;
  input wire [KG_RB_AW-1:0] rb_addr;
  input wire [KG_RB_DW-1:0] rb_wdata;
  input wire [3:0] rb_wstrb;
  output reg rb_ack;
  output reg rb_err;
  output reg [KG_RB_DW-1:0] rb_rdata;
  input wire time_mark;
  input wire [NB-1:0] band_valid;
  input wire [NB*KG_CNT_W-1:0] band_count;
  input wire [NB-1:0] band_rst;
  input wire start_valid;
  input wire [KG_CH_W-1:0] start_chan;
  input wire [KG_CHGEN_W-1:0] start_gen;
  input wire [1:0] start_band;
  output wire epoch_valid;
  output wire [NB*KG_CNT_W-1:0] epoch_index;
  input wire latch_valid;
  input wire [KG_CH_W-1:0] latch_chan;
  input wire [KG_LATCH_ST_W-1:0] latch_status;
  input wire [KG_CPH_W-1:0] latch_code_phase;
  input wire [2*KG_NCO_W-1:0] latch_carr_phase;
  input wire [KG_NCO_W-1:0] latch_code_rate;
  input wire [KG_NCO_W-1:0] latch_carr_rate;
  input wire [31:0] latch_periods;
  input wire [NB-1:0] latch_band_done;
  output wire [KG_CH_W-1:0] stat_rd_chan;
  input wire [KG_CN0_W-1:0] stat_cn0;
  input wire [KG_LOCK_W-1:0] stat_lock;
  input wire [KG_MON_STAT_W-1:0] stat_mon;
  output reg meas_valid;
  output reg [KG_REC_W-1:0] meas_rec;
  output wire epoch_pulse;
  output reg [KG_MEAS_EVT_W-1:0] evt;
  output wire pps_hand_valid;
  input wire pps_hand_ready;
  output wire [KG_CNT_W-1:0] pps_hand_index;
  output wire [KG_PPS_WIDTH_W-1:0] pps_hand_width;
  input wire pps_report_valid;
  input wire pps_report_late;
  input wire pps_mark_valid;
  input wire [KG_CNT_W-1:0] pps_mark_index;
  input wire pps_overrun;
  output wire time_valid;
  input wire time_ready;
  output wire [KG_REC_W-1:0] time_rec;
  output wire pps_irq;

  // registers
  reg [2:0] ctrl;
  reg [31:0] period;
  reg [31:0] timeout;
  reg [31:0] epoch_count;
  reg [31:0] refused_count;
  reg [31:0] mark_count;
  reg [31:0] late_count;
  reg [31:0] timeout_count;
  reg [15:0] high_latch;
  reg periodic_arm;

  // collection state
  reg collecting;
  reg [NB-1:0] bands_done;
  reg [NB-1:0] held;
  reg [31:0] timer;

  wire epoch_accept;
  wire [1:0] epoch_refused;
  wire [NB*KG_CNT_W-1:0] epoch_index_q;
  wire epoch_by_mark;
  wire mark_event;
  wire [NB*KG_CNT_W-1:0] mark_index;
  wire busy = collecting || (held != {NB{1'b0}});
  wire epoch_by_pulse;
  wire pulse_epoch;
  wire pulse_epoch_arm;
  wire [KG_CNT_W-1:0] pulse_epoch_at;

  kg_meas_epoch #(
      .NB(NB)
  ) u_epoch (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .period(period),
      .periodic_arm(periodic_arm),
      .time_mark(time_mark),
      .band_valid(band_valid),
      .band_count(band_count),
      .band_rst(band_rst),
      .busy(busy),
      .epoch_accept(epoch_accept),
      .epoch_refused(epoch_refused),
      .epoch_index(epoch_index_q),
      .epoch_by_mark(epoch_by_mark),
      .mark_event(mark_event),
      .mark_index(mark_index),
      .pulse_epoch(pulse_epoch),
      .pulse_arm(pulse_epoch_arm),
      .pulse_at(pulse_epoch_at),
      .epoch_by_pulse(epoch_by_pulse)
  );

  assign epoch_valid = epoch_accept;
  assign epoch_index = epoch_index_q;
  assign epoch_pulse = epoch_accept;

  // fields of the epoch in collection, taken over when the collection opens
  reg [NB*KG_CNT_W-1:0] cur_index;
  reg cur_by_mark;
  reg cur_by_pulse;

  // register access, answered two cycles after the request
  reg req_q;
  reg write_q;
  reg [11:0] addr_q;
  reg [31:0] wdata_q;
  reg strobe_ok_q;

  wire [1:0] index_band = addr_q[4:3];
  wire band_ok = ({1'b0, index_band} < BANDS);
  wire index_second = (NB > 1) && index_band[0];
  wire [KG_CNT_W-1:0] mark_at = mark_index[index_second*KG_CNT_W+:KG_CNT_W];
  wire [KG_CNT_W-1:0] epoch_at = cur_index[index_second*KG_CNT_W+:KG_CNT_W];
  wire is_mark = (addr_q[11:5] == A_TM_BASE[11:5]) && (addr_q[1:0] == 2'b00) && band_ok;
  wire is_epoch = (addr_q[11:5] == A_EPOCH_BASE[11:5]) && (addr_q[1:0] == 2'b00) && band_ok;
  wire is_pps_high = (addr_q == A_NEXT_HI) || (addr_q == A_MARK_HI);

  // pulse schedule registers
  wire pps_hit;
  wire [31:0] pps_read_value;
  wire pps_write_ok;
  wire pps_latch_load;
  wire [KG_CNT_W-33:0] pps_latch_value;
  wire pps_arm;
  wire pps_disarm;
  wire [KG_PPS_TIME_W-1:0] pps_start;
  wire [KG_PPS_PERIOD_W+KG_PPS_FRAC_W-1:0] pps_period;
  wire [KG_PPS_STEP_W+KG_PPS_FRAC_W-1:0] pps_step;
  wire pps_step_write;
  wire [KG_PPS_WIDTH_W-1:0] pps_width;
  wire pps_armed;
  wire pps_in_flight;
  wire pps_step_pending;
  wire [KG_PPS_QUEUE_W-1:0] pps_queue_used;
  wire [KG_CNT_W-1:0] pps_next;
  wire pps_entry_free;
  wire pps_eval_valid;
  wire pps_eval_reserve;
  wire pps_flight_valid;
  wire [KG_TIME_ENTRY_W-1:0] pps_eval_rec;
  wire [KG_TIME_ENTRY_W-1:0] pps_flight_rec;
  wire pps_time_err;
  wire pps_mark_dropped;
  wire [31:0] pps_mark_number;
  wire pps_fired = pps_flight_valid &&
      (pps_flight_rec[KG_TIME_ENTRY_W-1-:2] == KG_TIME_KIND_FIRED[1:0]);

  kg_meas_pps_regs u_pps_regs (
      .clk(clk),
      .rst_n(rst_n),
      .req_q(req_q),
      .write_q(write_q),
      .addr_q(addr_q),
      .wdata_q(wdata_q),
      .strobe_ok_q(strobe_ok_q),
      .hit(pps_hit),
      .read_value(pps_read_value),
      .write_ok(pps_write_ok),
      .latch_load(pps_latch_load),
      .latch_value(pps_latch_value),
      .epoch_bits(ctrl[1:0]),
      .pulse_epoch(pulse_epoch),
      .arm(pps_arm),
      .disarm(pps_disarm),
      .start(pps_start),
      .period(pps_period),
      .step(pps_step),
      .step_write(pps_step_write),
      .width(pps_width),
      .armed(pps_armed),
      .in_flight(pps_in_flight),
      .step_pending(pps_step_pending),
      .queue_used(pps_queue_used),
      .next_index(pps_next),
      .fired(pps_fired),
      .eval_missed(pps_eval_valid),
      .flight_missed(pps_flight_valid && !pps_fired),
      .mark_valid(pps_mark_valid),
      .mark_index(pps_mark_index),
      .mark_number(pps_mark_number),
      .overrun_fe(pps_overrun),
      .overrun_core(pps_mark_dropped),
      .time_err(pps_time_err),
      .pps_irq(pps_irq)
  );

  kg_meas_pps_sched u_pps_sched (
      .clk(clk),
      .rst_n(rst_n),
      .band_valid(band_valid[0]),
      .band_count(band_count[KG_CNT_W-1:0]),
      .band_rst(band_rst[0]),
      .arm(pps_arm),
      .disarm(pps_disarm),
      .start(pps_start),
      .period(pps_period),
      .step(pps_step),
      .step_write(pps_step_write),
      .width(pps_width),
      .pulse_epoch(pulse_epoch),
      .armed(pps_armed),
      .in_flight(pps_in_flight),
      .step_pending(pps_step_pending),
      .next_index(pps_next),
      .entry_free(pps_entry_free),
      .eval_rec_valid(pps_eval_valid),
      .eval_reserve(pps_eval_reserve),
      .flight_rec_valid(pps_flight_valid),
      .eval_rec(pps_eval_rec),
      .flight_rec(pps_flight_rec),
      .hand_valid(pps_hand_valid),
      .hand_ready(pps_hand_ready),
      .hand_index(pps_hand_index),
      .hand_width(pps_hand_width),
      .report_valid(pps_report_valid),
      .report_late(pps_report_late),
      .time_err(pps_time_err),
      .epoch_arm(pulse_epoch_arm),
      .epoch_at(pulse_epoch_at)
  );

  kg_meas_pps_queue u_pps_queue (
      .clk(clk),
      .rst_n(rst_n),
      .flight_valid(pps_flight_valid),
      .flight_rec(pps_flight_rec),
      .eval_valid(pps_eval_valid),
      .eval_reserve(pps_eval_reserve),
      .eval_rec(pps_eval_rec),
      .mark_valid(pps_mark_valid),
      .mark_number(pps_mark_number),
      .mark_index(pps_mark_index),
      .entry_free(pps_entry_free),
      .mark_dropped(pps_mark_dropped),
      .used(pps_queue_used),
      .time_valid(time_valid),
      .time_ready(time_ready),
      .time_rec(time_rec)
  );

  reg read_ok;
  reg write_ok;
  reg [31:0] read_value;
  always @(*) begin
    read_ok = 1'b1;
    write_ok = 1'b0;
    read_value = 32'd0;
    case (addr_q)
      A_CTRL: begin
        read_value = {29'd0, ctrl};
        write_ok   = ((NB > 1) || !wdata_q[2]) && !(pulse_epoch && (wdata_q[1:0] != 2'b00));
      end
      A_PERIOD: begin
        read_value = period;
        write_ok   = (wdata_q >= PERIOD_MIN);
      end
      A_EPOCH_COUNT: read_value = epoch_count;
      A_REFUSED: read_value = refused_count;
      A_STATUS: begin
        read_value = 32'd0;
        read_value[0] = collecting;
        read_value[1] = (held != {NB{1'b0}});
        read_value[8+:NB] = bands_done;
        read_value[12+:NB] = held;
      end
      A_TM_COUNT: read_value = mark_count;
      A_LATE: read_value = late_count;
      A_TIMEOUT: begin
        read_value = timeout;
        write_ok   = (wdata_q >= TIMEOUT_MIN);
      end
      A_TIMEOUTS: read_value = timeout_count;
      default: begin
        if (is_mark) begin
          read_value = addr_q[2] ? {16'd0, high_latch} : mark_at[31:0];
        end else if (is_epoch) begin
          read_value = addr_q[2] ? {16'd0, high_latch} : epoch_at[31:0];
        end else if (is_pps_high) begin
          read_value = {16'd0, high_latch};
        end else if (pps_hit) begin
          read_value = pps_read_value;
          write_ok   = pps_write_ok;
        end else begin
          read_ok = 1'b0;
        end
      end
    endcase
  end

  wire accept_write = req_q && write_q && write_ok && strobe_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q        <= 1'b0;
      write_q      <= 1'b0;
      addr_q       <= 12'd0;
      wdata_q      <= 32'd0;
      strobe_ok_q  <= 1'b0;
      rb_ack       <= 1'b0;
      rb_err       <= 1'b0;
      rb_rdata     <= 32'd0;
      ctrl         <= 3'd0;
      period       <= PERIOD_RESET;
      timeout      <= TIMEOUT_RESET;
      periodic_arm <= 1'b0;
      high_latch   <= 16'd0;
    end else begin
      req_q        <= rb_req;
      rb_ack       <= req_q;
      rb_err       <= 1'b0;
      rb_rdata     <= 32'd0;
      periodic_arm <= 1'b0;
      if (rb_req) begin
        write_q     <= rb_write;
        addr_q      <= rb_addr;
        wdata_q     <= rb_wdata;
        strobe_ok_q <= (rb_wstrb == 4'hF);
      end
      if (req_q) begin
        if (write_q) begin
          rb_err <= !(write_ok && strobe_ok_q);
        end else begin
          rb_err   <= !read_ok;
          rb_rdata <= read_ok ? read_value : 32'd0;
          if ((is_mark || is_epoch) && !addr_q[2]) begin
            high_latch <= is_mark ? mark_at[KG_CNT_W-1:32] : epoch_at[KG_CNT_W-1:32];
          end
          if (pps_latch_load) begin
            high_latch <= pps_latch_value;
          end
        end
      end
      if (accept_write) begin
        case (addr_q)
          A_CTRL: begin
            ctrl <= wdata_q[2:0];
            // arm on setting PERIODIC, and again on a change of reference band
            periodic_arm <= wdata_q[0] && (!ctrl[0] || (wdata_q[2] != ctrl[2]));
          end
          A_PERIOD:  period <= wdata_q;
          A_TIMEOUT: timeout <= wdata_q;
          default:   ;
        endcase
      end
    end
  end

  // collection, time-out and counters
  wire [NB-1:0] done_next = bands_done | latch_band_done;
  wire timer_end = (timer == 32'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collecting    <= 1'b0;
      bands_done    <= {NB{1'b0}};
      held          <= {NB{1'b0}};
      timer         <= 32'd0;
      cur_index     <= {NB * KG_CNT_W{1'b0}};
      cur_by_mark   <= 1'b0;
      cur_by_pulse  <= 1'b0;
      epoch_count   <= 32'd0;
      refused_count <= 32'd0;
      mark_count    <= 32'd0;
      late_count    <= 32'd0;
      timeout_count <= 32'd0;
      evt           <= {KG_MEAS_EVT_W{1'b0}};
    end else begin
      evt <= {|epoch_refused, epoch_accept};
      if (busy) begin
        timer <= timer - 32'd1;
      end
      if (epoch_accept) begin
        collecting   <= 1'b1;
        bands_done   <= {NB{1'b0}};
        timer        <= timeout;
        cur_index    <= epoch_index_q;
        cur_by_mark  <= epoch_by_mark;
        cur_by_pulse <= epoch_by_pulse;
        epoch_count  <= epoch_count + 32'd1;
      end else if (collecting) begin
        bands_done <= done_next;
        if (&done_next) begin
          collecting <= 1'b0;
        end else if (timer_end) begin
          // bands that never answered hold off new epochs for one more time-out
          collecting    <= 1'b0;
          held          <= ~done_next;
          timer         <= timeout;
          timeout_count <= timeout_count + 32'd1;
        end
      end else if (held != {NB{1'b0}}) begin
        held <= timer_end ? {NB{1'b0}} : (held & ~latch_band_done);
      end
      refused_count <= refused_count + {31'd0, epoch_refused[0]} + {31'd0, epoch_refused[1]};
      if (mark_event) begin
        mark_count <= mark_count + 32'd1;
      end
      if (latch_valid && !collecting) begin
        late_count <= late_count + 32'd1;
      end
    end
  end

  // channel band and generation of the last start
  wire [TABLE_W-1:0] table_rd_data;

  kg_lib_ram_1r1w #(
      .WIDTH(TABLE_W),
      .DEPTH(NCH),
      .AW(CHAN_AW)
  ) u_chan_table (
      .clk(clk),
      .wr_en(start_valid),
      .wr_addr(start_chan[CHAN_AW-1:0]),
      .wr_data({start_gen, start_band}),
      .rd_en(latch_valid),
      .rd_addr(latch_chan[CHAN_AW-1:0]),
      .rd_data(table_rd_data)
  );

  // channel numbers beyond the build's channels are never reported
  wire unused_chan = ^{start_chan, latch_chan};

  // records: the table and the status port answer in the cycle after the report
  assign stat_rd_chan = latch_chan;

  reg rec_valid_q;
  reg [KG_CH_W-1:0] rec_chan_q;
  reg [KG_LATCH_ST_W-1:0] rec_status_q;
  reg [KG_CPH_W-1:0] rec_code_phase_q;
  reg [2*KG_NCO_W-1:0] rec_carr_phase_q;
  reg [KG_NCO_W-1:0] rec_code_rate_q;
  reg [KG_NCO_W-1:0] rec_carr_rate_q;
  reg [31:0] rec_periods_q;
  reg [31:0] rec_count_q;
  reg rec_by_mark_q;
  reg rec_by_pulse_q;
  reg [NB*KG_CNT_W-1:0] rec_index_q;

  wire [1:0] rec_band = table_rd_data[1:0];
  wire [KG_CHGEN_W-1:0] rec_gen = table_rd_data[TABLE_W-1:2];
  wire rec_second = (NB > 1) && rec_band[0];
  wire [KG_CNT_W-1:0] rec_index = ({1'b0, rec_band} < BANDS) ?
      rec_index_q[rec_second*KG_CNT_W+:KG_CNT_W] : {KG_CNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
      meas_valid  <= 1'b0;
    end else begin
      rec_valid_q <= latch_valid;
      meas_valid  <= rec_valid_q;
    end
  end

  always @(posedge clk) begin
    if (latch_valid) begin
      rec_chan_q       <= latch_chan;
      rec_status_q     <= latch_status;
      rec_code_phase_q <= latch_code_phase;
      rec_carr_phase_q <= latch_carr_phase;
      rec_code_rate_q  <= latch_code_rate;
      rec_carr_rate_q  <= latch_carr_rate;
      rec_periods_q    <= latch_periods;
      rec_count_q      <= epoch_count;
      rec_by_mark_q    <= cur_by_mark;
      rec_by_pulse_q   <= cur_by_pulse;
      rec_index_q      <= cur_index;
    end
    if (rec_valid_q) begin
      meas_rec <= {
        32'd0,
        stat_mon,
        rec_periods_q,
        {8'd0, stat_lock, stat_cn0},
        rec_code_rate_q,
        rec_carr_rate_q,
        rec_carr_phase_q,
        {16'd0, rec_code_phase_q[KG_CPH_W-1:32]},
        rec_code_phase_q[31:0],
        {14'd0, rec_by_pulse_q, rec_by_mark_q, rec_index[KG_CNT_W-1:32]},
        rec_index[31:0],
        rec_count_q,
        {5'd0, rec_status_q, rec_gen, rec_band, rec_chan_q, 4'd0, KG_REC_TYPE_MEAS[3:0]}
      };
    end
  end

endmodule
