module kg_acq_check (
    clk,
    rst_n,
    load,
    job,
    reacq,
    invalid
);

  `include "kg_defs.vh"

  parameter integer NB = 2;
  parameter integer NCH = 64;
  parameter integer FFT_LOG2_MAX = 14;

  localparam [2:0] BANDS = NB[2:0];
  localparam [6:0] CHANNELS = NCH[6:0];

  input wire clk;
  input wire rst_n;
  input wire load;
  input wire [KG_JOB_W-1:0] job;
  input wire reacq;
  output reg invalid;

  wire [1:0] band = job[9:8];
  wire rate = job[10];
  wire [1:0] source = reacq ? 2'd0 : job[13:12];
  wire [5:0] channel = job[29:24];
  wire handoff_enable = job[31];
  wire [3:0] ms_minus_one = job[35:32];
  wire [7:0] bin_count = job[47:40];
  wire [31:23] centre_top = job[127:119];
  wire [5:0] load_align = job[133:128];
  wire [12:0] load_words = job[172:160];

  // the fields that the checks do not read
  wire unused_bits = &{
    1'b0,
    job[255:173],
    job[159:134],
    job[118:48],
    job[39:36],
    job[30],
    job[23:14],
    job[11],
    job[7:0],
    1'b0
  };

  reg bad;

  always @(*) begin
    bad = 1'b0;
    if ({1'b0, band} >= BANDS) bad = 1'b1;
    if (rate && (FFT_LOG2_MAX < 14)) bad = 1'b1;
    if (!reacq && job[13:12] == 2'd3) bad = 1'b1;
    if (bin_count == 8'd0) bad = 1'b1;
    if (rate && ms_minus_one > 4'd3) bad = 1'b1;
    if (centre_top[31:24] != {8{centre_top[23]}}) bad = 1'b1;
    if (source == 2'd2 && (load_align != 6'd0 || load_words == 13'd0 ||
                           load_words > 13'd4096)) begin
      bad = 1'b1;
    end
    if (handoff_enable && {1'b0, channel} >= CHANNELS) bad = 1'b1;
  end

  // judged as the job leaves the queue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalid <= 1'b0;
    end else if (load) begin
      invalid <= bad;
    end
  end

endmodule
