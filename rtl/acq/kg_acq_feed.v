module kg_acq_feed (
    clk,
    rst_n,
    size,
    bin_count,
    last_ms,
    dwell_ms,
    increment_first,
    increment_step,
    dwell_increment,
    dwell_phase,
    code_id,
    sched_code,
    sched_fwd,
    sched_inv,
    search_start,
    dwell_start,
    chirp_start,
    fwd_written,
    code_written,
    tag_push,
    tag_data,
    gen_start,
    gen_code_id,
    gen_rate,
    gen_phase,
    gen_valid,
    gen_ready,
    gen_chips,
    snap_rd_en,
    snap_rd_addr,
    snap_rd_data,
    code_rd_valid,
    prod_rd_valid,
    prod_rd_buffer,
    code_rd_index,
    prod_rd_index,
    code_rd_data,
    prod_rd_data0,
    prod_rd_data1,
    dwell_valid,
    dwell_re,
    dwell_im,
    dwell_side,
    chirp_valid,
    chirp_first,
    chirp_chips,
    fft_in_valid,
    fft_in_first,
    fft_in_size,
    fft_in_inverse,
    fft_in_sched,
    fft_in_data
);

  `include "kg_defs.vh"

  parameter integer LOG2_MAX = 14;

  localparam integer LANES = KG_FFT_LANES;
  localparam integer DW = KG_FFT_DW;
  localparam integer SPEC_W = 16;
  localparam integer WIPE_W = 14;
  localparam integer BEAT_W = 12;
  localparam integer PAIR_W = 12;
  localparam integer SIDE_W = 12;
  localparam integer WIPE_SIDE_W = SIDE_W + 1;
  localparam integer TAG_W = 16;
  localparam integer PROD_W = 2 * SPEC_W;
  localparam integer WIPE_DELAY = 3;
  localparam integer FEED_DEPTH = 9;
  localparam [1:0] KIND_CODE = 2'd0;
  localparam [1:0] KIND_FWD = 2'd1;
  localparam [1:0] KIND_INV = 2'd2;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_RUN = 3'd1;
  localparam [2:0] ST_PICK = 3'd2;
  localparam [2:0] ST_PRIME = 3'd3;
  localparam [2:0] ST_DWELL = 3'd4;
  localparam [2:0] ST_CHIRP_PRIME = 3'd5;
  localparam [2:0] ST_CHIRP = 3'd6;
  localparam signed [DW-1:0] CODE_PLUS = 22'sd524288;
  localparam signed [DW-1:0] CODE_MINUS = -22'sd524288;

  input wire clk;
  input wire rst_n;
  input wire size;
  input wire [7:0] bin_count;
  input wire [3:0] last_ms;
  input wire [3:0] dwell_ms;
  input wire [KG_NCO_W-1:0] increment_first;
  input wire [KG_NCO_W-1:0] increment_step;
  input wire [KG_NCO_W-1:0] dwell_increment;
  input wire [KG_CPH_W-1:0] dwell_phase;
  input wire [KG_CODE_ID_W-1:0] code_id;
  input wire [KG_FFT_SCHED_W-1:0] sched_code;
  input wire [KG_FFT_SCHED_W-1:0] sched_fwd;
  input wire [KG_FFT_SCHED_W-1:0] sched_inv;
  input wire search_start;
  input wire dwell_start;
  input wire chirp_start;
  input wire [PAIR_W-1:0] fwd_written;
  input wire code_written;
  output reg tag_push;
  output reg [TAG_W-1:0] tag_data;
  output reg gen_start;
  output wire [KG_CODE_ID_W-1:0] gen_code_id;
  output wire gen_rate;
  output reg [KG_CPH_W-1:0] gen_phase;
  input wire gen_valid;
  output wire gen_ready;
  input wire [LANES-1:0] gen_chips;
  output wire snap_rd_en;
  output wire [KG_SNAP_AW-1:0] snap_rd_addr;
  input wire [KG_SNAP_WORD_W-1:0] snap_rd_data;
  output reg code_rd_valid;
  output reg prod_rd_valid;
  output reg prod_rd_buffer;
  output reg [LANES*LOG2_MAX-1:0] code_rd_index;
  output reg [LANES*LOG2_MAX-1:0] prod_rd_index;
  input wire [LANES*PROD_W-1:0] code_rd_data;
  input wire [LANES*PROD_W-1:0] prod_rd_data0;
  input wire [LANES*PROD_W-1:0] prod_rd_data1;
  output wire dwell_valid;
  output wire [LANES*WIPE_W-1:0] dwell_re;
  output wire [LANES*WIPE_W-1:0] dwell_im;
  output wire [SIDE_W-1:0] dwell_side;
  output wire chirp_valid;
  output wire chirp_first;
  output wire [2*LANES-1:0] chirp_chips;
  output reg fft_in_valid;
  output reg fft_in_first;
  output reg fft_in_size;
  output reg fft_in_inverse;
  output reg [KG_FFT_SCHED_W-1:0] fft_in_sched;
  output reg [LANES*2*DW-1:0] fft_in_data;

  reg  [         2:0] state;
  reg  [         1:0] kind;
  reg  [  BEAT_W-1:0] beat;
  reg  [  PAIR_W-1:0] fwd_count;
  reg  [  PAIR_W-1:0] inv_count;
  reg  [         7:0] fwd_bin;
  reg  [         3:0] fwd_ms;
  reg  [         7:0] inv_bin;
  reg  [         3:0] inv_ms;
  reg  [KG_NCO_W-1:0] increment;
  reg  [   LANES-1:0] code_hold;
  reg                 dwell_second;
  reg  [         3:0] chirp_ms;
  reg                 chirp_first_beat;
  wire [         3:0] chirp_last_ms;
  reg  [         1:0] gen_wait;
  wire                gen_settled;

  assign gen_settled = (gen_wait == 2'd0);

  integer              l;
  integer              s;

  wire    [BEAT_W-1:0] last_beat;
  wire                 code_take;
  wire                 issue;
  wire                 fwd_left;
  wire                 fwd_allowed;
  wire                 inv_ready;
  wire                 at_last_beat;
  wire                 dwell_take;
  wire    [PAIR_W-1:0] ahead;
  wire                 four_slots;

  // a 4,096-point job of the large build keeps four spectra, two per buffer
  assign four_slots = !size && (LOG2_MAX == 14);

  assign last_beat = size ? {BEAT_W{1'b1}} : {{(BEAT_W - 10) {1'b0}}, {10{1'b1}}};
  assign at_last_beat = (beat == last_beat);
  assign gen_code_id = code_id;
  assign gen_rate = size;
  // a beat offered before the generator has seen gen_start belongs to the old stream
  assign code_take = (state == ST_RUN) && (kind == KIND_CODE) && gen_valid && gen_settled;
  assign dwell_take = ((state == ST_PRIME) || (state == ST_DWELL) || (state == ST_CHIRP_PRIME) ||
                       (state == ST_CHIRP)) && gen_valid && gen_settled;
  assign gen_ready = (((state == ST_RUN) && (kind == KIND_CODE)) || (state == ST_PRIME) ||
                      (state == ST_DWELL) || (state == ST_CHIRP_PRIME) || (state == ST_CHIRP)) &&
      gen_settled;

  // the chirp window is milliseconds 6 to 15 at the 4,096 rate and 0 to 3 at the 16,384 rate
  assign chirp_last_ms = size ? 4'd3 : 4'd15;
  assign issue = (state == ST_RUN) && ((kind != KIND_CODE) || (gen_valid && gen_settled));
  assign ahead = fwd_count - inv_count;
  assign fwd_left = (fwd_bin != bin_count);
  assign fwd_allowed = fwd_left && (ahead <= (four_slots ? 3 : 1));
  assign inv_ready = code_written && (fwd_written > inv_count);

  // transform sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      kind <= KIND_CODE;
      beat <= {BEAT_W{1'b0}};
      fwd_count <= {PAIR_W{1'b0}};
      inv_count <= {PAIR_W{1'b0}};
      fwd_bin <= 8'd0;
      fwd_ms <= 4'd0;
      inv_bin <= 8'd0;
      inv_ms <= 4'd0;
      increment <= {KG_NCO_W{1'b0}};
      gen_start <= 1'b0;
      gen_phase <= {KG_CPH_W{1'b0}};
      tag_push <= 1'b0;
      tag_data <= {TAG_W{1'b0}};
      code_hold <= {LANES{1'b0}};
      dwell_second <= 1'b0;
      chirp_ms <= 4'd0;
      chirp_first_beat <= 1'b0;
      gen_wait <= 2'd0;
    end else begin
      if (gen_start) begin
        gen_wait <= 2'd2;
      end else if (gen_wait != 2'd0) begin
        gen_wait <= gen_wait - 1'b1;
      end
      gen_start <= 1'b0;
      tag_push  <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (search_start) begin
            state <= ST_RUN;
            kind <= KIND_CODE;
            beat <= {BEAT_W{1'b0}};
            fwd_count <= {PAIR_W{1'b0}};
            inv_count <= {PAIR_W{1'b0}};
            fwd_bin <= 8'd0;
            fwd_ms <= 4'd0;
            inv_bin <= 8'd0;
            inv_ms <= 4'd0;
            increment <= increment_first;
            gen_start <= 1'b1;
            gen_wait <= 2'd3;
            gen_phase <= {KG_CPH_W{1'b0}};
          end else if (dwell_start) begin
            state <= ST_PRIME;
            beat <= {BEAT_W{1'b0}};
            dwell_second <= 1'b0;
            increment <= dwell_increment;
            gen_start <= 1'b1;
            gen_wait <= 2'd3;
            gen_phase <= dwell_phase;
          end else if (chirp_start) begin
            state <= ST_CHIRP_PRIME;
            beat <= {BEAT_W{1'b0}};
            chirp_ms <= size ? 4'd0 : 4'd6;
            chirp_first_beat <= 1'b1;
            increment <= dwell_increment;
            gen_start <= 1'b1;
            gen_wait <= 2'd3;
            gen_phase <= dwell_phase;
          end
        end
        ST_RUN: begin
          if (issue) begin
            if (beat == {BEAT_W{1'b0}}) begin
              tag_push <= 1'b1;
              if (kind == KIND_FWD) begin
                tag_data <= {
                  kind,
                  fwd_count[1:0] & {four_slots, 1'b1},
                  fwd_bin,
                  fwd_ms == 4'd0,
                  fwd_ms == last_ms,
                  fwd_bin == 8'd0,
                  fwd_bin == bin_count - 1'b1
                };
              end else begin
                tag_data <= {
                  kind,
                  inv_count[1:0] & {four_slots, 1'b1},
                  inv_bin,
                  inv_ms == 4'd0,
                  inv_ms == last_ms,
                  inv_bin == 8'd0,
                  inv_bin == bin_count - 1'b1
                };
              end
            end
            beat <= beat + 1'b1;
            if (at_last_beat) begin
              beat  <= {BEAT_W{1'b0}};
              state <= ST_PICK;
              if (kind == KIND_FWD) begin
                fwd_count <= fwd_count + 1'b1;
                if (fwd_ms == last_ms) begin
                  fwd_ms <= 4'd0;
                  fwd_bin <= fwd_bin + 1'b1;
                  increment <= increment + increment_step;
                end else begin
                  fwd_ms <= fwd_ms + 1'b1;
                end
              end else if (kind == KIND_INV) begin
                inv_count <= inv_count + 1'b1;
                if (inv_ms == last_ms) begin
                  inv_ms  <= 4'd0;
                  inv_bin <= inv_bin + 1'b1;
                end else begin
                  inv_ms <= inv_ms + 1'b1;
                end
              end
            end
          end
        end
        ST_PICK: begin
          if (fwd_allowed) begin
            state <= ST_RUN;
            kind  <= KIND_FWD;
          end else if (inv_bin == bin_count) begin
            state <= ST_IDLE;
          end else if (inv_ready) begin
            state <= ST_RUN;
            kind  <= KIND_INV;
          end
        end
        ST_PRIME: begin
          if (dwell_take) begin
            code_hold <= gen_chips;
            state <= ST_DWELL;
          end
        end
        ST_DWELL: begin
          if (dwell_take) begin
            code_hold <= gen_chips;
            beat <= beat + 1'b1;
            if (at_last_beat) begin
              beat <= {BEAT_W{1'b0}};
              dwell_second <= 1'b1;
              if (dwell_second) begin
                state <= ST_IDLE;
              end
            end
          end
        end
        ST_CHIRP_PRIME: begin
          if (dwell_take) begin
            code_hold <= gen_chips;
            state <= ST_CHIRP;
          end
        end
        ST_CHIRP: begin
          if (dwell_take) begin
            code_hold <= gen_chips;
            chirp_first_beat <= 1'b0;
            beat <= beat + 1'b1;
            if (at_last_beat) begin
              beat <= {BEAT_W{1'b0}};
              chirp_ms <= chirp_ms + 1'b1;
              if (chirp_ms == chirp_last_ms) begin
                state <= ST_IDLE;
              end
            end
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // wipe-off for forward transforms and the dwell
  wire                    wipe_valid;
  wire                    wipe_first;
  wire [             3:0] wipe_ms;
  wire [ WIPE_SIDE_W-1:0] wipe_side;
  wire                    wipe_out_valid;
  wire [LANES*WIPE_W-1:0] wipe_re;
  wire [LANES*WIPE_W-1:0] wipe_im;
  wire [ WIPE_SIDE_W-1:0] wipe_out_side;

  // the chirp window keeps one carrier phase, restarted at its first beat only
  assign wipe_valid = (issue && kind == KIND_FWD) ||
      (((state == ST_DWELL) || (state == ST_CHIRP)) && dwell_take);
  assign wipe_first = (state == ST_CHIRP) ? chirp_first_beat : (beat == {BEAT_W{1'b0}});
  assign wipe_ms = (state == ST_CHIRP) ? chirp_ms :
      (state == ST_DWELL) ? (dwell_ms + {3'd0, dwell_second}) : fwd_ms;
  assign wipe_side = {
    state == ST_CHIRP,
    state == ST_DWELL,
    beat == {BEAT_W{1'b0}},
    at_last_beat,
    (state == ST_CHIRP) ? chirp_first_beat : dwell_second,
    gen_chips,
    code_hold
  };

  // the wipe-off starts three cycles late, as the inverse feed reads two RAM stages more
  reg [   WIPE_DELAY:1] wipe_valid_d;
  reg [   WIPE_DELAY:1] wipe_first_d;
  reg [     BEAT_W-1:0] wipe_beat_d     [1:WIPE_DELAY];
  reg [            3:0] wipe_ms_d       [1:WIPE_DELAY];
  reg [WIPE_SIDE_W-1:0] wipe_side_d     [1:WIPE_DELAY];
  reg [   KG_NCO_W-1:0] wipe_increment_d[1:WIPE_DELAY];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wipe_valid_d <= {WIPE_DELAY{1'b0}};
    end else begin
      wipe_valid_d <= {wipe_valid_d[WIPE_DELAY-1:1], wipe_valid};
    end
  end

  always @(posedge clk) begin
    wipe_first_d <= {wipe_first_d[WIPE_DELAY-1:1], wipe_first};
    wipe_beat_d[1] <= beat;
    wipe_ms_d[1] <= wipe_ms;
    wipe_side_d[1] <= wipe_side;
    wipe_increment_d[1] <= increment;
    for (s = 2; s <= WIPE_DELAY; s = s + 1) begin
      wipe_beat_d[s] <= wipe_beat_d[s-1];
      wipe_ms_d[s] <= wipe_ms_d[s-1];
      wipe_side_d[s] <= wipe_side_d[s-1];
      wipe_increment_d[s] <= wipe_increment_d[s-1];
    end
  end

  kg_acq_wipe #(
      .SIDE_W(WIPE_SIDE_W)
  ) u_wipe (
      .clk(clk),
      .rst_n(rst_n),
      .size(size),
      .beat_valid(wipe_valid_d[WIPE_DELAY]),
      .beat_first(wipe_first_d[WIPE_DELAY]),
      .beat_index(wipe_beat_d[WIPE_DELAY]),
      .beat_ms(wipe_ms_d[WIPE_DELAY]),
      .beat_side(wipe_side_d[WIPE_DELAY]),
      .increment(wipe_increment_d[WIPE_DELAY]),
      .snap_rd_en(snap_rd_en),
      .snap_rd_addr(snap_rd_addr),
      .snap_rd_data(snap_rd_data),
      .out_valid(wipe_out_valid),
      .out_re(wipe_re),
      .out_im(wipe_im),
      .out_side(wipe_out_side)
  );

  assign dwell_valid = wipe_out_valid && wipe_out_side[SIDE_W-1];
  assign dwell_re = wipe_re;
  assign dwell_im = wipe_im;
  assign dwell_side = wipe_out_side[SIDE_W-1:0];
  assign chirp_valid = wipe_out_valid && wipe_out_side[SIDE_W];
  assign chirp_first = wipe_out_side[SIDE_W-4];
  assign chirp_chips = wipe_out_side[2*LANES-1:0];

  // code and inverse feeds, as long as the delayed wipe-off
  reg  [FEED_DEPTH:1] code_valid_q;
  reg  [   LANES-1:0] code_chips_q [1:FEED_DEPTH];
  reg  [FEED_DEPTH:1] inv_valid_q;
  reg  [FEED_DEPTH:1] first_q;
  reg  [         1:0] kind_q       [1:FEED_DEPTH];
  reg  [LOG2_MAX-1:0] natural_index[   0:LANES-1];
  reg  [         2:0] buffer_q;
  wire [LOG2_MAX-1:0] slot_offset;

  // the second spectrum of a buffer sits above the 4,096 words of the first
  generate
    if (LOG2_MAX > 12) begin : g_slot_high
      assign slot_offset = {{(LOG2_MAX - 13) {1'b0}}, four_slots && inv_count[1], 12'd0};
    end else begin : g_slot_none
      assign slot_offset = {LOG2_MAX{1'b0}};
    end
  endgenerate
  always @(*) begin
    for (l = 0; l < LANES; l = l + 1) begin
      natural_index[l] = {beat[LOG2_MAX-3:0], l[1:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_valid_q <= {FEED_DEPTH{1'b0}};
      inv_valid_q <= {FEED_DEPTH{1'b0}};
      first_q <= {FEED_DEPTH{1'b0}};
      code_rd_valid <= 1'b0;
      prod_rd_valid <= 1'b0;
      prod_rd_buffer <= 1'b0;
      buffer_q <= 3'd0;
    end else begin
      buffer_q <= {buffer_q[1:0], prod_rd_buffer};
      code_valid_q <= {code_valid_q[FEED_DEPTH-1:1], code_take};
      inv_valid_q <= {inv_valid_q[FEED_DEPTH-1:1], issue && (kind == KIND_INV)};
      first_q <= {first_q[FEED_DEPTH-1:1], issue && wipe_first};
      code_rd_valid <= issue && (kind == KIND_INV);
      prod_rd_valid <= issue && (kind == KIND_INV);
      if (issue && (kind == KIND_INV)) begin
        prod_rd_buffer <= inv_count[0];
      end
    end
  end

  always @(posedge clk) begin
    code_chips_q[1] <= gen_chips;
    kind_q[1] <= kind;
    for (s = 2; s <= FEED_DEPTH; s = s + 1) begin
      code_chips_q[s] <= code_chips_q[s-1];
      kind_q[s] <= kind_q[s-1];
    end
    for (l = 0; l < LANES; l = l + 1) begin
      code_rd_index[l*LOG2_MAX+:LOG2_MAX] <= natural_index[l];
      prod_rd_index[l*LOG2_MAX+:LOG2_MAX] <= natural_index[l] | slot_offset;
    end
  end

  // conjugate code spectrum times forward spectrum, five stages behind the RAM read data
  wire [LANES*DW-1:0] inv_re;
  wire [LANES*DW-1:0] inv_im;

  kg_acq_spec_mul u_spec_mul (
      .clk(clk),
      .code_rd_data(code_rd_data),
      .prod_rd_data0(prod_rd_data0),
      .prod_rd_data1(prod_rd_data1),
      .prod_select(buffer_q[2]),
      .out_re(inv_re),
      .out_im(inv_im)
  );

  // engine input register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fft_in_valid <= 1'b0;
      fft_in_first <= 1'b0;
      fft_in_size <= 1'b0;
      fft_in_inverse <= 1'b0;
      fft_in_sched <= {KG_FFT_SCHED_W{1'b0}};
      fft_in_data <= {LANES * 2 * DW{1'b0}};
    end else begin
      fft_in_valid <= code_valid_q[FEED_DEPTH] || inv_valid_q[FEED_DEPTH] ||
          (wipe_out_valid && !wipe_out_side[SIDE_W-1] && !wipe_out_side[SIDE_W]);
      fft_in_first <= first_q[FEED_DEPTH];
      fft_in_size <= size;
      fft_in_inverse <= (kind_q[FEED_DEPTH] == KIND_INV);
      case (kind_q[FEED_DEPTH])
        KIND_CODE: fft_in_sched <= size ? {sched_code[11:0], 2'b11} : sched_code;
        KIND_FWD:  fft_in_sched <= size ? {sched_fwd[11:0], 2'b11} : sched_fwd;
        default:   fft_in_sched <= size ? {sched_inv[11:0], 2'b11} : sched_inv;
      endcase
      for (l = 0; l < LANES; l = l + 1) begin
        if (code_valid_q[FEED_DEPTH]) begin
          fft_in_data[l*2*DW+:DW] <= code_chips_q[FEED_DEPTH][l] ? CODE_MINUS : CODE_PLUS;
          fft_in_data[l*2*DW+DW+:DW] <= {DW{1'b0}};
        end else if (inv_valid_q[FEED_DEPTH]) begin
          fft_in_data[l*2*DW+:DW] <= inv_re[l*DW+:DW];
          fft_in_data[l*2*DW+DW+:DW] <= inv_im[l*DW+:DW];
        end else begin
          fft_in_data[l*2*DW+:DW] <= {
            {(DW - WIPE_W) {wipe_re[l*WIPE_W+WIPE_W-1]}}, wipe_re[l*WIPE_W+:WIPE_W]
          };
          fft_in_data[l*2*DW+DW+:DW] <= {
            {(DW - WIPE_W) {wipe_im[l*WIPE_W+WIPE_W-1]}}, wipe_im[l*WIPE_W+:WIPE_W]
          };
        end
      end
    end
  end

endmodule
