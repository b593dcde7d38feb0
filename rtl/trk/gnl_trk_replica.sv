// Chip factor of every tap and sample, from the tap's code positions over the
// sample and the chip window. The edge inside a sample is a chip edge on C/A,
// and on E1 a half-chip edge of the BOC(1,1) replica, weighted by the part of
// the sample past it. Stages S3 to S7 of the datapath, factors out at S8.
module gnl_trk_replica
  import gnl_pkg::*;
  import gnl_trk_pkg::*;
#(
    localparam int unsigned NS = 2
) (
    input  logic                                                   i_clk,
    // S3
    input  logic                                                   i_e1,
    input  logic       [         7:0]                              i_frac_0,
    input  logic       [        32:0]                              i_frac_1,
    input  logic       [        33:0]                              i_end_1,
    input  logic       [NUM_TAPS-1:0][TAP_OFF_W-1:0]               i_tap_off,
    input  code_rate_t [      NS-1:0]                              i_rate,
    // S7
    input  logic       [         7:0]                              i_ext_chip,
    input  logic       [         7:0]                              i_ext_valid,
    // S8
    output logic       [NUM_TAPS-1:0][       NS-1:0][FACTOR_W-1:0] o_factor
);

  typedef logic signed [FACTOR_W-1:0] factor_t;
  typedef logic [NUM_TAPS-1:0][NS-1:0][1:0] tap_index_t;
  typedef logic [NUM_TAPS-1:0][NS-1:0] tap_flag_t;

  // S3: tap positions, edges and overlaps
  tap_index_t idx_3;
  tap_flag_t edge_3;
  tap_flag_t next_3;
  tap_flag_t flip_a_3;
  tap_flag_t flip_b_3;
  logic [NUM_TAPS-1:0][NS-1:0][31:0] over_3;

  // The offset only reaches bits 24 and up, so only the top of each phase is added
  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      logic signed [TAP_OFF_W-1:0] off_raw;
      logic signed [11:0] off;
      logic signed [NS:0][11:0] pos;
      logic [NS-1:0][23:0] low;
      off_raw = $signed(i_tap_off[t]);
      if (off_raw > 10'sd256) off_raw = 10'sd256;
      if (off_raw < -10'sd256) off_raw = -10'sd256;
      off    = 12'(off_raw);
      pos[0] = $signed({4'b0, i_frac_0}) + off;
      pos[1] = $signed({3'b0, i_frac_1[32:24]}) + off;
      pos[2] = $signed({2'b0, i_end_1[33:24]}) + off;
      low[0] = i_frac_1[23:0];
      low[1] = i_end_1[23:0];

      for (int s = 0; s < NS; s++) begin
        logic [11:7] start;
        logic [11:0] stop;
        logic second_half;
        start = pos[s][11:7];
        stop = pos[s+1];
        second_half = start[7];
        idx_3[t][s] = 2'(start[11:8] + 4'd1);
        if (i_e1) begin
          edge_3[t][s]   = stop[11:7] != start[11:7];
          over_3[t][s]   = {1'b0, stop[6:0], low[s]};
          next_3[t][s]   = second_half;
          flip_a_3[t][s] = second_half;
          flip_b_3[t][s] = !second_half;
        end else begin
          edge_3[t][s]   = stop[11:8] != start[11:8];
          over_3[t][s]   = {stop[7:0], low[s]};
          next_3[t][s]   = 1'b1;
          flip_a_3[t][s] = 1'b0;
          flip_b_3[t][s] = 1'b0;
        end
      end
    end
  end

  tap_index_t idx_4;
  tap_flag_t edge_4;
  tap_flag_t next_4;
  tap_flag_t flip_a_4;
  tap_flag_t flip_b_4;
  logic [NUM_TAPS-1:0][NS-1:0][31:0] over_4;
  code_rate_t [NS-1:0] rate_4;

  always_ff @(posedge i_clk) begin
    idx_4    <= idx_3;
    edge_4   <= edge_3;
    next_4   <= next_3;
    flip_a_4 <= flip_a_3;
    flip_b_4 <= flip_b_3;
    over_4   <= over_3;
    rate_4   <= i_rate;
  end

  // S4: normalize the overlap
  logic [NUM_TAPS-1:0][NS-1:0][15:0] over_norm;

  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      for (int s = 0; s < NS; s++) begin
        over_norm[t][s] = edge_4[t][s] ? 16'((over_4[t][s] << rate_4[s].shift) >> 16) : 16'd0;
      end
    end
  end

  tap_index_t idx_5;
  tap_flag_t next_5;
  tap_flag_t flip_a_5;
  tap_flag_t flip_b_5;
  logic [NUM_TAPS-1:0][NS-1:0][15:0] over_5;
  logic [NS-1:0][RECIP_W-1:0] rec_5;

  always_ff @(posedge i_clk) begin
    idx_5    <= idx_4;
    next_5   <= next_4;
    flip_a_5 <= flip_a_4;
    flip_b_5 <= flip_b_4;
    over_5   <= over_norm;
    for (int s = 0; s < NS; s++) rec_5[s] <= rate_4[s].rec;
  end

  // S5: weight product, first half
  tap_index_t idx_6;
  tap_flag_t next_6;
  tap_flag_t flip_a_6;
  tap_flag_t flip_b_6;
  logic [NUM_TAPS-1:0][NS-1:0][23:0] prod_hi_6;
  logic [NUM_TAPS-1:0][NS-1:0][23:0] prod_lo_6;

  always_ff @(posedge i_clk) begin
    idx_6    <= idx_5;
    next_6   <= next_5;
    flip_a_6 <= flip_a_5;
    flip_b_6 <= flip_b_5;
    for (int t = 0; t < NUM_TAPS; t++) begin
      for (int s = 0; s < NS; s++) begin
        prod_hi_6[t][s] <= 24'(over_5[t][s][15:8]) * 24'(rec_5[s]);
        prod_lo_6[t][s] <= 24'(over_5[t][s][7:0]) * 24'(rec_5[s]);
      end
    end
  end

  // S6: weight in 1/32 of the sample
  logic [NUM_TAPS-1:0][NS-1:0][WEIGHT_W-1:0] weight_6;

  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      for (int s = 0; s < NS; s++) begin
        logic [32:0] prod;
        logic [ 6:0] w;
        prod = (33'(prod_hi_6[t][s]) << 8) + 33'(prod_lo_6[t][s]) + 33'(1 << 25);
        w    = 7'(prod >> 26);
        weight_6[t][s] = (w > 7'd32) ? WEIGHT_W'(32) : WEIGHT_W'(w);
      end
    end
  end

  tap_index_t idx_7;
  tap_flag_t next_7;
  tap_flag_t flip_a_7;
  tap_flag_t flip_b_7;
  logic [NUM_TAPS-1:0][NS-1:0][WEIGHT_W-1:0] weight_7;

  always_ff @(posedge i_clk) begin
    idx_7    <= idx_6;
    next_7   <= next_6;
    flip_a_7 <= flip_a_6;
    flip_b_7 <= flip_b_6;
    weight_7 <= weight_6;
  end

  // S7: replica bits either side of the edge and the factor. The second bit
  // comes from the next chip after a chip edge, and from the same chip with
  // the subcarrier's sign turned after a mid-chip edge.
  factor_t [NUM_TAPS-1:0][NS-1:0] factor_7;

  always_comb begin
    for (int t = 0; t < NUM_TAPS; t++) begin
      for (int s = 0; s < NS; s++) begin
        logic [2:0] k;
        logic [2:0] kb;
        logic a;
        logic b;
        logic usable;
        factor_t h;
        k = 3'(idx_7[t][s]);
        kb = k + 3'(next_7[t][s]);
        a = i_ext_chip[k] ^ flip_a_7[t][s];
        b = i_ext_chip[kb] ^ flip_b_7[t][s];
        usable = i_ext_valid[k] && (weight_7[t][s] == '0 || i_ext_valid[kb]);
        if (weight_7[t][s] == '0 || a == b) h = FACTOR_W'(16);
        else h = factor_t'(7'sd16 - $signed({1'b0, weight_7[t][s]}));
        if (!usable) h = '0;
        factor_7[t][s] = a ? -h : h;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_factor <= factor_7;
  end

endmodule
