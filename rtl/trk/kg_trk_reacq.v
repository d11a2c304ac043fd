module kg_trk_reacq (
    clk,
    rst_n,
    ph,
    pending,
    take,
    take_chan,
    rd_en,
    rd_chan,
    cfg_data,
    carr_accum,
    chan_gen,
    start_valid,
    start_chan,
    job_word0,
    job_word1,
    job_spacing,
    reacq_valid,
    reacq_ready,
    reacq_job,
    taken
);

  `include "kg_defs.vh"
  `include "kg_trk_defs.vh"

  parameter integer NCH = 64;

  localparam [15:0] HZ_PER_RATE = 16'd39961;
  localparam integer CW = (NCH > 1) ? $clog2(NCH) : 1;
  localparam [3:0] PH_PICK = TRK_PH_REACQ_RD - 4'd1;
  localparam [3:0] PH_DATA = TRK_PH_REACQ_RD + 4'd1;
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_READ = 3'd1;
  localparam [2:0] S_LOW = 3'd2;
  localparam [2:0] S_HIGH = 3'd3;
  localparam [2:0] S_SUM = 3'd4;
  localparam [2:0] S_OFFER = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire [3:0] ph;
  input wire [NCH-1:0] pending;
  output wire take;
  output wire [KG_CH_W-1:0] take_chan;
  output wire rd_en;
  output wire [KG_CH_W-1:0] rd_chan;
  input wire [TRK_CFG_W-1:0] cfg_data;
  input wire [31:0] carr_accum;
  input wire [NCH*KG_CHGEN_W-1:0] chan_gen;
  input wire start_valid;
  input wire [KG_CH_W-1:0] start_chan;
  input wire [31:0] job_word0;
  input wire [31:0] job_word1;
  input wire [15:0] job_spacing;
  output wire reacq_valid;
  input wire reacq_ready;
  output wire [KG_JOB_W-1:0] reacq_job;
  output wire taken;

  reg [2:0] state;
  reg [KG_CH_W-1:0] chan_q;
  reg [1:0] band_q;
  reg [KG_CODE_ID_W-1:0] code_q;
  reg [31:0] rate_q;
  reg [31:0] low_prod;
  reg signed [32:0] high_prod;
  reg [31:0] doppler_q;
  reg [KG_CHGEN_W-1:0] gen_q;

  // lowest pending channel
  reg [KG_CH_W-1:0] pick;
  integer c;
  always @(*) begin
    pick = {KG_CH_W{1'b0}};
    for (c = NCH - 1; c >= 0; c = c - 1) begin
      if (pending[c]) begin
        pick = c[KG_CH_W-1:0];
      end
    end
  end

  assign take = (state == S_IDLE) && (ph == PH_PICK) && (|pending);
  assign take_chan = pick;
  assign rd_en = (state == S_READ) && (ph == TRK_PH_REACQ_RD);
  assign rd_chan = chan_q;

  wire restarted = start_valid && (start_chan == chan_q);
  wire signed [32:0] doppler_sum = high_prod + $signed({17'd0, low_prod[31:16]});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state  <= S_IDLE;
      chan_q <= {KG_CH_W{1'b0}};
    end else begin
      case (state)
        S_IDLE: begin
          if (take) begin
            state  <= S_READ;
            chan_q <= pick;
          end
        end
        S_READ: begin
          if (restarted) begin
            state <= S_IDLE;
          end else if (ph == PH_DATA) begin
            state <= S_LOW;
          end
        end
        S_LOW:   state <= restarted ? S_IDLE : S_HIGH;
        S_HIGH:  state <= restarted ? S_IDLE : S_SUM;
        S_SUM:   state <= restarted ? S_IDLE : S_OFFER;
        S_OFFER: begin
          if (reacq_ready) begin
            state <= S_IDLE;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // centre doppler in hz, sra(rate 39961, 22)
  always @(posedge clk) begin
    if ((state == S_READ) && (ph == PH_DATA)) begin
      band_q <= cfg_data[TRK_CFG_BAND+:2];
      code_q <= cfg_data[TRK_CFG_CODE+:KG_CODE_ID_W];
      rate_q <= carr_accum;
      gen_q  <= chan_gen[chan_q[CW-1:0]*KG_CHGEN_W+:KG_CHGEN_W];
    end
    if (state == S_LOW) begin
      low_prod <= rate_q[15:0] * HZ_PER_RATE;
    end
    if (state == S_HIGH) begin
      high_prod <= $signed(rate_q[31:16]) * $signed({1'b0, HZ_PER_RATE});
    end
    if (state == S_SUM) begin
      doppler_q <= {{5{doppler_sum[32]}}, doppler_sum[32:6]};
    end
  end

  assign reacq_valid = (state == S_OFFER);
  assign taken = reacq_valid && reacq_ready;

  wire [31:0] word0 = {
    1'b1,
    1'b0,
    chan_q,
    job_word0[23:22],
    code_q,
    2'b00,
    2'b00,
    1'b0,
    job_word0[10],
    band_q,
    job_word0[7:6],
    chan_q
  };
  wire [31:0] word6 = {23'd0, 1'b1, gen_q};

  assign reacq_job = {
    32'd0,
    word6,
    32'd0,
    32'd0,
    doppler_q,
    {16'd0, job_spacing},
    {job_word1[31:24], 8'd0, job_word1[15:0]},
    word0
  };

endmodule
