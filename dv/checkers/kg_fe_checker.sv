module kg_fe_checker #(
    parameter integer GAP_W = 12,
    parameter integer ACC_W = 14
) (
    input logic             clk,
    input logic             rst_n,
    input logic             fe_clk,
    input logic             fe_srst_n,
    input logic             fe_valid,
    input logic             wr_en,
    input logic [  GAP_W:0] wr_data,
    input logic             band_rst,
    input logic             smp_valid,
    input logic             smp_gap,
    input logic [      3:0] smp_i,
    input logic [      3:0] smp_q,
    input logic             marker_taken,
    input logic [GAP_W-1:0] marker_count,
    input logic             out_valid,
    input logic [     47:0] out_count,
    input logic             agc_en,
    input logic [ACC_W-1:0] agc_acc,
    input logic             agc_overload
);

  // a domain whose reset synchronizer powers up asserted sees no reset edge, and its flops keep
  // their random start values until its first clock edge, so checking starts once the reset
  // has been seen
  logic reset_seen_q = 1'b0;
  logic fe_reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  always_ff @(posedge fe_clk or negedge fe_srst_n) begin
    if (!fe_srst_n) fe_reset_seen_q <= 1'b1;
  end

  // stream spacing at the reader and at the output
  smp_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) smp_valid |=> !smp_valid [* 7]);

  out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) out_valid |=> !out_valid [* 7]);

  // a gap sample carries zero codes, not the codes of the entry it replaces
  gap_codes_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (smp_valid && smp_gap) |-> (smp_i == '0 && smp_q == '0));

  // gap conservation in the core: every marker count is paid in gap samples before the
  // next real sample
  logic [GAP_W:0] owed_q;
  logic [GAP_W:0] owed_now;
  assign owed_now = owed_q + (marker_taken ? {1'b0, marker_count} : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed_q <= '0;
    else if (band_rst) owed_q <= '0;
    else owed_q <= owed_now - {{GAP_W{1'b0}}, smp_valid && smp_gap};
  end

  gap_paid_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || band_rst)
      (smp_valid && smp_gap) |-> (owed_now != '0));

  gap_paid_before_sample :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || band_rst)
      (smp_valid && !smp_gap) |-> (owed_now == '0));

  // the band sample count moves by one per sample between breaks
  logic        seen_q;
  logic [47:0] last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_q <= 1'b0;
    else if (band_rst) seen_q <= 1'b0;
    else if (out_valid) seen_q <= 1'b1;
  end

  always_ff @(posedge clk) if (out_valid) last_q <= out_count;

  count_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || band_rst)
      (out_valid && seen_q) |-> (out_count == last_q + 1'b1));

  // agc step limit: one gain step per window, sixteen after an overloaded window
  logic             agc_en_q;
  logic [ACC_W-1:0] agc_acc_q;
  logic             agc_overload_q;
  logic [  ACC_W:0] agc_move;
  assign agc_move = (agc_acc >= agc_acc_q) ? agc_acc - agc_acc_q : agc_acc_q - agc_acc;
  localparam logic [ACC_W:0] AGC_STEP = 256;
  localparam logic [ACC_W:0] AGC_FAST_STEP = 4096;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_en_q       <= 1'b0;
      agc_acc_q      <= '0;
      agc_overload_q <= 1'b0;
    end else begin
      agc_en_q       <= agc_en;
      agc_acc_q      <= agc_acc;
      agc_overload_q <= agc_overload;
    end
  end

  agc_step_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (agc_en && agc_en_q) |-> (agc_move <= (agc_overload_q ? AGC_FAST_STEP : AGC_STEP)));

  // gap conservation at the writer: a marker carries exactly the drops since the last one
  logic [GAP_W+1:0] drops_q;
  logic             sample_written;
  logic             marker_written;
  logic [GAP_W+1:0] drops_now;
  assign sample_written = wr_en && !wr_data[GAP_W];
  assign marker_written = wr_en && wr_data[GAP_W];
  assign drops_now = drops_q + {{(GAP_W + 1) {1'b0}}, fe_valid && !sample_written};

  always_ff @(posedge fe_clk or negedge fe_srst_n) begin
    if (!fe_srst_n) drops_q <= '0;
    else if (marker_written) drops_q <= '0;
    else drops_q <= drops_now;
  end

  marker_count_exact :
  assert property (@(posedge fe_clk) disable iff (!fe_srst_n || !fe_reset_seen_q)
      marker_written |-> ((wr_data[GAP_W-1:0] == drops_now[GAP_W-1:0] && drops_now < (1 << GAP_W))
      || (wr_data[GAP_W-1:0] == '0 && drops_now >= (1 << GAP_W))));

  marker_not_empty :
  assert property (@(posedge fe_clk) disable iff (!fe_srst_n || !fe_reset_seen_q) marker_written |-> (drops_now != '0));

endmodule

bind kg_fe_band kg_fe_checker #(
    .GAP_W(GAP_W),
    .ACC_W(ACC_W)
) u_fe_checker (
    .clk(clk),
    .rst_n(rst_n),
    .fe_clk(fe_clk),
    .fe_srst_n(fe_srst_n),
    .fe_valid(fe_valid),
    .wr_en(wr_en & ~wr_full),
    .wr_data(wr_data),
    .band_rst(band_rst),
    .smp_valid(smp_valid),
    .smp_gap(smp_gap),
    .smp_i(smp_i),
    .smp_q(smp_q),
    .marker_taken(marker_taken),
    .marker_count(marker_count),
    .out_valid(out_valid),
    .out_count(out_count),
    .agc_en(agc_en),
    .agc_acc(agc_acc),
    .agc_overload(u_agc.prod_overload_q)
);
