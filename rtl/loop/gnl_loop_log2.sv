// Base-2 logarithm in 2^-16 units, leading one plus a corrected mantissa
module gnl_loop_log2
  import gnl_loop_pkg::*;
(
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    input  data_t            i_x,
    input  logic  [RA_W-1:0] i_rd,
    output logic             o_valid,
    output logic  [RA_W-1:0] o_rd,
    output data_t            o_result
);

  // round(2^16 * (log2(1 + (i + 0.5) / 64) - (i + 0.5) / 64))
  localparam logic [63:0][12:0] CORRECTION = {
    13'd142,
    13'd421,
    13'd695,
    13'd963,
    13'd1224,
    13'd1480,
    13'd1729,
    13'd1971,
    13'd2207,
    13'd2437,
    13'd2659,
    13'd2875,
    13'd3084,
    13'd3286,
    13'd3481,
    13'd3668,
    13'd3848,
    13'd4020,
    13'd4184,
    13'd4341,
    13'd4490,
    13'd4630,
    13'd4762,
    13'd4885,
    13'd5000,
    13'd5106,
    13'd5203,
    13'd5291,
    13'd5370,
    13'd5439,
    13'd5498,
    13'd5547,
    13'd5586,
    13'd5615,
    13'd5633,
    13'd5641,
    13'd5637,
    13'd5622,
    13'd5595,
    13'd5557,
    13'd5507,
    13'd5444,
    13'd5368,
    13'd5280,
    13'd5178,
    13'd5063,
    13'd4934,
    13'd4791,
    13'd4633,
    13'd4460,
    13'd4272,
    13'd4068,
    13'd3848,
    13'd3611,
    13'd3358,
    13'd3087,
    13'd2797,
    13'd2490,
    13'd2163,
    13'd1817,
    13'd1450,
    13'd1063,
    13'd654,
    13'd224
  };

  logic  [     2:0] valid_r;
  logic  [RA_W-1:0] rd_r    [2];
  data_t            x_r;
  logic             pos_r   [2];
  logic  [     5:0] lead_r  [2];
  logic  [    15:0] mant_r;

  // S1: leading one
  logic  [     5:0] lead;

  always_comb begin
    lead = '0;
    for (int b = 0; b < DW; b++) begin
      if (i_x[b]) begin
        lead = 6'(b);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    x_r       <= i_x;
    pos_r[0]  <= !i_x[DW-1] && (i_x != '0);
    lead_r[0] <= lead;
    rd_r[0]   <= i_rd;
  end

  // S2: mantissa below the leading one
  /* verilator lint_off UNUSEDSIGNAL */  // only the 16 bits below the leading one are kept
  logic [DW-1:0] aligned;
  /* verilator lint_on UNUSEDSIGNAL */

  assign aligned = x_r << (6'(DW - 1) - lead_r[0]);

  always_ff @(posedge i_clk) begin
    mant_r    <= aligned[DW-2-:16];
    pos_r[1]  <= pos_r[0];
    lead_r[1] <= lead_r[0];
    rd_r[1]   <= rd_r[0];
  end

  // S3: correction and exponent
  always_ff @(posedge i_clk) begin
    if (pos_r[1]) begin
      o_result <= DW'({lead_r[1], 16'(0)}) + DW'(mant_r) + DW'(CORRECTION[mant_r[15:10]]);
    end else begin
      o_result <= '0;
    end
    o_rd <= rd_r[1];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  assign o_valid = valid_r[2];

endmodule
