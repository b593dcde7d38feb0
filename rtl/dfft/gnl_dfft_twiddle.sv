// Twiddle rotation by W64^m, with m taken from the position index
module gnl_dfft_twiddle #(
    parameter  bit          PATH_MODE = 1'b0,
    parameter  int unsigned PATH      = 0,
    localparam int unsigned W         = 16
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

  localparam int unsigned TW_W = 16;
  localparam int unsigned TW_FRAC = 14;
  localparam int unsigned P_W = W + TW_W;
  localparam int unsigned LAT = 4;

  // W64^m = cos - j sin, both scaled by 2^14
  function automatic logic signed [TW_W-1:0] tw_cos(input logic [5:0] m);
    case (m)
      6'd0: tw_cos = 16384;
      6'd1: tw_cos = 16305;
      6'd2: tw_cos = 16069;
      6'd3: tw_cos = 15679;
      6'd4: tw_cos = 15137;
      6'd5: tw_cos = 14449;
      6'd6: tw_cos = 13623;
      6'd7: tw_cos = 12665;
      6'd8: tw_cos = 11585;
      6'd9: tw_cos = 10394;
      6'd10: tw_cos = 9102;
      6'd11: tw_cos = 7723;
      6'd12: tw_cos = 6270;
      6'd13: tw_cos = 4756;
      6'd14: tw_cos = 3196;
      6'd15: tw_cos = 1606;
      6'd16: tw_cos = 0;
      6'd17: tw_cos = -1606;
      6'd18: tw_cos = -3196;
      6'd19: tw_cos = -4756;
      6'd20: tw_cos = -6270;
      6'd21: tw_cos = -7723;
      6'd22: tw_cos = -9102;
      6'd23: tw_cos = -10394;
      6'd24: tw_cos = -11585;
      6'd25: tw_cos = -12665;
      6'd26: tw_cos = -13623;
      6'd27: tw_cos = -14449;
      6'd28: tw_cos = -15137;
      6'd29: tw_cos = -15679;
      6'd30: tw_cos = -16069;
      6'd31: tw_cos = -16305;
      6'd32: tw_cos = -16384;
      6'd33: tw_cos = -16305;
      6'd34: tw_cos = -16069;
      6'd35: tw_cos = -15679;
      6'd36: tw_cos = -15137;
      6'd37: tw_cos = -14449;
      6'd38: tw_cos = -13623;
      6'd39: tw_cos = -12665;
      6'd40: tw_cos = -11585;
      6'd41: tw_cos = -10394;
      6'd42: tw_cos = -9102;
      6'd43: tw_cos = -7723;
      6'd44: tw_cos = -6270;
      6'd45: tw_cos = -4756;
      6'd46: tw_cos = -3196;
      6'd47: tw_cos = -1606;
      6'd48: tw_cos = 0;
      6'd49: tw_cos = 1606;
      6'd50: tw_cos = 3196;
      6'd51: tw_cos = 4756;
      6'd52: tw_cos = 6270;
      6'd53: tw_cos = 7723;
      6'd54: tw_cos = 9102;
      6'd55: tw_cos = 10394;
      6'd56: tw_cos = 11585;
      6'd57: tw_cos = 12665;
      6'd58: tw_cos = 13623;
      6'd59: tw_cos = 14449;
      6'd60: tw_cos = 15137;
      6'd61: tw_cos = 15679;
      6'd62: tw_cos = 16069;
      6'd63: tw_cos = 16305;
      default: tw_cos = 0;
    endcase
  endfunction

  // sin(m) = cos(m - 16)
  function automatic logic signed [TW_W-1:0] tw_sin(input logic [5:0] m);
    tw_sin = tw_cos(m - 6'd16);
  endfunction

  function automatic logic [3:0] rev4(input logic [3:0] v);
    rev4 = {v[0], v[1], v[2], v[3]};
  endfunction

  logic        [     5:0]      m;
  logic signed [TW_W-1:0]      cos_r;
  logic signed [TW_W-1:0]      sin_r;
  logic signed [   W-1:0]      re_r;
  logic signed [   W-1:0]      im_r;
  logic signed [ P_W-1:0]      re_cos;
  logic signed [ P_W-1:0]      im_sin;
  logic signed [ P_W-1:0]      im_cos;
  logic signed [ P_W-1:0]      re_sin;
  logic signed [   P_W:0]      sum_re;
  logic signed [   P_W:0]      sum_im;
  logic        [ LAT-1:0]      valid_r;
  logic        [ LAT-1:0][3:0] idx_r;

  // Exponent from the position
  always_comb begin
    if (PATH_MODE) begin
      m = 6'(PATH * rev4(i_idx));
    end else begin
      m = 6'({4'd0, i_idx[1:0]} * {4'd0, i_idx[2], i_idx[3]}) << 2;
    end
  end

  // Coefficient lookup
  always_ff @(posedge i_clk) begin
    cos_r <= tw_cos(m);
    sin_r <= tw_sin(m);
    re_r  <= i_re;
    im_r  <= i_im;
  end

  // Products
  gnl_dfft_mul #(
      .A_W(W),
      .B_W(TW_W)
  ) u_re_cos (
      .i_clk(i_clk),
      .i_a  (re_r),
      .i_b  (cos_r),
      .o_p  (re_cos)
  );
  gnl_dfft_mul #(
      .A_W(W),
      .B_W(TW_W)
  ) u_im_sin (
      .i_clk(i_clk),
      .i_a  (im_r),
      .i_b  (sin_r),
      .o_p  (im_sin)
  );
  gnl_dfft_mul #(
      .A_W(W),
      .B_W(TW_W)
  ) u_im_cos (
      .i_clk(i_clk),
      .i_a  (im_r),
      .i_b  (cos_r),
      .o_p  (im_cos)
  );
  gnl_dfft_mul #(
      .A_W(W),
      .B_W(TW_W)
  ) u_re_sin (
      .i_clk(i_clk),
      .i_a  (re_r),
      .i_b  (sin_r),
      .o_p  (re_sin)
  );

  // Sum, round half up, drop the fraction
  assign sum_re = re_cos + im_sin + (P_W + 1)'(1 << (TW_FRAC - 1));
  assign sum_im = im_cos - re_sin + (P_W + 1)'(1 << (TW_FRAC - 1));

  always_ff @(posedge i_clk) begin
    o_re <= W'(sum_re >>> TW_FRAC);
    o_im <= W'(sum_im >>> TW_FRAC);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      valid_r <= '0;
      idx_r   <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], i_valid};
      idx_r   <= {idx_r[LAT-2:0], i_idx};
    end
  end

  assign o_valid = valid_r[LAT-1];
  assign o_idx   = idx_r[LAT-1];

endmodule
