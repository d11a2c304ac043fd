module kg_meas_epoch (
    clk,
    rst_n,
    ctrl,
    period,
    periodic_arm,
    time_mark,
    band_valid,
    band_count,
    band_rst,
    busy,
    epoch_accept,
    epoch_refused,
    epoch_index,
    epoch_by_mark,
    mark_event,
    mark_index,
    pulse_epoch,
    pulse_arm,
    pulse_at,
    epoch_by_pulse
);

  `include "kg_defs.vh"

  parameter integer NB = 2;

  localparam integer HIGH_W = KG_CNT_W - 32;

  input wire clk;
  input wire rst_n;
  input wire [2:0] ctrl;
  input wire [31:0] period;
  input wire periodic_arm;
  input wire time_mark;
  input wire [NB-1:0] band_valid;
  input wire [NB*KG_CNT_W-1:0] band_count;
  input wire [NB-1:0] band_rst;
  input wire busy;
  output reg epoch_accept;
  output reg [1:0] epoch_refused;
  output reg [NB*KG_CNT_W-1:0] epoch_index;
  output reg epoch_by_mark;
  output reg mark_event;
  output reg [NB*KG_CNT_W-1:0] mark_index;
  input wire pulse_epoch;
  input wire pulse_arm;
  input wire [KG_CNT_W-1:0] pulse_at;
  output reg epoch_by_pulse;

  // next sample index of each band. The count port arrives late in the cycle, so the last
  // count is registered as it is and the increment is formed from the register; a band reset
  // loads all ones, whose increment is index 0.
  reg [NB*KG_CNT_W-1:0] last_count;
  wire [NB*KG_CNT_W-1:0] next_index;
  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_count <= {NB * KG_CNT_W{1'b1}};
    end else begin
      for (b = 0; b < NB; b = b + 1) begin
        if (band_rst[b]) begin
          last_count[b*KG_CNT_W+:KG_CNT_W] <= {KG_CNT_W{1'b1}};
        end else if (band_valid[b]) begin
          last_count[b*KG_CNT_W+:KG_CNT_W] <= band_count[b*KG_CNT_W+:KG_CNT_W];
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NB; g = g + 1) begin : g_next
      assign next_index[g*KG_CNT_W+:KG_CNT_W] = last_count[g*KG_CNT_W+:KG_CNT_W] + 1'b1;
    end
  endgenerate

  // periodic schedule on the reference band
  wire ref_band = (NB > 1) ? ctrl[2] : 1'b0;
  wire [KG_CNT_W-1:0] ref_count = band_count[ref_band*KG_CNT_W+:KG_CNT_W];
  wire [KG_CNT_W-1:0] ref_last = last_count[ref_band*KG_CNT_W+:KG_CNT_W];
  wire ref_valid = band_valid[ref_band];
  wire ref_rst = band_rst[ref_band];

  reg [KG_CNT_W-1:0] armed;
  reg add_busy;
  reg add_sum_step;
  reg [KG_CNT_W-1:0] add_base_q;
  reg [31:0] add_period_q;
  reg add_carry_q;
  reg [32:0] add_low;
  reg [HIGH_W-1:0] add_high;

  wire periodic_hit = ctrl[0] && !periodic_arm && !add_busy && ref_valid && !ref_rst &&
      (ref_count == armed);
  // arming adds the period to the next index, the last count plus one, as a carry in
  wire [KG_CNT_W-1:0] add_base = periodic_arm ? ref_last : armed;

  // low word sum in two halves, the upper one formed for both carries, because synthesis
  // built the whole word as one ripple chain
  wire [16:0] low_half = {1'b0, add_base_q[15:0]} + {1'b0, add_period_q[15:0]} +
      {16'd0, add_carry_q};
  wire [16:0] high_half = {1'b0, add_base_q[31:16]} + {1'b0, add_period_q[31:16]};
  wire [16:0] high_half_carry = {1'b0, add_base_q[31:16]} + {1'b0, add_period_q[31:16]} + 17'd1;
  wire [32:0] low_sum = {low_half[16] ? high_half_carry : high_half, low_half[15:0]};

  // the next armed index takes three cycles, operands, low word, then high carry, and samples
  // are at least eight cycles apart, so no hit is missed while it settles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed        <= {KG_CNT_W{1'b0}};
      add_busy     <= 1'b0;
      add_sum_step <= 1'b0;
      add_base_q   <= {KG_CNT_W{1'b0}};
      add_period_q <= 32'd0;
      add_carry_q  <= 1'b0;
      add_low      <= 33'd0;
      add_high     <= {HIGH_W{1'b0}};
    end else begin
      add_sum_step <= 1'b0;
      if (ref_rst) begin
        armed    <= {{HIGH_W{1'b0}}, period};
        add_busy <= 1'b0;
      end else if (periodic_arm || periodic_hit) begin
        add_busy     <= 1'b1;
        add_sum_step <= 1'b1;
        add_base_q   <= add_base;
        add_period_q <= period;
        add_carry_q  <= periodic_arm;
      end else if (add_sum_step) begin
        add_low  <= low_sum;
        add_high <= add_base_q[KG_CNT_W-1:32];
      end else if (add_busy) begin
        add_busy <= 1'b0;
        armed    <= {add_high + {{(HIGH_W - 1) {1'b0}}, add_low[32]}, add_low[31:0]};
      end
    end
  end

  // time mark
  wire mark_sync;
  reg  mark_q;

  kg_lib_sync_bit #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_mark_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(time_mark),
      .q(mark_sync)
  );

  wire mark_rise = mark_sync && !mark_q;
  wire mark_hit = mark_rise && ctrl[1];

  // pulse epoch, armed at a frozen pulse's index of band 0; the mode excludes the other two
  reg pulse_armed;
  reg [KG_CNT_W-1:0] pulse_index;

  wire pulse_hit = pulse_armed && band_valid[0] && !band_rst[0] &&
      (band_count[KG_CNT_W-1:0] == pulse_index);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_armed <= 1'b0;
      pulse_index <= {KG_CNT_W{1'b0}};
    end else if (band_rst[0] || !pulse_epoch) begin
      pulse_armed <= 1'b0;
    end else if (pulse_arm) begin
      pulse_armed <= 1'b1;
      pulse_index <= pulse_at;
    end else if (pulse_hit) begin
      pulse_armed <= 1'b0;
    end
  end

  reg [NB*KG_CNT_W-1:0] pulse_epoch_index;
  always @(*) begin
    pulse_epoch_index = next_index;
    pulse_epoch_index[KG_CNT_W-1:0] = pulse_index;
  end

  // one epoch at a time, the periodic one first
  reg [NB*KG_CNT_W-1:0] periodic_index;
  always @(*) begin
    periodic_index = next_index;
    periodic_index[ref_band*KG_CNT_W+:KG_CNT_W] = armed;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q         <= 1'b0;
      mark_event     <= 1'b0;
      mark_index     <= {NB * KG_CNT_W{1'b0}};
      epoch_accept   <= 1'b0;
      epoch_refused  <= 2'b00;
      epoch_index    <= {NB * KG_CNT_W{1'b0}};
      epoch_by_mark  <= 1'b0;
      epoch_by_pulse <= 1'b0;
    end else begin
      mark_q        <= mark_sync;
      mark_event    <= mark_rise;
      epoch_accept  <= 1'b0;
      epoch_refused <= 2'b00;
      if (mark_rise) begin
        mark_index <= next_index;
      end
      if (pulse_hit) begin
        if (busy || epoch_accept) begin
          epoch_refused[0] <= 1'b1;
        end else begin
          epoch_accept   <= 1'b1;
          epoch_index    <= pulse_epoch_index;
          epoch_by_mark  <= 1'b0;
          epoch_by_pulse <= 1'b1;
        end
      end else if (periodic_hit) begin
        if (busy || epoch_accept) begin
          epoch_refused[0] <= 1'b1;
        end else begin
          epoch_accept <= 1'b1;
          epoch_index <= periodic_index;
          epoch_by_mark <= 1'b0;
          epoch_by_pulse <= 1'b0;
        end
        epoch_refused[1] <= mark_hit;
      end else if (mark_hit) begin
        if (busy || epoch_accept) begin
          epoch_refused[1] <= 1'b1;
        end else begin
          epoch_accept <= 1'b1;
          epoch_index <= next_index;
          epoch_by_mark <= 1'b1;
          epoch_by_pulse <= 1'b0;
        end
      end
    end
  end

endmodule
