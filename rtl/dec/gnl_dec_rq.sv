// Requantizer to 3-bit sign and magnitude with its own level loop.
//
// Magnitudes are taken as the one's complement of negative sums, so the
// quantizer is symmetric about minus one half and zero never lands on one side.
// The level loop moves the step so that the share of I and Q values in the
// outer magnitude matches the target, and skips blanked samples.
module gnl_dec_rq
  import gnl_pkg::*;
#(
    parameter int unsigned SUM_W = 14
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  rq_cfg_t                 i_cfg,
    input  logic                    i_valid,
    input  logic signed [SUM_W-1:0] i_re,
    input  logic signed [SUM_W-1:0] i_im,
    input  logic                    i_blank,
    output logic                    o_valid,
    output smp3_t                   o_smp,
    output logic        [      7:0] o_level
);

  localparam int unsigned LEVEL_W = 8;
  localparam int unsigned FRAC_W = 16;
  localparam int unsigned ACC_W = LEVEL_W + FRAC_W;
  localparam int unsigned DELTA_W = FRAC_W + 3;
  localparam int unsigned LEVEL_RESET = 32;
  localparam logic [ACC_W-1:0] ACC_MIN = ACC_W'(1) << FRAC_W;
  localparam logic [ACC_W-1:0] ACC_MAX = '1;

  // Thresholds for magnitudes 1, 2 and 3
  logic [LEVEL_W-1:0] step1_r;
  logic [  LEVEL_W:0] step2_r;
  logic [LEVEL_W+1:0] step3_r;

  function automatic logic [1:0] magnitude(
      input logic signed [SUM_W-1:0] value, input logic [LEVEL_W-1:0] step1,
      input logic [LEVEL_W:0] step2, input logic [LEVEL_W+1:0] step3);
    logic [SUM_W-2:0] size;
    size = value[SUM_W-2:0] ^ {(SUM_W - 1) {value[SUM_W-1]}};
    if (SUM_W'(size) >= SUM_W'(step3)) return 2'd3;
    if (SUM_W'(size) >= SUM_W'(step2)) return 2'd2;
    if (SUM_W'(size) >= SUM_W'(step1)) return 2'd1;
    return 2'd0;
  endfunction

  // Quantize
  logic  valid_r;
  smp3_t smp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
      smp_r   <= '0;
    end else begin
      valid_r <= i_valid;
      if (i_valid) begin
        smp_r.i.sign <= i_re[SUM_W-1];
        smp_r.i.mag  <= magnitude(i_re, step1_r, step2_r, step3_r);
        smp_r.q.sign <= i_im[SUM_W-1];
        smp_r.q.mag  <= magnitude(i_im, step1_r, step2_r, step3_r);
        smp_r.blank  <= i_blank;
      end
    end
  end

  assign o_valid = valid_r;
  assign o_smp   = smp_r;

  // Loop error, scaled by the loop gain
  logic        [        1:0] outer;
  logic signed [DELTA_W-1:0] error;
  logic signed [DELTA_W-1:0] delta_r;
  logic                      delta_valid_r;

  assign outer = 2'(smp_r.i.mag == 2'd3) + 2'(smp_r.q.mag == 2'd3);
  assign error = $signed({1'b0, outer, {FRAC_W{1'b0}}}) - $signed({2'b00, i_cfg.rq_target, 1'b0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delta_r       <= '0;
      delta_valid_r <= 1'b0;
    end else begin
      delta_valid_r <= valid_r && !smp_r.blank;
      if (valid_r) begin
        delta_r <= error >>> i_cfg.rq_loop_log2;
      end
    end
  end

  // Level accumulator
  logic [ACC_W-1:0] level_acc_r;
  logic signed [ACC_W+1:0] level_sum;

  assign level_sum = $signed({2'b00, level_acc_r}) + (ACC_W + 2)'(delta_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_acc_r <= ACC_W'(LEVEL_RESET) << FRAC_W;
    end else if (i_cfg.rq_freeze) begin
      level_acc_r <= {i_cfg.rq_manual, {FRAC_W{1'b0}}};
    end else if (delta_valid_r) begin
      if (level_sum < $signed({2'b00, ACC_MIN})) begin
        level_acc_r <= ACC_MIN;
      end else if (level_sum > $signed({2'b00, ACC_MAX})) begin
        level_acc_r <= ACC_MAX;
      end else begin
        level_acc_r <= ACC_W'(level_sum);
      end
    end
  end

  // Thresholds follow the level a cycle later
  logic [LEVEL_W-1:0] level;

  assign level = level_acc_r[ACC_W-1:FRAC_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step1_r <= LEVEL_W'(LEVEL_RESET);
      step2_r <= (LEVEL_W + 1)'(2 * LEVEL_RESET);
      step3_r <= (LEVEL_W + 2)'(3 * LEVEL_RESET);
    end else begin
      step1_r <= level;
      step2_r <= {level, 1'b0};
      step3_r <= (LEVEL_W + 2)'(level) + (LEVEL_W + 2)'({level, 1'b0});
    end
  end

  assign o_level = level;

`ifndef SYNTHESIS
  // The loop closes before a sample four cycles later
  a_loop_closes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |=> !i_valid [* 3]);
`endif

endmodule
