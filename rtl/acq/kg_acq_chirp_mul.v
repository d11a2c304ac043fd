module kg_acq_chirp_mul #(
    parameter integer LOG2_L = 12
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                in_valid,
    input  wire                in_last,
    input  wire [4*LOG2_L-1:0] in_index,
    input  wire [    4*44-1:0] in_data,
    input  wire [    4*44-1:0] filter_data,
    output wire                out_valid,
    output wire                out_last,
    output wire [4*LOG2_L-1:0] out_index,
    output reg  [    4*44-1:0] out_data
);

  localparam integer LANES = 4;
  localparam integer DW = 22;
  localparam integer SAMPLE_W = 2 * DW;
  localparam integer LOW_W = 11;
  localparam integer HIGH_W = DW - LOW_W;
  localparam integer SUM_W = 2 * LOW_W + 4;
  localparam integer OUT_W = SUM_W + 2;
  localparam integer DEPTH = 8;
  localparam signed [SUM_W-1:0] ROUND = 26'sd262144;

  integer l;
  integer c;

  // valid, last and index travel with the data
  reg [DEPTH:1] valid_q;
  reg [DEPTH:1] last_q;
  reg [4*LOG2_L-1:0] index_q[1:DEPTH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= {DEPTH{1'b0}};
      last_q  <= {DEPTH{1'b0}};
    end else begin
      valid_q <= {valid_q[DEPTH-1:1], in_valid};
      last_q  <= {last_q[DEPTH-1:1], in_valid && in_last};
    end
  end

  always @(posedge clk) begin
    index_q[1] <= in_index;
    for (l = 2; l <= DEPTH; l = l + 1) begin
      index_q[l] <= index_q[l-1];
    end
  end

  assign out_valid = valid_q[DEPTH];
  assign out_last  = last_q[DEPTH];
  assign out_index = index_q[DEPTH];

  // Both values are split into an 11-bit upper and lower part, so that no multiply is wider
  // than 12 by 12 bits. Each part feeds four multiplies, and each of those has a register copy
  // of its own, so that a bit drives about twelve loads; the copies are marked keep because
  // synthesis merges equal registers. The data spectrum is registered twice, the filter
  // spectrum once, since it is read a cycle later.
  reg [4*SAMPLE_W-1:0] data1;
  (* keep *) reg [4*SAMPLE_W-1:0] data_copy2[0:3];
  (* keep *) reg [4*SAMPLE_W-1:0] filter_copy2[0:3];

  // parts of a product: upper times upper, the two cross terms, lower times lower
  reg signed [SUM_W-1:0] re_hh3[0:LANES-1][0:1];
  reg signed [SUM_W-1:0] re_hl3[0:LANES-1][0:3];
  reg signed [SUM_W-1:0] re_ll3[0:LANES-1][0:1];
  reg signed [SUM_W-1:0] im_hh3[0:LANES-1][0:1];
  reg signed [SUM_W-1:0] im_hl3[0:LANES-1][0:3];
  reg signed [SUM_W-1:0] im_ll3[0:LANES-1][0:1];
  reg signed [SUM_W-1:0] re_high4[0:LANES-1];
  reg signed [SUM_W-1:0] re_cross4[0:LANES-1][0:1];
  reg signed [SUM_W-1:0] re_low4[0:LANES-1];
  reg signed [SUM_W-1:0] im_high4[0:LANES-1];
  reg signed [SUM_W-1:0] im_cross4[0:LANES-1][0:1];
  reg signed [SUM_W-1:0] im_low4[0:LANES-1];
  reg signed [SUM_W-1:0] re_high5[0:LANES-1];
  reg signed [SUM_W-1:0] re_cross5[0:LANES-1];
  reg signed [SUM_W-1:0] re_low5[0:LANES-1];
  reg signed [SUM_W-1:0] im_high5[0:LANES-1];
  reg signed [SUM_W-1:0] im_cross5[0:LANES-1];
  reg signed [SUM_W-1:0] im_low5[0:LANES-1];
  reg signed [SUM_W-1:0] re_high6[0:LANES-1];
  reg signed [SUM_W-1:0] re_mid6[0:LANES-1];
  reg signed [SUM_W-1:0] im_high6[0:LANES-1];
  reg signed [SUM_W-1:0] im_mid6[0:LANES-1];
  reg signed [OUT_W-1:0] re_sum7[0:LANES-1];
  reg signed [OUT_W-1:0] im_sum7[0:LANES-1];

  // upper and lower parts of the real or imaginary value of a lane in a copy
  function signed [HIGH_W-1:0] high_part;
    input [4*SAMPLE_W-1:0] copy;
    input integer lane;
    input imaginary;
    begin
      high_part = copy[lane*SAMPLE_W+(imaginary?DW : 0)+LOW_W+:HIGH_W];
    end
  endfunction

  function signed [LOW_W:0] low_part;
    input [4*SAMPLE_W-1:0] copy;
    input integer lane;
    input imaginary;
    begin
      low_part = {1'b0, copy[lane*SAMPLE_W+(imaginary?DW : 0)+:LOW_W]};
    end
  endfunction

  // floor((S + 2^18) / 2^19) of S = high 2^22 + cross 2^11 + low, taken 11 bits at a time
  always @(posedge clk) begin
    data1 <= in_data;
    for (c = 0; c < 4; c = c + 1) begin
      data_copy2[c]   <= data1;
      filter_copy2[c] <= filter_data;
    end
    for (l = 0; l < LANES; l = l + 1) begin
      re_hh3[l][0] <= high_part(data_copy2[0], l, 1'b0) * high_part(filter_copy2[0], l, 1'b0);
      re_hh3[l][1] <= high_part(data_copy2[0], l, 1'b1) * high_part(filter_copy2[0], l, 1'b1);
      re_hl3[l][0] <= high_part(data_copy2[1], l, 1'b0) * low_part(filter_copy2[0], l, 1'b0);
      re_hl3[l][1] <= low_part(data_copy2[0], l, 1'b0) * high_part(filter_copy2[1], l, 1'b0);
      re_hl3[l][2] <= high_part(data_copy2[1], l, 1'b1) * low_part(filter_copy2[0], l, 1'b1);
      re_hl3[l][3] <= low_part(data_copy2[0], l, 1'b1) * high_part(filter_copy2[1], l, 1'b1);
      re_ll3[l][0] <= low_part(data_copy2[1], l, 1'b0) * low_part(filter_copy2[1], l, 1'b0);
      re_ll3[l][1] <= low_part(data_copy2[1], l, 1'b1) * low_part(filter_copy2[1], l, 1'b1);
      im_hh3[l][0] <= high_part(data_copy2[2], l, 1'b0) * high_part(filter_copy2[2], l, 1'b1);
      im_hh3[l][1] <= high_part(data_copy2[2], l, 1'b1) * high_part(filter_copy2[2], l, 1'b0);
      im_hl3[l][0] <= high_part(data_copy2[3], l, 1'b0) * low_part(filter_copy2[2], l, 1'b1);
      im_hl3[l][1] <= low_part(data_copy2[2], l, 1'b0) * high_part(filter_copy2[3], l, 1'b1);
      im_hl3[l][2] <= high_part(data_copy2[3], l, 1'b1) * low_part(filter_copy2[2], l, 1'b0);
      im_hl3[l][3] <= low_part(data_copy2[2], l, 1'b1) * high_part(filter_copy2[3], l, 1'b0);
      im_ll3[l][0] <= low_part(data_copy2[3], l, 1'b0) * low_part(filter_copy2[3], l, 1'b1);
      im_ll3[l][1] <= low_part(data_copy2[3], l, 1'b1) * low_part(filter_copy2[3], l, 1'b0);

      re_high4[l] <= re_hh3[l][0] - re_hh3[l][1];
      re_cross4[l][0] <= re_hl3[l][0] + re_hl3[l][1];
      re_cross4[l][1] <= re_hl3[l][2] + re_hl3[l][3];
      re_low4[l] <= re_ll3[l][0] - re_ll3[l][1];
      im_high4[l] <= im_hh3[l][0] + im_hh3[l][1];
      im_cross4[l][0] <= im_hl3[l][0] + im_hl3[l][1];
      im_cross4[l][1] <= im_hl3[l][2] + im_hl3[l][3];
      im_low4[l] <= im_ll3[l][0] + im_ll3[l][1];

      re_high5[l] <= re_high4[l];
      re_cross5[l] <= re_cross4[l][0] - re_cross4[l][1];
      re_low5[l] <= re_low4[l] + ROUND;
      im_high5[l] <= im_high4[l];
      im_cross5[l] <= im_cross4[l][0] + im_cross4[l][1];
      im_low5[l] <= im_low4[l] + ROUND;

      re_high6[l] <= re_high5[l];
      re_mid6[l] <= re_cross5[l] + (re_low5[l] >>> LOW_W);
      im_high6[l] <= im_high5[l];
      im_mid6[l] <= im_cross5[l] + (im_low5[l] >>> LOW_W);

      re_sum7[l] <= (wide(re_high6[l]) <<< 3) + (wide(re_mid6[l]) >>> 8);
      im_sum7[l] <= (wide(im_high6[l]) <<< 3) + (wide(im_mid6[l]) >>> 8);

      out_data[l*SAMPLE_W+:DW] <= sat22(re_sum7[l]);
      out_data[l*SAMPLE_W+DW+:DW] <= sat22(im_sum7[l]);
    end
  end

  function signed [OUT_W-1:0] wide;
    input signed [SUM_W-1:0] value;
    begin
      wide = {{(OUT_W - SUM_W) {value[SUM_W-1]}}, value};
    end
  endfunction

  // saturation from the bits above the 22 kept
  function signed [DW-1:0] sat22;
    input signed [OUT_W-1:0] value;
    begin
      if (value[OUT_W-1:DW-1] == {(OUT_W - DW + 1) {1'b0}} ||
          value[OUT_W-1:DW-1] == {(OUT_W - DW + 1) {1'b1}}) begin
        sat22 = value[DW-1:0];
      end else if (value[OUT_W-1]) begin
        sat22 = {1'b1, {(DW - 1) {1'b0}}};
      end else begin
        sat22 = {1'b0, {(DW - 1) {1'b1}}};
      end
    end
  endfunction

endmodule
