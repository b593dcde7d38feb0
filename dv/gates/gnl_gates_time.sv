// Probed nets of gnl_time, tied off for gate-level runs
module gnl_gates_time;

  gnl_gates_time_tie u_regs ();
  gnl_gates_time_tie u_rec ();

endmodule
