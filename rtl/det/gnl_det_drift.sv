// Code drift of a peak: its bin moved by the code Doppler over the time since its capture.
// The steps share one multiplier, and the bin is reduced modulo 2 x CODE_CHIPS by
// compare and subtract, so one correction takes about 40 cycles.
module gnl_det_drift
  import gnl_pkg::*;
#(
    parameter int unsigned CODE_CHIPS = 1023
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    input  logic        [ BIN_W-1:0] i_bin,
    input  logic signed [DOPP_W-1:0] i_dopp,
    input  logic signed [RATE_W-1:0] i_centre_rate,
    input  logic        [  SC_W-1:0] i_sc_now,
    input  logic        [  SC_W-1:0] i_sc_ref,
    input  logic        [       4:0] i_ms,
    output logic                     o_done,
    output logic        [ BIN_W-1:0] o_bin
);

  localparam int unsigned CODE_BINS = 2 * CODE_CHIPS;
  localparam int unsigned MUL_A_W = 48;
  localparam int unsigned MUL_B_W = 32;
  localparam int unsigned MUL_LAT = 3;
  localparam int unsigned DSC_W = 40;
  localparam int unsigned ELAPSED_W = 24;
  localparam int unsigned DELTA_W = 32;
  localparam int unsigned MOD_STEPS = 18;

  // 2^32 / 4224, 2.046 MHz / 770 kHz in Q14, 2^36 / 40920
  localparam logic [MUL_B_W-1:0] DOPP_BIN_RATE = 32'd1016800;
  localparam logic [MUL_B_W-1:0] DRIFT_K = 32'd43535;
  localparam logic [MUL_B_W-1:0] MS_RECIP = 32'd1679380;

  typedef enum logic [2:0] {
    DR_IDLE,
    DR_DOPP,
    DR_RATE,
    DR_MS,
    DR_DELTA,
    DR_MOD,
    DR_ADD
  } drift_e;

  drift_e                            step_r;
  logic signed [        MUL_A_W-1:0] mul_a_r;
  logic signed [        MUL_B_W-1:0] mul_b_r;
  logic signed [MUL_A_W+MUL_B_W-1:0] mul_p;
  logic        [                2:0] wait_r;
  logic signed [        MUL_A_W-1:0] rate_r;
  logic        [      ELAPSED_W-1:0] elapsed_r;
  logic signed [        DELTA_W-1:0] delta_r;
  logic        [        DELTA_W-1:0] rem_r;
  logic        [                4:0] mod_step_r;
  logic        [           SC_W-1:0] sc_gap;
  logic        [          DSC_W-1:0] dsc;

  gnl_det_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_mul (
      .i_clk(i_clk),
      .i_a  (mul_a_r),
      .i_b  (mul_b_r),
      .o_p  (mul_p)
  );

  // Time since the capture, clamped to 40 bits
  assign sc_gap = i_sc_now - i_sc_ref;
  assign dsc = (i_sc_now < i_sc_ref) ? '0 : (|sc_gap[SC_W-1:DSC_W]) ? '1 : sc_gap[DSC_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r     <= DR_IDLE;
      mul_a_r    <= '0;
      mul_b_r    <= '0;
      wait_r     <= '0;
      rate_r     <= '0;
      elapsed_r  <= '0;
      delta_r    <= '0;
      rem_r      <= '0;
      mod_step_r <= '0;
      o_done     <= 1'b0;
      o_bin      <= '0;
    end else begin
      o_done <= 1'b0;
      if (wait_r != '0) begin
        wait_r <= wait_r - 3'd1;
      end

      unique case (step_r)
        DR_IDLE: begin
          if (i_start) begin
            step_r <= DR_DOPP;
          end
        end

        // Carrier frequency of the peak
        DR_DOPP: begin
          mul_a_r <= MUL_A_W'(i_dopp);
          mul_b_r <= $signed(DOPP_BIN_RATE);
          wait_r  <= 3'(MUL_LAT + 1);
          step_r  <= DR_RATE;
        end

        // Drift in bins per millisecond
        DR_RATE: begin
          if (wait_r == 3'd1) begin
            mul_a_r <= MUL_A_W'(i_centre_rate) + MUL_A_W'(mul_p);
            mul_b_r <= $signed(DRIFT_K);
            wait_r  <= 3'(MUL_LAT + 1);
            step_r  <= DR_MS;
          end
        end

        // Elapsed milliseconds
        DR_MS: begin
          if (wait_r == 3'd1) begin
            rate_r  <= MUL_A_W'(mul_p >>> 16);
            mul_a_r <= $signed(MUL_A_W'(dsc));
            mul_b_r <= $signed(MS_RECIP);
            wait_r  <= 3'(MUL_LAT + 1);
            step_r  <= DR_DELTA;
          end
        end

        DR_DELTA: begin
          if (wait_r == 3'd1) begin
            logic [ELAPSED_W:0] whole_ms;
            whole_ms = (|mul_p[MUL_A_W+MUL_B_W-1:36+ELAPSED_W]) ? '1 : {1'b0, mul_p[36+:ELAPSED_W]};
            whole_ms = whole_ms + (ELAPSED_W + 1)'(i_ms);
            elapsed_r <= whole_ms[ELAPSED_W] ? '1 : whole_ms[ELAPSED_W-1:0];
            wait_r    <= 3'(MUL_LAT + 3);
            step_r    <= DR_MOD;
          end
        end

        // Bins moved, rounded
        DR_MOD: begin
          if (wait_r == 3'(MUL_LAT + 2)) begin
            mul_a_r <= rate_r;
            mul_b_r <= $signed(MUL_B_W'(elapsed_r));
          end
          if (wait_r == 3'd1) begin
            logic signed [MUL_A_W+MUL_B_W-1:0] rounded;
            rounded = (mul_p + (MUL_A_W + MUL_B_W)'(1 << 29)) >>> 30;
            delta_r    <= DELTA_W'(rounded);
            rem_r      <= rounded[MUL_A_W+MUL_B_W-1] ? DELTA_W'(-rounded) : DELTA_W'(rounded);
            mod_step_r <= 5'(MOD_STEPS);
            step_r     <= DR_ADD;
          end
        end

        // Reduce |delta| modulo the bin count, one compare per cycle
        default: begin
          if (mod_step_r != '0) begin
            if (64'(rem_r) >= (64'(CODE_BINS) << (mod_step_r - 5'd1))) begin
              rem_r <= DELTA_W'(64'(rem_r) - (64'(CODE_BINS) << (mod_step_r - 5'd1)));
            end
            mod_step_r <= mod_step_r - 5'd1;
          end else begin
            logic [BIN_W:0] shift;
            logic [BIN_W:0] moved;
            shift = (delta_r < 0 && rem_r != '0) ? (BIN_W + 1)'(CODE_BINS) - (BIN_W + 1)'(rem_r)
                                                 : (BIN_W + 1)'(rem_r);
            moved = (BIN_W + 1)'(i_bin) + shift;
            if (moved >= (BIN_W + 1)'(CODE_BINS)) begin
              moved = moved - (BIN_W + 1)'(CODE_BINS);
            end
            o_bin  <= BIN_W'(moved);
            o_done <= 1'b1;
            step_r <= DR_IDLE;
          end
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  // Inputs must hold while a correction runs
  a_inputs_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) step_r != DR_IDLE && !$past(
      i_start
  ) |-> $stable(
      i_bin
  ) && $stable(
      i_dopp
  ) && $stable(
      i_sc_now
  ) && $stable(
      i_ms
  ));

  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> step_r == DR_IDLE);
`endif

endmodule
