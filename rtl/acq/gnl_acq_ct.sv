// Corner-turn RAM and the partial stream to the Doppler FFT. The RAM has two
// millisecond buffers, each split into four one-port banks by partial index
// modulo 4, so the drain writes one bank of the filling buffer while the
// stream reads all four banks of the other. A buffer may start filling again
// once the stream has read nearly all of it, because the first drain write of
// a millisecond always comes after its last stream read.
module gnl_acq_ct
  import gnl_pkg::*;
#(
    parameter  int unsigned NUM_LANES       = 128,
    parameter  int unsigned CODE_CHIPS      = 1023,
    parameter  int unsigned PARTIAL_SAMPLES = 66,
    parameter  int unsigned LANE_LATENCY    = 4,
    localparam int unsigned LANE_W          = $clog2(NUM_LANES),
    localparam int unsigned PAIRS           = NUM_LANES / 2,
    localparam int unsigned PAIR_W          = (PAIRS > 1) ? $clog2(PAIRS) : 1,
    localparam int unsigned CT_AW           = PAIR_W + 3
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_abort,
    input  logic                i_fill_start,
    input  logic                i_fill_buf,
    input  logic                i_fill_first_ms,
    input  logic                i_fill_last_ms,
    input  logic                i_fill_final_ms,
    input  logic                i_fill_last_pass,
    input  logic  [ PASS_W-1:0] i_fill_pass,
    output logic  [        1:0] o_fill_ok,
    input  logic                i_drain_we,
    input  logic                i_drain_buf,
    input  logic  [        1:0] i_drain_bank,
    input  logic  [  CT_AW-1:0] i_drain_addr,
    input  part_t [        1:0] i_drain_data,
    input  logic                i_drain_done,
    input  logic                i_drain_done_buf,
    output logic                o_ct_valid,
    output part_t [FFT_PAR-1:0] o_ct_pts,
    output logic  [ LANE_W-1:0] o_ct_lane,
    output logic                o_ct_first_ms,
    output logic                o_ct_last_ms,
    output logic                o_ct_lane_mask,
    output logic                o_pass_done
);

  localparam int unsigned MS_SAMPLES = 2 * CODE_CHIPS;
  localparam int unsigned BEATS = 16;
  localparam int unsigned STREAM_CYCLES = NUM_LANES * BEATS;
  localparam int unsigned CNT_W = LANE_W + 4;
  localparam int unsigned GUARD_CYCLES = PARTIAL_SAMPLES + LANE_LATENCY;
  localparam int unsigned GUARD_CNT = (STREAM_CYCLES > GUARD_CYCLES) ?
      STREAM_CYCLES - GUARD_CYCLES : 0;
  localparam int unsigned WORD_W = 2 * $bits(part_t);

  // Buffer state
  logic [       1:0]             filling_r;
  logic [       1:0]             full_r;
  logic [       1:0]             tag_first_r;
  logic [       1:0]             tag_last_r;
  logic [       1:0]             tag_final_r;
  logic [       1:0]             tag_last_pass_r;
  logic [       1:0][PASS_W-1:0] tag_pass_r;

  // Stream state
  logic                          stream_r;
  logic                          stream_buf_r;
  logic                          next_buf_r;
  logic [ CNT_W-1:0]             stream_cnt_r;
  logic                          stream_first_r;
  logic                          stream_last_r;
  logic                          stream_final_r;
  logic                          stream_last_pass_r;
  logic [PASS_W-1:0]             stream_pass_r;
  logic                          stream_end;
  logic                          stream_start;

  assign stream_end   = stream_r && (stream_cnt_r == CNT_W'(STREAM_CYCLES - 1));
  assign stream_start = full_r[next_buf_r] && (!stream_r || stream_end);

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_fill_ok
    assign o_fill_ok[buffer] = !filling_r[buffer] && !full_r[buffer] &&
        !(stream_r && (stream_buf_r == 1'(buffer)) && (32'(stream_cnt_r) < GUARD_CNT));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      filling_r <= '0;
      full_r    <= '0;
    end else begin
      if (i_fill_start) begin
        filling_r[i_fill_buf] <= 1'b1;
      end
      if (i_drain_done) begin
        filling_r[i_drain_done_buf] <= 1'b0;
        full_r[i_drain_done_buf]    <= 1'b1;
      end
      if (stream_start) begin
        full_r[next_buf_r] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fill_start) begin
      tag_first_r[i_fill_buf]     <= i_fill_first_ms;
      tag_last_r[i_fill_buf]      <= i_fill_last_ms;
      tag_final_r[i_fill_buf]     <= i_fill_final_ms;
      tag_last_pass_r[i_fill_buf] <= i_fill_last_pass;
      tag_pass_r[i_fill_buf]      <= i_fill_pass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      stream_r     <= 1'b0;
      next_buf_r   <= 1'b0;
      stream_cnt_r <= '0;
    end else begin
      if (stream_start) begin
        stream_r     <= 1'b1;
        next_buf_r   <= !next_buf_r;
        stream_cnt_r <= '0;
      end else if (stream_end) begin
        stream_r <= 1'b0;
      end else if (stream_r) begin
        stream_cnt_r <= stream_cnt_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stream_start) begin
      stream_buf_r       <= next_buf_r;
      stream_first_r     <= tag_first_r[next_buf_r];
      stream_last_r      <= tag_last_r[next_buf_r];
      stream_final_r     <= tag_final_r[next_buf_r];
      stream_last_pass_r <= tag_last_pass_r[next_buf_r];
      stream_pass_r      <= tag_pass_r[next_buf_r];
    end
  end

  // RAM banks
  logic [LANE_W-1:0] stream_lane;
  logic [       3:0] stream_beat;
  logic              stream_read;
  logic [ CT_AW-1:0] stream_addr;

  assign stream_lane = stream_cnt_r[CNT_W-1:4];
  assign stream_beat = stream_cnt_r[3:0];
  assign stream_read = stream_r && !stream_beat[3];
  assign stream_addr = {PAIR_W'(stream_lane >> 1), stream_beat[2:0]};

  logic [1:0][3:0][WORD_W-1:0] bank_rdata;
  logic [1:0][3:0]             bank_write;
  logic [1:0][3:0]             bank_read;

  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < 4; bank++) begin : g_bank
      assign bank_write[buffer][bank] = i_drain_we && (i_drain_buf == 1'(buffer)) &&
          (i_drain_bank == 2'(bank));
      assign bank_read[buffer][bank] = stream_read && (stream_buf_r == 1'(buffer));

      gnl_ram_1p #(
          .WIDTH(WORD_W),
          .DEPTH(PAIRS * 8)
      ) u_bank (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (bank_write[buffer][bank] || bank_read[buffer][bank]),
          .i_we   (bank_write[buffer][bank]),
          .i_addr (bank_write[buffer][bank] ? i_drain_addr : stream_addr),
          .i_wdata(i_drain_data),
          .o_rdata(bank_rdata[buffer][bank])
      );
    end
  end

  // Stream pipeline, read then format
  logic                     a_valid_r;
  logic [       LANE_W-1:0] a_lane_r;
  logic [              3:0] a_beat_r;
  logic                     a_buf_r;
  logic                     a_first_r;
  logic                     a_final_r;
  logic                     a_mask_r;
  logic                     a_pass_end_r;
  logic                     b_pass_end_r;
  logic [PASS_W+LANE_W-1:0] job_lane;

  // Mask a last-pass lane by its place in the job (pass x NUM_LANES + lane, a concatenation
  // as NUM_LANES is a power of two), not by its bin. Only lanes past the job's first
  // 2 CODE_CHIPS bins repeat one, and any window may wrap at bin 0.
  assign job_lane = {stream_pass_r, stream_lane};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      a_valid_r    <= 1'b0;
      o_ct_valid   <= 1'b0;
      b_pass_end_r <= 1'b0;
      o_pass_done  <= 1'b0;
    end else begin
      a_valid_r    <= stream_r;
      o_ct_valid   <= a_valid_r;
      b_pass_end_r <= a_valid_r && a_pass_end_r;
      o_pass_done  <= b_pass_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a_lane_r       <= stream_lane;
    a_beat_r       <= stream_beat;
    a_buf_r        <= stream_buf_r;
    a_first_r      <= stream_first_r;
    a_final_r      <= stream_final_r;
    a_mask_r       <= stream_last_pass_r && (32'(job_lane) >= MS_SAMPLES);
    a_pass_end_r   <= stream_end && stream_last_r;

    o_ct_lane      <= a_lane_r;
    o_ct_first_ms  <= a_first_r;
    o_ct_last_ms   <= a_final_r;
    o_ct_lane_mask <= a_mask_r;
    for (int point = 0; point < FFT_PAR; point++) begin
      if (a_beat_r[3] || ((a_beat_r == 4'd7) && (point == 3))) begin
        o_ct_pts[point] <= '0;
      end else if (a_lane_r[0]) begin
        o_ct_pts[point] <= bank_rdata[a_buf_r][point][WORD_W-1-:$bits(part_t)];
      end else begin
        o_ct_pts[point] <= bank_rdata[a_buf_r][point][$bits(part_t)-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  // One access per bank each cycle
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_check
    a_bank_one_access :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      !(i_drain_we && (i_drain_buf == 1'(buffer)) && bank_read[buffer][0]));
  end

  a_fill_only_when_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_fill_start |-> o_fill_ok[i_fill_buf]);

  a_drain_done_while_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    i_drain_done |-> filling_r[i_drain_done_buf]);
`endif

endmodule
