// Micro-operation sequencer and datapath of the loop engine.
// A task starts at its entry in the table and issues one micro-operation per
// cycle in order. A scoreboard holds an operation back while one of its
// registers waits for a result, so the table needs no hand scheduling. Every
// unit has its own write port into the register file.
module gnl_loop_core
  import gnl_loop_pkg::*;
#(
    parameter int unsigned ADDR_W = 12
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_start,
    input  logic  [     PC_W-1:0] i_entry,
    output logic                  o_busy,
    output logic  [  FIELD_W-1:0] o_field_sel,
    input  data_t                 i_field,
    output logic                  o_ram_en,
    output logic                  o_ram_we,
    input  logic  [   ADDR_W-1:0] i_ram_base_a,
    input  logic  [   ADDR_W-1:0] i_ram_base_b,
    output logic  [   ADDR_W-1:0] o_ram_addr,
    output data_t                 o_ram_wdata,
    input  data_t                 i_ram_rdata,
    output logic                  o_out_valid,
    output logic  [    OUT_W-1:0] o_out_sel,
    output data_t                 o_out_data,
    output logic                  o_emit_valid,
    output logic  [   EMIT_W-1:0] o_emit_sel,
    input  logic  [2**EMIT_W-1:0] i_emit_busy
);

  // Fetch
  logic            running_r;
  logic [PC_W-1:0] pc_r;
  uop_t            uop_r;
  logic            uop_valid_r;
  uop_t            rom_uop;

  gnl_loop_ucode u_ucode (
      .i_pc (pc_r),
      .o_uop(rom_uop)
  );

  // Register file and scoreboard
  data_t                regs_r    [NUM_REGS];
  logic  [NUM_REGS-1:0] pending_r;

  data_t                a_val;
  data_t                b_val;
  data_t                c_val;

  assign a_val = regs_r[uop_r.ra];
  assign b_val = regs_r[uop_r.rb];
  assign c_val = regs_r[uop_r.rd];

  // Issue and hazards
  logic cordic_busy;
  logic div_busy;
  logic writes_rd;
  logic hazard;
  logic issue;
  logic taken;

  always_comb begin
    case (uop_r.op)
      U_NOP, U_END, U_J, U_BZ, U_BNZ, U_BLTZ, U_BGEZ, U_ST, U_STX, U_OUT, U_EMIT: writes_rd = 1'b0;
      default: writes_rd = 1'b1;
    endcase

    hazard = pending_r[uop_r.ra] || pending_r[uop_r.rb] || pending_r[uop_r.rd];
    case (uop_r.op)
      U_ATAN:  hazard = hazard || pending_r[uop_r.rd|RA_W'(1)] || cordic_busy;
      U_DIV:   hazard = hazard || div_busy;
      U_EMIT:  hazard = hazard || i_emit_busy[uop_r.imm[EMIT_W-1:0]];
      default: ;
    endcase

    issue = running_r && uop_valid_r && !hazard;

    case (uop_r.op)
      U_J: taken = 1'b1;
      U_BZ: taken = (a_val == '0);
      U_BNZ: taken = (a_val != '0);
      U_BLTZ: taken = a_val[DW-1];
      U_BGEZ: taken = !a_val[DW-1];
      default: taken = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r   <= 1'b0;
      uop_valid_r <= 1'b0;
      pc_r        <= '0;
    end else if (i_start) begin
      running_r   <= 1'b1;
      uop_valid_r <= 1'b0;
      pc_r        <= i_entry;
    end else if (running_r) begin
      if (issue && uop_r.op == U_END) begin
        running_r   <= 1'b0;
        uop_valid_r <= 1'b0;
      end else if (issue && taken) begin
        uop_valid_r <= 1'b0;
        pc_r        <= PC_W'(uop_r.imm);
      end else if (issue || !uop_valid_r) begin
        uop_valid_r <= 1'b1;
        pc_r        <= pc_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (running_r && (issue || !uop_valid_r)) begin
      uop_r <= rom_uop;
    end
  end

  assign o_busy = running_r;

  // Units
  logic             alu_issue;
  logic             alu_valid;
  logic  [RA_W-1:0] alu_rd;
  data_t            alu_result;

  always_comb begin
    case (uop_r.op)
      U_MOVF, U_LI, U_ADD, U_ADDW, U_SUB, U_SUBW, U_ADDI, U_SRA, U_SRAV, U_SLL, U_SLLV, U_ANDI, U_OR,
      U_AND, U_ABS, U_SGN, U_MIN, U_MAX, U_SLT, U_SEQ, U_MASK, U_CMOV, U_SAT, U_SATU:
      alu_issue = issue;
      default: alu_issue = 1'b0;
    endcase
  end

  assign o_field_sel = uop_r.imm[FIELD_W-1:0];

  gnl_loop_alu u_alu (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (alu_issue),
      .i_op    (uop_r.op),
      .i_a     ((uop_r.op == U_MOVF) ? i_field : a_val),
      .i_b     (b_val),
      .i_c     (c_val),
      .i_imm   (uop_r.imm),
      .i_rd    (uop_r.rd),
      .o_valid (alu_valid),
      .o_rd    (alu_rd),
      .o_result(alu_result)
  );

  logic             log_valid;
  logic  [RA_W-1:0] log_rd;
  data_t            log_result;

  gnl_loop_log2 u_log2 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (issue && uop_r.op == U_LOG2),
      .i_x     (a_val),
      .i_rd    (uop_r.rd),
      .o_valid (log_valid),
      .o_rd    (log_rd),
      .o_result(log_result)
  );

  logic             mul_valid;
  logic  [RA_W-1:0] mul_rd;
  data_t            mul_result;

  gnl_loop_mul u_mul (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (issue && (uop_r.op == U_MUL || uop_r.op == U_MULL)),
      .i_a     (a_val[31:0]),
      .i_b     (b_val[31:0]),
      .i_shift ((uop_r.op == U_MULL) ? 6'd0 : uop_r.imm[5:0]),
      .i_wrap  (uop_r.op == U_MULL),
      .i_rd    (uop_r.rd),
      .o_valid (mul_valid),
      .o_rd    (mul_rd),
      .o_result(mul_result)
  );

  logic             cordic_valid;
  logic  [RA_W-1:0] cordic_rd;
  data_t            cordic_angle;
  data_t            cordic_mag;

  gnl_loop_cordic u_cordic (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue && uop_r.op == U_ATAN),
      .i_x    (a_val),
      .i_y    (b_val),
      .i_rd   (uop_r.rd),
      .o_busy (cordic_busy),
      .o_valid(cordic_valid),
      .o_rd   (cordic_rd),
      .o_angle(cordic_angle),
      .o_mag  (cordic_mag)
  );

  logic             div_valid;
  logic  [RA_W-1:0] div_rd;
  data_t            div_q;

  gnl_loop_div u_div (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue && uop_r.op == U_DIV),
      .i_n    (a_val),
      .i_d    (b_val),
      .i_rd   (uop_r.rd),
      .o_busy (div_busy),
      .o_valid(div_valid),
      .o_rd   (div_rd),
      .o_q    (div_q)
  );

  // State RAM requests, registered on the way out
  logic              ld_valid_r[2];
  logic [  RA_W-1:0] ld_rd_r   [2];
  logic              mem_op;
  logic              mem_write;

  logic [WORD_W-1:0] ram_word;

  assign ram_word  = (uop_r.op == U_LDX || uop_r.op == U_STX) ?
                     uop_r.imm[WORD_W-1:0] + b_val[WORD_W-1:0] : uop_r.imm[WORD_W-1:0];
  assign mem_op = issue && (uop_r.op inside {U_LD, U_LDX, U_ST, U_STX});
  assign mem_write = (uop_r.op == U_ST || uop_r.op == U_STX);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ram_en      <= 1'b0;
      ld_valid_r[0] <= 1'b0;
      ld_valid_r[1] <= 1'b0;
    end else begin
      o_ram_en      <= mem_op;
      ld_valid_r[0] <= mem_op && !mem_write;
      ld_valid_r[1] <= ld_valid_r[0];
    end
    o_ram_we <= mem_write;
    o_ram_addr <= (uop_r.imm[ALT_CH_BIT] ? i_ram_base_b : i_ram_base_a) + ADDR_W'(ram_word);
    o_ram_wdata <= a_val;
    ld_rd_r[0] <= uop_r.rd;
    ld_rd_r[1] <= ld_rd_r[0];
  end

  // Outputs and emits go out in the issue cycle
  assign o_out_valid  = issue && uop_r.op == U_OUT;
  assign o_out_sel    = uop_r.imm[OUT_W-1:0];
  assign o_out_data   = a_val;
  assign o_emit_valid = issue && uop_r.op == U_EMIT;
  assign o_emit_sel   = uop_r.imm[EMIT_W-1:0];

  // Write-back, one port per unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
      regs_r[0] <= '0;
    end else begin
      for (int r = 1; r < NUM_REGS; r++) begin
        if (alu_valid && alu_rd == RA_W'(r)) begin
          regs_r[r]    <= alu_result;
          pending_r[r] <= 1'b0;
        end
        if (log_valid && log_rd == RA_W'(r)) begin
          regs_r[r]    <= log_result;
          pending_r[r] <= 1'b0;
        end
        if (mul_valid && mul_rd == RA_W'(r)) begin
          regs_r[r]    <= mul_result;
          pending_r[r] <= 1'b0;
        end
        if (div_valid && div_rd == RA_W'(r)) begin
          regs_r[r]    <= div_q;
          pending_r[r] <= 1'b0;
        end
        if (cordic_valid && cordic_rd == RA_W'(r)) begin
          regs_r[r]    <= cordic_angle;
          pending_r[r] <= 1'b0;
        end
        if (cordic_valid && (cordic_rd | RA_W'(1)) == RA_W'(r)) begin
          regs_r[r]    <= cordic_mag;
          pending_r[r] <= 1'b0;
        end
        if (ld_valid_r[1] && ld_rd_r[1] == RA_W'(r)) begin
          regs_r[r]    <= i_ram_rdata;
          pending_r[r] <= 1'b0;
        end
        if (issue && writes_rd && uop_r.rd == RA_W'(r)) begin
          pending_r[r] <= 1'b1;
        end
        if (issue && uop_r.op == U_ATAN && (uop_r.rd | RA_W'(1)) == RA_W'(r)) begin
          pending_r[r] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Each register has at most one result in flight
  // Every result lands on a register the scoreboard holds for it
  a_alu_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alu_valid |-> pending_r[alu_rd]);
  a_log_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) log_valid |-> pending_r[log_rd]);
  a_mul_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mul_valid |-> pending_r[mul_rd]);
  a_div_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) div_valid |-> pending_r[div_rd]);
  a_cordic_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    cordic_valid |-> pending_r[cordic_rd] && pending_r[cordic_rd|RA_W'(1)]);
  a_ld_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ld_valid_r[1] |-> pending_r[ld_rd_r[1]]);
  a_no_write_r0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue && writes_rd |-> uop_r.rd != '0);
  a_atan_even :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && uop_r.op == U_ATAN |-> !uop_r.rd[0]);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r);
  a_known_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    running_r && uop_valid_r |-> uop_r.op != U_NOP);
`endif

endmodule
