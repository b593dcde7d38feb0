// Host and record side of gnl_trk, and its commit driver
  logic              cmt_valid;
  trk_cmt_t          cmt;
  logic              cmt_ready;
  logic              cmt_done_valid;
  logic [CH_W-1:0]   cmt_done_ch;
  logic [GEN_W-1:0]  cmt_done_gen;
  logic              upd_valid;
  nco_upd_t          upd;
  logic              upd_ready;
  chip_req_t         chip_req;
  logic              chip_valid;
  logic [1:0]        chips;
  logic              dump_valid;
  dump_t             dump;
  logic              meas_valid;
  meas_t             meas;
  logic              meas_done;
  logic              meas_abandon;
  logic [1:0]        overrun;
  logic              late_upd;
  logic              dump_drop;
  logic [NUM_CH-1:0] ch_enabled;

  // Driven and sampled at the falling edge, so ready is settled
  task automatic send_commit(input trk_cmt_t word);
    @(negedge clk);
    cmt_valid = 1'b1;
    cmt = word;
    while (!cmt_ready) @(negedge clk);
    @(negedge clk);
    cmt_valid = 1'b0;
  endtask
