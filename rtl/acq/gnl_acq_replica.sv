// Replica shift register of the acquisition lanes, with its background preload.
// The live register holds one half-chip per lane and shifts towards lane 0 by
// one half-chip per sample, fed from the code buffer. A shadow register is
// filled with the next pass's replica while the current pass runs and is
// copied into the live register just before that pass's first sample.
module gnl_acq_replica
  import gnl_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 128,
    parameter  int unsigned CODE_CHIPS = 1023,
    localparam int unsigned MS_SAMPLES = 2 * CODE_CHIPS,
    localparam int unsigned HALF_W     = $clog2(MS_SAMPLES),
    localparam int unsigned CBUF_AW    = $clog2(CODE_CHIPS),
    localparam int unsigned COUNT_W    = $clog2(NUM_LANES + 1)
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_abort,
    input  logic                 i_cbuf_we,
    input  logic [   CHIP_W-1:0] i_cbuf_addr,
    input  logic                 i_cbuf_chip,
    input  logic                 i_preload,
    input  logic [    BIN_W-1:0] i_start_bin,
    output logic                 o_preload_ready,
    output logic                 o_preload_done,
    input  logic                 i_load,
    input  logic                 i_shift,
    output logic [NUM_LANES-1:0] o_replica
);

  logic                 busy_r;
  logic                 full_r;
  logic [   HALF_W-1:0] pre_index_r;
  logic [   HALF_W-1:0] pre_index_next;
  logic [  COUNT_W-1:0] pre_count_r;
  logic                 pre_capture_r;
  logic                 pre_chip;
  logic [NUM_LANES-1:0] shadow_r;
  logic [   HALF_W-1:0] shadow_feed_r;

  logic [   HALF_W-1:0] feed_index_r;
  logic [   HALF_W-1:0] feed_index_next;
  logic                 feed_chip;
  logic [NUM_LANES-1:0] live_r;

  function automatic logic [HALF_W-1:0] half_next(logic [HALF_W-1:0] index);
    return (index == HALF_W'(MS_SAMPLES - 1)) ? '0 : index + 1'b1;
  endfunction

  assign o_preload_ready = !busy_r && !full_r;
  assign o_replica       = live_r;

  // Code buffer copies, one per read port
  gnl_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(CODE_CHIPS)
  ) u_cbuf_preload (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_cbuf_we),
      .i_waddr(CBUF_AW'(i_cbuf_addr)),
      .i_wdata(i_cbuf_chip),
      .i_re   (busy_r && !i_cbuf_we),
      .i_raddr(CBUF_AW'(pre_index_r >> 1)),
      .o_rdata(pre_chip)
  );

  gnl_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(CODE_CHIPS)
  ) u_cbuf_feed (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_cbuf_we),
      .i_waddr(CBUF_AW'(i_cbuf_addr)),
      .i_wdata(i_cbuf_chip),
      .i_re   (!i_cbuf_we),
      .i_raddr(CBUF_AW'(feed_index_next >> 1)),
      .o_rdata(feed_chip)
  );

  // Shadow preload
  assign pre_index_next = half_next(pre_index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r         <= 1'b0;
      full_r         <= 1'b0;
      pre_capture_r  <= 1'b0;
      o_preload_done <= 1'b0;
    end else begin
      o_preload_done <= 1'b0;
      pre_capture_r  <= busy_r && (pre_count_r != COUNT_W'(NUM_LANES));
      if (i_preload && o_preload_ready) begin
        busy_r <= 1'b1;
      end else if (busy_r && pre_capture_r && (pre_count_r == COUNT_W'(NUM_LANES))) begin
        busy_r         <= 1'b0;
        full_r         <= 1'b1;
        o_preload_done <= 1'b1;
      end else if (i_load) begin
        full_r <= 1'b0;
      end
    end
  end

  // Reads are issued for lanes 0 to NUM_LANES-1 and each chip lands one cycle
  // later, so the last capture overlaps the cycle after the last read.
  always_ff @(posedge i_clk) begin
    if (i_preload && o_preload_ready) begin
      pre_index_r <= HALF_W'(i_start_bin);
      pre_count_r <= '0;
    end else if (busy_r && (pre_count_r != COUNT_W'(NUM_LANES))) begin
      pre_index_r   <= pre_index_next;
      pre_count_r   <= pre_count_r + 1'b1;
      shadow_feed_r <= pre_index_next;
    end
    if (pre_capture_r) begin
      shadow_r <= {pre_chip, shadow_r[NUM_LANES-1:1]};
    end
  end

  // Live register and feed
  always_comb begin
    if (i_load) begin
      feed_index_next = shadow_feed_r;
    end else if (i_shift) begin
      feed_index_next = half_next(feed_index_r);
    end else begin
      feed_index_next = feed_index_r;
    end
  end

  // The feed reads every cycle, so its index is reset to stay inside the buffer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      feed_index_r <= '0;
    end else begin
      feed_index_r <= feed_index_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      live_r <= shadow_r;
    end else if (i_shift) begin
      live_r <= {feed_chip, live_r[NUM_LANES-1:1]};
    end
  end

`ifndef SYNTHESIS
  // Preload and load order
  a_load_needs_shadow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_load |-> full_r);

  a_start_bin_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_preload && o_preload_ready) |-> (32'(i_start_bin) < MS_SAMPLES));

  a_cbuf_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cbuf_we |-> (32'(i_cbuf_addr) < CODE_CHIPS));

  a_no_code_load_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cbuf_we |-> !busy_r);
`endif

endmodule
