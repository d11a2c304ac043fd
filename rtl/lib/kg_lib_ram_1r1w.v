module kg_lib_ram_1r1w #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer AW = 8
) (
    input  wire             clk,
    input  wire             wr_en,
    input  wire [   AW-1:0] wr_addr,
    input  wire [WIDTH-1:0] wr_data,
    input  wire             rd_en,
    input  wire [   AW-1:0] rd_addr,
    output reg  [WIDTH-1:0] rd_data
);

`ifdef SYNTHESIS
  // synthesis builds arrays of up to 4,096 bits from flip-flops
  localparam integer MACRO = (WIDTH * DEPTH > 4096) ? 1 : 0;

  // register-file tiles: 0 is 128x64, 1 is 64x64, 2 is 32x46
  localparam integer KINDS = 3;
  localparam integer MACRO_COST = 100;

  // words per macro row: a power of two, written through the bit mask
  function integer fold_of;
    input integer tile_width;
    integer fold;
    begin
      fold = 1;
      while (2 * fold * WIDTH <= tile_width) fold = 2 * fold;
      fold_of = fold;
    end
  endfunction

  function integer tile_depth;
    input integer kind;
    tile_depth = (kind == 0) ? 128 : (kind == 1) ? 64 : 32;
  endfunction

  function integer tile_width;
    input integer kind;
    tile_width = (kind == 2) ? 46 : 64;
  endfunction

  function integer tile_area;
    input integer kind;
    tile_area = (kind == 0) ? 275 : (kind == 1) ? 229 : 82;
  endfunction

  function integer tile_count;
    input integer kind;
    integer fold;
    integer rows;
    begin
      fold = fold_of(tile_width(kind));
      rows = (DEPTH + fold - 1) / fold;
      tile_count = ((rows + tile_depth(kind) - 1) / tile_depth(kind)) *
          ((fold * WIDTH + tile_width(kind) - 1) / tile_width(kind));
    end
  endfunction

  function integer best_kind;
    input integer first;
    integer kind;
    integer best;
    integer cost;
    integer best_cost;
    begin
      best = first;
      best_cost = tile_count(first) * (tile_area(first) + MACRO_COST);
      for (kind = first + 1; kind < KINDS; kind = kind + 1) begin
        cost = tile_count(kind) * (tile_area(kind) + MACRO_COST);
        if (cost < best_cost) begin
          best = kind;
          best_cost = cost;
        end
      end
      best_kind = best;
    end
  endfunction

  function integer log2_of;
    input integer value;
    integer bits;
    begin
      bits = 0;
      while ((1 << bits) < value) bits = bits + 1;
      log2_of = bits;
    end
  endfunction
`else
  localparam integer MACRO = 0;
