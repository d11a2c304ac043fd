module kg_ic_products (
    clk,
    rst_n,
    clear,
    in_valid,
    y_i,
    y_q,
    u_i,
    u_q,
    v_ii,
    v_qi,
    v_qq,
    v_iq,
    w_ii,
    w_iq,
    w_qq,
    w_qi,
    g_valid,
    g_i,
    g_q,
    p_i,
    p_q
);

  localparam integer Y_W = 15;
  localparam integer U_W = 16;
  localparam integer W_W = 18;
  localparam integer CHUNKS = 4;
  localparam integer CHUNK_W = 4;
  localparam integer TERMS = 2 * CHUNKS;
  localparam integer G_PART_W = Y_W + CHUNK_W + 1;
  localparam integer G_W = Y_W + U_W + 1;
  localparam integer G_LOW_W = 16;
  localparam integer W_LOW_W = 9;
  localparam integer W_PIECE_W = W_LOW_W + 1;
  localparam integer P_PART_W = W_PIECE_W + CHUNK_W + 1;
  localparam integer P_PARTS = 2 * CHUNKS;
  localparam integer P_W = 35;
  localparam integer P_LOW_W = 17;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire [Y_W-1:0] y_i;
  input wire [Y_W-1:0] y_q;
  input wire [U_W-1:0] u_i;
  input wire [U_W-1:0] u_q;
  input wire [U_W-1:0] v_ii;
  input wire [U_W-1:0] v_qi;
  input wire [U_W-1:0] v_qq;
  input wire [U_W-1:0] v_iq;
  input wire [W_W-1:0] w_ii;
  input wire [W_W-1:0] w_iq;
  input wire [W_W-1:0] w_qq;
  input wire [W_W-1:0] w_qi;
  output wire g_valid;
  output wire [G_W-1:0] g_i;
  output wire [G_W-1:0] g_q;
  output wire [P_W-1:0] p_i;
  output wire [P_W-1:0] p_q;

  // the filter state is cut into four-bit pieces, so a stage holds one 18 x 5 multiply
  function signed [CHUNK_W:0] piece;
    input [U_W-1:0] value;
    input integer k;
    begin
      if (k == CHUNKS - 1) piece = {value[U_W-1], value[U_W-1-:CHUNK_W]};
      else piece = {1'b0, value[k*CHUNK_W+:CHUNK_W]};
    end
  endfunction

  // the coefficient is cut into two halves for the same reason
  function signed [W_PIECE_W-1:0] half;
    input [W_W-1:0] value;
    input integer h;
    begin
      if (h == 1) half = {value[W_W-1], value[W_W-1:W_LOW_W]};
      else half = {1'b0, value[W_LOW_W-1:0]};
    end
  endfunction

  wire signed [Y_W-1:0] y_i_signed = y_i;
  wire signed [Y_W-1:0] y_q_signed = y_q;

  // partial products: y conj(U) from the old filter state, and the coefficient times the new
  // filter state V
  reg part_valid;
  reg [CHUNKS*G_PART_W-1:0] b_ii;
  reg [CHUNKS*G_PART_W-1:0] b_qq;
  reg [CHUNKS*G_PART_W-1:0] b_qi;
  reg [CHUNKS*G_PART_W-1:0] b_iq;
  reg [P_PARTS*P_PART_W-1:0] f_ii;
  reg [P_PARTS*P_PART_W-1:0] f_qq;
  reg [P_PARTS*P_PART_W-1:0] f_iq;
  reg [P_PARTS*P_PART_W-1:0] f_qi;
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid <= 1'b0;
      b_ii <= {(CHUNKS * G_PART_W) {1'b0}};
      b_qq <= {(CHUNKS * G_PART_W) {1'b0}};
      b_qi <= {(CHUNKS * G_PART_W) {1'b0}};
      b_iq <= {(CHUNKS * G_PART_W) {1'b0}};
      f_ii <= {(P_PARTS * P_PART_W) {1'b0}};
      f_qq <= {(P_PARTS * P_PART_W) {1'b0}};
      f_iq <= {(P_PARTS * P_PART_W) {1'b0}};
      f_qi <= {(P_PARTS * P_PART_W) {1'b0}};
    end else begin
      part_valid <= in_valid & ~clear;
      if (in_valid) begin
        for (k = 0; k < CHUNKS; k = k + 1) begin
          b_ii[k*G_PART_W+:G_PART_W] <= y_i_signed * piece(u_i, k);
          b_qq[k*G_PART_W+:G_PART_W] <= y_q_signed * piece(u_q, k);
          b_qi[k*G_PART_W+:G_PART_W] <= y_q_signed * piece(u_i, k);
          b_iq[k*G_PART_W+:G_PART_W] <= y_i_signed * piece(u_q, k);
          f_ii[k*P_PART_W+:P_PART_W] <= half(w_ii, 0) * piece(v_ii, k);
          f_qq[k*P_PART_W+:P_PART_W] <= half(w_qq, 0) * piece(v_qq, k);
          f_iq[k*P_PART_W+:P_PART_W] <= half(w_iq, 0) * piece(v_iq, k);
          f_qi[k*P_PART_W+:P_PART_W] <= half(w_qi, 0) * piece(v_qi, k);
          f_ii[(k+CHUNKS)*P_PART_W+:P_PART_W] <= half(w_ii, 1) * piece(v_ii, k);
          f_qq[(k+CHUNKS)*P_PART_W+:P_PART_W] <= half(w_qq, 1) * piece(v_qq, k);
          f_iq[(k+CHUNKS)*P_PART_W+:P_PART_W] <= half(w_iq, 1) * piece(v_iq, k);
          f_qi[(k+CHUNKS)*P_PART_W+:P_PART_W] <= half(w_qi, 1) * piece(v_qi, k);
        end
      end
    end
  end

  // stages c and g: each sum of partial products over two cycles; a difference adds the
  // complement of each term and one per term
  wire [  TERMS*G_W-1:0] g_i_terms;
  wire [  TERMS*G_W-1:0] g_q_terms;
  wire [P_PARTS*P_W-1:0] p_ii_terms;
  wire [P_PARTS*P_W-1:0] p_qq_terms;
  wire [P_PARTS*P_W-1:0] p_iq_terms;
  wire [P_PARTS*P_W-1:0] p_qi_terms;

  genvar c;
  generate
    for (c = 0; c < CHUNKS; c = c + 1) begin : g_terms
      wire signed [G_PART_W-1:0] ii = b_ii[c*G_PART_W+:G_PART_W];
      wire signed [G_PART_W-1:0] qq = b_qq[c*G_PART_W+:G_PART_W];
      wire signed [G_PART_W-1:0] qi = b_qi[c*G_PART_W+:G_PART_W];
      wire signed [G_PART_W-1:0] iq = b_iq[c*G_PART_W+:G_PART_W];
      wire [G_W-1:0] ii_wide = {{(G_W - G_PART_W) {ii[G_PART_W-1]}}, ii};
      wire [G_W-1:0] qq_wide = {{(G_W - G_PART_W) {qq[G_PART_W-1]}}, qq};
      wire [G_W-1:0] qi_wide = {{(G_W - G_PART_W) {qi[G_PART_W-1]}}, qi};
      wire [G_W-1:0] iq_wide = {{(G_W - G_PART_W) {iq[G_PART_W-1]}}, iq};
      wire [G_W-1:0] ii_term = ii_wide << (c * CHUNK_W);
      wire [G_W-1:0] qq_term = qq_wide << (c * CHUNK_W);
      wire [G_W-1:0] qi_term = qi_wide << (c * CHUNK_W);
      wire [G_W-1:0] iq_term = iq_wide << (c * CHUNK_W);

      assign g_i_terms[c*G_W+:G_W] = ii_term;
      assign g_i_terms[(c+CHUNKS)*G_W+:G_W] = qq_term;
      assign g_q_terms[c*G_W+:G_W] = qi_term;
      assign g_q_terms[(c+CHUNKS)*G_W+:G_W] = ~iq_term;
    end

    for (c = 0; c < P_PARTS; c = c + 1) begin : g_p_terms
      localparam integer SHIFT = (c % CHUNKS) * CHUNK_W + (c / CHUNKS) * W_LOW_W;
      wire [P_PART_W-1:0] pii = f_ii[c*P_PART_W+:P_PART_W];
      wire [P_PART_W-1:0] pqq = f_qq[c*P_PART_W+:P_PART_W];
      wire [P_PART_W-1:0] piq = f_iq[c*P_PART_W+:P_PART_W];
      wire [P_PART_W-1:0] pqi = f_qi[c*P_PART_W+:P_PART_W];
      wire [P_W-1:0] pii_wide = {{(P_W - P_PART_W) {pii[P_PART_W-1]}}, pii};
      wire [P_W-1:0] pqq_wide = {{(P_W - P_PART_W) {pqq[P_PART_W-1]}}, pqq};
      wire [P_W-1:0] piq_wide = {{(P_W - P_PART_W) {piq[P_PART_W-1]}}, piq};
      wire [P_W-1:0] pqi_wide = {{(P_W - P_PART_W) {pqi[P_PART_W-1]}}, pqi};

      assign p_ii_terms[c*P_W+:P_W] = pii_wide << SHIFT;
      assign p_qq_terms[c*P_W+:P_W] = ~(pqq_wide << SHIFT);
      assign p_iq_terms[c*P_W+:P_W] = piq_wide << SHIFT;
      assign p_qi_terms[c*P_W+:P_W] = pqi_wide << SHIFT;
    end
  endgenerate

  wire unused_g_q_valid;
  wire unused_p_i_valid;
  wire unused_p_q_valid;
  localparam [3:0] NO_CARRY = 4'd0;
  localparam [3:0] NEGATED = CHUNKS[3:0];
  localparam [3:0] P_NEGATED = P_PARTS[3:0];

  kg_ic_sum #(
      .N(TERMS),
      .W(G_W),
      .LOW_W(G_LOW_W)
  ) u_g_i (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(part_valid),
      .in_terms(g_i_terms),
      .in_carry(NO_CARRY),
      .out_valid(g_valid),
      .out_sum(g_i)
  );

  kg_ic_sum #(
      .N(TERMS),
      .W(G_W),
      .LOW_W(G_LOW_W)
  ) u_g_q (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(part_valid),
      .in_terms(g_q_terms),
      .in_carry(NEGATED),
      .out_valid(unused_g_q_valid),
      .out_sum(g_q)
  );

  // the coefficient products take two levels of sums, ready in the sixth cycle
  wire [P_W-1:0] p_ii_sum;
  wire [P_W-1:0] p_qq_sum;
  wire [P_W-1:0] p_iq_sum;
  wire [P_W-1:0] p_qi_sum;
  wire p_part_valid;
  wire unused_p_qq_valid;
  wire unused_p_iq_valid;
  wire unused_p_qi_valid;

  kg_ic_sum #(
      .N(P_PARTS),
      .W(P_W),
      .LOW_W(P_LOW_W)
  ) u_p_ii (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(part_valid),
      .in_terms(p_ii_terms),
      .in_carry(NO_CARRY),
      .out_valid(p_part_valid),
      .out_sum(p_ii_sum)
  );

  kg_ic_sum #(
      .N(P_PARTS),
      .W(P_W),
      .LOW_W(P_LOW_W)
  ) u_p_qq (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(part_valid),
      .in_terms(p_qq_terms),
      .in_carry(P_NEGATED),
      .out_valid(unused_p_qq_valid),
      .out_sum(p_qq_sum)
  );

  kg_ic_sum #(
      .N(P_PARTS),
      .W(P_W),
      .LOW_W(P_LOW_W)
  ) u_p_iq (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(part_valid),
      .in_terms(p_iq_terms),
      .in_carry(NO_CARRY),
      .out_valid(unused_p_iq_valid),
      .out_sum(p_iq_sum)
  );

  kg_ic_sum #(
      .N(P_PARTS),
      .W(P_W),
      .LOW_W(P_LOW_W)
  ) u_p_qi (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(part_valid),
      .in_terms(p_qi_terms),
      .in_carry(NO_CARRY),
      .out_valid(unused_p_qi_valid),
      .out_sum(p_qi_sum)
  );

  kg_ic_sum #(
      .N(2),
      .W(P_W),
      .LOW_W(P_LOW_W)
  ) u_p_i (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(p_part_valid),
      .in_terms({p_qq_sum, p_ii_sum}),
      .in_carry(NO_CARRY),
      .out_valid(unused_p_i_valid),
      .out_sum(p_i)
  );

  kg_ic_sum #(
      .N(2),
      .W(P_W),
      .LOW_W(P_LOW_W)
  ) u_p_q (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(p_part_valid),
      .in_terms({p_qi_sum, p_iq_sum}),
      .in_carry(NO_CARRY),
      .out_valid(unused_p_q_valid),
      .out_sum(p_q)
  );

endmodule
