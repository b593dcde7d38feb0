// Iterative vectoring CORDIC, two-quadrant angle and magnitude.
// The vector is folded into the right half plane (both components negated
// when x < 0), normalized so its larger component has its leading one at
// bit 21, and rotated onto the x axis in 16 iterations, one per cycle. The
// angle comes out in 2^-16 cycles and the magnitude in input units.
module gnl_loop_cordic
  import gnl_loop_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  data_t            i_x,
    input  data_t            i_y,
    input  logic  [RA_W-1:0] i_rd,
    output logic             o_busy,
    output logic             o_valid,
    output logic  [RA_W-1:0] o_rd,
    output data_t            o_angle,
    output data_t            o_mag
);

  localparam int unsigned ITERS = 16;
  localparam int unsigned XW = 26;
  localparam int unsigned ZW = 22;
  localparam int unsigned NORM_MSB = 21;
  localparam logic [15:0] KINV = 16'd39797;

  typedef enum logic [2:0] {
    S_IDLE,
    S_SCALE,
    S_NORM,
    S_ROTATE,
    S_GAIN_LO,
    S_GAIN_HI,
    S_DENORM
  } state_e;

  localparam logic [ITERS-1:0][ZW-1:0] ATAN_TABLE = {
    22'd5,
    22'd10,
    22'd20,
    22'd41,
    22'd81,
    22'd163,
    22'd326,
    22'd652,
    22'd1304,
    22'd2607,
    22'd5213,
    22'd10417,
    22'd20753,
    22'd40884,
    22'd77376,
    22'd131072
  };

  state_e                 state_r;
  logic        [RA_W-1:0] rd_r;
  data_t                  x_r;
  data_t                  y_r;
  logic        [     5:0] msb_r;
  logic                   zero_r;
  logic signed [  XW-1:0] cx_r;
  logic signed [  XW-1:0] cy_r;
  logic signed [  ZW-1:0] cz_r;
  logic        [     3:0] iter_r;
  logic        [    32:0] gain_lo_r;
  logic        [    32:0] gain_hi_r;
  logic        [  DW-1:0] mag_r;

  // Fold into the right half plane with saturating negation
  function automatic data_t neg_sat(data_t value);
    if (value == {1'b1, {(DW - 1) {1'b0}}}) begin
      return {1'b0, {(DW - 1) {1'b1}}};
    end
    return -value;
  endfunction

  // Leading one of the larger component
  logic [DW-1:0] either;
  logic [5:0]    lead;

  always_comb begin
    either = (x_r[DW-1] ? neg_sat(x_r) : x_r) | (y_r[DW-1] ? neg_sat(y_r) : y_r);
    lead   = '0;
    for (int b = 0; b < DW; b++) begin
      if (either[b]) begin
        lead = 6'(b);
      end
    end
  end

  // Normalized start vector
  logic signed [XW-1:0] x_norm;
  logic signed [XW-1:0] y_norm;

  always_comb begin
    if (msb_r > 6'(NORM_MSB)) begin
      x_norm = XW'(x_r >>> (msb_r - 6'(NORM_MSB)));
      y_norm = XW'(y_r >>> (msb_r - 6'(NORM_MSB)));
    end else begin
      x_norm = XW'(x_r <<< (6'(NORM_MSB) - msb_r));
      y_norm = XW'(y_r <<< (6'(NORM_MSB) - msb_r));
    end
  end

  // One micro-rotation
  logic signed [XW-1:0] x_step;
  logic signed [XW-1:0] y_step;

  assign x_step = cx_r >>> iter_r;
  assign y_step = cy_r >>> iter_r;

  // Magnitude denormalization
  logic [DW+25:0] mag_wide;

  always_comb begin
    if (msb_r > 6'(NORM_MSB)) begin
      mag_wide = (DW + 26)'(mag_r) << (msb_r - 6'(NORM_MSB));
    end else begin
      mag_wide = (DW + 26)'(mag_r >> (6'(NORM_MSB) - msb_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      o_valid <= 1'b0;
    end else begin
      o_valid <= 1'b0;
      case (state_r)
        S_IDLE: begin
          if (i_valid) begin
            state_r <= S_SCALE;
          end
        end
        S_SCALE: state_r <= S_NORM;
        S_NORM: state_r <= S_ROTATE;
        S_ROTATE: begin
          if (iter_r == 4'(ITERS - 1)) begin
            state_r <= S_GAIN_LO;
          end
        end
        S_GAIN_LO: state_r <= S_GAIN_HI;
        S_GAIN_HI: state_r <= S_DENORM;
        S_DENORM: begin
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
        x_r  <= i_x[DW-1] ? neg_sat(i_x) : i_x;
        y_r  <= i_x[DW-1] ? neg_sat(i_y) : i_y;
      end
      S_SCALE: begin
        msb_r  <= lead;
        zero_r <= (either == '0);
      end
      S_NORM: begin
        cx_r   <= x_norm;
        cy_r   <= y_norm;
        cz_r   <= '0;
        iter_r <= '0;
      end
      S_ROTATE: begin
        if (!cy_r[XW-1]) begin
          cx_r <= cx_r + y_step;
          cy_r <= cy_r - x_step;
          cz_r <= cz_r + ATAN_TABLE[iter_r];
        end else begin
          cx_r <= cx_r - y_step;
          cy_r <= cy_r + x_step;
          cz_r <= cz_r - ATAN_TABLE[iter_r];
        end
        iter_r <= iter_r + 1'b1;
      end
      S_GAIN_LO: begin
        gain_lo_r <= 33'(cx_r[XW-2:0]) * 33'(KINV[7:0]);
        gain_hi_r <= 33'(cx_r[XW-2:0]) * 33'(KINV[15:8]);
      end
      S_GAIN_HI: mag_r <= ((DW'(gain_hi_r) << 8) + DW'(gain_lo_r)) >> 16;
      S_DENORM: begin
        o_angle <= zero_r ? '0 : DW'(cz_r >>> 4);
        if (zero_r) begin
          o_mag <= '0;
        end else if (mag_wide > (DW + 26)'({1'b0, {(DW - 1) {1'b1}}})) begin
          o_mag <= {1'b0, {(DW - 1) {1'b1}}};
        end else begin
          o_mag <= DW'(mag_wide);
        end
        o_rd <= rd_r;
      end
      default:   ;
    endcase
  end

  assign o_busy = (state_r != S_IDLE);

`ifndef SYNTHESIS
  a_no_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> state_r == S_IDLE);
  a_x_positive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == S_GAIN_LO |-> !cx_r[XW-1]);
`endif

endmodule
