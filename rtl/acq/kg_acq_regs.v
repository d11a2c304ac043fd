module kg_acq_regs (
    clk,
    rst_n,
    sr_abort,
    rb_req,
    rb_write,
    rb_addr,
    rb_wdata,
    rb_wstrb,
    rb_ack,
    rb_err,
    rb_rdata,
    queue_full,
    queue_depth,
    queue_flushing,
    busy,
    jobs_in,
    jobs_done,
    host_push,
    host_job,
    flush,
    push_refused,
    sched_code,
    sched_fwd,
    sched_inv,
    dwell_factor,
    ho_lead,
    code_period,
    code_rate,
    code_aid
);

  `include "kg_defs.vh"

  parameter integer NB = 2;

  localparam [KG_RB_AW-1:0] OFS_PUSH = 12'h020;
  localparam [KG_RB_AW-1:0] OFS_FLUSH = 12'h024;
  localparam [KG_RB_AW-1:0] OFS_STATUS = 12'h028;
  localparam [KG_RB_AW-1:0] OFS_JOBS_IN = 12'h02C;
  localparam [KG_RB_AW-1:0] OFS_JOBS_DONE = 12'h030;
  localparam [KG_RB_AW-1:0] OFS_SCHED_CODE = 12'h034;
  localparam [KG_RB_AW-1:0] OFS_SCHED_FWD = 12'h038;
  localparam [KG_RB_AW-1:0] OFS_SCHED_INV = 12'h03C;
  localparam [KG_RB_AW-1:0] OFS_DWELL = 12'h040;
  localparam [KG_RB_AW-1:0] OFS_LEAD = 12'h044;
  localparam [KG_RB_AW-1:0] OFS_BAND = 12'h100;
  localparam [7:0] DWELL_RESET = 8'h30;
  localparam [KG_FFT_SCHED_W-1:0] SCHED_CODE_RESET = 14'h007F;
  localparam [KG_FFT_SCHED_W-1:0] SCHED_FWD_RESET = 14'h0000;
  localparam [KG_FFT_SCHED_W-1:0] SCHED_INV_RESET = 14'h0001;
  localparam [7:0] LEAD_RESET = 8'd2;
  localparam [2:0] BANDS = NB[2:0];

  input wire clk;
  input wire rst_n;
  input wire sr_abort;
  input wire rb_req;
  input wire rb_write;
  input wire [KG_RB_AW-1:0] rb_addr;
  input wire [KG_RB_DW-1:0] rb_wdata;
  input wire [3:0] rb_wstrb;
  output reg rb_ack;
  output reg rb_err;
  output reg [KG_RB_DW-1:0] rb_rdata;
  input wire queue_full;
  input wire [5:0] queue_depth;
  input wire queue_flushing;
  input wire busy;
  input wire [31:0] jobs_in;
  input wire [31:0] jobs_done;
  output wire host_push;
  output wire [KG_JOB_W-1:0] host_job;
  output wire flush;
  output wire push_refused;
  output reg [KG_FFT_SCHED_W-1:0] sched_code;
  output reg [KG_FFT_SCHED_W-1:0] sched_fwd;
  output reg [KG_FFT_SCHED_W-1:0] sched_inv;
  output reg [7:0] dwell_factor;
  output reg [7:0] ho_lead;
  output wire [NB*16-1:0] code_period;
  output wire [NB*32-1:0] code_rate;
  output wire [NB*16-1:0] code_aid;

  reg     [        31:0] stage       [   0:7];
  reg     [        15:0] period_q    [0:NB-1];
  reg     [        31:0] rate_q      [0:NB-1];
  reg     [        15:0] aid_q       [0:NB-1];

  // request stage
  reg                    req_q;
  reg                    write_q;
  reg     [KG_RB_AW-1:0] addr_q;
  reg     [KG_RB_DW-1:0] wdata_q;
  reg                    strb_ok_q;
  reg                    push_hit_q;
  reg                    flush_hit_q;

  reg                    hit;
  reg                    writable;
  reg     [KG_RB_DW-1:0] read_value;
  wire                   band_hit;
  wire    [         1:0] band_sel;
  wire    [         1:0] band_reg;
  wire                   write_ok;

  integer                w;
  integer                b;

  assign band_sel = addr_q[5:4];
  assign band_reg = addr_q[3:2];
  assign band_hit = (addr_q[KG_RB_AW-1:6] == OFS_BAND[KG_RB_AW-1:6]) && ({1'b0, band_sel} < BANDS) &&
      (band_reg != 2'd3) && (addr_q[1:0] == 2'b00);

  // address decode
  always @(*) begin
    hit = 1'b1;
    writable = 1'b1;
    read_value = {KG_RB_DW{1'b0}};
    if (addr_q[KG_RB_AW-1:5] == 7'd0 && addr_q[1:0] == 2'b00) begin
      read_value = stage[addr_q[4:2]];
    end else begin
      case (addr_q)
        OFS_PUSH: read_value = {KG_RB_DW{1'b0}};
        OFS_FLUSH: read_value = {KG_RB_DW{1'b0}};
        OFS_STATUS: begin
          read_value[5:0] = queue_depth;
          read_value[8] = busy;
          read_value[9] = queue_full;
          read_value[10] = queue_flushing;
          writable = 1'b0;
        end
        OFS_JOBS_IN: begin
          read_value = jobs_in;
          writable   = 1'b0;
        end
        OFS_JOBS_DONE: begin
          read_value = jobs_done;
          writable   = 1'b0;
        end
        OFS_SCHED_CODE: read_value[KG_FFT_SCHED_W-1:0] = sched_code;
        OFS_SCHED_FWD: read_value[KG_FFT_SCHED_W-1:0] = sched_fwd;
        OFS_SCHED_INV: read_value[KG_FFT_SCHED_W-1:0] = sched_inv;
        OFS_DWELL: read_value[7:0] = dwell_factor;
        OFS_LEAD: read_value[7:0] = ho_lead;
        default: begin
          if (band_hit) begin
            for (b = 0; b < NB; b = b + 1) begin
              if (band_sel == b[1:0]) begin
                case (band_reg)
                  2'd0: read_value[15:0] = period_q[b];
                  2'd1: read_value = rate_q[b];
                  default: read_value[15:0] = aid_q[b];
                endcase
              end
            end
          end else begin
            hit = 1'b0;
          end
        end
      endcase
    end
  end

  assign write_ok = req_q && write_q && hit && writable && strb_ok_q;
  // pushes and flushes are decoded as the request is taken, so that the queue sees a register
  assign host_push = push_hit_q && !queue_full && !sr_abort;
  assign push_refused = push_hit_q && queue_full;
  assign flush = flush_hit_q && wdata_q[0];

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_job
      assign host_job[g*32+:32] = stage[g];
    end
    for (g = 0; g < NB; g = g + 1) begin : g_band_out
      assign code_period[g*16+:16] = period_q[g];
      assign code_rate[g*32+:32]   = rate_q[g];
      assign code_aid[g*16+:16]    = aid_q[g];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= 1'b0;
      write_q <= 1'b0;
      addr_q <= {KG_RB_AW{1'b0}};
      wdata_q <= {KG_RB_DW{1'b0}};
      strb_ok_q <= 1'b0;
      push_hit_q <= 1'b0;
      flush_hit_q <= 1'b0;
      rb_ack <= 1'b0;
      rb_err <= 1'b0;
      rb_rdata <= {KG_RB_DW{1'b0}};
    end else begin
      req_q <= rb_req;
      push_hit_q <= rb_req && rb_write && (rb_addr == OFS_PUSH) && (rb_wstrb == 4'b1111);
      flush_hit_q <= rb_req && rb_write && (rb_addr == OFS_FLUSH) && (rb_wstrb == 4'b1111);
      if (rb_req) begin
        write_q <= rb_write;
        addr_q <= rb_addr;
        wdata_q <= rb_wdata;
        strb_ok_q <= (rb_wstrb == 4'b1111);
      end
      rb_ack <= req_q;
      rb_err <= req_q && (!hit || (write_q && (!writable || !strb_ok_q)) ||
          (write_q && addr_q == OFS_PUSH && (queue_full || sr_abort)));
      rb_rdata <= (req_q && !write_q && hit) ? read_value : {KG_RB_DW{1'b0}};
    end
  end

  // register file
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (w = 0; w < 8; w = w + 1) begin
        stage[w] <= 32'd0;
      end
      sched_code <= SCHED_CODE_RESET;
      sched_fwd <= SCHED_FWD_RESET;
      sched_inv <= SCHED_INV_RESET;
      dwell_factor <= DWELL_RESET;
      ho_lead <= LEAD_RESET;
      for (b = 0; b < NB; b = b + 1) begin
        period_q[b] <= (b == 0) ? 16'd1023 : 16'd10230;
        rate_q[b]   <= (b == 0) ? 32'd107374182 : 32'd1073741824;
        aid_q[b]    <= (b == 0) ? 16'd4467 : 16'd59814;
      end
    end else if (write_ok) begin
      if (addr_q[KG_RB_AW-1:5] == 7'd0) begin
        stage[addr_q[4:2]] <= wdata_q;
      end
      case (addr_q)
        OFS_SCHED_CODE: sched_code <= wdata_q[KG_FFT_SCHED_W-1:0];
        OFS_SCHED_FWD: sched_fwd <= wdata_q[KG_FFT_SCHED_W-1:0];
        OFS_SCHED_INV: sched_inv <= wdata_q[KG_FFT_SCHED_W-1:0];
        OFS_DWELL: dwell_factor <= wdata_q[7:0];
        OFS_LEAD: ho_lead <= wdata_q[7:0];
        default: begin
          if (band_hit) begin
            for (b = 0; b < NB; b = b + 1) begin
              if (band_sel == b[1:0]) begin
                case (band_reg)
                  2'd0: period_q[b] <= wdata_q[15:0];
                  2'd1: rate_q[b] <= wdata_q;
                  default: aid_q[b] <= wdata_q[15:0];
                endcase
              end
            end
          end
        end
      endcase
    end
  end

endmodule
