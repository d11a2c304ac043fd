module kg_acq_wipe (
    clk,
    rst_n,
    size,
    beat_valid,
    beat_first,
    beat_index,
    beat_ms,
    beat_side,
    increment,
    snap_rd_en,
    snap_rd_addr,
    snap_rd_data,
    out_valid,
    out_re,
    out_im,
    out_side
);

  `include "kg_defs.vh"

  parameter integer SIDE_W = 12;

  localparam integer LANES = KG_FFT_LANES;
  localparam integer WIPE_W = 14;
  localparam integer LEVEL_W = 5;
  localparam integer TRIG_W = 8;
  localparam integer PROD_W = LEVEL_W + TRIG_W;
  localparam integer BEAT_W = 12;

  input wire clk;
  input wire rst_n;
  input wire size;
  input wire beat_valid;
  input wire beat_first;
  input wire [BEAT_W-1:0] beat_index;
  input wire [3:0] beat_ms;
  input wire [SIDE_W-1:0] beat_side;
  input wire [KG_NCO_W-1:0] increment;
  output reg snap_rd_en;
  output reg [KG_SNAP_AW-1:0] snap_rd_addr;
  input wire [KG_SNAP_WORD_W-1:0] snap_rd_data;
  output reg out_valid;
  output reg [LANES*WIPE_W-1:0] out_re;
  output reg [LANES*WIPE_W-1:0] out_im;
  output reg [SIDE_W-1:0] out_side;

  // stage valids and sideband
  reg [5:1] valid_q;
  reg [SIDE_W-1:0] side_q[1:5];
  reg [1:0] lane_group_q[1:3];

  localparam integer HALF_W = KG_NCO_W / 2;

  reg [HALF_W-1:0] phase_low_q[0:LANES-1];
  reg [LANES-1:0] phase_carry_q;
  reg [HALF_W-1:0] phase_high_q2[0:LANES-1];
  reg [HALF_W-1:0] start_high_q[0:LANES-1];
  reg [HALF_W-1:0] step_high_q;
  reg first_q;
  reg [KG_NCO_W-1:0] step3_q;
  wire [KG_NCO_W-1:0] step4;
  wire [KG_NCO_W-1:0] start[0:LANES-1];
  wire [HALF_W:0] low_sum[0:LANES-1];
  wire signed [TRIG_W-1:0] cos_w[0:LANES-1];
  wire signed [TRIG_W-1:0] sin_w[0:LANES-1];
  reg signed [TRIG_W-1:0] cos_q3[0:LANES-1];
  reg signed [TRIG_W-1:0] sin_q3[0:LANES-1];
  reg signed [TRIG_W-1:0] cos_q4[0:LANES-1];
  reg signed [TRIG_W-1:0] sin_q4[0:LANES-1];
  reg signed [LEVEL_W-1:0] level_i_q4[0:LANES-1];
  reg signed [LEVEL_W-1:0] level_q_q4[0:LANES-1];
  reg signed [PROD_W-1:0] ic_q5[0:LANES-1];
  reg signed [PROD_W-1:0] qs_q5[0:LANES-1];
  reg signed [PROD_W-1:0] qc_q5[0:LANES-1];
  reg signed [PROD_W-1:0] is_q5[0:LANES-1];
  wire [KG_SMP_W-1:0] sample_w[0:LANES-1];

  integer l;
  integer s;

  assign step4 = increment << 2;
  assign start[0] = {KG_NCO_W{1'b0}};
  assign start[1] = increment;
  assign start[2] = increment << 1;
  assign start[3] = step3_q;

  // three times the increment, a cycle ahead, since the increment holds before a first beat
  always @(posedge clk) begin
    step3_q <= increment + (increment << 1);
  end

  // lane phases: the low half in the first stage, the high half with its carry in the next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_rd_en <= 1'b0;
      snap_rd_addr <= {KG_SNAP_AW{1'b0}};
      phase_carry_q <= {LANES{1'b0}};
      first_q <= 1'b0;
      step_high_q <= {HALF_W{1'b0}};
      for (l = 0; l < LANES; l = l + 1) begin
        phase_low_q[l]   <= {HALF_W{1'b0}};
        phase_high_q2[l] <= {HALF_W{1'b0}};
        start_high_q[l]  <= {HALF_W{1'b0}};
      end
    end else begin
      snap_rd_en <= beat_valid;
      if (beat_valid) begin
        if (size) begin
          snap_rd_addr <= {beat_ms[1:0], beat_index[11:2]};
        end else begin
          snap_rd_addr <= {beat_ms, beat_index[9:2]};
        end
        first_q <= beat_first;
        step_high_q <= step4[KG_NCO_W-1:HALF_W];
        for (l = 0; l < LANES; l = l + 1) begin
          start_high_q[l] <= start[l][KG_NCO_W-1:HALF_W];
          if (beat_first) begin
            phase_low_q[l]   <= start[l][HALF_W-1:0];
            phase_carry_q[l] <= 1'b0;
          end else begin
            phase_low_q[l]   <= low_sum[l][HALF_W-1:0];
            phase_carry_q[l] <= low_sum[l][HALF_W];
          end
        end
      end
      if (valid_q[1]) begin
        for (l = 0; l < LANES; l = l + 1) begin
          if (first_q) begin
            phase_high_q2[l] <= start_high_q[l];
          end else begin
            phase_high_q2[l] <= phase_high_q2[l] + step_high_q + {{(HALF_W - 1) {1'b0}},
                                                                  phase_carry_q[l]};
          end
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      assign low_sum[g] = {1'b0, phase_low_q[g]} + {1'b0, step4[HALF_W-1:0]};

      kg_acq_sincos u_table (
          .index (phase_high_q2[g][HALF_W-1-:8]),
          .cosine(cos_w[g]),
          .sine  (sin_w[g])
      );
      assign sample_w[g] = snap_rd_data[(lane_group_q[3]*LANES+g)*KG_SMP_W+:KG_SMP_W];
    end
  endgenerate

  // pipeline valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= 5'd0;
      out_valid <= 1'b0;
    end else begin
      valid_q   <= {valid_q[4:1], beat_valid};
      out_valid <= valid_q[5];
    end
  end

  // datapath
  always @(posedge clk) begin
    side_q[1] <= beat_side;
    lane_group_q[1] <= beat_index[1:0];
    for (s = 2; s <= 5; s = s + 1) begin
      side_q[s] <= side_q[s-1];
    end
    lane_group_q[2] <= lane_group_q[1];
    lane_group_q[3] <= lane_group_q[2];
    out_side <= side_q[5];
    for (l = 0; l < LANES; l = l + 1) begin
      cos_q3[l] <= cos_w[l];
      sin_q3[l] <= sin_w[l];
      cos_q4[l] <= cos_q3[l];
      sin_q4[l] <= sin_q3[l];
      level_i_q4[l] <= {sample_w[l][3:0], 1'b1};
      level_q_q4[l] <= {sample_w[l][7:4], 1'b1};
      ic_q5[l] <= level_i_q4[l] * cos_q4[l];
      qs_q5[l] <= level_q_q4[l] * sin_q4[l];
      qc_q5[l] <= level_q_q4[l] * cos_q4[l];
      is_q5[l] <= level_i_q4[l] * sin_q4[l];
      out_re[l*WIPE_W+:WIPE_W] <= ic_q5[l] + qs_q5[l];
      out_im[l*WIPE_W+:WIPE_W] <= qc_q5[l] - is_q5[l];
    end
  end

endmodule
