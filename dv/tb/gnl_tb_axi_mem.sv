// AXI4 slave memory for the record master
module gnl_tb_axi_mem (
  gnl_tb_axi_if axi
);
  import gnl_tb_pkg::*;

  localparam int unsigned MAX_OUTSTANDING = 4;

  // Backpressure and error knobs, percent of cycles ready
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned b_delay_max = 0;
  int unsigned seed = 1;
  bit [1:0] error_resp[int unsigned];

  // Storage, one 64-bit word per address
  logic [63:0] mem[bit [28:0]];

  typedef struct {
    logic [3:0]  id;
    logic [31:0] addr;
    logic [7:0]  len;
  } aw_t;

  typedef struct {
    logic [3:0]  id;
    logic [1:0]  resp;
    int unsigned due;
  } b_t;

  aw_t         aw_queue[$];
  logic [63:0] w_beats[$];
  logic [ 7:0] w_strbs[$];
  int unsigned w_bursts_done;
  b_t          b_queue[$];
  int unsigned bursts_accepted;
  int unsigned bursts_completed;
  int unsigned outstanding;
  int unsigned cycle;
  int unsigned w_beat_count;

  // Completed bursts for the record monitor
  mem_burst_t  completed[$];

  function automatic void configure(int unsigned aw_pct, int unsigned w_pct, int unsigned b_delay,
                                    int unsigned new_seed);
    aw_ready_pct = aw_pct;
    w_ready_pct  = w_pct;
    b_delay_max  = b_delay;
    seed         = new_seed;
  endfunction

  // Burst number counts from zero in acceptance order since the last clear
  function automatic void inject_error(int unsigned burst, logic [1:0] resp);
    error_resp[burst] = resp;
  endfunction

  function automatic void clear();
    aw_queue.delete();
    w_beats.delete();
    w_strbs.delete();
    b_queue.delete();
    completed.delete();
    error_resp.delete();
    w_bursts_done    = 0;
    bursts_accepted  = 0;
    bursts_completed = 0;
    outstanding      = 0;
    w_beat_count     = 0;
  endfunction

  function automatic logic [63:0] read_word(logic [31:0] addr);
    if (mem.exists(addr[31:3])) return mem[addr[31:3]];
    return '0;
  endfunction

  function automatic bit chance(int unsigned pct);
    if (pct >= 100) return 1'b1;
    return (next_random(seed) % 100) < pct;
  endfunction

  initial begin
    clear();
    axi.awready = 1'b0;
    axi.wready  = 1'b0;
    axi.bvalid  = 1'b0;
    axi.bid     = '0;
    axi.bresp   = '0;
  end

  // Slave channels, driven just after each edge
  always @(posedge axi.clk) begin
    logic aw_fire;
    logic w_fire;
    logic b_fire;

    cycle++;
    aw_fire = axi.awvalid && axi.awready;
    w_fire  = axi.wvalid && axi.wready;
    b_fire  = axi.bvalid && axi.bready;

    if (!axi.rst_n) begin
      aw_queue.delete();
      w_beats.delete();
      w_strbs.delete();
      b_queue.delete();
      outstanding  = 0;
      w_beat_count = 0;
      axi.awready <= 1'b0;
      axi.wready  <= 1'b0;
      axi.bvalid  <= 1'b0;
    end else begin
      // Address
      if (aw_fire) begin
        aw_queue.push_back('{id: axi.awid, addr: axi.awaddr, len: axi.awlen});
        outstanding++;
        if (outstanding > MAX_OUTSTANDING) tb_fail($sformatf("%0d record bursts outstanding", outstanding));
        if (axi.awaddr[11:0] > 12'hfc0) tb_fail($sformatf("burst at %h crosses 4 KB", axi.awaddr));
      end

      // Data beats
      if (w_fire) begin
        w_beats.push_back(axi.wdata);
        w_strbs.push_back(axi.wstrb);
        w_beat_count++;
        if (axi.wlast != (w_beat_count == 8)) tb_fail($sformatf("wlast %b on beat %0d", axi.wlast, w_beat_count));
        if (axi.wlast) begin
          w_bursts_done++;
          w_beat_count = 0;
        end
      end

      // Match a whole data burst with its address
      if (w_bursts_done > 0 && aw_queue.size() > 0) begin
        aw_t         aw;
        mem_burst_t  burst;
        logic [1:0]  resp;
        int unsigned delay;

        aw   = aw_queue.pop_front();
        resp = error_resp.exists(bursts_accepted) ? error_resp[bursts_accepted] : 2'b00;
        burst.addr = aw.addr;
        burst.resp = resp;
        burst.number = bursts_accepted;
        for (int beat = 0; beat < 8; beat++) begin
          logic [63:0] data;
          logic [ 7:0] strb;
          data = w_beats.pop_front();
          strb = w_strbs.pop_front();
          burst.data[beat] = data;
          if (resp == 2'b00) begin
            logic [63:0] word;
            word = read_word(aw.addr + 32'(beat * 8));
            for (int b = 0; b < 8; b++) if (strb[b]) word[b*8+:8] = data[b*8+:8];
            mem[aw.addr[31:3]+29'(beat)] = word;
          end
        end
        w_bursts_done--;
        bursts_accepted++;
        completed.push_back(burst);
        delay = (b_delay_max == 0) ? 0 : next_random(seed) % (b_delay_max + 1);
        b_queue.push_back('{id: aw.id, resp: resp, due: cycle + delay});
      end

      // Responses in order
      if (b_fire) begin
        outstanding--;
        bursts_completed++;
      end
      if ((b_fire || !axi.bvalid) && b_queue.size() > 0 && b_queue[0].due <= cycle) begin
        b_t b;
        b = b_queue.pop_front();
        axi.bvalid <= 1'b1;
        axi.bid    <= b.id;
        axi.bresp  <= b.resp;
      end else if (b_fire) begin
        axi.bvalid <= 1'b0;
      end

      axi.awready <= chance(aw_ready_pct);
      axi.wready  <= chance(w_ready_pct);
    end
  end

endmodule
