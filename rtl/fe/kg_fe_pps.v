module kg_fe_pps (
    fe_clk,
    fe_srst_n,
    fe_valid,
    overlong_write,
    time_mark,
    pps_out,
    clk,
    rst_n,
    fe_rst_level,
    overlong_taken,
    hand_valid,
    hand_ready,
    hand_index,
    hand_width,
    report_valid,
    report_late,
    mark_valid,
    mark_index,
    overrun
);

  `include "kg_defs.vh"

  localparam integer TAG_W = 2;
  localparam integer HAND_W = TAG_W + KG_PPS_WIDTH_W + KG_CNT_W;
  localparam integer REPORT_W = TAG_W + 1;
  localparam integer MARK_W = TAG_W + KG_CNT_W;

  input wire fe_clk;
  input wire fe_srst_n;
  input wire fe_valid;
  input wire overlong_write;
  input wire time_mark;
  output reg pps_out;
  input wire clk;
  input wire rst_n;
  input wire fe_rst_level;
  input wire overlong_taken;
  input wire hand_valid;
  output wire hand_ready;
  input wire [KG_CNT_W-1:0] hand_index;
  input wire [KG_PPS_WIDTH_W-1:0] hand_width;
  output wire report_valid;
  output wire report_late;
  output wire mark_valid;
  output wire [KG_CNT_W-1:0] mark_index;
  output reg overrun;

  // fe timeline, the index of the next accepted sample
  reg [KG_CNT_W-1:0] fe_count_q;
  reg [TAG_W-1:0] fe_tag_q;

  always @(posedge fe_clk or negedge fe_srst_n) begin
    if (!fe_srst_n) begin
      fe_count_q <= {KG_CNT_W{1'b0}};
      fe_tag_q   <= {TAG_W{1'b0}};
    end else if (overlong_write) begin
      fe_count_q <= {KG_CNT_W{1'b0}};
      fe_tag_q   <= fe_tag_q + 1'b1;
    end else if (fe_valid) begin
      fe_count_q <= fe_count_q + 1'b1;
    end
  end

  // core timeline tag
  reg [TAG_W-1:0] core_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_tag_q <= {TAG_W{1'b0}};
    end else if (fe_rst_level) begin
      core_tag_q <= {TAG_W{1'b0}};
    end else if (overlong_taken) begin
      core_tag_q <= core_tag_q + 1'b1;
    end
  end

  // pulse handover, core to fe
  wire hand_dst_valid;
  wire [HAND_W-1:0] hand_dst_data;

  kg_lib_sync_handshake #(
      .WIDTH(HAND_W),
      .CLEAR_EITHER(1'b1)
  ) u_hand_sync (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_valid(hand_valid),
      .src_data ({core_tag_q, hand_width, hand_index}),
      .src_ready(hand_ready),
      .dst_clk  (fe_clk),
      .dst_rst_n(fe_srst_n),
      .dst_valid(hand_dst_valid),
      .dst_data (hand_dst_data)
  );

  wire [KG_CNT_W-1:0] new_index = hand_dst_data[KG_CNT_W-1:0];
  wire [KG_PPS_WIDTH_W-1:0] new_width = hand_dst_data[KG_CNT_W+:KG_PPS_WIDTH_W];
  wire [TAG_W-1:0] new_tag = hand_dst_data[HAND_W-1-:TAG_W];

  // held pulse, comparator and output
  reg held_q;
  reg [KG_CNT_W-1:0] target_q;
  reg [KG_PPS_WIDTH_W-1:0] width_q;
  reg [KG_PPS_WIDTH_W-1:0] left_q;
  reg report_pend_q;
  reg report_late_q;
  reg [TAG_W-1:0] report_tag_q;
  wire report_take;
  wire report_ready;

  wire [KG_CNT_W-1:0] ahead = target_q - fe_count_q;
  wire fire = held_q & fe_valid & ~overlong_write & (fe_count_q == target_q);
  wire late = held_q & ~overlong_write & ahead[KG_CNT_W-1];

  assign report_take = report_pend_q & report_ready;

  always @(posedge fe_clk or negedge fe_srst_n) begin
    if (!fe_srst_n) begin
      held_q        <= 1'b0;
      target_q      <= {KG_CNT_W{1'b0}};
      width_q       <= {KG_PPS_WIDTH_W{1'b0}};
      left_q        <= {KG_PPS_WIDTH_W{1'b0}};
      pps_out       <= 1'b0;
      report_pend_q <= 1'b0;
      report_late_q <= 1'b0;
      report_tag_q  <= {TAG_W{1'b0}};
    end else begin
      // a pulse of the old timeline is dropped at an overlong marker
      if (overlong_write || fire || late) begin
        held_q <= 1'b0;
      end else if (hand_dst_valid && (new_tag == fe_tag_q)) begin
        held_q   <= 1'b1;
        target_q <= new_index;
        width_q  <= new_width;
      end

      if (fire) begin
        pps_out <= 1'b1;
        left_q  <= width_q;
      end else if (pps_out && fe_valid) begin
        left_q <= left_q - 1'b1;
        if (left_q == {{(KG_PPS_WIDTH_W - 1) {1'b0}}, 1'b1}) begin
          pps_out <= 1'b0;
        end
      end

      if (fire || late) begin
        report_pend_q <= 1'b1;
        report_late_q <= late;
        report_tag_q  <= fe_tag_q;
      end else if (report_take) begin
        report_pend_q <= 1'b0;
      end
    end
  end

  // report, fe to core
  wire report_dst_valid;
  wire [REPORT_W-1:0] report_dst_data;

  kg_lib_sync_handshake #(
      .WIDTH(REPORT_W),
      .CLEAR_EITHER(1'b1)
  ) u_report_sync (
      .src_clk  (fe_clk),
      .src_rst_n(fe_srst_n),
      .src_valid(report_pend_q),
      .src_data ({report_tag_q, report_late_q}),
      .src_ready(report_ready),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_valid(report_dst_valid),
      .dst_data (report_dst_data)
  );

  // a transfer from another timeline is dropped
  assign report_valid = report_dst_valid & (report_dst_data[REPORT_W-1-:TAG_W] == core_tag_q);
  assign report_late  = report_dst_data[0];

  // time mark: the index is delayed beside the synchronizer, so the rise takes the index of
  // the edge at which the mark was first sampled
  wire mark_sync;
  reg mark_prev_q;
  reg [KG_CNT_W-1:0] mark_count_d1_q;
  reg [KG_CNT_W-1:0] mark_count_d2_q;
  reg [TAG_W-1:0] mark_tag_d1_q;
  reg [TAG_W-1:0] mark_tag_d2_q;

  kg_lib_sync_bit #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_mark_sync (
      .clk(fe_clk),
      .rst_n(fe_srst_n),
      .d(time_mark),
      .q(mark_sync)
  );

  always @(posedge fe_clk or negedge fe_srst_n) begin
    if (!fe_srst_n) begin
      mark_prev_q     <= 1'b0;
      mark_count_d1_q <= {KG_CNT_W{1'b0}};
      mark_count_d2_q <= {KG_CNT_W{1'b0}};
      mark_tag_d1_q   <= {TAG_W{1'b0}};
      mark_tag_d2_q   <= {TAG_W{1'b0}};
    end else begin
      mark_prev_q     <= mark_sync;
      mark_count_d1_q <= fe_count_q;
      mark_count_d2_q <= mark_count_d1_q;
      mark_tag_d1_q   <= fe_tag_q;
      mark_tag_d2_q   <= mark_tag_d1_q;
    end
  end

  wire mark_rise = mark_sync & ~mark_prev_q;
  wire mark_ready;
  wire mark_dst_valid;
  wire [MARK_W-1:0] mark_dst_data;

  kg_lib_sync_handshake #(
      .WIDTH(MARK_W),
      .CLEAR_EITHER(1'b1)
  ) u_mark_xfer (
      .src_clk  (fe_clk),
      .src_rst_n(fe_srst_n),
      .src_valid(mark_rise),
      .src_data ({mark_tag_d2_q, mark_count_d2_q}),
      .src_ready(mark_ready),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_valid(mark_dst_valid),
      .dst_data (mark_dst_data)
  );

  assign mark_valid = mark_dst_valid & (mark_dst_data[MARK_W-1-:TAG_W] == core_tag_q);
  assign mark_index = mark_dst_data[KG_CNT_W-1:0];

  // overruns cross as a toggle; it is cleared only by the core reset, so a front-end reset
  // alone leaves both ends of the toggle equal
  wire ovr_srst_n;
  reg  ovr_toggle_q;
  wire ovr_sync;
  reg  ovr_prev_q;

  kg_lib_sync_reset u_ovr_rst_sync (
      .clk(fe_clk),
      .arst_n(rst_n),
      .rst_n(ovr_srst_n)
  );

  always @(posedge fe_clk or negedge ovr_srst_n) begin
    if (!ovr_srst_n) begin
      ovr_toggle_q <= 1'b0;
    end else if (mark_rise && !mark_ready) begin
      ovr_toggle_q <= ~ovr_toggle_q;
    end
  end

  kg_lib_sync_bit #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_ovr_sync (
      .clk(clk),
      .rst_n(rst_n),
      .d(ovr_toggle_q),
      .q(ovr_sync)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovr_prev_q <= 1'b0;
      overrun    <= 1'b0;
    end else begin
      ovr_prev_q <= ovr_sync;
      overrun    <= ovr_sync ^ ovr_prev_q;
    end
  end

endmodule
