module kg_trk_chan (
    clk,
    rst_n,
    start_valid,
    start_chan,
    start_gen,
    chan_stop_valid,
    chan_stop_chan,
    slip_clear,
    slip_clear_chan,
    reacq_en,
    wb_ok,
    chan_f,
    lock_f,
    slip_f,
    loss_f,
    cn0_f,
    reacq_take,
    reacq_take_chan,
    stat_rd_chan,
    chan_sel,
    chan_gen,
    tracking,
    fresh,
    fll_mode,
    phase_lock,
    code_lock,
    bit_sync,
    cn0_valid,
    pending,
    stat_cn0,
    stat_lock,
    status_cn0,
    status_lock
);

  `include "kg_defs.vh"
  `include "kg_trk_defs.vh"

  parameter integer NCH = 64;

  localparam integer CW = (NCH > 1) ? $clog2(NCH) : 1;

  input wire clk;
  input wire rst_n;
  input wire start_valid;
  input wire [KG_CH_W-1:0] start_chan;
  input wire [KG_CHGEN_W-1:0] start_gen;
  input wire chan_stop_valid;
  input wire [KG_CH_W-1:0] chan_stop_chan;
  input wire slip_clear;
  input wire [5:0] slip_clear_chan;
  input wire reacq_en;
  input wire wb_ok;
  input wire [KG_CH_W-1:0] chan_f;
  input wire [4:0] lock_f;
  input wire slip_f;
  input wire loss_f;
  input wire [KG_CN0_W-1:0] cn0_f;
  input wire reacq_take;
  input wire [KG_CH_W-1:0] reacq_take_chan;
  input wire [KG_CH_W-1:0] stat_rd_chan;
  input wire [5:0] chan_sel;
  output reg [NCH*KG_CHGEN_W-1:0] chan_gen;
  output reg [NCH-1:0] tracking;
  output reg [NCH-1:0] fresh;
  output reg [NCH-1:0] fll_mode;
  output reg [NCH-1:0] phase_lock;
  output reg [NCH-1:0] code_lock;
  output reg [NCH-1:0] bit_sync;
  output reg [NCH-1:0] cn0_valid;
  output reg [NCH-1:0] pending;
  output wire [KG_CN0_W-1:0] stat_cn0;
  output reg [KG_LOCK_W-1:0] stat_lock;
  output wire [KG_CN0_W-1:0] status_cn0;
  output reg [7:0] status_lock;

  reg [NCH-1:0] lost;
  reg [NCH-1:0] slip;

  function [7:0] lock_byte;
    input [CW-1:0] c;
    begin
      lock_byte = {
        cn0_valid[c],
        lost[c],
        tracking[c],
        bit_sync[c],
        slip[c],
        fll_mode[c],
        phase_lock[c],
        code_lock[c]
      };
    end
  endfunction

  // the channel of the write-back, one flag per channel, steady through its frame
  reg [NCH-1:0] f_select;
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_select <= {NCH{1'b0}};
    end else begin
      for (s = 0; s < NCH; s = s + 1) begin
        f_select[s] <= (chan_f == s[KG_CH_W-1:0]);
      end
    end
  end

  // channel flags: a start wins over every other change of its channel
  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_gen   <= {NCH * KG_CHGEN_W{1'b0}};
      tracking   <= {NCH{1'b0}};
      fresh      <= {NCH{1'b0}};
      fll_mode   <= {NCH{1'b0}};
      phase_lock <= {NCH{1'b0}};
      code_lock  <= {NCH{1'b0}};
      bit_sync   <= {NCH{1'b0}};
      lost       <= {NCH{1'b0}};
      cn0_valid  <= {NCH{1'b0}};
      slip       <= {NCH{1'b0}};
      pending    <= {NCH{1'b0}};
    end else begin
      for (c = 0; c < NCH; c = c + 1) begin
        if (start_valid && (start_chan == c[KG_CH_W-1:0])) begin
          chan_gen[c*KG_CHGEN_W+:KG_CHGEN_W] <= start_gen;
          tracking[c] <= 1'b1;
          fresh[c] <= 1'b1;
          fll_mode[c] <= 1'b1;
          phase_lock[c] <= 1'b0;
          code_lock[c] <= 1'b0;
          bit_sync[c] <= 1'b0;
          lost[c] <= 1'b0;
          cn0_valid[c] <= 1'b0;
          slip[c] <= 1'b1;
          pending[c] <= 1'b0;
        end else begin
          if (slip_clear && (slip_clear_chan == c[KG_CH_W-1:0])) begin
            slip[c] <= 1'b0;
          end
          if (chan_stop_valid && (chan_stop_chan == c[KG_CH_W-1:0])) begin
            tracking[c] <= 1'b0;
            slip[c] <= 1'b1;
          end
          if (wb_ok && f_select[c]) begin
            fresh[c] <= 1'b0;
            code_lock[c] <= lock_f[0];
            phase_lock[c] <= lock_f[1];
            fll_mode[c] <= lock_f[2];
            bit_sync[c] <= lock_f[3];
            cn0_valid[c] <= lock_f[4];
            if (slip_f) begin
              slip[c] <= 1'b1;
            end
            if (loss_f) begin
              tracking[c] <= 1'b0;
              lost[c] <= 1'b1;
              pending[c] <= reacq_en;
            end
          end
          if (reacq_take && (reacq_take_chan == c[KG_CH_W-1:0])) begin
            pending[c] <= 1'b0;
          end
        end
      end
    end
  end

  // channel status for the measurement unit and the host
  wire [CW-1:0] f_index = chan_f[CW-1:0];
  wire [CW-1:0] stat_index = stat_rd_chan[CW-1:0];
  wire [CW-1:0] sel_index = chan_sel[CW-1:0];
  wire [15:0] stat_ram_data;
  reg stat_cn0_valid;

  kg_lib_ram_1r1w #(
      .WIDTH(KG_CN0_W),
      .DEPTH(NCH),
      .AW(CW)
  ) u_stat_ram (
      .clk(clk),
      .wr_en(wb_ok),
      .wr_addr(f_index),
      .wr_data(cn0_f),
      .rd_en(1'b1),
      .rd_addr(stat_index),
      .rd_data(stat_ram_data)
  );

  wire [15:0] host_ram_data;
  reg host_cn0_valid;

  kg_lib_ram_1r1w #(
      .WIDTH(KG_CN0_W),
      .DEPTH(NCH),
      .AW(CW)
  ) u_host_stat_ram (
      .clk(clk),
      .wr_en(wb_ok),
      .wr_addr(f_index),
      .wr_data(cn0_f),
      .rd_en(1'b1),
      .rd_addr(sel_index),
      .rd_data(host_ram_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_lock      <= {KG_LOCK_W{1'b0}};
      stat_cn0_valid <= 1'b0;
      status_lock    <= 8'd0;
      host_cn0_valid <= 1'b0;
    end else begin
      stat_lock      <= lock_byte(stat_index);
      stat_cn0_valid <= cn0_valid[stat_index];
      status_lock    <= lock_byte(sel_index);
      host_cn0_valid <= cn0_valid[sel_index];
    end
  end

  assign stat_cn0   = stat_cn0_valid ? stat_ram_data : {KG_CN0_W{1'b0}};
  assign status_cn0 = host_cn0_valid ? host_ram_data : 16'd0;

  wire unused_inputs = ^{chan_f, stat_rd_chan, chan_sel};

endmodule
