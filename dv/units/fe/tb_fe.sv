`timescale 1ns / 1ps

module tb_fe;

  localparam real CORE_HALF = 1.111;

  // clocks and resets
  reg  clk = 1'b0;
  reg  fe_clk = 1'b0;
  reg  rst_n = 1'b0;
  reg  fe_rst_n = 1'b0;
  real fe_half = 12.0;

  always #(CORE_HALF) clk = ~clk;
  always #(fe_half) fe_clk = ~fe_clk;

  // device under test
  reg fe_valid = 1'b0;
  reg [3:0] fe_i = 4'd0;
  reg [3:0] fe_q = 4'd0;
  wire [5:0] fe_gain;
  reg rb_req = 1'b0;
  reg rb_write = 1'b0;
  reg [11:0] rb_addr = 12'd0;
  reg [31:0] rb_wdata = 32'd0;
  reg [3:0] rb_wstrb = 4'hF;
  wire rb_ack;
  wire rb_err;
  wire [31:0] rb_rdata;
  wire out_valid;
  wire [7:0] out_i;
  wire [7:0] out_q;
  wire [3:0] out_flags;
  wire [47:0] out_count;
  wire band_rst;
  wire [7:0] timeline_gen;
  wire timeline_break;
  wire [3:0] evt;

  kg_fe_band #(
      .BAND(0)
  ) dut (
      .fe_clk(fe_clk),
      .fe_rst_n(fe_rst_n),
      .fe_valid(fe_valid),
      .fe_i(fe_i),
      .fe_q(fe_q),
      .fe_gain(fe_gain),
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
      .out_valid(out_valid),
      .out_i(out_i),
      .out_q(out_q),
      .out_flags(out_flags),
      .out_count(out_count),
      .band_rst(band_rst),
      .timeline_gen(timeline_gen),
      .timeline_break(timeline_break),
      .evt(evt),
      .time_mark(1'b0),
      .pps_out(),
      .pps_hand_valid(1'b0),
      .pps_hand_ready(),
      .pps_hand_index(48'd0),
      .pps_hand_width(26'd0),
      .pps_report_valid(),
      .pps_report_late(),
      .pps_mark_valid(),
      .pps_mark_index(),
      .pps_overrun()
  );

  // files and options
  integer log_fd;
  integer stim_fd;
  integer cmd_fd;
  integer burst_on = 1;
  integer burst_off = 0;
  integer agc_mode = 0;
  real agc_sigma = 3.0;
  integer errors = 0;
  integer checks = 0;
  string stim_name;
  string cmd_name;
  string log_name;

  // samples offered so far, and the driver's run state
  integer offered = 0;
  integer driving = 0;
  integer stim_done = 0;
  integer edges_since_release = 1000000;

  task automatic fail(input string what);
    errors = errors + 1;
    $display("error at %0t: %s", $time, what);
  endtask

  // front-end driver: offers a sample on each enabled edge of its burst pattern
  real next_x;
  real next_y;
  integer phase = 0;
  integer code;
  integer byte_value;
  real amp;

  function automatic integer quant(input real x);
    real c;
    c = $floor(x / 2.0);
    if (c < -8.0) c = -8.0;
    if (c > 7.0) c = 7.0;
    return $rtoi(c);
  endfunction

  always @(posedge fe_clk) begin
    if (edges_since_release < 1000000) edges_since_release = edges_since_release + 1;
    if (fe_valid) begin
      $fdisplay(log_fd, "I %0d %02x %0d %0d %0d", offered, {fe_q, fe_i}, !fe_rst_n,
                edges_since_release, fe_gain);
      offered = offered + 1;
    end
    #0.05;
    fe_valid <= 1'b0;
    if (driving && !stim_done) begin
      if (phase < burst_on) begin
        if (agc_mode) begin
          if ($fscanf(stim_fd, "%f %f", next_x, next_y) != 2) begin
            stim_done = 1;
          end else begin
            amp = agc_sigma * (10.0 ** (($itor(fe_gain) - 32.0) * 0.5 / 20.0));
            fe_i <= quant(next_x * amp);
            fe_q <= quant(next_y * amp);
            fe_valid <= 1'b1;
          end
        end else if ($fscanf(stim_fd, "%x", byte_value) != 1) begin
          stim_done = 1;
        end else begin
          fe_i <= byte_value[3:0];
          fe_q <= byte_value[7:4];
          fe_valid <= 1'b1;
        end
      end
      phase = (phase + 1 >= burst_on + burst_off) ? 0 : phase + 1;
    end
  end

  // output monitor
  integer last_out = -100;
  integer cycle = 0;
  integer evt_count[0:3];
  integer breaks = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (out_valid && rst_n) begin
      $fdisplay(log_fd, "O %012x %x %02x %02x", out_count, out_flags, out_i, out_q);
      checks = checks + 1;
      if (cycle - last_out < 8) fail("output samples closer than 8 cycles");
      last_out = cycle;
    end
    if (timeline_break && rst_n) begin
      breaks = breaks + 1;
      $fdisplay(log_fd, "K %0d", timeline_gen);
    end
    for (int b = 0; b < 4; b++) if (evt[b] && rst_n) evt_count[b] = evt_count[b] + 1;
    if ((evt[0] || timeline_break) && rst_n) begin
      checks = checks + 1;
      if (evt[0] != timeline_break) fail("evt bit 0 differs from timeline_break");
    end
  end

  // the gain word holds through a reset of either domain
  // (the first known value, at power-on, is not a change)
  reg [5:0] gain_seen = 6'bx;
  reg powered = 1'b0;
  always @(posedge fe_clk) begin
    if (fe_gain !== gain_seen && !$isunknown(fe_gain)) begin
      if (powered) begin
        $fdisplay(log_fd, "G %0d %0d %0d", fe_gain, !rst_n, !fe_rst_n);
        if (rst_n === 1'b0 || fe_rst_n === 1'b0) fail("gain word changed in reset");
      end
      gain_seen = fe_gain;
    end
  end

  // register bus
  reg [31:0] read_data;
  reg read_err;

  task automatic bus(input reg write, input reg [11:0] addr, input reg [31:0] data,
                     input reg now = 1'b0);
    integer wait_cycles;
    if (!now) begin
      @(posedge clk);
      #0.1;
    end
    rb_req   = 1'b1;
    rb_write = write;
    rb_addr  = addr;
    rb_wdata = data;
    @(posedge clk);
    #0.1;
    rb_req = 1'b0;
    wait_cycles = 1;
    while (!rb_ack && wait_cycles < 20) begin
      @(posedge clk);
      #0.1;
      wait_cycles = wait_cycles + 1;
    end
    checks = checks + 1;
    if (!rb_ack) fail("no register acknowledge");
    else if (wait_cycles != 2) fail("register answer not two cycles after the request");
    read_data = rb_rdata;
    read_err  = rb_err;
  endtask

  // command script
  string  op;
  integer arg0;
  integer arg1;
  integer status;

  initial begin
    for (int b = 0; b < 4; b++) evt_count[b] = 0;
    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim");
    if (!$value$plusargs("cmd=%s", cmd_name)) $fatal(1, "no +cmd");
    if (!$value$plusargs("log=%s", log_name)) $fatal(1, "no +log");
    void'($value$plusargs("fe_half=%f", fe_half));
    void'($value$plusargs("burst_on=%d", burst_on));
    void'($value$plusargs("burst_off=%d", burst_off));
    void'($value$plusargs("agc_sigma=%f", agc_sigma));
    agc_mode = $test$plusargs("agc");
    stim_fd  = $fopen(stim_name, "r");
    cmd_fd   = $fopen(cmd_name, "r");
    log_fd   = $fopen(log_name, "w");
    if (stim_fd == 0 || cmd_fd == 0 || log_fd == 0) $fatal(1, "cannot open the test files");

    // power-on: both domains in reset together
    #30;
    @(posedge fe_clk);
    #0.1;
    fe_rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    repeat (20) @(posedge clk);
    powered = 1'b1;

    while (!$feof(
        cmd_fd
    )) begin
      status = $fscanf(cmd_fd, "%s", op);
      if (status != 1) break;
      case (op)
        "W": begin
          status = $fscanf(cmd_fd, "%x %x", arg0, arg1);
          bus(1'b1, arg0[11:0], arg1);
          $fdisplay(log_fd, "A W %03x %08x %0d", arg0, arg1, read_err);
        end
        "R": begin
          status = $fscanf(cmd_fd, "%x", arg0);
          bus(1'b0, arg0[11:0], 32'd0);
          $fdisplay(log_fd, "A R %03x %08x %0d", arg0, read_data, read_err);
        end
        "P": begin
          status   = $fscanf(cmd_fd, "%x %x", arg0, arg1);
          rb_wstrb = 4'h3;
          bus(1'b1, arg0[11:0], arg1);
          rb_wstrb = 4'hF;
          $fdisplay(log_fd, "A P %03x %08x %0d", arg0, arg1, read_err);
        end
        "S": driving = 1;
        "B": status = $fscanf(cmd_fd, "%d %d", burst_on, burst_off);
        "H": driving = 0;
        "N": begin
          status = $fscanf(cmd_fd, "%d", arg0);
          while (offered < arg0 && !stim_done) @(posedge clk);
        end
        "D": begin
          status = $fscanf(cmd_fd, "%d", arg0);
          repeat (arg0) @(posedge clk);
        end
        "Q": begin
          // until the output has been quiet for the given number of cycles
          status = $fscanf(cmd_fd, "%d", arg0);
          arg1   = 0;
          while (arg1 < arg0) begin
            @(posedge clk);
            arg1 = out_valid ? 0 : arg1 + 1;
          end
        end
        "F": begin
          status = $fscanf(cmd_fd, "%d", arg0);
          #0.37;
          fe_rst_n = 1'b0;
          $fdisplay(log_fd, "M fe_reset %0d", offered);
          repeat (arg0) @(posedge fe_clk);
          #0.1;
          fe_rst_n = 1'b1;
          edges_since_release = 0;
        end
        "G": begin
          // a front-end reset of arg0 ps that starts and ends between two core edges
          status = $fscanf(cmd_fd, "%d", arg0);
          #0.37;
          fe_rst_n = 1'b0;
          $fdisplay(log_fd, "M fe_reset %0d", offered);
          #(arg0 * 0.001);
          fe_rst_n = 1'b1;
          edges_since_release = 0;
        end
        "C": begin
          status = $fscanf(cmd_fd, "%d", arg0);
          #0.29;
          rst_n = 1'b0;
          $fdisplay(log_fd, "M core_reset %0d", offered);
          repeat (arg0) @(posedge clk);
          #0.1;
          rst_n = 1'b1;
          $fdisplay(log_fd, "M core_release %0d", offered);
          // a register read in the first cycle after release
          bus(1'b0, 12'h00C, 32'd0, 1'b1);
          $fdisplay(log_fd, "A R 00c %08x %0d", read_data, read_err);
        end
        "X": break;
        default: $fatal(1, "unknown command %s", op);
      endcase
    end

    $fdisplay(log_fd, "V %0d %0d %0d %0d %0d", evt_count[0], evt_count[1], evt_count[2],
              evt_count[3], breaks);
    $fdisplay(log_fd, "Z %0d %0d", checks - errors, errors);
    $fclose(log_fd);
    $display("tb_fe: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("tb_fe failed");
    $finish;
  end

endmodule
