// Normalized reciprocal of a code rate, one quotient bit per cycle
module gnl_trk_recip
  import gnl_pkg::*;
  import gnl_trk_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic       [RATE_W-1:0] i_rate,
    output logic                    o_done,
    output code_rate_t              o_result
);

  typedef enum logic [1:0] {
    IDLE,
    NORM,
    DIVIDE
  } phase_e;

  phase_e                     phase_r;
  logic   [       RATE_W-1:0] rate_r;
  logic   [RECIP_SHIFT_W-1:0] shift_r;
  logic   [             15:0] divisor_r;
  logic   [             15:0] rem_r;
  logic   [      RECIP_W-1:0] quot_r;
  logic   [              3:0] bit_r;
  logic                       done_r;
  logic   [RECIP_SHIFT_W-1:0] lead_zeros;
  logic   [             15:0] rate_top;
  logic   [             16:0] rem_shift;
  logic   [             16:0] rem_sub;

  // Leading zeros
  always_comb begin
    lead_zeros = '0;
    for (int b = 0; b < RATE_W; b++) begin
      if (rate_r[b]) lead_zeros = RECIP_SHIFT_W'(RATE_W - 1 - b);
    end
  end

  assign rate_top  = 16'((rate_r << lead_zeros) >> 16);
  assign rem_shift = {rem_r[15:0], 1'b1};
  assign rem_sub   = rem_shift - {1'b0, divisor_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r   <= IDLE;
      rate_r    <= '0;
      shift_r   <= '0;
      divisor_r <= '0;
      rem_r     <= '0;
      quot_r    <= '0;
      bit_r     <= '0;
      done_r    <= 1'b0;
    end else begin
      done_r <= 1'b0;
      case (phase_r)
        IDLE: begin
          if (i_start) begin
            rate_r  <= i_rate;
            phase_r <= NORM;
          end
        end
        NORM: begin
          // The numerator is 2^31 - 1, whose top 15 bits never reach the divisor
          shift_r   <= lead_zeros;
          divisor_r <= rate_top;
          rem_r     <= 16'h7fff;
          quot_r    <= '0;
          bit_r     <= 4'd15;
          phase_r   <= DIVIDE;
          if (rate_r == '0) begin
            shift_r <= '0;
            done_r  <= 1'b1;
            phase_r <= IDLE;
          end
        end
        DIVIDE: begin
          if (!rem_sub[16]) begin
            rem_r  <= rem_sub[15:0];
            quot_r <= {quot_r[RECIP_W-2:0], 1'b1};
          end else begin
            rem_r  <= rem_shift[15:0];
            quot_r <= {quot_r[RECIP_W-2:0], 1'b0};
          end
          bit_r <= bit_r - 4'd1;
          if (bit_r == 4'd0) begin
            done_r  <= 1'b1;
            phase_r <= IDLE;
          end
        end
        default: phase_r <= IDLE;
      endcase
    end
  end

  assign o_done         = done_r;
  assign o_result.rate  = rate_r;
  assign o_result.rec   = quot_r;
  assign o_result.shift = shift_r;

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> phase_r == IDLE);
`endif

endmodule
