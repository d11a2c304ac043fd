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
    scale
);

  `include "kg_defs.vh"

  parameter integer BAND = 0;

  localparam integer OFF_W = KG_BAND_WIN_LOG2;
  localparam integer BAND_W = KG_RB_AW - OFF_W;
  localparam [BAND_W-1:0] BAND_SEL = BAND[BAND_W-1:0];
  localparam integer SHIFT_W = 4;
  localparam integer TARGET_W = 16;
  localparam integer SCALE_W = 12;
  localparam integer WDATA_W = 16;

  localparam [OFF_W-1:0] OFF_REQ_CTRL = 10'h000;
  localparam [OFF_W-1:0] OFF_REQ_TARGET = 10'h004;
  localparam [OFF_W-1:0] OFF_REQ_SCALE = 10'h008;
  localparam [OFF_W-1:0] OFF_NOTCH0 = 10'h040;
  localparam [OFF_W-1:0] OFF_NOTCH1 = 10'h050;
  localparam [3:0] NOTCH_CTRL = 4'h0;

  localparam [SHIFT_W-1:0] REQ_SHIFT_RESET = 8;
  localparam [TARGET_W-1:0] REQ_TARGET_RESET = 128;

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

  // decode; notch registers read as zero and only their control words take writes
  wire is_notch = ((addr_q[OFF_W-1:4] == OFF_NOTCH0[OFF_W-1:4]) |
      (addr_q[OFF_W-1:4] == OFF_NOTCH1[OFF_W-1:4])) & (addr_q[1:0] == 2'b00);
  wire is_notch_ctrl = is_notch & (addr_q[3:0] == NOTCH_CTRL);
  wire is_rw = (addr_q == OFF_REQ_CTRL) | (addr_q == OFF_REQ_TARGET) |
      (addr_q == OFF_REQ_SCALE) | is_notch_ctrl;
  wire bad = write_q ? (~is_rw | ~full_word_q) : ~(is_rw | is_notch);
  wire do_write = req_q & write_q & ~bad;
  wire do_read = req_q & ~write_q & ~bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_shift   <= REQ_SHIFT_RESET;
      req_freeze  <= 1'b0;
      req_target  <= REQ_TARGET_RESET;
      scale_wr    <= 1'b0;
      scale_wdata <= {SCALE_W{1'b0}};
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
          default: ;
        endcase
      end
    end
  end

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
      default: ;
    endcase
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
