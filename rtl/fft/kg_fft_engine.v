module kg_fft_engine (
    clk,
    rst_n,
    in_valid,
    in_first,
    in_size,
    in_inverse,
    in_sched,
    in_data,
    flush,
    out_valid,
    out_first,
    out_last,
    out_data,
    out_index,
    out_exp,
    busy
);

  `include "kg_defs.vh"

  parameter integer LOG2_MAX = 14;

  localparam integer LANE_STAGES = LOG2_MAX - 2;
  localparam integer POS_W = LOG2_MAX - 2;
  localparam integer TICK_W = LOG2_MAX + 1;
  localparam integer DESC_W = LOG2_MAX + 2;
  localparam integer ENTRY_W = TICK_W + DESC_W;
  localparam integer TAG_W = POS_W + DESC_W + 1;
  localparam integer RING_N = 8;
  localparam integer PTR_W = 4;
  localparam integer LANES = KG_FFT_LANES;
  localparam integer CW = 2 * KG_FFT_DW;
  localparam integer SMALL_STAGES = 12;
  localparam integer LAST_LARGE = (1 << POS_W) - 1;
  localparam integer LAST_SMALL = 1023;
  localparam integer TWIDDLE_LATENCY = 5;
  localparam integer COMBINE_LATENCY = 9;

  // ticks from the engine input register to the input of lane stage s
  function integer stage_offset;
    input integer count;
    integer j;
    begin
      stage_offset = 0;
      for (j = 0; j < count; j = j + 1) begin
        stage_offset = stage_offset + (1 << (LANE_STAGES - 1 - j)) + 2;
        if ((j % 2 == 1) && ((4 << (LANE_STAGES - 1 - j)) >= 16)) begin
          stage_offset = stage_offset + TWIDDLE_LATENCY;
        end
      end
    end
  endfunction

  localparam integer LATENCY = stage_offset(LANE_STAGES) + COMBINE_LATENCY;
  localparam integer DRAIN_W = $clog2(LATENCY + 1);

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire in_first;
  input wire in_size;
  input wire in_inverse;
  input wire [KG_FFT_SCHED_W-1:0] in_sched;
  input wire [LANES*CW-1:0] in_data;
  input wire flush;
  output wire out_valid;
  output wire out_first;
  output wire out_last;
  output wire [LANES*CW-1:0] out_data;
  output wire [LANES*LOG2_MAX-1:0] out_index;
  output wire [KG_FFT_EXP_W-1:0] out_exp;
  output wire busy;

  // port registers
  reg in_valid_q;
  reg in_first_q;
  reg in_size_q;
  reg in_inverse_q;
  reg [KG_FFT_SCHED_W-1:0] in_sched_q;
  reg [LANES*CW-1:0] in_data_q;
  reg flush_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_first_q <= 1'b0;
      in_size_q <= 1'b0;
      in_inverse_q <= 1'b0;
      in_sched_q <= {KG_FFT_SCHED_W{1'b0}};
      flush_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid;
      in_first_q <= in_first;
      in_size_q <= in_size;
      in_inverse_q <= in_inverse;
      in_sched_q <= in_sched;
      flush_q <= flush;
    end
  end

  always @(posedge clk) begin
    in_data_q <= in_data;
  end

  // descriptor of a new transform, schedule bits placed on the physical stages
  wire new_size;
  wire [LOG2_MAX-1:0] new_sched;

  generate
    if (LOG2_MAX > SMALL_STAGES) begin : g_sizes
      assign new_size = in_size_q;
      assign new_sched = in_size_q ? in_sched_q[LOG2_MAX-1:0] :
          {in_sched_q[SMALL_STAGES-1:0], {(LOG2_MAX - SMALL_STAGES) {1'b0}}};
    end else begin : g_one_size
      wire [KG_FFT_SCHED_W-LOG2_MAX:0] unused_size = {
        in_size_q, in_sched_q[KG_FFT_SCHED_W-1:LOG2_MAX]
      };
      assign new_size  = 1'b0;
      assign new_sched = in_sched_q[LOG2_MAX-1:0];
    end
  endgenerate

  wire [DESC_W-1:0] new_desc = {new_sched, in_inverse_q, new_size};

  // input beats, zero fill and drain
  reg open;
  reg fill;
  reg [POS_W-1:0] in_pos;
  reg [DESC_W-1:0] in_desc;
  reg [DRAIN_W-1:0] drain_left;
  reg [TICK_W-1:0] tick_count;
  reg [RING_N*ENTRY_W-1:0] ring;
  reg [PTR_W-1:0] ring_wr_ptr;

  wire start = in_valid_q && in_first_q && !open;
  wire take = in_valid_q && !fill && (open || in_first_q);
  wire occupied = take || fill;
  wire drain = !open && (drain_left != {DRAIN_W{1'b0}});
  wire [POS_W-1:0] beat_pos = start ? {POS_W{1'b0}} : in_pos;
  wire [DESC_W-1:0] beat_desc = start ? new_desc : in_desc;
  wire [POS_W-1:0] beat_last = beat_desc[0] ? LAST_LARGE[POS_W-1:0] : LAST_SMALL[POS_W-1:0];
  wire last_beat = beat_pos == beat_last;

  // state of the next cycle
  wire open_next = occupied ? !last_beat : open;
  wire fill_next = (occupied && last_beat) ? 1'b0 : (fill || (flush_q && (open || start)));
  wire drain_left_next_zero = occupied ? 1'b0 : (drain_left == {{(DRAIN_W - 1) {1'b0}}, drain});

  // the tick of the next cycle, from the port inputs and the next state
  wire take_next = in_valid && !fill_next && (open_next || in_first);
  wire ce_next = take_next || fill_next || (!open_next && !drain_left_next_zero);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open <= 1'b0;
      fill <= 1'b0;
      in_pos <= {POS_W{1'b0}};
      in_desc <= {DESC_W{1'b0}};
      drain_left <= {DRAIN_W{1'b0}};
    end else begin
      open <= open_next;
      fill <= fill_next;
      if (occupied) begin
        in_pos <= last_beat ? {POS_W{1'b0}} : beat_pos + 1'b1;
        in_desc <= beat_desc;
        drain_left <= LATENCY[DRAIN_W-1:0];
      end else if (drain) begin
        drain_left <= drain_left - 1'b1;
      end
    end
  end

  // Every stage gets its own copy of the tick enable, loaded a cycle ahead from the next state
  // so that it equals occupied || drain in every cycle. The copies are kept apart because
  // synthesis would otherwise join them into one register that drives every stage.
  (* keep *)reg ce;
  (* keep *)reg combine_ce;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce <= 1'b0;
      combine_ce <= 1'b0;
    end else begin
      ce <= ce_next;
      combine_ce <= ce_next;
    end
  end

  // transform descriptors by start tick, read by the stage sequencers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= {TICK_W{1'b0}};
      ring <= {(RING_N * ENTRY_W) {1'b0}};
      ring_wr_ptr <= {PTR_W{1'b0}};
    end else if (ce) begin
      tick_count <= tick_count + 1'b1;
      if (start) begin
        ring[ring_wr_ptr[PTR_W-2:0]*ENTRY_W+:ENTRY_W] <= {new_desc, tick_count};
        ring_wr_ptr <= ring_wr_ptr + 1'b1;
      end
    end
  end

  // engine input register
  reg [LANES*CW-1:0] x0_data;
  reg [TAG_W-1:0] x0_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x0_tag <= {TAG_W{1'b0}};
    end else if (ce) begin
      x0_tag <= {occupied, beat_desc, beat_pos};
    end
  end

  always @(posedge clk) begin
    if (ce) begin
      x0_data <= take ? in_data_q : {(LANES * CW) {1'b0}};
    end
  end

  // lane stages and twiddles
  wire [LANES*CW-1:0] stage_data[0:LANE_STAGES];
  wire [TAG_W-1:0] stage_tag[0:LANE_STAGES];

  assign stage_data[0] = x0_data;
  assign stage_tag[0]  = x0_tag;

  genvar stage;
  generate
    for (stage = 0; stage < LANE_STAGES; stage = stage + 1) begin : g_stage
      localparam integer SPAN = 1 << (LANE_STAGES - 1 - stage);
      wire [LANES*CW-1:0] sdf_data;
      wire [TAG_W-1:0] sdf_tag;
      (* keep *) reg sdf_ce;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sdf_ce <= 1'b0;
        end else begin
          sdf_ce <= ce_next;
        end
      end

      kg_fft_sdf #(
          .LOG2_MAX(LOG2_MAX),
          .STAGE(stage),
          .OFFSET(stage_offset(stage))
      ) u_sdf (
          .clk(clk),
          .rst_n(rst_n),
          .ce(sdf_ce),
          .ring(ring),
          .ring_wr_ptr(ring_wr_ptr),
          .x_data(stage_data[stage]),
          .x_tag(stage_tag[stage]),
          .y_data(sdf_data),
          .y_tag(sdf_tag)
      );

      if ((stage % 2 == 1) && (4 * SPAN >= 16)) begin : g_twiddle
        (* keep *) reg twiddle_ce;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            twiddle_ce <= 1'b0;
          end else begin
            twiddle_ce <= ce_next;
          end
        end

        kg_fft_twiddle #(
            .LOG2_MAX(LOG2_MAX),
            .OFFSET(stage_offset(stage) + SPAN + 2),
            .BLOCK(4 * SPAN)
        ) u_twiddle (
            .clk(clk),
            .rst_n(rst_n),
            .ce(twiddle_ce),
            .ring(ring),
            .ring_wr_ptr(ring_wr_ptr),
            .x_data(sdf_data),
            .x_tag(sdf_tag),
            .y_data(stage_data[stage+1]),
            .y_tag(stage_tag[stage+1])
        );
      end else begin : g_direct
        assign stage_data[stage+1] = sdf_data;
        assign stage_tag[stage+1]  = sdf_tag;
      end
    end
  endgenerate

  // combine twiddles, cross-lane butterflies and output
  kg_fft_combine #(
      .LOG2_MAX(LOG2_MAX),
      .OFFSET  (stage_offset(LANE_STAGES))
  ) u_combine (
      .clk(clk),
      .rst_n(rst_n),
      .ce(combine_ce),
      .ring(ring),
      .ring_wr_ptr(ring_wr_ptr),
      .x_data(stage_data[LANE_STAGES]),
      .x_tag(stage_tag[LANE_STAGES]),
      .out_valid(out_valid),
      .out_first(out_first),
      .out_last(out_last),
      .out_data(out_data),
      .out_index(out_index),
      .out_exp(out_exp)
  );

  assign busy = (in_valid_q && in_first_q) || open || (drain_left != {DRAIN_W{1'b0}}) || out_valid;

endmodule
