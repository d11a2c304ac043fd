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

  // stage 3: millisecond accumulators
  reg signed [ACC_W-1:0] acc_re[0:LAGS-1];
  reg signed [ACC_W-1:0] acc_im[0:LAGS-1];
  reg [31:0] energy_lo;
  reg energy_carry;
  reg [EN_HI_W-1:0] energy_hi;
  reg last3;
  reg second3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (g = 0; g < LAGS; g = g + 1) begin
        acc_re[g] <= {ACC_W{1'b0}};
        acc_im[g] <= {ACC_W{1'b0}};
      end
      energy_lo <= 32'd0;
      energy_carry <= 1'b0;
      energy_hi <= {EN_HI_W{1'b0}};
      last3 <= 1'b0;
      second3 <= 1'b0;
    end else begin
      last3   <= last2;
      second3 <= second2;
      if (v2) begin
        for (g = 0; g < LAGS; g = g + 1) begin
          acc_re[g] <= (first2 ? {ACC_W{1'b0}} : acc_re[g]) +
              {{(ACC_W - BEAT_SUM_W - 1) {beat_re2[g][BEAT_SUM_W]}}, beat_re2[g]};
          acc_im[g] <= (first2 ? {ACC_W{1'b0}} : acc_im[g]) +
              {{(ACC_W - BEAT_SUM_W - 1) {beat_im2[g][BEAT_SUM_W]}}, beat_im2[g]};
        end
        {energy_carry, energy_lo} <= (first2 ? 33'd0 : {1'b0, energy_lo}) +
            ({3'b000, energy_pair2[0]} + {3'b000, energy_pair2[1]});
        energy_hi <= first2 ? {EN_HI_W{1'b0}} : energy_hi + energy_carry;
      end else begin
        energy_carry <= 1'b0;
        energy_hi <= energy_hi + energy_carry;
      end
    end
  end

  // per millisecond results, latched once the last carry has settled
  reg signed [ACC_W-1:0] corr_re[0:1][0:LAGS-1];
  reg signed [ACC_W-1:0] corr_im[0:1][0:LAGS-1];
  reg [EN_HI_W+31:0] ms_energy[0:1];
  reg post_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_start <= 1'b0;
    end else begin
      post_start <= last3 && second3;
    end
  end

  always @(posedge clk) begin
    if (last3) begin
      for (g = 0; g < LAGS; g = g + 1) begin
        corr_re[second3][g] <= acc_re[g];
        corr_im[second3][g] <= acc_im[g];
      end
      ms_energy[second3] <= {energy_hi + energy_carry, energy_lo};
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
  reg [2*Q_W-1:0] item_sq;
  reg [1:0] item_lag_sq;
  reg item_sq_v;
  reg [2*Q_W:0] lag_power[0:LAGS-1];
  reg post_end_q;
  reg post_end_sq;
  reg post_end_acc;
  wire [1:0] item_lag;
  wire item_ms;
  wire item_imag;
  wire [32:0] energy_sum;
  wire [1:0] lag_index;

  // items run to eleven, so the lag never reaches three
  assign lag_index = (item_lag_sq == 2'd3) ? 2'd2 : item_lag_sq;

  assign item_lag = (item[3:2] == 2'd3) ? 2'd2 : item[3:2];
  assign item_ms = item[1];
  assign item_imag = item[0];
  assign energy_sum = {13'd0, ms_energy[0][EN_HI_W+31:20]} + {13'd0, ms_energy[1][EN_HI_W+31:20]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post_run <= 1'b0;
      item <= 4'd0;
      item_v <= 1'b0;
      item_sq_v <= 1'b0;
      post_end_q <= 1'b0;
      post_end_sq <= 1'b0;
      post_end_acc <= 1'b0;
      done <= 1'b0;
      power <= 32'd0;
      best_lag <= 2'd1;
      energy <= 32'd0;
      for (g = 0; g < LAGS; g = g + 1) begin
        lag_power[g] <= {(2 * Q_W + 1) {1'b0}};
      end
    end else begin
      done <= 1'b0;
      item_v <= post_run;
      item_sq_v <= item_v;
      post_end_q <= post_run && (item == LAST_ITEM);
      post_end_sq <= post_end_q;
      post_end_acc <= post_end_sq;
      if (post_start) begin
        post_run <= 1'b1;
        item <= 4'd0;
        for (g = 0; g < LAGS; g = g + 1) begin
          lag_power[g] <= {(2 * Q_W + 1) {1'b0}};
        end
      end else if (post_run) begin
        item <= item + 1'b1;
        if (item == LAST_ITEM) begin
          post_run <= 1'b0;
        end
      end
      if (item_sq_v) begin
        for (g = 0; g < LAGS; g = g + 1) begin
          if (lag_index == g[1:0]) begin
            lag_power[g] <= lag_power[g] + {1'b0, item_sq};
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
    item_lag_q  <= item_lag;
    item_lag_sq <= item_lag_q;
    for (g = 0; g < LAGS; g = g + 1) begin
      if (item_lag == g[1:0]) begin
        item_q <= quantize(item_imag ? corr_im[item_ms][g] : corr_re[item_ms][g]);
      end
    end
    item_sq <= item_q * item_q;
  end

endmodule
