module kg_host_dma_wr (
    clk,
    rst_n,
    drain,
    ring_base,
    ring_size,
    ring_rd,
    ring_enable,
    ring_restart,
    ring_cfg_wr,
    ring_wr,
    ring_stopped,
    ring_resp,
    ring_drop_inc,
    dma_evt,
    idle,
    res_empty,
    res_valid,
    res_ready,
    res_rec,
    dump_valid,
    dump_rec,
    meas_valid,
    meas_rec,
    time_valid,
    time_ready,
    time_rec,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_wdata,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_bready
);

  `include "kg_defs.vh"

  localparam integer NRING = 3;
  localparam integer RING_RES = 0;
  localparam integer RING_DUMP = 1;
  localparam integer RING_MEAS = 2;
  localparam integer BASE_W = KG_AXI_AW - 6;
  localparam integer SIZE_W = 5;
  localparam integer IDX_W = 32;
  localparam integer SLOT_W = 16;
  localparam integer FIFO_LOG2 = 3;
  localparam integer OUT_W = 4;
  localparam integer BEAT_W = 2;
  localparam integer DMA_EVT_W = 6;
  localparam [OUT_W-1:0] OUT_LIMIT = 4'd8;
  localparam [1:0] ID_RES = 2'd0;
  localparam [1:0] ID_DUMP = 2'd1;
  localparam [1:0] ID_MEAS = 2'd2;
  localparam [1:0] SRC_TIME = 2'd3;
  localparam [BEAT_W-1:0] BEAT_LAST = 2'd3;

  // dma event bits, in interrupt order
  localparam integer EVT_RESULT = 0;
  localparam integer EVT_RING_ERR = 1;
  localparam integer EVT_DUMP_DROP = 4;
  localparam integer EVT_MEAS_DROP = 5;

  input wire clk;
  input wire rst_n;
  input wire drain;

  input wire [NRING*BASE_W-1:0] ring_base;
  input wire [NRING*SIZE_W-1:0] ring_size;
  input wire [NRING*IDX_W-1:0] ring_rd;
  input wire [NRING-1:0] ring_enable;
  input wire [NRING-1:0] ring_restart;
  input wire [NRING-1:0] ring_cfg_wr;
  output wire [NRING*IDX_W-1:0] ring_wr;
  output wire [NRING-1:0] ring_stopped;
  output wire [NRING*2-1:0] ring_resp;
  output wire [NRING*2-1:0] ring_drop_inc;
  output wire [DMA_EVT_W-1:0] dma_evt;
  output wire idle;
  output wire res_empty;

  input wire res_valid;
  output wire res_ready;
  input wire [KG_REC_W-1:0] res_rec;
  input wire dump_valid;
  input wire [KG_REC_W-1:0] dump_rec;
  input wire meas_valid;
  input wire [KG_REC_W-1:0] meas_rec;
  input wire time_valid;
  output wire time_ready;
  input wire [KG_REC_W-1:0] time_rec;

  output wire [KG_AXI_IDW-1:0] m_axi_awid;
  output wire [KG_AXI_AW-1:0] m_axi_awaddr;
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [KG_AXI_DW-1:0] m_axi_wdata;
  output wire m_axi_wlast;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  input wire [KG_AXI_IDW-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  input wire m_axi_bvalid;
  output wire m_axi_bready;

  reg alive_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // ring state
  reg [IDX_W-1:0] wr_index_q[0:NRING-1];
  reg [IDX_W-1:0] issue_index_q[0:NRING-1];
  reg [OUT_W-1:0] inflight_q[0:NRING-1];
  reg [BASE_W-1:0] addr_q[0:NRING-1];
  reg [NRING-1:0] stopped_q;
  reg [1:0] resp_q[0:NRING-1];
  reg [NRING-1:0] flush_q;
  reg [NRING-1:0] stale_q;
  reg [NRING-1:0] room_q;
  reg [NRING-1:0] issued_q;

  reg [OUT_W-1:0] out_count_q;
  reg res_full_q;
  reg res_inflight_q;
  reg [KG_REC_W-1:0] res_buf_q;
  reg time_full_q;
  reg time_inflight_q;
  reg [KG_REC_W-1:0] time_buf_q;

  // write channels
  reg aw_valid_q;
  reg [KG_AXI_AW-1:0] aw_addr_q;
  reg [1:0] aw_id_q;
  reg w_active_q;
  reg [1:0] w_src_q;
  reg [BEAT_W-1:0] w_beat_q;
  reg w_valid_q;
  reg w_last_q;
  reg [KG_AXI_DW-1:0] w_data_q;

  wire [NRING-1:0] live = ring_enable & ~stopped_q;

  // record queues
  wire dump_empty;
  wire dump_full;
  wire meas_empty;
  wire meas_full;
  wire [KG_REC_W-1:0] dump_head;
  wire [KG_REC_W-1:0] meas_head;

  wire dump_push = dump_valid & ~dump_full & live[RING_DUMP];
  wire meas_push = meas_valid & ~meas_full & live[RING_MEAS];
  wire dump_drop_in = dump_valid & ~dump_push;
  wire meas_drop_in = meas_valid & ~meas_push;

  // candidates for issue, and heads that cannot be written
  wire slot_free = ~drain & ~w_active_q & ~aw_valid_q & (out_count_q < OUT_LIMIT);

  wire dump_ready = ~flush_q[RING_DUMP] & ~stale_q[RING_DUMP] & room_q[RING_DUMP];
  wire meas_ready = ~flush_q[RING_MEAS] & ~stale_q[RING_MEAS] & room_q[RING_MEAS];
  wire res_ring_ready = ~flush_q[RING_RES] & ~stale_q[RING_RES] & room_q[RING_RES];

  wire dump_can = ~dump_empty & live[RING_DUMP] & dump_ready;
  wire meas_can = ~meas_empty & live[RING_MEAS] & meas_ready & ~time_full_q;
  // a time record goes alone, so the next response of its ring is its own
  wire time_can = time_full_q & ~time_inflight_q & live[RING_MEAS] & meas_ready &
      (inflight_q[RING_MEAS] == {OUT_W{1'b0}});
  wire res_can = res_full_q & ~res_inflight_q & live[RING_RES] & res_ring_ready;

  wire dump_drop_head = ~dump_empty &
      (~live[RING_DUMP] | (~stale_q[RING_DUMP] & ~room_q[RING_DUMP]));
  wire meas_drop_head = ~meas_empty &
      (~live[RING_MEAS] | (~stale_q[RING_MEAS] & ~room_q[RING_MEAS]));

  // fixed priority: dumps, time records, measurements, results
  wire dump_issue = slot_free & dump_can;
  wire time_issue = slot_free & time_can & ~dump_can;
  wire meas_issue = slot_free & meas_can & ~dump_can;
  wire res_issue = slot_free & res_can & ~dump_can & ~meas_can & ~time_can;
  wire any_issue = dump_issue | time_issue | meas_issue | res_issue;

  wire [NRING-1:0] issue;
  assign issue[RING_RES]  = res_issue;
  assign issue[RING_DUMP] = dump_issue;
  assign issue[RING_MEAS] = meas_issue | time_issue;

  kg_host_rec_fifo #(
      .WIDTH(KG_REC_W),
      .DEPTH_LOG2(FIFO_LOG2)
  ) u_dump_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(dump_push),
      .push_data(dump_rec),
      .pop(dump_issue | dump_drop_head),
      .pop_read(dump_issue),
      .read_data(dump_head),
      .empty(dump_empty),
      .full(dump_full)
  );

  kg_host_rec_fifo #(
      .WIDTH(KG_REC_W),
      .DEPTH_LOG2(FIFO_LOG2)
  ) u_meas_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(meas_push),
      .push_data(meas_rec),
      .pop(meas_issue | meas_drop_head),
      .pop_read(meas_issue),
      .read_data(meas_head),
      .empty(meas_empty),
      .full(meas_full)
  );

  // write responses, registered before use
  // Only IDs 0 to 2 are issued. A response with any other ID, which the interconnect must not
  // return, is taken and matches no ring, so it changes nothing.
  reg [NRING-1:0] b_hit;
  reg [1:0] b_resp_q;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_hit <= {NRING{1'b0}};
      b_resp_q <= 2'd0;
    end else begin
      for (k = 0; k < NRING; k = k + 1) begin
        b_hit[k] <= m_axi_bvalid & m_axi_bready & (m_axi_bid == k[KG_AXI_IDW-1:0]);
      end
      if (m_axi_bvalid & m_axi_bready) begin
        b_resp_q <= m_axi_bresp;
      end
    end
  end

  wire b_fail_resp = b_resp_q[1];

  reg [NRING-1:0] b_discard;
  reg [NRING-1:0] b_ok;
  reg [NRING-1:0] b_fail;
  integer i;

  always @(*) begin
    for (i = 0; i < NRING; i = i + 1) begin
      b_discard[i] = b_hit[i] & flush_q[i];
      b_ok[i] = b_hit[i] & ~flush_q[i] & ~b_fail_resp;
      b_fail[i] = b_hit[i] & ~flush_q[i] & b_fail_resp;
    end
  end

  wire b_known = |b_hit;

  // free entries and entry addresses, one cycle behind the ring state
  reg [NRING-1:0] room_next;
  reg [BASE_W-1:0] addr_next[0:NRING-1];
  reg [SLOT_W-1:0] slot;
  reg [IDX_W/2:0] used_low;
  reg [IDX_W/2-1:0] rd_high;
  reg used_high_zero;
  integer m;

  // SIZE is at most 16, so every upper half bit of the used count must be zero; that half is
  // zero exactly when the upper halves differ by the borrow of the lower half, which two
  // compares find beside the lower subtraction instead of after it
  always @(*) begin
    for (m = 0; m < NRING; m = m + 1) begin
      used_low = {1'b0, issue_index_q[m][IDX_W/2-1:0]} - {1'b0, ring_rd[m*IDX_W+:IDX_W/2]};
      rd_high = ring_rd[m*IDX_W+IDX_W/2+:IDX_W/2];
      used_high_zero = used_low[IDX_W/2] ?
          (issue_index_q[m][IDX_W-1:IDX_W/2] == rd_high + 1'b1) :
          (issue_index_q[m][IDX_W-1:IDX_W/2] == rd_high);
      room_next[m] = used_high_zero && ~|(used_low[IDX_W/2-1:0] &
          ({(IDX_W / 2) {1'b1}} << ring_size[m*SIZE_W+:SIZE_W]));
      slot = issue_index_q[m][SLOT_W-1:0] & ~({SLOT_W{1'b1}} << ring_size[m*SIZE_W+:SIZE_W]);
      addr_next[m] = ring_base[m*BASE_W+:BASE_W] + {{(BASE_W - SLOT_W) {1'b0}}, slot};
    end
  end

  reg [OUT_W-1:0] inflight_next[0:NRING-1];
  integer n;

  always @(*) begin
    for (n = 0; n < NRING; n = n + 1) begin
      inflight_next[n] = inflight_q[n] + {{(OUT_W - 1) {1'b0}}, issue[n]} -
          {{(OUT_W - 1) {1'b0}}, b_hit[n]};
    end
  end

  integer q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= {NRING{1'b0}};
      flush_q <= {NRING{1'b0}};
      stale_q <= {NRING{1'b1}};
      room_q <= {NRING{1'b0}};
      issued_q <= {NRING{1'b0}};
      for (q = 0; q < NRING; q = q + 1) begin
        wr_index_q[q] <= {IDX_W{1'b0}};
        issue_index_q[q] <= {IDX_W{1'b0}};
        inflight_q[q] <= {OUT_W{1'b0}};
        addr_q[q] <= {BASE_W{1'b0}};
        resp_q[q] <= 2'd0;
      end
    end else begin
      for (q = 0; q < NRING; q = q + 1) begin
        inflight_q[q] <= inflight_next[q];
        room_q[q] <= room_next[q];
        addr_q[q] <= addr_next[q];
        stale_q[q] <= issue[q] | issued_q[q] | ring_cfg_wr[q] | b_fail[q];
        issued_q[q] <= issue[q] & ~b_fail[q];

        if (b_ok[q]) begin
          wr_index_q[q] <= wr_index_q[q] + 1'b1;
        end

        // a failed record's index is the visible count, as responses return in order;
        // the issue count steps one cycle after the issue, which keeps the issue decision
        // off its carry chain, and the ring stays stale until it has stepped
        if (b_fail[q]) begin
          issue_index_q[q] <= wr_index_q[q];
        end else if (issued_q[q]) begin
          issue_index_q[q] <= issue_index_q[q] + 1'b1;
        end

        if (b_fail[q]) begin
          flush_q[q] <= (inflight_next[q] != {OUT_W{1'b0}});
        end else if (inflight_next[q] == {OUT_W{1'b0}}) begin
          flush_q[q] <= 1'b0;
        end

        if (b_fail[q]) begin
          stopped_q[q] <= 1'b1;
          resp_q[q] <= b_resp_q;
        end else if (ring_restart[q]) begin
          stopped_q[q] <= 1'b0;
          resp_q[q] <= 2'd0;
        end
      end
    end
  end

  // result buffer, kept until its record is visible
  assign res_ready = ~res_full_q & live[RING_RES] & res_ring_ready;
  assign res_empty = ~res_full_q;
  wire res_take = res_valid & res_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_full_q <= 1'b0;
      res_inflight_q <= 1'b0;
    end else begin
      if (res_take) begin
        res_full_q <= 1'b1;
      end else if (b_ok[RING_RES]) begin
        res_full_q <= 1'b0;
      end

      if (res_issue) begin
        res_inflight_q <= 1'b1;
      end else if (b_hit[RING_RES]) begin
        res_inflight_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (res_take) begin
      res_buf_q <= res_rec;
    end
  end

  // time record buffer, kept like the result until its record is visible
  assign time_ready = ~time_full_q;
  wire time_take = time_valid & time_ready;
  wire time_hit = b_hit[RING_MEAS] & time_inflight_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_full_q <= 1'b0;
      time_inflight_q <= 1'b0;
    end else begin
      if (time_take) begin
        time_full_q <= 1'b1;
      end else if (b_ok[RING_MEAS] && time_inflight_q) begin
        time_full_q <= 1'b0;
      end

      if (time_issue) begin
        time_inflight_q <= 1'b1;
      end else if (time_hit) begin
        time_inflight_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (time_take) begin
      time_buf_q <= time_rec;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count_q <= {OUT_W{1'b0}};
    end else begin
      out_count_q <= out_count_q + {{(OUT_W - 1) {1'b0}}, any_issue} -
          {{(OUT_W - 1) {1'b0}}, b_known};
    end
  end

  // write address
  reg [BASE_W-1:0] issue_addr;
  reg [1:0] issue_id;
  reg [1:0] issue_src;

  always @(*) begin
    if (dump_issue) begin
      issue_addr = addr_q[RING_DUMP];
      issue_id   = ID_DUMP;
      issue_src  = ID_DUMP;
    end else if (time_issue) begin
      issue_addr = addr_q[RING_MEAS];
      issue_id   = ID_MEAS;
      issue_src  = SRC_TIME;
    end else if (meas_issue) begin
      issue_addr = addr_q[RING_MEAS];
      issue_id   = ID_MEAS;
      issue_src  = ID_MEAS;
    end else begin
      issue_addr = addr_q[RING_RES];
      issue_id   = ID_RES;
      issue_src  = ID_RES;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q <= {KG_AXI_AW{1'b0}};
      aw_id_q <= 2'd0;
    end else begin
      if (any_issue) begin
        aw_valid_q <= 1'b1;
        aw_addr_q <= {issue_addr, 6'd0};
        aw_id_q <= issue_id;
      end else if (m_axi_awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  // write data, one beat loaded whenever the output register is free
  wire w_load = w_active_q & (~w_valid_q | m_axi_wready);
  reg [KG_REC_W-1:0] w_rec;

  always @(*) begin
    case (w_src_q)
      ID_DUMP:  w_rec = dump_head;
      ID_MEAS:  w_rec = meas_head;
      SRC_TIME: w_rec = time_buf_q;
      default:  w_rec = res_buf_q;
    endcase
  end

  reg [KG_AXI_DW-1:0] w_beat_data;

  always @(*) begin
    case (w_beat_q)
      2'd0: w_beat_data = w_rec[0*KG_AXI_DW+:KG_AXI_DW];
      2'd1: w_beat_data = w_rec[1*KG_AXI_DW+:KG_AXI_DW];
      2'd2: w_beat_data = w_rec[2*KG_AXI_DW+:KG_AXI_DW];
      default: w_beat_data = w_rec[3*KG_AXI_DW+:KG_AXI_DW];
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_active_q <= 1'b0;
      w_src_q <= 2'd0;
      w_beat_q <= {BEAT_W{1'b0}};
      w_valid_q <= 1'b0;
      w_last_q <= 1'b0;
      w_data_q <= {KG_AXI_DW{1'b0}};
    end else begin
      if (any_issue) begin
        w_active_q <= 1'b1;
        w_src_q <= issue_src;
        w_beat_q <= {BEAT_W{1'b0}};
      end else if (w_load) begin
        w_beat_q <= w_beat_q + 1'b1;
        if (w_beat_q == BEAT_LAST) begin
          w_active_q <= 1'b0;
        end
      end

      if (w_load) begin
        w_valid_q <= 1'b1;
        w_last_q  <= (w_beat_q == BEAT_LAST);
        w_data_q  <= w_beat_data;
      end else if (m_axi_wready) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awid = {{(KG_AXI_IDW - 2) {1'b0}}, aw_id_q};
  assign m_axi_awaddr = aw_addr_q;
  assign m_axi_awvalid = aw_valid_q;
  assign m_axi_wdata = w_data_q;
  assign m_axi_wlast = w_last_q;
  assign m_axi_wvalid = w_valid_q;
  assign m_axi_bready = alive_q;

  assign idle = ~aw_valid_q & ~w_active_q & ~w_valid_q & (out_count_q == {OUT_W{1'b0}});

  // status, drop counts and events
  wire [1:0] dump_drops = {1'b0, dump_drop_in} + {1'b0, dump_drop_head} +
      {1'b0, b_discard[RING_DUMP] | b_fail[RING_DUMP]};
  wire [1:0] meas_drops = {1'b0, meas_drop_in} + {1'b0, meas_drop_head} +
      {1'b0, (b_discard[RING_MEAS] | b_fail[RING_MEAS]) & ~time_inflight_q};

  genvar g;
  generate
    for (g = 0; g < NRING; g = g + 1) begin : g_ring_out
      assign ring_wr[g*IDX_W+:IDX_W] = wr_index_q[g];
      assign ring_resp[g*2+:2] = resp_q[g];
    end
  endgenerate

  assign ring_stopped = stopped_q;
  assign ring_drop_inc = {meas_drops, dump_drops, 2'd0};

  assign dma_evt[EVT_RESULT] = b_ok[RING_RES];
  assign dma_evt[EVT_RING_ERR+:NRING] = b_fail;
  assign dma_evt[EVT_DUMP_DROP] = (dump_drops != 2'd0);
  assign dma_evt[EVT_MEAS_DROP] = (meas_drops != 2'd0);

endmodule
