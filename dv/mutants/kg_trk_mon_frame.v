module kg_trk_mon_frame (
    clk,
    rst_n,
    dump_take,
    dump_rec,
    wb_ok,
    chan_next,
    gen_f,
    start_valid,
    start_chan,
    start_cfg,
    chan_stop_valid,
    chan_stop_chan,
    recfg_valid,
    recfg_chan,
    recfg_spacing,
    mon_en,
    mon_w,
    mon_shift0,
    mon_shift1,
    mon_noise0,
    mon_noise1,
    queued,
    cfg_count,
    recfg_change,
    win_wr,
    win_wr_chan,
    window_end,
    skip_used,
    entry_valid,
    entry_data,
    overrun_event
);

  `include "kg_defs.vh"
  `include "kg_trk_defs.vh"

  // four channels keep the miter small, and neither mutated line depends on the count
  parameter integer NCH = 4;
  parameter integer NB = 2;
  // 0 lets chan_f change in any cycle, for a control
  parameter integer HELD = 1;

  input wire clk;
  input wire rst_n;
  input wire dump_take;
  input wire [KG_REC_W-1:0] dump_rec;
  input wire wb_ok;
  input wire [KG_CH_W-1:0] chan_next;
  input wire [KG_CHGEN_W-1:0] gen_f;
  input wire start_valid;
  input wire [KG_CH_W-1:0] start_chan;
  input wire [KG_CFG_W-1:0] start_cfg;
  input wire chan_stop_valid;
  input wire [KG_CH_W-1:0] chan_stop_chan;
  input wire recfg_valid;
  input wire [KG_CH_W-1:0] recfg_chan;
  input wire [KG_SPACING_W-1:0] recfg_spacing;
  input wire mon_en;
  input wire [3:0] mon_w;
  input wire [4:0] mon_shift0;
  input wire [4:0] mon_shift1;
  input wire [31:0] mon_noise0;
  input wire [31:0] mon_noise1;
  input wire [NCH-1:0] queued;
  output wire [NCH*TRK_MON_CFGCNT_W-1:0] cfg_count;
  output wire recfg_change;
  output wire win_wr;
  output wire [KG_CH_W-1:0] win_wr_chan;
  output wire window_end;
  output wire skip_used;
  output wire entry_valid;
  output wire [TRK_MON_ENTRY_W-1:0] entry_data;
  output wire overrun_event;

  // ph and chan_f as the tracking top drives them: ph wraps every 16 cycles from reset, and
  // chan_f changes only at the edge that ends ph 15 (kg_trk_lock); other inputs are free
  reg [3:0] ph;
  reg [KG_CH_W-1:0] chan_held;
  wire [KG_CH_W-1:0] chan_f = (HELD != 0) ? chan_held : chan_next;
  wire [KG_CH_W-1:0] win_chan;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph <= 4'd0;
      chan_held <= {KG_CH_W{1'b0}};
    end else begin
      ph <= ph + 4'd1;
      if (ph == TRK_PH_LAST) begin
        chan_held <= chan_next;
      end
    end
  end

  kg_trk_mon #(
      .NCH(NCH),
      .NB (NB)
  ) u_mon (
      .clk(clk),
      .rst_n(rst_n),
      .ph(ph),
      .dump_take(dump_take),
      .dump_rec(dump_rec),
      .wb_ok(wb_ok),
      .chan_f(chan_f),
      .gen_f(gen_f),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_cfg(start_cfg),
      .chan_stop_valid(chan_stop_valid),
      .chan_stop_chan(chan_stop_chan),
      .recfg_valid(recfg_valid),
      .recfg_chan(recfg_chan),
      .recfg_spacing(recfg_spacing),
      .mon_en(mon_en),
      .mon_w(mon_w),
      .mon_shift0(mon_shift0),
      .mon_shift1(mon_shift1),
      .mon_noise0(mon_noise0),
      .mon_noise1(mon_noise1),
      .queued(queued),
      .cfg_count(cfg_count),
      .recfg_change(recfg_change),
      .win_wr(win_wr),
      .win_wr_chan(win_chan),
      .window_end(window_end),
      .skip_used(skip_used),
      .entry_valid(entry_valid),
      .entry_data(entry_data),
      .overrun_event(overrun_event)
  );

  // the top reads neither, so the channel is shown only with its write
  assign win_wr_chan = win_wr ? win_chan : {KG_CH_W{1'b0}};

endmodule
