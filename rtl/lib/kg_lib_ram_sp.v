module kg_lib_ram_sp #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256,
    parameter integer AW = 8
) (
    input  wire             clk,
    input  wire             en,
    input  wire             we,
    input  wire [   AW-1:0] addr,
    input  wire [WIDTH-1:0] wdata,
    output reg  [WIDTH-1:0] rdata
);

`ifdef SYNTHESIS
  // synthesis builds arrays of up to 4,096 bits from flip-flops
  localparam integer MACRO = (WIDTH * DEPTH > 4096) ? 1 : 0;

  // one-port tiles without a write mask: 0 is 2048x39, 1 is 256x32
  localparam integer KINDS = 2;
  localparam integer MACRO_COST = 100;

  function integer tile_depth;
    input integer kind;
    tile_depth = (kind == 0) ? 2048 : 256;
  endfunction

  function integer tile_width;
    input integer kind;
    tile_width = (kind == 0) ? 39 : 32;
  endfunction

  function integer tile_area;
    input integer kind;
    tile_area = (kind == 0) ? 3354 : 344;
  endfunction

  function integer tile_count;
    input integer kind;
    tile_count = ((DEPTH + tile_depth(
        kind
    ) - 1) / tile_depth(
        kind
    )) * ((WIDTH + tile_width(
        kind
    ) - 1) / tile_width(
        kind
    ));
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
      localparam integer COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam integer ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam integer BANK_W = (ROWS > 1) ? log2_of(ROWS) : 1;
      localparam integer BUS_W = COLS * TILE_WIDTH;
      // the tile address can be wider than a shallow array's, so the address carries TILE_AW
      // more bits, all zero
      localparam integer TILE_ADDR_W = AW + TILE_AW;

      // address split: word within a tile, tile bank
      wire [TILE_ADDR_W-1:0] tile_addr = {{TILE_AW{1'b0}}, addr};
      wire [TILE_ADDR_W-1:0] bank_addr = tile_addr >> TILE_AW;
      wire [BUS_W-1:0] bus_wdata;

      if (BUS_W > WIDTH) begin : g_pad
        assign bus_wdata = {{(BUS_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign bus_wdata = wdata;
      end

      // tiles
      wire [ROWS*BUS_W-1:0] tile_rdata;
      genvar bank;
      genvar col;
      for (bank = 0; bank < ROWS; bank = bank + 1) begin : g_bank
        wire bank_en = en && (bank_addr == bank);
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (KIND == 0) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk(clk),
                .ce_in(bank_en),
                .we_in(we),
                .addr_in(tile_addr[TILE_AW-1:0]),
                .wd_in(bus_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[bank*BUS_W+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end else begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk(clk),
                .ce_in(bank_en),
                .we_in(we),
                .addr_in(tile_addr[TILE_AW-1:0]),
                .wd_in(bus_wdata[col*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out(tile_rdata[bank*BUS_W+col*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        end
      end

      // read select; a tile keeps its output through writes and idle cycles, so the data hold
      wire [BUS_W-1:0] bank_rdata;

      if (ROWS > 1) begin : g_bank_sel
        // The select spans all 2^BANK_W values of the bank register, and those past the last
        // tile read as zero. No value then selects past the end of the read bus.
        localparam integer SEL_ROWS = 1 << BANK_W;

        wire [SEL_ROWS*BUS_W-1:0] sel_rdata;
        reg [BANK_W-1:0] bank_q;

        if (SEL_ROWS > ROWS) begin : g_spare
          assign sel_rdata = {{((SEL_ROWS - ROWS) * BUS_W) {1'b0}}, tile_rdata};
        end else begin : g_full
          assign sel_rdata = tile_rdata;
        end

        always @(posedge clk) begin
          if (en && !we) begin
            bank_q <= bank_addr[BANK_W-1:0];
          end
        end

        assign bank_rdata = sel_rdata[bank_q*BUS_W+:BUS_W];
      end else begin : g_one_bank
        assign bank_rdata = tile_rdata;
      end

      always @* begin
        rdata = bank_rdata[WIDTH-1:0];
      end
`endif
    end else begin : g_flop
      // behavioural model; synthesis maps arrays over 4,096 bits to the platform macros
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata <= mem[addr];
          end
        end
      end
    end
  endgenerate

endmodule
