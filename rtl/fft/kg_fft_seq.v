module kg_fft_seq (
    clk,
    rst_n,
    ce,
    ring,
    ring_wr_ptr,
    tag
);

  parameter integer LOG2_MAX = 14;
  parameter integer OFFSET = 1;

  localparam integer POS_W = LOG2_MAX - 2;
  localparam integer TICK_W = LOG2_MAX + 1;
  localparam integer DESC_W = LOG2_MAX + 2;
  localparam integer ENTRY_W = TICK_W + DESC_W;
  localparam integer TAG_W = POS_W + DESC_W + 1;
  localparam integer RING_N = 8;
  localparam integer PTR_W = 4;
  localparam integer TICK_START = (1 << TICK_W) - OFFSET;
  localparam integer LAST_LARGE = (1 << POS_W) - 1;
  localparam integer LAST_SMALL = 1023;

  input wire clk;
  input wire rst_n;
  input wire ce;
  input wire [RING_N*ENTRY_W-1:0] ring;
  input wire [PTR_W-1:0] ring_wr_ptr;
  output wire [TAG_W-1:0] tag;

  reg [TICK_W-1:0] seq_tick;
  reg [PTR_W-1:0] seq_ptr;
  reg [POS_W-1:0] seq_pos;
  reg [DESC_W-1:0] seq_desc;
  reg seq_live;

  // next transform in the ring
  wire [ENTRY_W-1:0] seq_entry = ring[seq_ptr[PTR_W-2:0]*ENTRY_W+:ENTRY_W];
  wire seq_pending = seq_ptr != ring_wr_ptr;
  wire seq_begin = seq_pending && (seq_entry[TICK_W-1:0] == seq_tick);
  wire [POS_W-1:0] seq_last = seq_desc[0] ? LAST_LARGE[POS_W-1:0] : LAST_SMALL[POS_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_tick <= TICK_START[TICK_W-1:0];
      seq_ptr  <= {PTR_W{1'b0}};
      seq_pos  <= {POS_W{1'b0}};
      seq_desc <= {DESC_W{1'b0}};
      seq_live <= 1'b0;
    end else if (ce) begin
      seq_tick <= seq_tick + 1'b1;
      if (seq_begin) begin
        seq_ptr  <= seq_ptr + 1'b1;
        seq_pos  <= {POS_W{1'b0}};
        seq_desc <= seq_entry[ENTRY_W-1:TICK_W];
        seq_live <= 1'b1;
      end else begin
        seq_pos  <= seq_pos + 1'b1;
        seq_live <= seq_live && (seq_pos != seq_last);
      end
    end
  end

  assign tag = {seq_live, seq_desc, seq_pos};

endmodule
