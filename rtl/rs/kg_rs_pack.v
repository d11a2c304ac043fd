module kg_rs_pack (
    clk,
    rst_n,
    clear,
    rate,
    in_valid,
    in_i,
    in_q,
    in_flags,
    in_clip,
    wr_en,
    wr_addr,
    wr_data,
    last_written,
    ms_flags,
    progress,
    clip_count
);

  `include "kg_defs.vh"

  localparam integer INDEX_W = 17;
  localparam integer CLIP_W = 18;
  localparam integer LANE_W = 4;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire rate;
  input wire in_valid;
  input wire [KG_CODE_W-1:0] in_i;
  input wire [KG_CODE_W-1:0] in_q;
  input wire [KG_FLAG_W-1:0] in_flags;
  input wire [1:0] in_clip;
  output reg wr_en;
  output reg [KG_SNAP_AW-1:0] wr_addr;
  output reg [KG_SNAP_WORD_W-1:0] wr_data;
  output reg last_written;
  output reg [KG_SNAP_MS_MAX*KG_FLAG_W-1:0] ms_flags;
  output wire [INDEX_W-1:0] progress;
  output reg [CLIP_W-1:0] clip_count;

  reg [INDEX_W-1:0] index_q;
  reg [KG_SNAP_WORD_W-KG_SMP_W-1:0] partial_q;

  wire full = index_q[INDEX_W-1];
  wire take = in_valid & ~full;
  wire [LANE_W-1:0] lane = index_q[LANE_W-1:0];
  wire [3:0] ms = rate ? {2'b00, index_q[15:14]} : index_q[15:12];
  wire [KG_SNAP_MS_MAX*KG_FLAG_W-1:0] ms_bits = {{(KG_SNAP_MS_MAX - 1) * KG_FLAG_W{1'b0}}, in_flags}
      << (ms * KG_FLAG_W);
  wire [KG_SMP_W-1:0] sample_byte = {in_q, in_i};

  assign progress = index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= {INDEX_W{1'b0}};
      wr_en <= 1'b0;
      last_written <= 1'b0;
      ms_flags <= {KG_SNAP_MS_MAX * KG_FLAG_W{1'b0}};
      clip_count <= {CLIP_W{1'b0}};
    end else if (clear) begin
      index_q <= {INDEX_W{1'b0}};
      wr_en <= 1'b0;
      last_written <= 1'b0;
      ms_flags <= {KG_SNAP_MS_MAX * KG_FLAG_W{1'b0}};
      clip_count <= {CLIP_W{1'b0}};
    end else begin
      wr_en <= take && (lane == {LANE_W{1'b1}});
      last_written <= take && (index_q == {1'b0, {(INDEX_W - 1) {1'b1}}});
      if (take) begin
        index_q <= index_q + 1'b1;
        ms_flags <= ms_flags | ms_bits;
        clip_count <= clip_count + {{(CLIP_W - 1) {1'b0}}, in_clip[0]} +
            {{(CLIP_W - 1) {1'b0}}, in_clip[1]};
      end
    end
  end

  // samples 0 to 14 of a word wait in the partial word, sample 15 completes it
  integer byte_lane;

  always @(posedge clk) begin
    if (take) begin
      for (byte_lane = 0; byte_lane < KG_RING_WORD_SAMPLES - 1; byte_lane = byte_lane + 1) begin
        if (lane == byte_lane[LANE_W-1:0]) begin
          partial_q[byte_lane*KG_SMP_W+:KG_SMP_W] <= sample_byte;
        end
      end
      if (lane == {LANE_W{1'b1}}) begin
        wr_addr <= index_q[INDEX_W-2:LANE_W];
        wr_data <= {sample_byte, partial_q};
      end
    end
  end

endmodule
