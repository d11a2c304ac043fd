module kg_cg_acq_gen (
    clk,
    rst_n,
    gen_start,
    gen_code_id,
    gen_rate,
    gen_phase,
    gen_valid,
    gen_ready,
    gen_chips,
    gen_last,
    gen_period,
    desc_rd_en,
    desc_rd_id,
    desc_rd_data,
    mem_req,
    mem_addr,
    mem_ack,
    mem_data
);

  `include "kg_defs.vh"

  localparam integer STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_FETCH = 3'd1;
  localparam [STATE_W-1:0] STATE_DECODE = 3'd2;
  localparam [STATE_W-1:0] STATE_CLAMP = 3'd3;
  localparam [STATE_W-1:0] STATE_SETUP = 3'd4;
  localparam [STATE_W-1:0] STATE_FILL = 3'd5;
  localparam [STATE_W-1:0] STATE_RUN = 3'd6;

  localparam integer PERIOD_W = 14;
  localparam integer POS_W = 28;
  localparam integer WORDS_W = 9;
  localparam integer BANK_AW = 8;
  localparam integer LFSR_W = 16;
  localparam integer OVERLAY_W = 20;
  localparam integer OVERLAY_LEN_W = 5;
  localparam [15:0] PERIOD_MAX = 16'd10230;

  input wire clk;
  input wire rst_n;
  input wire gen_start;
  input wire [KG_CODE_ID_W-1:0] gen_code_id;
  input wire gen_rate;
  input wire [KG_CPH_W-1:0] gen_phase;
  output wire gen_valid;
  input wire gen_ready;
  output wire [KG_FFT_LANES-1:0] gen_chips;
  output wire gen_last;
  output wire [KG_CODE_PERIOD_W-1:0] gen_period;
  output wire desc_rd_en;
  output reg [KG_CODE_ID_W-1:0] desc_rd_id;
  input wire [KG_DESC_W-1:0] desc_rd_data;
  output wire mem_req;
  output wire [KG_CODEMEM_AW-1:0] mem_addr;
  input wire mem_ack;
  input wire [KG_CODEMEM_WORD_W-1:0] mem_data;

  reg [STATE_W-1:0] state_q;
  reg rate_q;
  reg [KG_CPH_W-1:0] phase_q;

  // descriptor fields, copied at the start
  reg kind_q;
  reg boc_q;
  reg [3:0] g1_length_q;
  reg [3:0] g2_length_q;
  reg [15:0] period_raw_q;
  reg [LFSR_W-1:0] g1_taps_q;
  reg [LFSR_W-1:0] g2_taps_q;
  reg [LFSR_W-1:0] g1_short_q;
  reg [LFSR_W-1:0] g2_short_q;
  reg [LFSR_W-1:0] g1_init_q;
  reg [LFSR_W-1:0] g2_init_q;
  reg [LFSR_W-1:0] g1_mask_q;
  reg [LFSR_W-1:0] g2_mask_q;
  reg [PERIOD_W-1:0] first_chip_q;
  reg [OVERLAY_W-1:0] overlay_q;
  reg [OVERLAY_LEN_W-1:0] overlay_length_q;

  // derived values
  reg [PERIOD_W-1:0] period_q;
  reg [POS_W-1:0] modulus_q;
  reg [WORDS_W-1:0] words_q;
  reg [POS_W-1:0] start_position_q;

  wire fill_done;
  wire clear = gen_start;

  assign desc_rd_en = (state_q == STATE_FETCH);
  assign gen_period = {{(KG_CODE_PERIOD_W - PERIOD_W) {1'b0}}, period_q};

  wire [15:0] whole_chips = phase_q[KG_CPH_W-1:KG_CPH_FRAC_W];
  wire [PERIOD_W-1:0] start_chip = (whole_chips >= {2'b00, period_q}) ? {PERIOD_W{1'b0}} :
      whole_chips[PERIOD_W-1:0];
  wire [PERIOD_W-1:0] period_less_one = period_q - 1'b1;

  // next state; it starts from the present state, so the select has no undefined default
  reg [STATE_W-1:0] state_next;

  always @(*) begin
    state_next = state_q;
    case (state_q)
      STATE_FETCH: state_next = STATE_DECODE;
      STATE_DECODE: state_next = STATE_CLAMP;
      STATE_CLAMP: state_next = STATE_SETUP;
      STATE_SETUP: state_next = STATE_FILL;
      STATE_FILL: begin
        if (fill_done) begin
          state_next = STATE_RUN;
        end
      end
      default: state_next = state_q;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
      desc_rd_id <= {KG_CODE_ID_W{1'b0}};
      rate_q <= 1'b0;
      phase_q <= {KG_CPH_W{1'b0}};
    end else if (gen_start) begin
      state_q <= STATE_FETCH;
      desc_rd_id <= gen_code_id;
      rate_q <= gen_rate;
      phase_q <= gen_phase;
    end else begin
      state_q <= state_next;
    end
  end

  always @(posedge clk) begin
    if (state_q == STATE_DECODE) begin
      kind_q <= desc_rd_data[0];
      boc_q <= desc_rd_data[1];
      g1_length_q <= desc_rd_data[7:4];
      g2_length_q <= desc_rd_data[11:8];
      period_raw_q <= desc_rd_data[31:16];
      g1_taps_q <= desc_rd_data[47:32];
      g1_short_q <= desc_rd_data[63:48];
      g2_taps_q <= desc_rd_data[79:64];
      g2_short_q <= desc_rd_data[95:80];
      g1_init_q <= desc_rd_data[111:96];
      g2_init_q <= desc_rd_data[127:112];
      g1_mask_q <= desc_rd_data[143:128];
      g2_mask_q <= desc_rd_data[159:144];
      first_chip_q <= desc_rd_data[173:160];
      overlay_q <= desc_rd_data[211:192];
      overlay_length_q <= desc_rd_data[216:212];
    end
    if (state_q == STATE_CLAMP) begin
      if (period_raw_q == 16'd0) begin
        period_q <= {{(PERIOD_W - 1) {1'b0}}, 1'b1};
      end else if (period_raw_q > PERIOD_MAX) begin
        period_q <= PERIOD_MAX[PERIOD_W-1:0];
      end else begin
        period_q <= period_raw_q[PERIOD_W-1:0];
      end
    end
    if (state_q == STATE_SETUP) begin
      modulus_q <= rate_q ? {period_q, 14'd0} : {2'b00, period_q, 12'd0};
      words_q <= period_less_one[PERIOD_W-1:5] + 9'd2;
      start_position_q <= rate_q ? {start_chip, phase_q[KG_CPH_FRAC_W-1-:14]} :
          {2'b00, start_chip, phase_q[KG_CPH_FRAC_W-1-:12]};
    end
  end

  // chip buffer, even and odd words in two banks
  wire buf_wr_en;
  wire [WORDS_W-1:0] buf_wr_addr;
  wire [KG_CODEMEM_WORD_W-1:0] buf_wr_data;
  wire buf_rd_en;
  wire [BANK_AW-1:0] buf_rd_addr_even;
  wire [BANK_AW-1:0] buf_rd_addr_odd;
  wire [KG_CODEMEM_WORD_W-1:0] buf_rd_data_even;
  wire [KG_CODEMEM_WORD_W-1:0] buf_rd_data_odd;

  kg_cg_fill u_fill (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .start(state_q == STATE_SETUP),
      .kind(kind_q),
      .period(period_q),
      .words(words_q),
      .g1_length(g1_length_q),
      .g2_length(g2_length_q),
      .g1_taps(g1_taps_q),
      .g2_taps(g2_taps_q),
      .g1_short(g1_short_q),
      .g2_short(g2_short_q),
      .g1_init(g1_init_q),
      .g2_init(g2_init_q),
      .g1_mask(g1_mask_q),
      .g2_mask(g2_mask_q),
      .first_chip(first_chip_q),
      .mem_req(mem_req),
      .mem_addr(mem_addr),
      .mem_ack(mem_ack),
      .mem_data(mem_data),
      .wr_en(buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(buf_wr_data),
      .done(fill_done)
  );

  kg_lib_ram_1r1w #(
      .WIDTH(KG_CODEMEM_WORD_W),
      .DEPTH(256),
      .AW(BANK_AW)
  ) u_bank_even (
      .clk(clk),
      .wr_en(buf_wr_en & ~buf_wr_addr[0]),
      .wr_addr(buf_wr_addr[WORDS_W-1:1]),
      .wr_data(buf_wr_data),
      .rd_en(buf_rd_en),
      .rd_addr(buf_rd_addr_even),
      .rd_data(buf_rd_data_even)
  );

  kg_lib_ram_1r1w #(
      .WIDTH(KG_CODEMEM_WORD_W),
      .DEPTH(256),
      .AW(BANK_AW)
  ) u_bank_odd (
      .clk(clk),
      .wr_en(buf_wr_en & buf_wr_addr[0]),
      .wr_addr(buf_wr_addr[WORDS_W-1:1]),
      .wr_data(buf_wr_data),
      .rd_en(buf_rd_en),
      .rd_addr(buf_rd_addr_odd),
      .rd_data(buf_rd_data_odd)
  );

  kg_cg_stream u_stream (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .start(fill_done && (state_q == STATE_FILL)),
      .rate(rate_q),
      .period(period_q),
      .modulus(modulus_q),
      .start_position(start_position_q),
      .boc(boc_q),
      .overlay(overlay_q),
      .overlay_length(overlay_length_q),
      .rd_en(buf_rd_en),
      .rd_addr_even(buf_rd_addr_even),
      .rd_addr_odd(buf_rd_addr_odd),
      .rd_data_even(buf_rd_data_even),
      .rd_data_odd(buf_rd_data_odd),
      .gen_valid(gen_valid),
      .gen_ready(gen_ready),
      .gen_chips(gen_chips),
      .gen_last(gen_last)
  );

endmodule
