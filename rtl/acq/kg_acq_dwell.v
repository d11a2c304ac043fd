module kg_acq_dwell #(
    parameter integer LANES  = 4,
    parameter integer WIPE_W = 14,
    parameter integer SIDE_W = 12
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    in_valid,
    input  wire [LANES*WIPE_W-1:0] in_re,
    input  wire [LANES*WIPE_W-1:0] in_im,
    input  wire [      SIDE_W-1:0] in_side,
    output reg                     done,
    output reg  [            31:0] power,
    output reg  [             1:0] best_lag,
    output reg  [            31:0] energy
);

  localparam integer LAGS = 3;
  localparam integer TERM_W = WIPE_W + 1;
  localparam integer PAIR_W = WIPE_W + 1;
  localparam integer BEAT_SUM_W = WIPE_W + 2;
  localparam integer ACC_W = 28;
  localparam integer SQ_W = 2 * WIPE_W;
  localparam integer Q_W = 16;
  localparam integer EN_HI_W = 8;
  localparam [3:0] LAST_ITEM = 4'd11;

  integer l;
  integer g;
  integer m;

  wire [2*LANES-1:0] chips;
  wire first_in;
  wire last_in;
  wire second_in;

  assign chips = in_side[2*LANES-1:0];
  assign first_in = in_side[SIDE_W-2];
  assign last_in = in_side[SIDE_W-3];
  assign second_in = in_side[SIDE_W-4];

  function signed [TERM_W-1:0] signed_term;
    input signed [WIPE_W-1:0] value;
    input chip;
    begin
      signed_term = chip ? -{value[WIPE_W-1], value} : {value[WIPE_W-1], value};
    end
  endfunction

  // stage 1: despread lane pairs and squares
  reg v1;
  reg first1;
  reg last1;
  reg second1;
  reg signed [PAIR_W:0] pair_re1[0:LAGS-1][0:1];
  reg signed [PAIR_W:0] pair_im1[0:LAGS-1][0:1];
  reg [SQ_W-1:0] sq1[0:2*LANES-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1 <= 1'b0;
      first1 <= 1'b0;
      last1 <= 1'b0;
      second1 <= 1'b0;
    end else begin
      v1 <= in_valid;
      first1 <= in_valid && first_in;
      last1 <= in_valid && last_in;
      second1 <= second_in;
    end
  end

  always @(posedge clk) begin
    for (g = 0; g < LAGS; g = g + 1) begin
      for (m = 0; m < 2; m = m + 1) begin
        pair_re1[g][m] <= signed_term(
            in_re[(2*m)*WIPE_W+:WIPE_W], chips[2*m+g]
        ) + signed_term(
            in_re[(2*m+1)*WIPE_W+:WIPE_W], chips[2*m+1+g]
        );
        pair_im1[g][m] <= signed_term(
            in_im[(2*m)*WIPE_W+:WIPE_W], chips[2*m+g]
        ) + signed_term(
            in_im[(2*m+1)*WIPE_W+:WIPE_W], chips[2*m+1+g]
        );
      end
    end
    for (l = 0; l < LANES; l = l + 1) begin
      sq1[2*l]   <= $signed(in_re[l*WIPE_W+:WIPE_W]) * $signed(in_re[l*WIPE_W+:WIPE_W]);
      sq1[2*l+1] <= $signed(in_im[l*WIPE_W+:WIPE_W]) * $signed(in_im[l*WIPE_W+:WIPE_W]);
    end
  end

  // stage 2: beat sums
  reg v2;
  reg first2;
  reg last2;
  reg second2;
  reg signed [BEAT_SUM_W:0] beat_re2[0:LAGS-1];
  reg signed [BEAT_SUM_W:0] beat_im2[0:LAGS-1];
  reg [SQ_W+1:0] energy_pair2[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2 <= 1'b0;
      first2 <= 1'b0;
      last2 <= 1'b0;
      second2 <= 1'b0;
    end else begin
      v2 <= v1;
      first2 <= first1;
      last2 <= last1;
      second2 <= second1;
    end
  end

  always @(posedge clk) begin
    for (g = 0; g < LAGS; g = g + 1) begin
      beat_re2[g] <= pair_re1[g][0] + pair_re1[g][1];
      beat_im2[g] <= pair_im1[g][0] + pair_im1[g][1];
    end
    energy_pair2[0] <= {2'b00, sq1[0]} + {2'b00, sq1[1]} + {2'b00, sq1[2]} + {2'b00, sq1[3]};
    energy_pair2[1] <= {2'b00, sq1[4]} + {2'b00, sq1[5]} + {2'b00, sq1[6]} + {2'b00, sq1[7]};
  end

  // stage 3: millisecond accumulators. The energy of a beat is summed in halves split at bit
  // 16 here, the low half is accumulated in stage 4 and the high half with its carry in stage 5.
  localparam integer LOW_W = 16;
  localparam integer ENERGY_W = EN_HI_W + 32;

  reg signed [ACC_W-1:0] acc_re[0:LAGS-1];
  reg signed [ACC_W-1:0] acc_im[0:LAGS-1];
  reg [LOW_W:0] energy_low3;
  reg [SQ_W+2-LOW_W:0] energy_high3;
  reg [SQ_W+2-LOW_W:0] energy_high4;
  reg [1:0] energy_carry4;
  reg [LOW_W-1:0] energy_low;
  reg [ENERGY_W-LOW_W-1:0] energy_high;
  reg [4:3] v_q;
  reg [4:3] first_q;
  reg [5:3] last_q;
  reg [5:3] second_q;
  wire [LOW_W+1:0] energy_low_sum;

  assign energy_low_sum = (first_q[3] ? {(LOW_W + 2) {1'b0}} : {2'b00, energy_low}) +
      {1'b0, energy_low3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < LAGS; g = g + 1) begin
        acc_re[g] <= {ACC_W{1'b0}};
        acc_im[g] <= {ACC_W{1'b0}};
      end
      v_q <= 2'd0;
      first_q <= 2'd0;
      last_q <= 3'd0;
      second_q <= 3'd0;
      energy_carry4 <= 2'd0;
      energy_low <= {LOW_W{1'b0}};
      energy_high <= {(ENERGY_W - LOW_W) {1'b0}};
    end else begin
      v_q <= {v_q[3], v2};
      first_q <= {first_q[3], v2 && first2};
      last_q <= {last_q[4:3], last2};
      second_q <= {second_q[4:3], second2};
      if (v2) begin
        for (g = 0; g < LAGS; g = g + 1) begin
          if (first2) begin
            acc_re[g] <= {{(ACC_W - BEAT_SUM_W - 1) {beat_re2[g][BEAT_SUM_W]}}, beat_re2[g]};
            acc_im[g] <= {{(ACC_W - BEAT_SUM_W - 1) {beat_im2[g][BEAT_SUM_W]}}, beat_im2[g]};
          end else begin
            acc_re[g] <= acc_re[g] +
                {{(ACC_W - BEAT_SUM_W - 1) {beat_re2[g][BEAT_SUM_W]}}, beat_re2[g]};
            acc_im[g] <= acc_im[g] +
                {{(ACC_W - BEAT_SUM_W - 1) {beat_im2[g][BEAT_SUM_W]}}, beat_im2[g]};
          end
        end
      end
      if (v_q[3]) begin
        energy_low <= energy_low_sum[LOW_W-1:0];
        energy_carry4 <= energy_low_sum[LOW_W+1:LOW_W];
      end
      if (v_q[4]) begin
        energy_high <= (first_q[4] ? {(ENERGY_W - LOW_W) {1'b0}} : energy_high) +
            {{(ENERGY_W - SQ_W - 3) {1'b0}}, energy_high4} +
            {{(ENERGY_W - LOW_W - 2) {1'b0}}, energy_carry4};
      end
    end
  end

  always @(posedge clk) begin
    energy_low3  <= {1'b0, energy_pair2[0][LOW_W-1:0]} + {1'b0, energy_pair2[1][LOW_W-1:0]};
    energy_high3 <= {1'b0, energy_pair2[0][SQ_W+1:LOW_W]} + {1'b0, energy_pair2[1][SQ_W+1:LOW_W]};
    energy_high4 <= energy_high3;
  end

  // per millisecond results: the correlations once the last beat is in, the energy half by half,
  // since the first beat of the next millisecond can follow at once
  reg signed [ACC_W-1:0] corr_re[0:1][0:LAGS-1];
  reg signed [ACC_W-1:0] corr_im[0:1][0:LAGS-1];
  reg [ENERGY_W-1:0] ms_energy[0:1];
  reg post_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_start <= 1'b0;
    end else begin
      post_start <= last_q[3] && second_q[3];
    end
  end

  always @(posedge clk) begin
    if (last_q[3]) begin
      for (g = 0; g < LAGS; g = g + 1) begin
        corr_re[second_q[3]][g] <= acc_re[g];
        corr_im[second_q[3]][g] <= acc_im[g];
      end
    end
    if (last_q[4]) begin
      ms_energy[second_q[4]][LOW_W-1:0] <= energy_low;
    end
    if (last_q[5]) begin
      ms_energy[second_q[5]][ENERGY_W-1:LOW_W] <= energy_high;
    end
  end

  // squares of the rounded correlations, one per cycle
  function signed [Q_W-1:0] quantize;
    input signed [ACC_W-1:0] value;
    reg signed [ACC_W:0] shifted;
    begin
      shifted = ($signed({value[ACC_W-1], value}) + 29'sd512) >>> 10;
      if (shifted > 29'sd32767) begin
        quantize = 16'sd32767;
      end else if (shifted < -29'sd32768) begin
        quantize = -16'sd32768;
      end else begin
        quantize = shifted[Q_W-1:0];
      end
    end
  endfunction

  reg post_run;
  reg [3:0] item;
  reg signed [Q_W-1:0] item_q;
  reg [1:0] item_lag_q;
  reg item_v;

  // each square as two partial products by the lower and upper byte, summed a cycle later
  localparam integer BYTE_W = Q_W / 2;
  localparam integer PART_W = Q_W + BYTE_W;
  reg signed [PART_W:0] item_part_low;
  reg signed [PART_W-1:0] item_part_high;
  reg [1:0] item_lag_part;
  reg item_part_v;
  reg post_end_part;

  reg [2*Q_W-1:0] item_sq;
  reg [1:0] item_lag_sq;
  reg item_sq_v;
  reg [LOW_W-1:0] lag_low[0:LAGS-1];
  reg [2*Q_W:LOW_W] lag_high[0:LAGS-1];
  reg lag_carry;
  reg [2*Q_W-1:LOW_W] item_sq_high;
  reg [1:0] lag_index_high;
  reg item_high_v;
  reg post_end_high;
  wire [2*Q_W:0] lag_power[0:LAGS-1];
  wire [LOW_W:0] lag_low_sum;
  reg post_end_q;
  reg post_end_sq;
  reg post_end_acc;
  wire [1:0] item_lag;
  wire item_ms;
  wire item_imag;
  wire [32:0] energy_sum;
  wire [1:0] lag_index;
  wire [LOW_W-1:0] lag_low_now;

  // items run to eleven, so the lag never reaches three
  assign lag_index   = (item_lag_sq == 2'd3) ? 2'd2 : item_lag_sq;

  // lag powers: the low half adds in the square's cycle, the high half with the carry a cycle
  // later
  assign lag_low_now = lag_index[1] ? lag_low[2] : lag_low[{1'b0, lag_index[0]}];
  assign lag_low_sum = {1'b0, lag_low_now} + {1'b0, item_sq[LOW_W-1:0]};

  genvar lag;
  generate
    for (lag = 0; lag < LAGS; lag = lag + 1) begin : g_lag
      assign lag_power[lag] = {lag_high[lag], lag_low[lag]};
    end
  endgenerate

  assign item_lag = (item[3:2] == 2'd3) ? 2'd2 : item[3:2];
  assign item_ms = item[1];
  assign item_imag = item[0];
  assign energy_sum = {13'd0, ms_energy[0][EN_HI_W+31:20]} + {13'd0, ms_energy[1][EN_HI_W+31:20]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_run <= 1'b0;
      item <= 4'd0;
      item_v <= 1'b0;
      item_part_v <= 1'b0;
      item_sq_v <= 1'b0;
      post_end_q <= 1'b0;
      post_end_part <= 1'b0;
      post_end_sq <= 1'b0;
      post_end_acc <= 1'b0;
      post_end_high <= 1'b0;
      item_high_v <= 1'b0;
      lag_carry <= 1'b0;
      item_sq_high <= {(2 * Q_W - LOW_W) {1'b0}};
      lag_index_high <= 2'd0;
      done <= 1'b0;
      power <= 32'd0;
      best_lag <= 2'd1;
      energy <= 32'd0;
      for (g = 0; g < LAGS; g = g + 1) begin
        lag_low[g]  <= {LOW_W{1'b0}};
        lag_high[g] <= {(2 * Q_W + 1 - LOW_W) {1'b0}};
      end
    end else begin
      done <= 1'b0;
      item_v <= post_run;
      item_part_v <= item_v;
      item_sq_v <= item_part_v;
      post_end_q <= post_run && (item == LAST_ITEM);
      post_end_part <= post_end_q;
      post_end_sq <= post_end_part;
      post_end_high <= post_end_sq;
      post_end_acc <= post_end_high;
      item_high_v <= item_sq_v;
      if (post_start) begin
        post_run <= 1'b1;
        item <= 4'd0;
        for (g = 0; g < LAGS; g = g + 1) begin
          lag_low[g]  <= {LOW_W{1'b0}};
          lag_high[g] <= {(2 * Q_W + 1 - LOW_W) {1'b0}};
        end
      end else if (post_run) begin
        item <= item + 1'b1;
        if (item == LAST_ITEM) begin
          post_run <= 1'b0;
        end
      end
      if (item_sq_v) begin
        lag_carry <= lag_low_sum[LOW_W];
        item_sq_high <= item_sq[2*Q_W-1:LOW_W];
        lag_index_high <= lag_index;
        for (g = 0; g < LAGS; g = g + 1) begin
          if (lag_index == g[1:0]) begin
            lag_low[g] <= lag_low_sum[LOW_W-1:0];
          end
        end
      end
      if (item_high_v) begin
        for (g = 0; g < LAGS; g = g + 1) begin
          if (lag_index_high == g[1:0]) begin
            lag_high[g] <= lag_high[g] + {1'b0, item_sq_high} +
                {{(2 * Q_W - LOW_W) {1'b0}}, lag_carry};
          end
        end
      end
      if (post_end_acc) begin
        done   <= 1'b1;
        energy <= energy_sum[32] ? 32'hFFFF_FFFF : energy_sum[31:0];
        if (lag_power[1] >= lag_power[2] && lag_power[1] >= lag_power[0]) begin
          best_lag <= 2'd1;
          power <= saturate(lag_power[1]);
        end else if (lag_power[2] >= lag_power[0]) begin
          best_lag <= 2'd2;
          power <= saturate(lag_power[2]);
        end else begin
          best_lag <= 2'd0;
          power <= saturate(lag_power[0]);
        end
      end
    end
  end

  function [31:0] saturate;
    input [2*Q_W:0] value;
    begin
      saturate = value[2*Q_W] ? 32'hFFFF_FFFF : value[31:0];
    end
  endfunction

  always @(posedge clk) begin
    item_lag_q <= item_lag;
    item_lag_part <= item_lag_q;
    item_lag_sq <= item_lag_part;
    for (g = 0; g < LAGS; g = g + 1) begin
      if (item_lag == g[1:0]) begin
        item_q <= quantize(item_imag ? corr_im[item_ms][g] : corr_re[item_ms][g]);
      end
    end
    item_part_low <= item_q * $signed({1'b0, item_q[BYTE_W-1:0]});
    item_part_high <= item_q * $signed(item_q[Q_W-1:BYTE_W]);
    item_sq <= {{(2 * Q_W - PART_W - 1) {item_part_low[PART_W]}}, item_part_low} +
        {item_part_high, {BYTE_W{1'b0}}};
  end

endmodule
