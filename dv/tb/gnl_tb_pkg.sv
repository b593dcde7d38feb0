// Shared testbench classes and helpers
package gnl_tb_pkg;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // Result bookkeeping
  int unsigned tb_errors = 0;
  int unsigned tb_checks = 0;

  function automatic void tb_fail(string msg);
    tb_errors++;
    $display("ERROR: %s", msg);
  endfunction

  function automatic void tb_check(bit ok, string msg);
    tb_checks++;
    if (!ok) tb_fail(msg);
  endfunction

  function automatic void tb_finish(string name);
    if (tb_checks == 0) tb_fail("no checks were made");
    if (tb_errors == 0) begin
      $display("%s: %0d checks", name, tb_checks);
      $display("TEST PASSED");
    end else begin
      $display("%s: %0d of %0d checks failed", name, tb_errors, tb_checks);
      $display("TEST FAILED");
    end
  endfunction

  // Deterministic random numbers, xorshift32 on a caller-owned state
  function automatic int unsigned next_random(ref int unsigned state);
    if (state == 0) state = 32'h1234_5678;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // One record burst as the memory model saw it
  typedef struct {
    logic [31:0]      addr;
    logic [1:0]       resp;
    int unsigned      number;
    logic [7:0][63:0] data;
  } mem_burst_t;

  // Register map loaded from a file written by the model
  class gnl_regmap;
    logic [15:0] addr[string];
    logic [31:0] reset_value[string];
    logic [31:0] reset_mask[string];
    string       access[string];
    string       names[$];

    function bit load(string path);
      int    fd;
      string name;
      string acc;
      int    a;
      int    rv;
      int    rm;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        tb_fail($sformatf("cannot open register map %s", path));
        return 0;
      end
      while ($fscanf(fd, "%s %h %h %h %s", name, a, rv, rm, acc) == 5) begin
        addr[name]        = a[15:0];
        reset_value[name] = rv;
        reset_mask[name]  = rm;
        access[name]      = acc;
        names.push_back(name);
      end
      $fclose(fd);
      if (names.size() == 0) tb_fail($sformatf("register map %s is empty", path));
      return names.size() != 0;
    endfunction

    function logic [15:0] lookup(string name);
      if (!addr.exists(name)) begin
        tb_fail($sformatf("register %s is not in the map", name));
        return 16'hffff;
      end
      return addr[name];
    endfunction
  endclass

  // AXI4-Lite host. Every task starts driving at once and returns just after
  // a clock edge, so calls chain without idle cycles.
  class gnl_axil_host;
    virtual gnl_tb_axil_if vif;
    gnl_regmap             map;
    int unsigned           ready_pct = 100;
    int unsigned           rng = 7;
    int unsigned           timeout = 2000;
    int unsigned           timeouts = 0;

    function new(virtual gnl_tb_axil_if vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.awvalid <= 1'b0;
      vif.wvalid  <= 1'b0;
      vif.arvalid <= 1'b0;
      vif.bready  <= 1'b0;
      vif.rready  <= 1'b0;
      vif.awprot  <= '0;
      vif.arprot  <= '0;
      vif.awaddr  <= '0;
      vif.araddr  <= '0;
      vif.wdata   <= '0;
      vif.wstrb   <= '0;
    endtask

    function bit ready_now();
      return ready_pct >= 100 || (next_random(rng) % 100) < ready_pct;
    endfunction

    task write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp,
               input logic [3:0] strb = 4'hf);
      bit          aw_done;
      bit          w_done;
      int unsigned waited;
      vif.awaddr  <= addr;
      vif.awvalid <= 1'b1;
      vif.wdata   <= data;
      vif.wstrb   <= strb;
      vif.wvalid  <= 1'b1;
      vif.bready  <= ready_now();
      aw_done = 0;
      w_done  = 0;
      waited  = 0;
      resp    = 2'bxx;
      forever begin
        @(posedge vif.clk);
        if (vif.awvalid && vif.awready) begin
          aw_done = 1;
          vif.awvalid <= 1'b0;
        end
        if (vif.wvalid && vif.wready) begin
          w_done = 1;
          vif.wvalid <= 1'b0;
        end
        if (vif.bvalid && vif.bready) begin
          if (!aw_done || !w_done) tb_fail($sformatf("write %h answered before address and data", addr));
          resp = vif.bresp;
          vif.bready <= 1'b0;
          break;
        end
        vif.bready <= ready_now();
        if (++waited > timeout) begin
          tb_fail($sformatf("write %h got no response in %0d cycles", addr, timeout));
          timeouts++;
          vif.awvalid <= 1'b0;
          vif.wvalid  <= 1'b0;
          break;
        end
      end
    endtask

    task read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp);
      bit          ar_done;
      int unsigned waited;
      vif.araddr  <= addr;
      vif.arvalid <= 1'b1;
      vif.rready  <= ready_now();
      ar_done = 0;
      waited  = 0;
      data    = 'x;
      resp    = 2'bxx;
      forever begin
        @(posedge vif.clk);
        if (vif.arvalid && vif.arready) begin
          ar_done = 1;
          vif.arvalid <= 1'b0;
        end
        if (vif.rvalid && vif.rready) begin
          if (!ar_done) tb_fail($sformatf("read %h answered before its address", addr));
          data = vif.rdata;
          resp = vif.rresp;
          vif.rready <= 1'b0;
          break;
        end
        vif.rready <= ready_now();
        if (++waited > timeout) begin
          tb_fail($sformatf("read %h got no response in %0d cycles", addr, timeout));
          timeouts++;
          vif.arvalid <= 1'b0;
          break;
        end
      end
    endtask

    // Checked accesses
    task write_expect(input logic [15:0] addr, input logic [31:0] data, input logic [1:0] expect_resp,
                      input string what = "");
      logic [1:0] resp;
      write(addr, data, resp);
      tb_check(resp === expect_resp,
               $sformatf("write %s %h <- %h: response %b, expected %b", what, addr, data, resp, expect_resp));
    endtask

    task read_expect(input logic [15:0] addr, input logic [31:0] expect_data, input logic [31:0] mask,
                     input string what = "");
      logic [31:0] data;
      logic [ 1:0] resp;
      read(addr, data, resp);
      tb_check(resp === RESP_OKAY, $sformatf("read %s %h: response %b", what, addr, resp));
      tb_check((data & mask) === (expect_data & mask),
               $sformatf("read %s %h: %h, expected %h under mask %h", what, addr, data, expect_data, mask));
    endtask

    task write_reg(input string name, input logic [31:0] data, input logic [1:0] expect_resp = RESP_OKAY);
      write_expect(map.lookup(name), data, expect_resp, name);
    endtask

    task read_reg(input string name, output logic [31:0] data);
      logic [1:0] resp;
      read(map.lookup(name), data, resp);
      tb_check(resp === RESP_OKAY, $sformatf("read %s: response %b", name, resp));
    endtask

    // A read and a write presented in the same cycle
    task read_write(input logic [15:0] raddr, input logic [15:0] waddr, input logic [31:0] wdata,
                    output logic [31:0] rdata, output logic [1:0] rresp, output logic [1:0] bresp);
      fork
        read(raddr, rdata, rresp);
        write(waddr, wdata, bresp);
      join
    endtask
  endclass

  // Ring layout for the record monitor
  typedef struct {
    string       name;
    logic [31:0] base;
    logic [31:0] bytes;
  } ring_t;

  // Sorts completed bursts into rings and logs them
  class gnl_record_monitor;
    ring_t       rings[$];
    mem_burst_t  records[string][$];
    int unsigned stray = 0;
    int          fd = 0;

    function void open_log(string path);
      fd = $fopen(path, "w");
      if (fd == 0) tb_fail($sformatf("cannot write %s", path));
    endfunction

    function void add_ring(string name, logic [31:0] base, logic [31:0] bytes);
      rings.push_back('{name: name, base: base, bytes: bytes});
    endfunction

    function void take(mem_burst_t burst);
      string ring;
      ring = "";
      foreach (rings[r]) begin
        if (burst.addr >= rings[r].base && burst.addr - rings[r].base < rings[r].bytes) ring = rings[r].name;
      end
      if (ring == "") begin
        stray++;
        tb_fail($sformatf("record burst at %h lies in no ring", burst.addr));
        return;
      end
      records[ring].push_back(burst);
      if (fd != 0) begin
        $fwrite(fd, "%s %08h %0d ", ring, burst.addr, burst.resp);
        for (int beat = 7; beat >= 0; beat--) $fwrite(fd, "%016h", burst.data[beat]);
        $fwrite(fd, "\n");
      end
    endfunction

    function void close_log();
      if (fd != 0) $fclose(fd);
      fd = 0;
    endfunction
  endclass

  // Compares records with the model's expected records, in order per ring.
  // A mask of zero bits leaves a field to a check of its own rule.
  class gnl_scoreboard;
    logic [511:0] expect_value[string][$];
    logic [511:0] expect_mask[string][$];
    int unsigned  matched = 0;

    function bit load(string path);
      int           fd;
      string        ring;
      logic [511:0] value;
      logic [511:0] mask;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        tb_fail($sformatf("cannot open expected records %s", path));
        return 0;
      end
      while ($fscanf(fd, "%s %h %h", ring, value, mask) == 3) begin
        expect_value[ring].push_back(value);
        expect_mask[ring].push_back(mask);
      end
      $fclose(fd);
      return 1;
    endfunction

    function void compare(string ring, mem_burst_t burst);
      logic [511:0] seen;
      logic [511:0] value;
      logic [511:0] mask;
      seen = burst.data;
      if (!expect_value.exists(ring) || expect_value[ring].size() == 0) begin
        tb_fail($sformatf("unexpected %s record %h", ring, seen));
        return;
      end
      value = expect_value[ring].pop_front();
      mask  = expect_mask[ring].pop_front();
      tb_check((seen & mask) === (value & mask),
               $sformatf("%s record at %h: seen %h, expected %h under mask %h", ring, burst.addr, seen,
                         value, mask));
      matched++;
    endfunction

    function void final_check();
      foreach (expect_value[ring]) begin
        tb_check(expect_value[ring].size() == 0,
                 $sformatf("%0d expected %s records never arrived", expect_value[ring].size(), ring));
      end
    endfunction
  endclass

endpackage
