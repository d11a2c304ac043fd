module kg_lib_sync_handshake #(
    parameter integer WIDTH = 8,
    parameter [WIDTH-1:0] RESET_VALUE = {WIDTH{1'b0}}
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

  // source: hold the word and toggle the request
  reg  [WIDTH-1:0] hold_q;
  reg              req_q;
  reg  [      1:0] armed_q;
  wire             ack_sync;

  // the acknowledge synchronizer is reset to zero, so a source leaving reset waits until it
  // has seen the real acknowledge before it changes the held word
  assign src_ready = armed_q[1] & (req_q == ack_sync);

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      armed_q <= 2'b00;
    end else begin
      armed_q <= {armed_q[0], 1'b1};
    end
  end

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      req_q <= 1'b0;
    end else if (src_valid && src_ready) begin
      req_q <= ~req_q;
    end
  end

  // the held word has no reset: a source reset can toggle the request, and the
  // destination then takes the last word sent again rather than a reset value
  always @(posedge src_clk) begin
    if (src_valid && src_ready) begin
      hold_q <= src_data;
    end
  end

  // destination: take the word on a request edge and return it as the acknowledge
  reg  ack_q;
  wire req_sync;

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      ack_q     <= 1'b0;
      dst_valid <= 1'b0;
      dst_data  <= RESET_VALUE;
    end else begin
      ack_q     <= req_sync;
      dst_valid <= (req_sync != ack_q);
      if (req_sync != ack_q) begin
        dst_data <= hold_q;
      end
    end
  end

  kg_lib_sync_bit u_req_sync (
      .clk(dst_clk),
      .rst_n(dst_rst_n),
      .d(req_q),
      .q(req_sync)
  );

  kg_lib_sync_bit u_ack_sync (
      .clk(src_clk),
      .rst_n(src_rst_n),
      .d(ack_q),
      .q(ack_sync)
  );

endmodule
