module kg_acq_cover (
    input logic         clk,
    input logic         rst_n,
    input logic         res_valid,
    input logic         res_ready,
    input logic [511:0] res_rec,
    input logic         job_size,
    input logic [  7:0] job_bins,
    input logic [  3:0] job_last_ms,
    input logic         flip_done,
    input logic [  3:0] flip_boundary,
    input logic         peak_quietest,
    input logic [  3:0] evt
);

  localparam integer EvtQueueFull = 1;

  wire        done = res_valid && res_ready && res_rec[18:16] == 3'd0;
  wire        detected = res_rec[19];
  wire        flip = res_rec[22];
  wire  [7:0] bin = res_rec[63:56];

  // flip boundary of the last chirp run
  logic [3:0] boundary_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) boundary_q <= '0;
    else if (flip_done) boundary_q <= flip_boundary;
  end

  // The chirp window starts at millisecond 6 of a 4,096 rate snapshot and at millisecond 0 of a
  // 16,384 rate one. A flip counts only when both milliseconds beside its boundary were searched.
  wire [4:0] flip_ms = (job_size ? 5'd0 : 5'd6) + {1'b0, boundary_q};

  // doppler at the window edge
  acq_peak_in_first_bin :
  cover property (@(posedge clk) disable iff (!rst_n)
    done && detected && job_bins > 8'd1 && bin == 8'd0);
  acq_peak_in_last_bin :
  cover property (@(posedge clk) disable iff (!rst_n)
    done && detected && job_bins > 8'd1 && bin == job_bins - 8'd1);

  // a detection in a bin whose sum is not the smallest, such as a satellite's own raised bin
  acq_detected_raised_bin :
  cover property (@(posedge clk) disable iff (!rst_n)
    done && detected && job_bins > 8'd1 && !peak_quietest);

  // data-bit flip inside the searched milliseconds
  acq_flip_in_search_ms :
  cover property (@(posedge clk) disable iff (!rst_n)
    done && detected && flip && flip_ms <= {1'b0, job_last_ms});

  // host push refused by a full queue
  acq_push_refused_full :
  cover property (@(posedge clk) disable iff (!rst_n) evt[EvtQueueFull]);

endmodule

bind kg_acq_top kg_acq_cover u_acq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .res_valid(res_valid),
    .res_ready(res_ready),
    .res_rec(res_rec),
    .job_size(job_size),
    .job_bins(job_bins),
    .job_last_ms(job_last_ms),
    .flip_done(u_chirp.flip_done),
    .flip_boundary(u_chirp.boundary),
    .peak_quietest(u_accum.u_peak.peak_sum == u_accum.u_peak.min_sum),
    .evt(evt)
);
