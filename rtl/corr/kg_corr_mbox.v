module kg_corr_mbox (
    clk,
    rst_n,
    host_req,
    host_op,
    host_chan,
    host_band,
    host_block,
    host_timeline,
    host_payload,
    host_done,
    host_err,
    ho_valid,
    ho_chan,
    ho_gen,
    ho_gen_check,
    ho_band,
    ho_code_id,
    ho_timeline_gen,
    ho_block,
    ho_code_phase,
    ho_code_rate,
    ho_carr_phase,
    ho_carr_rate,
    ho_resp_valid,
    ho_resp_status,
    ho_config,
    ho_aiding,
    band_count,
    band_in_reset,
    band_broken,
    timeline_gen,
    ch_sched,
    ch_band,
    ch_next,
    ch_in_lane,
    ch_gen,

    sched_req,
    sched_chan,
    sched_band,
    sched_block,
    cmd_pend,
    cmd_op,
    cmd_block,
    rd_en,
    rd_chan,
    cmd_rd_data,
    upd_rd_data,
    upd_pend,
    upd_seq,
    cmd_clear,
    cmd_clear_chan,
    cmd_drop,
    cmd_drop_chan,
    upd_clear_a,
    upd_clear_a_chan,
    upd_clear_a_seq,
    upd_clear_a_force,
    upd_clear_b,
    upd_clear_b_chan,
    upd_clear_b_seq,
    upd_valid,
    upd_chan,
    upd_gen,
    upd_tag,
    upd_code_rate,
    upd_carr_rate,
    upd_stop,
    missed_ev,
    missed_chan,
    missed_mask,
    missed_count,
    prep_take,
    prep_chan,
    prep_code_id,
    prep_chip,
    prep_phase,
    desc_free,
    desc_rd_en,
    desc_rd_id,
    desc_period
);

  `include "kg_defs.vh"
  `include "kg_corr_cmd.vh"

  parameter integer NB = 2;
  parameter integer NCH = 64;

  localparam integer CH_AW = (NCH > 1) ? $clog2(NCH) : 1;

  localparam integer CNT_W = KG_CH_W + 1;
  localparam integer PERIOD_W = 16;
  localparam integer RATE_LO_W = KG_NCO_W - KG_BLK_LOG2;
  localparam integer RATE_HI_W = KG_NCO_W - 1 - RATE_LO_W;

  input wire clk;
  input wire rst_n;
  input wire host_req;
  input wire [1:0] host_op;
  input wire [KG_CH_W-1:0] host_chan;
  input wire [1:0] host_band;
  input wire [KG_BLK_W-1:0] host_block;
  input wire [KG_GEN_W-1:0] host_timeline;
  input wire [CMD_W-1:0] host_payload;
  output reg host_done;
  output reg host_err;
  input wire ho_valid;
  input wire [KG_CH_W-1:0] ho_chan;
  input wire [KG_CHGEN_W-1:0] ho_gen;
  input wire ho_gen_check;
  input wire [1:0] ho_band;
  input wire [KG_CODE_ID_W-1:0] ho_code_id;
  input wire [KG_GEN_W-1:0] ho_timeline_gen;
  input wire [KG_BLK_W-1:0] ho_block;
  input wire [KG_CPH_W-1:0] ho_code_phase;
  input wire [KG_NCO_W-1:0] ho_code_rate;
  input wire [KG_NCO_W-1:0] ho_carr_phase;
  input wire [KG_NCO_W-1:0] ho_carr_rate;
  output reg ho_resp_valid;
  output reg [KG_HO_ST_W-1:0] ho_resp_status;
  input wire [NB*32-1:0] ho_config;
  input wire [NB*32-1:0] ho_aiding;
  input wire [NB*KG_BLK_W-1:0] band_count;
  input wire [NB-1:0] band_in_reset;
  input wire [NB-1:0] band_broken;
  input wire [NB*KG_GEN_W-1:0] timeline_gen;
  input wire [NCH-1:0] ch_sched;
  input wire [NCH-1:0] ch_band;
  input wire [NCH*KG_BLK_W-1:0] ch_next;
  input wire [NCH-1:0] ch_in_lane;
  input wire [NCH*KG_CHGEN_W-1:0] ch_gen;

  output reg sched_req;
  output reg [KG_CH_W-1:0] sched_chan;
  output reg sched_band;
  output reg [KG_BLK_W-1:0] sched_block;
  output reg [NCH-1:0] cmd_pend;
  output wire [NCH*2-1:0] cmd_op;
  output wire [NCH*KG_BLK_W-1:0] cmd_block;
  input wire rd_en;
  input wire [KG_CH_W-1:0] rd_chan;
  output wire [CMD_SLOT_W-1:0] cmd_rd_data;
  output wire [UPD_W-1:0] upd_rd_data;
  output reg [NCH-1:0] upd_pend;
  output wire [NCH*SEQ_W-1:0] upd_seq;
  input wire cmd_clear;
  input wire [KG_CH_W-1:0] cmd_clear_chan;
  input wire cmd_drop;
  input wire [KG_CH_W-1:0] cmd_drop_chan;
  input wire upd_clear_a;
  input wire [KG_CH_W-1:0] upd_clear_a_chan;
  input wire [SEQ_W-1:0] upd_clear_a_seq;
  input wire upd_clear_a_force;
  input wire upd_clear_b;
  input wire [KG_CH_W-1:0] upd_clear_b_chan;
  input wire [SEQ_W-1:0] upd_clear_b_seq;
  input wire upd_valid;
  input wire [KG_CH_W-1:0] upd_chan;
  input wire [KG_CHGEN_W-1:0] upd_gen;
  input wire [KG_EPOCH_TAG_W-1:0] upd_tag;
  input wire [KG_NCO_W-1:0] upd_code_rate;
  input wire [KG_NCO_W-1:0] upd_carr_rate;
  input wire upd_stop;
  output reg missed_ev;
  output reg [KG_CH_W-1:0] missed_chan;
  output reg [NCH-1:0] missed_mask;
  output reg [CNT_W-1:0] missed_count;
  output reg prep_take;
  output reg [KG_CH_W-1:0] prep_chan;
  output reg [KG_CODE_ID_W-1:0] prep_code_id;
  output reg [15:0] prep_chip;
  output reg [4:0] prep_phase;
  input wire desc_free;
  output wire desc_rd_en;
  output reg [KG_CODE_ID_W-1:0] desc_rd_id;
  input wire [PERIOD_W-1:0] desc_period;

  integer c;

  // request holds, the handoff goes first unless the host has already waited
  reg ho_hold_q;
  reg host_hold_q;
  reg host_wait_q;
  reg [KG_CH_W-1:0] ho_chan_q;
  reg [KG_CHGEN_W-1:0] ho_gen_q;
  reg ho_gen_check_q;
  reg [1:0] ho_band_q;
  reg [KG_GEN_W-1:0] ho_timeline_q;
  reg [KG_BLK_W-1:0] ho_block_q;
  reg [CMD_W-1:0] ho_payload_q;

  // a host command waits for the code period of its descriptor, read through lane 0's port
  reg host_ready_q;
  reg host_short_q;
  reg chk_pend_q;
  reg [1:0] chk_pipe_q;
  reg [KG_CODE_ID_W-1:0] code_of_q[0:NCH-1];
  // bit 31 of the rate word is ignored
  wire [KG_NCO_W-2:0] host_rate = host_payload[CMD_CODE_RATE+:KG_NCO_W-1];
  wire [RATE_HI_W:0] host_need = {1'b0, host_rate[KG_NCO_W-2:RATE_LO_W]} +
      {{RATE_HI_W{1'b0}}, |host_rate[RATE_LO_W-1:0]};
  wire host_short = {{(PERIOD_W - RATE_HI_W - 1) {1'b0}}, host_need} > desc_period;

  assign desc_rd_en = chk_pend_q & desc_free;

  wire take_host = host_hold_q & host_ready_q & (host_wait_q | ~ho_hold_q);
  wire take_ho = ho_hold_q & ~take_host;

  // with one band every band select is band 0
  wire ho_band_b = (NB > 1) ? ho_band[0] : 1'b0;
  wire [4:0] ho_spc_e = ho_config[ho_band_b*32+16+:5];
  wire [4:0] ho_spc_v = ho_config[ho_band_b*32+24+:5];
  reg [CMD_W-1:0] ho_payload_c;

  always @(*) begin
    ho_payload_c = {CMD_W{1'b0}};
    ho_payload_c[CMD_FRAC+:KG_CPH_FRAC_W] = ho_code_phase[KG_CPH_FRAC_W-1:0];
    ho_payload_c[CMD_CHIP+:16] = ho_code_phase[KG_CPH_W-1:KG_CPH_FRAC_W];
    ho_payload_c[CMD_CODE_RATE+:KG_NCO_W] = ho_code_rate;
    ho_payload_c[CMD_CARR_PHASE+:KG_NCO_W] = ho_carr_phase;
    ho_payload_c[CMD_CARR_RATE+:KG_NCO_W] = ho_carr_rate;
    ho_payload_c[CMD_AIDING+:KG_NCO_W] = ho_aiding[ho_band_b*32+:32];
    ho_payload_c[CMD_CODE_ID+:KG_CODE_ID_W] = ho_code_id;
    ho_payload_c[CMD_SPC_E+:5] = ho_spc_e;
    ho_payload_c[CMD_SPC_V+:5] = ho_spc_v;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ho_hold_q <= 1'b0;
      host_hold_q <= 1'b0;
      host_wait_q <= 1'b0;
      ho_chan_q <= {KG_CH_W{1'b0}};
      ho_gen_q <= {KG_CHGEN_W{1'b0}};
      ho_gen_check_q <= 1'b0;
      ho_band_q <= 2'd0;
      ho_timeline_q <= {KG_GEN_W{1'b0}};
      ho_block_q <= {KG_BLK_W{1'b0}};
      ho_payload_q <= {CMD_W{1'b0}};
    end else begin
      if (take_ho) begin
        ho_hold_q <= 1'b0;
      end
      if (ho_valid) begin
        ho_hold_q <= 1'b1;
        ho_chan_q <= ho_chan;
        ho_gen_q <= ho_gen;
        ho_gen_check_q <= ho_gen_check;
        ho_band_q <= ho_band;
        ho_timeline_q <= ho_timeline_gen;
        ho_block_q <= ho_block;
        ho_payload_q <= ho_payload_c;
      end
      host_wait_q <= host_hold_q & host_ready_q & ~take_host;
      if (take_host) begin
        host_hold_q <= 1'b0;
      end
      if (host_req) begin
        host_hold_q <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ready_q <= 1'b0;
      host_short_q <= 1'b0;
      chk_pend_q   <= 1'b0;
      chk_pipe_q   <= 2'd0;
      desc_rd_id   <= {KG_CODE_ID_W{1'b0}};
    end else begin
      chk_pipe_q <= {chk_pipe_q[0], desc_rd_en};
      if (desc_rd_en) begin
        chk_pend_q <= 1'b0;
      end
      if (chk_pipe_q[1]) begin
        host_ready_q <= 1'b1;
        host_short_q <= host_short;
      end
      if (take_host) begin
        host_ready_q <= 1'b0;
      end
      if (host_req) begin
        chk_pend_q <= 1'b1;
        desc_rd_id <= (host_op != OP_RECONFIG[1:0]) ? host_payload[CMD_CODE_ID+:KG_CODE_ID_W] :
            (prep_take & (prep_chan[CH_AW-1:0] == host_chan[CH_AW-1:0])) ? prep_code_id :
            code_of_q[host_chan[CH_AW-1:0]];
      end
    end
  end

  // the command being taken
  // the command taken is registered before it is checked, for the clock
  reg t_valid;
  reg t_host;
  reg [KG_CH_W-1:0] t_chan;
  reg [1:0] t_band;
  reg [1:0] t_op;
  reg [KG_BLK_W-1:0] t_block;
  reg [KG_GEN_W-1:0] t_timeline;
  reg [CMD_W-1:0] t_payload;
  reg t_gen_check;
  reg [KG_CHGEN_W-1:0] t_gen;
  reg t_short;
  // the lookups and slot enables take a one-hot copy of t_chan, decoded before the register,
  // to keep the load of every slot off the channel bits
  reg [NCH-1:0] t_chan_hot;
  wire [KG_CH_W-1:0] take_chan = take_host ? host_chan : ho_chan_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid <= 1'b0;
      t_host <= 1'b0;
      t_chan <= {KG_CH_W{1'b0}};
      t_chan_hot <= {{(NCH - 1) {1'b0}}, 1'b1};
      t_band <= 2'd0;
      t_op <= 2'd0;
      t_block <= {KG_BLK_W{1'b0}};
      t_timeline <= {KG_GEN_W{1'b0}};
      t_payload <= {CMD_W{1'b0}};
      t_gen_check <= 1'b0;
      t_gen <= {KG_CHGEN_W{1'b0}};
      t_short <= 1'b0;
    end else begin
      t_valid <= take_host | take_ho;
      t_host <= take_host;
      t_chan <= take_chan;
      t_chan_hot <= {{(NCH - 1) {1'b0}}, 1'b1} << take_chan[CH_AW-1:0];
      t_band <= take_host ? host_band : ho_band_q;
      t_op <= take_host ? host_op : OP_START[1:0];
      t_block <= take_host ? host_block : ho_block_q;
      t_timeline <= take_host ? host_timeline : ho_timeline_q;
      t_payload <= take_host ? host_payload : ho_payload_q;
      t_gen_check <= ~take_host & ho_gen_check_q;
      t_gen <= ho_gen_q;
      t_short <= take_host & host_short_q & (host_op != OP_STOP[1:0]);
    end
  end

  wire t_is_host = t_valid & t_host;
  wire t_is_ho = t_valid & ~t_host;
  wire t_band_b = (NB > 1) ? t_band[0] : 1'b0;
  // a channel at or past NCH is refused as bad, so its low bits may index the arrays
  wire t_bad = ({1'b0, t_chan} >= NCH[KG_CH_W:0]) | ({1'b0, t_band} >= NB[2:0]) | (t_op == 2'd0);
  wire t_sched = |(ch_sched & t_chan_hot);
  wire t_pend = |(cmd_pend & t_chan_hot);
  wire t_ch_band = |(ch_band & t_chan_hot);
  wire t_in_lane = |(ch_in_lane & t_chan_hot);
  reg [KG_BLK_W-1:0] t_next;
  reg [KG_CHGEN_W-1:0] t_ch_gen;

  // channel lookups
  always @(*) begin
    t_next   = {KG_BLK_W{1'b0}};
    t_ch_gen = {KG_CHGEN_W{1'b0}};
    for (c = 0; c < NCH; c = c + 1) begin
      t_next   = t_next | ({KG_BLK_W{t_chan_hot[c]}} & ch_next[c*KG_BLK_W+:KG_BLK_W]);
      t_ch_gen = t_ch_gen | ({KG_CHGEN_W{t_chan_hot[c]}} & ch_gen[c*KG_CHGEN_W+:KG_CHGEN_W]);
    end
  end

  wire [KG_BLK_W-1:0] t_count = band_count[t_band_b*KG_BLK_W+:KG_BLK_W];
  wire t_busy = t_bad | t_pend | ((t_op == OP_START[1:0]) & t_sched & (t_ch_band != t_band_b)) |
      ((t_op == OP_RECONFIG[1:0]) & ~t_sched) | t_short;
  wire t_gen_fail = t_is_ho & t_gen_check & (t_ch_gen != t_gen);
  wire t_stale = (t_timeline != timeline_gen[t_band_b*KG_GEN_W+:KG_GEN_W]) |
      band_in_reset[t_band_b] | band_broken[t_band_b];
  wire [KG_BLK_W:0] t_block_late = {1'b0, t_block} + {{(KG_BLK_W - 2) {1'b0}}, 3'd4};
  wire t_passed = t_sched ? ((t_block < t_next) |
      ((t_block == t_next) & t_in_lane)) :
      (t_block_late <= {1'b0, t_count});
  wire t_noop = (t_op == OP_STOP[1:0]) & ~t_sched;
  wire t_refused = t_busy | t_gen_fail | (t_is_ho & t_stale);
  wire t_missed = ~t_refused & ~t_noop & (t_stale | t_passed);
  wire t_accept = t_valid & ~t_refused & ~t_noop & ~t_missed;

  // an accepted start is handed to the start preparation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prep_take <= 1'b0;
      prep_chan <= {KG_CH_W{1'b0}};
      prep_code_id <= {KG_CODE_ID_W{1'b0}};
      prep_chip <= 16'd0;
      prep_phase <= 5'd0;
    end else begin
      prep_take <= t_accept & (t_op == OP_START[1:0]);
      prep_chan <= t_chan;
      prep_code_id <= t_payload[CMD_CODE_ID+:KG_CODE_ID_W];
      prep_chip <= t_payload[CMD_CHIP+:16];
      prep_phase <= t_payload[CMD_OVL+:5];
    end
  end

  // command slots
  reg [1:0] op_q[0:NCH-1];
  reg [KG_BLK_W-1:0] block_q[0:NCH-1];
  reg [NCH-1:0] band_q;
  reg [NCH-1:0] bulk_missed;
  wire [NCH-1:0] clear_mask = cmd_clear ? {{(NCH - 1) {1'b0}}, 1'b1} << cmd_clear_chan : {NCH{1'b0}};
  wire [NCH-1:0] drop_mask = cmd_drop ? {{(NCH - 1) {1'b0}}, 1'b1} << cmd_drop_chan : {NCH{1'b0}};

  // a command whose clear arrives with the break was already taken by its restore, so it is
  // not missed as well
  always @(*) begin
    for (c = 0; c < NCH; c = c + 1) begin
      bulk_missed[c] = cmd_pend[c] & ~clear_mask[c] & band_broken[(NB>1)?band_q[c] : 1'b0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_pend <= {NCH{1'b0}};
      band_q   <= {NCH{1'b0}};
      for (c = 0; c < NCH; c = c + 1) begin
        op_q[c] <= 2'd0;
        block_q[c] <= {KG_BLK_W{1'b0}};
        code_of_q[c] <= {KG_CODE_ID_W{1'b0}};
      end
      sched_req <= 1'b0;

      sched_chan <= {KG_CH_W{1'b0}};
      sched_band <= 1'b0;
      sched_block <= {KG_BLK_W{1'b0}};
      host_done <= 1'b0;
      host_err <= 1'b0;
      ho_resp_valid <= 1'b0;
      ho_resp_status <= {KG_HO_ST_W{1'b0}};
      missed_ev <= 1'b0;
      missed_chan <= {KG_CH_W{1'b0}};
    end else begin
      cmd_pend <= cmd_pend & ~clear_mask & ~drop_mask & ~bulk_missed;
      for (c = 0; c < NCH; c = c + 1) begin
        if (t_accept & t_chan_hot[c]) begin
          cmd_pend[c] <= 1'b1;
          op_q[c] <= t_op;
          block_q[c] <= t_block;
          band_q[c] <= t_band_b;
        end
      end
      // an accepted start's code is written from the preparation's copy a cycle late, for
      // the clock; a reconfiguration checked in that cycle takes the copy itself
      if (prep_take) begin
        code_of_q[prep_chan[CH_AW-1:0]] <= prep_code_id;
      end


      sched_req <= t_accept & (t_op == OP_START[1:0]) & ~t_sched;
      sched_chan <= t_chan;
      sched_band <= t_band_b;
      sched_block <= t_block;

      host_done <= t_is_host;
      host_err <= t_is_host & t_busy;
      ho_resp_valid <= t_is_ho;
      ho_resp_status <= t_busy ? KG_HO_REFUSED_BUSY[KG_HO_ST_W-1:0] :
          (t_gen_fail ? KG_HO_REFUSED_GENERATION[KG_HO_ST_W-1:0] :
          (t_stale ? KG_HO_REFUSED_TIMELINE[KG_HO_ST_W-1:0] : KG_HO_ACCEPTED[KG_HO_ST_W-1:0]));

      missed_ev <= t_valid & t_missed;
      missed_chan <= t_chan;
    end
  end

  // commands cleared by a band reset or dropped at a stop are shown in missed_mask a cycle
  // later, in step with missed_ev, and are counted with it
  reg [CNT_W-1:0] bulk_count;
  reg [CNT_W-1:0] bulk_count_q;
  reg missed_ev_q;

  always @(*) begin
    bulk_count = {CNT_W{1'b0}};
    for (c = 0; c < NCH; c = c + 1) begin
      bulk_count = bulk_count + {{(CNT_W - 1) {1'b0}}, missed_mask[c]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      missed_mask  <= {NCH{1'b0}};
      bulk_count_q <= {CNT_W{1'b0}};
      missed_ev_q  <= 1'b0;
      missed_count <= {CNT_W{1'b0}};
    end else begin
      missed_mask  <= bulk_missed | drop_mask;
      bulk_count_q <= bulk_count;
      missed_ev_q  <= missed_ev;
      missed_count <= bulk_count_q + {{(CNT_W - 1) {1'b0}}, missed_ev_q};
    end
  end

  genvar g;
  generate
    for (g = 0; g < NCH; g = g + 1) begin : g_meta
      assign cmd_op[g*2+:2] = op_q[g];
      assign cmd_block[g*KG_BLK_W+:KG_BLK_W] = block_q[g];
    end
  endgenerate

  kg_lib_ram_1r1w #(
      .WIDTH(CMD_SLOT_W),
      .DEPTH(NCH),
      .AW(CH_AW)
  ) u_cmd (
      .clk(clk),
      .wr_en(t_accept),
      .wr_addr(t_chan[CH_AW-1:0]),
      .wr_data(t_payload[CMD_SLOT_W-1:0]),
      .rd_en(rd_en),
      .rd_addr(rd_chan[CH_AW-1:0]),
      .rd_data(cmd_rd_data)
  );

  // update slots
  reg [SEQ_W-1:0] seq_q[0:NCH-1];
  wire upd_in_range = ({1'b0, upd_chan} < NCH[KG_CH_W:0]);
  wire [CH_AW-1:0] upd_index = upd_chan[CH_AW-1:0];
  wire [CH_AW-1:0] upd_clear_a_index = upd_clear_a_chan[CH_AW-1:0];
  wire [CH_AW-1:0] upd_clear_b_index = upd_clear_b_chan[CH_AW-1:0];
  wire upd_take = upd_valid & upd_in_range & (ch_gen[upd_index*KG_CHGEN_W+:KG_CHGEN_W] == upd_gen);
  wire [SEQ_W-1:0] upd_next_seq = seq_q[upd_index] + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_pend <= {NCH{1'b0}};
      for (c = 0; c < NCH; c = c + 1) begin
        seq_q[c] <= {SEQ_W{1'b0}};
      end
    end else begin
      if (upd_clear_a & (upd_clear_a_force | (seq_q[upd_clear_a_index] == upd_clear_a_seq))) begin
        upd_pend[upd_clear_a_index] <= 1'b0;
      end
      if (upd_clear_b & (seq_q[upd_clear_b_index] == upd_clear_b_seq)) begin
        upd_pend[upd_clear_b_index] <= 1'b0;
      end
      if (upd_take) begin
        upd_pend[upd_index] <= 1'b1;
        seq_q[upd_index] <= upd_next_seq;
      end
    end
  end

  generate
    for (g = 0; g < NCH; g = g + 1) begin : g_seq
      assign upd_seq[g*SEQ_W+:SEQ_W] = seq_q[g];
    end
  endgenerate

  kg_lib_ram_1r1w #(
      .WIDTH(UPD_W),
      .DEPTH(NCH),
      .AW(CH_AW)
  ) u_upd (
      .clk(clk),
      .wr_en(upd_take),
      .wr_addr(upd_chan[CH_AW-1:0]),
      .wr_data({upd_stop, upd_carr_rate, upd_code_rate, upd_tag, upd_gen, upd_next_seq}),
      .rd_en(rd_en),
      .rd_addr(rd_chan[CH_AW-1:0]),
      .rd_data(upd_rd_data)
  );

endmodule
