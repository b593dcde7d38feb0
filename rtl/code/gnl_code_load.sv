// Acquisition code loader. It writes chips 0 to CODE_CHIPS-1 of a job's code
// into the correlator's code buffer, one chip a cycle from its own LFSR pair,
// or word by word from the code memory, where it waits for a free bank.
module gnl_code_load
  import gnl_pkg::*;
  import gnl_code_pkg::*;
#(
    parameter int unsigned CODE_CHIPS = 1023
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_load_valid,
    input  code_cfg_t                    i_load_code,
    output logic                         o_load_done,
    output logic                         o_mem_req,
    output logic      [      11:0]       o_mem_addr,
    input  logic                         i_mem_grant,
    input  logic      [       1:0][31:0] i_mem_rdata,
    output logic                         o_cbuf_we,
    output logic      [CHIP_W-1:0]       o_cbuf_addr,
    output logic                         o_cbuf_chip
);

  typedef enum logic [2:0] {
    LOAD_IDLE,
    LOAD_LFSR,
    LOAD_FETCH,
    LOAD_WAIT,
    LOAD_MEM,
    LOAD_DONE,
    LOAD_HOLD
  } load_state_e;

  load_state_e              state_r;
  code_cfg_t                cfg_r;
  code_state_t              lfsr_r;
  logic        [CHIP_W-1:0] last_chip_r;
  logic        [CHIP_W-1:0] last_a_r;
  logic        [CHIP_W-1:0] chip_index_r;
  logic        [CHIP_W-1:0] position_r;
  logic        [      31:0] word_r;
  logic                     bank_r;
  logic                     final_chip;
  logic                     position_last;
  code_wrap_t               wrap;

  assign final_chip    = chip_index_r == CHIP_W'(CODE_CHIPS - 1);
  assign position_last = position_r == last_chip_r;
  assign wrap.last_chip = lfsr_r.count == last_chip_r;
  assign wrap.last_a    = lfsr_r.count_a == last_a_r;

  assign o_mem_req  = state_r == LOAD_FETCH;
  assign o_mem_addr = cfg_r.mem_base + 12'(position_r[CHIP_W-1:5]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= LOAD_IDLE;
      o_load_done <= 1'b0;
      o_cbuf_we   <= 1'b0;
    end else begin
      o_load_done <= 1'b0;
      o_cbuf_we   <= 1'b0;
      unique case (state_r)
        LOAD_IDLE: begin
          if (i_load_valid) begin
            state_r <= i_load_code.use_mem ? LOAD_FETCH : LOAD_LFSR;
          end
        end

        LOAD_LFSR: begin
          o_cbuf_we <= 1'b1;
          if (final_chip) begin
            state_r <= LOAD_DONE;
          end
        end

        LOAD_FETCH: begin
          if (i_mem_grant) begin
            state_r <= LOAD_WAIT;
          end
        end

        LOAD_WAIT: begin
          state_r <= LOAD_MEM;
        end

        LOAD_MEM: begin
          o_cbuf_we <= 1'b1;
          if (final_chip) begin
            state_r <= LOAD_DONE;
          end else if (position_last || (position_r[4:0] == 5'd31)) begin
            state_r <= LOAD_FETCH;
          end
        end

        LOAD_DONE: begin
          o_load_done <= 1'b1;
          state_r     <= LOAD_HOLD;
        end

        // A new load waits for the request to drop, so a held request is
        // never taken twice
        LOAD_HOLD: begin
          if (!i_load_valid) begin
            state_r <= LOAD_IDLE;
          end
        end

        default: state_r <= LOAD_IDLE;
      endcase
    end
  end

  // Datapath
  always_ff @(posedge i_clk) begin
    unique case (state_r)
      LOAD_IDLE: begin
        cfg_r        <= i_load_code;
        lfsr_r       <= code_initial(i_load_code);
        last_chip_r  <= i_load_code.code_len - 1'b1;
        last_a_r     <= i_load_code.len_a - 1'b1;
        chip_index_r <= '0;
        position_r   <= '0;
      end

      LOAD_LFSR: begin
        o_cbuf_addr  <= chip_index_r;
        o_cbuf_chip  <= code_out(lfsr_r, cfg_r) ^ cfg_r.out_inv;
        lfsr_r       <= code_step(lfsr_r, cfg_r, wrap);
        chip_index_r <= chip_index_r + 1'b1;
      end

      LOAD_FETCH: begin
        bank_r <= o_mem_addr[0];
      end

      LOAD_WAIT: begin
        word_r <= i_mem_rdata[bank_r];
      end

      LOAD_MEM: begin
        o_cbuf_addr  <= chip_index_r;
        o_cbuf_chip  <= word_r[position_r[4:0]] ^ cfg_r.out_inv;
        chip_index_r <= chip_index_r + 1'b1;
        position_r   <= position_last ? '0 : position_r + 1'b1;
      end

      default: ;
    endcase
  end

`ifndef SYNTHESIS
  // Load handshake
  a_done_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_done |=> !o_load_done);

  a_no_write_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_load_done |-> !o_cbuf_we);
`endif

endmodule
