module kg_corr_first (
    bits,
    any,
    index
);

  parameter integer W = 64;
  parameter integer INDEX_W = 6;

  localparam integer LEVELS = $clog2(W);
  localparam integer SIZE = 1 << LEVELS;

  input wire [W-1:0] bits;
  output wire any;
  output reg [INDEX_W-1:0] index;

  integer level;
  integer node;

  // lowest set bit by a tree of halves, a few gates per level rather than a chain per bit;
  // the nodes of each level overwrite those of the one below from the low end
  reg [SIZE-1:0] found;
  reg [LEVELS-1:0] where[0:SIZE-1];

  always @(*) begin
    found = {SIZE{1'b0}};
    found[W-1:0] = bits;
    for (node = 0; node < SIZE; node = node + 1) begin
      where[node] = {LEVELS{1'b0}};
    end
    for (level = 0; level < LEVELS; level = level + 1) begin
      for (node = 0; node < (SIZE >> (level + 1)); node = node + 1) begin
        where[node] = found[2*node] ? where[2*node] :
            (where[2*node+1] | ({{(LEVELS - 1) {1'b0}}, 1'b1} << level));
        found[node] = found[2*node] | found[2*node+1];
      end
    end
    index = {INDEX_W{1'b0}};
    index[LEVELS-1:0] = where[0];
  end

  assign any = found[0];

endmodule
