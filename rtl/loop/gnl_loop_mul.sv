// Pipelined 32x32 signed multiplier with a right shift and 48-bit saturation
module gnl_loop_mul
  import gnl_loop_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_valid,
    input  logic signed [    31:0] i_a,
    input  logic signed [    31:0] i_b,
    input  logic        [     5:0] i_shift,
    input  logic                   i_wrap,
    input  logic        [RA_W-1:0] i_rd,
    output logic                   o_valid,
    output logic        [RA_W-1:0] o_rd,
    output data_t                  o_result
);

  localparam int unsigned STAGES = 7;

  typedef struct packed {
    logic            valid;
    logic [5:0]      shift;
    logic            wrap;
    logic [RA_W-1:0] rd;
  } ctl_t;

  ctl_t ctl_r[STAGES];

  // Operand halves. The high halves are signed and the low halves unsigned.
  logic signed [16:0] a_hi;
  logic signed [16:0] a_lo;
  logic signed [16:0] b_hi;
  logic signed [16:0] b_lo;

  assign a_hi = 17'(i_a[31:16]) | {i_a[31], 16'(0)};
  assign a_lo = {1'b0, i_a[15:0]};
  assign b_hi = 17'(i_b[31:16]) | {i_b[31], 16'(0)};
  assign b_lo = {1'b0, i_b[15:0]};

  // M1: 17x9 partial products, the upper and lower bytes of b
  logic signed [25:0] pp_r[4][2];

  always_ff @(posedge i_clk) begin
    pp_r[0][0] <= a_lo * $signed({1'b0, b_lo[7:0]});
    pp_r[0][1] <= a_lo * $signed(b_lo[16:8]);
    pp_r[1][0] <= a_hi * $signed({1'b0, b_lo[7:0]});
    pp_r[1][1] <= a_hi * $signed(b_lo[16:8]);
    pp_r[2][0] <= a_lo * $signed({1'b0, b_hi[7:0]});
    pp_r[2][1] <= a_lo * $signed(b_hi[16:8]);
    pp_r[3][0] <= a_hi * $signed({1'b0, b_hi[7:0]});
    pp_r[3][1] <= a_hi * $signed(b_hi[16:8]);
  end

  // M2: 16x16 products
  logic signed [33:0] p_r[4];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 4; k++) begin
      p_r[k] <= 34'(pp_r[k][0]) + (34'(pp_r[k][1]) <<< 8);
    end
  end

  // M3: middle sum
  logic signed [34:0] mid_r;
  logic        [31:0] ll_r;
  logic signed [33:0] hh_r;

  always_ff @(posedge i_clk) begin
    mid_r <= 35'(p_r[1]) + 35'(p_r[2]);
    ll_r  <= p_r[0][31:0];
    hh_r  <= p_r[3];
  end

  // M4: low word with the middle's low half, high word with its upper part.
  // The high word's upper half is summed with and without a carry in and
  // picked by its lower half's carry, so no 34-bit carry chain is left here.
  logic        [32:0] lo_r;
  logic signed [33:0] hi_r;
  logic        [33:0] mid_up;
  logic        [17:0] hi_low;
  logic        [16:0] hi_up0;
  logic        [16:0] hi_up1;

  always_comb begin
    mid_up = 34'(mid_r >>> 16);
    hi_low = 18'(hh_r[16:0]) + 18'(mid_up[16:0]);
    hi_up0 = hh_r[33:17] + mid_up[33:17];
    hi_up1 = hh_r[33:17] + mid_up[33:17] + 17'd1;
  end

  always_ff @(posedge i_clk) begin
    lo_r <= 33'(ll_r) + {1'b0, mid_r[15:0], 16'(0)};
    hi_r <= {hi_low[17] ? hi_up1 : hi_up0, hi_low[16:0]};
  end

  // M5: carry into the high word
  logic signed [63:0] prod_r;

  always_ff @(posedge i_clk) begin
    prod_r <= {32'(hi_r + 34'(lo_r[32])), lo_r[31:0]};
  end

  // M6: shift and range check
  logic signed [63:0] shifted_r;

  always_ff @(posedge i_clk) begin
    shifted_r <= prod_r >>> ctl_r[4].shift;
  end

  // M7: saturate or wrap
  logic over;
  logic under;

  always_comb begin
    over  = !shifted_r[63] && (shifted_r[62:47] != '0);
    under = shifted_r[63] && (shifted_r[62:47] != '1);
  end

  always_ff @(posedge i_clk) begin
    if (ctl_r[5].wrap || !(over || under)) begin
      o_result <= shifted_r[DW-1:0];
    end else if (over) begin
      o_result <= {1'b0, {(DW - 1) {1'b1}}};
    end else begin
      o_result <= {1'b1, {(DW - 1) {1'b0}}};
    end
  end

  // Control pipe
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < STAGES; k++) begin
        ctl_r[k].valid <= 1'b0;
      end
    end else begin
      ctl_r[0].valid <= i_valid;
      for (int k = 1; k < STAGES; k++) begin
        ctl_r[k].valid <= ctl_r[k-1].valid;
      end
    end
    ctl_r[0].shift <= i_shift;
    ctl_r[0].wrap  <= i_wrap;
    ctl_r[0].rd    <= i_rd;
    for (int k = 1; k < STAGES; k++) begin
      ctl_r[k].shift <= ctl_r[k-1].shift;
      ctl_r[k].wrap  <= ctl_r[k-1].wrap;
      ctl_r[k].rd    <= ctl_r[k-1].rd;
    end
  end

  assign o_valid = ctl_r[STAGES-1].valid;
  assign o_rd    = ctl_r[STAGES-1].rd;

endmodule
