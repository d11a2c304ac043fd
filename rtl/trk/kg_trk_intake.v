module kg_trk_intake (
    clk,
    rst_n,
    ph,
    dump_valid,
    dump_ready,
    dump_rec,
    start_valid,
    start_chan,
    chan_gen,
    tracking,
    fresh,
    fll_mode,
    phase_lock,
    code_lock,
    bit_sync,
    cn0_valid,
    valid_b,
    chan_b,
    valid_c,
    chan_c,
    valid_d,
    chan_d,
    valid_e,
    chan_e,
    valid_f,
    chan_f,
    state_rd_data,
    cfg_rd_data,
    stale_event,
    valid_a,
    chan_a,
    gen_a,
    count_a,
    band_a,
    state_a,
    cfg_a,
    lock_a,
    shift_a,
    scale_a,
    bin_a,
    vec_issue,
    vec_op,
    vec_x,
    vec_y
);

  `include "kg_defs.vh"
  `include "kg_trk_defs.vh"

  parameter integer NCH = 64;

  localparam integer CW = (NCH > 1) ? $clog2(NCH) : 1;

  input wire clk;
  input wire rst_n;
  input wire [3:0] ph;
  input wire dump_valid;
  output wire dump_ready;
  input wire [KG_REC_W-1:0] dump_rec;
  input wire start_valid;
  input wire [KG_CH_W-1:0] start_chan;
  input wire [NCH*KG_CHGEN_W-1:0] chan_gen;
  input wire [NCH-1:0] tracking;
  input wire [NCH-1:0] fresh;
  input wire [NCH-1:0] fll_mode;
  input wire [NCH-1:0] phase_lock;
  input wire [NCH-1:0] code_lock;
  input wire [NCH-1:0] bit_sync;
  input wire [NCH-1:0] cn0_valid;
  input wire valid_b;
  input wire [KG_CH_W-1:0] chan_b;
  input wire valid_c;
  input wire [KG_CH_W-1:0] chan_c;
  input wire valid_d;
  input wire [KG_CH_W-1:0] chan_d;
  input wire valid_e;
  input wire [KG_CH_W-1:0] chan_e;
  input wire valid_f;
  input wire [KG_CH_W-1:0] chan_f;
  input wire [TRK_ST_W-1:0] state_rd_data;
  input wire [TRK_CFG_W-1:0] cfg_rd_data;
  output reg stale_event;
  output reg valid_a;
  output reg [KG_CH_W-1:0] chan_a;
  output reg [KG_CHGEN_W-1:0] gen_a;
  output reg [31:0] count_a;
  output reg [1:0] band_a;
  output reg [TRK_ST_W-1:0] state_a;
  output reg [TRK_CFG_W-1:0] cfg_a;
  output reg [4:0] lock_a;
  output reg [TRK_SHIFT_W-1:0] shift_a;
  output reg [TRK_SREF_W-1:0] scale_a;
  output reg [4:0] bin_a;
  output reg vec_issue;
  output reg [1:0] vec_op;
  output reg signed [31:0] vec_x;
  output reg signed [31:0] vec_y;

  // k mod 20 from the residues mod 4 and mod 5, as 16 is 1 mod 5
  function [4:0] bin_of_count;
    input [31:0] count;
    reg [6:0] nibble_sum;
    reg [4:0] folded;
    reg [4:0] mod5;
    reg [6:0] combined;
    integer n;
    begin
      nibble_sum = 7'd0;
      for (n = 0; n < 8; n = n + 1) begin
        nibble_sum = nibble_sum + {3'd0, count[4*n+:4]};
      end
      folded = {2'd0, nibble_sum[6:4]} + {1'b0, nibble_sum[3:0]};
      if (folded >= 5'd20) begin
        mod5 = folded - 5'd20;
      end else if (folded >= 5'd15) begin
        mod5 = folded - 5'd15;
      end else if (folded >= 5'd10) begin
        mod5 = folded - 5'd10;
      end else if (folded >= 5'd5) begin
        mod5 = folded - 5'd5;
      end else begin
        mod5 = folded;
      end
      combined = {3'd0, count[1:0], 2'd0} + {5'd0, count[1:0]} + {mod5[2:0], 4'd0};
      if (combined >= 7'd60) begin
        combined = combined - 7'd60;
      end else if (combined >= 7'd40) begin
        combined = combined - 7'd40;
      end else if (combined >= 7'd20) begin
        combined = combined - 7'd20;
      end
      bin_of_count = combined[4:0];
    end
  endfunction

  // take the dump
  wire [31:0] dump_word0 = dump_rec[31:0];
  wire [KG_CH_W-1:0] dump_chan = dump_word0[13:8];
  wire [KG_CHGEN_W-1:0] dump_gen = dump_word0[23:16];
  wire [CW-1:0] dump_index = dump_chan[CW-1:0];
  wire [CW-1:0] a_index = chan_a[CW-1:0];

  reg [31:0] tap_a[0:5];

  wire in_flight = (valid_a && (chan_a == dump_chan)) || (valid_b && (chan_b == dump_chan)) ||
      (valid_c && (chan_c == dump_chan)) || (valid_d && (chan_d == dump_chan)) ||
      (valid_e && (chan_e == dump_chan)) || (valid_f && (chan_f == dump_chan));

  assign dump_ready = (ph == TRK_PH_LAST) && !in_flight;
  wire dump_take = dump_valid && dump_ready;
  wire dump_stale = (dump_gen != chan_gen[dump_index*KG_CHGEN_W+:KG_CHGEN_W]) ||
      !tracking[dump_index] || (start_valid && (start_chan == dump_chan));

  // block shift from the largest early, prompt or late word
  reg [31:0] magnitude_or;
  reg [4:0] magnitude_msb;
  integer t;
  always @(*) begin
    magnitude_or = 32'd0;
    for (t = 0; t < 6; t = t + 1) begin
      magnitude_or = magnitude_or | (tap_a[t] ^ {32{tap_a[t][31]}});
    end
    magnitude_msb = 5'd0;
    for (t = 0; t < 32; t = t + 1) begin
      if (magnitude_or[t]) begin
        magnitude_msb = t[4:0];
      end
    end
  end
  wire [4:0] block_shift = (magnitude_msb > 5'd20) ? magnitude_msb - 5'd20 : 5'd0;

  // moment scale, msb - 18 limited to -15: the c/n0 sums of weak dumps keep their resolution
  // where the block shift stops at zero, with two bits of headroom over the first dump
  wire [TRK_SREF_W-1:0] moment_scale = (magnitude_msb < 5'd3) ? 5'b10001 : magnitude_msb - 5'd18;

  // start state: carrier accumulator at the starting rate, all else zero
  wire [TRK_ST_W-1:0] start_state = {
    {(TRK_ST_W - 64) {1'b0}}, cfg_rd_data[TRK_CFG_CARR_RATE+:32], 32'd0
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a     <= 1'b0;
      chan_a      <= {KG_CH_W{1'b0}};
      stale_event <= 1'b0;
    end else begin
      stale_event <= dump_take && dump_stale;
      if (ph == TRK_PH_LAST) begin
        valid_a <= dump_take && !dump_stale;
        chan_a  <= dump_chan;
      end
    end
  end

  always @(posedge clk) begin
    if (dump_take) begin
      gen_a    <= dump_gen;
      count_a  <= dump_rec[63:32];
      tap_a[0] <= dump_rec[KG_TAP_E*64+128+:32];
      tap_a[1] <= dump_rec[KG_TAP_E*64+160+:32];
      tap_a[2] <= dump_rec[KG_TAP_P*64+128+:32];
      tap_a[3] <= dump_rec[KG_TAP_P*64+160+:32];
      tap_a[4] <= dump_rec[KG_TAP_L*64+128+:32];
      tap_a[5] <= dump_rec[KG_TAP_L*64+160+:32];
    end
    if (ph == 4'd0) begin
      shift_a <= block_shift[TRK_SHIFT_W-1:0];
      scale_a <= moment_scale;
      bin_a   <= bin_of_count(count_a);
    end
    if (ph == 4'd1) begin
      state_a <= fresh[a_index] ? start_state : state_rd_data;
      cfg_a <= cfg_rd_data;
      band_a <= cfg_rd_data[TRK_CFG_BAND+:2];
      lock_a <= {
        cn0_valid[a_index],
        bit_sync[a_index],
        fll_mode[a_index],
        phase_lock[a_index],
        code_lock[a_index]
      };
    end
  end

  // operands normalized a cycle ahead of their vectoring, so that the shift and the negation
  // at the cordic input fall in different cycles
  reg signed [31:0] vec_x_next;
  reg signed [31:0] vec_y_next;
  always @(*) begin
    vec_x_next = $signed(tap_a[2]) >>> shift_a;
    vec_y_next = $signed(tap_a[3]) >>> shift_a;
    case (ph)
      TRK_PH_VEC_P: begin
        vec_x_next = $signed(tap_a[0]) >>> shift_a;
        vec_y_next = $signed(tap_a[1]) >>> shift_a;
      end
      TRK_PH_VEC_E: begin
        vec_x_next = $signed(tap_a[4]) >>> shift_a;
        vec_y_next = $signed(tap_a[5]) >>> shift_a;
      end
      default: ;
    endcase
  end

  always @(posedge clk) begin
    vec_x <= vec_x_next;
    vec_y <= vec_y_next;
  end

  // three vectorings in stage a
  always @(*) begin
    vec_issue = valid_a;
    vec_op = TRK_OP_VEC_P;
    case (ph)
      TRK_PH_VEC_E: vec_op = TRK_OP_VEC_E;
      TRK_PH_VEC_L: vec_op = TRK_OP_VEC_L;
      TRK_PH_VEC_P: ;
      default: vec_issue = 1'b0;
    endcase
  end

  wire unused_inputs = ^{dump_chan, chan_a, start_chan, dump_rec[511:384], dump_rec[191:64]};

endmodule
