module kg_corr_regs (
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
    host_req,
    host_op,
    host_chan,
    host_band,
    host_block,
    host_timeline,
    host_payload,
    host_done,
    host_err,
    ho_config,
    ho_aiding,
    dead_timeout,
    band_count,
    band_in_reset,
    band_idle,
    ch_sched,
    ch_run,
    ch_band,
    ch_next,
    ch_in_lane,
    ch_gen,
    ch_sticky,
    cmd_pend,
    upd_pend,
    clr_valid,
    clr_chan,
    clr_bits,
    deadline_count,
    late_ev,
    missed_count,
    desc_stop_ev,
    overrun_ev,
    ignored_count
);

  `include "kg_defs.vh"
  `include "kg_corr_cmd.vh"

  parameter integer NB = 2;
  parameter integer NCH = 64;
  parameter integer NLANE = 4;

  localparam integer CH_AW = (NCH > 1) ? $clog2(NCH) : 1;

  localparam integer STICKY_W = 5;
  localparam integer IDLE_W = 24;
  localparam integer CNT_W = 32;
  localparam integer LANE_CNT_W = $clog2(NLANE + 2);

  localparam [KG_RB_AW-1:0] A_CODE_FRAC = 12'h000;
  localparam [KG_RB_AW-1:0] A_CODE_CHIP = 12'h004;
  localparam [KG_RB_AW-1:0] A_CODE_RATE = 12'h008;
  localparam [KG_RB_AW-1:0] A_CARR_PHASE = 12'h00C;
  localparam [KG_RB_AW-1:0] A_CARR_RATE = 12'h010;
  localparam [KG_RB_AW-1:0] A_AIDING = 12'h014;
  localparam [KG_RB_AW-1:0] A_BLOCK_LO = 12'h018;
  localparam [KG_RB_AW-1:0] A_BLOCK_HI = 12'h01C;
  localparam [KG_RB_AW-1:0] A_CONFIG = 12'h020;
  localparam [KG_RB_AW-1:0] A_TIMELINE = 12'h024;
  localparam [KG_RB_AW-1:0] A_CMD = 12'h028;
  localparam [KG_RB_AW-1:0] A_HO_CONFIG = 12'h040;
  localparam [KG_RB_AW-1:0] A_HO_AIDING = 12'h048;
  localparam [KG_RB_AW-1:0] A_DEAD_TIMEOUT = 12'h050;
  localparam [KG_RB_AW-1:0] A_CNT_DEADLINE = 12'h060;
  localparam [KG_RB_AW-1:0] A_CNT_LATE = 12'h064;
  localparam [KG_RB_AW-1:0] A_CNT_MISSED = 12'h068;
  localparam [KG_RB_AW-1:0] A_CNT_OVERRUN = 12'h06C;
  localparam [KG_RB_AW-1:0] A_CNT_EPOCH_IGN = 12'h070;
  localparam [KG_RB_AW-1:0] A_BAND_BLOCK = 12'h080;
  localparam [KG_RB_AW-1:0] A_BAND_STATUS = 12'h088;
  localparam [KG_RB_AW-1:0] A_CHAN = 12'h100;
  localparam [31:0] HO_CONFIG_RESET = 32'h1008_0000;
  localparam [IDLE_W-1:0] DEAD_TIMEOUT_RESET = 24'h01_0000;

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
  output reg host_req;
  output reg [1:0] host_op;
  output reg [KG_CH_W-1:0] host_chan;
  output wire [1:0] host_band;
  output wire [KG_BLK_W-1:0] host_block;
  output wire [KG_GEN_W-1:0] host_timeline;
  output wire [CMD_W-1:0] host_payload;
  input wire host_done;
  input wire host_err;
  output wire [NB*32-1:0] ho_config;
  output wire [NB*32-1:0] ho_aiding;
  output reg [IDLE_W-1:0] dead_timeout;
  input wire [NB*KG_BLK_W-1:0] band_count;
  input wire [NB-1:0] band_in_reset;
  input wire [NB-1:0] band_idle;
  input wire [NCH-1:0] ch_sched;
  input wire [NCH-1:0] ch_run;
  input wire [NCH-1:0] ch_band;
  input wire [NCH*KG_BLK_W-1:0] ch_next;
  input wire [NCH-1:0] ch_in_lane;
  input wire [NCH*KG_CHGEN_W-1:0] ch_gen;
  input wire [NCH*STICKY_W-1:0] ch_sticky;
  input wire [NCH-1:0] cmd_pend;
  input wire [NCH-1:0] upd_pend;
  output reg clr_valid;
  output reg [KG_CH_W-1:0] clr_chan;
  output reg [STICKY_W-1:0] clr_bits;
  input wire [LANE_CNT_W-1:0] deadline_count;
  input wire late_ev;
  input wire [KG_CH_W:0] missed_count;
  input wire desc_stop_ev;
  input wire overrun_ev;
  input wire [1:0] ignored_count;

  integer b;

  // staging
  reg [31:0] code_frac_q;
  reg [15:0] code_chip_q;
  reg [31:0] code_rate_q;
  reg [31:0] carr_phase_q;
  reg [31:0] carr_rate_q;
  reg [31:0] aiding_q;
  reg [31:0] block_lo_q;
  reg [4:0] block_hi_q;
  reg [5:0] cfg_code_q;
  reg [1:0] cfg_band_q;
  reg [4:0] cfg_e_q;
  reg [4:0] cfg_v_q;
  reg [4:0] cfg_ovl_q;
  reg [7:0] timeline_q;
  reg [31:0] ho_config_q[0:NB-1];
  reg [31:0] ho_aiding_q[0:NB-1];

  // counters
  reg [CNT_W-1:0] cnt_deadline_q;
  reg [CNT_W-1:0] cnt_late_q;
  reg [CNT_W-1:0] cnt_missed_q;
  reg [CNT_W-1:0] cnt_overrun_q;
  reg [CNT_W-1:0] cnt_ignored_q;

  // decode
  wire full_word = (rb_wstrb == 4'hF);
  localparam integer CHAN_IDX_W = KG_RB_AW - 3;
  wire chan_area = (rb_addr >= A_CHAN) & (rb_addr[1:0] == 2'b00);
  wire [CHAN_IDX_W-1:0] chan_index = rb_addr[KG_RB_AW-1:3] - A_CHAN[KG_RB_AW-1:3];
  wire chan_ok = chan_area & (chan_index < NCH[CHAN_IDX_W-1:0]);
  wire chan_block_reg = rb_addr[2];
  wire [KG_CH_W-1:0] chan_sel = chan_index[KG_CH_W-1:0];
  // a channel at or past NCH reads nothing, so the low bits of the number index the arrays
  wire [CH_AW-1:0] chan_row = chan_index[CH_AW-1:0];
  wire band_sel = rb_addr[2];
  wire band_ok = (NB > 1) | ~band_sel;
  wire band_index = band_sel & band_ok;

  reg [31:0] chan_status;

  always @(*) begin
    chan_status = 32'd0;
    chan_status[0] = ch_sched[chan_row];
    chan_status[1] = ch_run[chan_row];
    chan_status[2] = cmd_pend[chan_row];
    chan_status[3] = upd_pend[chan_row];
    chan_status[4] = ch_in_lane[chan_row];
    chan_status[12:8] = ch_sticky[chan_row*STICKY_W+:STICKY_W];
    chan_status[23:16] = ch_gen[chan_row*KG_CHGEN_W+:KG_CHGEN_W];
    chan_status[25:24] = {1'b0, ch_band[chan_row]};
  end

  reg [31:0] band_status;

  always @(*) begin
    band_status = 32'd0;
    for (b = 0; b < NB; b = b + 1) begin
      band_status[2*b]   = band_in_reset[b];
      band_status[2*b+1] = band_idle[b];
    end
  end

  reg hit;
  reg [31:0] rdata;

  always @(*) begin
    hit   = 1'b1;
    rdata = 32'd0;
    case (rb_addr)
      A_CODE_FRAC: rdata = code_frac_q;
      A_CODE_CHIP: rdata = {16'd0, code_chip_q};
      A_CODE_RATE: rdata = code_rate_q;
      A_CARR_PHASE: rdata = carr_phase_q;
      A_CARR_RATE: rdata = carr_rate_q;
      A_AIDING: rdata = aiding_q;
      A_BLOCK_LO: rdata = block_lo_q;
      A_BLOCK_HI: rdata = {27'd0, block_hi_q};
      A_CONFIG:
      rdata = {3'd0, cfg_v_q, 3'd0, cfg_e_q, 1'd0, cfg_ovl_q, cfg_band_q, 2'd0, cfg_code_q};
      A_TIMELINE: rdata = {24'd0, timeline_q};
      A_CMD: rdata = 32'd0;
      A_HO_CONFIG, A_HO_CONFIG + 12'h004: begin
        hit   = band_ok;
        rdata = ho_config_q[band_index];
      end
      A_HO_AIDING, A_HO_AIDING + 12'h004: begin
        hit   = band_ok;
        rdata = ho_aiding_q[band_index];
      end
      A_DEAD_TIMEOUT: rdata = {8'd0, dead_timeout};
      A_CNT_DEADLINE: rdata = cnt_deadline_q;
      A_CNT_LATE: rdata = cnt_late_q;
      A_CNT_MISSED: rdata = cnt_missed_q;
      A_CNT_OVERRUN: rdata = cnt_overrun_q;
      A_CNT_EPOCH_IGN: rdata = cnt_ignored_q;
      A_BAND_BLOCK, A_BAND_BLOCK + 12'h004: begin
        hit   = band_ok;
        rdata = band_count[band_index*KG_BLK_W+:32];
      end
      A_BAND_STATUS: rdata = band_status;
      default: begin
        hit   = chan_ok;
        rdata = chan_block_reg ? ch_next[chan_row*KG_BLK_W+:32] : chan_status;
      end
    endcase
  end

  wire is_cmd = (rb_addr == A_CMD);
  wire read_only = ((rb_addr >= A_CNT_DEADLINE) & (rb_addr < A_CHAN)) | (chan_area & chan_block_reg);
  wire wr_ok = rb_req & rb_write & hit & full_word & ~read_only;

  // command requests wait for the mailbox
  reg cmd_wait_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_ack <= 1'b0;
      rb_err <= 1'b0;
      rb_rdata <= 32'd0;
      host_req <= 1'b0;
      host_op <= 2'd0;
      host_chan <= {KG_CH_W{1'b0}};
      cmd_wait_q <= 1'b0;
      clr_valid <= 1'b0;
      clr_chan <= {KG_CH_W{1'b0}};
      clr_bits <= {STICKY_W{1'b0}};
      code_frac_q <= 32'd0;
      code_chip_q <= 16'd0;
      code_rate_q <= 32'd0;
      carr_phase_q <= 32'd0;
      carr_rate_q <= 32'd0;
      aiding_q <= 32'd0;
      block_lo_q <= 32'd0;
      block_hi_q <= 5'd0;
      cfg_code_q <= 6'd0;
      cfg_band_q <= 2'd0;
      cfg_e_q <= 5'd0;
      cfg_v_q <= 5'd0;
      cfg_ovl_q <= 5'd0;
      timeline_q <= 8'd0;
      for (b = 0; b < NB; b = b + 1) begin
        ho_config_q[b] <= HO_CONFIG_RESET;
        ho_aiding_q[b] <= 32'd0;
      end
      dead_timeout <= DEAD_TIMEOUT_RESET;
    end else begin
      rb_ack <= 1'b0;
      rb_err <= 1'b0;
      rb_rdata <= 32'd0;
      host_req <= 1'b0;
      clr_valid <= 1'b0;

      if (cmd_wait_q) begin
        if (host_done) begin
          cmd_wait_q <= 1'b0;
          rb_ack <= 1'b1;
          rb_err <= host_err;
        end
      end else if (rb_req) begin
        if (wr_ok & is_cmd) begin
          host_req <= 1'b1;
          host_op <= rb_wdata[9:8];
          host_chan <= rb_wdata[KG_CH_W-1:0];
          cmd_wait_q <= 1'b1;
        end else begin
          rb_ack   <= 1'b1;
          rb_err   <= ~hit | (rb_write & (~full_word | read_only));
          rb_rdata <= (rb_write | ~hit) ? 32'd0 : rdata;
        end
        if (wr_ok) begin
          case (rb_addr)
            A_CODE_FRAC: code_frac_q <= rb_wdata;
            A_CODE_CHIP: code_chip_q <= rb_wdata[15:0];
            A_CODE_RATE: code_rate_q <= rb_wdata;
            A_CARR_PHASE: carr_phase_q <= rb_wdata;
            A_CARR_RATE: carr_rate_q <= rb_wdata;
            A_AIDING: aiding_q <= rb_wdata;
            A_BLOCK_LO: block_lo_q <= rb_wdata;
            A_BLOCK_HI: block_hi_q <= rb_wdata[4:0];
            A_CONFIG: begin
              cfg_code_q <= rb_wdata[5:0];
              cfg_band_q <= rb_wdata[9:8];
              cfg_e_q <= rb_wdata[20:16];
              cfg_v_q <= rb_wdata[28:24];
              cfg_ovl_q <= rb_wdata[14:10];
            end
            A_TIMELINE: timeline_q <= rb_wdata[7:0];
            A_HO_CONFIG, A_HO_CONFIG + 12'h004: ho_config_q[band_index] <= rb_wdata;
            A_HO_AIDING, A_HO_AIDING + 12'h004: ho_aiding_q[band_index] <= rb_wdata;
            A_DEAD_TIMEOUT: dead_timeout <= rb_wdata[IDLE_W-1:0];
            default: begin
              if (chan_ok & ~chan_block_reg) begin
                clr_valid <= 1'b1;
                clr_chan  <= chan_sel;
                clr_bits  <= rb_wdata[12:8];
              end
            end
          endcase
        end
      end
    end
  end

  // counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_deadline_q <= {CNT_W{1'b0}};
      cnt_late_q <= {CNT_W{1'b0}};
      cnt_missed_q <= {CNT_W{1'b0}};
      cnt_overrun_q <= {CNT_W{1'b0}};
      cnt_ignored_q <= {CNT_W{1'b0}};
    end else begin
      cnt_deadline_q <= cnt_deadline_q + {{(CNT_W - LANE_CNT_W) {1'b0}}, deadline_count};
      cnt_late_q <= cnt_late_q + {{(CNT_W - 1) {1'b0}}, late_ev};
      cnt_missed_q <= cnt_missed_q + {{(CNT_W - KG_CH_W - 1) {1'b0}}, missed_count} +
          {{(CNT_W - 1) {1'b0}}, desc_stop_ev};
      cnt_overrun_q <= cnt_overrun_q + {{(CNT_W - 1) {1'b0}}, overrun_ev};
      cnt_ignored_q <= cnt_ignored_q + {{(CNT_W - 2) {1'b0}}, ignored_count};
    end
  end

  // command staging to the mailbox
  assign host_band = cfg_band_q;
  assign host_block = {block_hi_q, block_lo_q};
  assign host_timeline = timeline_q;

  reg [CMD_W-1:0] payload;

  always @(*) begin
    payload = {CMD_W{1'b0}};
    payload[CMD_FRAC+:KG_CPH_FRAC_W] = code_frac_q;
    payload[CMD_CHIP+:16] = code_chip_q;
    payload[CMD_CODE_RATE+:KG_NCO_W] = code_rate_q;
    payload[CMD_CARR_PHASE+:KG_NCO_W] = carr_phase_q;
    payload[CMD_CARR_RATE+:KG_NCO_W] = carr_rate_q;
    payload[CMD_AIDING+:KG_NCO_W] = aiding_q;
    payload[CMD_CODE_ID+:KG_CODE_ID_W] = cfg_code_q;
    payload[CMD_SPC_E+:5] = cfg_e_q;
    payload[CMD_SPC_V+:5] = cfg_v_q;
    payload[CMD_OVL+:5] = cfg_ovl_q;
  end

  assign host_payload = payload;

  genvar g;
  generate
    for (g = 0; g < NB; g = g + 1) begin : g_band
      assign ho_config[g*32+:32] = ho_config_q[g];
      assign ho_aiding[g*32+:32] = ho_aiding_q[g];
    end
  endgenerate

endmodule
