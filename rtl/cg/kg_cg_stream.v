module kg_cg_stream (
    clk,
    rst_n,
    clear,
    start,
    rate,
    period,
    modulus,
    start_position,
    boc,
    overlay,
    overlay_length,
    rd_en,
    rd_addr_even,
    rd_addr_odd,
    rd_data_even,
    rd_data_odd,
    gen_valid,
    gen_ready,
    gen_chips,
    gen_last
);

  `include "kg_defs.vh"

  localparam integer POS_W = 28;
  localparam integer PERIOD_W = 14;
  localparam integer CHIP_W = 14;
  localparam integer BANK_AW = 8;
  localparam integer OFFSET_W = 6;
  localparam integer OVERLAY_W = 20;
  localparam integer OVERLAY_LEN_W = 5;
  localparam integer BEAT_W = 12;
  localparam integer DEPTH = 8;
  localparam integer DEPTH_LOG2 = 3;
  localparam integer LANES = KG_FFT_LANES;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire rate;
  input wire [PERIOD_W-1:0] period;
  input wire [POS_W-1:0] modulus;
  input wire [POS_W-1:0] start_position;
  input wire boc;
  input wire [OVERLAY_W-1:0] overlay;
  input wire [OVERLAY_LEN_W-1:0] overlay_length;
  output wire rd_en;
  output wire [BANK_AW-1:0] rd_addr_even;
  output wire [BANK_AW-1:0] rd_addr_odd;
  input wire [KG_CODEMEM_WORD_W-1:0] rd_data_even;
  input wire [KG_CODEMEM_WORD_W-1:0] rd_data_odd;
  output wire gen_valid;
  input wire gen_ready;
  output wire [LANES-1:0] gen_chips;
  output wire gen_last;

  // code position in units of 2^-n chips, so one sample step is exactly the period
  wire [POS_W-1:0] step1 = {{(POS_W - PERIOD_W) {1'b0}}, period};
  wire [POS_W-1:0] step2 = {step1[POS_W-2:0], 1'b0};
  wire [POS_W-1:0] step3 = step1 + step2;
  wire [POS_W-1:0] step4 = {step1[POS_W-3:0], 2'b00};
  wire [BEAT_W-1:0] last_beat = rate ? 12'd4095 : 12'd1023;

  reg running_q;
  reg [POS_W-1:0] position_q;
  reg [OVERLAY_LEN_W-1:0] period_index_q;
  reg [BEAT_W-1:0] beat_q;
  reg [DEPTH_LOG2:0] occupancy_q;

  wire pop = gen_valid & gen_ready;
  wire issue = running_q && (occupancy_q < DEPTH[DEPTH_LOG2:0]);

  wire [POS_W:0] advanced = {1'b0, position_q} + {1'b0, step4};
  wire [POS_W:0] wrapped = advanced - {1'b0, modulus};
  wire wrap = ~wrapped[POS_W];
  wire [OVERLAY_LEN_W-1:0] period_index_next =
      ((overlay_length == {OVERLAY_LEN_W{1'b0}}) || (period_index_q + 1'b1 == overlay_length)) ?
      {OVERLAY_LEN_W{1'b0}} : period_index_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      position_q <= {POS_W{1'b0}};
      period_index_q <= {OVERLAY_LEN_W{1'b0}};
      beat_q <= {BEAT_W{1'b0}};
      occupancy_q <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else if (clear) begin
      running_q   <= 1'b0;
      occupancy_q <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      occupancy_q <= occupancy_q + {{DEPTH_LOG2{1'b0}}, issue} - {{DEPTH_LOG2{1'b0}}, pop};
      if (start) begin
        running_q <= 1'b1;
        position_q <= start_position;
        period_index_q <= {OVERLAY_LEN_W{1'b0}};
        beat_q <= {BEAT_W{1'b0}};
      end else if (issue) begin
        position_q <= wrap ? wrapped[POS_W-1:0] : advanced[POS_W-1:0];
        if (wrap) begin
          period_index_q <= period_index_next;
        end
        beat_q <= (beat_q == last_beat) ? {BEAT_W{1'b0}} : beat_q + 1'b1;
      end
    end
  end

  // sample positions of the beat
  reg [2:0] valid_q;
  reg [POS_W-1:0] sample_s1[0:LANES-1];
  reg overlay_now_s1;
  reg overlay_next_s1;
  reg last_s1;

  wire overlay_on = (overlay_length != {OVERLAY_LEN_W{1'b0}});

  // lengths past the overlay field read zero bits
  localparam integer OVERLAY_SPAN = 1 << OVERLAY_LEN_W;
  wire [OVERLAY_SPAN-1:0] overlay_bits = {{(OVERLAY_SPAN - OVERLAY_W) {1'b0}}, overlay};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 3'd0;
    end else if (clear) begin
      valid_q <= 3'd0;
    end else begin
      valid_q <= {valid_q[1:0], issue};
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      sample_s1[0] <= position_q;
      sample_s1[1] <= position_q + step1;
      sample_s1[2] <= position_q + step2;
      sample_s1[3] <= position_q + step3;
      overlay_now_s1 <= overlay_on & overlay_bits[period_index_q];
      overlay_next_s1 <= overlay_on & overlay_bits[period_index_next];
      last_s1 <= (beat_q == last_beat);
    end
  end

  // chip indices, period crossings and the chip buffer read
  reg [CHIP_W-1:0] chip_index_s1[0:LANES-1];
  reg [LANES-1:0] half_s1;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      chip_index_s1[lane] = rate ? sample_s1[lane][POS_W-1:14] : sample_s1[lane][POS_W-3:12];
      half_s1[lane] = rate ? sample_s1[lane][13] : sample_s1[lane][11];
    end
  end

  wire [ CHIP_W-6:0] base_word_s1 = chip_index_s1[0][CHIP_W-1:5];
  wire [BANK_AW-1:0] base_half_s1 = base_word_s1[BANK_AW:1];

  assign rd_en = valid_q[0];
  assign rd_addr_even = base_word_s1[0] ? base_half_s1 + 1'b1 : base_half_s1;
  assign rd_addr_odd = base_half_s1;

  reg [OFFSET_W-1:0] offset_s2[0:LANES-1];
  reg [LANES-1:0] crossed_s2;
  reg [LANES-1:0] half_s2;
  reg base_odd_s2;
  reg overlay_now_s2;
  reg overlay_next_s2;
  reg last_s2;

  always @(posedge clk) begin
    if (valid_q[0]) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        offset_s2[lane]  <= chip_index_s1[lane][OFFSET_W-1:0] - {base_word_s1[0], 5'd0};
        crossed_s2[lane] <= (sample_s1[lane] >= modulus);
      end
      half_s2 <= half_s1;
      base_odd_s2 <= base_word_s1[0];
      overlay_now_s2 <= overlay_now_s1;
      overlay_next_s2 <= overlay_next_s1;
      last_s2 <= last_s1;
    end
  end

  // chip select, overlay and subcarrier
  wire [2*KG_CODEMEM_WORD_W-1:0] window_s2 = base_odd_s2 ? {rd_data_even, rd_data_odd} :
      {rd_data_odd, rd_data_even};
  reg [LANES-1:0] chips_s3;
  reg last_s3;

  always @(posedge clk) begin
    if (valid_q[1]) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        chips_s3[lane] <= window_s2[offset_s2[lane]] ^
            (crossed_s2[lane] ? overlay_next_s2 : overlay_now_s2) ^ (boc & half_s2[lane]);
      end
      last_s3 <= last_s2;
    end
  end

  // output queue, sized to the beats in flight
  reg [LANES:0] fifo_q[0:DEPTH-1];
  reg [DEPTH_LOG2-1:0] write_ptr_q;
  reg [DEPTH_LOG2-1:0] read_ptr_q;
  reg [DEPTH_LOG2:0] count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {DEPTH_LOG2{1'b0}};
      read_ptr_q <= {DEPTH_LOG2{1'b0}};
      count_q <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else if (clear) begin
      write_ptr_q <= {DEPTH_LOG2{1'b0}};
      read_ptr_q <= {DEPTH_LOG2{1'b0}};
      count_q <= {(DEPTH_LOG2 + 1) {1'b0}};
    end else begin
      if (valid_q[2]) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + {{DEPTH_LOG2{1'b0}}, valid_q[2]} - {{DEPTH_LOG2{1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (valid_q[2]) begin
      fifo_q[write_ptr_q] <= {last_s3, chips_s3};
    end
  end

  wire [LANES:0] head = fifo_q[read_ptr_q];

  assign gen_valid = (count_q != {(DEPTH_LOG2 + 1) {1'b0}});
  assign gen_chips = head[LANES-1:0];
  assign gen_last  = head[LANES];

endmodule
