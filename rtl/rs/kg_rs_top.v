module kg_rs_top (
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
    in_valid,
    in_i,
    in_q,
    in_flags,
    in_count,
    band_rst,
    timeline_gen,
    cap_start,
    cap_band,
    cap_rate,
    cap_freq,
    cap_tag,
    cap_done,
    cap_abort,
    cap_origin,
    ld_req,
    ld_wr_valid,
    ld_wr_addr,
    ld_wr_data,
    ld_done,
    ld_err,
    snap_valid,
    snap_tag,
    snap_band,
    snap_rate,
    snap_gen,
    snap_ms_flags,
    snap_rd_en,
    snap_rd_addr,
    snap_rd_data
);

  `include "kg_defs.vh"

  parameter integer NB = 2;
  parameter integer FFT_LOG2_MAX = 14;

  localparam integer MIX_W = 10;
  localparam integer X_W = 13;
  localparam integer STATE_W = 2;

  input wire clk;
  input wire rst_n;
  input wire rb_req;
  input wire rb_write;
  input wire [KG_RB_AW-1:0] rb_addr;
  input wire [KG_RB_DW-1:0] rb_wdata;
  input wire [3:0] rb_wstrb;
  output wire rb_ack;
  output wire rb_err;
  output wire [KG_RB_DW-1:0] rb_rdata;
  input wire [NB-1:0] in_valid;
  input wire [NB*KG_SMP_W-1:0] in_i;
  input wire [NB*KG_SMP_W-1:0] in_q;
  input wire [NB*KG_FLAG_W-1:0] in_flags;
  input wire [NB*KG_CNT_W-1:0] in_count;
  input wire [NB-1:0] band_rst;
  input wire [NB*KG_GEN_W-1:0] timeline_gen;
  input wire cap_start;
  input wire [1:0] cap_band;
  input wire cap_rate;
  input wire [KG_NCO_W-1:0] cap_freq;
  input wire [7:0] cap_tag;
  output wire cap_done;
  output wire cap_abort;
  output wire [KG_ORIGIN_W-1:0] cap_origin;
  input wire ld_req;
  input wire ld_wr_valid;
  input wire [KG_SNAP_AW-1:0] ld_wr_addr;
  input wire [KG_SNAP_WORD_W-1:0] ld_wr_data;
  input wire ld_done;
  input wire ld_err;
  output wire snap_valid;
  output wire [7:0] snap_tag;
  output wire [1:0] snap_band;
  output wire snap_rate;
  output wire [KG_GEN_W-1:0] snap_gen;
  output wire [KG_SNAP_MS_MAX*KG_FLAG_W-1:0] snap_ms_flags;
  input wire snap_rd_en;
  input wire [KG_SNAP_AW-1:0] snap_rd_addr;
  output wire [KG_SNAP_WORD_W-1:0] snap_rd_data;

  // a build without 16,384-point transforms captures at rate 0 only
  wire start_rate = (FFT_LOG2_MAX >= 14) ? cap_rate : 1'b0;

  wire clear;
  wire capturing;
  wire loading;
  wire [1:0] band;
  wire rate;
  wire [KG_NCO_W-1:0] freq;
  wire [2:0] abort_cause;
  wire [31:0] cap_done_count;
  wire [31:0] cap_abort_count;
  wire [31:0] load_done_count;
  wire [31:0] load_err_count;
  wire [15:0] scale0;
  wire [15:0] scale1;
  wire [31:0] timeout;
  wire last_written;
  wire [16:0] progress;
  wire [17:0] clip_count;

  // band select
  reg sel_valid_q;
  reg [KG_SMP_W-1:0] sel_i_q;
  reg [KG_SMP_W-1:0] sel_q_q;
  reg [KG_FLAG_W-1:0] sel_flags_q;
  reg [KG_CNT_W-1:0] sel_count_q;

  reg band_valid;
  reg [KG_SMP_W-1:0] band_i;
  reg [KG_SMP_W-1:0] band_q;
  reg [KG_FLAG_W-1:0] band_flags;
  reg [KG_CNT_W-1:0] band_count;
  integer b;

  always @(*) begin
    band_valid = 1'b0;
    band_i = {KG_SMP_W{1'b0}};
    band_q = {KG_SMP_W{1'b0}};
    band_flags = {KG_FLAG_W{1'b0}};
    band_count = {KG_CNT_W{1'b0}};
    for (b = 0; b < NB; b = b + 1) begin
      if (band == b[1:0]) begin
        band_valid = in_valid[b];
        band_i = in_i[b*KG_SMP_W+:KG_SMP_W];
        band_q = in_q[b*KG_SMP_W+:KG_SMP_W];
        band_flags = in_flags[b*KG_FLAG_W+:KG_FLAG_W];
        band_count = in_count[b*KG_CNT_W+:KG_CNT_W];
      end
    end
  end

  wire take = capturing & ~clear & band_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
    end else begin
      sel_valid_q <= take;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      sel_i_q <= band_i;
      sel_q_q <= band_q;
      sel_flags_q <= band_flags;
      sel_count_q <= band_count;
    end
  end

  kg_rs_ctrl #(
      .NB(NB)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .band_rst(band_rst),
      .timeline_gen(timeline_gen),
      .band_valid(in_valid),
      .timeout(timeout),
      .cap_start(cap_start),
      .cap_band(cap_band),
      .cap_rate(start_rate),
      .cap_freq(cap_freq),
      .cap_tag(cap_tag),
      .ld_req(ld_req),
      .ld_done(ld_done),
      .ld_err(ld_err),
      .sample_valid(sel_valid_q),
      .sample_count(sel_count_q),
      .last_written(last_written),
      .clear(clear),
      .capturing(capturing),
      .loading(loading),
      .band(band),
      .rate(rate),
      .freq(freq),
      .cap_done(cap_done),
      .cap_abort(cap_abort),
      .cap_origin(cap_origin),
      .snap_valid(snap_valid),
      .snap_tag(snap_tag),
      .snap_band(snap_band),
      .snap_rate(snap_rate),
      .snap_gen(snap_gen),
      .abort_cause(abort_cause),
      .cap_done_count(cap_done_count),
      .cap_abort_count(cap_abort_count),
      .load_done_count(load_done_count),
      .load_err_count(load_err_count)
  );

  // datapath, cleared at every capture or load start
  wire dp_rate = clear ? start_rate : rate;
  wire mix_valid;
  wire signed [MIX_W-1:0] mix_i;
  wire signed [MIX_W-1:0] mix_q;
  wire [KG_FLAG_W-1:0] mix_flags;

  kg_rs_mixer u_mixer (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .freq(freq),
      .in_valid(sel_valid_q),
      .in_i(sel_i_q),
      .in_q(sel_q_q),
      .in_flags(sel_flags_q),
      .out_valid(mix_valid),
      .out_i(mix_i),
      .out_q(mix_q),
      .out_flags(mix_flags)
  );

  wire pre_valid;
  wire signed [X_W-1:0] pre_i;
  wire signed [X_W-1:0] pre_q;
  wire [KG_FLAG_W-1:0] pre_flags;

  kg_rs_prefilter u_prefilter (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .rate(dp_rate),
      .in_valid(mix_valid),
      .in_i(mix_i),
      .in_q(mix_q),
      .in_flags(mix_flags),
      .out_valid(pre_valid),
      .out_i(pre_i),
      .out_q(pre_q),
      .out_flags(pre_flags)
  );

  wire int_valid;
  wire [KG_CODE_W-1:0] int_i;
  wire [KG_CODE_W-1:0] int_q;
  wire [KG_FLAG_W-1:0] int_flags;
  wire [1:0] int_clip;

  kg_rs_farrow u_farrow (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .rate(dp_rate),
      .scale(rate ? scale1 : scale0),
      .in_valid(pre_valid),
      .in_i(pre_i),
      .in_q(pre_q),
      .in_flags(pre_flags),
      .out_valid(int_valid),
      .out_i(int_i),
      .out_q(int_q),
      .out_flags(int_flags),
      .out_clip(int_clip)
  );

  wire pack_wr_en;
  wire [KG_SNAP_AW-1:0] pack_wr_addr;
  wire [KG_SNAP_WORD_W-1:0] pack_wr_data;

  kg_rs_pack u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .rate(dp_rate),
      .in_valid(int_valid & capturing),
      .in_i(int_i),
      .in_q(int_q),
      .in_flags(int_flags),
      .in_clip(int_clip),
      .wr_en(pack_wr_en),
      .wr_addr(pack_wr_addr),
      .wr_data(pack_wr_data),
      .last_written(last_written),
      .ms_flags(snap_ms_flags),
      .progress(progress),
      .clip_count(clip_count)
  );

  kg_rs_snap u_snap (
      .clk(clk),
      .rst_n(rst_n),
      .cap_wr_en(pack_wr_en & capturing),
      .cap_wr_addr(pack_wr_addr),
      .cap_wr_data(pack_wr_data),
      .ld_wr_en(ld_wr_valid & loading & ~clear),
      .ld_wr_addr(ld_wr_addr),
      .ld_wr_data(ld_wr_data),
      .rd_en(snap_rd_en),
      .rd_addr(snap_rd_addr),
      .rd_data(snap_rd_data)
  );

  wire [STATE_W-1:0] state = {loading, capturing};

  kg_rs_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .rb_req(rb_req),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack),
      .rb_err(rb_err),
      .rb_rdata(rb_rdata),
      .state(state),
      .abort_cause(abort_cause),
      .progress(progress),
      .snap_valid(snap_valid),
      .snap_tag(snap_tag),
      .snap_band(snap_band),
      .snap_rate(snap_rate),
      .snap_gen(snap_gen),
      .snap_ms_flags(snap_ms_flags),
      .cap_origin(cap_origin),
      .cap_done_count(cap_done_count),
      .cap_abort_count(cap_abort_count),
      .load_done_count(load_done_count),
      .load_err_count(load_err_count),
      .clip_count(clip_count),
      .scale0(scale0),
      .scale1(scale1),
      .timeout(timeout)
  );

endmodule
