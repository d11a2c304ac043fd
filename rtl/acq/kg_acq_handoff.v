module kg_acq_handoff (
    clk,
    rst_n,
    clear,
    start,
    log2_cells,
    doppler,
    peak_back,
    band_period,
    band_rate,
    band_aid,
    origin,
    block_now,
    ho_lead,
    capture_gen,
    done,
    status,
    start_block,
    ho_valid,
    ho_timeline_gen,
    ho_block,
    ho_code_phase,
    ho_code_rate,
    ho_carr_phase,
    ho_carr_rate,
    ho_resp_valid,
    ho_resp_status
);

  `include "kg_defs.vh"

  parameter integer LOG2_MAX = 14;

  localparam integer BLOCK_W = 37;
  localparam integer HALF_W = 16;
  localparam [63:0] CARR_SCALE = 64'd6878665;
  localparam [31:0] ROUND_24 = 32'd8388608;
  localparam [31:0] ROUND_16 = 32'd32768;
  localparam [4:0] HO_TIMEOUT = 5'd16;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_OP = 4'd1;
  localparam [3:0] ST_OP_WAIT = 4'd2;
  localparam [3:0] ST_RATE_HIGH = 4'd3;
  localparam [3:0] ST_DELTA = 4'd4;
  localparam [3:0] ST_PHASE_ADD = 4'd5;
  localparam [3:0] ST_SEND = 4'd6;
  localparam [3:0] ST_WAIT = 4'd7;

  localparam [2:0] OP_CARR = 3'd0;
  localparam [2:0] OP_AID = 3'd1;
  localparam [2:0] OP_PHI0 = 3'd2;
  localparam [2:0] OP_CP = 3'd3;
  localparam [2:0] OP_CPH = 3'd4;
  localparam [2:0] OP_MOD = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;
  input wire [4:0] log2_cells;
  input wire [31:0] doppler;
  input wire [LOG2_MAX-1:0] peak_back;
  input wire [15:0] band_period;
  input wire [31:0] band_rate;
  input wire [15:0] band_aid;
  input wire [KG_ORIGIN_W-1:0] origin;
  input wire [KG_CNT_W-KG_BLK_LOG2-1:0] block_now;
  input wire [7:0] ho_lead;
  input wire [KG_GEN_W-1:0] capture_gen;
  output reg done;
  output reg [2:0] status;
  output reg [BLOCK_W-1:0] start_block;
  output reg ho_valid;
  output reg [KG_GEN_W-1:0] ho_timeline_gen;
  output reg [KG_BLK_W-1:0] ho_block;
  output reg [KG_CPH_W-1:0] ho_code_phase;
  output reg [KG_NCO_W-1:0] ho_code_rate;
  output reg [KG_NCO_W-1:0] ho_carr_phase;
  output reg [KG_NCO_W-1:0] ho_carr_rate;
  input wire ho_resp_valid;
  input wire [KG_HO_ST_W-1:0] ho_resp_status;

  // arithmetic units
  reg mul_start;
  reg signed [31:0] mul_a;
  reg [63:0] mul_b;
  reg [31:0] mul_c;
  wire mul_done;
  wire signed [95:0] product;
  reg div_start;
  wire div_done;
  wire [63:0] quotient;
  wire [15:0] remainder;
  reg [47:0] cp_whole;

  kg_acq_mul u_mul (
      .clk(clk),
      .rst_n(rst_n),
      .start(mul_start),
      .a(mul_a),
      .b(mul_b),
      .c(mul_c),
      .done(mul_done),
      .product(product)
  );

  kg_acq_div u_div (
      .clk(clk),
      .rst_n(rst_n),
      .start(div_start),
      .dividend({16'd0, cp_whole}),
      .divisor(band_period),
      .done(div_done),
      .quotient(quotient),
      .remainder(remainder)
  );

  reg [3:0] state;
  reg [2:0] op;
  reg [63:0] delta;
  reg delta_borrow;
  reg [47:0] phi0;
  reg [31:0] cp_frac;
  reg [32:0] frac_sum;
  reg [32:0] whole_lo;
  reg [HALF_W:0] rate_low;
  reg [2:0] add_stage;
  reg block_carry;
  reg [4:0] ho_wait;

  wire [95:0] product_u = product;
  wire [63:0] block_start = {start_block, 27'd0};

  // chips times 2^32 / N, the product of a sample count and the code period
  wire [63:0] phase_of_product = {16'd0, product_u[47:0]} << (6'd32 - {1'b0, log2_cells});

  // the parts of wide results that never matter
  wire unused_bits = &{1'b0, quotient, phase_of_product[63:48], 1'b0};

  // operand selection
  always @(*) begin
    mul_a = 32'sd0;
    mul_b = 64'd0;
    mul_c = 32'd0;
    case (op)
      OP_CARR: begin
        mul_a = doppler;
        mul_b = CARR_SCALE;
        mul_c = ROUND_24;
      end
      OP_AID: begin
        mul_a = doppler;
        mul_b = {48'd0, band_aid};
        mul_c = ROUND_24;
      end
      OP_PHI0: begin
        mul_a = {{(32 - LOG2_MAX) {1'b0}}, peak_back};
        mul_b = {48'd0, band_period};
      end
      OP_CP: begin
        mul_a = ho_code_rate;
        mul_b = delta;
        mul_c = ROUND_16;
      end
      OP_CPH: begin
        mul_a = ho_carr_rate;
        mul_b = delta;
        mul_c = ROUND_16;
      end
      default: begin
        mul_a = 32'sd0;
      end
    endcase
  end

  // handoff sequence: rates, start block and interval, phases, then the command
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      op <= OP_CARR;
      done <= 1'b0;
      status <= 3'd0;
      mul_start <= 1'b0;
      div_start <= 1'b0;
      start_block <= {BLOCK_W{1'b0}};
      block_carry <= 1'b0;
      delta <= 64'd0;
      delta_borrow <= 1'b0;
      phi0 <= 48'd0;
      cp_frac <= 32'd0;
      cp_whole <= 48'd0;
      frac_sum <= 33'd0;
      whole_lo <= 33'd0;
      rate_low <= {(HALF_W + 1) {1'b0}};
      add_stage <= 3'd0;
      ho_wait <= 5'd0;
      ho_valid <= 1'b0;
      ho_timeline_gen <= {KG_GEN_W{1'b0}};
      ho_block <= {KG_BLK_W{1'b0}};
      ho_code_phase <= {KG_CPH_W{1'b0}};
      ho_code_rate <= {KG_NCO_W{1'b0}};
      ho_carr_phase <= {KG_NCO_W{1'b0}};
      ho_carr_rate <= {KG_NCO_W{1'b0}};
    end else begin
      done <= 1'b0;
      mul_start <= 1'b0;
      div_start <= 1'b0;
      ho_valid <= 1'b0;
      if (clear) begin
        start_block <= {BLOCK_W{1'b0}};
      end
      case (state)
        ST_IDLE: begin
          if (start) begin
            op <= OP_CARR;
            state <= ST_OP;
          end
        end

        // one multiply or division, then the next step
        ST_OP: begin
          if (op == OP_MOD) begin
            div_start <= 1'b1;
          end else begin
            mul_start <= 1'b1;
          end
          state <= ST_OP_WAIT;
        end
        ST_OP_WAIT: begin
          if (mul_done || div_done) begin
            state <= ST_OP;
            case (op)
              OP_CARR: begin
                ho_carr_rate <= product_u[55:24];
                op <= OP_AID;
              end
              OP_AID: begin
                rate_low <= {1'b0, band_rate[HALF_W-1:0]} + {1'b0, product_u[24+:HALF_W]};
                state <= ST_RATE_HIGH;
              end
              OP_PHI0: begin
                phi0 <= phase_of_product[KG_CPH_W-1:0];
                state <= ST_DELTA;
                add_stage <= 3'd0;
              end
              OP_CP: begin
                cp_frac <= product_u[47:16];
                cp_whole <= product_u[95:48];
                op <= OP_CPH;
              end
              OP_CPH: begin
                ho_carr_phase <= product_u[47:16];
                state <= ST_PHASE_ADD;
                add_stage <= 3'd0;
              end
              default: begin
                ho_code_phase <= {remainder, frac_sum[31:0]};
                state <= ST_SEND;
              end
            endcase
          end
        end

        // code rate, the high half with the carry of the low half
        ST_RATE_HIGH: begin
          ho_code_rate <= {
            band_rate[31:HALF_W] + product_u[24+HALF_W+:HALF_W] + {{(HALF_W - 1) {1'b0}}, rate_low[HALF_W]},
            rate_low[HALF_W-1:0]
          };
          op <= OP_PHI0;
          state <= ST_OP;
        end

        // start block in two halves, then the interval from the origin in three parts
        ST_DELTA: begin
          add_stage <= add_stage + 1'b1;
          case (add_stage)
            3'd0: begin
              {block_carry, start_block[18:0]} <= {1'b0, block_now[18:0]} + {12'd0, ho_lead};
            end
            3'd1: begin
              start_block[BLOCK_W-1:19] <= block_now[BLOCK_W-1:19] +
                  {{(BLOCK_W - 20) {1'b0}}, block_carry};
            end
            3'd2: begin
              {delta_borrow, delta[31:0]} <= {1'b0, block_start[31:0]} - {1'b0, origin[31:0]};
            end
            3'd3: begin
              {delta_borrow, delta[47:32]} <= {1'b0, block_start[47:32]} - {1'b0, origin[47:32]} -
                  {16'd0, delta_borrow};
            end
            default: begin
              delta[63:48] <= block_start[63:48] - origin[63:48] - {15'd0, delta_borrow};
              op <= OP_CP;
              state <= ST_OP;
            end
          endcase
        end
        ST_PHASE_ADD: begin
          add_stage <= add_stage + 1'b1;
          case (add_stage)
            3'd0: frac_sum <= {1'b0, cp_frac} + {1'b0, phi0[31:0]};
            3'd1: whole_lo <= {1'b0, cp_whole[31:0]} + {17'd0, phi0[47:32]} + {32'd0, frac_sum[32]};
            default: begin
              cp_whole <= {cp_whole[47:32] + {15'd0, whole_lo[32]}, whole_lo[31:0]};
              op <= OP_MOD;
              state <= ST_OP;
            end
          endcase
        end

        // command and answer
        ST_SEND: begin
          ho_valid <= 1'b1;
          ho_timeline_gen <= capture_gen;
          ho_block <= start_block[KG_BLK_W-1:0];
          ho_wait <= 5'd0;
          state <= ST_WAIT;
        end
        ST_WAIT: begin
          ho_wait <= ho_wait + 1'b1;
          if (ho_resp_valid) begin
            status <= ho_resp_status;
            done   <= 1'b1;
            state  <= ST_IDLE;
          end else if (ho_wait == HO_TIMEOUT) begin
            status <= KG_HO_REFUSED_BUSY[2:0];
            done   <= 1'b1;
            state  <= ST_IDLE;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
