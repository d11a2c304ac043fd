module kg_cg_top (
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
    acq_gen_start,
    acq_gen_code_id,
    acq_gen_rate,
    acq_gen_phase,
    acq_gen_valid,
    acq_gen_ready,
    acq_gen_chips,
    acq_gen_last,
    acq_gen_period,
    lane_desc_rd_en,
    lane_desc_rd_id,
    lane_desc_rd_data,
    lane_mem_rd_en,
    lane_mem_rd_addr,
    lane_mem_rd_ack,
    lane_mem_rd_data
);

  `include "kg_defs.vh"

  parameter integer NLANE = 4;

  localparam integer NREQ = NLANE + 2;
  localparam integer REQ_GEN = NLANE;
  localparam integer REQ_HOST = NLANE + 1;
  localparam integer WORD_SEL_W = 3;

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
  input wire acq_gen_start;
  input wire [KG_CODE_ID_W-1:0] acq_gen_code_id;
  input wire acq_gen_rate;
  input wire [KG_CPH_W-1:0] acq_gen_phase;
  output wire acq_gen_valid;
  input wire acq_gen_ready;
  output wire [KG_FFT_LANES-1:0] acq_gen_chips;
  output wire acq_gen_last;
  output wire [KG_CODE_PERIOD_W-1:0] acq_gen_period;
  input wire [NLANE-1:0] lane_desc_rd_en;
  input wire [NLANE*KG_CODE_ID_W-1:0] lane_desc_rd_id;
  output reg [NLANE*KG_DESC_W-1:0] lane_desc_rd_data;
  input wire [NLANE-1:0] lane_mem_rd_en;
  input wire [NLANE*KG_CODEMEM_AW-1:0] lane_mem_rd_addr;
  output wire [NLANE-1:0] lane_mem_rd_ack;
  output wire [NLANE*KG_CODEMEM_WORD_W-1:0] lane_mem_rd_data;

  // host access decode
  wire host_codemem = rb_addr[KG_RB_AW-1];
  wire host_aligned = (rb_addr[1:0] == 2'b00);
  wire host_full_write = (rb_wstrb == 4'hF);
  wire [KG_CODE_ID_W-1:0] host_desc_index = rb_addr[10:5];
  wire [WORD_SEL_W-1:0] host_desc_word = rb_addr[4:2];
  wire [KG_CODEMEM_AW-1:0] host_mem_addr = rb_addr[10:2];

  wire desc_write = rb_req & rb_write & ~host_codemem & host_aligned & host_full_write;
  wire mem_write = rb_req & rb_write & host_codemem & host_aligned & host_full_write;
  wire write_refused = rb_req & rb_write & ~(host_aligned & host_full_write);
  wire read_refused = rb_req & ~rb_write & ~host_aligned;

  // pending host reads
  reg desc_read_pending_q;
  reg mem_read_pending_q;
  reg [KG_CODE_ID_W-1:0] read_index_q;
  reg [WORD_SEL_W-1:0] read_word_q;
  reg [KG_CODEMEM_AW-1:0] read_mem_addr_q;

  // descriptor copies: one per lane and one shared by the generator and the host
  wire gen_desc_rd_en;
  wire [KG_CODE_ID_W-1:0] gen_desc_rd_id;
  wire [KG_DESC_W-1:0] shared_rd_data;
  wire host_desc_rd = desc_read_pending_q & ~gen_desc_rd_en;
  reg host_desc_rd_q;

  kg_cg_desc_table u_shared_table (
      .clk(clk),
      .wr_en(desc_write),
      .wr_index(host_desc_index),
      .wr_word(host_desc_word),
      .wr_data(rb_wdata),
      .rd_en(gen_desc_rd_en | host_desc_rd),
      .rd_index(gen_desc_rd_en ? gen_desc_rd_id : read_index_q),
      .rd_data(shared_rd_data)
  );

  wire [NLANE*KG_DESC_W-1:0] lane_table_data;
  reg [NLANE-1:0] lane_desc_rd_q;
  genvar lane;

  generate
    for (lane = 0; lane < NLANE; lane = lane + 1) begin : g_lane
      kg_cg_desc_table u_table (
          .clk(clk),
          .wr_en(desc_write),
          .wr_index(host_desc_index),
          .wr_word(host_desc_word),
          .wr_data(rb_wdata),
          .rd_en(lane_desc_rd_en[lane]),
          .rd_index(lane_desc_rd_id[lane*KG_CODE_ID_W+:KG_CODE_ID_W]),
          .rd_data(lane_table_data[lane*KG_DESC_W+:KG_DESC_W])
      );

      // second cycle of the descriptor read latency
      always @(posedge clk) begin
        if (lane_desc_rd_q[lane]) begin
          lane_desc_rd_data[lane*KG_DESC_W+:KG_DESC_W] <= lane_table_data[lane*KG_DESC_W+:KG_DESC_W];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_desc_rd_q <= {NLANE{1'b0}};
    end else begin
      lane_desc_rd_q <= lane_desc_rd_en;
    end
  end

  // code memory and its arbiter
  wire gen_mem_req;
  wire [KG_CODEMEM_AW-1:0] gen_mem_addr;
  wire [NREQ-1:0] mem_ack;
  wire [KG_CODEMEM_WORD_W-1:0] mem_rd_data;

  kg_cg_mem_arb #(
      .NREQ(NREQ)
  ) u_mem_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req({mem_read_pending_q, gen_mem_req, lane_mem_rd_en}),
      .req_addr({read_mem_addr_q, gen_mem_addr, lane_mem_rd_addr}),
      .ack(mem_ack),
      .rd_data(mem_rd_data),
      .wr_en(mem_write),
      .wr_addr(host_mem_addr),
      .wr_data(rb_wdata)
  );

  assign lane_mem_rd_ack  = mem_ack[NLANE-1:0];
  assign lane_mem_rd_data = {NLANE{mem_rd_data}};

  kg_cg_acq_gen u_acq_gen (
      .clk(clk),
      .rst_n(rst_n),
      .gen_start(acq_gen_start),
      .gen_code_id(acq_gen_code_id),
      .gen_rate(acq_gen_rate),
      .gen_phase(acq_gen_phase),
      .gen_valid(acq_gen_valid),
      .gen_ready(acq_gen_ready),
      .gen_chips(acq_gen_chips),
      .gen_last(acq_gen_last),
      .gen_period(acq_gen_period),
      .desc_rd_en(gen_desc_rd_en),
      .desc_rd_id(gen_desc_rd_id),
      .desc_rd_data(shared_rd_data),
      .mem_req(gen_mem_req),
      .mem_addr(gen_mem_addr),
      .mem_ack(mem_ack[REQ_GEN]),
      .mem_data(mem_rd_data)
  );

  // register bus answers
  wire [KG_RB_DW-1:0] host_desc_word_data = shared_rd_data[read_word_q*KG_RB_DW+:KG_RB_DW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_ack <= 1'b0;
      rb_err <= 1'b0;
      rb_rdata <= {KG_RB_DW{1'b0}};
      desc_read_pending_q <= 1'b0;
      mem_read_pending_q <= 1'b0;
      host_desc_rd_q <= 1'b0;
      read_index_q <= {KG_CODE_ID_W{1'b0}};
      read_word_q <= {WORD_SEL_W{1'b0}};
      read_mem_addr_q <= {KG_CODEMEM_AW{1'b0}};
    end else begin
      rb_ack <= 1'b0;
      rb_err <= 1'b0;
      rb_rdata <= {KG_RB_DW{1'b0}};
      host_desc_rd_q <= host_desc_rd;

      if (rb_req) begin
        if (rb_write || read_refused) begin
          rb_ack <= 1'b1;
          rb_err <= write_refused | read_refused;
        end else if (host_codemem) begin
          mem_read_pending_q <= 1'b1;
          read_mem_addr_q <= host_mem_addr;
        end else begin
          desc_read_pending_q <= 1'b1;
          read_index_q <= host_desc_index;
          read_word_q <= host_desc_word;
        end
      end

      if (host_desc_rd) begin
        desc_read_pending_q <= 1'b0;
      end
      if (host_desc_rd_q) begin
        rb_ack   <= 1'b1;
        rb_rdata <= host_desc_word_data;
      end
      if (mem_ack[REQ_HOST]) begin
        mem_read_pending_q <= 1'b0;
        rb_ack <= 1'b1;
        rb_rdata <= mem_rd_data;
      end
    end
  end

endmodule
