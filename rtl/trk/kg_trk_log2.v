module kg_trk_log2 (
    input  wire        clk,
    input  wire [16:0] x,
    output wire [20:0] log
);

  // log2 in 16 fraction bits: exponent, mantissa and a correction at the segment middle
  function [15:0] correction;
    input [4:0] segment;
    begin
      case (segment)
        5'd0: correction = 16'd442;
        5'd1: correction = 16'd1259;
        5'd2: correction = 16'd1992;
        5'd3: correction = 16'd2646;
        5'd4: correction = 16'd3224;
        5'd5: correction = 16'd3732;
        5'd6: correction = 16'd4172;
        5'd7: correction = 16'd4549;
        5'd8: correction = 16'd4864;
        5'd9: correction = 16'd5123;
        5'd10: correction = 16'd5326;
        5'd11: correction = 16'd5477;
        5'd12: correction = 16'd5578;
        5'd13: correction = 16'd5631;
        5'd14: correction = 16'd5638;
        5'd15: correction = 16'd5602;
        5'd16: correction = 16'd5524;
        5'd17: correction = 16'd5406;
        5'd18: correction = 16'd5249;
        5'd19: correction = 16'd5054;
        5'd20: correction = 16'd4825;
        5'd21: correction = 16'd4561;
        5'd22: correction = 16'd4264;
        5'd23: correction = 16'd3935;
        5'd24: correction = 16'd3575;
        5'd25: correction = 16'd3186;
        5'd26: correction = 16'd2768;
        5'd27: correction = 16'd2323;
        5'd28: correction = 16'd1851;
        5'd29: correction = 16'd1353;
        5'd30: correction = 16'd830;
        default: correction = 16'd282;
      endcase
    end
  endfunction

  reg [4:0] exponent;
  reg [32:0] aligned;
  integer k;

  always @(*) begin
    exponent = 5'd0;
    for (k = 0; k < 17; k = k + 1) begin
      if (x[k]) begin
        exponent = k[4:0];
      end
    end
    aligned = {16'd0, x} << (5'd16 - exponent);
  end

  // exponent and mantissa, then the correction in the next cycle
  reg [ 4:0] exponent_q;
  reg [15:0] fraction_q;

  always @(posedge clk) begin
    exponent_q <= exponent;
    fraction_q <= aligned[15:0];
  end

  assign log = {exponent_q, 16'd0} + {5'd0, fraction_q} + {5'd0, correction(fraction_q[15:11])};

endmodule
