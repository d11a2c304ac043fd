module kg_meas_pps_queue (
    clk,
    rst_n,
    flight_valid,
    flight_rec,
    eval_valid,
    eval_reserve,
    eval_rec,
    mark_valid,
    mark_number,
    mark_index,
    entry_free,
    mark_dropped,
    used,
    time_valid,
    time_ready,
    time_rec
);

  `include "kg_defs.vh"

  localparam integer EW = KG_TIME_ENTRY_W;
  localparam integer AW = 2;
  localparam integer QW = KG_PPS_QUEUE_W;
  localparam [QW-1:0] DEPTH = KG_PPS_QUEUE[QW-1:0];
  localparam [1:0] KIND_MARK = KG_TIME_KIND_MARK[1:0];

  // entry fields, from the top
  localparam integer F_WIDTH = 0;
  localparam integer F_PERIOD = F_WIDTH + KG_PPS_WIDTH_W;
  localparam integer F_TIME = F_PERIOD + KG_PPS_PERIOD_W + KG_PPS_FRAC_W;
  localparam integer F_SEQ = F_TIME + KG_PPS_TIME_W;
  localparam integer F_WHY = F_SEQ + 32;
  localparam integer F_KIND = F_WHY + 3;

  input wire clk;
  input wire rst_n;
  input wire flight_valid;
  input wire [EW-1:0] flight_rec;
  input wire eval_valid;
  input wire eval_reserve;
  input wire [EW-1:0] eval_rec;
  input wire mark_valid;
  input wire [31:0] mark_number;
  input wire [KG_CNT_W-1:0] mark_index;
  output wire entry_free;
  output wire mark_dropped;
  output wire [QW-1:0] used;
  output wire time_valid;
  input wire time_ready;
  output wire [KG_REC_W-1:0] time_rec;

  reg [EW-1:0] entry_q[0:(1<<AW)-1];
  reg [AW-1:0] wr_ptr_q;
  reg [AW-1:0] rd_ptr_q;
  reg [QW-1:0] count_q;
  reg reserved_q;

  // a pulse handed over holds its entry until its record is made
  assign used = count_q + {{(QW - 1) {1'b0}}, reserved_q};
  assign entry_free = (used < DEPTH);

  wire eval_takes = eval_valid | eval_reserve;
  wire [QW-1:0] used_after_eval = used + {{(QW - 1) {1'b0}}, eval_takes};
  wire mark_push = mark_valid & (used_after_eval < DEPTH);
  assign mark_dropped = mark_valid & ~mark_push;

  wire [EW-1:0] mark_rec = {
    KIND_MARK, 3'd0, mark_number, mark_index, {(EW - 37 - KG_CNT_W) {1'b0}}
  };

  // up to three records a cycle, in the order flight, evaluation, mark
  wire [AW-1:0] eval_slot = wr_ptr_q + {{(AW - 1) {1'b0}}, flight_valid};
  wire [AW-1:0] mark_slot = eval_slot + {{(AW - 1) {1'b0}}, eval_valid};
  wire [QW-1:0] pushes = {{(QW - 1) {1'b0}}, flight_valid} + {{(QW - 1) {1'b0}}, eval_valid} +
      {{(QW - 1) {1'b0}}, mark_push};
  wire pop = time_valid & time_ready;

  always @(posedge clk) begin
    if (flight_valid) begin
      entry_q[wr_ptr_q] <= flight_rec;
    end
    if (eval_valid) begin
      entry_q[eval_slot] <= eval_rec;
    end
    if (mark_push) begin
      entry_q[mark_slot] <= mark_rec;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= {AW{1'b0}};
      rd_ptr_q   <= {AW{1'b0}};
      count_q    <= {QW{1'b0}};
      reserved_q <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_q + pushes[AW-1:0];
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + pushes - {{(QW - 1) {1'b0}}, pop};
      if (eval_reserve) begin
        reserved_q <= 1'b1;
      end else if (flight_valid) begin
        reserved_q <= 1'b0;
      end
    end
  end

  // the record at the head
  wire [EW-1:0] head = entry_q[rd_ptr_q];
  wire [1:0] head_kind = head[F_KIND+:2];
  wire [2:0] head_why = head[F_WHY+:3];
  wire [31:0] head_seq = head[F_SEQ+:32];
  wire [KG_PPS_TIME_W-1:0] head_time = head[F_TIME+:KG_PPS_TIME_W];
  wire [KG_PPS_PERIOD_W+KG_PPS_FRAC_W-1:0] head_period = head[F_PERIOD+:KG_PPS_PERIOD_W+KG_PPS_FRAC_W];
  wire [KG_PPS_WIDTH_W-1:0] head_width = head[F_WIDTH+:KG_PPS_WIDTH_W];

  assign time_valid = (count_q != {QW{1'b0}});
  assign time_rec = {
    {8{32'd0}},
    {{(32 - KG_PPS_WIDTH_W) {1'b0}}, head_width},
    {{(32 - KG_PPS_PERIOD_W) {1'b0}}, head_period[KG_PPS_PERIOD_W+KG_PPS_FRAC_W-1:KG_PPS_FRAC_W]},
    head_period[KG_PPS_FRAC_W-1:0],
    head_time[KG_PPS_FRAC_W-1:0],
    {{(64 - KG_CNT_W) {1'b0}}, head_time[KG_PPS_TIME_W-1:KG_PPS_FRAC_W]},
    head_seq,
    {21'd0, head_why, 2'd0, head_kind, KG_REC_TYPE_TIME[3:0]}
  };

endmodule
