module kg_ic_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        band_rst,
    input logic        in_valid,
    input logic [47:0] in_count,
    input logic [ 3:0] in_flags,
    input logic        out_valid,
    input logic [47:0] out_count,
    input logic [ 3:0] out_flags,
    input logic [ 1:0] evt,
    input logic        band_req,
    input logic        rb_ack,
    input logic [ 1:0] notch_busy,
    input logic [ 1:0] coef_valid,
    input logic        notch0_valid,
    input logic        notch0_engaged,
    input logic [15:0] notch0_out,
    input logic [15:0] notch0_shadow
);

  // flops behind a reset synchronizer that powers up asserted keep their random start values
  // until the first clock edge, so checking starts once the reset has been seen
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  // the stream keeps its spacing, and every sample leaves four cycles after it came
  in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) in_valid |=> !in_valid [* 7]);

  out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) out_valid |=> !out_valid [* 7]);

  out_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q || band_rst)
      (in_valid && !band_rst) |-> ##4 (out_valid || $past(
      band_rst, 1
  ) || $past(
      band_rst, 2
  ) || $past(
      band_rst, 3
  )));

  // only the settle flag is added on the way
  out_from_input :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) out_valid |-> ($past(
      in_valid, 4
  ) && out_count == $past(
      in_count, 4
  ) && out_flags[2:0] == $past(
      in_flags[2:0], 4
  ) && (out_flags[3] || !$past(
      in_flags[3], 4
  ))));

  // an engage or release belongs to the sample that left two or three cycles before
  event_after_sample :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) (evt != 2'b00) |-> ($past(
      out_valid, 2
  ) || $past(
      out_valid, 3
  )));

  // a notch finishes the update of one sample before the next one reaches it
  notch0_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) in_valid |-> !notch_busy[0]);

  notch1_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) $past(
      in_valid, 1
  ) |-> !notch_busy[1]);

  // while notch 0 is engaged, notch 1 filters exactly the samples it passes on
  notch0_shadow_applied :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      (notch0_valid && $past(notch0_engaged)) |-> notch0_shadow == notch0_out);

  // every answer belongs to a request for this band two cycles before
  answer_after_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) rb_ack |-> $past(band_req, 2));

  // the two notches never meet at the shared CORDIC
  cordic_shared :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) !(&coef_valid));

endmodule

bind kg_ic_band kg_ic_checker u_ic_checker (
    .clk(clk),
    .rst_n(rst_n),
    .band_rst(band_rst),
    .in_valid(in_valid),
    .in_count(in_count),
    .in_flags(in_flags),
    .out_valid(out_valid),
    .out_count(out_count),
    .out_flags(out_flags),
    .evt(evt),
    .band_req(rb_req && (rb_addr[KG_RB_AW-1:KG_BAND_WIN_LOG2] == BAND[KG_RB_AW-KG_BAND_WIN_LOG2-1:0])),
    .rb_ack(rb_ack),
    .notch_busy({
      g_notch[1].u_notch.a_valid |
      g_notch[1].u_notch.b_valid |
      g_notch[1].u_notch.c1_valid |
      g_notch[1].u_notch.c2_valid |
      g_notch[1].u_notch.d_valid |
      g_notch[1].u_notch.e_valid |
      g_notch[1].u_notch.coef_valid |
      g_notch[1].u_notch.u_products.u_p_i.low_valid |
      g_notch[1].u_notch.u_products.u_p_i.out_valid,
      g_notch[0].u_notch.a_valid |
      g_notch[0].u_notch.b_valid |
      g_notch[0].u_notch.c1_valid |
      g_notch[0].u_notch.c2_valid |
      g_notch[0].u_notch.d_valid |
      g_notch[0].u_notch.e_valid |
      g_notch[0].u_notch.coef_valid |
      g_notch[0].u_notch.u_products.u_p_i.low_valid |
      g_notch[0].u_notch.u_products.u_p_i.out_valid
    }),
    .coef_valid(coef_valid),
    .notch0_valid(g_notch[0].u_notch.out_valid),
    .notch0_engaged(g_notch[0].u_notch.engaged),
    .notch0_out({g_notch[0].u_notch.out_i, g_notch[0].u_notch.out_q}),
    .notch0_shadow({g_notch[0].u_notch.shadow_i, g_notch[0].u_notch.shadow_q})
);
