module kg_acq_chirp (
    clk,
    rst_n,
    start,
    size,
    lag,
    delay,
    coarse,
    feed_start,
    in_valid,
    in_first,
    in_re,
    in_im,
    in_chips,
    active,
    fft_in_valid,
    fft_in_first,
    fft_in_inverse,
    fft_in_sched,
    fft_in_data,
    fft_out_valid,
    fft_out_first,
    fft_out_last,
    fft_out_data,
    fft_out_index,
    done,
    flip,
    fine
);

  `include "kg_defs.vh"

  parameter integer LOG2_MAX = 14;

  localparam integer LANES = KG_FFT_LANES;
  localparam integer DW = KG_FFT_DW;
  localparam integer WIPE_W = 14;
  localparam integer Y_W = KG_CHIRP_Y_W;
  localparam integer Z_W = 27;
  localparam integer D_W = 14;
  localparam integer MS_MAX = 10;
  localparam integer LOG2_L = KG_CHIRP_LOG2_L;
  localparam integer BEATS_W = LOG2_L - 2;
  localparam integer SAMPLE_W = 2 * DW;
  localparam integer SQ_W = 15;
  localparam integer AW = 10;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_WINDOW = 4'd1;
  localparam [3:0] ST_FLIP = 4'd2;
  localparam [3:0] ST_FILTER = 4'd3;
  localparam [3:0] ST_DATA = 4'd4;
  localparam [3:0] ST_PRODUCT = 4'd5;
  localparam [3:0] ST_INVERSE = 4'd6;
  localparam [3:0] ST_PEAK = 4'd7;

  // (Q - 1)^2 mod 2^15, where the filter's chirp index starts
  localparam integer SQUARE_10MS_FULL = 639 * 639;
  localparam integer SQUARE_4MS_FULL = 255 * 255;
  localparam [SQ_W-1:0] SQUARE_10MS = SQUARE_10MS_FULL[SQ_W-1:0];
  localparam [SQ_W-1:0] SQUARE_4MS = SQUARE_4MS_FULL[SQ_W-1:0];
  localparam signed [DW-1:0] FILTER_X = KG_CHIRP_FILTER_AMPLITUDE[DW-1:0];
  localparam [LOG2_L-1:0] FILTER_SPAN = KG_CHIRP_OUTPUTS[LOG2_L-1:0] - 12'd2;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire size;
  input wire [1:0] lag;
  input wire [LOG2_MAX-1:0] delay;
  input wire [31:0] coarse;
  output reg feed_start;
  input wire in_valid;
  input wire in_first;
  input wire [LANES*WIPE_W-1:0] in_re;
  input wire [LANES*WIPE_W-1:0] in_im;
  input wire [2*LANES-1:0] in_chips;
  output wire active;
  output reg fft_in_valid;
  output reg fft_in_first;
  output reg fft_in_inverse;
  output reg [KG_FFT_SCHED_W-1:0] fft_in_sched;
  output reg [LANES*2*DW-1:0] fft_in_data;
  input wire fft_out_valid;
  input wire fft_out_first;
  input wire fft_out_last;
  input wire [LANES*2*DW-1:0] fft_out_data;
  input wire [LANES*LOG2_MAX-1:0] fft_out_index;
  output reg done;
  output wire flip;
  output wire [31:0] fine;

  integer l;

  reg [3:0] state;
  wire [9:0] count = size ? 10'd256 : 10'd640;
  wire [3:0] seg_count = size ? 4'd5 : 4'd11;

  assign active = (state != ST_IDLE);

  // decimation and the flip test
  wire front_rd_en;
  wire [AW-1:0] front_rd_addr;
  wire [2*Y_W-1:0] front_rd_data;
  wire front_done;
  wire [Y_W-1:0] y_or;
  wire [(MS_MAX+1)*2*Z_W-1:0] seg_sums;
  wire [MS_MAX*2*Y_W-1:0] alt_values;
  wire flip_done;
  wire [3:0] boundary;
  reg flip_start;
  reg [D_W-1:0] delay_q;

  kg_acq_chirp_front #(
      .LANES (LANES),
      .WIPE_W(WIPE_W),
      .Y_W   (Y_W),
      .Z_W   (Z_W),
      .MS_MAX(MS_MAX),
      .AW    (AW),
      .D_W   (D_W)
  ) u_front (
      .clk(clk),
      .rst_n(rst_n),
      .size(size),
      .lag(lag),
      .delay(delay_q),
      .in_valid(in_valid),
      .in_first(in_first),
      .in_re(in_re),
      .in_im(in_im),
      .in_chips(in_chips),
      .rd_en(front_rd_en),
      .rd_addr(front_rd_addr),
      .rd_data(front_rd_data),
      .done(front_done),
      .y_or(y_or),
      .seg_sums(seg_sums),
      .alt_values(alt_values)
  );

  kg_acq_chirp_flip #(
      .Z_W(Z_W),
      .MS_MAX(MS_MAX)
  ) u_flip (
      .clk(clk),
      .rst_n(rst_n),
      .start(flip_start),
      .seg_count(seg_count),
      .seg_sums(seg_sums),
      .done(flip_done),
      .flip(flip),
      .boundary(boundary)
  );

  // normalizing shift, 19 less the bit length of the decimated samples
  function [4:0] shift_of;
    input [Y_W-1:0] value;
    integer k;
    begin
      shift_of = 5'd19;
      for (k = 0; k < Y_W; k = k + 1) begin
        if (value[k]) begin
          shift_of = 5'd18 - k[4:0];
        end
      end
    end
  endfunction

  // chirp and sample generation, one sample a cycle
  reg [LOG2_L-1:0] sample;
  reg signed [SQ_W-1:0] chirp_index;
  reg [SQ_W-1:0] square;
  reg gen_run;
  reg gen_data;
  reg [4:0] shift;
  reg [AW-1:0] flip_sample;
  reg [2*Y_W-1:0] flip_value;
  reg product_ready;
  wire gen_last = (sample == {LOG2_L{1'b1}});
  wire [LOG2_L-1:0] filter_end = {2'b00, count} + FILTER_SPAN;
  wire [SQ_W-1:0] square_step = {chirp_index[SQ_W-2:0], 1'b1};

  reg v1;
  reg live1;
  reg data1;
  reg negate1;
  reg replace1;
  reg [31:0] angle1;
  reg v1b;
  reg live1b;
  reg data1b;
  reg negate1b;
  reg [31:0] angle1b;
  reg [2*Y_W-1:0] sample1b;
  reg v2;
  reg [31:0] angle2;
  reg signed [DW-1:0] x2;
  reg signed [DW-1:0] y2;
  wire inverse_issued;
  wire peak_done;

  assign front_rd_en   = gen_run && gen_data;
  assign front_rd_addr = sample[AW-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      feed_start <= 1'b0;
      flip_start <= 1'b0;
      done <= 1'b0;
      sample <= {LOG2_L{1'b0}};
      chirp_index <= {SQ_W{1'b0}};
      square <= {SQ_W{1'b0}};
      gen_run <= 1'b0;
      gen_data <= 1'b0;
      shift <= 5'd0;
      flip_sample <= {AW{1'b0}};
      delay_q <= {D_W{1'b0}};
    end else begin
      feed_start <= 1'b0;
      flip_start <= 1'b0;
      done <= 1'b0;
      if (gen_run) begin
        sample <= sample + 1'b1;
        chirp_index <= chirp_index + 1'b1;
        square <= square + square_step;
        if (gen_last) begin
          gen_run <= 1'b0;
        end
      end
      case (state)
        ST_IDLE: begin
          if (start) begin
            feed_start <= 1'b1;
            state <= ST_WINDOW;
            delay_q <= {{(D_W - LOG2_MAX) {1'b0}}, delay};
          end
        end
        ST_WINDOW: begin
          if (front_done) begin
            flip_start <= 1'b1;
            state <= ST_FLIP;
          end
        end
        ST_FLIP: begin
          if (flip_done) begin
            state <= ST_FILTER;
            shift <= shift_of(y_or);
            flip_sample <= {boundary - 1'b1, size ? delay_q[13:8] : delay_q[11:6]};
            gen_run <= 1'b1;
            gen_data <= 1'b0;
            sample <= {LOG2_L{1'b0}};
            chirp_index <= 15'sd1 - $signed({5'b00000, count});
            square <= size ? SQUARE_4MS : SQUARE_10MS;
          end
        end
        ST_FILTER: begin
          if (gen_run && gen_last) begin
            state <= ST_DATA;
            gen_run <= 1'b1;
            gen_data <= 1'b1;
            sample <= {LOG2_L{1'b0}};
            chirp_index <= {SQ_W{1'b0}};
            square <= {SQ_W{1'b0}};
          end
        end
        ST_DATA: begin
          if (gen_run && gen_last) begin
            state <= ST_PRODUCT;
          end
        end
        ST_PRODUCT: begin
          if (product_ready) begin
            state <= ST_INVERSE;
          end
        end
        ST_INVERSE: begin
          if (inverse_issued) begin
            state <= ST_PEAK;
          end
        end
        ST_PEAK: begin
          if (peak_done) begin
            done  <= 1'b1;
            state <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // the flipped boundary's decimated sample takes its alternate; the entries past the last
  // boundary read zero, so no boundary number selects past the end
  localparam integer ALT_ENTRIES = 16;

  wire [3:0] flip_entry = (boundary == 4'd0) ? 4'd0 : boundary - 1'b1;
  wire [ALT_ENTRIES*2*Y_W-1:0] alt_padded = {
    {((ALT_ENTRIES - MS_MAX) * 2 * Y_W) {1'b0}}, alt_values
  };

  always @(posedge clk) begin
    if (state == ST_FLIP && flip_done) begin
      flip_value <= alt_padded[flip_entry*2*Y_W+:2*Y_W];
    end
  end

  // angles: the filter chirp, or the data chirp with its offset to 1,000 Hz below the bin
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1  <= 1'b0;
      v1b <= 1'b0;
      v2  <= 1'b0;
    end else begin
      v1  <= gen_run;
      v1b <= v1;
      v2  <= v1b;
    end
  end

  always @(posedge clk) begin
    data1 <= gen_data;
    if (gen_data) begin
      live1  <= (sample < {2'b00, count});
      angle1 <= {sample[5:0], 26'd0} - {square, 17'd0};
    end else begin
      live1  <= (sample <= filter_end);
      angle1 <= {square, 17'd0};
    end
    negate1  <= flip && (sample[AW-1:0] > flip_sample) && (sample[LOG2_L-1:AW] == 2'b00);
    replace1 <= flip && (sample[AW-1:0] == flip_sample) && (sample[LOG2_L-1:AW] == 2'b00);
    live1b   <= live1;
    data1b   <= data1;
    negate1b <= negate1;
    angle1b  <= angle1;
    sample1b <= replace1 ? flip_value : front_rd_data;
    angle2   <= angle1b;
    if (!live1b) begin
      x2 <= {DW{1'b0}};
    end else if (!data1b) begin
      x2 <= FILTER_X;
    end else begin
      x2 <= scaled(sample1b[Y_W-1:0], negate1b, shift);
    end
    y2 <= (live1b && data1b) ? scaled(sample1b[2*Y_W-1:Y_W], negate1b, shift) : {DW{1'b0}};
  end

  function signed [DW-1:0] scaled;
    input signed [Y_W-1:0] value;
    input negate;
    input [4:0] amount;
    reg signed [DW-1:0] wide;
    begin
      wide = {{(DW - Y_W) {value[Y_W-1]}}, value};
      if (negate) begin
        wide = -wide;
      end
      scaled = wide <<< amount;
    end
  endfunction

  // rotation
  wire cordic_valid;
  wire [DW-1:0] cordic_x;
  wire [DW-1:0] cordic_y;

  kg_acq_chirp_cordic #(
      .DW  (DW),
      .ITER(KG_CHIRP_CORDIC_ITER)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(v2),
      .in_x(x2),
      .in_y(y2),
      .in_angle(angle2),
      .out_valid(cordic_valid),
      .out_x(cordic_x),
      .out_y(cordic_y)
  );


  // four rotated samples make a beat; the filter transform comes first, then the data
  reg [LOG2_L:0] pack_count;
  reg [SAMPLE_W-1:0] pack_hold[0:LANES-2];
  wire pack_data = pack_count[LOG2_L];
  wire [SAMPLE_W-1:0] pack_sample = {cordic_y, cordic_x};

  // inverse feed from the product spectrum
  reg [BEATS_W-1:0] inverse_beat;
  reg inverse_run;
  reg [3:1] inverse_q;
  reg inverse_first_q[1:3];

  assign inverse_issued = inverse_run && (inverse_beat == {BEATS_W{1'b1}});
  wire [  LANES*LOG2_L-1:0] product_rd_index;
  wire [LANES*SAMPLE_W-1:0] product_rd_data;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_rd_index
      assign product_rd_index[g*LOG2_L+:LOG2_L] = {inverse_beat, g[1:0]};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_count <= {(LOG2_L + 1) {1'b0}};
      inverse_beat <= {BEATS_W{1'b0}};
      inverse_run <= 1'b0;
      inverse_q <= 3'd0;
      fft_in_valid <= 1'b0;
      fft_in_first <= 1'b0;
      fft_in_inverse <= 1'b0;
      fft_in_sched <= {KG_FFT_SCHED_W{1'b0}};
    end else begin
      fft_in_valid <= 1'b0;
      if (start) begin
        pack_count <= {(LOG2_L + 1) {1'b0}};
      end else if (cordic_valid) begin
        pack_count <= pack_count + 1'b1;
        if (pack_count[1:0] == 2'd3) begin
          fft_in_valid   <= 1'b1;
          fft_in_first   <= (pack_count[LOG2_L-1:2] == {BEATS_W{1'b0}});
          fft_in_inverse <= 1'b0;
          if (!pack_data) begin
            fft_in_sched <= KG_CHIRP_SCHED_FILTER;
          end else begin
            fft_in_sched <= size ? KG_CHIRP_SCHED_DATA_4MS : KG_CHIRP_SCHED_DATA_10MS;
          end
        end
      end
      if (state == ST_PRODUCT && product_ready) begin
        inverse_run  <= 1'b1;
        inverse_beat <= {BEATS_W{1'b0}};
      end else if (inverse_run) begin
        inverse_beat <= inverse_beat + 1'b1;
        if (inverse_issued) begin
          inverse_run <= 1'b0;
        end
      end
      inverse_q <= {inverse_q[2:1], inverse_run};
      if (inverse_q[3]) begin
        fft_in_valid   <= 1'b1;
        fft_in_first   <= inverse_first_q[3];
        fft_in_inverse <= 1'b1;
        fft_in_sched   <= size ? KG_CHIRP_SCHED_INV_4MS : KG_CHIRP_SCHED_INV_10MS;
      end
    end
  end

  always @(posedge clk) begin
    inverse_first_q[1] <= inverse_run && (inverse_beat == {BEATS_W{1'b0}});
    inverse_first_q[2] <= inverse_first_q[1];
    inverse_first_q[3] <= inverse_first_q[2];
    if (cordic_valid) begin
      for (l = 0; l < LANES - 1; l = l + 1) begin
        if (pack_count[1:0] == l[1:0]) begin
          pack_hold[l] <= pack_sample;
        end
      end
      if (pack_count[1:0] == 2'd3) begin
        fft_in_data <= {pack_sample, pack_hold[2], pack_hold[1], pack_hold[0]};
      end
    end
    if (inverse_q[3]) begin
      fft_in_data <= product_rd_data;
    end
  end

  // engine outputs: the filter spectrum, then the data spectrum, then the chirp outputs. They
  // are registered first, with the kind of transform and the beat number.
  reg [1:0] out_count;
  reg out_valid_r;
  reg out_last_r;
  reg [1:0] out_kind_r;
  reg [LANES*SAMPLE_W-1:0] out_data_r;
  reg [LANES*LOG2_L-1:0] out_index_r;
  wire filter_wr = out_valid_r && (out_kind_r == 2'd0);
  wire data_out = out_valid_r && (out_kind_r == 2'd1);
  wire chirp_out = out_valid_r && (out_kind_r == 2'd2);
  wire [LANES*SAMPLE_W-1:0] filter_rd_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count   <= 2'd0;
      out_valid_r <= 1'b0;
      out_last_r  <= 1'b0;
      out_kind_r  <= 2'd0;
    end else begin
      out_valid_r <= active && fft_out_valid;
      out_last_r  <= fft_out_last;
      if (start) begin
        out_count <= 2'd0;
      end else if (active && fft_out_valid) begin
        if (fft_out_first) begin
          out_count  <= out_count + 1'b1;
          out_kind_r <= out_count;
        end
      end
    end
  end

  always @(posedge clk) begin
    out_data_r <= fft_out_data;
    for (l = 0; l < LANES; l = l + 1) begin
      out_index_r[l*LOG2_L+:LOG2_L] <= fft_out_index[l*LOG2_MAX+:LOG2_L];
    end
  end

  wire unused_index = &{1'b0, fft_out_index, 1'b0};

  // the filter spectrum in engine output order, one memory per lane, each with its own copy of
  // the beat number, so that no address bit drives the tiles of all four
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_filter
      (* keep *) reg [BEATS_W-1:0] address;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          address <= {BEATS_W{1'b0}};
        end else if (active && fft_out_valid) begin
          address <= fft_out_first ? {BEATS_W{1'b0}} : address + 1'b1;
        end
      end

      kg_lib_ram_1r1w #(
          .WIDTH(SAMPLE_W),
          .DEPTH(1 << BEATS_W),
          .AW(BEATS_W)
      ) u_filter (
          .clk(clk),
          .wr_en(filter_wr),
          .wr_addr(address),
          .wr_data(out_data_r[lane*SAMPLE_W+:SAMPLE_W]),
          .rd_en(data_out),
          .rd_addr(address),
          .rd_data(filter_rd_data[lane*SAMPLE_W+:SAMPLE_W])
      );
    end
  endgenerate

  // product with the filter spectrum
  wire product_wr;
  wire [LANES*LOG2_L-1:0] product_wr_index;
  wire [LANES*SAMPLE_W-1:0] product_wr_data;
  wire product_last;

  kg_acq_chirp_mul #(
      .LOG2_L(LOG2_L)
  ) u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(data_out),
      .in_last(out_last_r),
      .in_index(out_index_r),
      .in_data(out_data_r),
      .filter_data(filter_rd_data),
      .out_valid(product_wr),
      .out_last(product_last),
      .out_index(product_wr_index),
      .out_data(product_wr_data)
  );

  // the inverse starts two cycles after the last product is written into the banks
  reg [1:0] product_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_wait  <= 2'd0;
      product_ready <= 1'b0;
    end else begin
      product_ready <= 1'b0;
      if (product_wr && product_last) begin
        product_wait <= 2'd3;
      end else if (product_wait != 2'd0) begin
        product_wait  <= product_wait - 1'b1;
        product_ready <= (product_wait == 2'd1);
      end
    end
  end

  kg_acq_bank #(
      .WIDTH(SAMPLE_W),
      .LOG2_MAX(LOG2_L)
  ) u_product (
      .clk(clk),
      .rst_n(rst_n),
      .size(1'b0),
      .wr_valid(product_wr),
      .wr_index(product_wr_index),
      .wr_data(product_wr_data),
      .rd_valid(inverse_run),
      .rd_index(product_rd_index),
      .rd_data(product_rd_data)
  );

  // peak of the chirp outputs and the fine Doppler
  wire [8:0] peak;
  wire [8:0] delta;

  kg_acq_chirp_peak u_peak (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .first_index({2'b00, count} - 1'b1),
      .coarse(coarse),
      .out_valid(chirp_out),
      .out_last(out_last_r),
      .out_data(out_data_r),
      .out_index(out_index_r),
      .done(peak_done),
      .peak(peak),
      .delta(delta),
      .fine(fine)
  );

  wire unused_peak = &{1'b0, peak, delta, 1'b0};

endmodule
