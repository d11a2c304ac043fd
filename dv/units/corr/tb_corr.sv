`timescale 1ns / 1ps

module tb_corr;

  `include "kg_defs.vh"
  `include "kg_build.vh"

  localparam integer NB = KG_NB;
  localparam integer NCH = KG_NCH;
  localparam integer NLANE = KG_NLANE;
  localparam integer SLOT_CYCLES = KG_SAMPLE_CYCLES;
  localparam integer MAX_SLOTS = 1 << 20;
  localparam integer MAX_EVENTS = 8192;
  localparam integer MEM_LATENCY = 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1.111 clk = ~clk;

  // device under test
  reg rb_req = 1'b0;
  reg rb_write = 1'b0;
  reg [KG_RB_AW-1:0] rb_addr = '0;
  reg [31:0] rb_wdata = '0;
  reg [3:0] rb_wstrb = 4'hF;
  wire rb_ack;
  wire rb_err;
  wire [31:0] rb_rdata;
  reg [NB-1:0] ring_valid = '0;
  reg [NB*4-1:0] ring_code_i = '0;
  reg [NB*4-1:0] ring_code_q = '0;
  reg [NB*4-1:0] ring_flags = '0;
  reg [NB*48-1:0] ring_count = '0;
  reg [NB-1:0] band_rst = '0;
  reg [NB-1:0] band_hold = '0;
  reg [NB*8-1:0] timeline_gen = '0;
  reg ho_valid = 1'b0;
  reg [5:0] ho_chan = '0;
  reg [7:0] ho_gen = '0;
  reg ho_gen_check = 1'b0;
  reg [1:0] ho_band = '0;
  reg [5:0] ho_code_id = '0;
  reg [7:0] ho_timeline_gen = '0;
  reg [KG_BLK_W-1:0] ho_block = '0;
  reg [47:0] ho_code_phase = '0;
  reg [31:0] ho_code_rate = '0;
  reg [31:0] ho_carr_phase = '0;
  reg [31:0] ho_carr_rate = '0;
  wire ho_resp_valid;
  wire [2:0] ho_resp_status;
  reg upd_valid = 1'b0;
  reg [5:0] upd_chan = '0;
  reg [7:0] upd_gen = '0;
  reg [15:0] upd_tag = '0;
  reg [31:0] upd_code_rate = '0;
  reg [31:0] upd_carr_rate = '0;
  reg upd_stop = 1'b0;
  wire start_valid;
  wire [5:0] start_chan;
  wire [7:0] start_gen;
  wire [127:0] start_cfg;
  wire recfg_valid;
  wire [5:0] recfg_chan;
  wire [9:0] recfg_spacing;
  wire chan_stop_valid;
  wire [5:0] chan_stop_chan;
  wire dump_valid;
  reg dump_ready = 1'b0;
  wire [511:0] dump_rec;
  wire dma_dump_valid;
  wire [511:0] dma_dump_rec;
  wire [NLANE-1:0] lane_desc_rd_en;
  wire [NLANE*6-1:0] lane_desc_rd_id;
  wire [NLANE*256-1:0] lane_desc_rd_data;
  wire [NLANE-1:0] lane_mem_rd_en;
  wire [NLANE*9-1:0] lane_mem_rd_addr;
  wire [NLANE-1:0] lane_mem_rd_ack;
  wire [NLANE*32-1:0] lane_mem_rd_data;
  reg epoch_valid = 1'b0;
  reg [NB*48-1:0] epoch_index = '0;
  wire latch_valid;
  wire [5:0] latch_chan;
  wire [2:0] latch_status;
  wire [47:0] latch_code_phase;
  wire [63:0] latch_carr_phase;
  wire [31:0] latch_code_rate;
  wire [31:0] latch_carr_rate;
  wire [31:0] latch_periods;
  wire [NB-1:0] latch_band_done;
  wire [3:0] evt;

  kg_corr_top #(
      .NB(NB),
      .NCH(NCH),
      .NLANE(NLANE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rb_req(rb_req),
      .rb_write(rb_write),
      .rb_addr(rb_addr),
      .rb_wdata(rb_wdata),
      .rb_wstrb(rb_wstrb),
      .rb_ack(rb_ack),
      .rb_err(rb_err),
      .rb_rdata(rb_rdata),
      .ring_valid(ring_valid),
      .ring_code_i(ring_code_i),
      .ring_code_q(ring_code_q),
      .ring_flags(ring_flags),
      .ring_count(ring_count),
      .band_rst(band_rst | band_hold),
      .timeline_gen(timeline_gen),
      .ho_valid(ho_valid),
      .ho_chan(ho_chan),
      .ho_gen(ho_gen),
      .ho_gen_check(ho_gen_check),
      .ho_band(ho_band),
      .ho_code_id(ho_code_id),
      .ho_timeline_gen(ho_timeline_gen),
      .ho_block(ho_block),
      .ho_code_phase(ho_code_phase),
      .ho_code_rate(ho_code_rate),
      .ho_carr_phase(ho_carr_phase),
      .ho_carr_rate(ho_carr_rate),
      .ho_resp_valid(ho_resp_valid),
      .ho_resp_status(ho_resp_status),
      .upd_valid(upd_valid),
      .upd_chan(upd_chan),
      .upd_gen(upd_gen),
      .upd_tag(upd_tag),
      .upd_code_rate(upd_code_rate),
      .upd_carr_rate(upd_carr_rate),
      .upd_stop(upd_stop),
      .start_valid(start_valid),
      .start_chan(start_chan),
      .start_gen(start_gen),
      .start_cfg(start_cfg),
      .recfg_valid(recfg_valid),
      .recfg_chan(recfg_chan),
      .recfg_spacing(recfg_spacing),
      .chan_stop_valid(chan_stop_valid),
      .chan_stop_chan(chan_stop_chan),
      .dump_valid(dump_valid),
      .dump_ready(dump_ready),
      .dump_rec(dump_rec),
      .dma_dump_valid(dma_dump_valid),
      .dma_dump_rec(dma_dump_rec),
      .lane_desc_rd_en(lane_desc_rd_en),
      .lane_desc_rd_id(lane_desc_rd_id),
      .lane_desc_rd_data(lane_desc_rd_data),
      .lane_mem_rd_en(lane_mem_rd_en),
      .lane_mem_rd_addr(lane_mem_rd_addr),
      .lane_mem_rd_ack(lane_mem_rd_ack),
      .lane_mem_rd_data(lane_mem_rd_data),
      .epoch_valid(epoch_valid),
      .epoch_index(epoch_index),
      .latch_valid(latch_valid),
      .latch_chan(latch_chan),
      .latch_status(latch_status),
      .latch_code_phase(latch_code_phase),
      .latch_carr_phase(latch_carr_phase),
      .latch_code_rate(latch_code_rate),
      .latch_carr_rate(latch_carr_rate),
      .latch_periods(latch_periods),
      .latch_band_done(latch_band_done),
      .evt(evt)
  );

  // case files
  string dir;
  integer log_fd;
  integer cycle = 0;
  integer end_cycle = 0;
  integer slot0 = 100;
  integer ready_pct = 70;
  integer seed = 1;
  integer errors = 0;

  reg [15:0] slots0[0:MAX_SLOTS-1];
  reg [15:0] slots1[0:MAX_SLOTS-1];
  integer band_len[0:1];
  reg [255:0] desc_table[0:63];
  reg [31:0] code_mem[0:511];

  // code generator lane ports, from the stand-in or, with +real_cg, from the code generator
  reg real_cg = 1'b0;
  reg [NLANE*256-1:0] stub_desc_data = '0;
  reg [NLANE-1:0] stub_mem_ack = '0;
  reg [NLANE*32-1:0] stub_mem_data = '0;
  wire [NLANE*256-1:0] cg_desc_data;
  wire [NLANE-1:0] cg_mem_ack;
  wire [NLANE*32-1:0] cg_mem_data;

  assign lane_desc_rd_data = real_cg ? cg_desc_data : stub_desc_data;
  assign lane_mem_rd_ack   = real_cg ? cg_mem_ack : stub_mem_ack;
  assign lane_mem_rd_data  = real_cg ? cg_mem_data : stub_mem_data;

  reg cg_rb_req = 1'b0;
  reg [KG_RB_AW-1:0] cg_rb_addr = '0;
  reg [31:0] cg_rb_wdata = '0;
  wire cg_rb_ack;
  wire cg_rb_err;
  wire [31:0] cg_rb_rdata;
  wire cg_gen_valid;
  wire [3:0] cg_gen_chips;
  wire cg_gen_last;
  wire [KG_CODE_PERIOD_W-1:0] cg_gen_period;

  kg_cg_top #(
      .NLANE(NLANE)
  ) u_cg (
      .clk(clk),
      .rst_n(rst_n),
      .rb_req(cg_rb_req),
      .rb_write(1'b1),
      .rb_addr(cg_rb_addr),
      .rb_wdata(cg_rb_wdata),
      .rb_wstrb(4'hF),
      .rb_ack(cg_rb_ack),
      .rb_err(cg_rb_err),
      .rb_rdata(cg_rb_rdata),
      .acq_gen_start(1'b0),
      .acq_gen_code_id(6'd0),
      .acq_gen_rate(1'b0),
      .acq_gen_phase(48'd0),
      .acq_gen_valid(cg_gen_valid),
      .acq_gen_ready(1'b0),
      .acq_gen_chips(cg_gen_chips),
      .acq_gen_last(cg_gen_last),
      .acq_gen_period(cg_gen_period),
      .lane_desc_rd_en(real_cg ? lane_desc_rd_en : {NLANE{1'b0}}),
      .lane_desc_rd_id(lane_desc_rd_id),
      .lane_desc_rd_data(cg_desc_data),
      .lane_mem_rd_en(real_cg ? lane_mem_rd_en : {NLANE{1'b0}}),
      .lane_mem_rd_addr(lane_mem_rd_addr),
      .lane_mem_rd_ack(cg_mem_ack),
      .lane_mem_rd_data(cg_mem_data)
  );

  // writes into the code generator window, one at a time
  semaphore cg_bus = new(1);

  task automatic cg_write(input [KG_RB_AW-1:0] addr, input [31:0] data);
    cg_bus.get(1);
    @(posedge clk);
    cg_rb_req   <= 1'b1;
    cg_rb_addr  <= addr;
    cg_rb_wdata <= data;
    @(posedge clk);
    cg_rb_req <= 1'b0;
    while (!cg_rb_ack) @(posedge clk);
    if (cg_rb_err) begin
      $error("code generator refused a write of %h", addr);
      errors++;
    end
    cg_bus.put(1);
  endtask

  // stand-in: descriptors after two cycles, code memory in turn
  reg [NLANE-1:0] desc_pipe1 = '0;
  reg [NLANE*6-1:0] desc_id1 = '0;
  integer mem_busy = 0;
  integer mem_lane = 0;
  integer mem_ptr = 0;

  always @(posedge clk) begin
    desc_pipe1 <= lane_desc_rd_en;
    desc_id1   <= lane_desc_rd_id;
    for (int l = 0; l < NLANE; l++) begin
      if (desc_pipe1[l]) stub_desc_data[l*256+:256] <= desc_table[desc_id1[l*6+:6]];
    end
    stub_mem_ack <= '0;
    if (mem_busy > 0) begin
      mem_busy <= mem_busy - 1;
      if (mem_busy == 1) begin
        stub_mem_ack[mem_lane] <= lane_mem_rd_en[mem_lane];
        stub_mem_data[mem_lane*32+:32] <= code_mem[lane_mem_rd_addr[mem_lane*9+:9]];
      end
    end else begin
      for (int k = 0; k < NLANE; k++) begin
        automatic int l = (mem_ptr + k) % NLANE;
        if (mem_busy == 0 && lane_mem_rd_en[l] && !stub_mem_ack[l]) begin
          mem_busy = MEM_LATENCY;
          mem_lane <= l;
          mem_ptr  <= (l + 1) % NLANE;
        end
      end
    end
  end

  // band streams: one slot every sample period, each slot a sample, nothing or reset
  reg [47:0] count_q[0:NB-1];
  integer slot_idx[0:NB-1];

  always @(posedge clk) begin
    ring_valid <= '0;
    if (cycle >= slot0 && ((cycle - slot0) % SLOT_CYCLES) == 0) begin
      for (int b = 0; b < NB; b++) begin
        automatic int k = (cycle - slot0) / SLOT_CYCLES;
        automatic reg [15:0] s = (k >= band_len[b]) ? 16'h0000 : ((b == 0) ? slots0[k] : slots1[k]);
        if (s[14]) begin
          if (!band_rst[b]) timeline_gen[b*8+:8] <= timeline_gen[b*8+:8] + 8'd1;
          band_rst[b] <= 1'b1;
          count_q[b] = 48'd0;
        end else if (s[13]) begin
          // samples lost: the count jumps without a sample
          band_rst[b] <= 1'b0;
          count_q[b] = count_q[b] + s[11:0];
        end else begin
          band_rst[b] <= 1'b0;
          if (s[15]) begin
            ring_valid[b] <= 1'b1;
            ring_code_i[b*4+:4] <= s[3:0];
            ring_code_q[b*4+:4] <= s[7:4];
            ring_flags[b*4+:4] <= s[11:8];
            ring_count[b*48+:48] <= count_q[b];
            count_q[b] = count_q[b] + 48'd1;
          end
        end
      end
    end
  end

  // tracking unit stand-in: takes dumps and answers with updates by a fixed rule
  reg [31:0] base_code[0:63];
  reg [31:0] base_carr[0:63];
  integer upd_mode[0:63];
  integer stop_at[0:63];
  reg late_have[0:63];
  reg [511:0] late_rec[0:63];
  reg [511:0] upd_queue[$];
  reg [94:0] upd_now[$];
  integer upd_due[$];

  function automatic [31:0] word(input [511:0] rec, input integer i);
    word = rec[i*32+:32];
  endfunction

  task automatic queue_update(input [511:0] rec, input integer delay);
    upd_queue.push_back(rec);
    upd_due.push_back(cycle + delay);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      // outputs are not looked at while the engine is held in reset
    end else begin
      if (start_valid) begin
        base_code[start_chan] <= start_cfg[39:8];
        base_carr[start_chan] <= start_cfg[71:40];
        late_have[start_chan] <= 1'b0;
        $fdisplay(log_fd, "START %0d %0d %0d %h", cycle, start_chan, start_gen, start_cfg);
      end
      if (recfg_valid) $fdisplay(log_fd, "RECFG %0d %0d %h", cycle, recfg_chan, recfg_spacing);
      if (chan_stop_valid) $fdisplay(log_fd, "STOP %0d %0d", cycle, chan_stop_chan);
      if (ho_resp_valid) $fdisplay(log_fd, "HORESP %0d %0d", cycle, ho_resp_status);
      if (ho_valid) $fdisplay(log_fd, "HOIN %0d %0d", cycle, ho_chan);
      if (rb_req && rb_write && rb_addr[11:8] == 4'h1)
        $fdisplay(log_fd, "STATUSW %0d %h %h", cycle, rb_addr, rb_wdata);
      if (rb_req && !rb_write) $fdisplay(log_fd, "READ %0d %h", cycle, rb_addr);
      if (|evt) $fdisplay(log_fd, "EVT %0d %0d", cycle, evt);
      if (dma_dump_valid) begin
        $fwrite(log_fd, "DMA %0d", cycle);
        for (int i = 0; i < 16; i++) $fwrite(log_fd, " %h", word(dma_dump_rec, i));
        $fwrite(log_fd, "\n");
      end
      if (latch_valid)
        $fdisplay(
            log_fd,
            "LATCH %0d %0d %0d %h %h %h %h %h",
            cycle,
            latch_chan,
            latch_status,
            latch_code_phase,
            latch_carr_phase,
            latch_code_rate,
            latch_carr_rate,
            latch_periods
        );
      for (int b = 0; b < NB; b++)
      if (latch_band_done[b]) $fdisplay(log_fd, "BANDDONE %0d %0d", cycle, b);

      if (dump_valid && dump_ready) begin
        automatic int ch = dump_rec[13:8];
        $fwrite(log_fd, "DUMP %0d", cycle);
        for (int i = 0; i < 16; i++) $fwrite(log_fd, " %h", word(dump_rec, i));
        $fwrite(log_fd, "\n");
        if (upd_mode[ch] == 0) begin
          queue_update(dump_rec, 20 + ($urandom % 200));
        end else if (upd_mode[ch] == 1) begin
          if (late_have[ch]) queue_update(late_rec[ch], 5);
          late_rec[ch]  <= dump_rec;
          late_have[ch] <= 1'b1;
        end
      end
      dump_ready <= ($urandom % 100) < ready_pct;

      upd_valid  <= 1'b0;
      upd_stop   <= 1'b0;
      if (upd_now.size() > 0) begin
        automatic reg [94:0] u = upd_now.pop_front();
        upd_valid <= 1'b1;
        {upd_stop, upd_carr_rate, upd_code_rate, upd_tag, upd_gen, upd_chan} <= u;
        $fdisplay(log_fd, "UPD %0d %0d %0d %0d injected", cycle, u[5:0], u[29:14], u[94]);
      end else if (upd_queue.size() > 0 && upd_due[0] <= cycle) begin
        automatic reg [511:0] r = upd_queue.pop_front();
        automatic int ch = r[13:8];
        automatic reg [31:0] pi = word(r, 8);
        automatic reg [31:0] pq = word(r, 9);
        void'(upd_due.pop_front());
        upd_valid <= 1'b1;
        upd_chan <= ch[5:0];
        upd_gen <= r[23:16];
        upd_tag <= word(r, 1);
        upd_code_rate <= base_code[ch] + {22'd0, pi[15:6]} - 32'd512;
        upd_carr_rate <= base_carr[ch] + ({20'd0, pq[11:0]} << 3) - 32'd16384;
        upd_stop <= (stop_at[ch] >= 0) && (word(r, 1) == stop_at[ch]);
        $fdisplay(log_fd, "UPD %0d %0d %0d %0d", cycle, ch, word(r, 1),
                  (stop_at[ch] >= 0) && (word(r, 1) == stop_at[ch]));
      end
    end
  end

  // lane switch: cycles without a sample pair between the last pair of one service and the
  // first pair of the next, and the first pair of every service
  for (genvar l = 0; l < NLANE; l++) begin : g_gap
    integer last_step = -1;
    always @(posedge clk) begin
      if (rst_n && dut.g_lane[l].u_lane.step) begin
        if (dut.g_lane[l].u_lane.pair_q == 10'd0) $fdisplay(log_fd, "FIRST %0d %0d", cycle, l);
        if (dut.g_lane[l].u_lane.pair_q == 10'd0 && last_step >= 0)
          $fdisplay(log_fd, "GAP %0d %0d %0d", cycle, l, cycle - last_step - 1);
        last_step <= cycle;
      end
    end
  end



  // register bus
  task automatic rb_access(input bit write, input [11:0] addr, input [31:0] data);
    @(posedge clk);
    rb_issue(write, addr, data);
  endtask

  // a register request from the current edge, held one cycle, then its answer logged
  task automatic rb_issue(input bit write, input [11:0] addr, input [31:0] data);
    rb_req   <= 1'b1;
    rb_write <= write;
    rb_addr  <= addr;
    rb_wdata <= data;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    $fdisplay(log_fd, "RB %0d %0d %h %h %0d %h", cycle, write, addr, data, rb_err, rb_rdata);
  endtask

  // events: cycle, kind and arguments, sixteen 64-bit words an event in events.hex
  localparam integer EV_WORDS = 16;
  localparam integer EV_W = 1;
  localparam integer EV_R = 2;
  localparam integer EV_HO = 3;
  localparam integer EV_HOW = 4;
  localparam integer EV_UPD = 5;
  localparam integer EV_EPOCH = 6;
  localparam integer EV_MODE = 7;
  localparam integer EV_READY = 8;
  localparam integer EV_DESC = 9;
  localparam integer EV_RESET = 10;
  localparam integer EV_RESETBAND = 11;
  localparam integer EV_HOLD = 12;
  localparam integer EV_GEN = 13;
  localparam integer EV_HOLDW = 14;
  localparam integer EV_WR = 15;

  integer ev_cycle[0:MAX_EVENTS-1];
  integer ev_kind[0:MAX_EVENTS-1];
  reg [63:0] ev_arg[0:MAX_EVENTS-1][0:15];
  reg [63:0] ev_mem[0:MAX_EVENTS*EV_WORDS-1];
  integer ev_count = 0;

  task automatic load_events(input string name);
    if (!$value$plusargs("events=%d", ev_count) || ev_count > MAX_EVENTS) begin
      $error("no event count, or more than %0d events", MAX_EVENTS);
      $finish;
    end
    if (ev_count > 0) $readmemh(name, ev_mem, 0, ev_count * EV_WORDS - 1);
    for (int e = 0; e < ev_count; e++) begin
      ev_cycle[e] = int'(ev_mem[e*EV_WORDS]);
      ev_kind[e]  = int'(ev_mem[e*EV_WORDS+1]);
      for (int i = 0; i < 16; i++) ev_arg[e][i] = (i < 14) ? ev_mem[e*EV_WORDS+2+i] : 64'd0;
    end
  endtask

  task automatic drive_handoff(input reg [63:0] a[0:15]);
    ho_valid <= 1'b1;
    ho_chan <= a[0][5:0];
    ho_gen <= a[1][7:0];
    ho_gen_check <= a[2][0];
    ho_band <= a[3][1:0];
    ho_code_id <= a[4][5:0];
    ho_timeline_gen <= a[5][7:0];
    ho_block <= a[6][KG_BLK_W-1:0];
    ho_code_phase <= a[7][47:0];
    ho_code_rate <= a[8][31:0];
    ho_carr_phase <= a[9][31:0];
    ho_carr_rate <= a[10][31:0];
  endtask

  task automatic run_event(input integer e);
    reg [63:0] a[0:15];
    for (int i = 0; i < 16; i++) a[i] = ev_arg[e][i];
    case (ev_kind[e])
      EV_W: rb_access(1'b1, a[0][11:0], a[1][31:0]);
      EV_R: rb_access(1'b0, a[0][11:0], 32'd0);
      EV_HO: begin
        @(posedge clk);
        drive_handoff(a);
        @(posedge clk);
        ho_valid <= 1'b0;
      end
      // HOW also writes a register, a[13] cycles after the handoff (before it when negative)
      EV_HOW: begin
        automatic int delay = int'($signed(a[13][15:0]));
        automatic int ho_step = (delay < 0) ? -delay : 0;
        automatic int rb_step = (delay < 0) ? 0 : delay;
        @(posedge clk);
        fork
          begin
            repeat (ho_step) @(posedge clk);
            drive_handoff(a);
            @(posedge clk);
            ho_valid <= 1'b0;
          end
          begin
            repeat (rb_step) @(posedge clk);
            rb_issue(1'b1, a[11][11:0], a[12][31:0]);
          end
        join
      end
      EV_UPD: begin
        upd_now.push_back({a[5][0], a[4][31:0], a[3][31:0], a[2][15:0], a[1][7:0], a[0][5:0]});
      end
      EV_EPOCH: begin
        @(posedge clk);
        epoch_valid <= 1'b1;
        for (int b = 0; b < NB; b++) epoch_index[b*48+:48] <= a[b][47:0];
        $fdisplay(log_fd, "EPOCH %0d %h %h", cycle, a[0], a[1]);
        @(posedge clk);
        epoch_valid <= 1'b0;
      end
      EV_MODE: begin
        upd_mode[a[0]] = a[1];
        stop_at[a[0]]  = (a[2] == 64'hFFFF_FFFF) ? -1 : a[2];
      end
      EV_READY: ready_pct = a[0];
      EV_DESC: begin
        desc_table[a[0][5:0]][a[1][2:0]*32+:32] = a[2][31:0];
        if (real_cg) cg_write({a[0][5:0], a[1][2:0], 2'b00}, a[2][31:0]);
      end
      EV_RESET: begin
        @(posedge clk);
        rst_n <= 1'b0;
        repeat (a[0]) @(posedge clk);
        rst_n <= 1'b1;
        $fdisplay(log_fd, "RESET %0d", cycle);
      end
      // engine and band resets asserted together, released a[0] and a[1] cycles later
      EV_RESETBAND: begin
        @(posedge clk);
        rst_n <= 1'b0;
        band_hold <= '1;
        fork
          begin
            automatic int core_len = a[0];
            automatic int band_len = a[1];
            for (int i = 1; i <= core_len || i <= band_len; i++) begin
              @(posedge clk);
              if (i == core_len) begin
                rst_n <= 1'b1;
                $fdisplay(log_fd, "RESET %0d", cycle);
              end
              if (i == band_len) band_hold <= '0;
            end
          end
        join_none
      end
      // band reset held or released with no change of timeline
      EV_HOLD: begin
        @(posedge clk);
        band_hold <= a[0][NB-1:0];
        $fdisplay(log_fd, "HOLD %0d %0d", cycle, a[0]);
      end
      // band reset held for a[1] cycles, with a register access a[4] cycles after it starts
      // (before it when negative), a read when a[5] is set
      EV_HOLDW: begin
        automatic int delay = int'($signed(a[4][15:0]));
        automatic int hold_step = (delay < 0) ? -delay : 0;
        automatic int rb_step = (delay < 0) ? 0 : delay;
        @(posedge clk);
        fork
          begin
            repeat (hold_step) @(posedge clk);
            band_hold <= a[0][NB-1:0];
            $fdisplay(log_fd, "HOLD %0d %0d", cycle, a[0]);
            repeat (a[1]) @(posedge clk);
            band_hold <= '0;
            $fdisplay(log_fd, "HOLD %0d 0", cycle);
          end
          begin
            repeat (rb_step) @(posedge clk);
            rb_issue(!a[5][0], a[2][11:0], a[3][31:0]);
          end
        join
      end
      // a register write, and a read of the same register as the next request
      EV_WR: begin
        rb_access(1'b1, a[0][11:0], a[1][31:0]);
        rb_issue(1'b0, a[0][11:0], 32'd0);
      end
      EV_GEN: begin
        @(posedge clk);
        timeline_gen[a[0]*8+:8] <= a[1][7:0];
        $fdisplay(log_fd, "GEN %0d %0d %0d", cycle, a[0], a[1]);
      end
      default: begin
        $error("unknown event kind %0d", ev_kind[e]);
        errors++;
      end
    endcase
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    void'($value$plusargs("end=%d", end_cycle));
    void'($value$plusargs("ready=%d", ready_pct));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    log_fd = $fopen({dir, "/log.txt"}, "w");
    for (int c = 0; c < 64; c++) begin
      upd_mode[c]  = 0;
      stop_at[c]   = -1;
      late_have[c] = 1'b0;
      base_code[c] = '0;
      base_carr[c] = '0;
    end
    for (int b = 0; b < NB; b++) count_q[b] = 48'd0;
    band_len[0] = 0;
    band_len[1] = 0;
    $readmemh({dir, "/desc.hex"}, desc_table);
    $readmemh({dir, "/codemem.hex"}, code_mem);
    void'($value$plusargs("len0=%d", band_len[0]));
    void'($value$plusargs("len1=%d", band_len[1]));
    if (band_len[0] > 0) $readmemh({dir, "/band0.hex"}, slots0, 0, band_len[0] - 1);
    if (NB > 1 && band_len[1] > 0) $readmemh({dir, "/band1.hex"}, slots1, 0, band_len[1] - 1);
    load_events({dir, "/events.hex"});
    real_cg = $test$plusargs("real_cg");
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    // the host fills the code generator before the first service
    if (real_cg)
      fork
        begin
          for (int d = 0; d < 64; d++)
          for (int w = 0; w < 8; w++) cg_write(12'(d * 32 + w * 4), desc_table[d][w*32+:32]);
          for (int w = 0; w < 512; w++) cg_write(12'h800 + 12'(w * 4), code_mem[w]);
          $fdisplay(log_fd, "CGLOADED %0d", cycle);
        end
      join_none
    for (int e = 0; e < ev_count; e++) begin
      while (cycle < ev_cycle[e]) @(posedge clk);
      run_event(e);
    end
    while (cycle < end_cycle) @(posedge clk);
    $fdisplay(log_fd, "END %0d", cycle);
    $fclose(log_fd);
    $display("tb_corr: run of %0d cycles done, %0d event errors", cycle, errors);
    $finish;
  end

endmodule
