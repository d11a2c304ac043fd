module kg_lib_sync_handshake #(
    parameter integer WIDTH = 8,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}},
    parameter [0:0] CLEAR_EITHER = 1'b0
) (
    input  wire             src_clk,
    input  wire             src_rst_n,
    input  wire             src_valid,
    input  wire [WIDTH-1:0] src_data,
    output wire             src_ready,
    input  wire             dst_clk,
    input  wire             dst_rst_n,
    output reg              dst_valid,
    output reg  [WIDTH-1:0] dst_data
);

  // By default the request and acknowledge toggles are cleared only while both sides are in
  // reset at once. A reset of one side alone stops that side and keeps both toggles, so a
  // word in flight is delivered once after the release and the last word is never sent again.
  // With CLEAR_EITHER a reset of either side clears the whole link, and a word in flight is
  // lost, for transfers that must not outlive the other side's state.
  wire link_arst_n = CLEAR_EITHER ? (src_rst_n & dst_rst_n) : (src_rst_n | dst_rst_n);
  wire src_link_n;
  wire dst_link_n;
  wire src_clear_n;
  wire dst_clear_n;

  kg_lib_sync_reset u_src_link_rst (
      .clk(src_clk),
      .arst_n(link_arst_n),
      .rst_n(src_link_n)
  );

  kg_lib_sync_reset u_dst_link_rst (
      .clk(dst_clk),
      .arst_n(link_arst_n),
      .rst_n(dst_link_n)
  );

  // source: hold the word and toggle the request
  reg  [WIDTH-1:0] hold_q;
  reg              req_q;
  reg              src_run_q;
  wire             ack_sync;
  wire             src_take = src_valid & src_ready;

  assign src_ready   = src_run_q & (req_q == ack_sync);

  // by default the link reset can only assert while the source is in reset too
  assign src_clear_n = CLEAR_EITHER ? src_link_n : src_rst_n;
  assign dst_clear_n = CLEAR_EITHER ? dst_link_n : dst_rst_n;

  always @(posedge src_clk or negedge src_clear_n) begin
    if (!src_clear_n) begin
      src_run_q <= 1'b0;
    end else begin
      src_run_q <= src_link_n;
    end
  end

  always @(posedge src_clk or negedge src_link_n) begin
    if (!src_link_n) begin
      req_q <= 1'b0;
    end else if (src_take) begin
      req_q <= ~req_q;
    end
  end

  always @(posedge src_clk) begin
    if (src_take) begin
      hold_q <= src_data;
    end
  end

  // destination: present the word for one cycle, and acknowledge it on the edge at which it
  // is taken, so a destination reset during that cycle leaves it pending
  reg  ack_q;
  wire req_sync;
  wire dst_take = (req_sync != ack_q) & ~dst_valid;

  always @(posedge dst_clk or negedge dst_clear_n) begin
    if (!dst_clear_n) begin
      dst_valid <= 1'b0;
      dst_data  <= RESET_VALUE;
    end else begin
      dst_valid <= dst_take;
      if (dst_take) begin
        dst_data <= hold_q;
      end
    end
  end

  always @(posedge dst_clk or negedge dst_link_n) begin
    if (!dst_link_n) begin
      ack_q <= 1'b0;
    end else if (dst_valid) begin
      ack_q <= ~ack_q;
    end
  end

  kg_lib_sync_bit u_req_sync (
      .clk(dst_clk),
      .rst_n(dst_link_n),
      .d(req_q),
      .q(req_sync)
  );

  kg_lib_sync_bit u_ack_sync (
      .clk(src_clk),
      .rst_n(src_link_n),
      .d(ack_q),
      .q(ack_sync)
  );

endmodule
