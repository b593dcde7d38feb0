// Code generation for tracking and acquisition. Each channel keeps an LFSR
// pair state, or a position in the code memory, in a small RAM, and a chip
// request returns the next two chips exactly CHIP_LAT cycles later while the
// state steps by 0, 1 or 2 chips. The code memory is split into even and odd
// word banks so that two neighbouring chips need at most one read per bank,
// and the chip service wins every bank conflict with host writes and loads.
// Host writes wait in a short buffer that drains in any cycle the chip service
// leaves the head word's bank free, and o_cmem_ready holds the host back when
// the buffer is full.
module gnl_code
  import gnl_pkg::*;
  import gnl_code_pkg::*;
#(
    parameter int unsigned NUM_CH     = 72,
    parameter int unsigned CODE_CHIPS = 1023
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_cmem_we,
    input  logic      [      11:0] i_cmem_addr,
    input  logic      [      31:0] i_cmem_wdata,
    output logic                   o_cmem_ready,
    input  logic                   i_ccfg_we,
    input  logic      [  CH_W-1:0] i_ccfg_ch,
    input  code_cfg_t              i_ccfg,
    input  logic                   i_load_valid,
    input  code_cfg_t              i_load_code,
    output logic                   o_load_done,
    output logic                   o_cbuf_we,
    output logic      [CHIP_W-1:0] o_cbuf_addr,
    output logic                   o_cbuf_chip,
    input  chip_req_t              i_chip_req,
    output logic                   o_chip_valid,
    output logic      [       1:0] o_chips
);

  localparam int unsigned CH_AW = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam int unsigned BANK_DEPTH = 2048;
  localparam int unsigned BANK_AW = 11;
  localparam int unsigned HOST_DEPTH = 4;
  localparam int unsigned HOST_PW = 2;
  localparam int unsigned CFG_W = $bits(code_cfg_t);
  localparam int unsigned STATE_W = $bits(code_state_t);

  // Request stage
  logic        [NUM_CH-1:0] started_r;
  logic                     cfg_bypass;
  logic                     req_started;
  logic                     req_restart;

  logic                     s1_valid_r;
  logic        [ CH_AW-1:0] s1_ch_r;
  logic        [       1:0] s1_advance_r;
  logic                     s1_restart_r;
  logic                     s1_bypass_r;
  code_cfg_t                s1_cfg_fwd_r;

  code_cfg_t                cfg_rdata;
  code_state_t              state_rdata;

  assign cfg_bypass  = i_ccfg_we && (i_ccfg_ch == i_chip_req.ch);
  assign req_started = 32'(CH_AW'(i_chip_req.ch)) < NUM_CH && started_r[CH_AW'(i_chip_req.ch)];
  assign req_restart = i_chip_req.restart || !req_started;

  gnl_ram_1r1w #(
      .WIDTH(CFG_W),
      .DEPTH(NUM_CH)
  ) u_cfg_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_ccfg_we),
      .i_waddr(CH_AW'(i_ccfg_ch)),
      .i_wdata(i_ccfg),
      .i_re   (i_chip_req.valid && !cfg_bypass),
      .i_raddr(CH_AW'(i_chip_req.ch)),
      .o_rdata(cfg_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r  <= '0;
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_chip_req.valid;
      if (i_chip_req.valid) begin
        started_r[CH_AW'(i_chip_req.ch)] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_chip_req.valid) begin
      s1_ch_r      <= CH_AW'(i_chip_req.ch);
      s1_advance_r <= i_chip_req.advance;
      s1_restart_r <= req_restart;
      s1_bypass_r  <= cfg_bypass;
      s1_cfg_fwd_r <= i_ccfg;
    end
  end

  // State fetch and wrap flags
  code_cfg_t          cfg1;
  code_state_t        state1;
  logic               last_m1;
  logic               last_m2;
  logic               a_m1;
  logic               a_m2;
  logic        [11:0] word0;
  logic        [11:0] word1;
  logic               need_word1;

  assign cfg1       = s1_bypass_r ? s1_cfg_fwd_r : cfg_rdata;
  assign state1     = s1_restart_r ? code_initial(cfg1) : state_rdata;

  assign last_m1    = state1.count == cfg1.code_len - 1'b1;
  assign last_m2    = state1.count == cfg1.code_len - CHIP_W'(2);
  assign a_m1       = state1.count_a == cfg1.len_a - 1'b1;
  assign a_m2       = state1.count_a == cfg1.len_a - CHIP_W'(2);

  assign word0      = cfg1.mem_base + 12'(state1.count[CHIP_W-1:5]);
  assign word1      = word0 + 1'b1;
  assign need_word1 = (state1.count[4:0] == 5'd31) && !last_m1;

  logic                    s2_valid_r;
  logic        [CH_AW-1:0] s2_ch_r;
  logic        [      1:0] s2_advance_r;
  logic                    s2_restart_r;
  code_cfg_t               s2_cfg_r;
  code_state_t             s2_state_r;
  logic                    s2_last_m1_r;
  logic                    s2_last_m2_r;
  logic                    s2_a_m1_r;
  logic                    s2_a_m2_r;
  logic                    s2_len1_r;
  logic                    s2_len_a1_r;
  logic        [      4:0] s2_pos_r;
  logic                    s2_bank0_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_ch_r      <= s1_ch_r;
      s2_advance_r <= s1_advance_r;
      s2_restart_r <= s1_restart_r;
      s2_cfg_r     <= cfg1;
      s2_state_r   <= state1;
      s2_last_m1_r <= last_m1;
      s2_last_m2_r <= last_m2;
      s2_a_m1_r    <= a_m1;
      s2_a_m2_r    <= a_m2;
      s2_len1_r    <= cfg1.code_len == CHIP_W'(1);
      s2_len_a1_r  <= cfg1.len_a == CHIP_W'(1);
      s2_pos_r     <= state1.count[4:0];
      s2_bank0_r   <= word0[0];
    end
  end

  // Memory bank ports
  logic [1:0]              svc_read;
  logic [1:0][BANK_AW-1:0] svc_addr;
  logic [1:0][       31:0] bank_rdata;
  logic [1:0]              bank_en;
  logic [1:0]              bank_we;
  logic [1:0][BANK_AW-1:0] bank_addr;

  always_comb begin
    svc_read = '0;
    svc_addr = '0;
    if (s1_valid_r && cfg1.use_mem) begin
      svc_read[word0[0]] = 1'b1;
      svc_addr[word0[0]] = word0[11:1];
      if (need_word1) begin
        svc_read[word1[0]] = 1'b1;
        svc_addr[word1[0]] = word1[11:1];
      end
    end
  end

  // Host write buffer
  logic [HOST_DEPTH-1:0][11:0] host_addr_r;
  logic [HOST_DEPTH-1:0][31:0] host_data_r;
  logic [   HOST_PW-1:0]       host_wr_ptr_r;
  logic [   HOST_PW-1:0]       host_rd_ptr_r;
  logic [     HOST_PW:0]       host_count_r;
  logic [          11:0]       host_head_addr;
  logic                        host_pop;

  // Room for one more word besides a write arriving now
  assign o_cmem_ready   = 32'(host_count_r) + 32'(i_cmem_we) < HOST_DEPTH;

  assign host_head_addr = host_addr_r[host_rd_ptr_r];
  assign host_pop       = (host_count_r != 0) && !svc_read[host_head_addr[0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_wr_ptr_r <= '0;
      host_rd_ptr_r <= '0;
      host_count_r  <= '0;
    end else begin
      if (i_cmem_we) begin
        host_wr_ptr_r <= host_wr_ptr_r + 1'b1;
      end
      if (host_pop) begin
        host_rd_ptr_r <= host_rd_ptr_r + 1'b1;
      end
      host_count_r <= host_count_r + (HOST_PW + 1)'(i_cmem_we) - (HOST_PW + 1)'(host_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cmem_we) begin
      host_addr_r[host_wr_ptr_r] <= i_cmem_addr;
      host_data_r[host_wr_ptr_r] <= i_cmem_wdata;
    end
  end

  // Loader
  logic        load_req;
  logic [11:0] load_addr;
  logic        load_grant;

  assign load_grant = load_req && !svc_read[load_addr[0]] &&
      !(host_pop && (host_head_addr[0] == load_addr[0]));

  gnl_code_load #(
      .CODE_CHIPS(CODE_CHIPS)
  ) u_load (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load_valid(i_load_valid),
      .i_load_code (i_load_code),
      .o_load_done (o_load_done),
      .o_mem_req   (load_req),
      .o_mem_addr  (load_addr),
      .i_mem_grant (load_grant),
      .i_mem_rdata (bank_rdata),
      .o_cbuf_we   (o_cbuf_we),
      .o_cbuf_addr (o_cbuf_addr),
      .o_cbuf_chip (o_cbuf_chip)
  );

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic host_here;
    logic load_here;

    assign host_here = host_pop && (host_head_addr[0] == 1'(bank));
    assign load_here = load_grant && (load_addr[0] == 1'(bank));

    assign bank_en[bank] = svc_read[bank] || host_here || load_here;
    assign bank_we[bank] = !svc_read[bank] && host_here;
    assign bank_addr[bank] = svc_read[bank] ? svc_addr[bank] :
                             host_here ? host_head_addr[11:1] : load_addr[11:1];

    gnl_ram_1p #(
        .WIDTH(32),
        .DEPTH(BANK_DEPTH)
    ) u_cmem (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (bank_en[bank]),
        .i_we   (bank_we[bank]),
        .i_addr (bank_addr[bank]),
        .i_wdata(host_data_r[host_rd_ptr_r]),
        .o_rdata(bank_rdata[bank])
    );
  end

  // Chip selection and state update
  code_wrap_t         wrap1;
  code_wrap_t         wrap2;
  code_state_t        step1;
  code_state_t        step2;
  code_state_t        state_next;
  logic        [31:0] word0_data;
  logic               word1_chip0;
  logic               mem_chip0;
  logic               mem_chip1;
  logic               first_chip;
  logic        [ 1:0] chips_raw;

  assign wrap1.last_chip = s2_last_m1_r;
  assign wrap1.last_a    = s2_a_m1_r;
  assign wrap2.last_chip = s2_last_m1_r ? s2_len1_r : s2_last_m2_r;
  assign wrap2.last_a    = (s2_last_m1_r || s2_a_m1_r) ? s2_len_a1_r : s2_a_m2_r;

  assign step1 = code_step(s2_state_r, s2_cfg_r, wrap1);
  assign step2 = code_step(step1, s2_cfg_r, wrap2);

  assign word0_data = bank_rdata[s2_bank0_r];
  assign word1_chip0 = bank_rdata[!s2_bank0_r][0];
  assign mem_chip0  = word0_data[s2_pos_r];
  assign first_chip = s2_restart_r ? mem_chip0 : s2_state_r.lfsr_a[0];

  always_comb begin
    if (s2_last_m1_r) begin
      mem_chip1 = first_chip;
    end else if (s2_pos_r == 5'd31) begin
      mem_chip1 = word1_chip0;
    end else begin
      mem_chip1 = word0_data[s2_pos_r+1'b1];
    end
  end

  // In memory mode the LFSR fields are idle, so bit 0 of register A keeps
  // chip 0 for the read that wraps from the last chip.
  always_comb begin
    unique case (s2_advance_r)
      2'd0:    state_next = s2_state_r;
      2'd1:    state_next = step1;
      default: state_next = step2;
    endcase
    if (s2_cfg_r.use_mem) begin
      state_next.lfsr_a = CHIP_W'(first_chip);
      state_next.lfsr_b = '0;
    end
  end

  assign chips_raw = s2_cfg_r.use_mem ? {mem_chip1, mem_chip0} : {code_out(
      step1, s2_cfg_r
  ), code_out(
      s2_state_r, s2_cfg_r
  )};

  gnl_ram_1r1w #(
      .WIDTH(STATE_W),
      .DEPTH(NUM_CH)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (s2_valid_r),
      .i_waddr(s2_ch_r),
      .i_wdata(state_next),
      .i_re   (i_chip_req.valid),
      .i_raddr(CH_AW'(i_chip_req.ch)),
      .o_rdata(state_rdata)
  );

  // Chip output
  logic             s3_valid_r;
  logic [CH_AW-1:0] s3_ch_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) begin
      s3_ch_r <= s2_ch_r;
      o_chips <= chips_raw ^ {2{s2_cfg_r.out_inv}};
    end
  end

  assign o_chip_valid = s3_valid_r;

`ifndef SYNTHESIS
  // Request rules
  a_advance_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chip_req.valid |-> (i_chip_req.advance != 2'd3));

  a_channel_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chip_req.valid |-> (32'(i_chip_req.ch) < NUM_CH));

  a_request_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chip_req.valid |-> !(s1_valid_r && (s1_ch_r == CH_AW'(i_chip_req.ch))) &&
                         !(s2_valid_r && (s2_ch_r == CH_AW'(i_chip_req.ch))) &&
                         !(s3_valid_r && (s3_ch_r == CH_AW'(i_chip_req.ch))));

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_chip_req.valid |-> ##CHIP_LAT o_chip_valid);

  // Host write buffer
  a_host_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_cmem_we |-> (32'(host_count_r) < HOST_DEPTH) || host_pop);

  a_host_ready_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmem_we |-> $past(o_cmem_ready));

  a_bank_one_user :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (svc_read & {2{load_grant}} & {load_addr[0], !load_addr[0]}) == '0);
`endif

endmodule
