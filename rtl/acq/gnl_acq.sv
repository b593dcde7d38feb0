// Serial-parallel acquisition correlator. Each pass streams whole code periods
// of the snapshot through NUM_LANES lanes at one sample per cycle, every lane
// holding one half-chip code bin, and dumps a partial correlation every
// PARTIAL_SAMPLES samples into the corner-turn RAM for the Doppler FFT. Two
// pass slots let the next pass be read ahead and its replica preloaded while
// the current pass runs, so passes follow each other without a gap.
module gnl_acq
  import gnl_pkg::*;
#(
    parameter int unsigned NUM_LANES  = 128,
    parameter int unsigned CODE_CHIPS = 1023,
    localparam int unsigned LANE_W    = $clog2(NUM_LANES)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_snap_we,
    input  logic      [    SNAP_AW-1:0] i_snap_addr,
    input  logic      [SNAP_WORD_W-1:0] i_snap_wdata,
    input  logic                        i_cbuf_we,
    input  logic      [     CHIP_W-1:0] i_cbuf_addr,
    input  logic                        i_cbuf_chip,
    input  logic                        i_pass_valid,
    input  acq_pass_t                   i_pass,
    output logic                        o_pass_ready,
    output logic                        o_pass_done,
    output logic                        o_parity_err,
    input  logic                        i_abort,
    output logic                        o_ct_valid,
    output part_t     [    FFT_PAR-1:0] o_ct_pts,
    output logic      [     LANE_W-1:0] o_ct_lane,
    output logic                        o_ct_first_ms,
    output logic                        o_ct_last_ms,
    output logic                        o_ct_lane_mask
);

  localparam int unsigned MS_SAMPLES = 2 * CODE_CHIPS;
  localparam int unsigned PARTIAL_SAMPLES = MS_SAMPLES / PARTIALS;
  localparam int unsigned MS_W = $clog2(MS_SAMPLES);
  localparam int unsigned PS_W = (PARTIAL_SAMPLES > 1) ? $clog2(PARTIAL_SAMPLES) : 1;
  localparam int unsigned SAMPLE_W = 18;
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PW = 2;
  localparam int unsigned LANE_LATENCY = 4;
  localparam int unsigned PAIRS = NUM_LANES / 2;
  localparam int unsigned PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 1;
  localparam int unsigned CT_AW = PAIR_W + 3;

  // Build limits
  if (PARTIAL_SAMPLES * PARTIALS != MS_SAMPLES) begin : g_bad_code
    $error("gnl_acq: CODE_CHIPS must be a multiple of 31");
  end
  if ((NUM_LANES < 4) || (NUM_LANES != (1 << LANE_W))) begin : g_bad_lanes
    $error("gnl_acq: NUM_LANES must be a power of two of at least 4");
  end
  if (PAIRS > PARTIAL_SAMPLES) begin : g_bad_drain
    $error("gnl_acq: two lanes a cycle cannot drain NUM_LANES within one partial");
  end

  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // Pass slots
  acq_pass_t [1:0]               slot_r;
  logic      [1:0][SAMPLE_W-1:0] slot_s0_r;
  logic      [1:0][SAMPLE_W-1:0] slot_total_r;
  logic      [1:0]               slot_valid_r;
  logic      [1:0]               slot_read_r;
  logic      [1:0]               slot_preload_r;
  logic                          wr_ptr_r;
  logic                          rd_ptr_r;
  logic                          pre_ptr_r;
  logic                          ext_ptr_r;
  logic                          accept;

  assign o_pass_ready = run_r && !slot_valid_r[wr_ptr_r];
  assign accept       = i_pass_valid && o_pass_ready && !i_abort;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      slot_r[wr_ptr_r]       <= i_pass;
      slot_s0_r[wr_ptr_r]    <= SAMPLE_W'(i_pass.snap_ms * MS_SAMPLES);
      slot_total_r[wr_ptr_r] <= SAMPLE_W'(i_pass.nc_ms * MS_SAMPLES);
    end
  end

  // Snapshot RAM and reader
  typedef enum logic [1:0] {
    RD_IDLE,
    RD_SETUP,
    RD_READ
  } rd_state_e;

  rd_state_e                                    rd_state_r;
  logic      [    SNAP_AW-1:0]                  rd_addr_r;
  logic      [    SNAP_AW-1:0]                  rd_last_r;
  logic      [   SAMPLE_W-1:0]                  rd_end_sample;
  logic                                         rd_issue;
  logic                                         rd_pending_r;
  logic      [SNAP_WORD_W-1:0]                  snap_rdata;

  logic      [ FIFO_DEPTH-1:0][SNAP_WORD_W-1:0] fifo_r;
  logic      [    FIFO_PW-1:0]                  fifo_wr_r;
  logic      [    FIFO_PW-1:0]                  fifo_rd_r;
  logic      [      FIFO_PW:0]                  fifo_count_r;
  logic                                         fifo_pop;

  assign rd_end_sample = slot_s0_r[rd_ptr_r] + slot_total_r[rd_ptr_r] - 1'b1;
  assign rd_issue = (rd_state_r == RD_READ) && !i_snap_we &&
      (32'(fifo_count_r) + 32'(rd_pending_r) < FIFO_DEPTH);

  gnl_ram_1p #(
      .WIDTH(SNAP_WORD_W),
      .DEPTH(SNAP_DEPTH)
  ) u_snap (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_snap_we || rd_issue),
      .i_we   (i_snap_we),
      .i_addr (i_snap_we ? i_snap_addr : rd_addr_r),
      .i_wdata(i_snap_wdata),
      .o_rdata(snap_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      rd_state_r   <= RD_IDLE;
      rd_ptr_r     <= 1'b0;
      rd_pending_r <= 1'b0;
    end else begin
      rd_pending_r <= rd_issue;
      unique case (rd_state_r)
        RD_IDLE: begin
          if (slot_valid_r[rd_ptr_r] && !slot_read_r[rd_ptr_r]) begin
            rd_state_r <= RD_SETUP;
          end
        end

        RD_SETUP: begin
          rd_state_r <= RD_READ;
        end

        RD_READ: begin
          if (rd_issue && (rd_addr_r == rd_last_r)) begin
            rd_state_r <= RD_IDLE;
            rd_ptr_r   <= !rd_ptr_r;
          end
        end

        default: rd_state_r <= RD_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_state_r == RD_SETUP) begin
      rd_addr_r <= SNAP_AW'(slot_s0_r[rd_ptr_r] >> 5);
      rd_last_r <= SNAP_AW'(rd_end_sample >> 5);
    end else if (rd_issue) begin
      rd_addr_r <= rd_addr_r + 1'b1;
    end
  end

  // Word FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      fifo_wr_r    <= '0;
      fifo_rd_r    <= '0;
      fifo_count_r <= '0;
    end else begin
      if (rd_pending_r) begin
        fifo_wr_r <= fifo_wr_r + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_r <= fifo_rd_r + 1'b1;
      end
      fifo_count_r <= fifo_count_r + (FIFO_PW + 1)'(rd_pending_r) - (FIFO_PW + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_pending_r) begin
      fifo_r[fifo_wr_r] <= snap_rdata;
    end
  end

  // Sample extractor and pass sequencing
  logic                    ext_active_r;
  logic       [       4:0] byte_ptr_r;
  logic       [       6:0] ms_cnt_r;
  logic       [  MS_W-1:0] ms_sample_r;
  logic       [       4:0] part_r;
  logic       [  PS_W-1:0] part_sample_r;
  logic                    buf_r;

  logic       [       6:0] ext_nc_ms;
  logic       [RATE_W-1:0] ext_rate;
  logic                    ext_last_pass;
  logic       [PASS_W-1:0] ext_pass;
  logic       [       4:0] byte_index;
  snap_byte_t              sample_byte;
  logic                    ms_first;
  logic                    ms_last;
  logic                    part_last;
  logic                    pass_last_ms;
  logic                    pass_end;
  logic       [       1:0] fill_ok;
  logic                    sample_go;

  assign ext_nc_ms = slot_r[ext_ptr_r].nc_ms;
  assign ext_rate = slot_r[ext_ptr_r].centre_rate;
  assign ext_last_pass = slot_r[ext_ptr_r].last_pass;
  assign ext_pass = slot_r[ext_ptr_r].pass;
  assign byte_index = ext_active_r ? byte_ptr_r : slot_s0_r[ext_ptr_r][4:0];
  assign sample_byte = fifo_r[fifo_rd_r][byte_index*8+:8];
  assign ms_first = ms_sample_r == '0;
  assign ms_last = ms_sample_r == MS_W'(MS_SAMPLES - 1);
  assign part_last = part_sample_r == PS_W'(PARTIAL_SAMPLES - 1);
  assign pass_last_ms = ms_cnt_r == ext_nc_ms - 1'b1;
  assign pass_end = ms_last && pass_last_ms;

  // A millisecond starts only into a free corner-turn buffer, and a pass only
  // once its replica sits in the shadow register
  assign sample_go = (fifo_count_r != 0) && slot_valid_r[ext_ptr_r] &&
      (ext_active_r || slot_preload_r[ext_ptr_r]) && (!ms_first || fill_ok[buf_r]);

  assign fifo_pop = sample_go && ((byte_index == 5'd31) || pass_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      ext_active_r  <= 1'b0;
      ext_ptr_r     <= 1'b0;
      ms_cnt_r      <= '0;
      ms_sample_r   <= '0;
      part_r        <= '0;
      part_sample_r <= '0;
      buf_r         <= 1'b0;
    end else if (sample_go) begin
      ext_active_r <= !pass_end;
      if (pass_end) begin
        ext_ptr_r <= !ext_ptr_r;
      end
      if (ms_last) begin
        ms_sample_r <= '0;
        ms_cnt_r    <= pass_last_ms ? '0 : ms_cnt_r + 1'b1;
        buf_r       <= !buf_r;
      end else begin
        ms_sample_r <= ms_sample_r + 1'b1;
      end
      if (part_last) begin
        part_sample_r <= '0;
        part_r        <= ms_last ? '0 : part_r + 1'b1;
      end else begin
        part_sample_r <= part_sample_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_go) begin
      byte_ptr_r <= byte_index + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      o_parity_err <= 1'b0;
    end else begin
      o_parity_err <= sample_go && (^sample_byte);
    end
  end

  // Slot flags
  logic preload_start;
  logic preload_ready;
  logic preload_done;

  assign preload_start = preload_ready && slot_valid_r[pre_ptr_r] && !slot_preload_r[pre_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      slot_valid_r   <= '0;
      slot_read_r    <= '0;
      slot_preload_r <= '0;
      wr_ptr_r       <= 1'b0;
      pre_ptr_r      <= 1'b0;
    end else begin
      if (accept) begin
        slot_valid_r[wr_ptr_r]   <= 1'b1;
        slot_read_r[wr_ptr_r]    <= 1'b0;
        slot_preload_r[wr_ptr_r] <= 1'b0;
        wr_ptr_r                 <= !wr_ptr_r;
      end
      if ((rd_state_r == RD_READ) && rd_issue && (rd_addr_r == rd_last_r)) begin
        slot_read_r[rd_ptr_r] <= 1'b1;
      end
      if (preload_done) begin
        slot_preload_r[pre_ptr_r] <= 1'b1;
        pre_ptr_r                 <= !pre_ptr_r;
      end
      if (sample_go && pass_end) begin
        slot_valid_r[ext_ptr_r] <= 1'b0;
      end
    end
  end

  // Replica
  logic [NUM_LANES-1:0] replica;
  logic                 load_live;
  logic                 shift;

  gnl_acq_replica #(
      .NUM_LANES (NUM_LANES),
      .CODE_CHIPS(CODE_CHIPS)
  ) u_replica (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_abort        (i_abort),
      .i_cbuf_we      (i_cbuf_we),
      .i_cbuf_addr    (i_cbuf_addr),
      .i_cbuf_chip    (i_cbuf_chip),
      .i_preload      (preload_start),
      .i_start_bin    (slot_r[pre_ptr_r].start_bin),
      .o_preload_ready(preload_ready),
      .o_preload_done (preload_done),
      .i_load         (load_live),
      .i_shift        (shift),
      .o_replica      (replica)
  );

  // Lanes
  logic              drain_we;
  logic              drain_buf;
  logic  [      1:0] drain_bank;
  logic  [CT_AW-1:0] drain_addr;
  part_t [      1:0] drain_data;
  logic              drain_done;
  logic              drain_done_buf;

  gnl_acq_lanes #(
      .NUM_LANES(NUM_LANES)
  ) u_lanes (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort         (i_abort),
      .i_valid         (sample_go),
      .i_i             (sample_byte.i),
      .i_q             (sample_byte.q),
      .i_blank         (sample_byte.blank),
      .i_first_pass    (!ext_active_r),
      .i_rate          (ext_rate),
      .i_last_part     (part_last),
      .i_part          (part_r),
      .i_last_ms       (ms_last),
      .i_buf           (buf_r),
      .i_replica       (replica),
      .o_load_live     (load_live),
      .o_shift         (shift),
      .o_drain_we      (drain_we),
      .o_drain_buf     (drain_buf),
      .o_drain_bank    (drain_bank),
      .o_drain_addr    (drain_addr),
      .o_drain_data    (drain_data),
      .o_drain_done    (drain_done),
      .o_drain_done_buf(drain_done_buf)
  );

  // Corner turn and stream
  gnl_acq_ct #(
      .NUM_LANES      (NUM_LANES),
      .CODE_CHIPS     (CODE_CHIPS),
      .PARTIAL_SAMPLES(PARTIAL_SAMPLES),
      .LANE_LATENCY   (LANE_LATENCY)
  ) u_ct (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_abort         (i_abort),
      .i_fill_start    (sample_go && ms_first),
      .i_fill_buf      (buf_r),
      .i_fill_first_ms (ms_cnt_r == '0 && !slot_r[ext_ptr_r].resume),
      .i_fill_last_ms  (pass_last_ms),
      .i_fill_final_ms (pass_last_ms && !slot_r[ext_ptr_r].more_segments),
      .i_fill_last_pass(ext_last_pass),
      .i_fill_pass     (ext_pass),
      .o_fill_ok       (fill_ok),
      .i_drain_we      (drain_we),
      .i_drain_buf     (drain_buf),
      .i_drain_bank    (drain_bank),
      .i_drain_addr    (drain_addr),
      .i_drain_data    (drain_data),
      .i_drain_done    (drain_done),
      .i_drain_done_buf(drain_done_buf),
      .o_ct_valid      (o_ct_valid),
      .o_ct_pts        (o_ct_pts),
      .o_ct_lane       (o_ct_lane),
      .o_ct_first_ms   (o_ct_first_ms),
      .o_ct_last_ms    (o_ct_last_ms),
      .o_ct_lane_mask  (o_ct_lane_mask),
      .o_pass_done     (o_pass_done)
  );

`ifndef SYNTHESIS
  // Pass descriptors
  a_pass_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> (i_pass.nc_ms != 0));

  a_pass_in_snapshot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (rd_state_r == RD_SETUP) |-> (32'(rd_end_sample >> 5) < SNAP_DEPTH));

  a_pass_ready_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    (o_pass_ready && !accept) |=> o_pass_ready);

  // Captures and searches never share the snapshot
  a_no_capture_during_search :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap_we |-> (slot_valid_r == '0));

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
    rd_pending_r |-> (32'(fifo_count_r) < FIFO_DEPTH) || fifo_pop);

  a_abort_stops_stream :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> ##2 !o_ct_valid);
`endif

endmodule
