module kg_rs_regs (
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
    state,
    abort_cause,
    progress,
    snap_valid,
    snap_tag,
    snap_band,
    snap_rate,
    snap_gen,
    snap_ms_flags,
    cap_origin,
    cap_done_count,
    cap_abort_count,
    load_done_count,
    load_err_count,
    clip_count,
    scale0,
    scale1,
    timeout
);

  `include "kg_defs.vh"

  localparam [KG_RB_AW-1:0] ADDR_STATUS = 12'h000;
  localparam [KG_RB_AW-1:0] ADDR_PROGRESS = 12'h004;
  localparam [KG_RB_AW-1:0] ADDR_SNAP_INFO = 12'h008;
  localparam [KG_RB_AW-1:0] ADDR_SNAP_FLAGS_LO = 12'h00C;
  localparam [KG_RB_AW-1:0] ADDR_SNAP_FLAGS_HI = 12'h010;
  localparam [KG_RB_AW-1:0] ADDR_ORIGIN_LO = 12'h014;
  localparam [KG_RB_AW-1:0] ADDR_ORIGIN_HI = 12'h018;
  localparam [KG_RB_AW-1:0] ADDR_SCALE0 = 12'h020;
  localparam [KG_RB_AW-1:0] ADDR_SCALE1 = 12'h024;
  localparam [KG_RB_AW-1:0] ADDR_TIMEOUT = 12'h028;
  localparam [KG_RB_AW-1:0] ADDR_CAP_DONE_COUNT = 12'h030;
  localparam [KG_RB_AW-1:0] ADDR_CAP_ABORT_COUNT = 12'h034;
  localparam [KG_RB_AW-1:0] ADDR_LOAD_DONE_COUNT = 12'h038;
  localparam [KG_RB_AW-1:0] ADDR_LOAD_ERR_COUNT = 12'h03C;
  localparam [KG_RB_AW-1:0] ADDR_CLIP_COUNT = 12'h040;

  localparam [15:0] SCALE0_RESET = 16'h0220;
  localparam [15:0] SCALE1_RESET = 16'h04C0;
  localparam [31:0] TIMEOUT_RESET = 32'd900240;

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
  input wire [1:0] state;
  input wire [2:0] abort_cause;
  input wire [16:0] progress;
  input wire snap_valid;
  input wire [7:0] snap_tag;
  input wire [1:0] snap_band;
  input wire snap_rate;
  input wire [KG_GEN_W-1:0] snap_gen;
  input wire [KG_SNAP_MS_MAX*KG_FLAG_W-1:0] snap_ms_flags;
  input wire [KG_ORIGIN_W-1:0] cap_origin;
  input wire [31:0] cap_done_count;
  input wire [31:0] cap_abort_count;
  input wire [31:0] load_done_count;
  input wire [31:0] load_err_count;
  input wire [17:0] clip_count;
  output reg [15:0] scale0;
  output reg [15:0] scale1;
  output reg [31:0] timeout;

  reg [31:0] origin_high_latch_q;
  reg [31:0] read_word;
  reg read_ok;
  reg write_ok;

  wire [31:0] origin_high = {cap_origin[KG_ORIGIN_FRAC_W-1:0], cap_origin[KG_ORIGIN_W-1-:16]};

  always @(*) begin
    read_ok   = 1'b1;
    read_word = 32'd0;
    case (rb_addr)
      ADDR_STATUS: read_word = {21'd0, abort_cause, 3'd0, snap_valid, 2'd0, state};
      ADDR_PROGRESS: read_word = {15'd0, progress};
      ADDR_SNAP_INFO:
      read_word = {snap_valid, 7'd0, snap_gen, 3'd0, snap_rate, 2'd0, snap_band, snap_tag};
      ADDR_SNAP_FLAGS_LO: read_word = snap_ms_flags[31:0];
      ADDR_SNAP_FLAGS_HI: read_word = snap_ms_flags[63:32];
      ADDR_ORIGIN_LO: read_word = cap_origin[KG_ORIGIN_FRAC_W+:32];
      ADDR_ORIGIN_HI: read_word = origin_high_latch_q;
      ADDR_SCALE0: read_word = {16'd0, scale0};
      ADDR_SCALE1: read_word = {16'd0, scale1};
      ADDR_TIMEOUT: read_word = timeout;
      ADDR_CAP_DONE_COUNT: read_word = cap_done_count;
      ADDR_CAP_ABORT_COUNT: read_word = cap_abort_count;
      ADDR_LOAD_DONE_COUNT: read_word = load_done_count;
      ADDR_LOAD_ERR_COUNT: read_word = load_err_count;
      ADDR_CLIP_COUNT: read_word = {14'd0, clip_count};
      default: read_ok = 1'b0;
    endcase
  end

  always @(*) begin
    case (rb_addr)
      ADDR_SCALE0, ADDR_SCALE1, ADDR_TIMEOUT: write_ok = (rb_wstrb == 4'hF);
      default: write_ok = 1'b0;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_ack <= 1'b0;
      rb_err <= 1'b0;
      rb_rdata <= 32'd0;
      scale0 <= SCALE0_RESET;
      scale1 <= SCALE1_RESET;
      timeout <= TIMEOUT_RESET;
      origin_high_latch_q <= 32'd0;
    end else begin
      rb_ack   <= rb_req;
      rb_err   <= 1'b0;
      rb_rdata <= 32'd0;
      if (rb_req) begin
        if (rb_write) begin
          rb_err <= ~write_ok;
          if (write_ok) begin
            case (rb_addr)
              ADDR_SCALE0: scale0 <= rb_wdata[15:0];
              ADDR_SCALE1: scale1 <= rb_wdata[15:0];
              default: timeout <= rb_wdata;
            endcase
          end
        end else begin
          rb_err   <= ~read_ok;
          rb_rdata <= read_ok ? read_word : 32'd0;
          if (rb_addr == ADDR_ORIGIN_LO) begin
            origin_high_latch_q <= origin_high;
          end
        end
      end
    end
  end

endmodule
