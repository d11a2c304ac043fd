module kg_host_axil (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_write,
    rb_req,
    rb_ack,
    rb_err,
    rb_rdata,
    host_dec,
    host_acc,
    host_write,
    host_offset,
    host_wdata,
    host_rdata,
    host_err,
    unit_block,
    unit_reset_n,
    rb_busy,
    rb_timeout
);

  `include "kg_defs.vh"

  localparam integer NWIN = 9;
  localparam integer WIN_W = KG_AXIL_AW - KG_RB_AW;
  localparam integer TMO_W = 6;
  localparam [TMO_W-1:0] TIMEOUT_CYCLES = 6'd32;
  localparam [31:0] WIN_LIMIT = NWIN;
  localparam [31:0] WIN_OWN = KG_WIN_HOST;
  localparam [WIN_W-1:0] WIN_COUNT = WIN_LIMIT[WIN_W-1:0];
  localparam [WIN_W-1:0] WIN_HOST = WIN_OWN[WIN_W-1:0];
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [3:0] STRB_FULL = 4'b1111;

  // request states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_BAD = 3'd1;
  localparam [2:0] ST_HOST_ACC = 3'd2;
  localparam [2:0] ST_HOST_RESP = 3'd3;
  localparam [2:0] ST_UNIT = 3'd4;
  localparam [2:0] ST_HOST_DEC = 3'd5;

  input wire clk;
  input wire rst_n;

  input wire [KG_AXIL_AW-1:0] s_axil_awaddr;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [KG_RB_DW-1:0] s_axil_wdata;
  input wire [3:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [KG_AXIL_AW-1:0] s_axil_araddr;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [KG_RB_DW-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  output wire [KG_AXIL_AW-1:0] rb_addr;
  output wire [KG_RB_DW-1:0] rb_wdata;
  output wire [3:0] rb_wstrb;
  output wire rb_write;
  output wire [NWIN-1:0] rb_req;
  input wire [NWIN-1:0] rb_ack;
  input wire [NWIN-1:0] rb_err;
  input wire [NWIN*KG_RB_DW-1:0] rb_rdata;

  output wire host_dec;
  output wire host_acc;
  output wire host_write;
  output wire [KG_RB_AW-1:0] host_offset;
  output wire [KG_RB_DW-1:0] host_wdata;
  input wire [KG_RB_DW-1:0] host_rdata;
  input wire host_err;

  input wire unit_block;
  input wire unit_reset_n;
  output wire rb_busy;
  output wire rb_timeout;

  reg alive_q;

  // request holding registers
  reg aw_full_q;
  reg [KG_AXIL_AW-1:0] aw_addr_q;
  reg w_full_q;
  reg [KG_RB_DW-1:0] w_data_q;
  reg [3:0] w_strb_q;
  reg ar_full_q;
  reg [KG_AXIL_AW-1:0] ar_addr_q;
  reg read_older_q;

  // request in service
  reg [2:0] state_q;
  reg op_write_q;
  reg [KG_AXIL_AW-1:0] op_addr_q;
  reg [KG_RB_DW-1:0] op_wdata_q;
  reg [3:0] op_wstrb_q;
  reg [NWIN-1:0] rb_req_q;
  reg [NWIN-1:0] unit_sel_q;
  reg [TMO_W-1:0] tmo_q;
  reg timeout_q;

  // responses
  reg bvalid_q;
  reg [1:0] bresp_q;
  reg rvalid_q;
  reg [1:0] rresp_q;
  reg [KG_RB_DW-1:0] rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign s_axil_awready = alive_q & ~aw_full_q;
  assign s_axil_wready  = alive_q & ~w_full_q;
  assign s_axil_arready = alive_q & ~ar_full_q;

  wire aw_take = s_axil_awvalid & s_axil_awready;
  wire w_take = s_axil_wvalid & s_axil_wready;
  wire ar_take = s_axil_arvalid & s_axil_arready;

  // dispatch, the write first unless the read is older
  wire idle = (state_q == ST_IDLE);
  wire write_held = aw_full_q & w_full_q;
  // a unit request waits while the engine reset follows a core reset
  wire aw_unit = (aw_addr_q[KG_AXIL_AW-1:KG_RB_AW] != WIN_HOST) &
      (aw_addr_q[KG_AXIL_AW-1:KG_RB_AW] < WIN_COUNT);
  wire ar_unit = (ar_addr_q[KG_AXIL_AW-1:KG_RB_AW] != WIN_HOST) &
      (ar_addr_q[KG_AXIL_AW-1:KG_RB_AW] < WIN_COUNT);
  wire unit_wait_reset = ~unit_reset_n & ~unit_block;
  wire write_go = write_held & ~(aw_unit & unit_wait_reset);
  wire read_go = ar_full_q & ~(ar_unit & unit_wait_reset);
  wire pick_read = idle & read_go & ~rvalid_q & (read_older_q | ~write_go | bvalid_q);
  wire pick_write = idle & write_go & ~bvalid_q & ~pick_read;
  wire pick = pick_read | pick_write;

  wire write_after = ((aw_full_q & ~pick_write) | aw_take) & ((w_full_q & ~pick_write) | w_take);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      aw_addr_q <= {KG_AXIL_AW{1'b0}};
      w_full_q <= 1'b0;
      w_data_q <= {KG_RB_DW{1'b0}};
      w_strb_q <= 4'd0;
      ar_full_q <= 1'b0;
      ar_addr_q <= {KG_AXIL_AW{1'b0}};
      read_older_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr;
      end else if (pick_write) begin
        aw_full_q <= 1'b0;
      end

      if (w_take) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end else if (pick_write) begin
        w_full_q <= 1'b0;
      end

      if (ar_take) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= s_axil_araddr;
        read_older_q <= ~write_after;
      end else if (pick_read) begin
        ar_full_q <= 1'b0;
        read_older_q <= 1'b0;
      end
    end
  end

  // decode of the picked request
  wire [KG_AXIL_AW-1:0] pick_addr = pick_write ? aw_addr_q : ar_addr_q;
  wire [WIN_W-1:0] pick_win = pick_addr[KG_AXIL_AW-1:KG_RB_AW];
  wire pick_misaligned = |pick_addr[1:0];
  wire pick_partial = pick_write & (w_strb_q != STRB_FULL);
  wire pick_no_win = (pick_win >= WIN_COUNT);
  wire pick_host = (pick_win == WIN_HOST);
  wire pick_bad = pick_misaligned | pick_partial | pick_no_win | (~pick_host & unit_block);

  reg [NWIN-1:0] pick_onehot;
  integer k;

  always @(*) begin
    for (k = 0; k < NWIN; k = k + 1) begin
      pick_onehot[k] = (pick_win == k[WIN_W-1:0]);
    end
  end

  // only the addressed window answers, so a late acknowledge of another window is dropped
  reg [KG_RB_DW-1:0] unit_rdata;
  integer j;

  always @(*) begin
    unit_rdata = {KG_RB_DW{1'b0}};
    for (j = 0; j < NWIN; j = j + 1) begin
      unit_rdata = unit_rdata | (rb_rdata[j*KG_RB_DW+:KG_RB_DW] & {KG_RB_DW{unit_sel_q[j]}});
    end
  end

  wire unit_ack = |(rb_ack & unit_sel_q);
  wire unit_err = |(rb_err & rb_ack & unit_sel_q);
  wire unit_wait = (state_q == ST_UNIT);
  wire unit_done = unit_wait & unit_ack;
  wire unit_tmo = unit_wait & ~unit_ack & (tmo_q == TIMEOUT_CYCLES);

  // answer of the request in service
  reg answer;
  reg answer_err;
  reg [KG_RB_DW-1:0] answer_data;

  always @(*) begin
    answer = 1'b0;
    answer_err = 1'b0;
    answer_data = {KG_RB_DW{1'b0}};
    case (state_q)
      ST_BAD: begin
        answer = 1'b1;
        answer_err = 1'b1;
      end
      ST_HOST_RESP: begin
        answer = 1'b1;
        answer_err = host_err;
        answer_data = host_rdata;
      end
      ST_UNIT: begin
        answer = unit_done | unit_tmo;
        answer_err = unit_tmo | unit_err;
        answer_data = unit_done ? unit_rdata : {KG_RB_DW{1'b0}};
      end
      default: begin
        answer = 1'b0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      op_write_q <= 1'b0;
      op_addr_q <= {KG_AXIL_AW{1'b0}};
      op_wdata_q <= {KG_RB_DW{1'b0}};
      op_wstrb_q <= 4'd0;
      rb_req_q <= {NWIN{1'b0}};
      unit_sel_q <= {NWIN{1'b0}};
      tmo_q <= {TMO_W{1'b0}};
      timeout_q <= 1'b0;
    end else begin
      rb_req_q  <= {NWIN{1'b0}};
      timeout_q <= unit_tmo;

      case (state_q)
        ST_IDLE: begin
          if (pick) begin
            op_write_q <= pick_write;
            op_addr_q <= pick_addr;
            op_wdata_q <= w_data_q;
            op_wstrb_q <= w_strb_q;
            tmo_q <= {TMO_W{1'b0}};
            if (pick_bad) begin
              state_q <= ST_BAD;
            end else if (pick_host) begin
              state_q <= ST_HOST_DEC;
            end else begin
              state_q <= ST_UNIT;
              rb_req_q <= pick_onehot;
              unit_sel_q <= pick_onehot;
            end
          end
        end
        ST_HOST_DEC: begin
          state_q <= ST_HOST_ACC;
        end
        ST_HOST_ACC: begin
          state_q <= ST_HOST_RESP;
        end
        ST_UNIT: begin
          tmo_q <= tmo_q + 1'b1;
          if (answer) begin
            state_q <= ST_IDLE;
            unit_sel_q <= {NWIN{1'b0}};
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= RESP_OKAY;
      rvalid_q <= 1'b0;
      rresp_q  <= RESP_OKAY;
      rdata_q  <= {KG_RB_DW{1'b0}};
    end else begin
      if (answer & op_write_q) begin
        bvalid_q <= 1'b1;
        bresp_q  <= answer_err ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end

      if (answer & ~op_write_q) begin
        rvalid_q <= 1'b1;
        rresp_q  <= answer_err ? RESP_SLVERR : RESP_OKAY;
        rdata_q  <= answer_data;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp = rresp_q;
  assign s_axil_rdata = rdata_q;

  assign rb_addr = op_addr_q;
  assign rb_wdata = op_wdata_q;
  assign rb_wstrb = op_wstrb_q;
  assign rb_write = op_write_q;
  assign rb_req = rb_req_q;

  assign host_dec = (state_q == ST_HOST_DEC);
  assign host_acc = (state_q == ST_HOST_ACC);
  assign host_write = op_write_q;
  assign host_offset = op_addr_q[KG_RB_AW-1:0];
  assign host_wdata = op_wdata_q;

  assign rb_busy = unit_wait;
  assign rb_timeout = timeout_q;

endmodule
