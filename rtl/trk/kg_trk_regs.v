module kg_trk_regs #(
    parameter integer NB  = 2,
    parameter integer NCH = 64
) (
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
    output reg  [ 5:0] slip_clear_chan,
    input  wire [31:0] mon_view_metric0,
    input  wire [31:0] mon_view_metric1,
    input  wire [31:0] mon_view_base0,
    input  wire [31:0] mon_view_base1,
    input  wire [31:0] mon_view_state,
    input  wire [63:0] mon_view_distort,
    input  wire        mon_stale_event,
    input  wire        mon_overrun_event,
    input  wire        mon_windows_event,
    input  wire        mon_learning,
    output reg         mon_en,
    output reg  [ 3:0] mon_w,
    output reg  [ 3:0] mon_b,
    output reg  [ 3:0] mon_smooth,
    output reg  [ 7:0] mon_n,
    output reg  [ 4:0] mon_shift0,
    output wire [ 4:0] mon_shift1,
    output reg  [31:0] mon_noise0,
    output wire [31:0] mon_noise1,
    output wire [63:0] mon_tol,
    output wire [63:0] mon_lim0,
    output wire [63:0] mon_lim1,
    output reg  [ 5:0] mon_sel,
    output wire [63:0] mon_distort_en,
    output wire [63:0] mon_distort_clear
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
  localparam [11:0] A_MON_CTRL = 12'h0A0;
  localparam [11:0] A_MON_SHIFT = 12'h0A4;
  localparam [11:0] A_MON_NOISE0 = 12'h0A8;
  localparam [11:0] A_MON_NOISE1 = 12'h0AC;
  localparam [11:0] A_MON_TOL0 = 12'h0B0;
  localparam [11:0] A_MON_TOL1 = 12'h0B4;
  localparam [11:0] A_MON_LIM0_0 = 12'h0B8;
  localparam [11:0] A_MON_LIM1_0 = 12'h0BC;
  localparam [11:0] A_MON_LIM0_1 = 12'h0C0;
  localparam [11:0] A_MON_LIM1_1 = 12'h0C4;
  localparam [11:0] A_MON_SEL = 12'h0C8;
  localparam [11:0] A_MON_METRIC0 = 12'h0CC;
  localparam [11:0] A_MON_METRIC1 = 12'h0D0;
  localparam [11:0] A_MON_BASE0 = 12'h0D4;
  localparam [11:0] A_MON_BASE1 = 12'h0D8;
  localparam [11:0] A_MON_STATE = 12'h0DC;
  localparam [11:0] A_MON_DISTORT_LO = 12'h0E0;
  localparam [11:0] A_MON_DISTORT_HI = 12'h0E4;
  localparam [11:0] A_MON_DISTORT_EN_LO = 12'h0E8;
  localparam [11:0] A_MON_DISTORT_EN_HI = 12'h0EC;
  localparam [11:0] A_MON_STALE = 12'h0F0;
  localparam [11:0] A_MON_OVERRUN = 12'h0F4;
  localparam [11:0] A_MON_WINDOWS = 12'h0F8;

  localparam [31:0] MON_TOL_RESET = 32'h0333_0333;
  localparam [31:0] MON_LIM_RESET = 32'h7FFF_7FFF;
  localparam [63:0] CHAN_MASK = (NCH >= 64) ? {64{1'b1}} : ((64'd1 << NCH) - 64'd1);
  localparam TWO_BANDS = (NB > 1);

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
  // B is held while a channel learns its baseline
  wire mon_ctrl_ok = (wdata_q[7:4] >= 4'd4) && (wdata_q[7:4] <= 4'd10) &&
      (wdata_q[11:8] <= 4'd8) && (wdata_q[23:16] != 8'd0) &&
      (!mon_learning || (wdata_q[11:8] == mon_b));
  wire mon_shift_ok = (wdata_q[4:0] <= 5'd16) && (wdata_q[12:8] <= 5'd16);

  // monitor registers kept in arrays, and their outputs
  reg [31:0] mon_tol_q[0:1];
  reg [31:0] mon_lim_q[0:3];
  reg [31:0] mon_noise1_q;
  reg [4:0] mon_shift1_q;
  reg [63:0] distort_en_q;
  reg [31:0] distort_high_latch;
  reg [31:0] mon_stale_count;
  reg [31:0] mon_overrun_count;
  reg [31:0] mon_windows_count;
  wire [63:0] distort_view = mon_view_distort & CHAN_MASK;

  assign mon_noise1 = TWO_BANDS ? mon_noise1_q : 32'd0;
  assign mon_shift1 = TWO_BANDS ? mon_shift1_q : 5'd0;
  assign mon_tol = {mon_tol_q[1], mon_tol_q[0]};
  assign mon_lim0 = {mon_lim_q[1], mon_lim_q[0]};
  assign mon_lim1 = TWO_BANDS ? {mon_lim_q[3], mon_lim_q[2]} : 64'd0;
  assign mon_distort_en = distort_en_q;

  wire windows_ok = (wdata_q[15:8] != 8'd0);

  reg read_ok;
  reg write_ok;
  reg [31:0] read_value;
  wire accept_write = req_q && write_q && write_ok && strobe_ok_q;

  // a write of ones clears DISTORT bits in the cycle the write is accepted
  wire distort_write = accept_write &&
      ((addr_q == A_MON_DISTORT_LO) || (addr_q == A_MON_DISTORT_HI));
  assign mon_distort_clear = distort_write ?
      (((addr_q == A_MON_DISTORT_HI) ? {wdata_q, 32'd0} : {32'd0, wdata_q}) & CHAN_MASK) : 64'd0;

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
      A_MON_CTRL: begin
        read_value = {8'd0, mon_n, mon_smooth, mon_b, mon_w, 3'd0, mon_en};
        write_ok   = mon_ctrl_ok;
      end
      A_MON_SHIFT: begin
        read_value = {19'd0, mon_shift1, 3'd0, mon_shift0};
        write_ok   = mon_shift_ok;
      end
      A_MON_NOISE0: read_value = mon_noise0;
      A_MON_NOISE1: begin
        read_value = mon_noise1;
        read_ok    = TWO_BANDS;
        write_ok   = TWO_BANDS;
      end
      A_MON_TOL0: read_value = mon_tol_q[0];
      A_MON_TOL1: read_value = mon_tol_q[1];
      A_MON_LIM0_0: read_value = mon_lim_q[0];
      A_MON_LIM1_0: read_value = mon_lim_q[1];
      A_MON_LIM0_1: begin
        read_value = mon_lim_q[2];
        read_ok    = TWO_BANDS;
        write_ok   = TWO_BANDS;
      end
      A_MON_LIM1_1: begin
        read_value = mon_lim_q[3];
        read_ok    = TWO_BANDS;
        write_ok   = TWO_BANDS;
      end
      A_MON_SEL: read_value = {26'd0, mon_sel};
      A_MON_METRIC0: begin
        read_value = mon_view_metric0;
        write_ok   = 1'b0;
      end
      A_MON_METRIC1: begin
        read_value = mon_view_metric1;
        write_ok   = 1'b0;
      end
      A_MON_BASE0: begin
        read_value = mon_view_base0;
        write_ok   = 1'b0;
      end
      A_MON_BASE1: begin
        read_value = mon_view_base1;
        write_ok   = 1'b0;
      end
      A_MON_STATE: begin
        read_value = mon_view_state;
        write_ok   = 1'b0;
      end
      A_MON_DISTORT_LO: read_value = distort_view[31:0];
      A_MON_DISTORT_HI: read_value = distort_high_latch;
      A_MON_DISTORT_EN_LO: read_value = distort_en_q[31:0];
      A_MON_DISTORT_EN_HI: read_value = distort_en_q[63:32];
      A_MON_STALE: begin
        read_value = mon_stale_count;
        write_ok   = 1'b0;
      end
      A_MON_OVERRUN: begin
        read_value = mon_overrun_count;
        write_ok   = 1'b0;
      end
      A_MON_WINDOWS: begin
        read_value = mon_windows_count;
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

  // monitor registers
  integer m;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_en       <= 1'b0;
      mon_w        <= 4'd8;
      mon_b        <= 4'd2;
      mon_smooth   <= 4'd6;
      mon_n        <= 8'd4;
      mon_shift0   <= 5'd4;
      mon_shift1_q <= 5'd4;
      mon_noise0   <= 32'd0;
      mon_noise1_q <= 32'd0;
      mon_sel      <= 6'd0;
      distort_en_q <= 64'd0;
      for (m = 0; m < 2; m = m + 1) begin
        mon_tol_q[m] <= MON_TOL_RESET;
      end
      for (m = 0; m < 4; m = m + 1) begin
        mon_lim_q[m] <= MON_LIM_RESET;
      end
    end else if (accept_write) begin
      case (addr_q)
        A_MON_CTRL: begin
          mon_en     <= wdata_q[0];
          mon_w      <= wdata_q[7:4];
          mon_b      <= wdata_q[11:8];
          mon_smooth <= wdata_q[15:12];
          mon_n      <= wdata_q[23:16];
        end
        A_MON_SHIFT: begin
          mon_shift0   <= wdata_q[4:0];
          mon_shift1_q <= wdata_q[12:8];
        end
        A_MON_NOISE0: mon_noise0 <= wdata_q;
        A_MON_NOISE1: mon_noise1_q <= wdata_q;
        A_MON_TOL0: mon_tol_q[0] <= wdata_q;
        A_MON_TOL1: mon_tol_q[1] <= wdata_q;
        A_MON_LIM0_0: mon_lim_q[0] <= wdata_q;
        A_MON_LIM1_0: mon_lim_q[1] <= wdata_q;
        A_MON_LIM0_1: mon_lim_q[2] <= wdata_q;
        A_MON_LIM1_1: mon_lim_q[3] <= wdata_q;
        A_MON_SEL: mon_sel <= wdata_q[5:0];
        A_MON_DISTORT_EN_LO: distort_en_q <= {distort_en_q[63:32], wdata_q} & CHAN_MASK;
        A_MON_DISTORT_EN_HI: distort_en_q <= {wdata_q, distort_en_q[31:0]} & CHAN_MASK;
        default: ;
      endcase
    end
  end

  // a read of the low DISTORT word keeps the high word for MON_DISTORT_HI
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      distort_high_latch <= 32'd0;
    end else if (req_q && !write_q && (addr_q == A_MON_DISTORT_LO)) begin
      distort_high_latch <= distort_view[63:32];
    end
  end

  // monitor counters; each event arrives a cycle after it takes effect
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_stale_count   <= 32'd0;
      mon_overrun_count <= 32'd0;
      mon_windows_count <= 32'd0;
    end else begin
      if (mon_stale_event) begin
        mon_stale_count <= mon_stale_count + 32'd1;
      end
      if (mon_overrun_event) begin
        mon_overrun_count <= mon_overrun_count + 32'd1;
      end
      if (mon_windows_event) begin
        mon_windows_count <= mon_windows_count + 32'd1;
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
