// The reset value of the dwell's upper energy accumulator is never observed: every cycle that
// reads energy_high follows a load that ignores its old value, so another reset value would not
// change the unit's behaviour. The input protocol assumed here is checked in simulation by
// kg_acq_dwell_checker. Without it (NO_PROTOCOL) the proof must fail, which shows that the
// assertions see the accumulator.
module kg_acq_dwell_energy_prove (
    input logic            clk,
    input logic            rst_n,
    input logic            in_valid,
    input logic [4*14-1:0] in_re,
    input logic [4*14-1:0] in_im,
    input logic [    11:0] in_side
);

  localparam integer SIDE_W = 12;

  logic done;
  logic [31:0] power;
  logic [1:0] best_lag;
  logic [31:0] energy;

  kg_acq_dwell #(
      .LANES (4),
      .WIPE_W(14),
      .SIDE_W(SIDE_W)
  ) u_dwell (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_re(in_re),
      .in_im(in_im),
      .in_side(in_side),
      .done(done),
      .power(power),
      .best_lag(best_lag),
      .energy(energy)
  );

  // a first beat since reset, and a load of the accumulator since reset
  logic started;
  logic loaded;
  logic init_done = 1'b0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      loaded  <= 1'b0;
    end else begin
      if (in_valid && in_side[SIDE_W-2]) started <= 1'b1;
      if (u_dwell.v_q[4] && u_dwell.first_q[4]) loaded <= 1'b1;
    end
  end

  // the value a load must give, independent of the accumulator's old value
  logic load_q;
  logic [23:0] load_value_q;

  always_ff @(posedge clk) begin
    load_q <= rst_n && u_dwell.v_q[4] && u_dwell.first_q[4];
    load_value_q <= 24'(u_dwell.energy_high4) + 24'(u_dwell.energy_carry4);
  end

  always_ff @(posedge clk) begin
    init_done <= 1'b1;
    if (!init_done) assume (!rst_n);
`ifndef NO_PROTOCOL
    if (rst_n && in_valid && !started) assume (in_side[SIDE_W-2]);
`endif
    if (init_done && rst_n) begin
      assert (!(u_dwell.v_q[4] && !u_dwell.first_q[4]) || loaded);
      assert (!u_dwell.last_q[5] || loaded);
      assert (!load_q || u_dwell.energy_high == load_value_q);
    end
  end

endmodule
