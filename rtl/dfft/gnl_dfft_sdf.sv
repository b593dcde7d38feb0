// One radix-2 delay-feedback butterfly of the 16-point path transform
module gnl_dfft_sdf #(
    parameter  int unsigned SPAN     = 8,
    parameter  int          NEGJ_IN  = -1,
    parameter  int          NEGJ_DIF = -1,
    localparam int unsigned W        = 16
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_clear,
    input  logic                i_valid,
    input  logic        [  3:0] i_idx,
    input  logic signed [W-1:0] i_re,
    input  logic signed [W-1:0] i_im,
    output logic                o_valid,
    output logic        [  3:0] o_idx,
    output logic signed [W-1:0] o_re,
    output logic signed [W-1:0] o_im
);

  localparam int unsigned SPAN_BIT = $clog2(SPAN);

  typedef struct packed {
    logic signed [W-1:0] re;
    logic signed [W-1:0] im;
  } cplx_t;

  typedef struct packed {
    logic       valid;
    logic [3:0] idx;
  } tag_t;

  cplx_t [SPAN-1:0] line_r;
  tag_t  [SPAN-1:0] tag_r;
  cplx_t            head;
  cplx_t            b_in;
  cplx_t            diff;
  cplx_t            push;
  cplx_t            out_nxt;
  logic             second;

  assign head   = line_r[SPAN-1];
  assign second = i_valid && i_idx[SPAN_BIT];

  // Second input of the pair, optionally times -j
  always_comb begin
    b_in.re = i_re;
    b_in.im = i_im;
    if (NEGJ_IN >= 0 && i_idx[NEGJ_IN]) begin
      b_in.re = i_im;
      b_in.im = -i_re;
    end
  end

  // Difference, optionally times -j
  always_comb begin
    diff.re = head.re - b_in.re;
    diff.im = head.im - b_in.im;
    if (NEGJ_DIF >= 0 && i_idx[NEGJ_DIF]) begin
      diff.re = head.im - b_in.im;
      diff.im = b_in.re - head.re;
    end
  end

  // Sum leaves now, difference waits in the line
  always_comb begin
    if (second) begin
      out_nxt.re = head.re + b_in.re;
      out_nxt.im = head.im + b_in.im;
      push       = diff;
    end else begin
      out_nxt = head;
      push.re = i_re;
      push.im = i_im;
    end
  end

  always_ff @(posedge i_clk) begin
    line_r[0] <= push;
    for (int unsigned k = 1; k < SPAN; k++) begin
      line_r[k] <= line_r[k-1];
    end
    o_re <= out_nxt.re;
    o_im <= out_nxt.im;
  end

  // Position tags follow the data by SPAN cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      tag_r   <= '0;
      o_valid <= 1'b0;
      o_idx   <= '0;
    end else begin
      tag_r[0] <= '{valid: i_valid, idx: i_idx};
      for (int unsigned k = 1; k < SPAN; k++) begin
        tag_r[k] <= tag_r[k-1];
      end
      o_valid <= tag_r[SPAN-1].valid;
      o_idx   <= tag_r[SPAN-1].idx;
    end
  end

endmodule
