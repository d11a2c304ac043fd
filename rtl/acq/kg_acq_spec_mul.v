module kg_acq_spec_mul (
    clk,
    code_rd_data,
    prod_rd_data0,
    prod_rd_data1,
    prod_select,
    out_re,
    out_im
);

  `include "kg_defs.vh"

  localparam integer LANES = KG_FFT_LANES;
  localparam integer DW = KG_FFT_DW;
  localparam integer SPEC_W = 16;
  localparam integer PROD_W = 2 * SPEC_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer PART_W = SPEC_W + 9;
  localparam signed [PART_W-1:0] PROD_ROUND_HIGH = 25'sd4;
  localparam signed [SUM_W-1:0] SAT_HIGH = 33'sd2097151;
  localparam signed [SUM_W-1:0] SAT_LOW = -33'sd2097152;

  input wire clk;
  input wire [LANES*PROD_W-1:0] code_rd_data;
  input wire [LANES*PROD_W-1:0] prod_rd_data0;
  input wire [LANES*PROD_W-1:0] prod_rd_data1;
  input wire prod_select;
  output wire [LANES*DW-1:0] out_re;
  output wire [LANES*DW-1:0] out_im;

  integer l;

  // conjugate code spectrum times forward spectrum. The read data are registered first, and each
  // 16-bit product is split at bit 8 of the code value, so that no stage holds more than a 16x9
  // multiply or a 25-bit add. Each multiply has register copies of its own: the spectrum value
  // one, the code part two, one for each byte of the value. A data bit then drives about ten
  // loads instead of forty. The copies are marked keep because synthesis merges equal registers.
  (* keep *) reg [LANES*PROD_W-1:0] code_a_q5;
  (* keep *) reg [LANES*PROD_W-1:0] code_a_top_q5;
  (* keep *) reg [LANES*PROD_W-1:0] code_b_q5;
  (* keep *) reg [LANES*PROD_W-1:0] code_b_top_q5;
  (* keep *) reg [LANES*PROD_W-1:0] prod_c_q5;
  (* keep *) reg [LANES*PROD_W-1:0] prod_c_low_q5;
  (* keep *) reg [LANES*PROD_W-1:0] prod_d_q5;
  (* keep *) reg [LANES*PROD_W-1:0] prod_d_low_q5;
  reg signed [PART_W-1:0] ac_high_q6[0:LANES-1];
  reg signed [PART_W-1:0] ac_low_q6[0:LANES-1];
  reg signed [PART_W-1:0] bd_high_q6[0:LANES-1];
  reg signed [PART_W-1:0] bd_low_q6[0:LANES-1];
  reg signed [PART_W-1:0] ad_high_q6[0:LANES-1];
  reg signed [PART_W-1:0] ad_low_q6[0:LANES-1];
  reg signed [PART_W-1:0] bc_high_q6[0:LANES-1];
  reg signed [PART_W-1:0] bc_low_q6[0:LANES-1];
  reg signed [PART_W-1:0] re_high_q7[0:LANES-1];
  reg signed [PART_W-1:0] re_low_q7[0:LANES-1];
  reg signed [PART_W-1:0] im_high_q7[0:LANES-1];
  reg signed [PART_W-1:0] im_low_q7[0:LANES-1];
  reg signed [SUM_W-1:0] mul_re_q8[0:LANES-1];
  reg signed [SUM_W-1:0] mul_im_q8[0:LANES-1];
  reg signed [DW-1:0] inv_re_q9[0:LANES-1];
  reg signed [DW-1:0] inv_im_q9[0:LANES-1];
  wire signed [SPEC_W-1:0] prod_re_c_w[0:LANES-1];
  wire signed [SPEC_W-1:0] prod_im_c_w[0:LANES-1];
  wire signed [SPEC_W-1:0] prod_re_d_w[0:LANES-1];
  wire signed [SPEC_W-1:0] prod_im_d_w[0:LANES-1];
  wire signed [SPEC_W-1:0] prod_re_c_low_w[0:LANES-1];
  wire signed [SPEC_W-1:0] prod_im_c_low_w[0:LANES-1];
  wire signed [SPEC_W-1:0] prod_re_d_low_w[0:LANES-1];
  wire signed [SPEC_W-1:0] prod_im_d_low_w[0:LANES-1];
  wire signed [8:0] code_re_high_a_top_w[0:LANES-1];
  wire signed [8:0] code_re_low_a_top_w[0:LANES-1];
  wire signed [8:0] code_im_high_a_top_w[0:LANES-1];
  wire signed [8:0] code_im_low_a_top_w[0:LANES-1];
  wire signed [8:0] code_re_high_b_top_w[0:LANES-1];
  wire signed [8:0] code_re_low_b_top_w[0:LANES-1];
  wire signed [8:0] code_im_high_b_top_w[0:LANES-1];
  wire signed [8:0] code_im_low_b_top_w[0:LANES-1];
  wire signed [8:0] code_re_high_a_w[0:LANES-1];
  wire signed [8:0] code_re_low_a_w[0:LANES-1];
  wire signed [8:0] code_im_high_a_w[0:LANES-1];
  wire signed [8:0] code_im_low_a_w[0:LANES-1];
  wire signed [8:0] code_re_high_b_w[0:LANES-1];
  wire signed [8:0] code_re_low_b_w[0:LANES-1];
  wire signed [8:0] code_im_high_b_w[0:LANES-1];
  wire signed [8:0] code_im_low_b_w[0:LANES-1];
  wire signed [SUM_W-1:0] round_re_w[0:LANES-1];
  wire signed [SUM_W-1:0] round_im_w[0:LANES-1];

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_mul
      assign out_re[g*DW+:DW] = inv_re_q9[g];
      assign out_im[g*DW+:DW] = inv_im_q9[g];
      assign prod_re_c_w[g] = prod_c_q5[g*PROD_W+:SPEC_W];
      assign prod_im_c_w[g] = prod_c_q5[g*PROD_W+SPEC_W+:SPEC_W];
      assign prod_re_d_w[g] = prod_d_q5[g*PROD_W+:SPEC_W];
      assign prod_im_d_w[g] = prod_d_q5[g*PROD_W+SPEC_W+:SPEC_W];
      assign prod_re_c_low_w[g] = prod_c_low_q5[g*PROD_W+:SPEC_W];
      assign prod_im_c_low_w[g] = prod_c_low_q5[g*PROD_W+SPEC_W+:SPEC_W];
      assign prod_re_d_low_w[g] = prod_d_low_q5[g*PROD_W+:SPEC_W];
      assign prod_im_d_low_w[g] = prod_d_low_q5[g*PROD_W+SPEC_W+:SPEC_W];
      assign code_re_high_a_w[g] = {code_a_q5[g*PROD_W+15], code_a_q5[g*PROD_W+8+:8]};
      assign code_re_low_a_w[g] = {1'b0, code_a_q5[g*PROD_W+:8]};
      assign code_im_high_a_w[g] = {code_a_q5[g*PROD_W+SPEC_W+15], code_a_q5[g*PROD_W+SPEC_W+8+:8]};
      assign code_im_low_a_w[g] = {1'b0, code_a_q5[g*PROD_W+SPEC_W+:8]};
      assign code_re_high_b_w[g] = {code_b_q5[g*PROD_W+15], code_b_q5[g*PROD_W+8+:8]};
      assign code_re_low_b_w[g] = {1'b0, code_b_q5[g*PROD_W+:8]};
      assign code_im_high_b_w[g] = {code_b_q5[g*PROD_W+SPEC_W+15], code_b_q5[g*PROD_W+SPEC_W+8+:8]};
      assign code_im_low_b_w[g] = {1'b0, code_b_q5[g*PROD_W+SPEC_W+:8]};
      assign code_re_high_a_top_w[g] = {code_a_top_q5[g*PROD_W+15], code_a_top_q5[g*PROD_W+8+:8]};
      assign code_re_low_a_top_w[g] = {1'b0, code_a_top_q5[g*PROD_W+:8]};
      assign code_im_high_a_top_w[g] = {
        code_a_top_q5[g*PROD_W+SPEC_W+15], code_a_top_q5[g*PROD_W+SPEC_W+8+:8]
      };
      assign code_im_low_a_top_w[g] = {1'b0, code_a_top_q5[g*PROD_W+SPEC_W+:8]};
      assign code_re_high_b_top_w[g] = {code_b_top_q5[g*PROD_W+15], code_b_top_q5[g*PROD_W+8+:8]};
      assign code_re_low_b_top_w[g] = {1'b0, code_b_top_q5[g*PROD_W+:8]};
      assign code_im_high_b_top_w[g] = {
        code_b_top_q5[g*PROD_W+SPEC_W+15], code_b_top_q5[g*PROD_W+SPEC_W+8+:8]
      };
      assign code_im_low_b_top_w[g] = {1'b0, code_b_top_q5[g*PROD_W+SPEC_W+:8]};
      assign round_re_w[g] = mul_re_q8[g] >>> 11;
      assign round_im_w[g] = mul_im_q8[g] >>> 11;
    end
  endgenerate

  always @(posedge clk) begin
    code_a_q5 <= code_rd_data;
    code_a_top_q5 <= code_rd_data;
    code_b_q5 <= code_rd_data;
    code_b_top_q5 <= code_rd_data;
    prod_c_q5 <= prod_select ? prod_rd_data1 : prod_rd_data0;
    prod_c_low_q5 <= prod_select ? prod_rd_data1 : prod_rd_data0;
    prod_d_q5 <= prod_select ? prod_rd_data1 : prod_rd_data0;
    prod_d_low_q5 <= prod_select ? prod_rd_data1 : prod_rd_data0;
    for (l = 0; l < LANES; l = l + 1) begin
      ac_high_q6[l] <= part(prod_re_c_w[l], code_re_high_a_top_w[l], code_re_high_a_w[l]);
      ac_low_q6[l] <= part(prod_re_c_low_w[l], code_re_low_a_top_w[l], code_re_low_a_w[l]);
      bd_high_q6[l] <= part(prod_im_d_w[l], code_im_high_b_top_w[l], code_im_high_b_w[l]);
      bd_low_q6[l] <= part(prod_im_d_low_w[l], code_im_low_b_top_w[l], code_im_low_b_w[l]);
      ad_high_q6[l] <= part(prod_re_d_w[l], code_im_high_a_top_w[l], code_im_high_a_w[l]);
      ad_low_q6[l] <= part(prod_re_d_low_w[l], code_im_low_a_top_w[l], code_im_low_a_w[l]);
      bc_high_q6[l] <= part(prod_im_c_w[l], code_re_high_b_top_w[l], code_re_high_b_w[l]);
      bc_low_q6[l] <= part(prod_im_c_low_w[l], code_re_low_b_top_w[l], code_re_low_b_w[l]);
      re_high_q7[l] <= ac_high_q6[l] - bd_high_q6[l] + PROD_ROUND_HIGH;
      re_low_q7[l] <= ac_low_q6[l] - bd_low_q6[l];
      im_high_q7[l] <= ad_high_q6[l] + bc_high_q6[l] + PROD_ROUND_HIGH;
      im_low_q7[l] <= ad_low_q6[l] + bc_low_q6[l];
      mul_re_q8[l] <= {re_high_q7[l], 8'd0} + {{(SUM_W - PART_W) {re_low_q7[l][PART_W-1]}}, re_low_q7[l]};
      mul_im_q8[l] <= {im_high_q7[l], 8'd0} + {{(SUM_W - PART_W) {im_low_q7[l][PART_W-1]}}, im_low_q7[l]};
      inv_re_q9[l] <= sat22(round_re_w[l]);
      inv_im_q9[l] <= sat22(round_im_w[l]);
    end
  end

  // spectrum value times a 9-bit code part, one byte of the value at a time
  function signed [PART_W-1:0] part;
    input signed [SPEC_W-1:0] value;
    input signed [8:0] code_top;
    input signed [8:0] code_bottom;
    reg signed [PART_W-1:0] top;
    reg signed [PART_W-1:0] bottom;
    begin
      top = $signed(value[SPEC_W-1:8]) * code_top;
      bottom = $signed({1'b0, value[7:0]}) * code_bottom;
      part = (top <<< 8) + bottom;
    end
  endfunction

  function signed [DW-1:0] sat22;
    input signed [SUM_W-1:0] value;
    begin
      if (value > SAT_HIGH) begin
        sat22 = SAT_HIGH[DW-1:0];
      end else if (value < SAT_LOW) begin
        sat22 = SAT_LOW[DW-1:0];
      end else begin
        sat22 = value[DW-1:0];
      end
    end
  endfunction

endmodule
