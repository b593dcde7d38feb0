// Adaptive complex notch, one stage of the cascade in gnl_imit.
//
// Each input sample opens a three-cycle window, and every register of the
// filter and its frequency loop moves only in a fixed cycle of a window, so the
// result depends on the sample sequence and never on the gaps between samples.
// The pole recursion closes inside one window. The centre frequency follows a
// phase-gradient LMS rule, and an iterative CORDIC that takes one step per
// window cycle turns it into new coefficients every sixth window.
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
  localparam int unsigned W_W = 32;
  localparam int unsigned CORDIC_W = 20;
  localparam int unsigned ANGLE_W = 24;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned FRAME_W = 5;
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

  // Products of one window
  typedef enum int unsigned {
    ZR_XR,
    ZI_XI,
    ZR_XI,
    ZI_XR,
    CR_YR,
    CI_YI,
    CR_YI,
    CI_YR,
    YR_VI,
    YI_VR,
    NUM_PROD
  } prod_e;

  // Squares for the power estimates
  typedef enum int unsigned {
    SQ_XR,
    SQ_XI,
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

  // Window phases
  logic phase1_r;
  logic phase2_r;
  logic window;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase1_r <= 1'b0;
      phase2_r <= 1'b0;
    end else begin
      phase1_r <= i_valid;
      phase2_r <= phase1_r;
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
  logic                  out_valid_r;
  logic        [W_W-1:0] step_r;
  logic        [W_W-1:0] w_r;
  logic        [W_W-1:0] w_nxt;
  logic                  first_r;
  logic signed [C_W-1:0] z0_re_r;
  logic signed [C_W-1:0] z0_im_r;
  logic signed [C_W-1:0] c_re_r;
  logic signed [C_W-1:0] c_im_r;

  // Multiplier operands
  logic signed [C_W-1:0] mul_a       [NUM_PROD];
  logic signed [V_W-1:0] mul_b       [NUM_PROD];
  logic signed [V_W-1:0] x_re_ext;
  logic signed [V_W-1:0] x_im_ext;
  logic signed [V_W-1:0] y_re_ext;
  logic signed [V_W-1:0] y_im_ext;

  assign x_re_ext = V_W'(i_re);
  assign x_im_ext = V_W'(i_im);
  assign y_re_ext = V_W'(y_re_r);
  assign y_im_ext = V_W'(y_im_r);

  always_comb begin
    mul_a[ZR_XR] = z0_re_r;
    mul_b[ZR_XR] = x_re_ext;
    mul_a[ZI_XI] = z0_im_r;
    mul_b[ZI_XI] = x_im_ext;
    mul_a[ZR_XI] = z0_re_r;
    mul_b[ZR_XI] = x_im_ext;
    mul_a[ZI_XR] = z0_im_r;
    mul_b[ZI_XR] = x_re_ext;
    mul_a[CR_YR] = c_re_r;
    mul_b[CR_YR] = y_re_ext;
    mul_a[CI_YI] = c_im_r;
    mul_b[CI_YI] = y_im_ext;
    mul_a[CR_YI] = c_re_r;
    mul_b[CR_YI] = y_im_ext;
    mul_a[CI_YR] = c_im_r;
    mul_b[CI_YR] = y_re_ext;
    mul_a[YR_VI] = y_re_r;
    mul_b[YR_VI] = vg_im_r;
    mul_a[YI_VR] = y_im_r;
    mul_b[YI_VR] = vg_re_r;
  end

  // Multiply, first cycle of the window
  logic signed [HALF_W-1:0] hi_r  [NUM_PROD];
  logic signed [HALF_W-1:0] lo_r  [NUM_PROD];
  logic signed [PROD_W-1:0] prod_r[NUM_PROD];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PROD; k++) begin
        hi_r[k] <= '0;
        lo_r[k] <= '0;
      end
    end else if (i_valid) begin
      for (int k = 0; k < NUM_PROD; k++) begin
        hi_r[k] <= half_hi(mul_a[k], mul_b[k][V_W-1:8]);
        lo_r[k] <= half_lo(mul_a[k], mul_b[k][7:0]);
      end
    end
  end

  // Multiply, second cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < NUM_PROD; k++) begin
        prod_r[k] <= '0;
      end
    end else if (phase1_r) begin
      for (int k = 0; k < NUM_PROD; k++) begin
        prod_r[k] <= (PROD_W'(hi_r[k]) <<< 8) + PROD_W'(lo_r[k]);
      end
    end
  end

  // Zero path and frequency word, first cycle
  always_comb begin
    if (first_r || !i_en || !i_track) begin
      w_nxt = {i_freq_init, 16'h0000};
    end else begin
      w_nxt = w_r - step_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x_re_r  <= '0;
      x_im_r  <= '0;
      u_re_r  <= '0;
      u_im_r  <= '0;
      w_r     <= '0;
      first_r <= 1'b1;
    end else if (i_valid) begin
      x_re_r  <= i_re;
      x_im_r  <= i_im;
      u_re_r  <= U_W'(i_re) - U_W'(v_re_r);
      u_im_r  <= U_W'(i_im) - U_W'(v_im_r);
      w_r     <= w_nxt;
      first_r <= 1'b0;
    end
  end

  // Recursion and gradient, third cycle
  logic signed [SUM_W-1:0] v_re_sum;
  logic signed [SUM_W-1:0] v_im_sum;
  logic signed [SUM_W-1:0] y_re_sum;
  logic signed [SUM_W-1:0] y_im_sum;
  logic signed [SUM_W-1:0] grad_sum;
  logic signed [  X_W-1:0] y_re_nxt;
  logic signed [  X_W-1:0] y_im_nxt;

  // The pole sum has three operands, which synthesis builds as one carry-save
  // row ahead of the adder. The rounding constant rides in the low bits of u.
  always_comb begin
    v_re_sum = SUM_W'(prod_r[ZR_XR]) - SUM_W'(prod_r[ZI_XI]) + HALF_LSB;
    v_im_sum = SUM_W'(prod_r[ZR_XI]) + SUM_W'(prod_r[ZI_XR]) + HALF_LSB;
    y_re_sum = ((SUM_W'(u_re_r) <<< C_FRAC) | HALF_LSB) + SUM_W'(prod_r[CR_YR])
             - SUM_W'(prod_r[CI_YI]);
    y_im_sum = ((SUM_W'(u_im_r) <<< C_FRAC) | HALF_LSB) + SUM_W'(prod_r[CR_YI])
             + SUM_W'(prod_r[CI_YR]);
    grad_sum = SUM_W'(prod_r[YR_VI]) - SUM_W'(prod_r[YI_VR]);
    y_re_nxt = saturate(y_re_sum >>> C_FRAC);
    y_im_nxt = saturate(y_im_sum >>> C_FRAC);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_re_r   <= '0;
      v_im_r   <= '0;
      vg_re_r  <= '0;
      vg_im_r  <= '0;
      y_re_r   <= '0;
      y_im_r   <= '0;
      step_r   <= '0;
      out_re_r <= '0;
      out_im_r <= '0;
    end else if (phase2_r) begin
      v_re_r   <= V_W'(v_re_sum >>> C_FRAC);
      v_im_r   <= V_W'(v_im_sum >>> C_FRAC);
      vg_re_r  <= v_re_r;
      vg_im_r  <= v_im_r;
      y_re_r   <= y_re_nxt;
      y_im_r   <= y_im_nxt;
      step_r   <= W_W'(grad_sum >>> i_mu_log2);
      out_re_r <= i_en ? y_re_nxt : x_re_r;
      out_im_r <= i_en ? y_im_nxt : x_im_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= phase2_r;
    end
  end

  assign o_valid = out_valid_r;
  assign o_re    = out_re_r;
  assign o_im    = out_im_r;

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

  assign step_index = STEP_W'(frame_r - FRAME_W'(1));
  assign cx_shift   = cx_r >>> step_index;
  assign cy_shift   = cy_r >>> step_index;
  assign atan_value = $signed(atan_step(step_index));
  assign cx_round   = C_W'((cx_r + CORDIC_W'(8)) >>> 4);
  assign cy_round   = C_W'((cy_r + CORDIC_W'(8)) >>> 4);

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

      if (frame_r == '0) begin
        // Coefficients from the last frame, new angle in
        z0_re_r <= zn_re_r;
        z0_im_r <= zn_im_r;
        c_re_r  <= zn_re_r - (zn_re_r >>> rho_shift);
        c_im_r  <= zn_im_r - (zn_im_r >>> rho_shift);
        cz_r    <= $signed({2'b00, w_nxt[W_W-3:W_W-16], 8'h00});
        case (w_nxt[W_W-1:W_W-2])
          2'd0: begin
            cx_r <= CORDIC_X0;
            cy_r <= '0;
          end
          2'd1: begin
            cx_r <= '0;
            cy_r <= CORDIC_X0;
          end
          2'd2: begin
            cx_r <= -CORDIC_X0;
            cy_r <= '0;
          end
          default: begin
            cx_r <= '0;
            cy_r <= -CORDIC_X0;
          end
        endcase
      end else if (frame_r == FRAME_W'(FRAME_LAST)) begin
        zn_re_r <= cx_round;
        zn_im_r <= cy_round;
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

  assign o_freq = w_r[W_W-1:W_W-NOTCH_F_W];

  // Power estimates and depth, after each output
  logic        [DEPTH_STAGES-1:0] stage_r;
  logic signed [      HALF_W-1:0] sq_hi_r      [NUM_SQ];
  logic signed [      HALF_W-1:0] sq_lo_r      [NUM_SQ];
  logic signed [      PROD_W-1:0] sq_r         [NUM_SQ];
  logic signed [         C_W-1:0] sq_operand   [NUM_SQ];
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

  assign sq_operand[SQ_XR] = C_W'(x_re_r >>> 4);
  assign sq_operand[SQ_XI] = C_W'(x_im_r >>> 4);
  assign sq_operand[SQ_YR] = C_W'(out_re_r >>> 4);
  assign sq_operand[SQ_YI] = C_W'(out_im_r >>> 4);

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
      for (int k = 0; k < NUM_SQ; k++) begin
        sq_hi_r[k] <= '0;
        sq_lo_r[k] <= '0;
        sq_r[k]    <= '0;
      end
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
      if (out_valid_r) begin
        for (int k = 0; k < NUM_SQ; k++) begin
          sq_hi_r[k] <= half_hi(sq_operand[k], {sq_operand[k][C_W-1], sq_operand[k][C_W-1:8]});
          sq_lo_r[k] <= half_lo(sq_operand[k], sq_operand[k][7:0]);
        end
      end

      if (stage_r[0]) begin
        for (int k = 0; k < NUM_SQ; k++) begin
          sq_r[k] <= (PROD_W'(sq_hi_r[k]) <<< 8) + PROD_W'(sq_lo_r[k]);
        end
      end

      if (stage_r[1]) begin
        in_sample_r  <= POWER_W'((sq_r[SQ_XR] + sq_r[SQ_XI]) >>> 2);
        out_sample_r <= POWER_W'((sq_r[SQ_YR] + sq_r[SQ_YI]) >>> 2);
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

  // The power pipeline never overlaps its own update
  a_power_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_r[3] |-> !stage_r[2]);
`endif

endmodule
