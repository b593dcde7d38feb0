// Tied-off copies of the gnl_time registers that the cover points read
module gnl_gates_time_tie
  import gnl_reg_pkg::*;
;

  logic [ REFUSE_W-1:0] refuse_set;
  logic [NUM_RINGS-1:0] stopped_r;

  assign refuse_set = '0;
  assign stopped_r  = '0;

endmodule
