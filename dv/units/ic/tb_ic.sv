`timescale 1ns / 1ps

module tb_ic;

  localparam real CORE_HALF = 1.111;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #(CORE_HALF) clk = ~clk;

  reg rb_req = 1'b0;
  reg rb_write = 1'b0;
  reg [11:0] rb_addr = 12'd0;
  reg [31:0] rb_wdata = 32'd0;
  reg [3:0] rb_wstrb = 4'hF;
  wire rb_ack;
  wire rb_err;
  wire [31:0] rb_rdata;
  reg band_rst = 1'b0;
  reg in_valid = 1'b0;
  reg [7:0] in_i = 8'd0;
  reg [7:0] in_q = 8'd0;
  reg [3:0] in_flags = 4'd0;
  reg [47:0] in_count = 48'd0;
  wire out_valid;
  wire [7:0] out_i;
  wire [7:0] out_q;
  wire [3:0] out_code_i;
  wire [3:0] out_code_q;
  wire [3:0] out_flags;
  wire [47:0] out_count;
  wire [1:0] evt;

  kg_ic_band #(
      .BAND(1)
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
      .band_rst(band_rst),
      .in_valid(in_valid),
      .in_i(in_i),
      .in_q(in_q),
      .in_flags(in_flags),
      .in_count(in_count),
      .out_valid(out_valid),
      .out_i(out_i),
      .out_q(out_q),
      .out_code_i(out_code_i),
      .out_code_q(out_code_q),
      .out_flags(out_flags),
      .out_count(out_count),
      .evt(evt)
  );

  integer log_fd;
  integer stim_fd;
  integer errors = 0;
  integer checks = 0;
  string  stim_name;
  string  log_name;

  task automatic fail(input string what);
    errors = errors + 1;
    $display("error at %0t: %s", $time, what);
  endtask

  // output monitor: latency four cycles, spacing eight
  integer cycle = 0;
  integer last_in = -100;
  integer last_out = -100;
  reg [47:0] last_count = 48'd0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && in_valid) last_in = cycle;
    if (rst_n && out_valid) begin
      $fdisplay(log_fd, "O %012x %x %02x %02x %x %x", out_count, out_flags, out_i, out_q,
                out_code_i, out_code_q);
      checks = checks + 2;
      if (cycle - last_out < 8) fail("output samples closer than 8 cycles");
      if (cycle - last_in != 4) fail("output not four cycles after its input");
      last_out   = cycle;
      last_count = out_count;
    end
    if (rst_n && evt != 2'b00) begin
      $fdisplay(log_fd, "E %x %012x %0d", evt, last_count, cycle - last_out);
    end
  end

  task automatic bus(input reg write, input reg [11:0] addr, input reg [31:0] data);
    integer wait_cycles;
    @(posedge clk);
    #0.1;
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
    if (!rb_ack || wait_cycles != 2) fail("register answer not two cycles after the request");
    $fdisplay(log_fd, "A %s %03x %08x %0d", write ? "W" : "R", addr, write ? data : rb_rdata,
              rb_err);
  endtask

  string  op;
  string  rest;
  integer a0;
  integer a1;
  integer a2;
  integer a3;
  integer status;

  initial begin
    if (!$value$plusargs("stim=%s", stim_name)) $fatal(1, "no +stim");
    if (!$value$plusargs("log=%s", log_name)) $fatal(1, "no +log");
    stim_fd = $fopen(stim_name, "r");
    log_fd  = $fopen(log_name, "w");
    if (stim_fd == 0 || log_fd == 0) $fatal(1, "cannot open the test files");
    #20;
    @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    repeat (10) @(posedge clk);

    // S i q flags spacing: one sample; B n: band reset for n cycles; W, R, P: register;
    // D n: n idle cycles; # the name of the segment that follows
    while (!$feof(
        stim_fd
    )) begin
      status = $fscanf(stim_fd, "%s", op);
      if (status != 1) break;
      case (op)
        "S": begin
          status = $fscanf(stim_fd, "%x %x %x %d", a0, a1, a2, a3);
          @(posedge clk);
          #0.1;
          in_valid = 1'b1;
          in_i = a0[7:0];
          in_q = a1[7:0];
          in_flags = a2[3:0];
          @(posedge clk);
          #0.1;
          in_valid = 1'b0;
          in_count = in_count + 1'b1;
          repeat (a3 - 2) @(posedge clk);
        end
        "B": begin
          status = $fscanf(stim_fd, "%d", a0);
          @(posedge clk);
          #0.1;
          band_rst = 1'b1;
          repeat (a0) @(posedge clk);
          #0.1;
          band_rst = 1'b0;
          in_count = 48'd0;
          repeat (8) @(posedge clk);
        end
        "W": begin
          status = $fscanf(stim_fd, "%x %x", a0, a1);
          bus(1'b1, a0[11:0], a1);
          repeat (2) @(posedge clk);
        end
        "R": begin
          status = $fscanf(stim_fd, "%x", a0);
          bus(1'b0, a0[11:0], 32'd0);
        end
        "#": status = $fgets(rest, stim_fd);
        "D": begin
          status = $fscanf(stim_fd, "%d", a0);
          repeat (a0) @(posedge clk);
        end
        "P": begin
          status   = $fscanf(stim_fd, "%x %x", a0, a1);
          rb_wstrb = 4'h7;
          bus(1'b1, a0[11:0], a1);
          rb_wstrb = 4'hF;
        end
        default: $fatal(1, "unknown stimulus %s", op);
      endcase
    end
    repeat (20) @(posedge clk);
    $fdisplay(log_fd, "Z %0d %0d", checks - errors, errors);
    $fclose(log_fd);
    $display("tb_ic: %0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $error("tb_ic failed");
    $finish;
  end

endmodule
