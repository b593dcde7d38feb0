// FFT core against the bit-exact model
module tb_gnl_dfft_fft;
  import gnl_pkg::*;

  localparam int unsigned W = 16;

  logic                             clk = 1'b0;
  logic                             rst_n = 1'b0;
  logic                             valid = 1'b0;
  logic                             clear = 1'b0;
  logic [3:0]                       idx = '0;
  part_t [FFT_PAR-1:0]              pts = '0;
  logic [15:0]                      tag = '0;
  logic                             out_valid;
  logic [3:0]                       out_k1;
  logic signed [FFT_PAR-1:0][W-1:0] out_re;
  logic signed [FFT_PAR-1:0][W-1:0] out_im;
  logic [15:0]                      out_tag;

  always #1 clk = !clk;

  gnl_dfft_fft #(
    .FLOW_TAG_W(16)
  ) dut (
    .i_clk  (clk),
    .i_rst_n(rst_n),
    .i_clear(clear),
    .i_valid(valid),
    .i_idx  (idx),
    .i_pts  (pts),
    .i_tag  (tag),
    .o_valid(out_valid),
    .o_k1   (out_k1),
    .o_re   (out_re),
    .o_im   (out_im),
    .o_tag  (out_tag)
  );

  int frames;
  int errors = 0;
  int done_frames = 0;
  logic [9:0] in_pts[][64][2];
  logic [15:0] exp_bins[][64][2];
  logic [15:0] got_re[64];
  logic [15:0] got_im[64];
  int fout;
  int cycles = 0;

  initial begin
    int fin;
    int fexp;
    int code;
    fin = $fopen("fft_in.txt", "r");
    fexp = $fopen("fft_exp.txt", "r");
    if (fin == 0 || fexp == 0) $fatal(1, "vector files missing");
    code = $fscanf(fin, "%d", frames);
    in_pts = new[frames];
    exp_bins = new[frames];
    for (int f = 0; f < frames; f++) begin
      for (int n = 0; n < 64; n++) code = $fscanf(fin, "%h %h", in_pts[f][n][0], in_pts[f][n][1]);
      for (int k = 0; k < 64; k++) code = $fscanf(fexp, "%h %h", exp_bins[f][k][0], exp_bins[f][k][1]);
    end
    fout = $fopen("fft_out.txt", "w");

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Frames back to back, with a gap now and then
    for (int f = 0; f < frames; f++) begin
      for (int c = 0; c < 16; c++) begin
        valid <= 1'b1;
        idx   <= 4'(c);
        tag   <= 16'(f);
        for (int j = 0; j < FFT_PAR; j++) begin
          pts[j].i <= in_pts[f][4*c+j][0];
          pts[j].q <= in_pts[f][4*c+j][1];
        end
        @(posedge clk);
      end
      if (f % 7 == 3) begin
        valid <= 1'b0;
        repeat (f % 5 + 1) @(posedge clk);
      end
    end
    valid <= 1'b0;
    wait (done_frames == frames);
    repeat (4) @(posedge clk);

    // A clear on an idle core must not make an output
    clear <= 1'b1;
    repeat (3) @(posedge clk);
    clear <= 1'b0;
    repeat (8) @(posedge clk);
    if (valid_beats != 16 * frames) begin
      $display("ERROR %0d output beats for %0d frames", valid_beats, frames);
      errors++;
    end
    $fclose(fout);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d mismatches)", errors);
    $finish;
  end

  // Every output beat, reset included, answers an input beat
  // The first edge is skipped because the register is still unset before it
  int valid_beats = 0;
  bit after_first_edge = 1'b0;
  always @(posedge clk) begin
    if (after_first_edge && out_valid !== 1'b0) valid_beats++;
    after_first_edge = 1'b1;
  end

  // Collect one frame per 16 outputs
  always @(posedge clk) begin
    if (out_valid) begin
      for (int k2 = 0; k2 < FFT_PAR; k2++) begin
        got_re[out_k1+16*k2] = out_re[k2];
        got_im[out_k1+16*k2] = out_im[k2];
      end
      if (out_k1 == 4'd15) begin
        int f;
        f = int'(out_tag);
        if (f != done_frames) begin
          $display("ERROR frame %0d out of order, expected %0d", f, done_frames);
          errors++;
        end
        for (int k = 0; k < 64; k++) begin
          if (got_re[k] !== exp_bins[f][k][0] || got_im[k] !== exp_bins[f][k][1]) begin
            if (errors < 10) $display("mismatch frame %0d bin %0d: got %h %h expected %h %h", f, k, got_re[k],
                                     got_im[k], exp_bins[f][k][0], exp_bins[f][k][1]);
            errors++;
          end
          $fwrite(fout, "%h %h ", got_re[k], got_im[k]);
        end
        $fwrite(fout, "\n");
        done_frames++;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > 20000) begin
      $display("TEST FAILED (watchdog)");
      $fatal(1, "watchdog");
    end
  end

endmodule
