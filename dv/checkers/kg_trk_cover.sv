module kg_trk_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        window_end,
    input logic        overrun,
    input logic        head_valid,
    input logic        queue_ram_wr,
    input logic        serve_busy,
    input logic        outcome,
    input logic        outcome_ok,
    input logic        weak_window,
    input logic        base_set,
    input logic        distort_set,
    input logic [63:0] distort_clear,
    input logic [ 5:0] serve_chan,
    input logic        skip_used
);

  // a window ends and its sums go to the queue or are dropped
  trk_mon_window_end :
  cover property (@(posedge clk) disable iff (!rst_n) window_end);

  // an entry waits at the head while another is in service
  trk_mon_entry_waits :
  cover property (@(posedge clk) disable iff (!rst_n) head_valid && serve_busy);

  // an entry written behind another that waits
  trk_mon_entry_queued :
  cover property (@(posedge clk) disable iff (!rst_n) queue_ram_wr);

  trk_mon_stale_drop :
  cover property (@(posedge clk) disable iff (!rst_n) outcome && !outcome_ok);

  trk_mon_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) overrun);

  trk_mon_weak_window :
  cover property (@(posedge clk) disable iff (!rst_n) weak_window);

  trk_mon_base_valid_set :
  cover property (@(posedge clk) disable iff (!rst_n) base_set);

  trk_mon_distort_set :
  cover property (@(posedge clk) disable iff (!rst_n) distort_set);

  // a host clear of the channel in the cycle its DISTORT is set
  trk_mon_w1c_meets_set :
  cover property (@(posedge clk) disable iff (!rst_n) distort_set && distort_clear[serve_chan]);

  // a dump after a reconfigure that only lowers the skip count
  trk_mon_recfg_skip :
  cover property (@(posedge clk) disable iff (!rst_n) skip_used);

endmodule

bind kg_trk_top kg_trk_cover u_trk_cover (
    .clk(clk),
    .rst_n(rst_n),
    .window_end(mon_window_end),
    .overrun(u_mon.overrun),
    .head_valid(u_mon_queue.head_valid),
    .queue_ram_wr(u_mon_queue.ram_wr),
    .serve_busy(u_mon_base.serve_busy),
    .outcome(mon_outcome),
    .outcome_ok(mon_outcome_ok),
    .weak_window(mon_weak),
    .base_set(mon_base_set),
    .distort_set(mon_distort_set),
    .distort_clear(mon_distort_clear),
    .serve_chan(u_mon_base.serve_chan),
    .skip_used(mon_skip_used)
);
