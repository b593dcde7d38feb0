// 64-point FFT of one lane's zero-padded partials, four points per cycle.
// Each path takes every fourth point through a 16-point radix-2^2 delay-feedback
// transform, and a W64 twiddle plus a spatial 4-point butterfly finish the job.
// A lane's 16 cycles must arrive back to back. Butterflies are exact and nothing is scaled.
module gnl_dfft_fft
  import gnl_pkg::*;
#(
    parameter  int unsigned FLOW_TAG_W = 1,
    localparam int unsigned W          = 16,
    localparam int unsigned LATENCY    = 30
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_clear,
    input  logic                                i_valid,
    input  logic        [           3:0]        i_idx,
    input  part_t       [   FFT_PAR-1:0]        i_pts,
    input  logic        [FLOW_TAG_W-1:0]        i_tag,
    output logic                                o_valid,
    output logic        [           3:0]        o_k1,
    output logic signed [   FFT_PAR-1:0][W-1:0] o_re,
    output logic signed [   FFT_PAR-1:0][W-1:0] o_im,
    output logic        [FLOW_TAG_W-1:0]        o_tag
);

  typedef struct packed {
    logic                valid;
    logic [3:0]          idx;
    logic signed [W-1:0] re;
    logic signed [W-1:0] im;
  } flow_t;

  flow_t       [FFT_PAR-1:0]        in_r;
  flow_t       [FFT_PAR-1:0]        s1;
  flow_t       [FFT_PAR-1:0]        s2;
  flow_t       [FFT_PAR-1:0]        t1;
  flow_t       [FFT_PAR-1:0]        s3;
  flow_t       [FFT_PAR-1:0]        s4;
  flow_t       [FFT_PAR-1:0]        t2;

  logic signed [FFT_PAR-1:0][W-1:0] sp_re_r;
  logic signed [FFT_PAR-1:0][W-1:0] sp_im_r;
  logic                             sp_valid_r;
  logic        [        3:0]        sp_idx_r;

  // Zero padding from point 31 on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      for (int j = 0; j < FFT_PAR; j++) begin
        in_r[j] <= '0;
      end
    end else begin
      for (int j = 0; j < FFT_PAR; j++) begin
        in_r[j].valid <= i_valid;
        in_r[j].idx   <= i_idx;
        if ({i_idx, 2'(j)} < 6'(PARTIALS)) begin
          in_r[j].re <= W'(i_pts[j].i);
          in_r[j].im <= W'(i_pts[j].q);
        end else begin
          in_r[j].re <= '0;
          in_r[j].im <= '0;
        end
      end
    end
  end

  for (genvar j = 0; j < FFT_PAR; j++) begin : g_path
    gnl_dfft_sdf #(
        .SPAN(8)
    ) u_span8 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_valid(in_r[j].valid),
        .i_idx  (in_r[j].idx),
        .i_re   (in_r[j].re),
        .i_im   (in_r[j].im),
        .o_valid(s1[j].valid),
        .o_idx  (s1[j].idx),
        .o_re   (s1[j].re),
        .o_im   (s1[j].im)
    );

    gnl_dfft_sdf #(
        .SPAN   (4),
        .NEGJ_IN(3)
    ) u_span4 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_valid(s1[j].valid),
        .i_idx  (s1[j].idx),
        .i_re   (s1[j].re),
        .i_im   (s1[j].im),
        .o_valid(s2[j].valid),
        .o_idx  (s2[j].idx),
        .o_re   (s2[j].re),
        .o_im   (s2[j].im)
    );

    gnl_dfft_twiddle #(
        .PATH_MODE(1'b0)
    ) u_w16 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_valid(s2[j].valid),
        .i_idx  (s2[j].idx),
        .i_re   (s2[j].re),
        .i_im   (s2[j].im),
        .o_valid(t1[j].valid),
        .o_idx  (t1[j].idx),
        .o_re   (t1[j].re),
        .o_im   (t1[j].im)
    );

    gnl_dfft_sdf #(
        .SPAN    (2),
        .NEGJ_DIF(0)
    ) u_span2 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_valid(t1[j].valid),
        .i_idx  (t1[j].idx),
        .i_re   (t1[j].re),
        .i_im   (t1[j].im),
        .o_valid(s3[j].valid),
        .o_idx  (s3[j].idx),
        .o_re   (s3[j].re),
        .o_im   (s3[j].im)
    );

    gnl_dfft_sdf #(
        .SPAN(1)
    ) u_span1 (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_clear),
        .i_valid(s3[j].valid),
        .i_idx  (s3[j].idx),
        .i_re   (s3[j].re),
        .i_im   (s3[j].im),
        .o_valid(s4[j].valid),
        .o_idx  (s4[j].idx),
        .o_re   (s4[j].re),
        .o_im   (s4[j].im)
    );

    // Path 0 only needs W64^0, so it is delayed to match instead of rotated
    if (j == 0) begin : g_bypass
      flow_t [3:0] hold_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n || i_clear) begin
          hold_r <= '0;
        end else begin
          hold_r <= {hold_r[2:0], s4[j]};
        end
      end

      assign t2[j] = hold_r[3];
    end else begin : g_rotate
      gnl_dfft_twiddle #(
          .PATH_MODE(1'b1),
          .PATH     (j)
      ) u_w64 (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_clear(i_clear),
          .i_valid(s4[j].valid),
          .i_idx  (s4[j].idx),
          .i_re   (s4[j].re),
          .i_im   (s4[j].im),
          .o_valid(t2[j].valid),
          .o_idx  (t2[j].idx),
          .o_re   (t2[j].re),
          .o_im   (t2[j].im)
      );
    end
  end

  // Spatial butterflies across paths, -j on the odd difference
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      sp_valid_r <= 1'b0;
      sp_idx_r   <= '0;
    end else begin
      sp_valid_r <= t2[0].valid;
      sp_idx_r   <= t2[0].idx;
    end
    sp_re_r[0] <= t2[0].re + t2[2].re;
    sp_im_r[0] <= t2[0].im + t2[2].im;
    sp_re_r[1] <= t2[1].re + t2[3].re;
    sp_im_r[1] <= t2[1].im + t2[3].im;
    sp_re_r[2] <= t2[0].re - t2[2].re;
    sp_im_r[2] <= t2[0].im - t2[2].im;
    sp_re_r[3] <= t2[1].im - t2[3].im;
    sp_im_r[3] <= t2[3].re - t2[1].re;
  end

  // Outputs in bin order k1, k1 + 16, k1 + 32, k1 + 48
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      o_valid <= 1'b0;
      o_k1    <= '0;
    end else begin
      o_valid <= sp_valid_r;
      o_k1    <= {sp_idx_r[0], sp_idx_r[1], sp_idx_r[2], sp_idx_r[3]};
    end
    o_re[0] <= sp_re_r[0] + sp_re_r[1];
    o_im[0] <= sp_im_r[0] + sp_im_r[1];
    o_re[1] <= sp_re_r[2] + sp_re_r[3];
    o_im[1] <= sp_im_r[2] + sp_im_r[3];
    o_re[2] <= sp_re_r[0] - sp_re_r[1];
    o_im[2] <= sp_im_r[0] - sp_im_r[1];
    o_re[3] <= sp_re_r[2] - sp_re_r[3];
    o_im[3] <= sp_im_r[2] - sp_im_r[3];
  end

  gnl_delay #(
      .WIDTH(FLOW_TAG_W),
      .DEPTH(LATENCY)
  ) u_tag (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_tag),
      .o_q    (o_tag)
  );

`ifndef SYNTHESIS
  // The four paths stay in step
  a_paths_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    t2[1].valid == t2[0].valid && t2[3].valid == t2[0].valid && t2[1].idx == t2[0].idx);
`endif

endmodule
