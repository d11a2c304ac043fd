module kg_host_load (
    clk,
    rst_n,
    drain,
    abort,
    ld_req,
    ld_addr,
    ld_words,
    ld_done,
    ld_err,
    ld_wr_valid,
    ld_wr_addr,
    ld_wr_data,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid,
    m_axi_rready,
    busy,
    idle,
    load_error,
    load_resp,
    err_evt
);

  `include "kg_defs.vh"

  localparam integer BEAT_LOG2 = 4;
  localparam integer BEAT_AW = KG_AXI_AW - BEAT_LOG2;
  localparam integer PAGE_BEATS_LOG2 = 8;
  localparam integer LEN_W = 5;
  localparam integer OUT_W = 3;
  localparam [PAGE_BEATS_LOG2:0] PAGE_BEATS = 1 << PAGE_BEATS_LOG2;
  localparam [PAGE_BEATS_LOG2:0] BURST_BEATS = 9'd16;
  localparam [LEN_W-1:0] BURST_LIMIT = 5'd16;
  localparam [OUT_W-1:0] OUT_LIMIT = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire drain;
  input wire abort;

  input wire ld_req;
  input wire [KG_AXI_AW-1:0] ld_addr;
  input wire [KG_LD_WORDS_W-1:0] ld_words;
  output reg ld_done;
  output reg ld_err;
  output reg ld_wr_valid;
  output reg [KG_SNAP_AW-1:0] ld_wr_addr;
  output reg [KG_SNAP_WORD_W-1:0] ld_wr_data;

  output wire [KG_AXI_AW-1:0] m_axi_araddr;
  output wire [7:0] m_axi_arlen;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  input wire [KG_AXI_DW-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;
  input wire m_axi_rvalid;
  output wire m_axi_rready;

  output wire busy;
  output wire idle;
  output reg load_error;
  output reg [1:0] load_resp;
  output wire err_evt;

  // beats are 16-byte aligned
  wire unused_addr = ^ld_addr[BEAT_LOG2-1:0];

  reg alive_q;
  reg active_q;
  reg [BEAT_AW-1:0] beat_addr_q;
  reg [KG_LD_WORDS_W-1:0] left_q;
  reg [OUT_W-1:0] out_q;
  reg [KG_SNAP_AW-1:0] count_q;
  reg err_q;
  reg [1:0] resp_q;
  reg [LEN_W-1:0] len_q;
  reg len_stale_q;
  reg ar_valid_q;
  reg err_evt_q;
  reg [BEAT_AW-1:0] ar_addr_q;
  reg [LEN_W-1:0] ar_len_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // next burst: at most 16 beats, the words left, and the beats to the 4 KB boundary
  wire [PAGE_BEATS_LOG2:0] to_page = PAGE_BEATS - {1'b0, beat_addr_q[PAGE_BEATS_LOG2-1:0]};
  wire [LEN_W-1:0] page_limit = (to_page < BURST_BEATS) ? to_page[LEN_W-1:0] : BURST_LIMIT;
  wire [LEN_W-1:0] len_next = (left_q < {{(KG_LD_WORDS_W - LEN_W) {1'b0}}, page_limit}) ?
      left_q[LEN_W-1:0] : page_limit;

  wire ar_issue = active_q & ~err_q & ~drain & (left_q != {KG_LD_WORDS_W{1'b0}}) &
      ~ar_valid_q & (out_q < OUT_LIMIT) & ~len_stale_q;
  wire r_take = m_axi_rvalid & m_axi_rready;
  wire r_bad = m_axi_rresp[1];
  wire r_end = r_take & m_axi_rlast;
  wire settled = active_q & (left_q == {KG_LD_WORDS_W{1'b0}} | err_q) & ~ar_valid_q &
      (out_q == {OUT_W{1'b0}});
  wire finish_ok = settled & ~err_q & ~abort;
  wire finish_err = settled & err_q & ~abort;

  // a request is taken when no load runs or in the cycle one ends; any other is refused
  wire start = ld_req & ~abort & (~active_q | finish_ok | finish_err);
  wire refuse = ld_req & ~start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      beat_addr_q <= {BEAT_AW{1'b0}};
      left_q <= {KG_LD_WORDS_W{1'b0}};
      out_q <= {OUT_W{1'b0}};
      count_q <= {KG_SNAP_AW{1'b0}};
      err_q <= 1'b0;
      resp_q <= 2'd0;
      len_q <= {LEN_W{1'b0}};
      len_stale_q <= 1'b1;
      ar_valid_q <= 1'b0;
      ar_addr_q <= {BEAT_AW{1'b0}};
      ar_len_q <= {LEN_W{1'b0}};
      ld_done <= 1'b0;
      ld_err <= 1'b0;
      err_evt_q <= 1'b0;
      load_error <= 1'b0;
      load_resp <= 2'd0;
    end else begin
      len_q <= len_next;
      len_stale_q <= start | ar_issue;
      ld_done <= finish_ok;
      ld_err <= finish_err | refuse;
      err_evt_q <= finish_err;

      if (start) begin
        active_q <= 1'b1;
        beat_addr_q <= ld_addr[KG_AXI_AW-1:BEAT_LOG2];
        left_q <= ld_words;
        count_q <= {KG_SNAP_AW{1'b0}};
        err_q <= 1'b0;
        resp_q <= 2'd0;
      end else if (abort | finish_ok | finish_err) begin
        active_q <= 1'b0;
      end

      if (ar_issue) begin
        ar_valid_q <= 1'b1;
        ar_addr_q <= beat_addr_q;
        ar_len_q <= len_q - 1'b1;
        beat_addr_q <= beat_addr_q + {{(BEAT_AW - LEN_W) {1'b0}}, len_q};
        left_q <= left_q - {{(KG_LD_WORDS_W - LEN_W) {1'b0}}, len_q};
      end else if (m_axi_arready) begin
        ar_valid_q <= 1'b0;
      end

      out_q <= out_q + {{(OUT_W - 1) {1'b0}}, ar_issue} - {{(OUT_W - 1) {1'b0}}, r_end};

      if (r_take & active_q & ~err_q) begin
        if (r_bad) begin
          err_q  <= 1'b1;
          resp_q <= m_axi_rresp;
        end else begin
          count_q <= count_q + 1'b1;
        end
      end

      if (finish_ok) begin
        load_error <= 1'b0;
      end else if (finish_err) begin
        load_error <= 1'b1;
        load_resp  <= resp_q;
      end
    end
  end

  // snapshot buffer writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_wr_valid <= 1'b0;
      ld_wr_addr  <= {KG_SNAP_AW{1'b0}};
    end else begin
      ld_wr_valid <= r_take & active_q & ~err_q & ~r_bad;
      if (r_take) begin
        ld_wr_addr <= count_q;
      end
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      ld_wr_data <= m_axi_rdata;
    end
  end

  assign m_axi_araddr = {ar_addr_q, {BEAT_LOG2{1'b0}}};
  assign m_axi_arlen = {{(8 - LEN_W) {1'b0}}, ar_len_q};
  assign m_axi_arvalid = ar_valid_q;
  assign m_axi_rready = alive_q;

  assign busy = active_q;
  assign idle = ~ar_valid_q & (out_q == {OUT_W{1'b0}});
  assign err_evt = err_evt_q;

endmodule
