module kg_acq_arith (
    clk,
    rst_n,
    start,
    task_id,
    done,
    rate,
    bin_count,
    spacing,
    centre,
    cfar_factor,
    search_start,
    gen_start,
    gen_period,
    peak_value,
    peak_phase,
    peak_bin,
    peak_sum,
    dwell_factor,
    dwell_power,
    dwell_energy,
    cap_freq,
    increment_first,
    increment_step,
    exclusion,
    doppler,
    dwell_phase,
    dwell_increment,
    test_pass,
    test_pass_low
);

  `include "kg_defs.vh"

  parameter integer LOG2_MAX = 14;

  localparam integer SUM_W = 32;
  localparam integer BIN_W = SUM_W + LOG2_MAX;
  localparam integer HALF_W = 16;
  localparam [63:0] CARR_SCALE = 64'd6878665;
  localparam [63:0] RATE_SCALE_4K = 64'd8796093022;
  localparam [63:0] RATE_SCALE_16K = 64'd2199023256;
  localparam [31:0] ROUND_24 = 32'd8388608;

  localparam [1:0] TASK_SETUP = 2'd0;
  localparam [1:0] TASK_CFAR = 2'd1;
  localparam [1:0] TASK_DWELL = 2'd2;
  localparam [1:0] TASK_CONFIRM = 2'd3;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_OP = 3'd1;
  localparam [2:0] ST_OP_WAIT = 3'd2;
  localparam [2:0] ST_COMPARE = 3'd3;
  localparam [2:0] ST_INCREMENT = 3'd4;

  localparam [3:0] OP_CAPF = 4'd0;
  localparam [3:0] OP_F2FIRST = 4'd1;
  localparam [3:0] OP_D0 = 4'd2;
  localparam [3:0] OP_DSTEP = 4'd3;
  localparam [3:0] OP_RHS = 4'd6;
  localparam [3:0] OP_F2PEAK = 4'd7;
  localparam [3:0] OP_DWPHASE = 4'd8;
  localparam [3:0] OP_DWINC = 4'd9;
  localparam [3:0] OP_DWRHS = 4'd10;
  localparam [3:0] OP_RHS_LOW = 4'd11;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [1:0] task_id;
  output reg done;
  input wire rate;
  input wire [7:0] bin_count;
  input wire [15:0] spacing;
  input wire [31:0] centre;
  input wire [7:0] cfar_factor;
  input wire search_start;
  input wire gen_start;
  input wire [KG_CODE_PERIOD_W-1:0] gen_period;
  input wire [SUM_W-1:0] peak_value;
  input wire [LOG2_MAX-1:0] peak_phase;
  input wire [7:0] peak_bin;
  input wire [BIN_W-1:0] peak_sum;
  input wire [7:0] dwell_factor;
  input wire [31:0] dwell_power;
  input wire [31:0] dwell_energy;
  output reg [KG_NCO_W-1:0] cap_freq;
  output reg [KG_NCO_W-1:0] increment_first;
  output reg [KG_NCO_W-1:0] increment_step;
  output reg [15:0] exclusion;
  output reg [31:0] doppler;
  output reg [KG_CPH_W-1:0] dwell_phase;
  output reg [KG_NCO_W-1:0] dwell_increment;
  output reg test_pass;
  output reg test_pass_low;

  // the code period of the job's descriptor, as the generator counts it
  reg code_armed;
  reg [KG_GEN_PERIOD_LAT:1] period_wait;
  reg [KG_CODE_PERIOD_W-1:0] code_period;

  // multiplier and divider
  reg mul_start;
  reg signed [31:0] mul_a;
  reg [63:0] mul_b;
  reg [31:0] mul_c;
  wire mul_done;
  wire signed [95:0] product;
  reg div_start;
  wire [63:0] div_dividend;
  wire div_done;
  wire [63:0] quotient;
  wire [15:0] remainder;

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
      .dividend(div_dividend),
      .divisor(code_period),
      .done(div_done),
      .quotient(quotient),
      .remainder(remainder)
  );

  reg [2:0] state;
  reg [3:0] op;
  reg [31:0] f2;
  reg [63:0] lhs;
  reg [63:0] rhs;
  reg [63:0] lhs_low;
  reg [63:0] rhs_low;
  reg cmp_hi_gt;
  reg cmp_hi_eq;
  reg cmp_lo_ge;
  reg cmp_stage;
  reg cmp_low_hi_gt;
  reg cmp_low_hi_eq;
  reg cmp_low_lo_ge;
  reg [HALF_W:0] increment_low;

  wire [LOG2_MAX:0] cells = rate ? (1 << 14) : (1 << 12);
  wire [LOG2_MAX-1:0] index_mask = cells[LOG2_MAX-1:0] - 1'b1;
  wire [4:0] log2_cells = rate ? 5'd14 : 5'd12;
  wire [LOG2_MAX-1:0] lag_first = (peak_phase + 1'b1) & index_mask;
  wire [LOG2_MAX-1:0] lag_first_back = (cells[LOG2_MAX-1:0] - lag_first) & index_mask;
  wire [95:0] product_u = product;

  // chips times 2^32 / N, the product of a sample count and the code period
  wire [63:0] phase_of_product = {16'd0, product_u[47:0]} << (6'd32 - {1'b0, log2_cells});

  // the parts of wide results that never matter
  wire unused_bits = &{
    1'b0, centre[31], quotient[63:16], remainder, product_u[95:64], phase_of_product[63:48], 1'b0
  };

  // operand selection
  always @(*) begin
    mul_a = 32'sd0;
    mul_b = 64'd0;
    mul_c = 32'd0;
    case (op)
      OP_CAPF: begin
        mul_a = {centre[23:0], 8'd0};
        mul_b = CARR_SCALE;
        mul_c = ROUND_24;
      end
      OP_F2FIRST: begin
        mul_a = 32'sd1 - {24'd0, bin_count};
        mul_b = {48'd0, spacing};
      end
      OP_D0: begin
        mul_a = f2;
        mul_b = rate ? RATE_SCALE_16K : RATE_SCALE_4K;
        mul_c = ROUND_24;
      end
      OP_DSTEP: begin
        mul_a = {15'd0, spacing, 1'b0};
        mul_b = rate ? RATE_SCALE_16K : RATE_SCALE_4K;
        mul_c = ROUND_24;
      end
      OP_RHS: begin
        mul_a = {24'd0, cfar_factor};
        mul_b = {{(64 - BIN_W) {1'b0}}, peak_sum};
      end
      OP_RHS_LOW: begin
        mul_a = {22'd0, cfar_factor, 1'b0} + {24'd0, cfar_factor};
        mul_b = {{(64 - BIN_W) {1'b0}}, peak_sum};
      end
      OP_F2PEAK: begin
        mul_a = {23'd0, peak_bin, 1'b1} - {24'd0, bin_count};
        mul_b = {48'd0, spacing};
      end
      OP_DWPHASE: begin
        mul_a = {{(32 - LOG2_MAX) {1'b0}}, lag_first_back};
        mul_b = {{(64 - KG_CODE_PERIOD_W) {1'b0}}, code_period};
      end
      OP_DWINC: begin
        mul_a = {24'd0, peak_bin};
        mul_b = {32'd0, increment_step};
      end
      default: begin
        mul_a = {24'd0, dwell_factor};
        mul_b = {32'd0, dwell_energy};
      end
    endcase
  end

  // exclusion, formed during the search once the generator has copied the descriptor for the
  // code transform, long before the profile pass reads it
  assign div_dividend = {{(63 - LOG2_MAX) {1'b0}}, cells} +
      {{(64 - KG_CODE_PERIOD_W) {1'b0}}, code_period} - 64'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_armed  <= 1'b0;
      period_wait <= {KG_GEN_PERIOD_LAT{1'b0}};
      code_period <= {KG_CODE_PERIOD_W{1'b0}};
      div_start   <= 1'b0;
      exclusion   <= 16'd0;
    end else begin
      period_wait <= {period_wait[KG_GEN_PERIOD_LAT-1:1], gen_start && code_armed};
      if (search_start) begin
        code_armed <= 1'b1;
      end else if (gen_start) begin
        code_armed <= 1'b0;
      end
      if (period_wait[KG_GEN_PERIOD_LAT]) begin
        code_period <= gen_period;
      end
      div_start <= period_wait[KG_GEN_PERIOD_LAT];
      if (div_done) begin
        exclusion <= quotient[15:0];
      end
    end
  end

  // steps of a task, one multiply each
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      op <= OP_CAPF;
      done <= 1'b0;
      mul_start <= 1'b0;
      cap_freq <= {KG_NCO_W{1'b0}};
      increment_first <= {KG_NCO_W{1'b0}};
      increment_step <= {KG_NCO_W{1'b0}};
      increment_low <= {(HALF_W + 1) {1'b0}};
      dwell_increment <= {KG_NCO_W{1'b0}};
      dwell_phase <= {KG_CPH_W{1'b0}};
      f2 <= 32'd0;
      doppler <= 32'd0;
      lhs <= 64'd0;
      rhs <= 64'd0;
      lhs_low <= 64'd0;
      rhs_low <= 64'd0;
      test_pass <= 1'b0;
      test_pass_low <= 1'b0;
      cmp_hi_gt <= 1'b0;
      cmp_hi_eq <= 1'b0;
      cmp_lo_ge <= 1'b0;
      cmp_stage <= 1'b0;
      cmp_low_hi_gt <= 1'b0;
      cmp_low_hi_eq <= 1'b0;
      cmp_low_lo_ge <= 1'b0;
    end else begin
      done <= 1'b0;
      mul_start <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_OP;
            if (task_id == TASK_CFAR) begin
              lhs <= {32'd0, peak_value} << (log2_cells + 5'd4);
              lhs_low <= {32'd0, peak_value} << (log2_cells + 5'd6);
            end
            case (task_id)
              TASK_SETUP: op <= OP_CAPF;
              TASK_CFAR: op <= OP_RHS;
              TASK_DWELL: op <= OP_DWPHASE;
              TASK_CONFIRM: op <= OP_DWRHS;
              default: op <= OP_DWRHS;
            endcase
          end
        end
        ST_OP: begin
          mul_start <= 1'b1;
          state <= ST_OP_WAIT;
        end
        ST_OP_WAIT: begin
          if (mul_done) begin
            state <= ST_OP;
            case (op)
              OP_CAPF: begin
                cap_freq <= product_u[55:24];
                op <= OP_F2FIRST;
              end
              OP_F2FIRST: begin
                f2 <= product_u[31:0];
                op <= OP_D0;
              end
              OP_D0: begin
                increment_first <= product_u[55:24];
                op <= OP_DSTEP;
              end
              OP_DSTEP: begin
                increment_step <= product_u[55:24];
                done <= 1'b1;
                state <= ST_IDLE;
              end
              OP_RHS: begin
                rhs <= product_u[63:0];
                op  <= OP_RHS_LOW;
              end
              OP_RHS_LOW: begin
                rhs_low <= product_u[63:0];
                op <= OP_F2PEAK;
              end
              OP_F2PEAK: begin
                doppler <= ({centre[30:0], 1'b0} + product_u[31:0]) << 7;
                cmp_stage <= 1'b0;
                state <= ST_COMPARE;
              end
              OP_DWPHASE: begin
                dwell_phase <= phase_of_product[KG_CPH_W-1:0];
                op <= OP_DWINC;
              end
              OP_DWINC: begin
                increment_low <= {1'b0, increment_first[HALF_W-1:0]} +
                    {1'b0, product_u[HALF_W-1:0]};
                state <= ST_INCREMENT;
              end
              default: begin
                rhs <= product_u[63:0];
                lhs <= {28'd0, dwell_power, 4'd0};
                rhs_low <= product_u[63:0];
                lhs_low <= {29'd0, dwell_power, 3'd0};
                cmp_stage <= 1'b0;
                state <= ST_COMPARE;
              end
            endcase
          end
        end

        // left side at least the right side, in two stages of 32 bits, for the test and for its
        // second form: three quarters of the CFAR factor, or twice the dwell factor
        ST_COMPARE: begin
          cmp_stage <= 1'b1;
          cmp_hi_gt <= lhs[63:32] > rhs[63:32];
          cmp_hi_eq <= lhs[63:32] == rhs[63:32];
          cmp_lo_ge <= lhs[31:0] >= rhs[31:0];
          cmp_low_hi_gt <= lhs_low[63:32] > rhs_low[63:32];
          cmp_low_hi_eq <= lhs_low[63:32] == rhs_low[63:32];
          cmp_low_lo_ge <= lhs_low[31:0] >= rhs_low[31:0];
          if (cmp_stage) begin
            test_pass <= cmp_hi_gt || (cmp_hi_eq && cmp_lo_ge);
            test_pass_low <= cmp_low_hi_gt || (cmp_low_hi_eq && cmp_low_lo_ge);
            done <= 1'b1;
            state <= ST_IDLE;
          end
        end

        // dwell increment, the high half with the carry of the low half
        ST_INCREMENT: begin
          dwell_increment <= {
            increment_first[KG_NCO_W-1:HALF_W] + product_u[HALF_W+:HALF_W] +
                {{(HALF_W - 1) {1'b0}}, increment_low[HALF_W]},
            increment_low[HALF_W-1:0]
          };
          done <= 1'b1;
          state <= ST_IDLE;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

endmodule
