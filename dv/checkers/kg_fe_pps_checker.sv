module kg_fe_pps_checker (
    input logic        fe_clk,
    input logic        fe_srst_n,
    input logic        fe_valid,
    input logic        overlong_write,
    input logic [47:0] fe_count,
    input logic        held,
    input logic        fire,
    input logic        late,
    input logic        pps_out,
    input logic        hand_arrive,
    input logic        report_pend,
    input logic        clk,
    input logic        rst_n,
    input logic        band_rst,
    input logic        smp_valid,
    input logic [47:0] smp_count,
    input logic        overlong_taken
);

  logic reset_seen_q = 1'b0;
  logic fe_reset_seen_q = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_seen_q <= 1'b1;
  end

  always_ff @(posedge fe_clk or negedge fe_srst_n) begin
    if (!fe_srst_n) fe_reset_seen_q <= 1'b1;
  end

  // fe timeline against the core's count: every indexed sample is queued with its fe index,
  // an overlong marker queues a break, and the core pops one index per delivered sample and
  // drops the samples lost in the marker when it takes it
  localparam logic [48:0] BREAK = {1'b1, 48'd0};
  logic [48:0] indices[$];
  int unsigned compared = 0;

  always @(posedge fe_clk or negedge fe_srst_n) begin
    if (!fe_srst_n) begin
      indices.delete();
    end else if (overlong_write) begin
      indices.push_back(BREAK);
    end else if (fe_valid) begin
      indices.push_back({1'b0, fe_count});
    end
  end

  // a front-end reset empties the fifo at once but reaches band_rst two cycles later, so a
  // sample read just before it is not compared
  logic [2:0] fe_down_q = 3'b111;

  always @(posedge clk) fe_down_q <= {fe_down_q[1:0], !fe_srst_n};

  always @(posedge clk) begin
    if (rst_n && reset_seen_q && fe_reset_seen_q && !band_rst && (fe_down_q == 3'b000) &&
        fe_srst_n) begin
      if (smp_valid) begin
        if (indices.size() == 0) begin
          $error("fe timeline: core sample %0d with no fe sample queued", smp_count);
        end else if (indices[0][48]) begin
          $error("fe timeline: core sample %0d delivered across an overlong marker", smp_count);
        end else begin
          if (indices[0][47:0] != smp_count) begin
            $error("fe timeline: fe index %0d, core count %0d", indices[0][47:0], smp_count);
          end
          void'(indices.pop_front());
          compared++;
        end
      end
    end
    if (rst_n && overlong_taken) begin
      while (indices.size() > 0 && !indices[0][48]) void'(indices.pop_front());
      if (indices.size() > 0) void'(indices.pop_front());
    end
  end

  final $display("fe timeline checker: %0d samples compared", compared);

  // the fe side holds one pulse at a time and never raises a pulse that is already high
  assert property (@(posedge fe_clk) disable iff (!fe_srst_n || !fe_reset_seen_q)
      hand_arrive |-> !held);
  assert property (@(posedge fe_clk) disable iff (!fe_srst_n || !fe_reset_seen_q)
      fire |-> !pps_out);
  assert property (@(posedge fe_clk) disable iff (!fe_srst_n || !fe_reset_seen_q) !(fire && late));
  assert property (@(posedge fe_clk) disable iff (!fe_srst_n || !fe_reset_seen_q)
      (fire || late) |-> !report_pend);
  assert property (@(posedge fe_clk) disable iff (!fe_srst_n || !fe_reset_seen_q)
      (fire || late) |-> held);

endmodule

bind kg_fe_pps kg_fe_pps_checker u_fe_pps_checker (
    .fe_clk(fe_clk),
    .fe_srst_n(fe_srst_n),
    .fe_valid(fe_valid),
    .overlong_write(overlong_write),
    .fe_count(fe_count_q),
    .held(held_q),
    .fire(fire),
    .late(late),
    .pps_out(pps_out),
    .hand_arrive(hand_dst_valid && (new_tag == fe_tag_q) && !overlong_write),
    .report_pend(report_pend_q),
    .clk(clk),
    .rst_n(rst_n),
    .band_rst(u_reader.band_rst),
    .smp_valid(u_reader.smp_valid),
    .smp_count(u_reader.smp_count),
    .overlong_taken(overlong_taken)
);

// the fifo's writer sees a core reset at once: its pointers, its drop count and so any
// unsent gap marker are held clear while the core reset is asserted
module kg_fe_writer_reset_checker (
    input logic        fe_clk,
    input logic        rst_n,
    input logic        fe_srst_n,
    input logic [12:0] drop_count,
    input logic [ 4:0] wr_pointer
);

  // flops that power up inside an asserted reset see no reset edge and clear at their first
  // clock edge, so the values are checked from the second edge of a reset on
  logic writer_low_q = 1'b0;
  logic started_q = 1'b0;

  always @(posedge fe_clk) begin
    started_q <= 1'b1;
    if (!rst_n && started_q) begin
      assert (!fe_srst_n)
      else $error("fifo writer out of reset during a core reset");
      if (writer_low_q) begin
        assert ((drop_count == 13'd0) && (wr_pointer == 5'd0))
        else $error("fifo writer not cleared during a core reset");
      end
    end
    writer_low_q <= !fe_srst_n;
  end

endmodule

bind kg_fe_band kg_fe_writer_reset_checker u_fe_writer_reset_checker (
    .fe_clk(fe_clk),
    .rst_n(rst_n),
    .fe_srst_n(fe_srst_n),
    .drop_count(u_port.drop_q),
    .wr_pointer(u_fifo.wr_bin_q)
);
