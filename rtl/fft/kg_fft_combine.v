module kg_fft_combine (
    clk,
    rst_n,
    ce,
    ring,
    ring_wr_ptr,
    x_data,
    x_tag,
    out_valid,
    out_first,
    out_last,
    out_data,
    out_index,
    out_exp
);

  `include "kg_defs.vh"

  parameter integer LOG2_MAX = 14;
  parameter integer OFFSET = 3;

  localparam integer POS_W = LOG2_MAX - 2;
  localparam integer TICK_W = LOG2_MAX + 1;
  localparam integer DESC_W = LOG2_MAX + 2;
  localparam integer ENTRY_W = TICK_W + DESC_W;
  localparam integer TAG_W = POS_W + DESC_W + 1;
  localparam integer RING_N = 8;
  localparam integer PTR_W = 4;
  localparam integer LANES = KG_FFT_LANES;
  localparam integer DW = KG_FFT_DW;
  localparam integer CW = 2 * DW;
  localparam integer RW = DW + 1;
  localparam integer TABLE = 1 << LOG2_MAX;
  localparam integer SIZE_BIT = POS_W;
  localparam integer INVERSE_BIT = POS_W + 1;
  localparam integer SCHED_LSB = POS_W + 2;
  localparam integer LIVE_BIT = TAG_W - 1;
  localparam integer SCALE_A_BIT = SCHED_LSB + LOG2_MAX - 2;
  localparam integer SCALE_B_BIT = SCHED_LSB + LOG2_MAX - 1;
  localparam integer SMALL_SHIFT = LOG2_MAX - 12;
  localparam integer LEAD = 3;
  localparam integer ROT_LATENCY = 5;
  localparam integer STAGE_A = ROT_LATENCY + 1;
  localparam integer LAST_LARGE = (1 << POS_W) - 1;
  localparam integer LAST_SMALL = 1023;

  input wire clk;
  input wire rst_n;
  input wire ce;
  input wire [RING_N*ENTRY_W-1:0] ring;
  input wire [PTR_W-1:0] ring_wr_ptr;
  input wire [LANES*CW-1:0] x_data;
  input wire [TAG_W-1:0] x_tag;
  output reg out_valid;
  output reg out_first;
  output reg out_last;
  output reg [LANES*CW-1:0] out_data;
  output reg [LANES*LOG2_MAX-1:0] out_index;
  output reg [KG_FFT_EXP_W-1:0] out_exp;

  function automatic [POS_W-1:0] reverse_pos;
    input [POS_W-1:0] value;
    integer b;
    begin
      for (b = 0; b < POS_W; b = b + 1) begin
        reverse_pos[b] = value[POS_W-1-b];
      end
    end
  endfunction

  function automatic [KG_FFT_EXP_W-1:0] count_ones;
    input [LOG2_MAX-1:0] value;
    integer b;
    begin
      count_ones = {KG_FFT_EXP_W{1'b0}};
      for (b = 0; b < LOG2_MAX; b = b + 1) begin
        count_ones = count_ones + {{(KG_FFT_EXP_W - 1) {1'b0}}, value[b]};
      end
    end
  endfunction

  // combine twiddle exponents k m, m the bit-reversed position
  wire [TAG_W-1:0] lead_tag;

  kg_fft_seq #(
      .LOG2_MAX(LOG2_MAX),
      .OFFSET  (OFFSET - LEAD)
  ) u_seq_lead (
      .clk(clk),
      .rst_n(rst_n),
      .ce(ce),
      .ring(ring),
      .ring_wr_ptr(ring_wr_ptr),
      .tag(lead_tag)
  );

  wire [LOG2_MAX-1:0] m_once = {2'b00, reverse_pos(lead_tag[POS_W-1:0])};
  wire [LOG2_MAX-1:0] m_twice = {1'b0, reverse_pos(lead_tag[POS_W-1:0]), 1'b0};
  reg [3*LOG2_MAX-1:0] exponent;
  reg exponent_inverse;

  always @(posedge clk) begin
    if (ce) begin
      exponent <= {m_once + m_twice, m_twice, m_once};
      exponent_inverse <= lead_tag[INVERSE_BIT];
    end
  end

  // rotate lanes 1 to 3, delay lane 0 to match
  wire [LANES*CW-1:0] rot_data;
  reg [CW-1:0] lane0_q[0:ROT_LATENCY-1];
  integer i;

  always @(posedge clk) begin
    if (ce) begin
      lane0_q[0] <= x_data[CW-1:0];
      for (i = 1; i < ROT_LATENCY; i = i + 1) begin
        lane0_q[i] <= lane0_q[i-1];
      end
    end
  end

  assign rot_data[CW-1:0] = lane0_q[ROT_LATENCY-1];

  genvar lane;
  generate
    for (lane = 1; lane < LANES; lane = lane + 1) begin : g_rot
      wire [17:0] mul_c;
      wire [17:0] mul_s;
      wire neg_c;
      wire neg_s;

      kg_fft_lookup #(
          .TABLE(TABLE)
      ) u_lookup (
          .clk(clk),
          .ce(ce),
          .exponent(exponent[(lane-1)*LOG2_MAX+:LOG2_MAX]),
          .inverse(exponent_inverse),
          .mul_c(mul_c),
          .mul_s(mul_s),
          .neg_c(neg_c),
          .neg_s(neg_s)
      );

      kg_fft_cmul u_cmul (
          .clk(clk),
          .ce(ce),
          .x_data(x_data[lane*CW+:CW]),
          .mul_c(mul_c),
          .mul_s(mul_s),
          .neg_c(neg_c),
          .neg_s(neg_s),
          .y_data(rot_data[lane*CW+:CW])
      );
    end
  endgenerate

  // descriptors follow the data through the rotation and both butterfly stages
  reg [TAG_W-1:0] tag_q[0:STAGE_A+1];
  wire [TAG_W-1:0] tag_a = tag_q[STAGE_A-1];
  wire [TAG_W-1:0] tag_a_out = tag_q[STAGE_A];
  wire [TAG_W-1:0] tag_b = tag_q[STAGE_A+1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < STAGE_A + 2; i = i + 1) begin
        tag_q[i] <= {TAG_W{1'b0}};
      end
    end else if (ce) begin
      tag_q[0] <= x_tag;
      for (i = 1; i < STAGE_A + 2; i = i + 1) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  // stage A pairs lanes 0 and 2, 1 and 3
  wire [RW-1:0] z_re[0:3];
  wire [RW-1:0] z_im[0:3];
  reg [RW-1:0] a_raw_re[0:3];
  reg [RW-1:0] a_raw_im[0:3];
  wire [DW-1:0] u_re[0:3];
  wire [DW-1:0] u_im[0:3];
  reg [DW-1:0] u_re_q[0:3];
  reg [DW-1:0] u_im_q[0:3];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_ext
      assign z_re[lane] = {rot_data[lane*CW+DW-1], rot_data[lane*CW+:DW]};
      assign z_im[lane] = {rot_data[lane*CW+CW-1], rot_data[lane*CW+DW+:DW]};
    end
  endgenerate

  always @(posedge clk) begin
    if (ce) begin
      a_raw_re[0] <= z_re[0] + z_re[2];
      a_raw_im[0] <= z_im[0] + z_im[2];
      a_raw_re[1] <= z_re[1] + z_re[3];
      a_raw_im[1] <= z_im[1] + z_im[3];
      a_raw_re[2] <= z_re[0] - z_re[2];
      a_raw_im[2] <= z_im[0] - z_im[2];
      a_raw_re[3] <= z_re[1] - z_re[3];
      a_raw_im[3] <= z_im[1] - z_im[3];
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_round_a
      kg_fft_round u_round_re (
          .raw(a_raw_re[lane]),
          .scale(tag_a[SCALE_A_BIT]),
          .result(u_re[lane])
      );

      kg_fft_round u_round_im (
          .raw(a_raw_im[lane]),
          .scale(tag_a[SCALE_A_BIT]),
          .result(u_im[lane])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (ce) begin
      for (i = 0; i < 4; i = i + 1) begin
        u_re_q[i] <= u_re[i];
        u_im_q[i] <= u_im[i];
      end
    end
  end

  // stage B pairs lanes 0 and 1, 2 and 3, with lane 3 rotated by -j or +j
  wire [RW-1:0] p_re[0:3];
  wire [RW-1:0] p_im[0:3];
  wire rot_inverse = tag_a_out[INVERSE_BIT];
  wire [RW-1:0] w_re = rot_inverse ? -p_im[3] : p_im[3];
  wire [RW-1:0] w_im = rot_inverse ? p_re[3] : -p_re[3];
  reg [RW-1:0] b_raw_re[0:3];
  reg [RW-1:0] b_raw_im[0:3];
  wire [DW-1:0] v_re[0:3];
  wire [DW-1:0] v_im[0:3];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_ext_b
      assign p_re[lane] = {u_re_q[lane][DW-1], u_re_q[lane]};
      assign p_im[lane] = {u_im_q[lane][DW-1], u_im_q[lane]};
    end
  endgenerate

  always @(posedge clk) begin
    if (ce) begin
      b_raw_re[0] <= p_re[0] + p_re[1];
      b_raw_im[0] <= p_im[0] + p_im[1];
      b_raw_re[1] <= p_re[0] - p_re[1];
      b_raw_im[1] <= p_im[0] - p_im[1];
      b_raw_re[2] <= p_re[2] + w_re;
      b_raw_im[2] <= p_im[2] + w_im;
      b_raw_re[3] <= p_re[2] - w_re;
      b_raw_im[3] <= p_im[2] - w_im;
    end
  end

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_round_b
      kg_fft_round u_round_re (
          .raw(b_raw_re[lane]),
          .scale(tag_b[SCALE_B_BIT]),
          .result(v_re[lane])
      );

      kg_fft_round u_round_im (
          .raw(b_raw_im[lane]),
          .scale(tag_b[SCALE_B_BIT]),
          .result(v_im[lane])
      );
    end
  endgenerate

  // output index, bit-reversed 4p + k, shifted down for the small size
  wire [POS_W-1:0] out_pos = tag_b[POS_W-1:0];
  wire [LOG2_MAX-1:0] index_large[0:3];
  wire [LOG2_MAX-1:0] index_next[0:3];
  wire [POS_W-1:0] last_pos = tag_b[SIZE_BIT] ? LAST_LARGE[POS_W-1:0] : LAST_SMALL[POS_W-1:0];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_index
      localparam [1:0] LANE_BITS = lane;
      assign index_large[lane] = {LANE_BITS[0], LANE_BITS[1], reverse_pos(out_pos)};
      assign index_next[lane] = tag_b[SIZE_BIT] ? index_large[lane] :
          index_large[lane] >> SMALL_SHIFT;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last  <= 1'b0;
    end else begin
      out_valid <= ce && tag_b[LIVE_BIT];
      out_first <= ce && tag_b[LIVE_BIT] && (out_pos == {POS_W{1'b0}});
      out_last  <= ce && tag_b[LIVE_BIT] && (out_pos == last_pos);
    end
  end

  always @(posedge clk) begin
    if (ce) begin
      for (i = 0; i < 4; i = i + 1) begin
        out_data[i*CW+:CW] <= {v_im[i], v_re[i]};
        out_index[i*LOG2_MAX+:LOG2_MAX] <= index_next[i];
      end
      out_exp <= count_ones(tag_b[SCHED_LSB+:LOG2_MAX]);
    end
  end

endmodule
