module kg_meas_pps_regs (
    clk,
    rst_n,
    req_q,
    write_q,
    addr_q,
    wdata_q,
    strobe_ok_q,
    hit,
    read_value,
    write_ok,
    latch_load,
    latch_value,
    epoch_bits,
    pulse_epoch,
    arm,
    disarm,
    start,
    period,
    step,
    step_write,
    width,
    armed,
    in_flight,
    step_pending,
    queue_used,
    next_index,
    fired,
    eval_missed,
    flight_missed,
    mark_valid,
    mark_index,
    mark_number,
    overrun_fe,
    overrun_core,
    time_err,
    pps_irq
);

  `include "kg_defs.vh"

  localparam integer TW = KG_PPS_TIME_W;
  localparam integer FW = KG_PPS_FRAC_W;
  localparam integer PW = KG_PPS_PERIOD_W + KG_PPS_FRAC_W;
  localparam integer SW = KG_PPS_STEP_W + KG_PPS_FRAC_W;
  localparam integer WW = KG_PPS_WIDTH_W;
  localparam integer HW = KG_CNT_W - 32;
  localparam integer IRQ_W = 3;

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
  localparam [WW-1:0] PERIOD_MIN = KG_PPS_SPACING[WW-1:0];
  localparam [KG_PPS_PERIOD_W-1:0] PERIOD_RESET = 26'd40920000;
  localparam [WW-1:0] WIDTH_RESET = 26'd4092000;

  input wire clk;
  input wire rst_n;
  input wire req_q;
  input wire write_q;
  input wire [11:0] addr_q;
  input wire [31:0] wdata_q;
  input wire strobe_ok_q;
  output reg hit;
  output reg [31:0] read_value;
  output reg write_ok;
  output wire latch_load;
  output wire [HW-1:0] latch_value;
  input wire [1:0] epoch_bits;
  output reg pulse_epoch;
  output wire arm;
  output wire disarm;
  output reg [TW-1:0] start;
  output reg [PW-1:0] period;
  output reg [SW-1:0] step;
  output wire step_write;
  output reg [WW-1:0] width;
  input wire armed;
  input wire in_flight;
  input wire step_pending;
  input wire [KG_PPS_QUEUE_W-1:0] queue_used;
  input wire [KG_CNT_W-1:0] next_index;
  input wire fired;
  input wire eval_missed;
  input wire flight_missed;
  input wire mark_valid;
  input wire [KG_CNT_W-1:0] mark_index;
  output wire [31:0] mark_number;
  input wire overrun_fe;
  input wire overrun_core;
  input wire time_err;
  output reg pps_irq;

  reg [FW-1:0] period_hold_q;
  reg [FW-1:0] step_hold_q;
  reg [KG_CNT_W-1:0] mark_q;
  reg [31:0] pulses_q;
  reg [31:0] misses_q;
  reg [31:0] marks_q;
  reg [31:0] overruns_q;
  reg [IRQ_W-1:0] irq_q;
  reg [IRQ_W-1:0] irq_en_q;

  assign mark_number = marks_q + 32'd1;

  wire [WW-1:0] new_count = wdata_q[WW-1:0];
  wire [KG_PPS_PERIOD_W-1:0] period_int = period[PW-1:FW];

  always @(*) begin
    hit = 1'b1;
    write_ok = 1'b0;
    read_value = 32'd0;
    case (addr_q)
      A_PPS_CTRL: begin
        read_value = {29'd0, pulse_epoch, 2'b00};
        write_ok = !(wdata_q[0] && (wdata_q[1] || armed)) && !(wdata_q[2] && (epoch_bits != 2'b00));
      end
      A_PPS_STATUS: begin
        read_value = {25'd0, queue_used, 1'b0, step_pending, in_flight, armed};
      end
      A_START_FRAC: begin
        read_value = start[FW-1:0];
        write_ok   = 1'b1;
      end
      A_START_LO: begin
        read_value = start[FW+:32];
        write_ok   = 1'b1;
      end
      A_START_HI: begin
        read_value = {{(32 - HW) {1'b0}}, start[TW-1-:HW]};
        write_ok   = 1'b1;
      end
      A_PERIOD_FRAC: begin
        read_value = period[FW-1:0];
        write_ok   = 1'b1;
      end
      A_PERIOD_INT: begin
        read_value = {{(32 - KG_PPS_PERIOD_W) {1'b0}}, period_int};
        write_ok   = (new_count >= PERIOD_MIN) && (new_count > width);
      end
      A_STEP_FRAC: begin
        read_value = step[FW-1:0];
        write_ok   = 1'b1;
      end
      A_STEP_INT: begin
        read_value = {{(32 - KG_PPS_STEP_W) {1'b0}}, step[SW-1:FW]};
        write_ok   = 1'b1;
      end
      A_WIDTH: begin
        read_value = {{(32 - WW) {1'b0}}, width};
        write_ok   = (new_count != {WW{1'b0}}) && (new_count < period_int);
      end
      A_NEXT_LO: read_value = next_index[31:0];
      A_NEXT_HI: hit = 1'b0;
      A_MARK_LO: read_value = mark_q[31:0];
      A_MARK_HI: hit = 1'b0;
      A_PULSES: read_value = pulses_q;
      A_MISSES: read_value = misses_q;
      A_MARKS: read_value = marks_q;
      A_OVERRUNS: read_value = overruns_q;
      A_PPS_IRQ: begin
        read_value = {{(32 - IRQ_W) {1'b0}}, irq_q};
        write_ok   = 1'b1;
      end
      A_PPS_IRQ_EN: begin
        read_value = {{(32 - IRQ_W) {1'b0}}, irq_en_q};
        write_ok   = 1'b1;
      end
      default: hit = 1'b0;
    endcase
  end

  // the high halves read the latch shared with the other 48-bit registers, in the top
  assign latch_load  = req_q && !write_q && ((addr_q == A_NEXT_LO) || (addr_q == A_MARK_LO));
  assign latch_value = (addr_q == A_NEXT_LO) ? next_index[KG_CNT_W-1:32] : mark_q[KG_CNT_W-1:32];

  wire accept = req_q && write_q && hit && write_ok && strobe_ok_q;

  assign arm = accept && (addr_q == A_PPS_CTRL) && wdata_q[0];
  assign disarm = accept && (addr_q == A_PPS_CTRL) && wdata_q[1];
  assign step_write = accept && (addr_q == A_STEP_INT);

  wire [IRQ_W-1:0] irq_set = {time_err, mark_valid, fired};
  wire [IRQ_W-1:0] irq_clear = (accept && (addr_q == A_PPS_IRQ)) ? wdata_q[IRQ_W-1:0] :
      {IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_epoch <= 1'b0;
      start <= {TW{1'b0}};
      period <= {PERIOD_RESET, {FW{1'b0}}};
      step <= {SW{1'b0}};
      width <= WIDTH_RESET;
      period_hold_q <= {FW{1'b0}};
      step_hold_q <= {FW{1'b0}};
      irq_en_q <= {IRQ_W{1'b0}};
    end else if (accept) begin
      case (addr_q)
        A_PPS_CTRL: pulse_epoch <= wdata_q[2];
        A_START_FRAC: start[FW-1:0] <= wdata_q;
        A_START_LO: start[FW+:32] <= wdata_q;
        A_START_HI: start[TW-1-:HW] <= wdata_q[HW-1:0];
        A_PERIOD_FRAC: period_hold_q <= wdata_q;
        A_PERIOD_INT: period <= {wdata_q[KG_PPS_PERIOD_W-1:0], period_hold_q};
        A_STEP_FRAC: step_hold_q <= wdata_q;
        A_STEP_INT: step <= {wdata_q[KG_PPS_STEP_W-1:0], step_hold_q};
        A_WIDTH: width <= new_count;
        A_PPS_IRQ_EN: irq_en_q <= wdata_q[IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  // counters and interrupt bits
  wire [1:0] missed_now = {1'b0, eval_missed} + {1'b0, flight_missed};
  wire [1:0] overruns_now = {1'b0, overrun_fe} + {1'b0, overrun_core};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q     <= {KG_CNT_W{1'b0}};
      pulses_q   <= 32'd0;
      misses_q   <= 32'd0;
      marks_q    <= 32'd0;
      overruns_q <= 32'd0;
      irq_q      <= {IRQ_W{1'b0}};
      pps_irq    <= 1'b0;
    end else begin
      if (mark_valid) begin
        mark_q  <= mark_index;
        marks_q <= marks_q + 32'd1;
      end
      if (fired) begin
        pulses_q <= pulses_q + 32'd1;
      end
      misses_q   <= misses_q + {30'd0, missed_now};
      overruns_q <= overruns_q + {30'd0, overruns_now};
      irq_q      <= (irq_q & ~irq_clear) | irq_set;
      pps_irq    <= |(irq_q & irq_en_q);
    end
  end

endmodule
