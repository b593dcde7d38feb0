// Sample-file front end and RF gain model for one pair of ADCs
module gnl_tb_adc #(
  parameter int unsigned AGC_W = 8
) (
  input  logic             i_clk,
  input  logic [AGC_W-1:0] i_agc_l1,
  input  logic [AGC_W-1:0] i_agc_l5,
  output logic [      3:0] o_l1_i,
  output logic [      3:0] o_l1_q,
  output logic [      3:0] o_l5_i,
  output logic [      3:0] o_l5_q,
  output logic             o_time_mark
);
  import gnl_tb_pkg::*;

  // File lines hold "l1_i l1_q l5_i l5_q mark" as signed decimals. In raw mode
  // they are ADC codes. In rf mode they are in 1/256 of an ADC step at unity
  // gain, and the AGC word sets the gain before the 4-bit quantizer.
  int          fd = 0;
  int          log_fd = 0;
  string       path;
  bit          rf_mode = 0;
  bit          wrap = 1;
  bit          running = 0;
  bit          at_end = 0;
  longint      index = 0;
  longint      file_samples = 0;
  int unsigned agc_unity = 128;
  real         agc_db_per_step = 0.25;

  // Stuck bits, one byte per band laid out as {i, q}
  logic [7:0]  stuck_mask_l1 = '0;
  logic [7:0]  stuck_value_l1 = '0;
  logic [7:0]  stuck_mask_l5 = '0;
  logic [7:0]  stuck_value_l5 = '0;

  function automatic void open(string file, bit rf, bit loop_file, string log_path = "");
    path    = file;
    rf_mode = rf;
    wrap    = loop_file;
    fd      = $fopen(file, "r");
    if (fd == 0) tb_fail($sformatf("cannot open sample file %s", file));
    if (log_path != "") begin
      log_fd = $fopen(log_path, "w");
      if (log_fd == 0) tb_fail($sformatf("cannot write %s", log_path));
    end
    running = fd != 0;
    at_end  = 0;
  endfunction

  function automatic void close();
    if (fd != 0) $fclose(fd);
    if (log_fd != 0) $fclose(log_fd);
    fd      = 0;
    log_fd  = 0;
    running = 0;
  endfunction

  function automatic int code_value(logic [3:0] code);
    return code[3] ? int'(code) - 16 : int'(code);
  endfunction

  function automatic logic [3:0] quantize(int value, logic [AGC_W-1:0] agc);
    real gain;
    real level;
    int  code;
    if (!rf_mode) begin
      code = value;
    end else begin
      gain  = 10.0 ** ((real'(int'(agc)) - real'(agc_unity)) * agc_db_per_step / 20.0);
      level = real'(value) * gain / 256.0;
      code  = $floor(level);
    end
    if (code > 7) code = 7;
    if (code < -8) code = -8;
    return code[3:0];
  endfunction

  initial begin
    o_l1_i      = '0;
    o_l1_q      = '0;
    o_l5_i      = '0;
    o_l5_q      = '0;
    o_time_mark = 1'b0;
  end

  always @(posedge i_clk) begin
    int         l1_i;
    int         l1_q;
    int         l5_i;
    int         l5_q;
    int         mark;
    int         fields;
    logic [7:0] l1;
    logic [7:0] l5;

    if (running) begin
      fields = $fscanf(fd, "%d %d %d %d %d", l1_i, l1_q, l5_i, l5_q, mark);
      if (fields != 5 && wrap && file_samples > 0) begin
        $rewind(fd);
        fields = $fscanf(fd, "%d %d %d %d %d", l1_i, l1_q, l5_i, l5_q, mark);
      end
      if (fields != 5) begin
        running = 0;
        at_end  = 1;
        l1      = '0;
        l5      = '0;
        mark    = 0;
      end else begin
        if (index == file_samples) file_samples++;
        l1 = {quantize(l1_i, i_agc_l1), quantize(l1_q, i_agc_l1)};
        l5 = {quantize(l5_i, i_agc_l5), quantize(l5_q, i_agc_l5)};
        l1 = (l1 & ~stuck_mask_l1) | (stuck_value_l1 & stuck_mask_l1);
        l5 = (l5 & ~stuck_mask_l5) | (stuck_value_l5 & stuck_mask_l5);
        if (log_fd != 0) begin
          $fwrite(log_fd, "%0d %0d %0d %0d %0d %0d\n", index, code_value(l1[7:4]), code_value(l1[3:0]),
                  code_value(l5[7:4]), code_value(l5[3:0]), mark);
        end
        index++;
      end
    end else begin
      l1   = '0;
      l5   = '0;
      mark = 0;
    end
    o_l1_i      <= l1[7:4];
    o_l1_q      <= l1[3:0];
    o_l5_i      <= l5[7:4];
    o_l5_q      <= l5[3:0];
    o_time_mark <= mark != 0;
  end

endmodule
