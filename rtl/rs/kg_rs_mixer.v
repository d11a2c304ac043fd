module kg_rs_mixer (
    clk,
    rst_n,
    clear,
    freq,
    in_valid,
    in_i,
    in_q,
    in_flags,
    out_valid,
    out_i,
    out_q,
    out_flags
);

  `include "kg_defs.vh"

  localparam integer PROD_W = 16;
  localparam integer SUM_W = 17;
  localparam integer OUT_W = 10;
  localparam integer TABLE_W = 8;
  localparam integer ROUND_SHIFT = 7;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [KG_NCO_W-1:0] freq;
  input wire in_valid;
  input signed [KG_SMP_W-1:0] in_i;
  input signed [KG_SMP_W-1:0] in_q;
  input wire [KG_FLAG_W-1:0] in_flags;
  output reg out_valid;
  output reg signed [OUT_W-1:0] out_i;
  output reg signed [OUT_W-1:0] out_q;
  output reg [KG_FLAG_W-1:0] out_flags;

  // phase accumulator, zero at the first sample of a capture
  reg [KG_NCO_W-1:0] phase_q;
  reg valid_s1;
  reg [7:0] address_s1;
  reg signed [KG_SMP_W-1:0] i_s1;
  reg signed [KG_SMP_W-1:0] q_s1;
  reg [KG_FLAG_W-1:0] flags_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q  <= {KG_NCO_W{1'b0}};
      valid_s1 <= 1'b0;
    end else if (clear) begin
      phase_q  <= {KG_NCO_W{1'b0}};
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
      if (in_valid) begin
        phase_q <= phase_q + freq;
      end
    end
  end

  always @(posedge clk) begin
    if (in_valid) begin
      address_s1 <= phase_q[KG_NCO_W-1-:8];
      i_s1 <= in_i;
      q_s1 <= in_q;
      flags_s1 <= in_flags;
    end
  end

  // sine and cosine from one quarter wave
  wire [7:0] cos_address_s1 = address_s1 + 8'd64;
  wire [5:0] sin_index_s1 = address_s1[6] ? ~address_s1[5:0] : address_s1[5:0];
  wire [5:0] cos_index_s1 = cos_address_s1[6] ? ~cos_address_s1[5:0] : cos_address_s1[5:0];
  wire [6:0] sin_magnitude_s1;
  wire [6:0] cos_magnitude_s1;

  kg_rs_sine_rom u_sin_rom (
      .index(sin_index_s1),
      .magnitude(sin_magnitude_s1)
  );

  kg_rs_sine_rom u_cos_rom (
      .index(cos_index_s1),
      .magnitude(cos_magnitude_s1)
  );

  reg valid_s2;
  reg signed [TABLE_W-1:0] sin_s2;
  reg signed [TABLE_W-1:0] cos_s2;
  reg signed [KG_SMP_W-1:0] i_s2;
  reg signed [KG_SMP_W-1:0] q_s2;
  reg [KG_FLAG_W-1:0] flags_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (clear) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      sin_s2 <= address_s1[7] ? -$signed(
          {1'b0, sin_magnitude_s1}
      ) : $signed(
          {1'b0, sin_magnitude_s1}
      );
      cos_s2 <= cos_address_s1[7] ? -$signed(
          {1'b0, cos_magnitude_s1}
      ) : $signed(
          {1'b0, cos_magnitude_s1}
      );
      i_s2 <= i_s1;
      q_s2 <= q_s1;
      flags_s2 <= flags_s1;
    end
  end

  // products
  reg valid_s3;
  reg signed [PROD_W-1:0] i_cos_s3;
  reg signed [PROD_W-1:0] q_sin_s3;
  reg signed [PROD_W-1:0] q_cos_s3;
  reg signed [PROD_W-1:0] i_sin_s3;
  reg [KG_FLAG_W-1:0] flags_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else if (clear) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      i_cos_s3 <= i_s2 * cos_s2;
      q_sin_s3 <= q_s2 * sin_s2;
      q_cos_s3 <= q_s2 * cos_s2;
      i_sin_s3 <= i_s2 * sin_s2;
      flags_s3 <= flags_s2;
    end
  end

  // sums, rounded half up
  wire signed [SUM_W-1:0] sum_i_s3 = i_cos_s3 + q_sin_s3 + $signed(17'd64);
  wire signed [SUM_W-1:0] sum_q_s3 = q_cos_s3 - i_sin_s3 + $signed(17'd64);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_s3;
    end
  end

  always @(posedge clk) begin
    if (valid_s3) begin
      out_i <= sum_i_s3[ROUND_SHIFT+:OUT_W];
      out_q <= sum_q_s3[ROUND_SHIFT+:OUT_W];
      out_flags <= flags_s3;
    end
  end

endmodule
