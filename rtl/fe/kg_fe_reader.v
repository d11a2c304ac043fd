module kg_fe_reader (
    clk,
    rst_n,
    fe_rst_level,
    rd_data,
    rd_empty,
    rd_en,
    smp_valid,
    smp_i,
    smp_q,
    smp_gap,
    smp_count,
    marker_taken,
    marker_count,
    overlong_taken,
    count,
    band_rst,
    timeline_gen,
    timeline_break
);

  `include "kg_defs.vh"

  parameter integer GAP_W = 12;

  localparam integer ENTRY_W = GAP_W + 1;
  localparam integer HALF_W = KG_CNT_W / 2;
  localparam integer SLOT_W = 3;
  localparam integer SLOT_GAP_INT = KG_STAGE_CYCLES - 1;
  localparam [SLOT_W-1:0] SLOT_GAP = SLOT_GAP_INT[SLOT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire fe_rst_level;
  input wire [ENTRY_W-1:0] rd_data;
  input wire rd_empty;
  output wire rd_en;
  output reg smp_valid;
  output reg [KG_CODE_W-1:0] smp_i;
  output reg [KG_CODE_W-1:0] smp_q;
  output reg smp_gap;
  output reg [KG_CNT_W-1:0] smp_count;
  output reg marker_taken;
  output reg [GAP_W-1:0] marker_count;
  output wire overlong_taken;
  output wire [KG_CNT_W-1:0] count;
  output wire band_rst;
  output reg [KG_GEN_W-1:0] timeline_gen;
  output reg timeline_break;

  reg overlong_q;
  assign band_rst = fe_rst_level | overlong_q;
  assign overlong_taken = overlong_q;

  // output slots, at least eight cycles apart
  reg  [SLOT_W-1:0] slot_wait_q;
  wire              slot_open = (slot_wait_q == {SLOT_W{1'b0}}) & ~band_rst;

  // entry decode
  reg  [ GAP_W-1:0] gap_left_q;
  wire              gap_active = (gap_left_q != {GAP_W{1'b0}});
  wire              entry_marker = rd_data[ENTRY_W-1];
  wire [ GAP_W-1:0] entry_count = rd_data[GAP_W-1:0];
  wire              entry_short = (entry_count != {GAP_W{1'b0}});
  wire              take = slot_open & ~gap_active & ~rd_empty;
  wire              take_marker = take & entry_marker & entry_short;
  wire              take_overlong = take & entry_marker & ~entry_short;
  wire              emit = (slot_open & gap_active) | (take & ~take_overlong);

  assign rd_en = take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wait_q <= {SLOT_W{1'b0}};
      gap_left_q  <= {GAP_W{1'b0}};
      overlong_q  <= 1'b0;
    end else begin
      overlong_q <= take_overlong;
      if (emit) begin
        slot_wait_q <= SLOT_GAP;
      end else if (slot_wait_q != {SLOT_W{1'b0}}) begin
        slot_wait_q <= slot_wait_q - 1'b1;
      end
      if (band_rst) begin
        gap_left_q <= {GAP_W{1'b0}};
      end else if (slot_open && gap_active) begin
        gap_left_q <= gap_left_q - 1'b1;
      end else if (take_marker) begin
        gap_left_q <= entry_count - 1'b1;
      end
    end
  end

  // band sample count, committed whole one cycle after each sample
  reg [HALF_W-1:0] count_lo_q;
  reg [HALF_W-1:0] count_hi_q;
  reg [  HALF_W:0] count_inc_q;
  reg              count_pend_q;

  assign count = {count_hi_q, count_lo_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_lo_q   <= {HALF_W{1'b0}};
      count_hi_q   <= {HALF_W{1'b0}};
      count_inc_q  <= {(HALF_W + 1) {1'b0}};
      count_pend_q <= 1'b0;
    end else if (band_rst) begin
      count_lo_q   <= {HALF_W{1'b0}};
      count_hi_q   <= {HALF_W{1'b0}};
      count_pend_q <= 1'b0;
    end else begin
      count_pend_q <= emit;
      if (emit) begin
        count_inc_q <= {1'b0, count_lo_q} + 1'b1;
      end
      if (count_pend_q) begin
        count_lo_q <= count_inc_q[HALF_W-1:0];
        count_hi_q <= count_hi_q + {{(HALF_W - 1) {1'b0}}, count_inc_q[HALF_W]};
      end
    end
  end

  // sample out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smp_valid    <= 1'b0;
      smp_i        <= {KG_CODE_W{1'b0}};
      smp_q        <= {KG_CODE_W{1'b0}};
      smp_gap      <= 1'b0;
      smp_count    <= {KG_CNT_W{1'b0}};
      marker_taken <= 1'b0;
      marker_count <= {GAP_W{1'b0}};
    end else begin
      smp_valid    <= emit;
      marker_taken <= take_marker;
      if (take_marker) begin
        marker_count <= entry_count;
      end
      if (emit) begin
        smp_gap <= gap_active | entry_marker;
        smp_i <= (gap_active | entry_marker) ? {KG_CODE_W{1'b0}} : rd_data[KG_CODE_W-1:0];
        smp_q <= (gap_active | entry_marker) ? {KG_CODE_W{1'b0}} : rd_data[2*KG_CODE_W-1:KG_CODE_W];
        smp_count <= count;
      end
    end
  end

  // timeline generation; a front-end reset already asserted at core release is not a break
  reg band_rst_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_rst_prev_q <= 1'b1;
      timeline_break  <= 1'b0;
      timeline_gen    <= {KG_GEN_W{1'b0}};
    end else begin
      band_rst_prev_q <= band_rst;
      timeline_break  <= band_rst & ~band_rst_prev_q;
      if (band_rst && !band_rst_prev_q) begin
        timeline_gen <= timeline_gen + 1'b1;
      end
    end
  end

endmodule
