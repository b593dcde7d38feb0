// Doppler FFT and non-coherent accumulation for the acquisition engine.
// Each lane's 31 partials are transformed, squared and added into the lane's
// eight NC RAM words, with reads on even slots and writes on odd slots of the
// one-port RAM. The read in the first millisecond of a pass returns the previous
// pass's final cells, which we forward as the evaluation stream.
module gnl_dfft
  import gnl_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 128,
    localparam int unsigned LANE_W    = $clog2(NUM_LANES)
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_ct_valid,
    input  part_t    [ FFT_PAR-1:0] i_ct_pts,
    input  logic     [  LANE_W-1:0] i_ct_lane,
    input  logic                    i_ct_first_ms,
    input  logic                    i_ct_last_ms,
    input  logic                    i_ct_lane_mask,
    input  logic                    i_flush,
    input  logic                    i_abort,
    output logic                    o_ev_valid,
    output nc_word_t                o_ev_cells,
    output logic     [  LANE_W-1:0] o_ev_lane,
    output logic     [         2:0] o_ev_word,
    output logic                    o_ev_sat,
    output logic                    o_ev_mask,
    output logic                    o_ev_last,
    output logic                    o_fl_valid,
    output logic     [NC_SUM_W-1:0] o_fl_sum,
    output logic     [    LANE_W:0] o_fl_lanes,
    output logic                    o_idle
);

  localparam int unsigned W = 16;
  localparam int unsigned WORDS = FFT_N / NC_CELLS_PER_WORD;
  localparam int unsigned DEPTH = NUM_LANES * WORDS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned RAM_W = NC_CELLS_PER_WORD * NC_W;
  localparam int unsigned MAG_LAT = 3;
  localparam logic [NC_W-1:0] NC_FULL = '1;

  typedef struct packed {
    logic [LANE_W-1:0] lane;
    logic              first;
    logic              last;
    logic              mask;
  } frame_t;

  typedef struct packed {
    logic              valid;
    logic              flush;
    logic              eval;
    logic              first;
    logic              last;
    logic              mask;
    logic              ev_mask;
    logic              bank;
    logic [LANE_W-1:0] lane;
    logic [2:0]        word;
  } slot_t;

  // Input framing
  logic   [3:0] in_idx_r;
  frame_t       in_frame;

  assign in_frame = '{
          lane: i_ct_lane,
          first: i_ct_first_ms,
          last: i_ct_last_ms,
          mask: i_ct_lane_mask
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      in_idx_r <= '0;
    end else if (i_ct_valid) begin
      in_idx_r <= in_idx_r + 4'd1;
    end
  end

  // Transform
  logic                             fft_valid;
  logic        [        3:0]        fft_k1;
  logic signed [FFT_PAR-1:0][W-1:0] fft_re;
  logic signed [FFT_PAR-1:0][W-1:0] fft_im;
  frame_t                           fft_frame;

  gnl_dfft_fft #(
      .FLOW_TAG_W($bits(frame_t))
  ) u_fft (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(i_abort),
      .i_valid(i_ct_valid),
      .i_idx  (in_idx_r),
      .i_pts  (i_ct_pts),
      .i_tag  (in_frame),
      .o_valid(fft_valid),
      .o_k1   (fft_k1),
      .o_re   (fft_re),
      .o_im   (fft_im),
      .o_tag  (fft_frame)
  );

  // Magnitude squared
  logic signed [FFT_PAR-1:0][ 2*W-1:0] re_sq;
  logic signed [FFT_PAR-1:0][ 2*W-1:0] im_sq;
  logic        [FFT_PAR-1:0][NC_W-1:0] mag_r;
  logic        [MAG_LAT-1:0]           mag_valid_r;
  logic        [MAG_LAT-1:0][     3:0] mag_k1_r;
  frame_t      [MAG_LAT-1:0]           mag_frame_r;

  for (genvar k = 0; k < FFT_PAR; k++) begin : g_mag
    gnl_dfft_mul #(
        .A_W(W),
        .B_W(W)
    ) u_re_sq (
        .i_clk(i_clk),
        .i_a  (fft_re[k]),
        .i_b  (fft_re[k]),
        .o_p  (re_sq[k])
    );

    gnl_dfft_mul #(
        .A_W(W),
        .B_W(W)
    ) u_im_sq (
        .i_clk(i_clk),
        .i_a  (fft_im[k]),
        .i_b  (fft_im[k]),
        .o_p  (im_sq[k])
    );

    always_ff @(posedge i_clk) begin
      mag_r[k] <= NC_W'(re_sq[k]) + NC_W'(im_sq[k]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      mag_valid_r <= '0;
      mag_k1_r    <= '0;
      mag_frame_r <= '0;
    end else begin
      mag_valid_r <= {mag_valid_r[MAG_LAT-2:0], fft_valid};
      mag_k1_r    <= {mag_k1_r[MAG_LAT-2:0], fft_k1};
      mag_frame_r <= {mag_frame_r[MAG_LAT-2:0], fft_frame};
    end
  end

  logic mag_valid;
  logic mag_end;
  logic [3:0] mag_k1;
  frame_t mag_frame;

  assign mag_valid = mag_valid_r[MAG_LAT-1];
  assign mag_k1    = mag_k1_r[MAG_LAT-1];
  assign mag_frame = mag_frame_r[MAG_LAT-1];
  assign mag_end   = mag_valid && mag_k1 == 4'd15;

  // Frames in the transform
  logic [2:0] frames_in_r;
  logic       frame_enter;

  assign frame_enter = i_ct_valid && in_idx_r == 4'd0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      frames_in_r <= '0;
    end else begin
      frames_in_r <= frames_in_r + 3'(frame_enter) - 3'(mag_end);
    end
  end

  // Lane buffer, one bank filling while the other is accumulated
  logic [1:0][FFT_N-1:0][NC_W-1:0] lane_buf_r;
  logic                            fill_bank_r;

  always_ff @(posedge i_clk) begin
    if (mag_valid) begin
      for (int k = 0; k < FFT_PAR; k++) begin
        lane_buf_r[fill_bank_r][{2'(k), mag_k1}] <= mag_r[k];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      fill_bank_r <= 1'b0;
    end else if (mag_end) begin
      fill_bank_r <= !fill_bank_r;
    end
  end

  // Frames waiting for accumulation
  typedef struct packed {
    logic   bank;
    frame_t frame;
  } pend_t;

  pend_t [1:0] pend_r;
  logic  [1:0] pend_valid_r;
  logic        pend_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      pend_valid_r <= '0;
      pend_r       <= '0;
    end else begin
      if (pend_pop) begin
        pend_r[0]       <= pend_r[1];
        pend_valid_r[0] <= pend_valid_r[1];
        pend_valid_r[1] <= 1'b0;
      end
      if (mag_end) begin
        if (pend_pop ? !pend_valid_r[1] : !pend_valid_r[0]) begin
          pend_r[0]       <= '{bank: fill_bank_r, frame: mag_frame};
          pend_valid_r[0] <= 1'b1;
        end else begin
          pend_r[1]       <= '{bank: fill_bank_r, frame: mag_frame};
          pend_valid_r[1] <= 1'b1;
        end
      end
    end
  end

  // Slot parity, reads on even slots and writes on odd ones
  logic phase_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= 1'b0;
    end else begin
      phase_r <= !phase_r;
    end
  end

  // Read sequencing for accumulation and flush
  logic  [          2:0] rmw_word_r;
  logic                  rmw_eval_r;
  logic                  rmw_active;
  logic                  rmw_read;
  logic                  primed_r;
  logic  [NUM_LANES-1:0] mask_prev_r;
  logic                  flush_pend_r;
  logic                  flush_act_r;
  logic  [   ADDR_W-1:0] flush_addr_r;
  logic                  flush_read;
  logic                  pipe_busy;
  slot_t                 slot_nxt;
  slot_t [          2:0] slot_r;

  assign rmw_active = pend_valid_r[0];
  assign rmw_read   = rmw_active && !phase_r && !flush_act_r;
  assign pend_pop   = rmw_read && rmw_word_r == 3'd7;
  assign flush_read = flush_act_r;

  // The first millisecond of a pass is evaluated only when a pass before it ended
  logic frame_eval;
  assign frame_eval = (rmw_word_r == 3'd0) ? pend_r[0].frame.first && primed_r : rmw_eval_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      rmw_word_r <= '0;
      rmw_eval_r <= 1'b0;
      primed_r   <= 1'b0;
    end else begin
      if (rmw_read) begin
        rmw_word_r <= rmw_word_r + 3'd1;
        rmw_eval_r <= frame_eval;
        if (rmw_word_r == 3'd7 && pend_r[0].frame.last
            && pend_r[0].frame.lane == LANE_W'(NUM_LANES - 1)) begin
          primed_r <= 1'b1;
        end
      end
      if (flush_pend_r && !flush_act_r && !pipe_busy) begin
        primed_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_prev_r <= '0;
    end else if (rmw_read && rmw_word_r == 3'd7 && pend_r[0].frame.last) begin
      mask_prev_r[pend_r[0].frame.lane] <= pend_r[0].frame.mask;
    end
  end

  // Flush waits for every accumulation to finish
  assign pipe_busy = frames_in_r != 0 || in_idx_r != 0 || i_ct_valid || mag_valid_r != 0
                     || rmw_active || slot_r[0].valid || slot_r[1].valid || slot_r[2].valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      flush_pend_r <= 1'b0;
      flush_act_r  <= 1'b0;
      flush_addr_r <= '0;
    end else begin
      if (i_flush) begin
        flush_pend_r <= 1'b1;
      end
      if (flush_pend_r && !flush_act_r && !pipe_busy) begin
        flush_pend_r <= 1'b0;
        flush_act_r  <= 1'b1;
        flush_addr_r <= '0;
      end
      if (flush_act_r) begin
        flush_addr_r <= flush_addr_r + ADDR_W'(1);
        if (flush_addr_r == ADDR_W'(DEPTH - 1)) begin
          flush_act_r <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    slot_nxt = '0;
    if (flush_read) begin
      slot_nxt.valid   = 1'b1;
      slot_nxt.flush   = 1'b1;
      slot_nxt.eval    = 1'b1;
      slot_nxt.lane    = flush_addr_r[ADDR_W-1:3];
      slot_nxt.word    = flush_addr_r[2:0];
      slot_nxt.ev_mask = mask_prev_r[flush_addr_r[ADDR_W-1:3]];
    end else if (rmw_read) begin
      slot_nxt.valid   = 1'b1;
      slot_nxt.eval    = frame_eval;
      slot_nxt.first   = pend_r[0].frame.first;
      slot_nxt.last    = pend_r[0].frame.last;
      slot_nxt.mask    = pend_r[0].frame.mask;
      slot_nxt.bank    = pend_r[0].bank;
      slot_nxt.lane    = pend_r[0].frame.lane;
      slot_nxt.word    = rmw_word_r;
      slot_nxt.ev_mask = mask_prev_r[pend_r[0].frame.lane];
    end
  end

  // Slot pipeline: read, add, write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      slot_r <= '0;
    end else begin
      slot_r <= {slot_r[1:0], slot_nxt};
    end
  end

  logic     [            RAM_W-1:0]         ram_rdata;
  nc_word_t                                 old_r;
  nc_word_t                                 new_r;
  logic     [NC_CELLS_PER_WORD-1:0][NC_W:0] total_r;
  nc_word_t                                 sum_sat;

  // A first millisecond adds to zero, so the add stage needs no bypass
  always_ff @(posedge i_clk) begin
    old_r <= slot_r[0].first ? '0 : ram_rdata;
    new_r <= lane_buf_r[slot_r[0].bank][slot_r[0].word*NC_CELLS_PER_WORD+:NC_CELLS_PER_WORD];
  end

  // The sums keep their carry and saturate after the register. Saturating
  // before it put the carry's fan-out to all 32 bits at the end of the add,
  // which missed the clock.
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NC_CELLS_PER_WORD; c++) begin
      total_r[c] <= {1'b0, old_r[c]} + {1'b0, new_r[c]};
    end
  end

  always_comb begin
    for (int c = 0; c < NC_CELLS_PER_WORD; c++) begin
      sum_sat[c] = total_r[c][NC_W] ? NC_FULL : total_r[c][NC_W-1:0];
    end
  end

  // NC RAM
  logic              ram_write;
  logic              ram_en;
  logic [ADDR_W-1:0] ram_addr;

  assign ram_write = slot_r[2].valid && !slot_r[2].flush;
  assign ram_en    = ram_write || slot_nxt.valid;
  assign ram_addr  = ram_write ? {slot_r[2].lane, slot_r[2].word} : {slot_nxt.lane, slot_nxt.word};

  gnl_ram_1p #(
      .WIDTH(RAM_W),
      .DEPTH(DEPTH)
  ) u_nc_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (ram_write),
      .i_addr (ram_addr),
      .i_wdata(sum_sat),
      .o_rdata(ram_rdata)
  );

  // Evaluation stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      o_ev_valid <= 1'b0;
    end else begin
      o_ev_valid <= slot_r[0].valid && slot_r[0].eval;
    end
    o_ev_cells <= ram_rdata;
    o_ev_lane  <= slot_r[0].lane;
    o_ev_word  <= slot_r[0].word;
    o_ev_mask  <= slot_r[0].ev_mask;
    o_ev_last  <= slot_r[0].lane == LANE_W'(NUM_LANES - 1) && slot_r[0].word == 3'd7;
    o_ev_sat   <= 1'b0;
    for (int c = 0; c < NC_CELLS_PER_WORD; c++) begin
      if (ram_rdata[c*NC_W+:NC_W] == NC_FULL) begin
        o_ev_sat <= 1'b1;
      end
    end
  end

  // Floor sum over the unmasked lanes' final cells
  typedef struct packed {
    logic valid;
    logic final_word;
    logic lane_done;
  } fl_tag_t;

  nc_word_t                          fl_cells_r;
  logic     [         3:0][  NC_W:0] fl_pair_r;
  logic     [         1:0][NC_W+1:0] fl_quad_r;
  logic     [    NC_W+2:0]           fl_word_r;
  fl_tag_t  [         3:0]           fl_tag_r;
  fl_tag_t                           fl_tag_nxt;
  logic     [NC_SUM_W-1:0]           fl_acc_r;
  logic     [    LANE_W:0]           fl_lanes_r;

  assign fl_tag_nxt = '{
          valid: ram_write && slot_r[2].last && !slot_r[2].mask,
          final_word:
          ram_write
          &&
          slot_r[2].last
          &&
          slot_r[2].word
          == 3'd7 &&
          slot_r[2].lane
          ==
          LANE_W
          '(
          NUM_LANES - 1
          ),
          lane_done: ram_write && slot_r[2].last && !slot_r[2].mask && slot_r[2].word == 3'd7
      };

  // The floor adders start from their own copy of the final cells. Reading
  // the RAM's write data straight, the first pair add missed the clock.
  always_ff @(posedge i_clk) begin
    if (fl_tag_nxt.valid) begin
      fl_cells_r <= sum_sat;
    end
    for (int p = 0; p < 4; p++) begin
      fl_pair_r[p] <= {1'b0, fl_cells_r[2*p]} + {1'b0, fl_cells_r[2*p+1]};
    end
    for (int p = 0; p < 2; p++) begin
      fl_quad_r[p] <= {1'b0, fl_pair_r[2*p]} + {1'b0, fl_pair_r[2*p+1]};
    end
    fl_word_r <= {1'b0, fl_quad_r[0]} + {1'b0, fl_quad_r[1]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      fl_tag_r   <= '0;
      fl_acc_r   <= '0;
      fl_lanes_r <= '0;
      o_fl_valid <= 1'b0;
      o_fl_sum   <= '0;
      o_fl_lanes <= '0;
    end else begin
      fl_tag_r   <= {fl_tag_r[2:0], fl_tag_nxt};
      o_fl_valid <= 1'b0;
      if (fl_tag_r[3].final_word) begin
        o_fl_valid <= 1'b1;
        o_fl_sum   <= fl_acc_r + (fl_tag_r[3].valid ? NC_SUM_W'(fl_word_r) : '0);
        o_fl_lanes <= fl_lanes_r + (LANE_W + 1)'(fl_tag_r[3].lane_done);
        fl_acc_r   <= '0;
        fl_lanes_r <= '0;
      end else begin
        if (fl_tag_r[3].valid) begin
          fl_acc_r <= fl_acc_r + NC_SUM_W'(fl_word_r);
        end
        if (fl_tag_r[3].lane_done) begin
          fl_lanes_r <= fl_lanes_r + (LANE_W + 1)'(1);
        end
      end
    end
  end

  assign o_idle = !pipe_busy && !flush_pend_r && !flush_act_r && fl_tag_r == '0 && !o_fl_valid;

`ifndef SYNTHESIS
  // A lane's 16 cycles arrive back to back
  a_frame_contiguous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    in_idx_r != 4'd0 |-> i_ct_valid);

  a_frame_lane_steady :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    in_idx_r != 4'd0 && i_ct_valid |-> i_ct_lane == $past(
      i_ct_lane
  ));

  // Ping-pong holds at most two frames
  a_pend_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    mag_end |-> !(pend_valid_r[1] && !pend_pop));

  // Accumulation never meets a flush
  a_flush_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    flush_act_r |-> !rmw_read && !ram_write && !i_ct_valid);

  // Writes land on odd slots only
  a_write_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    ram_write |-> phase_r && !slot_nxt.valid);
`endif

endmodule
