module kg_ic_regs (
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
    req_shift,
    req_freeze,
    req_target,
    scale_wr,
    scale_wdata,
    scale,
    notch_ctrl,
    notch_pole,
    engage_level,
    release_level,
    hold,
    settle,
    freq,
    depth,
    engaged,
    settling,
    count
);

  `include "kg_defs.vh"

  parameter integer BAND = 0;

  localparam integer OFF_W = KG_BAND_WIN_LOG2;
  localparam integer BAND_W = KG_RB_AW - OFF_W;
  localparam [BAND_W-1:0] BAND_SEL = BAND[BAND_W-1:0];
  localparam integer SHIFT_W = 4;
  localparam integer TARGET_W = 16;
  localparam integer SCALE_W = 12;
  localparam integer WDATA_W = 20;
  localparam integer NOTCHES = 2;
  localparam integer CTRL_W = 12;
  localparam integer LEVEL_W = 10;
  localparam integer COUNT_W = 16;
  localparam integer SETTLE_W = 20;
  localparam integer FREQ_W = 32;
  localparam integer CTRL_ENABLE = 0;
  localparam integer CTRL_FREEZE = 1;
  localparam integer CTRL_BYPASS = 2;
  localparam integer CTRL_POLE = 4;
  localparam integer POLE_W = 4;
  localparam [POLE_W-1:0] POLE_MIN = 3;
  localparam [POLE_W-1:0] POLE_MAX = 10;

  localparam [OFF_W-1:0] OFF_REQ_CTRL = 10'h000;
  localparam [OFF_W-1:0] OFF_REQ_TARGET = 10'h004;
  localparam [OFF_W-1:0] OFF_REQ_SCALE = 10'h008;
  localparam [OFF_W-1:0] OFF_ENGAGE = 10'h020;
  localparam [OFF_W-1:0] OFF_RELEASE = 10'h024;
  localparam [OFF_W-1:0] OFF_HOLD = 10'h028;
  localparam [OFF_W-1:0] OFF_SETTLE = 10'h02C;
  localparam [OFF_W-1:0] OFF_NOTCH0 = 10'h040;
  localparam [OFF_W-1:0] OFF_NOTCH1 = 10'h050;
  localparam [3:0] NOTCH_CTRL = 4'h0;
  localparam [3:0] NOTCH_FREQ = 4'h4;
  localparam [3:0] NOTCH_DEPTH = 4'h8;
  localparam [3:0] NOTCH_STATUS = 4'hC;

  localparam [SHIFT_W-1:0] REQ_SHIFT_RESET = 8;
  localparam [TARGET_W-1:0] REQ_TARGET_RESET = 128;
  localparam [CTRL_W-1:0] NOTCH_CTRL_RESET = 12'h000;
  localparam [CTRL_W-1:0] CTRL_MASK = 12'hFF7;
  localparam [LEVEL_W-1:0] ENGAGE_RESET = -10'sd7;
  localparam [LEVEL_W-1:0] RELEASE_RESET = -10'sd11;
  localparam [COUNT_W-1:0] HOLD_RESET = 256;
  localparam [SETTLE_W-1:0] SETTLE_RESET = 2048;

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
  output reg [SHIFT_W-1:0] req_shift;
  output reg req_freeze;
  output reg [TARGET_W-1:0] req_target;
  output reg scale_wr;
  output reg [SCALE_W-1:0] scale_wdata;
  input wire [SCALE_W-1:0] scale;
  output wire [NOTCHES*CTRL_W-1:0] notch_ctrl;
  output wire [NOTCHES*POLE_W-1:0] notch_pole;
  output reg [LEVEL_W-1:0] engage_level;
  output reg [LEVEL_W-1:0] release_level;
  output reg [COUNT_W-1:0] hold;
  output reg [SETTLE_W-1:0] settle;
  input wire [NOTCHES*FREQ_W-1:0] freq;
  input wire [NOTCHES*LEVEL_W-1:0] depth;
  input wire [NOTCHES-1:0] engaged;
  input wire [NOTCHES-1:0] settling;
  input wire [NOTCHES*COUNT_W-1:0] count;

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

  // decode; of a notch's four registers only the control word takes writes
  wire notch_sel = (addr_q[OFF_W-1:4] == OFF_NOTCH1[OFF_W-1:4]);
  wire is_notch = ((addr_q[OFF_W-1:4] == OFF_NOTCH0[OFF_W-1:4]) | notch_sel) &
      (addr_q[1:0] == 2'b00);
  wire is_notch_ctrl = is_notch & (addr_q[3:0] == NOTCH_CTRL);
  wire is_rw = (addr_q == OFF_REQ_CTRL) | (addr_q == OFF_REQ_TARGET) |
      (addr_q == OFF_REQ_SCALE) | (addr_q == OFF_ENGAGE) | (addr_q == OFF_RELEASE) |
      (addr_q == OFF_HOLD) | (addr_q == OFF_SETTLE) | is_notch_ctrl;
  wire bad = write_q ? (~is_rw | ~full_word_q) : ~(is_rw | is_notch);
  wire do_write = req_q & write_q & ~bad;
  wire do_read = req_q & ~write_q & ~bad;

  reg [CTRL_W-1:0] ctrl_q[0:NOTCHES-1];
  reg [POLE_W-1:0] pole_q[0:NOTCHES-1];

  // the pole is kept clamped beside the control word, to keep the clamp off the notch's path
  wire [POLE_W-1:0] pole_written = wdata_q[CTRL_POLE+:POLE_W];
  wire [POLE_W-1:0] pole_clamped = (pole_written < POLE_MIN) ? POLE_MIN :
      (pole_written > POLE_MAX) ? POLE_MAX : pole_written;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_shift     <= REQ_SHIFT_RESET;
      req_freeze    <= 1'b0;
      req_target    <= REQ_TARGET_RESET;
      scale_wr      <= 1'b0;
      scale_wdata   <= {SCALE_W{1'b0}};
      engage_level  <= ENGAGE_RESET;
      release_level <= RELEASE_RESET;
      hold          <= HOLD_RESET;
      settle        <= SETTLE_RESET;
      ctrl_q[0]     <= NOTCH_CTRL_RESET;
      ctrl_q[1]     <= NOTCH_CTRL_RESET;
      pole_q[0]     <= POLE_MIN;
      pole_q[1]     <= POLE_MIN;
    end else begin
      scale_wr <= 1'b0;
      if (do_write) begin
        case (addr_q)
          OFF_REQ_CTRL: begin
            req_shift  <= wdata_q[SHIFT_W-1:0];
            req_freeze <= wdata_q[8];
          end
          OFF_REQ_TARGET: req_target <= wdata_q[TARGET_W-1:0];
          OFF_REQ_SCALE: begin
            scale_wr    <= 1'b1;
            scale_wdata <= wdata_q[SCALE_W-1:0];
          end
          OFF_ENGAGE: engage_level <= wdata_q[LEVEL_W-1:0];
          OFF_RELEASE: release_level <= wdata_q[LEVEL_W-1:0];
          OFF_HOLD: hold <= wdata_q[COUNT_W-1:0];
          OFF_SETTLE: settle <= wdata_q[SETTLE_W-1:0];
          OFF_NOTCH0: begin
            ctrl_q[0] <= wdata_q[CTRL_W-1:0] & CTRL_MASK;
            pole_q[0] <= pole_clamped;
          end
          OFF_NOTCH1: begin
            ctrl_q[1] <= wdata_q[CTRL_W-1:0] & CTRL_MASK;
            pole_q[1] <= pole_clamped;
          end
          default: ;
        endcase
      end
    end
  end

  assign notch_ctrl = {ctrl_q[1], ctrl_q[0]};
  assign notch_pole = {pole_q[1], pole_q[0]};

  // notch reports
  wire [CTRL_W-1:0] sel_ctrl = notch_sel ? ctrl_q[1] : ctrl_q[0];
  wire [FREQ_W-1:0] sel_freq = notch_sel ? freq[FREQ_W+:FREQ_W] : freq[0+:FREQ_W];
  wire [LEVEL_W-1:0] sel_depth = notch_sel ? depth[LEVEL_W+:LEVEL_W] : depth[0+:LEVEL_W];
  wire sel_engaged = notch_sel ? engaged[1] : engaged[0];
  wire sel_settling = notch_sel ? settling[1] : settling[0];
  wire [COUNT_W-1:0] sel_count = notch_sel ? count[COUNT_W+:COUNT_W] : count[0+:COUNT_W];
  wire sel_enable = sel_ctrl[CTRL_ENABLE];
  wire sel_frozen = sel_ctrl[CTRL_FREEZE] & sel_enable;
  wire sel_bypassed = sel_enable & (~sel_engaged | sel_ctrl[CTRL_BYPASS]);

  reg [KG_RB_DW-1:0] read_word;

  always @(*) begin
    read_word = {KG_RB_DW{1'b0}};
    case (addr_q)
      OFF_REQ_CTRL: begin
        read_word[SHIFT_W-1:0] = req_shift;
        read_word[8] = req_freeze;
      end
      OFF_REQ_TARGET: read_word[TARGET_W-1:0] = req_target;
      OFF_REQ_SCALE: read_word[SCALE_W-1:0] = scale;
      OFF_ENGAGE: read_word[LEVEL_W-1:0] = engage_level;
      OFF_RELEASE: read_word[LEVEL_W-1:0] = release_level;
      OFF_HOLD: read_word[COUNT_W-1:0] = hold;
      OFF_SETTLE: read_word[SETTLE_W-1:0] = settle;
      default: ;
    endcase
    if (is_notch) begin
      case (addr_q[3:0])
        NOTCH_CTRL: read_word[CTRL_W-1:0] = sel_ctrl;
        NOTCH_FREQ: read_word = sel_freq;
        NOTCH_DEPTH: read_word = {{(KG_RB_DW - LEVEL_W) {sel_depth[LEVEL_W-1]}}, sel_depth};
        NOTCH_STATUS: begin
          read_word[0] = sel_engaged;
          read_word[1] = sel_settling;
          read_word[2] = sel_frozen;
          read_word[3] = sel_bypassed;
          read_word[KG_RB_DW-1:KG_RB_DW-COUNT_W] = sel_count;
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_ack   <= 1'b0;
      rb_err   <= 1'b0;
      rb_rdata <= {KG_RB_DW{1'b0}};
    end else begin
      rb_ack   <= req_q;
      rb_err   <= req_q & bad;
      rb_rdata <= do_read ? read_word : {KG_RB_DW{1'b0}};
    end
  end

endmodule
