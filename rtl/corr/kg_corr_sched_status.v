module kg_corr_sched_status (
    clk,
    rst_n,
    restore_stop,
    restore_start,
    restore_miss,
    restore_sel,
    restore_gen,
    release_stop,
    release_chan,
    band_stop,
    late_dry,
    lane_chan,
    late_ev,
    late_chan,
    missed_ev,
    missed_chan,
    missed_mask,
    clr_valid,
    clr_chan,
    clr_bits,
    chan_stop_valid,
    chan_stop_chan,
    ch_run,
    ch_gen,
    ch_sticky
);

  `include "kg_defs.vh"

  parameter integer NCH = 64;
  parameter integer NLANE = 4;

  localparam integer CH_AW = (NCH > 1) ? $clog2(NCH) : 1;
  localparam integer STICKY_W = 5;
  localparam [STICKY_W-1:0] BAND_RESET_BITS = 5'b11000;
  localparam integer ST_DEADLINE = 0;
  localparam integer ST_LATE = 1;
  localparam integer ST_MISSED = 2;

  input wire clk;
  input wire rst_n;
  input wire restore_stop;
  input wire restore_start;
  input wire restore_miss;
  input wire [NCH-1:0] restore_sel;
  input wire [KG_CHGEN_W-1:0] restore_gen;
  input wire release_stop;
  input wire [KG_CH_W-1:0] release_chan;
  input wire [NCH-1:0] band_stop;
  input wire [NLANE-1:0] late_dry;
  input wire [NLANE*KG_CH_W-1:0] lane_chan;
  input wire late_ev;
  input wire [KG_CH_W-1:0] late_chan;
  input wire missed_ev;
  input wire [KG_CH_W-1:0] missed_chan;
  input wire [NCH-1:0] missed_mask;
  input wire clr_valid;
  input wire [KG_CH_W-1:0] clr_chan;
  input wire [STICKY_W-1:0] clr_bits;
  output reg chan_stop_valid;
  output reg [KG_CH_W-1:0] chan_stop_chan;
  output wire [NCH-1:0] ch_run;
  output wire [NCH*KG_CHGEN_W-1:0] ch_gen;
  output wire [NCH*STICKY_W-1:0] ch_sticky;

  integer c;
  integer l;

  // channel numbers are below NCH, a power of two, so their low bits index the arrays
  wire [CH_AW-1:0] release_index = release_chan[CH_AW-1:0];
  wire [CH_AW-1:0] late_index = late_chan[CH_AW-1:0];
  wire [CH_AW-1:0] missed_index = missed_chan[CH_AW-1:0];
  wire [CH_AW-1:0] clr_index = clr_chan[CH_AW-1:0];

  reg [NCH-1:0] run_q;
  reg [NCH-1:0] stop_pend_q;
  reg [KG_CHGEN_W-1:0] gen_q[0:NCH-1];
  reg [STICKY_W-1:0] sticky_q[0:NCH-1];
  reg [NCH*STICKY_W-1:0] sticky_next;

  // sticky events of the cycle, by channel
  wire [NCH-1:0] missed_set = missed_mask | ({{(NCH - 1) {1'b0}}, missed_ev} << missed_index);
  wire [NCH-1:0] late_set = {{(NCH - 1) {1'b0}}, late_ev} << late_index;
  reg [NCH-1:0] deadline_set;

  always @(*) begin
    deadline_set = {NCH{restore_miss}} & restore_sel;
    for (l = 0; l < NLANE; l = l + 1) begin
      if (late_dry[l]) begin
        deadline_set[lane_chan[l*KG_CH_W+:CH_AW]] = 1'b1;
      end
    end
  end

  // sticky bits: a start or a clear takes its bits first, and every event of the cycle is
  // then set, so no event is lost to a write of the same cycle
  integer k;
  reg [STICKY_W-1:0] sticky_kept;
  reg [STICKY_W-1:0] sticky_set;

  always @(*) begin
    for (k = 0; k < NCH; k = k + 1) begin
      sticky_kept = sticky_q[k];
      if (restore_start && !restore_stop && restore_sel[k]) begin
        sticky_kept = {STICKY_W{1'b0}};
      end
      if (clr_valid && clr_index == k[CH_AW-1:0]) begin
        sticky_kept = sticky_kept & ~clr_bits;
      end
      sticky_set = {STICKY_W{1'b0}};
      sticky_set[ST_DEADLINE] = deadline_set[k];
      sticky_set[ST_LATE] = late_set[k];
      sticky_set[ST_MISSED] = missed_set[k] || (release_stop && release_index == k[CH_AW-1:0]);
      if (band_stop[k] && run_q[k]) begin
        sticky_set = sticky_set | BAND_RESET_BITS;
      end
      sticky_next[k*STICKY_W+:STICKY_W] = sticky_kept | sticky_set;
    end
  end

  // stop notices, lowest channel first
  reg stop_any;
  reg [KG_CH_W-1:0] stop_first;

  always @(*) begin
    stop_any   = 1'b0;
    stop_first = {KG_CH_W{1'b0}};
    for (c = NCH - 1; c >= 0; c = c - 1) begin
      if (stop_pend_q[c]) begin
        stop_any   = 1'b1;
        stop_first = c[KG_CH_W-1:0];
      end
    end
  end

  // a stop of a running channel moves its generation on and posts a notice; the band reset
  // is written last and wins over every other update of the cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= {NCH{1'b0}};
      stop_pend_q <= {NCH{1'b0}};
      for (c = 0; c < NCH; c = c + 1) begin
        gen_q[c] <= {KG_CHGEN_W{1'b0}};
        sticky_q[c] <= {STICKY_W{1'b0}};
      end
      chan_stop_valid <= 1'b0;
      chan_stop_chan  <= {KG_CH_W{1'b0}};
    end else begin
      // restore outcome
      for (c = 0; c < NCH; c = c + 1) begin
        if (restore_sel[c]) begin
          if (restore_stop) begin
            run_q[c] <= 1'b0;
            if (run_q[c]) begin
              gen_q[c] <= restore_gen;
              stop_pend_q[c] <= 1'b1;
            end
          end else if (restore_start) begin
            run_q[c] <= 1'b1;
            gen_q[c] <= restore_gen;
          end
        end
      end

      // descriptor stop at the release
      if (release_stop) begin
        run_q[release_index] <= 1'b0;
        gen_q[release_index] <= gen_q[release_index] + 1'b1;
        stop_pend_q[release_index] <= 1'b1;
      end

      // sticky status
      for (c = 0; c < NCH; c = c + 1) begin
        sticky_q[c] <= sticky_next[c*STICKY_W+:STICKY_W];
      end

      // stop notices
      chan_stop_valid <= stop_any;
      chan_stop_chan  <= stop_first;
      if (stop_any) begin
        stop_pend_q[stop_first[CH_AW-1:0]] <= 1'b0;
      end

      // band reset
      for (c = 0; c < NCH; c = c + 1) begin
        if (band_stop[c] & run_q[c]) begin
          run_q[c] <= 1'b0;
          gen_q[c] <= gen_q[c] + 1'b1;
          stop_pend_q[c] <= 1'b1;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NCH; g = g + 1) begin : g_status
      assign ch_gen[g*KG_CHGEN_W+:KG_CHGEN_W] = gen_q[g];
      assign ch_sticky[g*STICKY_W+:STICKY_W]  = sticky_q[g];
    end
  endgenerate

  assign ch_run = run_q;

endmodule
