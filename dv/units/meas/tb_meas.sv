`timescale 1ns / 1ps

module tb_meas;

  `include "kg_defs.vh"
  `include "kg_build.vh"

  localparam integer NB = KG_NB;
  localparam integer NCH = KG_NCH;
  localparam real CORE_HALF = 1.111;

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #(CORE_HALF) clk = ~clk;

  // device under test
  reg rb_req = 1'b0;
  reg rb_write = 1'b0;
  reg [KG_RB_AW-1:0] rb_addr = '0;
  reg [KG_RB_DW-1:0] rb_wdata = '0;
  reg [3:0] rb_wstrb = 4'hF;
  wire rb_ack;
  wire rb_err;
  wire [KG_RB_DW-1:0] rb_rdata;
  reg time_mark = 1'b0;
  reg [NB-1:0] band_valid = '0;
  reg [NB*KG_CNT_W-1:0] band_count = '0;
  reg [NB-1:0] band_rst = '0;
  reg start_valid = 1'b0;
  reg [KG_CH_W-1:0] start_chan = '0;
  reg [KG_CHGEN_W-1:0] start_gen = '0;
  reg [1:0] start_band = '0;
  wire epoch_valid;
  wire [NB*KG_CNT_W-1:0] epoch_index;
  reg latch_valid = 1'b0;
  reg [KG_CH_W-1:0] latch_chan = '0;
  reg [KG_LATCH_ST_W-1:0] latch_status = '0;
  reg [KG_CPH_W-1:0] latch_code_phase = '0;
  reg [2*KG_NCO_W-1:0] latch_carr_phase = '0;
  reg [KG_NCO_W-1:0] latch_code_rate = '0;
  reg [KG_NCO_W-1:0] latch_carr_rate = '0;
  reg [31:0] latch_periods = '0;
  reg [NB-1:0] latch_band_done = '0;
  wire [KG_CH_W-1:0] stat_rd_chan;
  reg [KG_CN0_W-1:0] stat_cn0 = '0;
  reg [KG_LOCK_W-1:0] stat_lock = '0;
  reg [KG_MON_STAT_W-1:0] stat_mon = '0;
  wire meas_valid;
  wire [KG_REC_W-1:0] meas_rec;
  wire epoch_pulse;
  wire [KG_MEAS_EVT_W-1:0] evt;

  kg_meas_top #(
      .NB (NB),
      .NCH(NCH)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rb_req(rb_req),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack),
      .rb_err(rb_err),
      .rb_rdata(rb_rdata),
      .time_mark(time_mark),
      .band_valid(band_valid),
      .band_count(band_count),
      .band_rst(band_rst),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_gen(start_gen),
      .start_band(start_band),
      .epoch_valid(epoch_valid),
      .epoch_index(epoch_index),
      .latch_valid(latch_valid),
      .latch_chan(latch_chan),
      .latch_status(latch_status),
      .latch_code_phase(latch_code_phase),
      .latch_carr_phase(latch_carr_phase),
      .latch_code_rate(latch_code_rate),
      .latch_carr_rate(latch_carr_rate),
      .latch_periods(latch_periods),
      .latch_band_done(latch_band_done),
      .stat_rd_chan(stat_rd_chan),
      .stat_cn0(stat_cn0),
      .stat_lock(stat_lock),
      .stat_mon(stat_mon),
      .meas_valid(meas_valid),
      .meas_rec(meas_rec),
      .epoch_pulse(epoch_pulse),
      .evt(evt),
      .pps_hand_valid(),
      .pps_hand_ready(1'b0),
      .pps_hand_index(),
      .pps_hand_width(),
      .pps_report_valid(1'b0),
      .pps_report_late(1'b0),
      .pps_mark_valid(1'b0),
      .pps_mark_index(48'd0),
      .pps_overrun(1'b0),
      .time_valid(),
      .time_ready(1'b1),
      .time_rec(),
      .pps_irq()
  );

  // tracking unit: C/N0, lock flags and monitor state of each channel, answered one cycle
  // after the read
  reg [KG_CN0_W-1:0] cn0_table[0:63];
  reg [KG_LOCK_W-1:0] lock_table[0:63];
  reg [KG_MON_STAT_W-1:0] mon_table[0:63];
  initial begin
    for (int c = 0; c < 64; c++) begin
      cn0_table[c]  = '0;
      lock_table[c] = '0;
      mon_table[c]  = '0;
    end
  end
  always @(posedge clk) begin
    stat_cn0  <= cn0_table[stat_rd_chan];
    stat_lock <= lock_table[stat_rd_chan];
    stat_mon  <= mon_table[stat_rd_chan];
  end

  // files
  integer stim_fd;
  integer log_fd;
  string stim_name;
  string log_name;
  integer checks = 0;
  integer errors = 0;

  task automatic fail(input string what);
    errors = errors + 1;
    $display("error at %0t: %s", $time, what);
  endtask

  // stimulus: one event a line, "<cycle> <kind> <fields>", in cycle order
  integer cycle = 0;
  integer next_cycle = 0;
  string kind;
  logic have_line = 1'b0;
  logic finished = 1'b0;

  task automatic read_head();
    if ($fscanf(stim_fd, "%d %s", next_cycle, kind) != 2) begin
      fail("stimulus ends without its closing line");
      finished = 1'b1;
      have_line = 1'b0;
    end else begin
      have_line = 1'b1;
    end
  endtask

  integer a0;
  integer a1;
  integer a2;
  integer a3;
  logic [63:0] h0;
  logic [63:0] h1;
  logic [63:0] h2;
  logic [63:0] h3;
  logic [63:0] h4;
  logic [KG_MON_STAT_W-1:0] mon_value;

  task automatic apply_line();
    case (kind)
      "V": begin
        void'($fscanf(stim_fd, "%d %h", a0, h0));
        band_valid[a0] = 1'b1;
        band_count[a0*KG_CNT_W+:KG_CNT_W] = h0[KG_CNT_W-1:0];
      end
      "R": begin
        void'($fscanf(stim_fd, "%d %d", a0, a1));
        band_rst[a0] = a1[0];
      end
      "S": begin
        void'($fscanf(stim_fd, "%d %d %d", a0, a1, a2));
        start_valid = 1'b1;
        start_chan = a0[KG_CH_W-1:0];
        start_gen = a1[KG_CHGEN_W-1:0];
        start_band = a2[1:0];
      end
      "L": begin
        void'($fscanf(stim_fd, "%d %d %h %h %h %h %h", a0, a1, h0, h1, h2, h3, h4));
        latch_valid = 1'b1;
        latch_chan = a0[KG_CH_W-1:0];
        latch_status = a1[KG_LATCH_ST_W-1:0];
        latch_code_phase = h0[KG_CPH_W-1:0];
        latch_carr_phase = h1;
        latch_code_rate = h2[31:0];
        latch_carr_rate = h3[31:0];
        latch_periods = h4[31:0];
      end
      "D": begin
        void'($fscanf(stim_fd, "%d", a0));
        latch_band_done = a0[NB-1:0];
      end
      "Q": begin
        void'($fscanf(stim_fd, "%d %h %h %h", a0, h0, h1, h2));
        rb_req = 1'b1;
        rb_write = a0[0];
        rb_addr = h0[KG_RB_AW-1:0];
        rb_wdata = h1[31:0];
        rb_wstrb = h2[3:0];
      end
      "C": begin
        void'($fscanf(stim_fd, "%d %h %h %h", a0, h0, h1, mon_value));
        cn0_table[a0] = h0[KG_CN0_W-1:0];
        lock_table[a0] = h1[KG_LOCK_W-1:0];
        mon_table[a0] = mon_value;
      end
      "M": begin
        // an asynchronous change, a given number of picoseconds after the clock edge
        void'($fscanf(stim_fd, "%d %d", a0, a1));
        fork
          automatic integer delay = a0;
          automatic logic level = a1[0];
          begin
            #((delay - 100) * 1ps);
            time_mark = level;
          end
        join_none
      end
      "X": begin
        void'($fscanf(stim_fd, "%d", a0));
        fork
          automatic integer delay = a0;
          begin
            #((delay - 100) * 1ps);
            rst_n = 1'b0;
          end
        join_none
      end
      "Y": rst_n = 1'b1;
      "END": finished = 1'b1;
      default: begin
        fail({"unknown stimulus kind ", kind});
        finished = 1'b1;
      end
    endcase
  endtask

  // output monitor: the values of each cycle, seen at the edge that ends it
  task automatic monitor();
    if (epoch_valid) begin
      $fwrite(log_fd, "E %0d", cycle);
      for (int b = 0; b < NB; b++) $fwrite(log_fd, " %0h", epoch_index[b*KG_CNT_W+:KG_CNT_W]);
      $fwrite(log_fd, "\n");
    end
    if (epoch_pulse) $fdisplay(log_fd, "P %0d", cycle);
    if (evt != 0) $fdisplay(log_fd, "V %0d %0d", cycle, evt);
    if (meas_valid) $fdisplay(log_fd, "M %0d %0h", cycle, meas_rec);
    if (rb_ack) $fdisplay(log_fd, "B %0d %0d %0h", cycle, rb_err, rb_rdata);
    checks = checks + 1;
    if (!rb_ack && (rb_rdata != 0 || rb_err)) fail("rb_rdata or rb_err set without rb_ack");
    checks = checks + 1;
    if (epoch_pulse !== epoch_valid) fail("epoch_pulse differs from epoch_valid");
    checks = checks + 1;
    if ($isunknown({epoch_valid, epoch_pulse, meas_valid, rb_ack, evt}))
      fail($sformatf("unknown value on a control output: %b %b %b %b %b", epoch_valid, epoch_pulse,
                     meas_valid, rb_ack, evt));
  endtask

  initial begin
    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim");
    if (!$value$plusargs("log=%s", log_name)) $fatal(1, "no +log");
    stim_fd = $fopen(stim_name, "r");
    log_fd  = $fopen(log_name, "w");
    if (stim_fd == 0 || log_fd == 0) $fatal(1, "cannot open the stimulus or the log");
    read_head();
    #0.05;
    rst_n = 1'b0;
    #0.05;
    while (!finished) begin
      // one-cycle inputs fall back, then this cycle's events apply
      band_valid = '0;
      start_valid = 1'b0;
      latch_valid = 1'b0;
      latch_band_done = '0;
      rb_req = 1'b0;
      while (have_line && !finished && next_cycle == cycle) begin
        apply_line();
        if (!finished) read_head();
      end
      if (have_line && next_cycle < cycle) begin
        fail("stimulus out of cycle order");
        finished = 1'b1;
      end
      @(posedge clk);
      monitor();
      cycle = cycle + 1;
      #0.1;
    end
    $fdisplay(log_fd, "T %0d", cycle);
    $fclose(log_fd);
    $display("tb_meas: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("tb_meas failed");
    $finish;
  end

endmodule
