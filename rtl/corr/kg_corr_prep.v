module kg_corr_prep (
    clk,
    rst_n,
    take,
    take_chan,
    take_code_id,
    take_chip,
    take_phase,
    desc_free,
    desc_rd_en,
    desc_rd_id,
    desc_rd_data,
    rd_en,
    rd_chan,
    rd_sync,
    rd_state,
    pend
);

  `include "kg_defs.vh"
  `include "kg_corr_ctx.vh"

  parameter integer NCH = 64;

  localparam integer CH_AW = (NCH > 1) ? $clog2(NCH) : 1;
  localparam integer PARAM_W = KG_CODE_ID_W + CTX_CHIP_W + CTX_OVL_W;
  localparam integer PREP_W = CTX_GEN_W + 1;

  localparam integer ST_IDLE = 0;
  localparam integer ST_PARAM = 1;
  localparam integer ST_DESC = 2;
  localparam integer ST_WAIT = 3;
  localparam integer ST_JUMP = 4;
  localparam integer ST_W = 3;

  input wire clk;
  input wire rst_n;
  input wire take;
  input wire [KG_CH_W-1:0] take_chan;
  input wire [KG_CODE_ID_W-1:0] take_code_id;
  input wire [CTX_CHIP_W-1:0] take_chip;
  input wire [CTX_OVL_W-1:0] take_phase;
  input wire desc_free;
  output wire desc_rd_en;
  output wire [KG_CODE_ID_W-1:0] desc_rd_id;
  input wire [KG_DESC_W-1:0] desc_rd_data;
  input wire rd_en;
  input wire [KG_CH_W-1:0] rd_chan;
  output wire rd_sync;
  output wire [CTX_GEN_W-1:0] rd_state;
  output wire [NCH-1:0] pend;

  integer c;

  reg [ST_W-1:0] state_q;
  reg [NCH-1:0] pend_q;
  reg [CH_AW-1:0] chan_q;
  reg again_q;
  reg [1:0] wait_q;

  wire st_idle = (state_q == ST_IDLE[ST_W-1:0]);
  wire st_desc = (state_q == ST_DESC[ST_W-1:0]);
  wire st_wait = (state_q == ST_WAIT[ST_W-1:0]);
  wire st_jump = (state_q == ST_JUMP[ST_W-1:0]);

  // lowest channel waiting
  reg pick_valid;
  reg [CH_AW-1:0] pick;

  always @(*) begin
    pick_valid = 1'b0;
    pick = {CH_AW{1'b0}};
    for (c = NCH - 1; c >= 0; c = c - 1) begin
      if (pend_q[c]) begin
        pick_valid = 1'b1;
        pick = c[CH_AW-1:0];
      end
    end
  end

  // start parameters, one word per channel
  wire [PARAM_W-1:0] param_rd;

  kg_lib_ram_1r1w #(
      .WIDTH(PARAM_W),
      .DEPTH(NCH),
      .AW(CH_AW)
  ) u_param (
      .clk(clk),
      .wr_en(take),
      .wr_addr(take_chan[CH_AW-1:0]),
      .wr_data({take_phase, take_chip, take_code_id}),
      .rd_en(st_idle),
      .rd_addr(pick),
      .rd_data(param_rd)
  );

  // a start taken for the channel in work, or while its parameters are read, is prepared again
  wire take_same = take & (take_chan[CH_AW-1:0] == chan_q);
  wire jump_done;
  wire jump_sync;
  wire [CTX_GEN_W-1:0] jump_state;
  wire finish = st_jump & jump_done;

  assign desc_rd_en = st_desc & desc_free;
  assign desc_rd_id = param_rd[KG_CODE_ID_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE[ST_W-1:0];
      pend_q  <= {NCH{1'b0}};
      chan_q  <= {CH_AW{1'b0}};
      again_q <= 1'b0;
      wait_q  <= 2'd0;
    end else begin
      case (state_q)
        ST_IDLE[ST_W-1:0]: begin
          if (pick_valid) begin
            state_q <= ST_PARAM[ST_W-1:0];
            chan_q  <= pick;
          end
          again_q <= take & (take_chan[CH_AW-1:0] == pick);
        end
        ST_PARAM[ST_W-1:0]: begin
          state_q <= ST_DESC[ST_W-1:0];
        end
        ST_DESC[ST_W-1:0]: begin
          if (desc_free) begin
            state_q <= ST_WAIT[ST_W-1:0];
            wait_q  <= 2'd0;
          end
        end
        ST_WAIT[ST_W-1:0]: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == KG_DESC_RD_LAT[1:0] - 1'b1) begin
            state_q <= ST_JUMP[ST_W-1:0];
          end
        end
        ST_JUMP[ST_W-1:0]: begin
          if (jump_done) begin
            state_q <= ST_IDLE[ST_W-1:0];
          end
        end
        default: state_q <= ST_IDLE[ST_W-1:0];
      endcase

      if (~st_idle & take_same) begin
        again_q <= 1'b1;
      end
      if (finish & ~again_q & ~take_same) begin
        pend_q[chan_q] <= 1'b0;
      end
      if (take) begin
        pend_q[take_chan[CH_AW-1:0]] <= 1'b1;
      end
    end
  end

  // the engine takes the descriptor in the cycle it arrives, before another read replaces it
  wire jump_go = st_wait & (wait_q == KG_DESC_RD_LAT[1:0] - 1'b1);

  kg_corr_jump u_jump (
      .clk(clk),
      .rst_n(rst_n),
      .start(jump_go),
      .desc_data(desc_rd_data),
      .start_chip(param_rd[KG_CODE_ID_W+:CTX_CHIP_W]),
      .start_phase(param_rd[KG_CODE_ID_W+CTX_CHIP_W+:CTX_OVL_W]),
      .done(jump_done),
      .sync(jump_sync),
      .state(jump_state)
  );

  // prepared states, read with the context ram at the grant
  wire [PREP_W-1:0] prep_rd;

  kg_lib_ram_1r1w #(
      .WIDTH(PREP_W),
      .DEPTH(NCH),
      .AW(CH_AW)
  ) u_prep (
      .clk(clk),
      .wr_en(finish),
      .wr_addr(chan_q),
      .wr_data({jump_sync, jump_state}),
      .rd_en(rd_en),
      .rd_addr(rd_chan[CH_AW-1:0]),
      .rd_data(prep_rd)
  );

  assign rd_sync = prep_rd[CTX_GEN_W];
  assign rd_state = prep_rd[CTX_GEN_W-1:0];
  assign pend = pend_q;

endmodule
