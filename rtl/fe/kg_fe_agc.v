module kg_fe_agc (
    clk,
    rst_n,
    band_rst,
    enable,
    window,
    setpoint,
    loop_gain,
    level,
    manual,
    in_valid,
    in_i,
    in_q,
    gain_acc,
    last_count
);

  `include "kg_defs.vh"

  localparam integer WIN_W = 5;
  localparam integer SMP_CNT_W = 21;
  localparam integer HIT_W = SMP_CNT_W + 1;
  localparam [WIN_W-1:0] WIN_MIN = 4;
  localparam integer WIN_MAX_INT = SMP_CNT_W - 1;
  localparam [WIN_W-1:0] WIN_MAX = WIN_MAX_INT[WIN_W-1:0];
  localparam integer ERR_W = 16;
  localparam integer LOOP_W = 8;
  localparam integer PROD_W = ERR_W + LOOP_W;
  localparam integer HALF_W = LOOP_W / 2;
  localparam integer PART_W = ERR_W + HALF_W;
  localparam integer FRAC_W = 8;
  localparam integer ACC_W = KG_GAIN_W + FRAC_W;
  localparam integer LEVEL_W = 4;
  localparam integer MAG_W = KG_CODE_W + 1;
  localparam integer SAT_MAG_INT = (1 << KG_CODE_W) - 1;
  localparam [MAG_W-1:0] SAT_MAG = SAT_MAG_INT[MAG_W-1:0];
  localparam signed [HIT_W:0] ERR_MAX = (1 << (ERR_W - 1)) - 1;
  localparam signed [HIT_W:0] ERR_MIN = -(1 << (ERR_W - 1));
  localparam signed [PROD_W-1:0] STEP_MAX = 256;
  localparam signed [PROD_W-1:0] STEP_MIN = -256;
  localparam signed [PROD_W-1:0] FAST_STEP_MAX = 4096;
  localparam signed [PROD_W-1:0] FAST_STEP_MIN = -4096;
  localparam integer OVERLOAD_SHIFT = 3;
  localparam signed [ACC_W+1:0] ACC_MAX = (1 << ACC_W) - 1;
  localparam integer GAIN_NOMINAL = 32;
  localparam integer ACC_RESET_INT = GAIN_NOMINAL << FRAC_W;
  localparam [ACC_W-1:0] ACC_RESET = ACC_RESET_INT[ACC_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire band_rst;
  input wire enable;
  input wire [WIN_W-1:0] window;
  input wire [HIT_W-1:0] setpoint;
  input wire [LOOP_W-1:0] loop_gain;
  input wire [LEVEL_W-1:0] level;
  input wire [KG_GAIN_W-1:0] manual;
  input wire in_valid;
  input wire [KG_CODE_W-1:0] in_i;
  input wire [KG_CODE_W-1:0] in_q;
  output reg [ACC_W-1:0] gain_acc;
  output reg [HIT_W-1:0] last_count;

  function [MAG_W-1:0] level_mag;
    input [KG_CODE_W-1:0] code;
    level_mag = {1'b0, code[KG_CODE_W-2:0] ^ {(KG_CODE_W - 1) {code[KG_CODE_W-1]}}, 1'b1};
  endfunction

  // window count of levels at or above the inner level
  wire [WIN_W-1:0] win = (window < WIN_MIN) ? WIN_MIN : (window > WIN_MAX) ? WIN_MAX : window;
  wire [SMP_CNT_W-1:0] win_last = ({{(SMP_CNT_W - 1) {1'b0}}, 1'b1} << win) - 1'b1;
  wire hit_i = (level_mag(in_i) >= {1'b0, level});
  wire hit_q = (level_mag(in_q) >= {1'b0, level});
  wire [HIT_W-1:0] hits_now = {{(HIT_W - 1) {1'b0}}, hit_i} + {{(HIT_W - 1) {1'b0}}, hit_q};

  // window count of saturated levels
  wire sat_i = (level_mag(in_i) == SAT_MAG);
  wire sat_q = (level_mag(in_q) == SAT_MAG);
  wire [HIT_W-1:0] sats_now = {{(HIT_W - 1) {1'b0}}, sat_i} + {{(HIT_W - 1) {1'b0}}, sat_q};

  reg [SMP_CNT_W-1:0] seen_q;
  reg [HIT_W-1:0] hits_q;
  reg end_q;
  reg [HIT_W-1:0] total_q;
  reg [HIT_W-1:0] sats_q;
  reg [HIT_W-1:0] sat_total_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= {SMP_CNT_W{1'b0}};
      hits_q <= {HIT_W{1'b0}};
      end_q <= 1'b0;
      total_q <= {HIT_W{1'b0}};
      sats_q <= {HIT_W{1'b0}};
      sat_total_q <= {HIT_W{1'b0}};
    end else begin
      end_q <= 1'b0;
      if (!enable || band_rst) begin
        seen_q <= {SMP_CNT_W{1'b0}};
        hits_q <= {HIT_W{1'b0}};
        sats_q <= {HIT_W{1'b0}};
      end else if (in_valid) begin
        if (seen_q == win_last) begin
          seen_q <= {SMP_CNT_W{1'b0}};
          hits_q <= {HIT_W{1'b0}};
          sats_q <= {HIT_W{1'b0}};
          end_q <= 1'b1;
          total_q <= hits_q + hits_now;
          sat_total_q <= sats_q + sats_now;
        end else begin
          seen_q <= seen_q + 1'b1;
          hits_q <= hits_q + hits_now;
          sats_q <= sats_q + sats_now;
        end
      end
    end
  end

  // loop update: error, partial products, product, clamp and accumulate, one step per cycle
  // the loop gain is copied next to its multiplier to keep the register read mux off the path
  reg [LOOP_W-1:0] loop_gain_q;
  reg err_valid_q;
  reg signed [ERR_W-1:0] err_q;
  reg err_overload_q;
  reg part_valid_q;
  reg part_overload_q;
  reg signed [PART_W-1:0] part_high_q;
  reg signed [PART_W-1:0] part_low_q;
  reg prod_valid_q;
  reg signed [PROD_W-1:0] prod_q;
  reg prod_overload_q;
  wire signed [PROD_W-1:0] part_high_wide = {part_high_q, {HALF_W{1'b0}}};
  wire signed [PROD_W-1:0] part_low_wide = {{(PROD_W - PART_W) {part_low_q[PART_W-1]}}, part_low_q};
  wire signed [HIT_W:0] err_full = $signed({1'b0, total_q}) - $signed({1'b0, setpoint});

  // overload: saturated levels at or above 2^(W-3), a bit set above the low mask
  wire [SMP_CNT_W-1:0] overload_low = win_last >> OVERLOAD_SHIFT;
  wire overload = |(sat_total_q & ~{1'b0, overload_low});

  // step limit, wider after an overloaded window
  wire signed [PROD_W-1:0] step_max = prod_overload_q ? FAST_STEP_MAX : STEP_MAX;
  wire signed [PROD_W-1:0] step_min = prod_overload_q ? FAST_STEP_MIN : STEP_MIN;
  wire signed [ACC_W+1:0] step = (prod_q > step_max) ? $signed(
      step_max[ACC_W+1:0]
  ) : (prod_q < step_min) ? $signed(
      step_min[ACC_W+1:0]
  ) : $signed(
      prod_q[ACC_W+1:0]
  );
  wire signed [ACC_W+1:0] acc_next = $signed({2'b00, gain_acc}) - step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_gain_q     <= {LOOP_W{1'b0}};
      err_valid_q     <= 1'b0;
      err_q           <= {ERR_W{1'b0}};
      err_overload_q  <= 1'b0;
      part_valid_q    <= 1'b0;
      part_overload_q <= 1'b0;
      part_high_q     <= {PART_W{1'b0}};
      part_low_q      <= {PART_W{1'b0}};
      prod_valid_q    <= 1'b0;
      prod_q          <= {PROD_W{1'b0}};
      prod_overload_q <= 1'b0;
      last_count      <= {HIT_W{1'b0}};
    end else begin
      loop_gain_q  <= loop_gain;
      err_valid_q  <= end_q & enable;
      part_valid_q <= err_valid_q & enable;
      prod_valid_q <= part_valid_q & enable;
      if (end_q) begin
        last_count <= total_q;
        err_overload_q <= overload;
        err_q <= (err_full > ERR_MAX) ? $signed(
            ERR_MAX[ERR_W-1:0]
        ) : (err_full < ERR_MIN) ? $signed(
            ERR_MIN[ERR_W-1:0]
        ) : $signed(
            err_full[ERR_W-1:0]
        );
      end
      if (err_valid_q) begin
        part_high_q <= err_q * $signed({1'b0, loop_gain_q[LOOP_W-1:HALF_W]});
        part_low_q <= err_q * $signed({1'b0, loop_gain_q[HALF_W-1:0]});
        part_overload_q <= err_overload_q;
      end
      if (part_valid_q) begin
        prod_q <= part_high_wide + part_low_wide;
        prod_overload_q <= part_overload_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_acc <= ACC_RESET;
    end else if (!enable) begin
      gain_acc <= {manual, {FRAC_W{1'b0}}};
    end else if (prod_valid_q) begin
      if (acc_next < 0) begin
        gain_acc <= {ACC_W{1'b0}};
      end else if (acc_next > ACC_MAX) begin
        gain_acc <= ACC_MAX[ACC_W-1:0];
      end else begin
        gain_acc <= acc_next[ACC_W-1:0];
      end
    end
  end

endmodule
