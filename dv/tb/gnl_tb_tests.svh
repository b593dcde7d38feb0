// Top-level test sequences, included in gnl_tb_top

  // Sample path alive: every pop carries the next SC
  task automatic check_sc_stream(longint cycles, output longint pops);
    longint last_sc;
    bit     first;
    pops  = 0;
    first = 1;
    repeat (cycles) begin
      @(posedge core_clk);
      if (u_dut.fe_valid === 1'b1) begin
        if (!first) tb_check(u_dut.sc == last_sc + 1, $sformatf("SC %0d follows %0d", u_dut.sc, last_sc));
        last_sc = u_dut.sc;
        first   = 0;
        pops++;
      end
    end
  endtask

  task automatic test_smoke();
    longint      pops;
    longint      expect_pops;
    logic [31:0] data;
    logic [ 1:0] resp;

    u_adc.open("samples.txt", 0, 1, "adc_log.txt");
    reset_all();
    wait_core(200);
    check_sc_stream(24_000, pops);
    expect_pops = 24_000 / sample_div;
    tb_check(pops > expect_pops - 4 && pops <= expect_pops + 1,
             $sformatf("%0d samples popped in 24000 core cycles, expected about %0d", pops, expect_pops));

    // Any address answers
    host.read(16'h0000, data, resp);
    tb_check(resp !== 2'bxx, "read of address 0 got no response");
  endtask

  // Host script written by a generator. One operation per line, numbers in
  // hex unless noted:
  //   W addr data resp            write, expected response
  //   WTB addr data resp          write whose answer time becomes the baseline
  //   WT addr data resp cycles    write answered within this many cycles more, decimal
  //   WS addr data strb resp      write with strobes
  //   WU addr data resp           write with an unaligned address
  //   R addr data mask resp       read, data compared under mask
  //   RW addr wdata old new mask  read and write of one register in the same cycle
  //   RWX addr wdata rdata mask   same-cycle read and write with one expected read value
  //   WSC lo hi offset            write SC + offset (decimal) to a high then a low register
  //   WAIT cycles                 core cycles, decimal
  //   RC hold / RS hold           core or sample reset alone, hold in own cycles, decimal
  //   SAMPLES file                start the front-end model on a sample file
  //   IRQ level                   o_irq must be at this level
  //   MEM aw% w% bdelay           memory backpressure, decimal
  //   ERR burst resp              error response on a burst, decimal
  //   RING name base bytes        ring layout for the record monitor
  //   WAITW beats [cycles]        wait until this many beats of a burst are accepted, decimal
  //   RECS name count             records of a ring collected so far, decimal
  //   WAITRECS name count cycles  wait until a ring holds this many records, failing after cycles, decimal
  //   TRACE on                    traces of the nets between units, 1 all, 2 acquisition only,
  //                               3 tracking only, 4 both, 5 tracking without pairs, 0 off
  //   STUCK band mask value       force ADC bits {i, q} of band 0 or 1
  //   HOLDCORE samples            stop the core clock for this many sample cycles, decimal
  //   WAITF entry cycles          wait until SC reaches the pop of this sample file entry, decimal
  //   SCLK on                     stop (0) or run (1) the sample clock
  //   WAITREG addr data mask cyc  poll a register until it matches under the mask, cycles decimal
  //   STALLRS pre hold post       sample reset with the core clock stopped around it, in sample edges
  //   STALLRC pre hold post       core reset (hold in core cycles) with the sample clock stopped
  //                               around it (pre and post in sample periods), decimal
  //   POPS file                   log every popped sample and reset to a file
  int unsigned write_cycles_base = 0;
  int unsigned write_cycles_max = 0;

  // One script line. A table line carries its key in front, which the
  // caller has already stripped.
  task automatic run_op(string line, int line_no);
    string       op;
    logic [31:0] a;
    logic [31:0] b;
    logic [31:0] c;
    logic [31:0] d;
    logic [31:0] e;
    logic [31:0] rdata;
    logic [ 1:0] rresp;
    logic [ 1:0] bresp;
    string       text;
    longint      started;

    void'($sscanf(line, "%s", op));
      case (op)
        "W": begin
          void'($sscanf(line, "%s %h %h %h", op, a, b, c));
          host.write_expect(a[15:0], b, c[1:0], $sformatf("line %0d", line_no));
        end
        "WT", "WTB": begin
          // Write answered within some cycles more than the baseline, which a
          // WTB write sets
          void'($sscanf(line, "%s %h %h %h %d", op, a, b, c, d));
          started = core_cycles;
          host.write(a[15:0], b, bresp);
          e = 32'(core_cycles - started);
          tb_check(bresp === c[1:0], $sformatf("line %0d: write %h <- %h answered %b, expected %b", line_no, a[15:0],
                                               b, bresp, c[1:0]));
          if (op == "WTB") begin
            write_cycles_base = e;
          end else begin
            tb_check(e <= write_cycles_base + d, $sformatf("line %0d: write %h answered after %0d cycles, %0d more than unheld",
                                                           line_no, a[15:0], e, e - write_cycles_base));
            if (e > write_cycles_max) write_cycles_max = e;
          end
        end
        "WS": begin
          void'($sscanf(line, "%s %h %h %h %h", op, a, b, c, d));
          host.write(a[15:0], b, bresp, c[3:0]);
          tb_check(bresp === d[1:0], $sformatf("line %0d: strobes %h to %h answered %b, expected %b", line_no,
                                               c[3:0], a[15:0], bresp, d[1:0]));
        end
        "WU": begin
          void'($sscanf(line, "%s %h %h %h", op, a, b, c));
          host.write(a[15:0], b, bresp);
          tb_check(bresp === c[1:0], $sformatf("line %0d: unaligned write %h answered %b, expected %b", line_no,
                                               a[15:0], bresp, c[1:0]));
        end
        "R": begin
          void'($sscanf(line, "%s %h %h %h %h", op, a, b, c, d));
          host.read(a[15:0], rdata, rresp);
          tb_check(rresp === d[1:0], $sformatf("line %0d: read %h answered %b, expected %b", line_no, a[15:0],
                                               rresp, d[1:0]));
          if (d[1:0] == RESP_OKAY && rresp === RESP_OKAY) begin
            tb_check((rdata & c) === (b & c), $sformatf("line %0d: read %h = %h, expected %h under mask %h",
                                                        line_no, a[15:0], rdata, b, c));
          end
        end
        "RW": begin
          void'($sscanf(line, "%s %h %h %h %h %h", op, a, b, c, d, e));
          host.read_write(a[15:0], a[15:0], b, rdata, rresp, bresp);
          tb_check(rresp === RESP_OKAY && bresp === RESP_OKAY,
                   $sformatf("line %0d: same-cycle read and write of %h answered %b and %b", line_no, a[15:0],
                             rresp, bresp));
          tb_check((rdata & e) === (c & e) || (rdata & e) === (d & e),
                   $sformatf("line %0d: same-cycle read of %h = %h, neither old %h nor new %h", line_no, a[15:0],
                             rdata, c, d));
        end
        "RWX": begin
          void'($sscanf(line, "%s %h %h %h %h", op, a, b, c, d));
          host.read_write(a[15:0], a[15:0], b, rdata, rresp, bresp);
          tb_check(rresp === RESP_OKAY && bresp === RESP_OKAY,
                   $sformatf("line %0d: same-cycle read and write of %h answered %b and %b", line_no, a[15:0],
                             rresp, bresp));
          tb_check((rdata & d) === (c & d), $sformatf("line %0d: same-cycle read of %h = %h, expected %h under mask %h",
                                                      line_no, a[15:0], rdata, c, d));
        end
        "WSC": begin
          // The live SC plus an offset, so a start can be placed a known distance ahead
          void'($sscanf(line, "%s %h %h %d", op, a, b, c));
          e = 0;
          {d, e} = 64'(u_dut.sc) + 64'(c);
          host.write_expect(b[15:0], d, RESP_OKAY, $sformatf("line %0d", line_no));
          host.write_expect(a[15:0], e, RESP_OKAY, $sformatf("line %0d", line_no));
        end
        "WAIT": begin
          void'($sscanf(line, "%s %d", op, a));
          wait_core(a);
        end
        "RC": begin
          void'($sscanf(line, "%s %d", op, a));
          reset_core(a);
        end
        "RS": begin
          void'($sscanf(line, "%s %d", op, a));
          reset_sample(a);
          @(posedge core_clk);
        end
        "IRQ": begin
          void'($sscanf(line, "%s %d", op, a));
          tb_check(irq === a[0], $sformatf("line %0d: o_irq %b, expected %b", line_no, irq, a[0]));
        end
        "MEM": begin
          void'($sscanf(line, "%s %d %d %d", op, a, b, c));
          u_mem.configure(a, b, c, 17);
        end
        "ERR": begin
          void'($sscanf(line, "%s %d %d", op, a, b));
          u_mem.inject_error(a, b[1:0]);
        end
        "RING": begin
          void'($sscanf(line, "%s %s %h %h", op, text, a, b));
          if (monitor == null) begin
            monitor = new();
            monitor.open_log("records.txt");
          end
          monitor.add_ring(text, a, b);
        end
        "WAITW": begin
          c = 2_000_000;
          void'($sscanf(line, "%s %d %d", op, a, c));
          b = 0;
          while (u_mem.w_beat_count != a) begin
            @(posedge core_clk);
            if (++b > c) begin
              tb_fail($sformatf("line %0d: no burst reached beat %0d", line_no, a));
              break;
            end
          end
        end
        "RECS": begin
          void'($sscanf(line, "%s %s %d", op, text, a));
          b = (monitor != null && monitor.records.exists(text)) ? monitor.records[text].size() : 0;
          tb_check(b == a, $sformatf("line %0d: %0d %s records, expected %0d", line_no, b, text, a));
        end
        "WAITRECS": begin
          void'($sscanf(line, "%s %s %d %d", op, text, a, b));
          c = 0;
          while (monitor == null || !monitor.records.exists(text) || monitor.records[text].size() < a) begin
            @(posedge core_clk);
            if (++c > b) begin
              tb_fail($sformatf("line %0d: %0d %s records not written within %0d cycles", line_no, a, text, b));
              break;
            end
          end
        end
        "TRACE": begin
          void'($sscanf(line, "%s %d", op, a));
          if (a != 0 && !trace && !trace_track) open_traces(a);
          if (a == 0 && (trace || trace_track)) close_traces();
        end
        "STUCK": begin
          void'($sscanf(line, "%s %d %h %h", op, a, b, c));
          if (a == 0) begin
            u_adc.stuck_mask_l1  = b[7:0];
            u_adc.stuck_value_l1 = c[7:0];
          end else begin
            u_adc.stuck_mask_l5  = b[7:0];
            u_adc.stuck_value_l5 = c[7:0];
          end
        end
        "HOLDCORE": begin
          void'($sscanf(line, "%s %d", op, a));
          core_clk_hold = 1;
          repeat (a) @(posedge sample_clk);
          core_clk_hold = 0;
          @(posedge core_clk);
        end
        "SAMPLES": begin
          void'($sscanf(line, "%s %s", op, text));
          u_adc.open(text, 0, 1, "adc_log.txt");
        end
        "WAITF": begin
          void'($sscanf(line, "%s %d %d", op, a, b));
          c = 0;
          while (file_sc < 0 || longint'(u_dut.sc) < file_sc + longint'(a)) begin
            @(posedge core_clk);
            if (++c > b) begin
              tb_fail($sformatf("line %0d: SC did not reach the file entry %0d within %0d cycles", line_no, a, b));
              break;
            end
          end
        end
        "SCLK": begin
          void'($sscanf(line, "%s %d", op, a));
          sample_clk_hold = a == 0;
        end
        "WAITREG": begin
          // Poll a register until it matches under the mask
          void'($sscanf(line, "%s %h %h %h %d", op, a, b, c, d));
          e = 0;
          forever begin
            host.read(a[15:0], rdata, rresp);
            if (rresp === RESP_OKAY && (rdata & c) === (b & c)) break;
            e += 64;
            if (e > d) begin
              tb_fail($sformatf("line %0d: %h = %h, not %h under mask %h within %0d cycles", line_no, a[15:0],
                                rdata, b, c, d));
              break;
            end
            wait_core(60);
          end
        end
        "STALLRS": begin
          void'($sscanf(line, "%s %d %d %d", op, a, b, c));
          reset_sample_stalled(a, b, c);
        end
        "STALLRC": begin
          void'($sscanf(line, "%s %d %d %d", op, a, b, c));
          reset_core_stalled(a, b, c);
        end
        "POPS": begin
          void'($sscanf(line, "%s %s", op, text));
          pop_fd = $fopen(text, "w");
          if (pop_fd == 0) tb_fail($sformatf("line %0d: cannot write %s", line_no, text));
        end
        default: tb_fail($sformatf("line %0d: unknown operation %s", line_no, op));
      endcase
  endtask

  // Host script written by a generator, one operation per line (see run_op).
  //   TAB file cycles             once the first sample file entry has popped, run the lines of a
  //                               table whose first number (decimal) is the SC of that entry
  task automatic run_script(string path);
    int    fd;
    int    table_fd;
    int    line_no;
    string line;
    string op;
    string text;
    longint key;
    longint waited;
    int    skip;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_fail($sformatf("cannot open host script %s", path));
      return;
    end
    line_no = 0;
    while ($fgets(line, fd) != 0) begin
      line_no++;
      if (host.timeouts >= 4) begin
        tb_fail($sformatf("host interface does not answer, script stopped at line %0d", line_no));
        break;
      end
      if (line.len() < 2 || line[0] == "#") continue;
      void'($sscanf(line, "%s", op));
      if (op != "TAB") begin
        run_op(line, line_no);
        continue;
      end
      void'($sscanf(line, "%s %s %d", op, text, waited));
      while (file_sc < 0 && waited > 0) begin
        @(posedge core_clk);
        waited--;
      end
      if (file_sc < 0) begin
        tb_fail($sformatf("line %0d: the sample file never reached the core", line_no));
        continue;
      end
      table_fd = $fopen(text, "r");
      if (table_fd == 0) begin
        tb_fail($sformatf("line %0d: cannot open table %s", line_no, text));
        continue;
      end
      skip = 0;
      while ($fgets(line, table_fd) != 0) begin
        if ($sscanf(line, "%d", key) != 1 || key != file_sc) continue;
        // Drop the key and the blanks after it
        while (skip < line.len() && line[skip] != " ") skip++;
        while (skip < line.len() && line[skip] == " ") skip++;
        run_op(line.substr(skip, line.len() - 1), line_no);
        skip = 0;
        key  = -1;
      end
      $fclose(table_fd);
    end
    $fclose(fd);
    if (write_cycles_max > 0) begin
      $display("timed write responses: %0d cycles unheld, %0d the longest", write_cycles_base, write_cycles_max);
    end
  endtask

  // Generic directed test driven by host.txt
  task automatic test_script();
    string samples;
    if ($value$plusargs("SAMPLES=%s", samples)) u_adc.open(samples, 0, 1, "adc_log.txt");
    reset_all();
    run_script("host.txt");
  endtask

  task automatic run_test(string name);
    case (name)
      "top_smoke": test_smoke();
      "script": test_script();
      default: tb_fail($sformatf("unknown test %s", name));
    endcase
  endtask
