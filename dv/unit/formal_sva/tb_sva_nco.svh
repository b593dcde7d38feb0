// gnl_trk with every L1 pair a measurement epoch, and the reference NCO step
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic            l1_valid;
  pair_t           l1_pair;
  logic [SC_W-1:0] l1_sc;

  `include "tb_sva_trk_ports.svh"

  // Every L1 pair is a measurement epoch, so each service writes its state
  gnl_trk #(
      .NUM_L1_CH(NUM_L1_CH),
      .NUM_L5_CH(NUM_L5_CH),
      .EN_L5    (1'b1),
      .EN_MPMON (EN_MPMON)
  ) u_trk (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_l1_pair_valid (l1_valid),
      .i_l1_pair       (l1_pair),
      .i_l1_pair_sc    (l1_sc),
      .i_l5_pair_valid (1'b0),
      .i_l5_pair       ('0),
      .i_l5_pair_sc    ('0),
      .i_cmt_valid     (cmt_valid),
      .i_cmt           (cmt),
      .o_cmt_ready     (cmt_ready),
      .o_cmt_done_valid(cmt_done_valid),
      .o_cmt_done_ch   (cmt_done_ch),
      .o_cmt_done_gen  (cmt_done_gen),
      .i_upd_valid     (upd_valid),
      .i_upd           (upd),
      .o_upd_ready     (upd_ready),
      .o_chip_req      (chip_req),
      .i_chip_valid    (chip_valid),
      .i_chips         (chips),
      .o_dump_valid    (dump_valid),
      .o_dump          (dump),
      .i_dump_ready    (1'b1),
      .i_meas_arm      (1'b1),
      .i_meas_sc       (l1_sc),
      .o_meas_valid    (meas_valid),
      .o_meas          (meas),
      .o_meas_done     (meas_done),
      .o_meas_abandon  (meas_abandon),
      .o_overrun       (overrun),
      .o_late_upd      (late_upd),
      .o_dump_drop     (dump_drop),
      .o_ch_enabled    (ch_enabled),
      .i_sec_len       (SEC_LEN_W'(SEC_LEN))
  );

  // Chip service, random chips CHIP_LAT cycles after each request
  logic [CHIP_LAT-1:0] chip_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) chip_pipe <= '0;
    else chip_pipe <= {chip_pipe[CHIP_LAT-2:0], chip_req.valid};
  end

  assign chip_valid = chip_pipe[CHIP_LAT-1];

  always_ff @(posedge clk) chips <= 2'($urandom);

  // Reference step of one pair from the state at its first sample. The chip
  // wraps at bound, the end of the code or of an E1 quarter, and the new
  // rates apply from the first sample after it.
  typedef struct {
    logic [CHIP_W-1:0] chip;
    logic [31:0]       frac;
    logic [31:0]       carr;
    logic [31:0]       cycles;
    logic [31:0]       carr_rate;
    logic [31:0]       code_rate;
    logic [31:0]       ms_count;
    bit                epoch;
    bit                split;
    logic [31:0]       dump_carr;
    logic [31:0]       dump_frac;
  } step_t;

  function automatic step_t pair_step(meas_t from, longint unsigned bound, logic [31:0] carr_new,
                                      logic [31:0] code_new);
    step_t s;
    logic [33:0] f1, f2, f2n;
    longint signed carr_sum;
    longint unsigned chip;
    logic [1:0] adv;
    bit last, last2;
    f1 = 34'(from.code_frac) + 34'(from.code_rate);
    f2 = 34'(from.code_frac) + 2 * 34'(from.code_rate);
    f2n = 34'(from.code_frac) + 34'(from.code_rate) + 34'(code_new);
    last = longint'(from.code_chip) == bound - 1;
    last2 = longint'(from.code_chip) == bound - 2;
    s.split = f1[32] && last;
    s.epoch = s.split || (last && f2[33:32] != 0) || (last2 && f2[33]);
    adv = s.split ? f2n[33:32] : f2[33:32];
    chip = longint'(from.code_chip) + longint'(adv);
    if (chip >= CODE_LEN) chip = chip - CODE_LEN;
    s.chip = CHIP_W'(chip);
    s.frac = s.split ? f2n[31:0] : f2[31:0];
    carr_sum = longint'(from.carr_phase) + longint'($signed(from.carr_rate))
             + longint'($signed(s.split ? carr_new : from.carr_rate));
    s.carr = carr_sum[31:0];
    s.cycles = from.carr_cycles + 32'(carr_sum >>> 32);
    s.dump_carr = s.split ? from.carr_phase + from.carr_rate : s.carr;
    s.dump_frac = s.split ? f1[31:0] : f2[31:0];
    s.carr_rate = s.epoch ? carr_new : from.carr_rate;
    s.code_rate = s.epoch ? code_new : from.code_rate;
    s.ms_count = from.ms_count + 32'(s.epoch);
    return s;
  endfunction

  function automatic bit step_matches(meas_t got, step_t want);
    return got.code_chip == want.chip && got.code_frac == want.frac && got.carr_phase == want.carr
           && got.carr_cycles == want.cycles && got.carr_rate == want.carr_rate
           && got.code_rate == want.code_rate && got.ms_count == want.ms_count;
  endfunction

  // First record of a channel, at chip 0 with the state of its start commit
  function automatic bit start_matches(meas_t got, nco_set_t sent);
    return got.code_chip == '0 && got.code_frac == sent.code_frac && got.carr_phase == sent.carr_phase
           && got.carr_rate == sent.carr_rate && got.code_rate == sent.code_rate && got.ms_count == '0;
  endfunction

  function automatic logic [31:0] random_carr_rate();
    // Either sign, up to a quarter cycle per sample, so the phase wraps often
    return 32'($signed(32'($urandom_range(32'h7FFF_FFFF))) - 32'sh3FFF_FFFF);
  endfunction

  // Pairs every 14 to 40 cycles, so a channel is never held up by itself
  task automatic send_pairs();
    l1_valid = 1'b0;
    l1_pair = '0;
    l1_sc = '0;
    @(posedge rst_n);
    repeat (4) @(posedge clk);
    for (int n = 0; n < PAIRS; n++) begin
      l1_valid <= 1'b1;
      l1_pair <= pair_t'($urandom);
      l1_sc <= SC_W'(20 * n);
      @(posedge clk);
      l1_valid <= 1'b0;
      repeat ($urandom_range(13, 39)) @(posedge clk);
    end
  endtask
