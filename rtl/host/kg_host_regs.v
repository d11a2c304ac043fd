module kg_host_regs (
    clk,
    rst_n,
    host_dec,
    host_acc,
    host_write,
    host_offset,
    host_wdata,
    host_rdata,
    host_err,
    rb_timeout,
    evt,
    host_evt,
    irq,
    mon_irq,
    pps_irq,
    soft_start,
    soft_busy,
    load_busy,
    load_error,
    load_resp,
    ring_base,
    ring_size,
    ring_rd,
    ring_enable,
    ring_restart,
    ring_cfg_wr,
    ring_wr,
    ring_stopped,
    ring_resp,
    ring_drop_inc
);

  `include "kg_defs.vh"
  `include "kg_build.vh"

  localparam integer NRING = 3;
  localparam integer BASE_W = KG_AXI_AW - 6;
  localparam integer SIZE_W = 5;
  localparam integer IDX_W = 32;
  localparam [SIZE_W-1:0] SIZE_MAX = 5'd16;
  localparam integer HOST_EVT_W = 8;
  localparam [31:0] ID_VALUE = 32'h4B474E53;
  localparam [31:0] BUILD_BANDS = KG_NB;
  localparam [31:0] BUILD_CHANNELS = KG_NCH;
  localparam [31:0] BUILD_LANES = KG_NLANE;
  localparam [31:0] BUILD_FFT_LOG2 = KG_FFT_LOG2_MAX;
  localparam [31:0] BUILD_VALUE = {
    8'd0, BUILD_FFT_LOG2[3:0], BUILD_LANES[3:0], BUILD_CHANNELS[7:0], BUILD_BANDS[7:0]
  };

  // host window offsets
  localparam [KG_RB_AW-1:0] OFF_ID = 12'h000;
  localparam [KG_RB_AW-1:0] OFF_BUILD = 12'h004;
  localparam [KG_RB_AW-1:0] OFF_CTRL = 12'h008;
  localparam [KG_RB_AW-1:0] OFF_STATUS = 12'h00C;
  localparam [KG_RB_AW-1:0] OFF_IRQ_STATUS = 12'h010;
  localparam [KG_RB_AW-1:0] OFF_IRQ_ENABLE = 12'h014;
  localparam [KG_RB_AW-1:0] OFF_CYCLES_LO = 12'h018;
  localparam [KG_RB_AW-1:0] OFF_CYCLES_HI = 12'h01C;
  localparam [KG_RB_AW-1:0] OFF_RB_TIMEOUTS = 12'h020;
  localparam [KG_RB_AW-1:0] OFF_IRQ_LEVEL = 12'h024;
  localparam [KG_RB_AW-1:0] OFF_IRQ_LEVEL_EN = 12'h028;
  localparam integer LEVEL_W = 2;

  // ring register index, address bits [4:2]
  localparam [2:0] RING_BASE = 3'd0;
  localparam [2:0] RING_SIZE = 3'd1;
  localparam [2:0] RING_WR_INDEX = 3'd2;
  localparam [2:0] RING_RD_INDEX = 3'd3;
  localparam [2:0] RING_CTRL = 3'd4;
  localparam [2:0] RING_STATUS = 3'd5;
  localparam [2:0] RING_DROPS = 3'd6;
  localparam [2:0] RING_FIRST = 3'd2;

  input wire clk;
  input wire rst_n;

  input wire host_dec;
  input wire host_acc;
  input wire host_write;
  input wire [KG_RB_AW-1:0] host_offset;
  input wire [KG_RB_DW-1:0] host_wdata;
  output reg [KG_RB_DW-1:0] host_rdata;
  output reg host_err;
  input wire rb_timeout;

  input wire [KG_IRQ_W-1:0] evt;
  input wire [HOST_EVT_W-1:0] host_evt;
  output reg irq;
  input wire mon_irq;
  input wire pps_irq;

  output reg soft_start;
  input wire soft_busy;
  input wire load_busy;
  input wire load_error;
  input wire [1:0] load_resp;

  output wire [NRING*BASE_W-1:0] ring_base;
  output wire [NRING*SIZE_W-1:0] ring_size;
  output wire [NRING*IDX_W-1:0] ring_rd;
  output wire [NRING-1:0] ring_enable;
  output wire [NRING-1:0] ring_restart;
  output wire [NRING-1:0] ring_cfg_wr;
  input wire [NRING*IDX_W-1:0] ring_wr;
  input wire [NRING-1:0] ring_stopped;
  input wire [NRING*2-1:0] ring_resp;
  input wire [NRING*2-1:0] ring_drop_inc;

  // ring configuration
  reg [BASE_W-1:0] base_q[0:NRING-1];
  reg [SIZE_W-1:0] size_q[0:NRING-1];
  reg [IDX_W-1:0] rd_q[0:NRING-1];
  reg [NRING-1:0] enable_q;
  wire [IDX_W-1:0] drops[0:NRING-1];
  reg [NRING-1:0] full_q;

  reg [KG_IRQ_W-1:0] irq_status_q;
  reg [KG_IRQ_W-1:0] irq_enable_q;
  reg [LEVEL_W-1:0] level_enable_q;
  wire [LEVEL_W-1:0] irq_level = {pps_irq, mon_irq};
  reg [31:0] cycles_lo_q;
  reg [31:0] cycles_hi_q;
  reg cycles_carry_q;
  reg [31:0] cycles_hi_latch_q;
  reg [31:0] timeouts_q;

  // ring state per ring
  wire [IDX_W-1:0] wr_index[0:NRING-1];
  wire [1:0] resp[0:NRING-1];

  genvar s;
  generate
    for (s = 0; s < NRING; s = s + 1) begin : g_ring_in
      assign wr_index[s] = ring_wr[s*IDX_W+:IDX_W];
      assign resp[s] = ring_resp[s*2+:2];
    end
  endgenerate

  // access decode
  wire ring_hit = (host_offset[KG_RB_AW-1:8] == 4'd0) & (host_offset[7:5] >= RING_FIRST) &
      (host_offset[7:5] <= RING_FIRST + 3'd2) & (host_offset[1:0] == 2'd0);
  wire [1:0] ring_sel = host_offset[6:5] ^ 2'b10;
  wire [2:0] ring_reg = host_offset[4:2];
  wire acc_write = host_acc & host_write;
  wire acc_read = host_acc & ~host_write;

  // selected ring, a loop over the rings so that no select passes the last one
  reg [BASE_W-1:0] sel_base;
  reg [SIZE_W-1:0] sel_size;
  reg [IDX_W-1:0] sel_wr_index;
  reg [IDX_W-1:0] sel_rd;
  reg sel_enable;
  reg [1:0] sel_resp;
  reg sel_full;
  reg sel_stopped;
  reg [IDX_W-1:0] sel_drops;
  integer ring;

  always @(*) begin
    sel_base = {BASE_W{1'b0}};
    sel_size = {SIZE_W{1'b0}};
    sel_wr_index = {IDX_W{1'b0}};
    sel_rd = {IDX_W{1'b0}};
    sel_enable = 1'b0;
    sel_resp = 2'b00;
    sel_full = 1'b0;
    sel_stopped = 1'b0;
    sel_drops = {IDX_W{1'b0}};
    for (ring = 0; ring < NRING; ring = ring + 1) begin
      if (ring_sel == ring[1:0]) begin
        sel_base = base_q[ring];
        sel_size = size_q[ring];
        sel_wr_index = wr_index[ring];
        sel_rd = rd_q[ring];
        sel_enable = enable_q[ring];
        sel_resp = resp[ring];
        sel_full = full_q[ring];
        sel_stopped = ring_stopped[ring];
        sel_drops = drops[ring];
      end
    end
  end

  reg [KG_RB_DW-1:0] read_data;
  reg defined;
  reg writable;
  reg refused;

  always @(*) begin
    read_data = {KG_RB_DW{1'b0}};
    defined   = 1'b1;
    writable  = 1'b0;
    refused   = 1'b0;
    if (ring_hit) begin
      case (ring_reg)
        RING_BASE: begin
          read_data = {sel_base, 6'd0};
          writable  = 1'b1;
        end
        RING_SIZE: begin
          read_data = {27'd0, sel_size};
          writable  = 1'b1;
          refused   = (host_wdata[SIZE_W-1:0] > SIZE_MAX);
        end
        RING_WR_INDEX: begin
          read_data = sel_wr_index;
        end
        RING_RD_INDEX: begin
          read_data = sel_rd;
          writable  = 1'b1;
        end
        RING_CTRL: begin
          read_data = {31'd0, sel_enable};
          writable  = 1'b1;
        end
        RING_STATUS: begin
          read_data = {28'd0, sel_resp, sel_full, sel_stopped};
        end
        RING_DROPS: begin
          read_data = sel_drops;
        end
        default: begin
          defined = 1'b0;
        end
      endcase
    end else begin
      case (host_offset)
        OFF_ID: begin
          read_data = ID_VALUE;
        end
        OFF_BUILD: begin
          read_data = BUILD_VALUE;
        end
        OFF_CTRL: begin
          writable = 1'b1;
        end
        OFF_STATUS: begin
          read_data = {26'd0, load_resp, 1'b0, load_error, load_busy, soft_busy};
        end
        OFF_IRQ_STATUS: begin
          read_data = irq_status_q;
          writable  = 1'b1;
        end
        OFF_IRQ_ENABLE: begin
          read_data = irq_enable_q;
          writable  = 1'b1;
        end
        OFF_IRQ_LEVEL: begin
          read_data = {{(KG_RB_DW - LEVEL_W) {1'b0}}, irq_level};
        end
        OFF_IRQ_LEVEL_EN: begin
          read_data = {{(KG_RB_DW - LEVEL_W) {1'b0}}, level_enable_q};
          writable  = 1'b1;
        end
        OFF_CYCLES_LO: begin
          read_data = cycles_lo_q;
        end
        OFF_CYCLES_HI: begin
          read_data = cycles_hi_latch_q;
        end
        OFF_RB_TIMEOUTS: begin
          read_data = timeouts_q;
        end
        default: begin
          defined = 1'b0;
        end
      endcase
    end
  end

  wire acc_err = ~defined | (host_write & (~writable | refused));
  wire acc_ok_write = acc_write & ~acc_err;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rdata <= {KG_RB_DW{1'b0}};
      host_err   <= 1'b0;
    end else if (host_acc) begin
      host_rdata <= (host_write | acc_err) ? {KG_RB_DW{1'b0}} : read_data;
      host_err   <= acc_err;
    end
  end

  // strobes per register
  wire wr_ctrl = acc_ok_write & ~ring_hit & (host_offset == OFF_CTRL);
  wire wr_irq_status = acc_ok_write & ~ring_hit & (host_offset == OFF_IRQ_STATUS);
  wire wr_irq_enable = acc_ok_write & ~ring_hit & (host_offset == OFF_IRQ_ENABLE);
  wire wr_level_enable = acc_ok_write & ~ring_hit & (host_offset == OFF_IRQ_LEVEL_EN);
  wire rd_cycles_lo = acc_read & ~ring_hit & (host_offset == OFF_CYCLES_LO);

  reg [NRING-1:0] wr_ring;
  integer r;

  always @(*) begin
    for (r = 0; r < NRING; r = r + 1) begin
      wr_ring[r] = acc_ok_write & ring_hit & (ring_sel == r[1:0]);
    end
  end

  // clear-on-read strobes, decoded in the cycle before the access for timing
  wire dec_read = host_dec & ~host_write;
  reg [NRING-1:0] rd_drops_q;
  reg rd_timeouts_q;
  integer d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_drops_q <= {NRING{1'b0}};
      rd_timeouts_q <= 1'b0;
    end else begin
      for (d = 0; d < NRING; d = d + 1) begin
        rd_drops_q[d] <= dec_read & ring_hit & (ring_sel == d[1:0]) & (ring_reg == RING_DROPS);
      end
      rd_timeouts_q <= dec_read & ~ring_hit & (host_offset == OFF_RB_TIMEOUTS);
    end
  end

  wire wr_base = (ring_reg == RING_BASE);
  wire wr_size = (ring_reg == RING_SIZE);
  wire wr_rd = (ring_reg == RING_RD_INDEX);
  wire wr_rctrl = (ring_reg == RING_CTRL);

  // ring fill: SIZE is at most 16, so the upper half of WR_INDEX - RD_INDEX must be zero for
  // room, which it is exactly when the upper halves differ by the borrow of the lower half
  reg [IDX_W/2:0] fill_low[0:NRING-1];
  reg [NRING-1:0] fill_high_zero;
  integer f;

  always @(*) begin
    for (f = 0; f < NRING; f = f + 1) begin
      fill_low[f] = {1'b0, wr_index[f][IDX_W/2-1:0]} - {1'b0, rd_q[f][IDX_W/2-1:0]};
      fill_high_zero[f] = fill_low[f][IDX_W/2] ?
          (wr_index[f][IDX_W-1:IDX_W/2] == rd_q[f][IDX_W-1:IDX_W/2] + 1'b1) :
          (wr_index[f][IDX_W-1:IDX_W/2] == rd_q[f][IDX_W-1:IDX_W/2]);
    end
  end

  // ring registers
  integer n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= {NRING{1'b0}};
      for (n = 0; n < NRING; n = n + 1) begin
        base_q[n] <= {BASE_W{1'b0}};
        size_q[n] <= {SIZE_W{1'b0}};
        rd_q[n]   <= {IDX_W{1'b0}};
        full_q[n] <= 1'b0;
      end
    end else begin
      for (n = 0; n < NRING; n = n + 1) begin
        if (wr_ring[n] & wr_base) begin
          base_q[n] <= host_wdata[KG_AXI_AW-1:6];
        end
        if (wr_ring[n] & wr_size) begin
          size_q[n] <= host_wdata[SIZE_W-1:0];
        end
        if (wr_ring[n] & wr_rd) begin
          rd_q[n] <= host_wdata;
        end
        if (wr_ring[n] & wr_rctrl) begin
          enable_q[n] <= host_wdata[0];
        end

        full_q[n] <= !fill_high_zero[n] ||
            (|(fill_low[n][IDX_W/2-1:0] & ({(IDX_W / 2) {1'b1}} << size_q[n])));
      end
    end
  end

  // drop counts, cleared by a read and held at 2^32 - 1; the increments arrive from the
  // record ports and are registered first
  genvar c;
  generate
    for (c = 0; c < NRING; c = c + 1) begin : g_drops
      reg [IDX_W-1:0] drops_q;
      reg [1:0] inc;
      wire [IDX_W:0] drops_sum = {1'b0, drops_q} + {{(IDX_W - 1) {1'b0}}, inc};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inc <= 2'd0;
        end else begin
          inc <= ring_drop_inc[c*2+:2];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drops_q <= {IDX_W{1'b0}};
        end else if (rd_drops_q[c]) begin
          drops_q <= {{(IDX_W - 2) {1'b0}}, inc};
        end else if (drops_sum[IDX_W]) begin
          drops_q <= {IDX_W{1'b1}};
        end else begin
          drops_q <= drops_sum[IDX_W-1:0];
        end
      end

      assign drops[c] = drops_q;
    end
  endgenerate

  genvar g;
  generate
    for (g = 0; g < NRING; g = g + 1) begin : g_ring_out
      assign ring_base[g*BASE_W+:BASE_W] = base_q[g];
      assign ring_size[g*SIZE_W+:SIZE_W] = size_q[g];
      assign ring_rd[g*IDX_W+:IDX_W] = rd_q[g];
      assign ring_restart[g] = wr_ring[g] & wr_rctrl & host_wdata[1];
      assign ring_cfg_wr[g] = wr_ring[g];
    end
  endgenerate

  assign ring_enable = enable_q;

  // interrupts
  wire [KG_IRQ_W-1:0] irq_set = evt | {{(KG_IRQ_W - HOST_EVT_W) {1'b0}}, host_evt};
  wire [KG_IRQ_W-1:0] irq_clear = wr_irq_status ? host_wdata : {KG_IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {KG_IRQ_W{1'b0}};
      irq_enable_q <= {KG_IRQ_W{1'b0}};
      level_enable_q <= {LEVEL_W{1'b0}};
      irq <= 1'b0;
      soft_start <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (wr_irq_enable) begin
        irq_enable_q <= host_wdata;
      end
      if (wr_level_enable) begin
        level_enable_q <= host_wdata[LEVEL_W-1:0];
      end
      irq <= (|(irq_status_q & irq_enable_q)) | (|(irq_level & level_enable_q));
      soft_start <= wr_ctrl & host_wdata[0];
    end
  end

  // cycle count, the carry is taken one cycle early so both halves step together
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_lo_q <= 32'd0;
      cycles_hi_q <= 32'd0;
      cycles_carry_q <= 1'b0;
      cycles_hi_latch_q <= 32'd0;
    end else begin
      cycles_lo_q <= cycles_lo_q + 32'd1;
      cycles_carry_q <= (cycles_lo_q == 32'hFFFF_FFFE);
      if (cycles_carry_q) begin
        cycles_hi_q <= cycles_hi_q + 32'd1;
      end
      if (rd_cycles_lo) begin
        cycles_hi_latch_q <= cycles_hi_q;
      end
    end
  end

  // register bus time-outs, cleared by a read and held at 2^32 - 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timeouts_q <= 32'd0;
    end else if (rd_timeouts_q) begin
      timeouts_q <= {31'd0, rb_timeout};
    end else if (rb_timeout && timeouts_q != 32'hFFFF_FFFF) begin
      timeouts_q <= timeouts_q + 32'd1;
    end
  end

endmodule
