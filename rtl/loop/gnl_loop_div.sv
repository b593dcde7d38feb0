// Iterative restoring divider, q = n / d in 2^-16 units, saturating at +-1.
// The divisor is normalized to 32 bits with its leading one at bit 31 and the
// dividend shifted with it, then 17 quotient bits come out one per cycle.
module gnl_loop_div
  import gnl_loop_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  data_t            i_n,
    input  data_t            i_d,
    input  logic  [RA_W-1:0] i_rd,
    output logic             o_busy,
    output logic             o_valid,
    output logic  [RA_W-1:0] o_rd,
    output data_t            o_q
);

  localparam int unsigned QBITS = 17;
  localparam int unsigned NORM_MSB = 31;

  typedef enum logic [2:0] {
    S_IDLE,
    S_ABS,
    S_CMP,
    S_NORM,
    S_STEP,
    S_DONE
  } state_e;

  state_e             state_r;
  logic   [ RA_W-1:0] rd_r;
  data_t              n_r;
  data_t              d_r;
  logic   [   DW-1:0] a_r;
  logic               neg_r;
  logic               ge_r;
  logic               dpos_r;
  logic   [      5:0] msb_r;
  logic   [     32:0] rem_r;
  logic   [     31:0] div_r;
  logic   [QBITS-1:0] q_r;
  logic   [      4:0] step_r;

  // Divisor leading one
  logic   [      5:0] lead;

  always_comb begin
    lead = '0;
    for (int b = 0; b < DW; b++) begin
      if (d_r[b]) begin
        lead = 6'(b);
      end
    end
  end

  // Normalized operands
  logic [32:0] a_norm;
  logic [31:0] d_norm;

  always_comb begin
    if (msb_r > 6'(NORM_MSB)) begin
      a_norm = 33'(a_r >> (msb_r - 6'(NORM_MSB)));
      d_norm = 32'(d_r >> (msb_r - 6'(NORM_MSB)));
    end else begin
      a_norm = 33'(a_r << (6'(NORM_MSB) - msb_r));
      d_norm = 32'(d_r << (6'(NORM_MSB) - msb_r));
    end
  end

  // Restoring step
  /* verilator lint_off UNUSEDSIGNAL */  // bit 32 of a non-negative trial is always zero
  logic [33:0] trial;
  /* verilator lint_on UNUSEDSIGNAL */

  assign trial = {1'b0, rem_r} - {2'b0, div_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      o_valid <= 1'b0;
    end else begin
      o_valid <= 1'b0;
      case (state_r)
        S_IDLE: begin
          if (i_valid) begin
            state_r <= S_ABS;
          end
        end
        S_ABS:   state_r <= S_CMP;
        S_CMP:   state_r <= S_NORM;
        S_NORM:  state_r <= S_STEP;
        S_STEP: begin
          if (step_r == 5'(QBITS - 1)) begin
            state_r <= S_DONE;
          end
        end
        S_DONE: begin
          state_r <= S_IDLE;
          o_valid <= 1'b1;
        end
        default: state_r <= S_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    case (state_r)
      S_IDLE: begin
        rd_r <= i_rd;
        n_r  <= i_n;
        d_r  <= i_d;
      end
      S_ABS: begin
        neg_r  <= n_r[DW-1];
        dpos_r <= !d_r[DW-1] && (d_r != '0);
        if (!n_r[DW-1]) begin
          a_r <= n_r;
        end else if (n_r == {1'b1, {(DW - 1) {1'b0}}}) begin
          a_r <= {1'b0, {(DW - 1) {1'b1}}};
        end else begin
          a_r <= -n_r;
        end
      end
      S_CMP: begin
        ge_r  <= (a_r >= d_r);
        msb_r <= lead;
      end
      S_NORM: begin
        rem_r  <= a_norm;
        div_r  <= d_norm;
        q_r    <= '0;
        step_r <= '0;
      end
      S_STEP: begin
        if (!trial[33]) begin
          rem_r <= {trial[31:0], 1'b0};
          q_r   <= {q_r[QBITS-2:0], 1'b1};
        end else begin
          rem_r <= {rem_r[31:0], 1'b0};
          q_r   <= {q_r[QBITS-2:0], 1'b0};
        end
        step_r <= step_r + 1'b1;
      end
      S_DONE: begin
        o_rd <= rd_r;
        if (!dpos_r) begin
          o_q <= '0;
        end else if (ge_r) begin
          o_q <= neg_r ? -data_t'(1 << 16) : data_t'(1 << 16);
        end else begin
          o_q <= neg_r ? -data_t'(q_r) : data_t'(q_r);
        end
      end
      default: ;
    endcase
  end

  assign o_busy = (state_r != S_IDLE);

`ifndef SYNTHESIS
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> state_r == S_IDLE);
  a_rem_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == S_STEP && dpos_r && !ge_r |-> rem_r < {div_r, 1'b0});
`endif

endmodule
