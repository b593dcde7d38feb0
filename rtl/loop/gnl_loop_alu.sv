// Two-stage 48-bit ALU. The adder is split into 24-bit halves, the low half
// and the shifts in the first stage and the high half, saturation and the
// selects in the second.
module gnl_loop_alu
  import gnl_loop_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_valid,
    input  uop_e                    i_op,
    input  data_t                   i_a,
    input  data_t                   i_b,
    input  data_t                   i_c,
    input  logic signed [IMM_W-1:0] i_imm,
    input  logic        [ RA_W-1:0] i_rd,
    output logic                    o_valid,
    output logic        [ RA_W-1:0] o_rd,
    output data_t                   o_result
);

  localparam int unsigned HW = DW / 2;
  localparam data_t MAX_VAL = {1'b0, {(DW - 1) {1'b1}}};
  localparam data_t MIN_VAL = {1'b1, {(DW - 1) {1'b0}}};

  typedef enum logic [2:0] {
    K_SUM,
    K_SUM_WRAP,
    K_DIRECT,
    K_MIN,
    K_MAX,
    K_SLT,
    K_RANGE
  } kind_e;

  // Operand registers
  logic                    valid_r;
  uop_e                    op_r;
  data_t                   a_r;
  data_t                   b_r;
  data_t                   c_r;
  logic signed [IMM_W-1:0] imm_r;
  logic        [ RA_W-1:0] rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
    op_r  <= i_op;
    a_r   <= i_a;
    b_r   <= i_b;
    c_r   <= i_c;
    imm_r <= i_imm;
    rd_r  <= i_rd;
  end

  // Stage A: adder inputs, low half, shifts and direct results
  data_t        add_x;
  data_t        add_y;
  logic         carry_in;
  kind_e        kind;
  data_t        direct;
  logic  [ 5:0] shamt;
  data_t        imm_ext;
  data_t        range_lo;
  data_t        range_hi;
  logic  [HW:0] low_sum;

  assign imm_ext = data_t'(imm_r);
  assign shamt   = (op_r == U_SRAV || op_r == U_SLLV) ? b_r[5:0] : imm_r[5:0];

  always_comb begin
    add_x    = a_r;
    add_y    = '0;
    carry_in = 1'b0;
    kind     = K_DIRECT;
    direct   = '0;
    range_lo = '0;
    range_hi = '0;
    case (op_r)
      U_ADD, U_ADDW: begin
        add_y = b_r;
        kind  = (op_r == U_ADDW) ? K_SUM_WRAP : K_SUM;
      end
      U_ADDI: begin
        add_y = imm_ext;
        kind  = K_SUM;
      end
      U_SUB, U_SUBW, U_MIN, U_MAX, U_SLT: begin
        add_y    = ~b_r;
        carry_in = 1'b1;
        case (op_r)
          U_SUB:   kind = K_SUM;
          U_SUBW:  kind = K_SUM_WRAP;
          U_MIN:   kind = K_MIN;
          U_MAX:   kind = K_MAX;
          default: kind = K_SLT;
        endcase
      end
      U_ABS, U_SGN: begin
        if ((op_r == U_ABS) ? a_r[DW-1] : b_r[DW-1]) begin
          add_x    = '0;
          add_y    = ~a_r;
          carry_in = 1'b1;
        end
        kind = K_SUM;
      end
      U_SAT: begin
        range_lo = {DW{1'b1}} << (imm_r[5:0] - 1'b1);
        range_hi = ~range_lo;
        kind     = K_RANGE;
      end
      U_SATU: begin
        range_hi = ~({DW{1'b1}} << imm_r[5:0]);
        range_lo = '0;
        kind     = K_RANGE;
      end
      U_LI: direct = imm_ext;
      U_MOVF: direct = a_r;
      U_SRA, U_SRAV: direct = a_r >>> shamt;
      U_SLL, U_SLLV: direct = a_r <<< shamt;
      U_ANDI: direct = a_r & imm_ext;
      U_OR: direct = a_r | b_r;
      U_AND: direct = a_r & b_r;
      U_SEQ: direct = data_t'(a_r == b_r);
      U_MASK: direct = (b_r != '0) ? a_r : '0;
      U_CMOV: direct = (b_r != '0) ? a_r : c_r;
      default: direct = '0;
    endcase
    low_sum = {1'b0, add_x[HW-1:0]} + {1'b0, add_y[HW-1:0]} + (HW + 1)'(carry_in);
  end

  // Stage A registers
  logic             valid_a_r;
  kind_e            kind_a_r;
  logic  [RA_W-1:0] rd_a_r;
  data_t            x_a_r;
  data_t            y_a_r;
  logic  [    HW:0] low_a_r;
  data_t            direct_a_r;
  data_t            a_a_r;
  data_t            b_a_r;
  logic             over_hi_a_r;
  logic             under_lo_a_r;
  data_t            range_lo_a_r;
  data_t            range_hi_a_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_a_r <= 1'b0;
    end else begin
      valid_a_r <= valid_r;
    end
    kind_a_r     <= kind;
    rd_a_r       <= rd_r;
    x_a_r        <= add_x;
    y_a_r        <= add_y;
    low_a_r      <= low_sum;
    direct_a_r   <= direct;
    a_a_r        <= a_r;
    b_a_r        <= b_r;
    over_hi_a_r  <= !a_r[DW-1] && ((a_r & ~range_hi) != '0);
    under_lo_a_r <= a_r[DW-1] && ((op_r == U_SATU) || ((a_r & ~range_hi) != ~range_hi));
    range_lo_a_r <= range_lo;
    range_hi_a_r <= range_hi;
  end

  // Stage B: high half, overflow and selects
  logic  [HW-1:0] high_sum;
  data_t          sum;
  logic           overflow;
  logic           less;

  always_comb begin
    high_sum = x_a_r[DW-1:HW] + y_a_r[DW-1:HW] + HW'(low_a_r[HW]);
    sum      = {high_sum, low_a_r[HW-1:0]};
    overflow = (x_a_r[DW-1] == y_a_r[DW-1]) && (sum[DW-1] != x_a_r[DW-1]);
    less     = sum[DW-1] ^ overflow;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_a_r;
    end
    o_rd <= rd_a_r;
    case (kind_a_r)
      K_SUM: begin
        if (!overflow) begin
          o_result <= sum;
        end else begin
          o_result <= x_a_r[DW-1] ? MIN_VAL : MAX_VAL;
        end
      end
      K_SUM_WRAP: o_result <= sum;
      K_MIN: o_result <= less ? a_a_r : b_a_r;
      K_MAX: o_result <= less ? b_a_r : a_a_r;
      K_SLT: o_result <= data_t'(less);
      K_RANGE: begin
        if (over_hi_a_r) begin
          o_result <= range_hi_a_r;
        end else if (under_lo_a_r) begin
          o_result <= range_lo_a_r;
        end else begin
          o_result <= a_a_r;
        end
      end
      default: o_result <= direct_a_r;
    endcase
  end

endmodule
