// Rotation and lane correlators of the acquisition engine. Each sample is
// rotated by the job's centre-frequency NCO and then multiplied in every lane
// by that lane's replica half-chip. At the end of each partial all lanes move
// their sums to hold registers, which drain two lanes a cycle into the
// corner-turn RAM while the next partial accumulates.
module gnl_acq_lanes
  import gnl_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 128,
    localparam int unsigned PAIRS     = NUM_LANES / 2,
    localparam int unsigned PAIR_W    = (PAIRS > 1) ? $clog2(PAIRS) : 1,
    localparam int unsigned CT_AW     = PAIR_W + 3
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_abort,
    input  logic                  i_valid,
    input  q3_t                   i_i,
    input  q3_t                   i_q,
    input  logic                  i_blank,
    input  logic                  i_first_pass,
    input  logic  [   RATE_W-1:0] i_rate,
    input  logic                  i_last_part,
    input  logic  [          4:0] i_part,
    input  logic                  i_last_ms,
    input  logic                  i_buf,
    input  logic  [NUM_LANES-1:0] i_replica,
    output logic                  o_load_live,
    output logic                  o_shift,
    output logic                  o_drain_we,
    output logic                  o_drain_buf,
    output logic  [          1:0] o_drain_bank,
    output logic  [    CT_AW-1:0] o_drain_addr,
    output part_t [          1:0] o_drain_data,
    output logic                  o_drain_done,
    output logic                  o_drain_done_buf
);

  localparam int unsigned LVL_W = 4;
  localparam int unsigned TAB_W = 6;
  localparam int unsigned PROD_W = LVL_W + TAB_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned ROT_SHIFT = 5;

  typedef struct packed {
    logic       first_pass;
    logic       last_part;
    logic [4:0] part;
    logic       last_ms;
    logic       buffer;
  } tag_t;

  function automatic logic signed [TAB_W-1:0] cos_table(logic [4:0] index);
    unique case (index)
      5'd0, 5'd31:  return 6'sd24;
      5'd1, 5'd30:  return 6'sd23;
      5'd2, 5'd29:  return 6'sd21;
      5'd3, 5'd28:  return 6'sd19;
      5'd4, 5'd27:  return 6'sd15;
      5'd5, 5'd26:  return 6'sd11;
      5'd6, 5'd25:  return 6'sd7;
      5'd7, 5'd24:  return 6'sd2;
      5'd8, 5'd23:  return -6'sd2;
      5'd9, 5'd22:  return -6'sd7;
      5'd10, 5'd21: return -6'sd11;
      5'd11, 5'd20: return -6'sd15;
      5'd12, 5'd19: return -6'sd19;
      5'd13, 5'd18: return -6'sd21;
      5'd14, 5'd17: return -6'sd23;
      default:      return -6'sd24;
    endcase
  endfunction

  function automatic logic signed [LVL_W-1:0] level(q3_t value);
    logic signed [LVL_W-1:0] magnitude;
    magnitude = LVL_W'({value.mag, 1'b1});
    return value.sign ? -magnitude : magnitude;
  endfunction

  // Phase accumulator
  logic [ RATE_W-1:0] rate_r;
  logic [ RATE_W-1:0] rate_now;
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] phase_now;

  assign rate_now  = i_first_pass ? i_rate : rate_r;
  assign phase_now = i_first_pass ? '0 : phase_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      rate_r  <= rate_now;
      phase_r <= phase_now + rate_now;
    end
  end

  // Stage 1, sample and phase
  logic                     s1_valid_r;
  tag_t                     s1_tag_r;
  q3_t                      s1_i_r;
  q3_t                      s1_q_r;
  logic                     s1_blank_r;
  logic        [       4:0] s1_index_r;

  // Stage 2, levels and table
  logic                     s2_valid_r;
  tag_t                     s2_tag_r;
  logic signed [ LVL_W-1:0] s2_i_r;
  logic signed [ LVL_W-1:0] s2_q_r;
  logic                     s2_blank_r;
  logic signed [ TAB_W-1:0] s2_cos_r;
  logic signed [ TAB_W-1:0] s2_sin_r;

  // Stage 3, products
  logic                     s3_valid_r;
  tag_t                     s3_tag_r;
  logic                     s3_blank_r;
  logic signed [PROD_W-1:0] s3_ic_r;
  logic signed [PROD_W-1:0] s3_qs_r;
  logic signed [PROD_W-1:0] s3_qc_r;
  logic signed [PROD_W-1:0] s3_is_r;

  // Stage 4, rotated sample at the lanes
  logic                     s4_valid_r;
  logic                     s4_last_part_r;
  logic        [       4:0] s4_part_r;
  logic                     s4_last_ms_r;
  logic                     s4_buf_r;
  logic signed [ LVL_W-1:0] s4_rot_i_r;
  logic signed [ LVL_W-1:0] s4_rot_q_r;

  logic signed [ SUM_W-1:0] sum_i;
  logic signed [ SUM_W-1:0] sum_q;
  logic signed [ SUM_W-1:0] round_i;
  logic signed [ SUM_W-1:0] round_q;

  assign sum_i   = SUM_W'(s3_ic_r) + SUM_W'(s3_qs_r) + SUM_W'(1 << (ROT_SHIFT - 1));
  assign sum_q   = SUM_W'(s3_qc_r) - SUM_W'(s3_is_r) + SUM_W'(1 << (ROT_SHIFT - 1));
  assign round_i = sum_i >>> ROT_SHIFT;
  assign round_q = sum_q >>> ROT_SHIFT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_tag_r.first_pass <= i_first_pass;
    s1_tag_r.last_part  <= i_last_part;
    s1_tag_r.part       <= i_part;
    s1_tag_r.last_ms    <= i_last_ms;
    s1_tag_r.buffer     <= i_buf;
    s1_i_r              <= i_i;
    s1_q_r              <= i_q;
    s1_blank_r          <= i_blank;
    s1_index_r          <= phase_now[PHASE_W-1-:5];

    s2_tag_r            <= s1_tag_r;
    s2_i_r              <= level(s1_i_r);
    s2_q_r              <= level(s1_q_r);
    s2_blank_r          <= s1_blank_r;
    s2_cos_r            <= cos_table(s1_index_r);
    s2_sin_r            <= cos_table(s1_index_r - 5'd8);

    s3_tag_r            <= s2_tag_r;
    s3_blank_r          <= s2_blank_r;
    s3_ic_r             <= s2_i_r * s2_cos_r;
    s3_qs_r             <= s2_q_r * s2_sin_r;
    s3_qc_r             <= s2_q_r * s2_cos_r;
    s3_is_r             <= s2_i_r * s2_sin_r;

    s4_last_part_r      <= s3_tag_r.last_part;
    s4_part_r           <= s3_tag_r.part;
    s4_last_ms_r        <= s3_tag_r.last_ms;
    s4_buf_r            <= s3_tag_r.buffer;
    s4_rot_i_r          <= s3_blank_r ? '0 : LVL_W'(round_i);
    s4_rot_q_r          <= s3_blank_r ? '0 : LVL_W'(round_q);
  end

  // The live replica must hold the new pass when its first sample reaches the
  // lanes, so it is loaded as that sample enters stage 4
  assign o_load_live = s3_valid_r && s3_tag_r.first_pass;
  assign o_shift     = s4_valid_r;

  // Lanes
  part_t [NUM_LANES-1:0] acc_r;
  part_t [NUM_LANES-1:0] hold_r;
  logic                  drain_r;
  logic  [   PAIR_W-1:0] drain_pair_r;
  logic  [          4:0] drain_part_r;
  logic                  drain_buf_r;
  logic                  drain_final_r;
  logic                  drain_last;

  assign drain_last = drain_pair_r == PAIR_W'(PAIRS - 1);

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    logic signed [PART_W-1:0] term_i;
    logic signed [PART_W-1:0] term_q;
    logic signed [PART_W-1:0] sum_lane_i;
    logic signed [PART_W-1:0] sum_lane_q;

    // Chip 1 is -1
    assign term_i     = i_replica[lane] ? -PART_W'(s4_rot_i_r) : PART_W'(s4_rot_i_r);
    assign term_q     = i_replica[lane] ? -PART_W'(s4_rot_q_r) : PART_W'(s4_rot_q_r);
    assign sum_lane_i = acc_r[lane].i + term_i;
    assign sum_lane_q = acc_r[lane].q + term_q;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_abort) begin
        acc_r[lane] <= '0;
      end else if (s4_valid_r) begin
        if (s4_last_part_r) begin
          acc_r[lane] <= '0;
        end else begin
          acc_r[lane].i <= sum_lane_i;
          acc_r[lane].q <= sum_lane_q;
        end
      end
    end

    // Hold registers shift down one pair per drain cycle
    always_ff @(posedge i_clk) begin
      if (s4_valid_r && s4_last_part_r) begin
        hold_r[lane].i <= sum_lane_i;
        hold_r[lane].q <= sum_lane_q;
      end else if (drain_r && (lane + 2 < NUM_LANES)) begin
        hold_r[lane] <= hold_r[(lane+2)%NUM_LANES];
      end
    end
  end

  // Drain
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      drain_r <= 1'b0;
    end else if (s4_valid_r && s4_last_part_r) begin
      drain_r <= 1'b1;
    end else if (drain_last) begin
      drain_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r && s4_last_part_r) begin
      drain_pair_r  <= '0;
      drain_part_r  <= s4_part_r;
      drain_buf_r   <= s4_buf_r;
      drain_final_r <= s4_last_ms_r;
    end else if (drain_r) begin
      drain_pair_r <= drain_pair_r + 1'b1;
    end
  end

  assign o_drain_we       = drain_r;
  assign o_drain_buf      = drain_buf_r;
  assign o_drain_bank     = drain_part_r[1:0];
  assign o_drain_addr     = {drain_pair_r, drain_part_r[4:2]};
  assign o_drain_data     = {hold_r[1], hold_r[0]};
  assign o_drain_done     = drain_r && drain_last && drain_final_r;
  assign o_drain_done_buf = drain_buf_r;

`ifndef SYNTHESIS
  // A drain must end before the next partial is captured
  a_drain_before_capture :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    (s4_valid_r && s4_last_part_r) |-> (!drain_r || drain_last));

  a_rotation_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    s3_valid_r |-> (round_i <= 7) && (round_i >= -7) && (round_q <= 7) && (round_q >= -7));
`endif

endmodule