`endif

  generate
    if (MACRO != 0) begin : g_macro
`ifdef SYNTHESIS
      localparam integer KIND = best_kind(0);
      localparam integer TILE_DEPTH = tile_depth(KIND);
      localparam integer TILE_WIDTH = tile_width(KIND);
      localparam integer TILE_AW = log2_of(TILE_DEPTH);
      localparam integer FOLD = fold_of(TILE_WIDTH);
      localparam integer FOLD_BITS = log2_of(FOLD);
      localparam integer ROW_WIDTH = FOLD * WIDTH;
      localparam integer COLS = (ROW_WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam integer ROWS = ((DEPTH + FOLD - 1) / FOLD + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam integer BANK_W = (ROWS > 1) ? log2_of(ROWS) : 1;
      localparam integer LANE_W = (FOLD > 1) ? FOLD_BITS : 1;
      localparam integer BUS_W = COLS * TILE_WIDTH;
      // the tile address can be wider than a shallow array's, so the row carries TILE_AW more
      // bits, all zero above the address
      localparam integer ROW_AW = AW + TILE_AW;

      // address split: lane within a row, row within a tile, tile bank
      wire [ROW_AW-1:0] wr_row = {{TILE_AW{1'b0}}, wr_addr} >> FOLD_BITS;
      wire [ROW_AW-1:0] rd_row = {{TILE_AW{1'b0}}, rd_addr} >> FOLD_BITS;
      wire [ROW_AW-1:0] wr_bank = wr_row >> TILE_AW;
      wire [ROW_AW-1:0] rd_bank = rd_row >> TILE_AW;
      wire [LANE_W-1:0] wr_lane;
      wire [LANE_W-1:0] rd_lane;

      if (FOLD > 1) begin : g_lane
        assign wr_lane = wr_addr[FOLD_BITS-1:0];
        assign rd_lane = rd_addr[FOLD_BITS-1:0];
      end else begin : g_no_lane
        assign wr_lane = 1'b0;
        assign rd_lane = 1'b0;
      end

      // write word and bit mask
      wire [BUS_W-1:0] wr_word;
      wire [BUS_W-1:0] wr_mask;
      genvar lane;
      for (lane = 0; lane < FOLD; lane = lane + 1) begin : g_word
        assign wr_word[lane*WIDTH+:WIDTH] = wr_data;
        assign wr_mask[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == lane}};
      end
      if (BUS_W > ROW_WIDTH) begin : g_pad
        assign wr_word[BUS_W-1:ROW_WIDTH] = {(BUS_W - ROW_WIDTH) {1'b0}};
        assign wr_mask[BUS_W-1:ROW_WIDTH] = {(BUS_W - ROW_WIDTH) {1'b0}};
      end

      // tiles
      wire [ROWS*BUS_W-1:0] tile_rd_data;
      genvar bank;
      genvar col;
      for (bank = 0; bank < ROWS; bank = bank + 1) begin : g_bank
        wire bank_wr = wr_en && (wr_bank == bank);
        wire bank_rd = rd_en && (rd_bank == bank);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (KIND == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk(clk),
                .wen_in(bank_wr),
                .waddr_in(wr_row[TILE_AW-1:0]),
                .wdata_in(wr_word[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in(wr_mask[col*TILE_WIDTH+:TILE_WIDTH]),
                .rclk(clk),
                .ren_in(bank_rd),
                .raddr_in(rd_row[TILE_AW-1:0]),
                .rdata_out(tile_rd_data[bank*BUS_W+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else if (KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk(clk),
                .wen_in(bank_wr),
                .waddr_in(wr_row[TILE_AW-1:0]),
                .wdata_in(wr_word[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in(wr_mask[col*TILE_WIDTH+:TILE_WIDTH]),
                .rclk(clk),
                .ren_in(bank_rd),
                .raddr_in(rd_row[TILE_AW-1:0]),
                .rdata_out(tile_rd_data[bank*BUS_W+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk(clk),
                .wen_in(bank_wr),
                .waddr_in(wr_row[TILE_AW-1:0]),
                .wdata_in(wr_word[col*TILE_WIDTH+:TILE_WIDTH]),
                .wmask_in(wr_mask[col*TILE_WIDTH+:TILE_WIDTH]),
                .rclk(clk),
                .ren_in(bank_rd),
                .raddr_in(rd_row[TILE_AW-1:0]),
                .rdata_out(tile_rd_data[bank*BUS_W+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end

      // read select; a tile keeps its output between reads, so the data hold as the flop array's do
      wire [BUS_W-1:0] rd_row_data;

      if (ROWS > 1) begin : g_bank_sel
        // The select spans all 2^BANK_W values of the bank register, and those past the last
        // tile read as zero. No value then selects past the end of the read bus.
        localparam integer SEL_ROWS = 1 << BANK_W;

        wire [SEL_ROWS*BUS_W-1:0] sel_rd_data;
        reg [BANK_W-1:0] rd_bank_q;

        if (SEL_ROWS > ROWS) begin : g_spare
          assign sel_rd_data = {{((SEL_ROWS - ROWS) * BUS_W) {1'b0}}, tile_rd_data};
        end else begin : g_full
          assign sel_rd_data = tile_rd_data;
        end

        always @(posedge clk) begin
          if (rd_en) begin
            rd_bank_q <= rd_bank[BANK_W-1:0];
          end
        end

        assign rd_row_data = sel_rd_data[rd_bank_q*BUS_W+:BUS_W];
      end else begin : g_one_bank
        assign rd_row_data = tile_rd_data;
      end

      // lane select over the FOLD words of a row, a power of two
      if (FOLD > 1) begin : g_lane_sel
        reg [LANE_W-1:0] rd_lane_q;

        always @(posedge clk) begin
          if (rd_en) begin
            rd_lane_q <= rd_lane;
          end
        end

        always @* begin
          rd_data = rd_row_data[rd_lane_q*WIDTH+:WIDTH];
        end
      end else begin : g_one_lane
        always @* begin
          rd_data = rd_row_data[WIDTH-1:0];
        end
      end
`endif
    end else begin : g_flop
      // behavioural model; a read of the address written in the same cycle returns the old word
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data <= mem[rd_addr];
        end
      end
    end
  endgenerate

endmodule
