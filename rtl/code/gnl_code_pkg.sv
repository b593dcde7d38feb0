// LFSR pair state and stepping shared by the chip service and the loader.
package gnl_code_pkg;
  import gnl_pkg::*;

  typedef struct packed {
    logic [CHIP_W-1:0] lfsr_a;
    logic [CHIP_W-1:0] lfsr_b;
    logic [CHIP_W-1:0] count_a;
    logic [CHIP_W-1:0] count;
  } code_state_t;

  // Wrap flags for one step, taken from the counts before the step
  typedef struct packed {
    logic last_chip;
    logic last_a;
  } code_wrap_t;

  // verilator lint_off UNUSEDSIGNAL  // helpers take whole records and use a few fields
  function automatic code_state_t code_initial(code_cfg_t cfg);
    code_state_t state;
    state.lfsr_a  = cfg.init_a;
    state.lfsr_b  = cfg.init_b;
    state.count_a = '0;
    state.count   = '0;
    return state;
  endfunction

  // Output stage of each register, before inversion. The registers are read
  // zero-extended to 16 stages, so a length of 15 outputs 0 like a length of 0.
  function automatic logic code_out(code_state_t state, code_cfg_t cfg);
    logic [15:0] reg_a;
    logic [15:0] reg_b;
    logic        bit_a;
    logic        bit_b;
    reg_a = 16'(state.lfsr_a);
    reg_b = 16'(state.lfsr_b);
    bit_a = (cfg.stages_a != 0) ? reg_a[cfg.stages_a-4'd1] : 1'b0;
    bit_b = (cfg.stages_b != 0) ? reg_b[cfg.stages_b-4'd1] : 1'b0;
    return bit_a ^ bit_b;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  function automatic code_state_t code_step(code_state_t state, code_cfg_t cfg, code_wrap_t wrap);
    code_state_t next;
    logic        feedback_a;
    logic        feedback_b;

    feedback_a = ^(state.lfsr_a & cfg.poly_a);
    feedback_b = ^(state.lfsr_b & cfg.poly_b);

    if (wrap.last_chip) begin
      next = code_initial(cfg);
    end else begin
      next.count  = state.count + 1'b1;
      next.lfsr_b = {state.lfsr_b[CHIP_W-2:0], feedback_b};
      if (wrap.last_a) begin
        next.lfsr_a  = cfg.init_a;
        next.count_a = '0;
      end else begin
        next.lfsr_a  = {state.lfsr_a[CHIP_W-2:0], feedback_a};
        next.count_a = state.count_a + 1'b1;
      end
    end
    return next;
  endfunction

endpackage
