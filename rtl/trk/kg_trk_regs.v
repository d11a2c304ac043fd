module kg_trk_regs (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        rb_req,
    input  wire        rb_write,
    input  wire [11:0] rb_addr,
    input  wire [31:0] rb_wdata,
    input  wire [ 3:0] rb_wstrb,
    output reg         rb_ack,
    output reg         rb_err,
    output reg  [31:0] rb_rdata,
    input  wire [15:0] status_cn0,
    input  wire [ 7:0] status_lock,
    input  wire        stale_event,
    input  wire        loss_event,
    output reg  [ 4:0] ctrl,
    output reg  [15:0] fll_dumps,
    output reg  [15:0] pullin_dumps,
    output reg  [ 3:0] pli_shift,
    output wire [ 3:0] pli_shift_high,
    output reg  [23:0] pli_on,
    output reg  [23:0] pli_off,
    output reg  [ 3:0] cn0_log2,
    output reg  [ 7:0] loss_windows,
    output reg  [15:0] cn0_offset,
    output reg  [15:0] cn0_lock,
    output reg  [15:0] cn0_loss,
    output reg  [ 5:0] bitsync_high,
    output reg  [ 5:0] bitsync_low,
    output reg  [31:0] reacq_word0,
    output reg  [31:0] reacq_word1,
    output reg  [15:0] reacq_spacing,
    output wire [20:0] coef_k1,
    output wire [20:0] coef_k2,
    output wire [20:0] coef_k3,
    output wire [20:0] coef_kf1,
    output wire [20:0] coef_kf2,
    output wire [20:0] coef_kd1,
    output wire [20:0] coef_kd2,
    output reg  [ 5:0] chan_sel,
    output reg         slip_clear,
    output reg  [ 5:0] slip_clear_chan
);

  localparam [11:0] A_CTRL = 12'h000;
  localparam [11:0] A_MODE = 12'h004;
  localparam [11:0] A_PLI_CTRL = 12'h008;
  localparam [11:0] A_PLI_ON = 12'h00C;
  localparam [11:0] A_PLI_OFF = 12'h010;
  localparam [11:0] A_CN0_CTRL = 12'h014;
  localparam [11:0] A_CN0_OFFSET = 12'h018;
  localparam [11:0] A_CN0_THRESH = 12'h01C;
  localparam [11:0] A_BITSYNC = 12'h020;
  localparam [11:0] A_REACQ_JOB0 = 12'h024;
  localparam [11:0] A_REACQ_JOB1 = 12'h028;
  localparam [11:0] A_REACQ_JOB2 = 12'h02C;
  localparam [11:0] A_K1 = 12'h040;
  localparam [11:0] A_KD2 = 12'h058;
  localparam [11:0] A_CHAN_SEL = 12'h080;
  localparam [11:0] A_CHAN_STATUS = 12'h084;
  localparam [11:0] A_SLIP_CLEAR = 12'h088;
  localparam [11:0] A_STALE = 12'h08C;
  localparam [11:0] A_LOSSES = 12'h090;

  localparam [31:0] REACQ_WORD0_MASK = 32'h00C0_04C0;
  localparam [31:0] REACQ_WORD1_MASK = 32'hFF00_FFFF;

  reg [20:0] coef_q[0:6];
  reg [31:0] stale_count;
  reg [31:0] loss_count;
  reg req_q;
  reg write_q;
  reg [11:0] addr_q;
  reg [31:0] wdata_q;
  reg strobe_ok_q;

  assign coef_k1  = coef_q[0];
  assign coef_k2  = coef_q[1];
  assign coef_k3  = coef_q[2];
  assign coef_kf1 = coef_q[3];
  assign coef_kf2 = coef_q[4];
  assign coef_kd1 = coef_q[5];
  assign coef_kd2 = coef_q[6];

  // decode of the held request
  wire is_coef = (addr_q >= A_K1) && (addr_q <= A_KD2) && (addr_q[1:0] == 2'b00);
  wire [2:0] coef_index = addr_q[4:2];

  // coefficient read among the seven registers; offset 0x05C is not a coefficient and reads
  // zero here, so the index never passes the end of coef_q
  reg [20:0] coef_read;
  integer r;
  always @(*) begin
    coef_read = 21'd0;
    for (r = 0; r < 7; r = r + 1) begin
      if (r[2:0] == coef_index) begin
        coef_read = coef_q[r];
      end
    end
  end
  wire log2_ok = (wdata_q[3:0] >= 4'd2) && (wdata_q[3:0] <= 4'd10);
  wire windows_ok = (wdata_q[15:8] != 8'd0);

  reg read_ok;
  reg write_ok;
  reg [31:0] read_value;

  always @(*) begin
    read_ok = 1'b1;
    write_ok = 1'b1;
    read_value = 32'd0;
    case (addr_q)
      A_CTRL: read_value = {27'd0, ctrl};
      A_MODE: read_value = {pullin_dumps, fll_dumps};
      A_PLI_CTRL: read_value = {28'd0, pli_shift};
      A_PLI_ON: read_value = {8'd0, pli_on};
      A_PLI_OFF: read_value = {8'd0, pli_off};
      A_CN0_CTRL: begin
        read_value = {16'd0, loss_windows, 4'd0, cn0_log2};
        write_ok   = log2_ok && windows_ok;
      end
      A_CN0_OFFSET: read_value = {16'd0, cn0_offset};
      A_CN0_THRESH: read_value = {cn0_loss, cn0_lock};
      A_BITSYNC: read_value = {18'd0, bitsync_low, 2'd0, bitsync_high};
      A_REACQ_JOB0: read_value = reacq_word0;
      A_REACQ_JOB1: read_value = reacq_word1;
      A_REACQ_JOB2: read_value = {16'd0, reacq_spacing};
      A_CHAN_SEL: read_value = {26'd0, chan_sel};
      A_CHAN_STATUS: begin
        read_value = {8'd0, status_lock, status_cn0};
        write_ok   = 1'b0;
      end
      A_SLIP_CLEAR: read_value = 32'd0;
      A_STALE: begin
        read_value = stale_count;
        write_ok   = 1'b0;
      end
      A_LOSSES: begin
        read_value = loss_count;
        write_ok   = 1'b0;
      end
      default: begin
        if (is_coef) begin
          read_value = {11'd0, coef_read};
        end else begin
          read_ok  = 1'b0;
          write_ok = 1'b0;
        end
      end
    endcase
  end

  wire accept_write = req_q && write_q && write_ok && strobe_ok_q;

  // request held one cycle, answered in the next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q       <= 1'b0;
      write_q     <= 1'b0;
      addr_q      <= 12'd0;
      wdata_q     <= 32'd0;
      strobe_ok_q <= 1'b0;
      rb_ack      <= 1'b0;
      rb_err      <= 1'b0;
      rb_rdata    <= 32'd0;
    end else begin
      req_q <= rb_req;
      rb_ack <= req_q;
      rb_err <= 1'b0;
      rb_rdata <= 32'd0;
      if (rb_req) begin
        write_q     <= rb_write;
        addr_q      <= rb_addr;
        wdata_q     <= rb_wdata;
        strobe_ok_q <= (rb_wstrb == 4'hF);
      end
      if (req_q) begin
        if (write_q) begin
          rb_err <= !(write_ok && strobe_ok_q);
        end else begin
          rb_err   <= !read_ok;
          rb_rdata <= read_ok ? read_value : 32'd0;
        end
      end
    end
  end

  // a second copy of PLI_CTRL.SHIFT for the upper half of the indicator step, kept apart so
  // that each half of the shifter has a driver of its own
  (* keep *) reg [3:0] pli_shift_copy;
  assign pli_shift_high = pli_shift_copy;

  // register file
  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl            <= 5'b01000;
      fll_dumps       <= 16'd100;
      pullin_dumps    <= 16'd500;
      pli_shift       <= 4'd5;
      pli_shift_copy  <= 4'd5;
      pli_on          <= 24'h080000;
      pli_off         <= 24'h040000;
      cn0_log2        <= 4'd7;
      loss_windows    <= 8'd3;
      cn0_offset      <= 16'd7680;
      cn0_lock        <= 16'h2000;
      cn0_loss        <= 16'h1E00;
      bitsync_high    <= 6'd10;
      bitsync_low     <= 6'd3;
      reacq_word0     <= 32'd0;
      reacq_word1     <= 32'h6000_4D03;
      reacq_spacing   <= 16'd260;
      chan_sel        <= 6'd0;
      slip_clear      <= 1'b0;
      slip_clear_chan <= 6'd0;
      for (c = 0; c < 7; c = c + 1) begin
        coef_q[c] <= 21'd0;
      end
    end else begin
      slip_clear <= 1'b0;
      if (accept_write) begin
        case (addr_q)
          A_CTRL:       ctrl <= wdata_q[4:0];
          A_MODE: begin
            fll_dumps    <= wdata_q[15:0];
            pullin_dumps <= wdata_q[31:16];
          end
          A_PLI_CTRL: begin
            pli_shift      <= wdata_q[3:0];
            pli_shift_copy <= wdata_q[3:0];
          end
          A_PLI_ON:     pli_on <= wdata_q[23:0];
          A_PLI_OFF:    pli_off <= wdata_q[23:0];
          A_CN0_CTRL: begin
            cn0_log2     <= wdata_q[3:0];
            loss_windows <= wdata_q[15:8];
          end
          A_CN0_OFFSET: cn0_offset <= wdata_q[15:0];
          A_CN0_THRESH: begin
            cn0_lock <= wdata_q[15:0];
            cn0_loss <= wdata_q[31:16];
          end
          A_BITSYNC: begin
            bitsync_high <= wdata_q[5:0];
            bitsync_low  <= wdata_q[13:8];
          end
          A_REACQ_JOB0: reacq_word0 <= wdata_q & REACQ_WORD0_MASK;
          A_REACQ_JOB1: reacq_word1 <= wdata_q & REACQ_WORD1_MASK;
          A_REACQ_JOB2: reacq_spacing <= wdata_q[15:0];
          A_CHAN_SEL:   chan_sel <= wdata_q[5:0];
          A_SLIP_CLEAR: begin
            slip_clear      <= 1'b1;
            slip_clear_chan <= wdata_q[5:0];
          end
          default: begin
            if (is_coef) begin
              for (c = 0; c < 7; c = c + 1) begin
                if (c[2:0] == coef_index) begin
                  coef_q[c] <= wdata_q[20:0];
                end
              end
            end
          end
        endcase
      end
    end
  end

  // event counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_count <= 32'd0;
      loss_count  <= 32'd0;
    end else begin
      if (stale_event) begin
        stale_count <= stale_count + 32'd1;
      end
      if (loss_event) begin
        loss_count <= loss_count + 32'd1;
      end
    end
  end

endmodule
