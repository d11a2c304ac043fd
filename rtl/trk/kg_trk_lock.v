module kg_trk_lock (
    clk,
    rst_n,
    ph,
    fll_dumps,
    pullin_dumps,
    pli_on,
    pli_off,
    loss_windows,
    cn0_offset,
    cn0_lock,
    cn0_loss,
    bitsync_high,
    bitsync_low,
    valid_e,
    chan_e,
    gen_e,
    tag_e,
    state_e,
    lock_e,
    bin_e,
    trans_e,
    win_end_e,
    carr_rate_e,
    code_rate_e,
    mean_power_e,
    carrier_power_next,
    valid_f,
    chan_f,
    gen_f,
    tag_f,
    state_f,
    lock_f,
    slip_f,
    loss_f,
    carr_rate_f,
    code_rate_f
);

  `include "kg_defs.vh"
  `include "kg_trk_defs.vh"

  // 24660, 2^13 times 10 log10(2), as two products of a cycle each
  localparam signed [16:0] DB_PER_LOG_HIGH = 17'sd24576;
  localparam signed [16:0] DB_PER_LOG_LOW = 17'sd84;

  input wire clk;
  input wire rst_n;
  input wire [3:0] ph;
  input wire [15:0] fll_dumps;
  input wire [15:0] pullin_dumps;
  input wire [23:0] pli_on;
  input wire [23:0] pli_off;
  input wire [7:0] loss_windows;
  input wire [15:0] cn0_offset;
  input wire [15:0] cn0_lock;
  input wire [15:0] cn0_loss;
  input wire [5:0] bitsync_high;
  input wire [5:0] bitsync_low;
  input wire valid_e;
  input wire [KG_CH_W-1:0] chan_e;
  input wire [KG_CHGEN_W-1:0] gen_e;
  input wire [KG_EPOCH_TAG_W-1:0] tag_e;
  input wire [TRK_ST_W-1:0] state_e;
  input wire [4:0] lock_e;
  input wire [4:0] bin_e;
  input wire trans_e;
  input wire win_end_e;
  input wire [31:0] carr_rate_e;
  input wire [31:0] code_rate_e;
  input wire [15:0] mean_power_e;
  input wire [15:0] carrier_power_next;
  output reg valid_f;
  output reg [KG_CH_W-1:0] chan_f;
  output reg [KG_CHGEN_W-1:0] gen_f;
  output reg [KG_EPOCH_TAG_W-1:0] tag_f;
  output reg [TRK_ST_W-1:0] state_f;
  output reg [4:0] lock_f;
  output reg slip_f;
  output reg loss_f;
  output reg [31:0] carr_rate_f;
  output reg [31:0] code_rate_f;

  reg [4:0] bin_f;
  reg trans_f;
  reg win_end_f;
  reg [15:0] mean_power_f;
  reg [15:0] carrier_power_f;
  reg [16:0] noise_power_f;
  reg [20:0] log_f;
  reg [20:0] log_carrier_f;
  reg signed [21:0] log_ratio_f;
  reg signed [33:0] db_high_f;
  reg signed [33:0] db_low_f;
  reg signed [33:0] db_prod_f;
  reg signed [18:0] db_raw_f;
  reg [15:0] cn0_f;
  reg bin_hit_f;

  // c/n0 from the moment powers; the logarithm takes two cycles between its input and
  // output registers, the carrier power in cycles 1 and 2, the noise power in 2 and 3
  reg [16:0] log_in;
  wire [20:0] log_out;

  always @(posedge clk) begin
    log_in <= (ph == 4'd0) ? {1'b0, carrier_power_f} : noise_power_f;
    log_f  <= log_out;
  end

  kg_trk_log2 u_log2 (
      .clk(clk),
      .x  (log_in),
      .log(log_out)
  );

  wire signed [16:0] log_ratio_q11 = log_ratio_f[21:5];

  // c/n0 sum operands, sign-extended to the sum's width
  wire signed [18:0] db_shifted = {db_prod_f[33], db_prod_f[33:16]};
  wire signed [18:0] db_offset = {{3{cn0_offset[15]}}, cn0_offset};

  // mode, lock and loss decisions
  wire [15:0] mode_count = state_f[TRK_ST_MODE_CNT+:16];
  wire [15:0] mode_count_inc = (mode_count == 16'hFFFF) ? mode_count : mode_count + 16'd1;
  wire signed [23:0] pli = state_f[TRK_ST_PLI+:TRK_PLI_W];
  wire [7:0] loss_count = state_f[TRK_ST_LOSS+:8];
  wire [7:0] loss_count_inc = (loss_count == 8'hFF) ? loss_count : loss_count + 8'd1;
  wire cn0_low = (cn0_f < cn0_loss);

  // bit-edge histogram; the bin is selected among the 20 fields, so that no index can pass
  // the end of the state word whatever bin_f holds
  reg [5:0] bin_value;
  integer b;
  always @(*) begin
    bin_value = 6'd0;
    for (b = 0; b < TRK_BINS; b = b + 1) begin
      if (b[4:0] == bin_f) begin
        bin_value = state_f[TRK_ST_HIST+TRK_BIN_W*b+:TRK_BIN_W];
      end
    end
  end

  wire [5:0] bin_next = (bin_value == 6'd63) ? bin_value : bin_value + 6'd1;

  reg others_quiet;
  integer i;
  always @(*) begin
    others_quiet = 1'b1;
    for (i = 0; i < TRK_BINS; i = i + 1) begin
      if ((i[4:0] != bin_f) && (state_f[TRK_ST_HIST+TRK_BIN_W*i+:TRK_BIN_W] > bitsync_low)) begin
        others_quiet = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f <= 1'b0;
      chan_f  <= {KG_CH_W{1'b0}};
    end else if (ph == TRK_PH_LAST) begin
      valid_f <= valid_e;
      chan_f  <= chan_e;
    end
  end

  integer j;
  always @(posedge clk) begin
    if (ph == TRK_PH_LAST) begin
      gen_f           <= gen_e;
      tag_f           <= tag_e;
      state_f         <= state_e;
      lock_f          <= lock_e;
      bin_f           <= bin_e;
      trans_f         <= trans_e;
      win_end_f       <= win_end_e;
      carr_rate_f     <= carr_rate_e;
      code_rate_f     <= code_rate_e;
      mean_power_f    <= mean_power_e;
      carrier_power_f <= carrier_power_next;
      slip_f          <= 1'b0;
      loss_f          <= 1'b0;
    end
    case (ph)
      4'd0: begin
        noise_power_f <= (mean_power_f > carrier_power_f) ?
            {1'b0, mean_power_f - carrier_power_f} : 17'd1;
      end
      4'd3: log_carrier_f <= log_f;
      4'd4: log_ratio_f <= $signed({1'b0, log_carrier_f}) - $signed({1'b0, log_f});
      4'd5: begin
        db_high_f <= log_ratio_q11 * DB_PER_LOG_HIGH;
        db_low_f  <= log_ratio_q11 * DB_PER_LOG_LOW;
      end
      4'd6: db_prod_f <= db_high_f + db_low_f;
      4'd7: db_raw_f <= db_shifted + db_offset;
      4'd8: begin
        if (carrier_power_f == 16'd0 || db_raw_f < 19'sd0) begin
          cn0_f <= 16'd0;
        end else if (db_raw_f > 19'sd65535) begin
          cn0_f <= 16'hFFFF;
        end else begin
          cn0_f <= db_raw_f[15:0];
        end
        if (lock_f[2]) begin
          lock_f[1] <= 1'b0;
          if (mode_count_inc >= fll_dumps) begin
            lock_f[2] <= 1'b0;
            state_f[TRK_ST_MODE_CNT+:16] <= 16'd0;
          end else begin
            state_f[TRK_ST_MODE_CNT+:16] <= mode_count_inc;
            slip_f <= 1'b1;
          end
        end else if (lock_f[1]) begin
          if (pli < $signed(pli_off)) begin
            lock_f[1] <= 1'b0;
            lock_f[2] <= 1'b1;
            state_f[TRK_ST_MODE_CNT+:16] <= 16'd0;
            slip_f <= 1'b1;
          end
        end else if (pli >= $signed(pli_on)) begin
          lock_f[1] <= 1'b1;
          state_f[TRK_ST_MODE_CNT+:16] <= mode_count_inc;
        end else if (mode_count_inc >= pullin_dumps) begin
          lock_f[2] <= 1'b1;
          state_f[TRK_ST_MODE_CNT+:16] <= 16'd0;
          slip_f <= 1'b1;
        end else begin
          state_f[TRK_ST_MODE_CNT+:16] <= mode_count_inc;
        end
      end
      4'd9: begin
        if (win_end_f) begin
          state_f[TRK_ST_CN0+:16] <= cn0_f;
          state_f[TRK_ST_LOSS+:8] <= cn0_low ? loss_count_inc : 8'd0;
          lock_f[0] <= (cn0_f >= cn0_lock);
          lock_f[4] <= 1'b1;
          loss_f <= cn0_low && (loss_count_inc >= loss_windows);
        end
        bin_hit_f <= 1'b0;
        if (trans_f && !lock_f[3]) begin
          for (j = 0; j < TRK_BINS; j = j + 1) begin
            if (j[4:0] == bin_f) begin
              state_f[TRK_ST_HIST+TRK_BIN_W*j+:TRK_BIN_W] <= bin_next;
            end
          end
          bin_hit_f <= bin_next >= bitsync_high;
        end
      end
      4'd10: begin
        if (bin_hit_f) begin
          if (others_quiet) begin
            lock_f[3] <= 1'b1;
            state_f[TRK_ST_EDGE+:5] <= bin_f;
          end else begin
            state_f[TRK_ST_HIST+:TRK_BINS*TRK_BIN_W] <= {TRK_BINS * TRK_BIN_W{1'b0}};
          end
        end
      end
      default: ;
    endcase
  end

endmodule
