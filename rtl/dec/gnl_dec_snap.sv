// Snapshot writer for the 20 ms L1 capture.
//
// A start arms the writer, and the capture begins with the first acquisition
// sample whose first input sample has an SC that is a multiple of
// CAPTURE_ALIGN. Each sample is tagged when its first input arrives, and the
// tag travels with it, so bytes of samples that began before the start point
// are never stored. Bytes are packed 32 to a word and written in order.
module gnl_dec_snap
  import gnl_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_cap_start,
    input  logic                         i_sample_restart,
    input  logic                         i_first_valid,
    input  logic                         i_first_aligned,
    input  logic       [       SC_W-1:0] i_first_sc,
    output logic                         o_first_tag,
    input  logic                         i_byte_valid,
    input  logic                         i_byte_tag,
    input  snap_byte_t                   i_byte,
    output logic                         o_cap_busy,
    output logic                         o_cap_done,
    output logic                         o_cap_abort,
    output logic       [       SC_W-1:0] o_cap_sc,
    output logic                         o_snap_we,
    output logic       [    SNAP_AW-1:0] o_snap_addr,
    output logic       [SNAP_WORD_W-1:0] o_snap_wdata
);

  localparam int unsigned COUNT_W = $clog2(SNAP_SAMPLES + 1);
  localparam int unsigned BYTE_W = $clog2(SNAP_BYTES_PER_WORD);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ARMED,
    ST_RUN
  } state_e;

  state_e                   state_r;
  logic   [    COUNT_W-1:0] tagged_r;
  logic   [    COUNT_W-1:0] stored_r;
  logic                     final_r;
  logic                     done_r;
  logic                     abort_r;
  logic   [       SC_W-1:0] cap_sc_r;
  logic                     we_r;
  logic   [    SNAP_AW-1:0] addr_r;
  logic   [SNAP_WORD_W-1:0] word_r;
  logic                     abort;
  logic                     begin_now;
  logic                     store;
  logic   [     BYTE_W-1:0] byte_index;
  logic                     last_byte;

  assign abort       = i_sample_restart && state_r != ST_IDLE;
  assign begin_now   = state_r == ST_ARMED && i_first_valid && i_first_aligned && !abort;
  assign o_first_tag = begin_now || (state_r == ST_RUN && tagged_r != COUNT_W'(SNAP_SAMPLES));
  assign store       = state_r == ST_RUN && i_byte_valid && i_byte_tag && !final_r && !abort;
  assign byte_index  = stored_r[BYTE_W-1:0];
  assign last_byte   = stored_r == COUNT_W'(SNAP_SAMPLES - 1);

  // Capture control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_IDLE;
      tagged_r <= '0;
      stored_r <= '0;
      final_r  <= 1'b0;
      done_r   <= 1'b0;
      abort_r  <= 1'b0;
      cap_sc_r <= '0;
    end else begin
      done_r  <= 1'b0;
      abort_r <= abort;

      if (abort) begin
        state_r <= ST_IDLE;
        final_r <= 1'b0;
      end else begin
        case (state_r)
          ST_IDLE: begin
            if (i_cap_start) begin
              state_r  <= ST_ARMED;
              tagged_r <= '0;
              stored_r <= '0;
            end
          end
          ST_ARMED: begin
            if (begin_now) begin
              state_r  <= ST_RUN;
              tagged_r <= COUNT_W'(1);
              cap_sc_r <= i_first_sc;
            end
          end
          default: begin
            if (i_first_valid && o_first_tag) begin
              tagged_r <= tagged_r + COUNT_W'(1);
            end
            if (store) begin
              stored_r <= stored_r + COUNT_W'(1);
              final_r  <= last_byte;
            end
            if (final_r) begin
              state_r <= ST_IDLE;
              final_r <= 1'b0;
              done_r  <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // Word assembly
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we_r   <= 1'b0;
      addr_r <= '0;
      word_r <= '0;
    end else begin
      we_r <= store && (byte_index == '1 || last_byte);
      if (store) begin
        addr_r <= SNAP_AW'(stored_r >> BYTE_W);
        if (byte_index == '0) begin
          word_r <= SNAP_WORD_W'(i_byte);
        end else begin
          word_r[8*byte_index+:8] <= i_byte;
        end
      end
    end
  end

  assign o_cap_busy   = state_r != ST_IDLE;
  assign o_cap_done   = done_r;
  assign o_cap_abort  = abort_r;
  assign o_cap_sc     = cap_sc_r;
  assign o_snap_we    = we_r;
  assign o_snap_addr  = addr_r;
  assign o_snap_wdata = word_r;

`ifndef SYNTHESIS
  a_done_or_abort :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_cap_done && o_cap_abort));

  a_store_in_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> stored_r < tagged_r);

  a_write_in_bounds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_snap_we |-> o_snap_addr < SNAP_AW'(SNAP_DEPTH));

  a_even_parity :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> ^i_byte == 1'b0);
`endif

endmodule
