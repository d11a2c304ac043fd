module kg_rs_ctrl (
    clk,
    rst_n,
    band_rst,
    timeline_gen,
    band_valid,
    timeout,
    cap_start,
    cap_band,
    cap_rate,
    cap_freq,
    cap_tag,
    ld_req,
    ld_done,
    ld_err,
    sample_valid,
    sample_count,
    last_written,
    clear,
    capturing,
    loading,
    band,
    rate,
    freq,
    cap_done,
    cap_abort,
    cap_origin,
    snap_valid,
    snap_tag,
    snap_band,
    snap_rate,
    snap_gen,
    abort_cause,
    cap_done_count,
    cap_abort_count,
    load_done_count,
    load_err_count
);

  `include "kg_defs.vh"

  parameter integer NB = 2;

  localparam integer STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_CAPTURE = 2'd1;
  localparam [STATE_W-1:0] STATE_LOAD = 2'd2;

  localparam integer CAUSE_W = 3;
  localparam [CAUSE_W-1:0] CAUSE_NONE = 3'd0;
  localparam [CAUSE_W-1:0] CAUSE_BAND_RESET = 3'd1;
  localparam [CAUSE_W-1:0] CAUSE_GENERATION = 3'd2;
  localparam [CAUSE_W-1:0] CAUSE_TIMEOUT = 3'd3;
  localparam [CAUSE_W-1:0] CAUSE_NO_BAND = 3'd4;
  localparam [CAUSE_W-1:0] CAUSE_SUPERSEDED = 3'd5;

  // origin offset of each rate: whole samples, the half sample is the fraction
  localparam [31:0] ORIGIN_4K = 32'd9;
  localparam [31:0] ORIGIN_16K = 32'd2;
  localparam [KG_ORIGIN_FRAC_W-1:0] ORIGIN_FRAC = 16'h8000;

  localparam integer COUNT_W = 32;

  input wire clk;
  input wire rst_n;
  input wire [NB-1:0] band_rst;
  input wire [NB*KG_GEN_W-1:0] timeline_gen;
  input wire [NB-1:0] band_valid;
  input wire [31:0] timeout;
  input wire cap_start;
  input wire [1:0] cap_band;
  input wire cap_rate;
  input wire [KG_NCO_W-1:0] cap_freq;
  input wire [7:0] cap_tag;
  input wire ld_req;
  input wire ld_done;
  input wire ld_err;
  input wire sample_valid;
  input wire [KG_CNT_W-1:0] sample_count;
  input wire last_written;
  output wire clear;
  output wire capturing;
  output wire loading;
  output reg [1:0] band;
  output reg rate;
  output reg [KG_NCO_W-1:0] freq;
  output reg cap_done;
  output reg cap_abort;
  output wire [KG_ORIGIN_W-1:0] cap_origin;
  output reg snap_valid;
  output reg [7:0] snap_tag;
  output reg [1:0] snap_band;
  output reg snap_rate;
  output reg [KG_GEN_W-1:0] snap_gen;
  output reg [CAUSE_W-1:0] abort_cause;
  output reg [COUNT_W-1:0] cap_done_count;
  output reg [COUNT_W-1:0] cap_abort_count;
  output reg [COUNT_W-1:0] load_done_count;
  output reg [COUNT_W-1:0] load_err_count;

  reg [STATE_W-1:0] state_q;
  reg [7:0] tag_q;
  reg [KG_GEN_W-1:0] gen_q;

  assign capturing = (state_q == STATE_CAPTURE);
  assign loading = (state_q == STATE_LOAD);
  assign clear = cap_start | ld_req;

  // band status of the named band
  wire [1:0] look_band = clear ? cap_band : band;
  reg band_present;
  reg [KG_GEN_W-1:0] look_gen;
  reg look_rst;
  reg look_valid;
  integer b;

  always @(*) begin
    band_present = 1'b0;
    look_gen = {KG_GEN_W{1'b0}};
    look_rst = 1'b0;
    look_valid = 1'b0;
    for (b = 0; b < NB; b = b + 1) begin
      if (look_band == b[1:0]) begin
        band_present = 1'b1;
        look_gen = timeline_gen[b*KG_GEN_W+:KG_GEN_W];
        look_rst = band_rst[b];
        look_valid = band_valid[b];
      end
    end
  end

  // silent-band timer
  reg [31:0] silent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      silent_q <= 32'd0;
    end else if (cap_start || look_valid) begin
      silent_q <= 32'd0;
    end else if (silent_q != 32'hFFFF_FFFF) begin
      silent_q <= silent_q + 32'd1;
    end
  end

  // abort conditions, registered and acted on in the next cycle
  reg [CAUSE_W-1:0] cond_cause;
  reg [CAUSE_W-1:0] cond_q;

  always @(*) begin
    if (!band_present) begin
      cond_cause = CAUSE_NO_BAND;
    end else if (look_rst) begin
      cond_cause = CAUSE_BAND_RESET;
    end else if (!cap_start && (look_gen != gen_q)) begin
      cond_cause = CAUSE_GENERATION;
    end else if (!cap_start && (silent_q >= timeout)) begin
      cond_cause = CAUSE_TIMEOUT;
    end else begin
      cond_cause = CAUSE_NONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_q <= CAUSE_NONE;
    end else begin
      cond_q <= cond_cause;
    end
  end

  wire superseded = capturing & (cap_start | ld_req);
  wire abort_now = capturing & ~clear & (cond_q != CAUSE_NONE);
  wire done_now = capturing & ~clear & (cond_q == CAUSE_NONE) & last_written;

  // origin, computed in two steps from the first sample
  reg first_pending_q;
  reg [31:0] origin_low_q;
  reg origin_carry_q;
  reg [KG_CNT_W-33:0] origin_high_base_q;
  reg [KG_CNT_W-33:0] origin_high_q;
  reg origin_frac_q;
  reg origin_high_pending_q;

  wire [32:0] origin_low_sum = {1'b0, sample_count[31:0]} + {1'b0, rate ? ORIGIN_16K : ORIGIN_4K};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pending_q <= 1'b0;
      origin_low_q <= 32'd0;
      origin_carry_q <= 1'b0;
      origin_high_base_q <= {(KG_CNT_W - 32) {1'b0}};
      origin_high_q <= {(KG_CNT_W - 32) {1'b0}};
      origin_frac_q <= 1'b0;
      origin_high_pending_q <= 1'b0;
    end else if (clear) begin
      first_pending_q <= cap_start;
      origin_low_q <= 32'd0;
      origin_carry_q <= 1'b0;
      origin_high_base_q <= {(KG_CNT_W - 32) {1'b0}};
      origin_high_q <= {(KG_CNT_W - 32) {1'b0}};
      origin_frac_q <= 1'b0;
      origin_high_pending_q <= 1'b0;
    end else begin
      origin_high_pending_q <= 1'b0;
      if (capturing && first_pending_q && sample_valid) begin
        first_pending_q <= 1'b0;
        origin_low_q <= origin_low_sum[31:0];
        origin_carry_q <= origin_low_sum[32];
        origin_high_base_q <= sample_count[KG_CNT_W-1:32];
        origin_frac_q <= 1'b1;
        origin_high_pending_q <= 1'b1;
      end
      if (origin_high_pending_q) begin
        origin_high_q <= origin_high_base_q + {{(KG_CNT_W - 33) {1'b0}}, origin_carry_q};
      end
    end
  end

  assign cap_origin = {
    origin_high_q, origin_low_q, origin_frac_q ? ORIGIN_FRAC : {KG_ORIGIN_FRAC_W{1'b0}}
  };

  // event counts, one cycle behind their events so that the ports reach only a flag
  reg load_done_q;
  reg load_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_done_q <= 1'b0;
      load_err_q <= 1'b0;
      cap_done_count <= {COUNT_W{1'b0}};
      cap_abort_count <= {COUNT_W{1'b0}};
      load_done_count <= {COUNT_W{1'b0}};
      load_err_count <= {COUNT_W{1'b0}};
    end else begin
      load_done_q <= loading & ~clear & ld_done;
      load_err_q  <= loading & ~clear & ~ld_done & ld_err;
      if (cap_done) begin
        cap_done_count <= cap_done_count + 1'b1;
      end
      if (cap_abort) begin
        cap_abort_count <= cap_abort_count + 1'b1;
      end
      if (load_done_q) begin
        load_done_count <= load_done_count + 1'b1;
      end
      if (load_err_q) begin
        load_err_count <= load_err_count + 1'b1;
      end
    end
  end

  // capture and load sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
      band <= 2'd0;
      rate <= 1'b0;
      freq <= {KG_NCO_W{1'b0}};
      tag_q <= 8'd0;
      gen_q <= {KG_GEN_W{1'b0}};
      cap_done <= 1'b0;
      cap_abort <= 1'b0;
      abort_cause <= CAUSE_NONE;
      snap_valid <= 1'b0;
      snap_tag <= 8'd0;
      snap_band <= 2'd0;
      snap_rate <= 1'b0;
      snap_gen <= {KG_GEN_W{1'b0}};
    end else begin
      cap_done  <= 1'b0;
      cap_abort <= 1'b0;

      if (superseded) begin
        cap_abort   <= 1'b1;
        abort_cause <= CAUSE_SUPERSEDED;
      end else if (abort_now) begin
        cap_abort <= 1'b1;
        abort_cause <= cond_q;
        state_q <= STATE_IDLE;
      end else if (done_now) begin
        cap_done <= 1'b1;
        abort_cause <= CAUSE_NONE;
        state_q <= STATE_IDLE;
        snap_valid <= 1'b1;
        snap_tag <= tag_q;
        snap_band <= band;
        snap_rate <= rate;
        snap_gen <= gen_q;
      end

      if (loading && !clear) begin
        if (ld_done) begin
          state_q <= STATE_IDLE;
          snap_valid <= 1'b1;
          snap_tag <= tag_q;
          snap_band <= band;
          snap_rate <= rate;
          snap_gen <= gen_q;
        end else if (ld_err) begin
          state_q <= STATE_IDLE;
        end
      end

      if (cap_start) begin
        state_q <= STATE_CAPTURE;
      end else if (ld_req) begin
        state_q <= STATE_LOAD;
      end

      if (clear) begin
        band <= cap_band;
        rate <= cap_rate;
        freq <= cap_freq;
        tag_q <= cap_tag;
        gen_q <= look_gen;
        snap_valid <= 1'b0;
      end
    end
  end

endmodule
