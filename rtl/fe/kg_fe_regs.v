module kg_fe_regs (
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
    agc_en,
    agc_window,
    agc_setpoint,
    agc_loop_gain,
    agc_level,
    agc_manual,
    agc_acc,
    agc_count,
    blank_en,
    blank_thr,
    blank_holdoff,
    dc_en,
    dc_shift,
    dc_i,
    dc_q,
    hist_window,
    hist_start,
    hist_busy,
    hist_done,
    hist_index,
    hist_bin,
    marker_taken,
    marker_count,
    overlong_taken,
    smp_valid,
    smp_flags,
    timeline_gen,
    band_rst,
    count
);

  `include "kg_defs.vh"

  parameter integer BAND = 0;
  parameter integer GAP_W = 12;

  localparam integer OFF_W = KG_BAND_WIN_LOG2;
  localparam integer WIN_W = 5;
  localparam integer HIT_W = 22;
  localparam integer LOOP_W = 8;
  localparam integer LEVEL_W = 4;
  localparam integer ACC_W = KG_GAIN_W + 8;
  localparam integer MAG_W = KG_CODE_W + 1;
  localparam integer HOLD_W = 16;
  localparam integer DC_W = 22;
  localparam integer BIN_W = 25;
  localparam integer INDEX_W = KG_CODE_W + 1;
  localparam integer CTR_W = 32;
  localparam integer WDATA_W = 22;
  localparam integer BAND_W = KG_RB_AW - OFF_W;
  localparam [BAND_W-1:0] BAND_SEL = BAND[BAND_W-1:0];

  // register offsets
  localparam [OFF_W-1:0] OFF_AGC_CTRL = 10'h000;
  localparam [OFF_W-1:0] OFF_AGC_SETPOINT = 10'h004;
  localparam [OFF_W-1:0] OFF_AGC_LOOP = 10'h008;
  localparam [OFF_W-1:0] OFF_AGC_MANUAL = 10'h00C;
  localparam [OFF_W-1:0] OFF_AGC_GAIN = 10'h010;
  localparam [OFF_W-1:0] OFF_AGC_COUNT = 10'h014;
  localparam [OFF_W-1:0] OFF_BLANK_CTRL = 10'h020;
  localparam [OFF_W-1:0] OFF_BLANK_HOLDOFF = 10'h024;
  localparam [OFF_W-1:0] OFF_DC_CTRL = 10'h030;
  localparam [OFF_W-1:0] OFF_DC_I = 10'h034;
  localparam [OFF_W-1:0] OFF_DC_Q = 10'h038;
  localparam [OFF_W-1:0] OFF_HIST_CTRL = 10'h040;
  localparam [OFF_W-1:0] OFF_HIST_STATUS = 10'h044;
  localparam [OFF_W-1:0] OFF_DROPS = 10'h050;
  localparam [OFF_W-1:0] OFF_GAPS = 10'h054;
  localparam [OFF_W-1:0] OFF_SATS = 10'h058;
  localparam [OFF_W-1:0] OFF_BLANKS = 10'h05C;
  localparam [OFF_W-1:0] OFF_TIMELINE = 10'h060;
  localparam [OFF_W-1:0] OFF_COUNT_LO = 10'h068;
  localparam [OFF_W-1:0] OFF_COUNT_HI = 10'h06C;
  localparam [OFF_W-1:0] OFF_HIST_BASE = 10'h100;

  // reset values
  localparam [WIN_W-1:0] AGC_WINDOW_RESET = 16;
  localparam [HIT_W-1:0] AGC_SETPOINT_RESET = 12;
  localparam [LOOP_W-1:0] AGC_LOOP_GAIN_RESET = 16;
  localparam [LEVEL_W-1:0] AGC_LEVEL_RESET = 13;
  localparam [KG_GAIN_W-1:0] AGC_MANUAL_RESET = 32;
  localparam [MAG_W-1:0] BLANK_THR_RESET = 30;
  localparam [WIN_W-1:0] DC_SHIFT_RESET = 16;
  localparam [WIN_W-1:0] HIST_WINDOW_RESET = 16;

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
  output reg agc_en;
  output reg [WIN_W-1:0] agc_window;
  output reg [HIT_W-1:0] agc_setpoint;
  output reg [LOOP_W-1:0] agc_loop_gain;
  output reg [LEVEL_W-1:0] agc_level;
  output reg [KG_GAIN_W-1:0] agc_manual;
  input wire [ACC_W-1:0] agc_acc;
  input wire [HIT_W-1:0] agc_count;
  output reg blank_en;
  output reg [MAG_W-1:0] blank_thr;
  output reg [HOLD_W-1:0] blank_holdoff;
  output reg dc_en;
  output reg [WIN_W-1:0] dc_shift;
  input wire [DC_W-1:0] dc_i;
  input wire [DC_W-1:0] dc_q;
  output reg [WIN_W-1:0] hist_window;
  output reg hist_start;
  input wire hist_busy;
  input wire hist_done;
  output wire [INDEX_W-1:0] hist_index;
  input wire [BIN_W-1:0] hist_bin;
  input wire marker_taken;
  input wire [GAP_W-1:0] marker_count;
  input wire overlong_taken;
  input wire smp_valid;
  input wire [KG_FLAG_W-1:0] smp_flags;
  input wire [KG_GEN_W-1:0] timeline_gen;
  input wire band_rst;
  input wire [KG_CNT_W-1:0] count;

  wire [KG_RB_DW-WDATA_W-1:0] unused_wdata = rb_wdata[KG_RB_DW-1:WDATA_W];

  // request capture, only for this band's window
  wire band_req = rb_req & (rb_addr[KG_RB_AW-1:OFF_W] == BAND_SEL);
  reg req_q;
  reg write_q;
  reg [OFF_W-1:0] addr_q;
  reg [WDATA_W-1:0] wdata_q;
  reg full_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q       <= 1'b0;
      write_q     <= 1'b0;
      addr_q      <= {OFF_W{1'b0}};
      wdata_q     <= {WDATA_W{1'b0}};
      full_word_q <= 1'b0;
    end else begin
      req_q <= band_req;
      if (band_req) begin
        write_q     <= rb_write;
        addr_q      <= rb_addr[OFF_W-1:0];
        wdata_q     <= rb_wdata[WDATA_W-1:0];
        full_word_q <= (rb_wstrb == 4'hF);
      end
    end
  end

  // decode
  wire is_hist = (addr_q[OFF_W-1:INDEX_W+2] == OFF_HIST_BASE[OFF_W-1:INDEX_W+2]) &
      (addr_q[1:0] == 2'b00);
  wire is_rw = (addr_q == OFF_AGC_CTRL) | (addr_q == OFF_AGC_SETPOINT) |
      (addr_q == OFF_AGC_LOOP) | (addr_q == OFF_AGC_MANUAL) | (addr_q == OFF_BLANK_CTRL) |
      (addr_q == OFF_BLANK_HOLDOFF) | (addr_q == OFF_DC_CTRL) | (addr_q == OFF_HIST_CTRL);
  wire is_ro = (addr_q == OFF_AGC_GAIN) | (addr_q == OFF_AGC_COUNT) | (addr_q == OFF_DC_I) |
      (addr_q == OFF_DC_Q) | (addr_q == OFF_HIST_STATUS) | (addr_q == OFF_DROPS) |
      (addr_q == OFF_GAPS) | (addr_q == OFF_SATS) | (addr_q == OFF_BLANKS) |
      (addr_q == OFF_TIMELINE) | (addr_q == OFF_COUNT_LO) | (addr_q == OFF_COUNT_HI) | is_hist;
  wire bad = write_q ? (~is_rw | ~full_word_q) : ~(is_rw | is_ro);
  wire do_write = req_q & write_q & ~bad;
  wire do_read = req_q & ~write_q & ~bad;

  assign hist_index = addr_q[INDEX_W+1:2];

  // event counters
  reg [CTR_W-1:0] drops_q;
  reg [CTR_W-1:0] gaps_q;
  reg [CTR_W-1:0] sats_q;
  reg [CTR_W-1:0] blanks_q;
  reg [KG_CNT_W-KG_RB_DW-1:0] count_hi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_q  <= {CTR_W{1'b0}};
      gaps_q   <= {CTR_W{1'b0}};
      sats_q   <= {CTR_W{1'b0}};
      blanks_q <= {CTR_W{1'b0}};
    end else begin
      if (marker_taken) begin
        drops_q <= drops_q + {{(CTR_W - GAP_W) {1'b0}}, marker_count};
      end
      if (marker_taken || overlong_taken) begin
        gaps_q <= gaps_q + 1'b1;
      end
      if (smp_valid && smp_flags[KG_FLAG_SAT]) begin
        sats_q <= sats_q + 1'b1;
      end
      if (smp_valid && smp_flags[KG_FLAG_BLANK]) begin
        blanks_q <= blanks_q + 1'b1;
      end
    end
  end

  // writable registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_en        <= 1'b0;
      agc_window    <= AGC_WINDOW_RESET;
      agc_setpoint  <= AGC_SETPOINT_RESET;
      agc_loop_gain <= AGC_LOOP_GAIN_RESET;
      agc_level     <= AGC_LEVEL_RESET;
      agc_manual    <= AGC_MANUAL_RESET;
      blank_en      <= 1'b0;
      blank_thr     <= BLANK_THR_RESET;
      blank_holdoff <= {HOLD_W{1'b0}};
      dc_en         <= 1'b1;
      dc_shift      <= DC_SHIFT_RESET;
      hist_window   <= HIST_WINDOW_RESET;
      hist_start    <= 1'b0;
    end else begin
      hist_start <= 1'b0;
      if (do_write) begin
        case (addr_q)
          OFF_AGC_CTRL: begin
            agc_en     <= wdata_q[0];
            agc_window <= wdata_q[8+:WIN_W];
          end
          OFF_AGC_SETPOINT:  agc_setpoint <= wdata_q[HIT_W-1:0];
          OFF_AGC_LOOP: begin
            agc_loop_gain <= wdata_q[LOOP_W-1:0];
            agc_level     <= wdata_q[16+:LEVEL_W];
          end
          OFF_AGC_MANUAL:    agc_manual <= wdata_q[KG_GAIN_W-1:0];
          OFF_BLANK_CTRL: begin
            blank_en  <= wdata_q[0];
            blank_thr <= wdata_q[8+:MAG_W];
          end
          OFF_BLANK_HOLDOFF: blank_holdoff <= wdata_q[HOLD_W-1:0];
          OFF_DC_CTRL: begin
            dc_en    <= wdata_q[0];
            dc_shift <= wdata_q[8+:WIN_W];
          end
          OFF_HIST_CTRL: begin
            hist_window <= wdata_q[WIN_W-1:0];
            hist_start  <= wdata_q[8];
          end
          default:           ;
        endcase
      end
    end
  end

  // read data
  reg [KG_RB_DW-1:0] read_word;

  always @(*) begin
    read_word = {KG_RB_DW{1'b0}};
    if (is_hist) begin
      read_word[BIN_W-1:0] = hist_bin;
    end else begin
      case (addr_q)
        OFF_AGC_CTRL: begin
          read_word[0] = agc_en;
          read_word[8+:WIN_W] = agc_window;
        end
        OFF_AGC_SETPOINT: read_word[HIT_W-1:0] = agc_setpoint;
        OFF_AGC_LOOP: begin
          read_word[LOOP_W-1:0]  = agc_loop_gain;
          read_word[16+:LEVEL_W] = agc_level;
        end
        OFF_AGC_MANUAL: read_word[KG_GAIN_W-1:0] = agc_manual;
        OFF_AGC_GAIN: begin
          read_word[KG_GAIN_W-1:0] = agc_acc[ACC_W-1:ACC_W-KG_GAIN_W];
          read_word[16+:ACC_W-KG_GAIN_W] = agc_acc[ACC_W-KG_GAIN_W-1:0];
        end
        OFF_AGC_COUNT: read_word[HIT_W-1:0] = agc_count;
        OFF_BLANK_CTRL: begin
          read_word[0] = blank_en;
          read_word[8+:MAG_W] = blank_thr;
        end
        OFF_BLANK_HOLDOFF: read_word[HOLD_W-1:0] = blank_holdoff;
        OFF_DC_CTRL: begin
          read_word[0] = dc_en;
          read_word[8+:WIN_W] = dc_shift;
        end
        OFF_DC_I: read_word = {{(KG_RB_DW - DC_W) {dc_i[DC_W-1]}}, dc_i};
        OFF_DC_Q: read_word = {{(KG_RB_DW - DC_W) {dc_q[DC_W-1]}}, dc_q};
        OFF_HIST_CTRL: read_word[WIN_W-1:0] = hist_window;
        OFF_HIST_STATUS: read_word[1:0] = {hist_done, hist_busy};
        OFF_DROPS: read_word = drops_q;
        OFF_GAPS: read_word = gaps_q;
        OFF_SATS: read_word = sats_q;
        OFF_BLANKS: read_word = blanks_q;
        OFF_TIMELINE: read_word[KG_GEN_W:0] = {band_rst, timeline_gen};
        OFF_COUNT_LO: read_word = count[KG_RB_DW-1:0];
        OFF_COUNT_HI: read_word[KG_CNT_W-KG_RB_DW-1:0] = count_hi_q;
        default: ;
      endcase
    end
  end

  // response, and the high count word latched by a low word read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_ack     <= 1'b0;
      rb_err     <= 1'b0;
      rb_rdata   <= {KG_RB_DW{1'b0}};
      count_hi_q <= {(KG_CNT_W - KG_RB_DW) {1'b0}};
    end else begin
      rb_ack   <= req_q;
      rb_err   <= req_q & bad;
      rb_rdata <= do_read ? read_word : {KG_RB_DW{1'b0}};
      if (do_read && addr_q == OFF_COUNT_LO) begin
        count_hi_q <= count[KG_CNT_W-1:KG_RB_DW];
      end
    end
  end

endmodule
