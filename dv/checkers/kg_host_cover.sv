module kg_host_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         eng_rst_n,
    input logic         s_axil_arvalid,
    input logic         s_axil_awvalid,
    input logic         res_valid,
    input logic         res_ready,
    input logic [511:0] res_rec,
    input logic         ld_done,
    input logic         ld_err,
    input logic [ 95:0] ring_wr,
    input logic [ 95:0] ring_rd,
    input logic [ 14:0] ring_size,
    input logic [  2:0] ring_enable,
    input logic [  2:0] ring_stopped,
    input logic [  5:0] ring_drop_inc
);

  localparam integer StallCycles = 64;

  wire        result = res_valid && res_ready;
  wire [ 2:0] status = res_rec[18:16];
  wire        detected = res_rec[19];
  wire        flip = res_rec[22];
  wire [15:0] phase = res_rec[79:64];

  // soft reset: the first cycle after the engine reset
  host_access_after_soft_reset: cover property (@(posedge clk) disable iff (!rst_n)
    !eng_rst_n ##1 eng_rst_n && (s_axil_arvalid || s_axil_awvalid));

  // a full result ring holds the result source
  host_result_stall: cover property (@(posedge clk) disable iff (!eng_rst_n)
    (res_valid && !res_ready) [* StallCycles]);

  // a ring whose every entry holds a record the host has not read
  logic [2:0] ring_full;

  always_comb begin
    for (int r = 0; r < 3; r++) begin
      ring_full[r] = ring_enable[r] && !ring_stopped[r] &&
          ring_wr[r*32+:32] - ring_rd[r*32+:32] == 32'd1 << ring_size[r*5+:5];
    end
  end

  host_result_ring_full: cover property (@(posedge clk) disable iff (!eng_rst_n)
    ring_full[0] && res_valid && !res_ready);
  host_dump_ring_full_drop: cover property (@(posedge clk) disable iff (!eng_rst_n)
    ring_full[1] && ring_drop_inc[3:2] != 2'd0);
  host_meas_ring_full_drop: cover property (@(posedge clk) disable iff (!eng_rst_n)
    ring_full[2] && ring_drop_inc[5:4] != 2'd0);

  // result statuses
  acq_status_done: cover property (@(posedge clk) disable iff (!eng_rst_n) result && status == 3'd0);
  acq_status_reject_reuse: cover property (@(posedge clk) disable iff (!eng_rst_n) result && status == 3'd1);
  acq_status_abort_band: cover property (@(posedge clk) disable iff (!eng_rst_n) result && status == 3'd2);
  acq_status_flushed: cover property (@(posedge clk) disable iff (!eng_rst_n) result && status == 3'd3);
  acq_status_load_error: cover property (@(posedge clk) disable iff (!eng_rst_n) result && status == 3'd4);
  acq_status_bad_job: cover property (@(posedge clk) disable iff (!eng_rst_n) result && status == 3'd5);
  acq_status_abort_no_samples: cover property (@(posedge clk) disable iff (!eng_rst_n) result && status == 3'd6);
  acq_status_abort_soft_reset: cover property (@(posedge clk) disable iff (!rst_n) result && status == 3'd7);

  // search corners seen in the results
  acq_detected: cover property (@(posedge clk) disable iff (!eng_rst_n) result && detected);
  acq_flip_in_chirp_window: cover property (@(posedge clk) disable iff (!eng_rst_n) result && detected && flip);
  acq_peak_at_wrap: cover property (@(posedge clk) disable iff (!eng_rst_n)
    result && detected && (phase <= 16'd1 || phase == 16'd4095 || phase == 16'd16383));

  // snapshot loads
  host_load_done: cover property (@(posedge clk) disable iff (!eng_rst_n) ld_done);
  host_load_error: cover property (@(posedge clk) disable iff (!eng_rst_n) ld_err);

endmodule

bind kg_host_top kg_host_cover u_host_cover (
    .clk(clk),
    .rst_n(rst_n),
    .eng_rst_n(eng_rst_n),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_awvalid(s_axil_awvalid),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_rec(res_rec),
    .ld_done(ld_done),
    .ld_err(ld_err),
    .ring_wr(ring_wr),
    .ring_rd(ring_rd),
    .ring_size(ring_size),
    .ring_enable(ring_enable),
    .ring_stopped(ring_stopped),
    .ring_drop_inc(ring_drop_inc)
);
