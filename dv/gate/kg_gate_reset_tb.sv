`timescale 1ns / 1ps

module kg_gate_reset_tb;

  `include "kg_defs.vh"
  `include "kg_build.vh"

  localparam real CORE_PERIOD = 2.2217;
  localparam real FE_PERIOD = 24.438;
  localparam integer RESET_CYCLES = 100;
  localparam integer RUN_CYCLES = 400;
  localparam [KG_GAIN_W-1:0] GAIN_RESET = 6'd32;

  reg clk;
  reg rst_n;
  reg [KG_NB-1:0] fe_clk;
  reg [KG_NB-1:0] fe_rst_n;

  wire [KG_NB*KG_GAIN_W-1:0] fe_gain;
  wire epoch_pulse;
  wire irq;
  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire [KG_AXI_IDW-1:0] m_axi_awid;
  wire [KG_AXI_AW-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire m_axi_awvalid;
  wire [KG_AXI_DW-1:0] m_axi_wdata;
  wire [KG_AXI_DW/8-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [KG_AXI_IDW-1:0] m_axi_arid;
  wire [KG_AXI_AW-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire m_axi_arvalid;
  wire m_axi_rready;

  // inputs idle, no request on either bus
  kg_top u_top (
      .clk(clk),
      .rst_n(rst_n),
      .fe_clk(fe_clk),
      .fe_rst_n(fe_rst_n),
      .fe_valid({KG_NB{1'b0}}),
      .fe_i({KG_NB * KG_CODE_W{1'b0}}),
      .fe_q({KG_NB * KG_CODE_W{1'b0}}),
      .fe_gain(fe_gain),
      .time_mark(1'b0),
      .epoch_pulse(epoch_pulse),
      .irq(irq),
      .s_axil_awaddr({KG_AXIL_AW{1'b0}}),
      .s_axil_awprot(3'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(32'd0),
      .s_axil_wstrb(4'd0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b1),
      .s_axil_araddr({KG_AXIL_AW{1'b0}}),
      .s_axil_arprot(3'd0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b1),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b0),
      .m_axi_bid({KG_AXI_IDW{1'b0}}),
      .m_axi_bresp(2'd0),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_rid({KG_AXI_IDW{1'b0}}),
      .m_axi_rdata({KG_AXI_DW{1'b0}}),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready)
  );

  // clocks
  initial begin
    clk = 1'b0;
    forever #(CORE_PERIOD / 2.0) clk = ~clk;
  end

  genvar band;
  generate
    for (band = 0; band < KG_NB; band = band + 1) begin : g_fe_clock
      initial begin
        fe_clk[band] = 1'b0;
        #(0.37 * (band + 1));
        forever #(FE_PERIOD / 2.0) fe_clk[band] = ~fe_clk[band];
      end
    end
  endgenerate

  integer passed = 0;
  integer failed = 0;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed = passed + 1;
    end else begin
      failed = failed + 1;
      $display("gate_reset: FAIL at %0t: %s", $time, what);
    end
  endtask

  wire [11:0] control_outputs = {
    epoch_pulse,
    irq,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready
  };
  wire [4:0] bus_valids = {
    s_axil_bvalid, s_axil_rvalid, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid
  };
  wire [2:0] slave_readies = {s_axil_awready, s_axil_wready, s_axil_arready};

  integer cycle;
  integer lane;
  integer control_faults;
  integer gain_faults;

  initial begin
    // resets fall before the first edge, as a power-on reset circuit drives them
    rst_n = 1'b1;
    fe_rst_n = {KG_NB{1'b1}};
    #0.1;
    rst_n = 1'b0;
    fe_rst_n = {KG_NB{1'b0}};

    // in reset: no valid and no ready on either bus
    control_faults = 0;
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (bus_valids !== 5'd0 || slave_readies !== 3'd0) begin
        control_faults = control_faults + 1;
      end
    end
    check(control_faults == 0, $sformatf(
          "a bus valid or ready not low in reset in %0d cycles", control_faults));

    // release together, on the core clock
    @(negedge clk);
    rst_n = 1'b1;
    fe_rst_n = {KG_NB{1'b1}};

    // after release every control output is known in every cycle
    control_faults = 0;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if ($isunknown(control_outputs)) begin
        if (control_faults < 10) begin
          $display("gate_reset: unknown control output %b in cycle %0d after release",
                   control_outputs, cycle);
        end
        control_faults = control_faults + 1;
      end
    end
    check(control_faults == 0, $sformatf(
          "control outputs unknown in %0d of %0d cycles", control_faults, RUN_CYCLES));

    // reset values of the ports
    gain_faults = 0;
    for (lane = 0; lane < KG_NB; lane = lane + 1) begin
      if (fe_gain[lane*KG_GAIN_W+:KG_GAIN_W] !== GAIN_RESET) begin
        $display("gate_reset: band %0d gain word %b", lane, fe_gain[lane*KG_GAIN_W+:KG_GAIN_W]);
        gain_faults = gain_faults + 1;
      end
    end
    check(gain_faults == 0, "gain word at its reset value of 32");
    check(irq === 1'b0, "interrupt low with nothing enabled");
    check(bus_valids === 5'd0, "no valid on either bus without a request");

    $display("gate_reset: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
