// Adaptive complex notch, one stage of the cascade in gnl_imit.
//
// Each input sample opens a three-cycle window, and every register of the
// filter and its frequency loop moves only in a fixed cycle of a window or of
// the two cycles after it, so the result depends on the sample sequence and
// never on the gaps between samples. Four multipliers are shared across the
// window: the pole products in its first cycle, the zero products in its
// second, and the gradient and input power products in its third. The centre
// frequency follows a phase-gradient LMS rule, and an iterative CORDIC that
// takes one step per window cycle turns it into new coefficients every sixth
// window.
module gnl_imit_notch
  import gnl_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_en,
    input  logic                        i_track,
    input  logic        [NOTCH_F_W-1:0] i_freq_init,
    input  logic        [          3:0] i_mu_log2,
    input  logic        [          3:0] i_rho_log2,
    input  logic                        i_valid,
    input  logic signed [         15:0] i_re,
    input  logic signed [         15:0] i_im,
    output logic                        o_valid,
    output logic signed [         15:0] o_re,
    output logic signed [         15:0] o_im,
    output logic        [NOTCH_F_W-1:0] o_freq,
    output logic        [         15:0] o_depth
);

  localparam int unsigned X_W = 16;
  localparam int unsigned V_W = 17;
  localparam int unsigned U_W = 18;
  localparam int unsigned C_W = 16;
  localparam int unsigned C_FRAC = 14;
  localparam int unsigned HALF_W = 25;
  localparam int unsigned PROD_W = 34;
  localparam int unsigned SUM_W = 36;
  localparam int unsigned SQ_W = 12;
  localparam int unsigned SQ_HALF_W = 21;
  localparam int unsigned W_W = 32;
  localparam int unsigned CORDIC_W = 20;
  localparam int unsigned ANGLE_W = 24;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned FRAME_W = 5;
  localparam int unsigned FRAME_ROUND = 0;
  localparam int unsigned FRAME_REFRESH = 1;
  localparam int unsigned FRAME_LOAD = 2;
  localparam int unsigned FRAME_LAST = 17;
  localparam int unsigned POWER_W = 32;
  localparam int unsigned POWER_LOG2 = 10;
  localparam int unsigned MSB_W = 5;
  localparam int unsigned LOG_W = 13;
  localparam int unsigned DEPTH_STAGES = 7;
  localparam int unsigned RHO_MIN = 1;
  localparam int unsigned RHO_MAX = 12;

  localparam logic signed [CORDIC_W-1:0] CORDIC_X0 = 20'sd159188;
  localparam logic signed [SUM_W-1:0] HALF_LSB = SUM_W'(1) <<< (C_FRAC - 1);

  // Shared multipliers and their products in each window cycle
  //   M_RR: c_re y_re, z0_re x_re, y_re vg_im
  //   M_II: c_im y_im, z0_im x_im, y_im vg_re
  //   M_RI: c_re y_im, z0_re x_im, (x_re >> 4)^2
  //   M_IR: c_im y_re, z0_im x_re, (x_im >> 4)^2
  typedef enum int unsigned {
    M_RR,
    M_II,
    M_RI,
    M_IR,
    NUM_MUL
  } mul_e;

  typedef enum logic [1:0] {
    SLOT_POLE,
    SLOT_ZERO,
    SLOT_GRAD
  } slot_e;

  // Output power squares
  typedef enum int unsigned {
    SQ_YR,
    SQ_YI,
    NUM_SQ
  } square_e;

  // A 16 x 17 product is split at bit 8 of the second operand
  function automatic logic signed [HALF_W-1:0] half_hi(input logic signed [C_W-1:0] a,
                                                       input logic [V_W-9:0] upper);
    return HALF_W'(a) * HALF_W'($signed(upper));
  endfunction

  function automatic logic signed [HALF_W-1:0] half_lo(input logic signed [C_W-1:0] a,
                                                       input logic [7:0] lower);
    return HALF_W'(a) * HALF_W'($signed({1'b0, lower}));
  endfunction

  function automatic logic signed [X_W-1:0] saturate(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(32767)) return 16'sh7fff;
    if (value < -SUM_W'(32768)) return -16'sh8000;
    return X_W'(value);
  endfunction

  function automatic logic [ANGLE_W-1:0] atan_step(input logic [STEP_W-1:0] step);
    case (step)
      4'd0:    return 24'd2097152;
      4'd1:    return 24'd1238021;
      4'd2:    return 24'd654136;
      4'd3:    return 24'd332050;
      4'd4:    return 24'd166669;
      4'd5:    return 24'd83416;
      4'd6:    return 24'd41718;
      4'd7:    return 24'd20860;
      4'd8:    return 24'd10430;
      4'd9:    return 24'd5215;
      4'd10:   return 24'd2608;
      4'd11:   return 24'd1304;
      4'd12:   return 24'd652;
      4'd13:   return 24'd326;
      4'd14:   return 24'd163;
      default: return 24'd81;
    endcase
  endfunction

  function automatic logic [MSB_W-1:0] msb_index(input logic [POWER_W-1:0] value);
    logic [MSB_W-1:0] index;
    index = '0;
    for (int bit_pos = 0; bit_pos < POWER_W; bit_pos++) begin
      if (value[bit_pos]) index = MSB_W'(bit_pos);
    end
    return index;
  endfunction

  // Window phases, then the two cycles after the window
  logic phase1_r;
  logic phase2_r;
  logic out_valid_r;
  logic window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase1_r    <= 1'b0;
      phase2_r    <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      phase1_r    <= i_valid;
      phase2_r    <= phase1_r;
      out_valid_r <= phase2_r;
    end
  end

  assign window = i_valid | phase1_r | phase2_r;

  // Filter state
  logic signed [X_W-1:0] x_re_r;
  logic signed [X_W-1:0] x_im_r;
  logic signed [U_W-1:0] u_re_r;
  logic signed [U_W-1:0] u_im_r;
  logic signed [V_W-1:0] v_re_r;
  logic signed [V_W-1:0] v_im_r;
  logic signed [V_W-1:0] vg_re_r;
  logic signed [V_W-1:0] vg_im_r;
  logic signed [X_W-1:0] y_re_r;
  logic signed [X_W-1:0] y_im_r;
  logic signed [X_W-1:0] out_re_r;
  logic signed [X_W-1:0] out_im_r;
  logic        [W_W-1:0] step_r;
  logic        [W_W-1:0] w_r;
  logic        [W_W-1:0] w_nxt;
  logic                  first_r;
  logic signed [C_W-1:0] z0_re_r;
  logic signed [C_W-1:0] z0_im_r;
  logic signed [C_W-1:0] c_re_r;
  logic signed [C_W-1:0] c_im_r;

  // Operand select
  slot_e                 slot;
  logic signed [C_W-1:0] mul_a        [NUM_MUL];
  logic signed [V_W-1:0] mul_b        [NUM_MUL];
  logic signed [C_W-1:0] x_re_quarter;
  logic signed [C_W-1:0] x_im_quarter;

  assign x_re_quarter = x_re_r >>> 4;
  assign x_im_quarter = x_im_r >>> 4;

  always_comb begin
    if (i_valid) begin
      slot = SLOT_POLE;
    end else if (phase1_r) begin
      slot = SLOT_ZERO;
    end else begin
      slot = SLOT_GRAD;
    end
  end

  always_comb begin
    case (slot)
      SLOT_POLE: begin
        mul_a[M_RR] = c_re_r;
        mul_b[M_RR] = V_W'(y_re_r);
        mul_a[M_II] = c_im_r;
        mul_b[M_II] = V_W'(y_im_r);
        mul_a[M_RI] = c_re_r;
        mul_b[M_RI] = V_W'(y_im_r);
        mul_a[M_IR] = c_im_r;
        mul_b[M_IR] = V_W'(y_re_r);
      end
      SLOT_ZERO: begin
        mul_a[M_RR] = z0_re_r;
        mul_b[M_RR] = V_W'(x_re_r);
        mul_a[M_II] = z0_im_r;
        mul_b[M_II] = V_W'(x_im_r);
        mul_a[M_RI] = z0_re_r;
        mul_b[M_RI] = V_W'(x_im_r);
        mul_a[M_IR] = z0_im_r;
        mul_b[M_IR] = V_W'(x_re_r);
      end
      default: begin
        mul_a[M_RR] = y_re_r;
        mul_b[M_RR] = vg_im_r;
        mul_a[M_II] = y_im_r;
        mul_b[M_II] = vg_re_r;
        mul_a[M_RI] = x_re_quarter;
        mul_b[M_RI] = V_W'(x_re_quarter);
        mul_a[M_IR] = x_im_quarter;
        mul_b[M_IR] = V_W'(x_im_quarter);
      end
    endcase
  end

  // Multiply, first stage in the issuing cycle
  logic signed [HALF_W-1:0] hi_r  [NUM_MUL];
  logic signed [HALF_W-1:0] lo_r  [NUM_MUL];
  logic signed [PROD_W-1:0] prod_r[NUM_MUL];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_MUL; k++) begin
        hi_r[k] <= '0;
        lo_r[k] <= '0;
      end
    end else if (window) begin
      for (int k = 0; k < NUM_MUL; k++) begin
        hi_r[k] <= half_hi(mul_a[k], mul_b[k][V_W-1:8]);
        lo_r[k] <= half_lo(mul_a[k], mul_b[k][7:0]);
      end
    end
  end

  // Multiply, second stage in the cycle after
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_MUL; k++) begin
        prod_r[k] <= '0;
      end
    end else if (phase1_r || phase2_r || out_valid_r) begin
      for (int k = 0; k < NUM_MUL; k++) begin
        prod_r[k] <= (PROD_W'(hi_r[k]) <<< 8) + PROD_W'(lo_r[k]);
      end
    end
  end

  // Input, first cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_re_r <= '0;
      x_im_r <= '0;
    end else if (i_valid) begin
      x_re_r <= i_re;
      x_im_r <= i_im;
    end
  end

  // Zero path, second cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      u_re_r <= '0;
      u_im_r <= '0;
    end else if (phase1_r) begin
      u_re_r <= U_W'(x_re_r) - U_W'(v_re_r);
      u_im_r <= U_W'(x_im_r) - U_W'(v_im_r);
    end
  end

  // Recursion and frequency word, third cycle
  logic signed [SUM_W-1:0] y_re_sum;
  logic signed [SUM_W-1:0] y_im_sum;
  logic signed [  X_W-1:0] y_re_nxt;
  logic signed [  X_W-1:0] y_im_nxt;

  // The pole sum has three operands, which synthesis builds as one carry-save
  // row ahead of the adder. The rounding constant rides in the low bits of u.
  always_comb begin
    y_re_sum = ((SUM_W'(u_re_r) <<< C_FRAC) | HALF_LSB) + SUM_W'(prod_r[M_RR])
             - SUM_W'(prod_r[M_II]);
    y_im_sum = ((SUM_W'(u_im_r) <<< C_FRAC) | HALF_LSB) + SUM_W'(prod_r[M_RI])
             + SUM_W'(prod_r[M_IR]);
    y_re_nxt = saturate(y_re_sum >>> C_FRAC);
    y_im_nxt = saturate(y_im_sum >>> C_FRAC);
  end

  // The step of sample n - 2 lands in the cycle after the window of sample
  // n - 1, so the word is replaced in the third cycle of sample n's window.
  always_comb begin
    if (first_r || !i_en || !i_track) begin
      w_nxt = {i_freq_init, 16'h0000};
    end else begin
      w_nxt = w_r - step_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      y_re_r   <= '0;
      y_im_r   <= '0;
      out_re_r <= '0;
      out_im_r <= '0;
      w_r      <= '0;
      first_r  <= 1'b1;
    end else if (phase2_r) begin
      y_re_r   <= y_re_nxt;
      y_im_r   <= y_im_nxt;
      out_re_r <= i_en ? y_re_nxt : x_re_r;
      out_im_r <= i_en ? y_im_nxt : x_im_r;
      w_r      <= w_nxt;
      first_r  <= 1'b0;
    end
  end

  assign o_valid = out_valid_r;
  assign o_re    = out_re_r;
  assign o_im    = out_im_r;
  assign o_freq  = w_r[W_W-1:W_W-NOTCH_F_W];

  // Next zero term, cycle after the window
  logic signed [SUM_W-1:0] v_re_sum;
  logic signed [SUM_W-1:0] v_im_sum;

  assign v_re_sum = SUM_W'(prod_r[M_RR]) - SUM_W'(prod_r[M_II]) + HALF_LSB;
  assign v_im_sum = SUM_W'(prod_r[M_RI]) + SUM_W'(prod_r[M_IR]) + HALF_LSB;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_re_r  <= '0;
      v_im_r  <= '0;
      vg_re_r <= '0;
      vg_im_r <= '0;
    end else if (out_valid_r) begin
      v_re_r  <= V_W'(v_re_sum >>> C_FRAC);
      v_im_r  <= V_W'(v_im_sum >>> C_FRAC);
      vg_re_r <= v_re_r;
      vg_im_r <= v_im_r;
    end
  end

  // CORDIC frame of six windows
  logic        [ FRAME_W-1:0] frame_r;
  logic signed [CORDIC_W-1:0] cx_r;
  logic signed [CORDIC_W-1:0] cy_r;
  logic signed [ ANGLE_W-1:0] cz_r;
  logic signed [     C_W-1:0] zn_re_r;
  logic signed [     C_W-1:0] zn_im_r;
  logic        [  STEP_W-1:0] step_index;
  logic signed [CORDIC_W-1:0] cx_shift;
  logic signed [CORDIC_W-1:0] cy_shift;
  logic signed [ ANGLE_W-1:0] atan_value;
  logic signed [     C_W-1:0] cx_round;
  logic signed [     C_W-1:0] cy_round;
  logic        [         3:0] rho_shift;
  logic                       angle_high;

  assign step_index = STEP_W'(frame_r - FRAME_W'(FRAME_LOAD));
  assign cx_shift   = cx_r >>> step_index;
  assign cy_shift   = cy_r >>> step_index;
  assign atan_value = $signed(atan_step(step_index));
  assign cx_round   = C_W'((cx_r + CORDIC_W'(8)) >>> 4);
  assign cy_round   = C_W'((cy_r + CORDIC_W'(8)) >>> 4);
  assign angle_high = w_nxt[W_W-3];

  always_comb begin
    if (i_rho_log2 < 4'(RHO_MIN)) begin
      rho_shift = 4'(RHO_MIN);
    end else if (i_rho_log2 > 4'(RHO_MAX)) begin
      rho_shift = 4'(RHO_MAX);
    end else begin
      rho_shift = i_rho_log2;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r <= '0;
      cx_r    <= '0;
      cy_r    <= '0;
      cz_r    <= '0;
      zn_re_r <= '0;
      zn_im_r <= '0;
      z0_re_r <= '0;
      z0_im_r <= '0;
      c_re_r  <= '0;
      c_im_r  <= '0;
    end else if (window) begin
      frame_r <= (frame_r == FRAME_W'(FRAME_LAST)) ? '0 : frame_r + FRAME_W'(1);

      if (frame_r == FRAME_W'(FRAME_ROUND)) begin
        zn_re_r <= cx_round;
        zn_im_r <= cy_round;
      end else if (frame_r == FRAME_W'(FRAME_REFRESH)) begin
        // After this frame's pole and zero products have read them
        z0_re_r <= zn_re_r;
        z0_im_r <= zn_im_r;
        c_re_r  <= zn_re_r - (zn_re_r >>> rho_shift);
        c_im_r  <= zn_im_r - (zn_im_r >>> rho_shift);
      end else if (frame_r == FRAME_W'(FRAME_LOAD)) begin
        // The angle starts non-negative, so iteration 0 always turns the
        // quadrant's start vector by +45 degrees and is folded in here.
        // Taking 2^21 off the angle only sets bits 23 to 21 to the inverse of
        // its bit 21, which keeps the frequency subtract alone in this cycle.
        cz_r <= $signed({{3{~angle_high}}, w_nxt[W_W-4:W_W-16], 8'h00});
        case (w_nxt[W_W-1:W_W-2])
          2'd0: begin
            cx_r <= CORDIC_X0;
            cy_r <= CORDIC_X0;
          end
          2'd1: begin
            cx_r <= -CORDIC_X0;
            cy_r <= CORDIC_X0;
          end
          2'd2: begin
            cx_r <= -CORDIC_X0;
            cy_r <= -CORDIC_X0;
          end
          default: begin
            cx_r <= CORDIC_X0;
            cy_r <= -CORDIC_X0;
          end
        endcase
      end else if (cz_r >= 0) begin
        cx_r <= cx_r - cy_shift;
        cy_r <= cy_r + cx_shift;
        cz_r <= cz_r - atan_value;
      end else begin
        cx_r <= cx_r + cy_shift;
        cy_r <= cy_r - cx_shift;
        cz_r <= cz_r + atan_value;
      end
    end
  end

  // Power estimates and depth, after each output
  logic        [DEPTH_STAGES-1:0] stage_r;
  logic signed [        SQ_W-1:0] sq_operand   [NUM_SQ];
  logic signed [   SQ_HALF_W-1:0] sq_hi_r      [NUM_SQ];
  logic signed [   SQ_HALF_W-1:0] sq_lo_r      [NUM_SQ];
  logic signed [      PROD_W-1:0] in_sq_re_r;
  logic signed [      PROD_W-1:0] in_sq_im_r;
  logic signed [      PROD_W-1:0] out_sq_re_r;
  logic signed [      PROD_W-1:0] out_sq_im_r;
  logic signed [       SUM_W-1:0] grad_sum;
  logic        [     POWER_W-1:0] in_sample_r;
  logic        [     POWER_W-1:0] out_sample_r;
  logic signed [       POWER_W:0] in_delta_r;
  logic signed [       POWER_W:0] out_delta_r;
  logic        [     POWER_W-1:0] in_power_r;
  logic        [     POWER_W-1:0] out_power_r;
  logic        [       MSB_W-1:0] in_msb_r;
  logic        [       MSB_W-1:0] out_msb_r;
  logic        [       LOG_W-1:0] in_log_r;
  logic        [       LOG_W-1:0] out_log_r;
  logic        [       LOG_W-1:0] depth_r;
  logic        [             7:0] in_mant;
  logic        [             7:0] out_mant;

  assign sq_operand[SQ_YR] = SQ_W'(out_re_r >>> 4);
  assign sq_operand[SQ_YI] = SQ_W'(out_im_r >>> 4);

  // Gradient of the previous sample from the third-cycle products
  assign grad_sum = SUM_W'(prod_r[M_RR]) - SUM_W'(prod_r[M_II]);

  // Eight bits below the leading one
  assign in_mant = 8'((in_power_r << (MSB_W'(POWER_W - 1) - in_msb_r)) >> (POWER_W - 9));
  assign out_mant = 8'((out_power_r << (MSB_W'(POWER_W - 1) - out_msb_r)) >> (POWER_W - 9));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[DEPTH_STAGES-2:0], out_valid_r};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r <= '0;
    end else if (stage_r[0]) begin
      step_r <= W_W'(grad_sum >>> i_mu_log2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_SQ; k++) begin
        sq_hi_r[k] <= '0;
        sq_lo_r[k] <= '0;
      end
      in_sq_re_r   <= '0;
      in_sq_im_r   <= '0;
      out_sq_re_r  <= '0;
      out_sq_im_r  <= '0;
      in_sample_r  <= '0;
      out_sample_r <= '0;
      in_delta_r   <= '0;
      out_delta_r  <= '0;
      in_power_r   <= '0;
      out_power_r  <= '0;
      in_msb_r     <= '0;
      out_msb_r    <= '0;
      in_log_r     <= '0;
      out_log_r    <= '0;
      depth_r      <= '0;
    end else begin
      // Output squares have their own small multipliers, split at bit 8
      if (out_valid_r) begin
        for (int k = 0; k < NUM_SQ; k++) begin
          sq_hi_r[k] <= SQ_HALF_W'(sq_operand[k]) * SQ_HALF_W'($signed(sq_operand[k][SQ_W-1:8]));
          sq_lo_r[k] <= SQ_HALF_W'(sq_operand[k]) * SQ_HALF_W'($signed({1'b0, sq_operand[k][7:0]}));
        end
      end

      if (stage_r[0]) begin
        in_sq_re_r  <= prod_r[M_RI];
        in_sq_im_r  <= prod_r[M_IR];
        out_sq_re_r <= (PROD_W'(sq_hi_r[SQ_YR]) <<< 8) + PROD_W'(sq_lo_r[SQ_YR]);
        out_sq_im_r <= (PROD_W'(sq_hi_r[SQ_YI]) <<< 8) + PROD_W'(sq_lo_r[SQ_YI]);
      end

      if (stage_r[1]) begin
        in_sample_r  <= POWER_W'((in_sq_re_r + in_sq_im_r) >>> 2);
        out_sample_r <= POWER_W'((out_sq_re_r + out_sq_im_r) >>> 2);
      end

      if (stage_r[2]) begin
        in_delta_r  <= $signed({1'b0, in_sample_r}) - $signed({1'b0, in_power_r >> POWER_LOG2});
        out_delta_r <= $signed({1'b0, out_sample_r}) - $signed({1'b0, out_power_r >> POWER_LOG2});
      end

      if (stage_r[3]) begin
        in_power_r  <= POWER_W'($signed({1'b0, in_power_r}) + in_delta_r);
        out_power_r <= POWER_W'($signed({1'b0, out_power_r}) + out_delta_r);
      end

      if (stage_r[4]) begin
        in_msb_r  <= msb_index(in_power_r);
        out_msb_r <= msb_index(out_power_r);
      end

      if (stage_r[5]) begin
        in_log_r  <= {in_msb_r, in_mant};
        out_log_r <= {out_msb_r, out_mant};
      end

      if (stage_r[6]) begin
        depth_r <= (in_log_r > out_log_r) ? in_log_r - out_log_r : '0;
      end
    end
  end

  assign o_depth = 16'(depth_r);

`ifndef SYNTHESIS
  // Samples are at least three cycles apart
  a_sample_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !phase1_r && !phase2_r);

  // A CORDIC frame starts on the first cycle of a window
  a_frame_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) window && frame_r == '0 |-> i_valid);

  // The zero products are summed before the next window's zero slot
  a_zero_sum_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_valid_r |-> !phase1_r && !phase2_r);

  // The step lands before the next window replaces the frequency word
  a_step_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_r[0] |-> !phase2_r);

  // The power pipeline never overlaps its own update
  a_power_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_r[3] |-> !stage_r[2]);
`endif

endmodule
