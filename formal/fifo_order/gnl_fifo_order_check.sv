// Tagged-word proof harness for gnl_async_fifo
module gnl_fifo_order_check (
    input logic i_wr_clk,
    input logic i_rd_clk,
    input logic i_wr_rst_n,
    input logic i_rd_rst_n,
    input logic i_wr_valid,
    input logic i_wr_data,
    input logic i_rd_ready
);

  localparam int COUNT_W = 5;
  localparam int DEPTH = 16;
  localparam logic [1:0] RD_RUN = 2'd2;

  logic wr_ready;
  logic wr_overflow;
  logic wr_run;
  logic rd_valid;
  logic rd_data;
  logic rd_lost;
  logic rd_restart;
  logic [1:0] rd_state;
  logic rd_req_seen;

  // Read with WIDTH = 1, one data bit is enough for the tag argument. The read
  // state and its synchronized copy of wr_req are exposed for the bookkeeping
  // below, never for a checked value.
  gnl_async_fifo u_fifo (
      .i_wr_clk      (i_wr_clk),
      .i_wr_rst_n    (i_wr_rst_n),
      .i_wr_valid    (i_wr_valid),
      .i_wr_data     (i_wr_data),
      .o_wr_ready    (wr_ready),
      .o_wr_overflow (wr_overflow),
      .o_wr_run      (wr_run),
      .i_rd_clk      (i_rd_clk),
      .i_rd_rst_n    (i_rd_rst_n),
      .o_rd_valid    (rd_valid),
      .o_rd_data     (rd_data),
      .o_rd_lost     (rd_lost),
      .i_rd_ready    (i_rd_ready),
      .o_rd_restart  (rd_restart),
      .rd_state_r    (rd_state),
      .rd_wr_req_sync(rd_req_seen)
  );

  // Values of the previous solver step. A flop takes these at its edge.
  logic wr_clk_q = 1'b0;
  logic rd_clk_q = 1'b0;
  logic wr_rst_n_q = 1'b0;
  logic rd_rst_n_q = 1'b0;
  logic wr_valid_q = 1'b0;
  logic wr_data_q = 1'b0;
  logic rd_ready_q = 1'b0;
  logic wr_run_q = 1'b0;
  logic [1:0] rd_state_q = 2'd0;
  logic rd_req_seen_q = 1'b0;
  logic wr_edge;
  logic rd_edge;

  assign wr_edge = i_wr_clk && !wr_clk_q;
  assign rd_edge = i_rd_clk && !rd_clk_q;

  always @($global_clock) begin
    wr_clk_q      <= i_wr_clk;
    rd_clk_q      <= i_rd_clk;
    wr_rst_n_q    <= i_wr_rst_n;
    rd_rst_n_q    <= i_rd_rst_n;
    wr_valid_q    <= i_wr_valid;
    wr_data_q     <= i_wr_data;
    rd_ready_q    <= i_rd_ready;
    wr_run_q      <= wr_run;
    rd_state_q    <= rd_state;
    rd_req_seen_q <= rd_req_seen;
  end

  // Inputs come from flops of their own domain
  logic started = 1'b0;

  always @($global_clock) started <= 1'b1;

  always @(*) begin
    if (started && !wr_edge) assume (i_wr_rst_n == wr_rst_n_q && i_wr_valid == wr_valid_q && i_wr_data == wr_data_q);
    if (started && !rd_edge) assume (i_rd_rst_n == rd_rst_n_q && i_rd_ready == rd_ready_q);
  end

  // Both sides start in reset and stay there until each has seen an edge
  logic wr_reset_seen = 1'b0;
  logic rd_reset_seen = 1'b0;

  always @(posedge i_wr_clk) if (!i_wr_rst_n) wr_reset_seen <= 1'b1;
  always @(posedge i_rd_clk) if (!i_rd_rst_n) rd_reset_seen <= 1'b1;

  always @(*) begin
    if (!(wr_reset_seen && rd_reset_seen)) assume (!i_wr_rst_n && !i_rd_rst_n);
  end

  logic wr_push;
  logic wr_drop;
  logic rd_pop;

  assign wr_push = i_wr_valid && wr_ready;
  assign wr_drop = i_wr_valid && wr_run && !wr_ready;
  assign rd_pop  = rd_valid && i_rd_ready;

  // Write segments. A segment starts when the write side clears its pointer,
  // by its own reset or by leaving the run state, and counts accepted words.
  (* anyconst *) logic [COUNT_W-1:0] tag_index;

  logic [COUNT_W-1:0] wr_count = '0;
  logic wr_dropped = 1'b0;
  logic wr_run_prev = 1'b0;
  logic tag_valid = 1'b0;
  logic tag_data = 1'b0;
  logic tag_lost = 1'b0;
  logic segment_start;

  assign segment_start = wr_edge && (!wr_rst_n_q || (wr_run_prev && !wr_run_q));

  always @(posedge i_wr_clk) begin
    wr_run_prev <= wr_run;
    if (!wr_run) begin
      wr_count   <= '0;
      wr_dropped <= 1'b0;
      tag_valid  <= 1'b0;
    end else if (wr_push) begin
      wr_count   <= wr_count + 1'b1;
      wr_dropped <= 1'b0;
      if (wr_count == tag_index) begin
        tag_valid <= 1'b1;
        tag_data  <= i_wr_data;
        tag_lost  <= wr_dropped;
      end
    end else if (wr_drop) begin
      wr_dropped <= 1'b1;
    end
  end

  // Read runs. The read side clears its pointer while it waits or acknowledges,
  // and it belongs to the current segment once it has seen that segment's
  // request. A sample taken before the segment started never counts, so the
  // harness keeps its own copy of the two request flops, marked current.
  logic [COUNT_W-1:0] rd_count = '0;
  logic [1:0] req_current_q = 2'b00;
  logic [1:0] req_current;
  logic associated_q = 1'b0;
  logic associated;

  always @(posedge i_rd_clk) begin
    if (!i_rd_rst_n || rd_state != RD_RUN) rd_count <= '0;
    else rd_count <= rd_count + COUNT_W'(rd_pop);
  end

  // The flags below change in the same solver step as the flops they follow
  always @(*) begin
    req_current = req_current_q;
    if (segment_start) req_current = 2'b00;
    else if (rd_edge) req_current = {req_current_q[0], 1'b1};

    associated = associated_q;
    if (segment_start || (rd_edge && !rd_rst_n_q)) associated = 1'b0;
    else if (rd_edge && rd_state_q != RD_RUN && rd_req_seen_q && req_current_q[1]) associated = 1'b1;
  end

  always @($global_clock) begin
    req_current_q <= req_current;
    associated_q  <= associated;
  end

  // Each side's delayed view of the other side's count, marked current
  logic [COUNT_W-1:0] rd_view_0 = '0;
  logic [COUNT_W-1:0] rd_view_1 = '0;
  logic [COUNT_W-1:0] rd_view_2 = '0;
  logic [2:0] rd_view_current_q = '0;
  logic [2:0] rd_view_current;
  logic [COUNT_W-1:0] wr_view_0 = '0;
  logic [COUNT_W-1:0] wr_view_1 = '0;
  logic [COUNT_W-1:0] wr_view_2 = '0;
  logic [2:0] wr_view_current_q = '0;
  logic [2:0] wr_view_current;

  always @(posedge i_rd_clk) begin
    rd_view_0 <= wr_count;
    rd_view_1 <= rd_view_0;
    rd_view_2 <= rd_view_1;
  end

  always @(posedge i_wr_clk) begin
    wr_view_0 <= rd_count;
    wr_view_1 <= wr_view_0;
    wr_view_2 <= wr_view_1;
  end

  always @(*) begin
    rd_view_current = rd_view_current_q;
    if (segment_start || !associated) rd_view_current = 3'b000;
    else if (rd_edge) rd_view_current = {rd_view_current_q[1:0], 1'b1};

    wr_view_current = wr_view_current_q;
    if (!associated || rd_state != RD_RUN) wr_view_current = 3'b000;
    else if (wr_edge) wr_view_current = {wr_view_current_q[1:0], 1'b1};
  end

  always @($global_clock) begin
    rd_view_current_q <= rd_view_current;
    wr_view_current_q <= wr_view_current;
  end

  logic [COUNT_W-1:0] held;
  assign held = wr_count - rd_count;

  // Properties
  always @(*) begin
    if (associated && rd_state == RD_RUN) begin
      a_capacity : assert (held <= COUNT_W'(DEPTH));
    end
    if (associated && rd_state == RD_RUN && rd_view_current[2] && i_rd_rst_n && rd_count != rd_view_2) begin
      a_word_offered : assert (rd_valid);
    end
  end

  always @(posedge i_rd_clk) begin
    if (associated && rd_pop) begin
      a_pop_was_pushed : assert (held != '0);
      if (tag_valid && rd_count == tag_index) begin
        a_tag_data : assert (rd_data == tag_data);
        a_tag_lost : assert (rd_lost == tag_lost);
      end
    end
  end

  always @(posedge i_wr_clk) begin
    if (associated && wr_view_current[2] && wr_run && i_wr_valid) begin
      a_drop_only_full : assert (wr_ready == ((wr_count - wr_view_2) != COUNT_W'(DEPTH)));
    end
  end

endmodule
