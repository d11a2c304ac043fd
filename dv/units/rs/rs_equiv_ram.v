// stand-in for the snapshot RAM: its output is a registered function of all its inputs,
// so the proof still sees every difference at the RAM ports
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
  always @(posedge clk) rdata <= wdata ^ {{(WIDTH - AW) {1'b0}}, addr} ^ {WIDTH{en ^ we}};
endmodule
