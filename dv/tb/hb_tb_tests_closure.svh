localparam int ERR_OVERLAP = 11;

// DROP CHAINS AND MARKED IDS
// Three lone full-line writes of different relaxed IDs get their MakeUnique
// answered with an error, and each has a younger write of its own ID waiting
// in another line. The responses are released together so the drops spread
// in successive cycles. A strict write placed afterwards on the same port is
// dropped because of the marked IDs, while the other port is unaffected.
class hb_tb_drop_chain_marked_id_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task clear_log_and_marks();
    env.apb.write_ok(REG_DROP_STICKY, 32'h3);
    env.model.clear_sticky(0);
    env.model.clear_sticky(1);
    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);
    env.model.error_clear();
    env.apb.write_ok(REG_IRQ_STATUS, 32'hF);
  endtask

  // The three error responses are made ready in one cycle, so the
  // interconnect model returns them on successive R beats.
  task release_together(bit [31:0] base);
    hb_tb_ace_txn found[$];
    longint target;
    int waited = 0;
    while (found.size() < 3) begin
      @(negedge env.sys.clk);
      found.delete();
      foreach (env.ace.reads[index]) begin
        for (int head = 0; head < 3; head++) begin
          if (env.ace.reads[index].line == line_of(base + 32'(64 * head)) &&
              env.ace.reads[index].beats_sent == 0)
            found.push_back(env.ace.reads[index]);
        end
      end
      waited++;
      if (waited > 2000) tb_fail("the three ownership requests were not all issued");
    end
    target = env.sys.cycle + 4;
    foreach (found[index]) if (found[index].ready_cycle > target) target = found[index].ready_cycle;
    foreach (found[index]) found[index].ready_cycle = target;
  endtask

  task one_round(int round);
    bit [31:0] base;
    bit [31:0] value;
    int port;
    hb_tb_write strict_write;
    int unsigned first_seq;
    port = round % 2;
    base = 32'h2000_1000 + 32'(round * 32'h400);
    first_seq = env.model.next_seq;

    // Heads in lines 0 to 2, dependents in lines 4 to 6 with slow fills
    for (int head = 0; head < 3; head++) begin
      bit [31:0] head_line = base + 32'(64 * head);
      bit [31:0] dependent_line = base + 32'(64 * (head + 4));
      env.ace.inject_error(head_line);
      env.ace.own_delay[line_of(dependent_line)] = 300;
      env.send(port, env.make_burst(port, 4'(head + 1), head_line, 7, 3, BURST_INCR));
      env.send(port, env.make_burst(port, 4'(head + 1), dependent_line + 32'h8, 1, 3, BURST_INCR));
    end
    release_together(base);
    env.send(1 - port, env.make_burst(1 - port, 4'h7, base + 32'h200, 3, 3, BURST_INCR));
    env.wait_responses();

    // Strict write behind the marked IDs, and one on the other port
    env.send(port, env.make_burst(port, 4'h9, 32'h1000_1000 + 32'(round * 32'h100), 3, 3,
                                  BURST_INCR));
    env.send(1 - port, env.make_burst(1 - port, 4'h9, 32'h1000_1800 + 32'(round * 32'h100), 3, 3,
                                      BURST_INCR));
    env.wait_responses();

    for (int index = 0; index < env.model.writes.size(); index++) begin
      hb_tb_write write = env.model.writes[index];
      if (write.seq < first_seq) continue;
      if (write.strict && write.port == port) strict_write = write;
    end
    if (strict_write == null || strict_write.resp != RESP_SLVERR)
      tb_fail("strict write on a port with marked IDs was not dropped");
    env.apb.read_ok(REG_DROP_STICKY, value);
    if (value[1:0] != 2'(1 << port))
      tb_fail($sformatf("DROP_STICKY %02b, expected only port %0d marked", value[1:0], port));
    env.apb.read_ok(REG_ERR_INFO, value);
    if (!value[0] || value[7:4] != 4'(ERR_OWN_RESP))
      tb_fail($sformatf("ERR_INFO %08h, expected the first ownership error", value));
    clear_log_and_marks();
    env.ace.err_lines.delete();
    env.ace.own_delay.delete();
  endtask

  virtual task body();
    if (tb_skip(hb_pkg::NUM_LINES < 32, "needs 6 line buffers at once")) return;
    env.watchdog_limit = 150_000;
    env.setup(8);
    for (int round = 0; round < 6; round++) one_round(round);
    for (int count = 0; count < 16; count++) begin
      env.send(0, random_burst(0, int'(env.rng.range(0, 3)), 8, 4'(env.rng.range(0, 7)), 0));
      env.send(1, random_burst(1, int'(env.rng.range(0, 3)), 8, 4'(env.rng.range(0, 7)), 0));
    end
    finish_clean();
  endtask
endclass

// EVICTION UNDER LINE PRESSURE
// The idle counter is off, so a held line is written back only when the
// free-line count falls under the low-water mark. Placements into held lines
// then meet the eviction picks.
class hb_tb_evict_pressure_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function void partial_write(int port, bit [3:0] id, bit [31:0] line_addr, int slot);
    env.send(port, env.make_burst(port, id, line_addr + 32'(8 * slot), 0, 3, BURST_INCR));
  endfunction

  task set_evict(int low_water, int idle_cycles);
    env.apb.write_ok(REG_EVICT, {10'b0, 6'(low_water), 16'(idle_cycles)});
  endtask

  virtual task body();
    longint write_backs_before;
    env.watchdog_limit = 200_000;
    env.setup(8);

    // LOW WATER
    set_evict(6, 0);
    write_backs_before = env.ace.write_back_total;
    for (int line = 0; line < 40; line++)
      partial_write(line % 2, 4'(line % 8), 32'h1000_2000 + 32'(64 * line), line % 4);
    env.wait_responses(10_000);
    env.cycles(200);
    $display("low water 6: %0d lines held, %0d WriteBacks", env.ace.held_count(),
             env.ace.write_back_total - write_backs_before);
    if (env.ace.held_count() > 32 - 6 + 1)
      tb_fail($sformatf("%0d lines held with a low-water mark of 6", env.ace.held_count()));
    if (env.ace.write_back_total == write_backs_before)
      tb_fail("no WriteBack with the idle counter off and 40 lines written");

    // MERGES INTO LINES BEING PICKED
    for (int low_water = 1; low_water <= 16; low_water *= 2) begin
      set_evict(low_water, 0);
      for (int count = 0; count < 96; count++) begin
        int port = count % 2;
        partial_write(port, 4'(8 + count % 8), 32'h2000_4000 + 32'(64 * env.rng.range(0, 39)),
                      int'(env.rng.range(0, 7)));
      end
      env.wait_responses(10_000);
      $display("low water %0d: %0d lines held", low_water, env.ace.held_count());
    end

    // NO FREE LINE
    // With both reasons off the specification gives no eviction reason, so
    // writes to new lines may wait. The idle counter is turned on again after
    // 3000 cycles to release them.
    set_evict(0, 0);
    for (int line = 0; line < 34; line++)
      partial_write(line % 2, 4'(line % 8), 32'h1000_6000 + 32'(64 * line), line % 4);
    for (int waited = 0; waited < 3000 && env.sb.pending() != 0; waited++) env.cycles(1);
    $display("no reason to evict: %0d bursts waiting, %0d lines held", env.sb.pending(),
             env.ace.held_count());
    set_evict(0, 8);
    env.wait_responses(10_000);

    // LINES COMPLETED WHILE PIECES ARRIVE
    // Both ports write quarters of two lines in turn, so a line becomes
    // whole and closes while further pieces for it are being placed.
    set_evict(4, 0);
    for (int count = 0; count < 160; count++) begin
      int port = count % 2;
      env.send(port, env.make_burst(port, 4'(count % 4), 32'h2000_7000 + 32'(64 * ((count / 4) % 2)) +
                                    32'(16 * (count % 4)), 1, 3, BURST_INCR));
    end
    env.wait_responses(10_000);

    // Random traffic with a high mark
    set_evict(30, 0);
    for (int count = 0; count < 60; count++) begin
      env.send(0, random_burst(0, int'(env.rng.range(0, 3)), 16, 4'(env.rng.range(0, 7)), 0));
      env.send(1, random_burst(1, int'(env.rng.range(0, 3)), 16, 4'(env.rng.range(0, 7)), 0));
    end
    env.wait_responses(10_000);
    set_evict(4, 8);
    finish_clean();
  endtask
endclass

// NO FREE LINE
// Two-beat partial writes fill more lines than the buffer holds, first with
// a low-water mark of 6 and then with both eviction reasons off, followed by
// writes to 48 more lines of another window. Every burst must complete.
class hb_tb_evict_no_free_line_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task fill_lines(bit [31:0] base, int count);
    for (int line = 0; line < count; line++) begin
      int port = line % 2;
      env.send(port, env.make_burst(port, 4'(line % 8), base + 32'(64 * line) + 32'(8 * (line % 4)),
                                    1, 3, BURST_INCR));
    end
    env.wait_responses(10_000);
  endtask

  virtual task body();
    env.watchdog_limit = 100_000;
    env.setup(8);
    env.apb.write_ok(REG_EVICT, {10'b0, 6'd6, 16'd0});
    fill_lines(32'h1000_2000, 40);
    env.cycles(200);
    $display("low water 6: %0d lines held", env.ace.held_count());

    env.apb.write_ok(REG_EVICT, {10'b0, 6'd0, 16'd0});
    fill_lines(32'h1000_4000, 48);
    $display("both reasons off: %0d lines held", env.ace.held_count());
    for (int count = 0; count < 64; count++) begin
      int port = count % 2;
      env.send(port, env.make_burst(port, 4'(8 + count % 8), 32'h2000_4000 + 32'(64 * env.rng.range(
                                    0, 47)) + 32'(8 * env.rng.range(0, 6)), 1, 3, BURST_INCR));
    end
    env.wait_responses(10_000);
    env.apb.write_ok(REG_EVICT, {10'b0, 6'd4, 16'd8});
    finish_clean();
  endtask
endclass

// EVICTION CANCELLED BY A SNOOP
// LIMITS.WRITE is 1 and a slow WriteBack occupies it, so the next line to
// close waits with its WriteBack not yet issued. A CPU store to that line
// must cancel the eviction and be answered as an owned line.
class hb_tb_evict_cancel_test extends hb_tb_snoop_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int unsigned cancel_seen;
    env.watchdog_limit = 400_000;
    setup_cpus(4);
    min_held_snoops = 6;
    cancel_seen = 0;
    env.apb.write_ok(REG_LIMITS, (32'd1 << 16) | (32'd16 << 8) | 32'd32);
    for (int round = 0; round < 8; round++) begin
      bit [31:0] slow_line;
      bit [31:0] line;
      int waited;
      slow_line = line_addr(StrictBase, 2 * round);
      line = line_addr(StrictBase, 2 * round + 1);
      env.ace.write_latency = 300;
      void'(send_tagged(0, 4'h1, slow_line + 32'h8, 1, 3, BURST_INCR, 0));
      waited = 0;
      while (!env.ace.wb_aw_first.exists(line_of(slow_line))) begin
        @(negedge env.sys.clk);
        waited++;
        if (waited > 3000) tb_fail("no WriteBack of the first line");
      end
      void'(send_tagged(1, 4'h2, line + 32'h10, 1, 3, BURST_INCR, round % 2 == 0));
      env.wait_responses();
      wait_cycles(10 + round);
      if (env.ace.wb_aw_first.exists(line_of(line)))
        tb_fail("second WriteBack issued above LIMITS.WRITE");
      if (!env.ace.bridge_holds(line_of(line))) tb_fail("second line not held before the snoop");
      load(round % TB_CPUS, line, CPU_STORE,
           (round % 2 == 0) ? int'(ACSNOOP_READ_UNIQUE) : int'(ACSNOOP_CLEAN_INVALID));
      if (!env.ace.bridge_holds(line_of(line))) cancel_seen++;
      load((round + 1) % TB_CPUS, slow_line, CPU_LOAD_ONCE);
      env.ace.flush_cpus();
    end
    env.ace.write_latency = 20;
    env.apb.write_ok(REG_LIMITS, (32'd32 << 16) | (32'd16 << 8) | 32'd32);
    finish_snoop_test();
    if (cancel_seen != 8)
      tb_fail($sformatf("%0d of 8 snoops took a closing line from the bridge", cancel_seen));
  endtask
endclass

// B ENTRY MONITOR
// Counts the reserved B entries of one port as AW handshakes minus B
// handshakes, and checks AWREADY and the B order against that count.
class hb_tb_b_entry_monitor;
  localparam int Entries = TB_B_ENTRIES;

  int                         port;
  virtual hb_tb_dev_if        vif;
  virtual hb_tb_sys_if        sys;
  bit                  [ 3:0] unanswered   [$];  // AW IDs in acceptance order
  longint                     aw_total;
  longint                     b_total;
  longint                     last_aw_cycle;
  longint                     last_b_cycle;
  int                         stall_cycles;  // AWVALID without AWREADY, current run
  string                      errors       [$];

  function new(int port, virtual hb_tb_dev_if vif, virtual hb_tb_sys_if sys);
    this.port = port;
    this.vif  = vif;
    this.sys  = sys;
  endfunction

  function int reserved();
    return unanswered.size();
  endfunction

  function void note(string reason);
    if (errors.size() < 20) $display("[%0d] ERROR port %0d: %s", sys.cycle, port, reason);
    errors.push_back(reason);
  endfunction

  task run();
    forever begin
      @(posedge sys.clk);
      if (sys.rst_n !== 1'b1) begin
        unanswered.delete();
        stall_cycles = 0;
        continue;
      end

      if (reserved() == Entries && vif.awready !== 1'b0)
        note($sformatf("AWREADY high with all %0d B entries reserved", Entries));
      if (vif.awvalid === 1'b1 && vif.awready !== 1'b1) stall_cycles++;
      else stall_cycles = 0;

      if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
        if (unanswered.size() == 0) note("B with every AW already answered");
        else if (vif.bid !== unanswered[0])
          note($sformatf("B for ID %0h while the oldest unanswered AW has ID %0h", vif.bid,
                         unanswered[0]));
        if (unanswered.size() != 0) void'(unanswered.pop_front());
        b_total++;
        last_b_cycle = sys.cycle;
      end
      if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
        unanswered.push_back(vif.awid);
        aw_total++;
        last_aw_cycle = sys.cycle;
        if (unanswered.size() > Entries)
          note($sformatf("%0d AWs unanswered, more than the %0d B entries", unanswered.size(),
                         Entries));
      end
    end
  endtask
endclass

// B ENTRY TEST BASE
class hb_tb_b_entry_test extends hb_tb_test;
  localparam int StopCycles = 300;  // AWVALID without AWREADY that counts as stopped
  hb_tb_b_entry_monitor monitors[TB_PORTS];

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function void start_monitors();
    for (int port = 0; port < TB_PORTS; port++) begin
      monitors[port] = new(port, env.dev[port].vif, env.sys);
      fork
        monitors[port].run();
      join_none
    end
  endfunction

  function bit aw_all_sent(int port);
    return env.dev[port].aw_queue.size() == 0 && env.dev[port].aw_item == null;
  endfunction

  // Returns once AW of the port has stayed stalled for stop_cycles, and
  // checks that every B entry is reserved at that point and not before.
  task wait_stop(int port, int stop_cycles = StopCycles, int limit = 8000);
    hb_tb_b_entry_monitor monitor = monitors[port];
    int waited = 0;
    while (monitor.stall_cycles < stop_cycles) begin
      @(posedge env.sys.clk);
      waited++;
      if (aw_all_sent(port)) begin
        monitor.note($sformatf("every AW taken with BREADY low, %0d entries reserved, no stop at %0d",
                               monitor.reserved(), hb_tb_b_entry_monitor::Entries));
        return;
      end
      if (waited > limit) tb_fail($sformatf("port %0d AW neither stopped nor done", port));
    end
    if (monitor.reserved() != hb_tb_b_entry_monitor::Entries)
      monitor.note($sformatf("AW stopped with %0d B entries reserved, expected %0d",
                             monitor.reserved(), hb_tb_b_entry_monitor::Entries));
  endtask

  function void check_monitors(string what);
    for (int port = 0; port < TB_PORTS; port++) begin
      if (monitors[port].errors.size() != 0)
        tb_fail($sformatf("%s, port %0d: %s (%0d errors)", what, port, monitors[port].errors[0],
                          monitors[port].errors.size()));
    end
  endfunction
endclass

// B ENTRIES RESERVED AND RACK WITHOUT THE DEVICE
// Port 0 holds BREADY low while its bursts reserve every B entry, the last
// six of them writing a new line whose fill is held back, and two more
// bursts wait at AW. Once AW has stopped and port 1 has had its Bs, the fill
// is released. RACK must follow within the bound although BREADY is still
// low, and ReadOnce snoops must find the written bytes in the line. When
// BREADY rises the Bs of port 0 leave in AW order.
class hb_tb_b_queue_rack_hold_test extends hb_tb_b_entry_test;
  localparam int RackBound = 48;
  localparam int Targets = 6;
  localparam bit [31:0] NoWindow = 32'h9000_0000;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function hb_tb_ace_txn own_request(bit [25:0] line);
    foreach (env.ace.reads[index]) begin
      if (env.ace.reads[index].line == line && !env.ace.reads[index].is_plain_read())
        return env.ace.reads[index];
    end
    return null;
  endfunction

  // The first `settled` writes must be visible, the others may or may not
  // have committed yet. A line the idle counter has already released is read
  // from memory once its WriteBack has its B.
  task check_visible(bit [31:0] line, hb_tb_burst writes[$], int settled, string when);
    hb_tb_snoop snoop;
    bit [7:0] bytes[TB_LINE_BYTES];
    bit [7:0] old_value[TB_LINE_BYTES];
    bit [7:0] new_value[TB_LINE_BYTES];
    bit optional[TB_LINE_BYTES];
    int waited = 0;
    snoop = new(line, ACSNOOP_READ_ONCE);
    env.ace.snoop_queue.push_back(snoop);
    while (!snoop.done) begin
      @(posedge env.sys.clk);
      waited++;
      if (waited > 500) tb_fail($sformatf("ReadOnce snoop %s not answered", when));
    end
    if (snoop.crresp[CR_DATA_TRANSFER]) begin
      snoop.line_bytes(bytes);
    end else if (snoop.ctx == SNOOP_OWNED) begin
      monitors[0].note($sformatf("ReadOnce snoop %s found the line owned and clean (CRRESP %05b)",
                                 when, snoop.crresp));
      return;
    end else begin
      while (env.ace.wb_aw_first.exists(line_of(line))) @(posedge env.sys.clk);
      for (int offset = 0; offset < TB_LINE_BYTES; offset++)
        bytes[offset] = env.ace.read_byte(line + 32'(offset));
    end

    // The line is fresh, so its old bytes are the initial memory contents
    for (int offset = 0; offset < TB_LINE_BYTES; offset++) begin
      old_value[offset] = init_byte(line + 32'(offset));
      new_value[offset] = old_value[offset];
      optional[offset]  = 0;
    end
    foreach (writes[index]) begin
      hb_tb_burst item = writes[index];
      for (int beat = 0; beat <= int'(item.len); beat++) begin
        bit [31:0] first = beat_address(item.addr, item.len, item.size, item.burst, beat);
        for (int lane = 0; lane < TB_AXI_STRB_W; lane++) begin
          int offset;
          if (!item.strb[beat][lane]) continue;
          offset = int'({first[5:3], 3'(lane)});
          new_value[offset] = item.data[beat][8*lane+:8];
          optional[offset]  = index >= settled;
        end
      end
    end

    for (int offset = 0; offset < TB_LINE_BYTES; offset++) begin
      if (bytes[offset] == new_value[offset]) continue;
      if (optional[offset] && bytes[offset] == old_value[offset]) continue;
      monitors[0].note($sformatf("snoop %s: byte %08h is %02h, expected %02h", when,
                                 line + 32'(offset), bytes[offset], new_value[offset]));
      return;
    end
  endtask

  task one_round(int round, int hold_cycles);
    hb_tb_b_entry_monitor monitor = monitors[0];
    hb_tb_burst targets[$];
    hb_tb_ace_txn fill;
    bit [31:0] fillers;
    bit [31:0] line;
    bit [31:0] first_error;
    longint port1_before;
    longint last_beat;
    bit strict;
    int waited;

    strict  = round % 2 == 1;
    fillers = 32'h2000_6000 + 32'(32'h200 * round);
    line    = (strict ? 32'h1000_5000 : 32'h2000_5000) + 32'(64 * round);
    first_error = NoWindow + 32'(128 * round);
    env.ace.own_delay[line_of(line)] = 1_000_000;
    env.dev[0].b_ready_pct = 0;

    // Single-beat fillers with two error bursts among them
    for (int index = 0; index < hb_tb_b_entry_monitor::Entries - Targets; index++) begin
      if (index == 10 || index == 25)
        env.send(0, env.make_burst(0, 4'(index == 10 ? 14 : 15),
                                   first_error + 32'(index == 10 ? 0 : 64), 0, 3, BURST_INCR));
      else
        env.send(0, env.make_burst(0, 4'(index % 8), fillers + 32'(64 * (index / 8) +
                                   8 * (index % 8)), 0, 3, BURST_INCR));
    end

    // Six streams in a new line take the last entries, two bursts wait
    for (int index = 0; index < Targets; index++) begin
      hb_tb_burst item = env.make_burst(0, 4'(8 + index), line + 32'(8 * index), 0, 3, BURST_INCR);
      targets.push_back(item);
      env.send(0, item);
    end
    env.send(0, env.make_burst(0, 4'h0, fillers + 32'h180, 3, 3, BURST_INCR));
    env.send(0, env.make_burst(0, 4'h1, fillers + 32'h1C0, 3, 3, BURST_INCR));
    wait_stop(0);
    fill = own_request(line_of(line));
    if (fill == null) begin
      check_monitors($sformatf("round %0d", round));
      tb_fail($sformatf("round %0d: no ownership request for the new line %08h", round, line));
    end

    // Port 1 is not held by port 0
    port1_before = monitors[1].b_total;
    for (int count = 0; count < 4; count++)
      env.send(1, random_burst(1, 1, 8, 4'(env.rng.range(0, 7)), 0));
    waited = 0;
    while (monitors[1].b_total < port1_before + 4) begin
      @(posedge env.sys.clk);
      waited++;
      if (waited > 3000) begin
        monitors[1].note("port 1 Bs held while port 0 keeps BREADY low");
        break;
      end
    end
    env.cycles(hold_cycles);
    if (env.dev[0].awaiting.size() != 0)
      monitor.note($sformatf("%0d accepted bursts still owed W beats before the fill",
                             env.dev[0].awaiting.size()));

    // Release the fill
    fill.ready_cycle = env.sys.cycle + 1;
    waited = 0;
    while (fill.last_cycle == 0) begin
      @(posedge env.sys.clk);
      waited++;
      if (waited > 500) tb_fail($sformatf("round %0d: fill of %08h not delivered", round, line));
    end
    last_beat = fill.last_cycle;
    while (fill.rack_cycle == 0 && env.sys.cycle < last_beat + longint'(RackBound) + 200)
      env.cycles(1);
    if (fill.rack_cycle == 0) begin
      monitor.note($sformatf("no RACK within %0d cycles of the last R beat with BREADY low",
                             RackBound + 200));

      // Let the round finish, and still check the line once RACK has come
      env.dev[0].b_ready_pct = 100;
      waited = 0;
      while (fill.rack_cycle == 0) begin
        @(posedge env.sys.clk);
        waited++;
        if (waited > 5000) tb_fail($sformatf("round %0d: no RACK after BREADY rose", round));
      end
      check_visible(line, targets, Targets, "after BREADY rose");
    end else begin
      $display("round %0d: RACK %0d cycles after the last fill beat, %0d entries reserved", round,
               fill.rack_cycle - last_beat, monitor.reserved());
      if (fill.rack_cycle - last_beat > longint'(RackBound))
        monitor.note($sformatf("RACK %0d cycles after the last R beat, bound %0d",
                               fill.rack_cycle - last_beat, RackBound));

      // A strict round has only its first write ready at the fill
      check_visible(line, targets, strict ? 1 : Targets, "after RACK");
      env.cycles(100);
      check_visible(line, targets, Targets, "100 cycles after RACK");
    end

    env.dev[0].b_ready_pct = 100;
    env.wait_responses();
    if (monitor.reserved() != 0)
      monitor.note($sformatf("%0d entries still reserved after every B", monitor.reserved()));
    env.expect_error(ERR_DECODE, 0, 4'hE, 1, first_error, 1);
    env.ace.own_delay.delete();
    check_monitors($sformatf("round %0d", round));
  endtask

  virtual task body();
    if (tb_skip(hb_pkg::NUM_TRK < 32 || TB_AXI_IDS < 16,
                "needs 10 writes in the trackers at once and AXI IDs up to 15"))
      return;
    env.watchdog_limit = 200_000;
    env.setup(16);
    start_monitors();
    for (int round = 0; round < 4; round++) one_round(round, 10 + 30 * round);

    for (int count = 0; count < 20; count++) begin
      env.dev[0].b_ready_pct = 30;
      env.send(0, random_burst(0, int'(env.rng.range(0, 3)), 8, 4'(env.rng.range(0, 7)), 0));
      env.send(1, random_burst(1, int'(env.rng.range(0, 3)), 8, 4'(env.rng.range(0, 7)), 0));
    end
    env.wait_responses();
    env.dev[0].b_ready_pct = 100;
    env.drain_and_check();
    check_monitors("random traffic");
    env.expect_no_error();
  endtask
endclass

// ERROR BURSTS FROM EVERY SOURCE
// Each round logs one decode error alone, then fires errors from every
// source. ERR_COUNT must equal the events the reference model and the ACE
// error monitor count, and ERR_INFO must hold the lone first event unless
// OVERFLOW is set. The first round sends the same events one at a time,
// which no record queue can overflow, so it checks the expected count itself.
class hb_tb_err_burst_all_sources_test extends hb_tb_test;
  hb_tb_err_monitor monitor;
  bit [31:0] lost_lines[$];
  bit apply_done;
  bit spaced;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task overlapping_apply();
    hb_tb_window_t overlap;
    bit [31:0] status;
    int polls;
    bit [11:0] offset;
    offset = REG_WIN_SHADOW + 12'(16 * 8);
    overlap = '{20'h20008, 20'h20010, 1, 1, 0, 2'b11};
    env.apb.write_ok(offset, 32'h2000_8000);
    env.apb.write_ok(offset + 4, 32'h2001_0000);
    env.apb.write_ok(offset + 8, env.attr_word(overlap));
    env.apb.write_ok(REG_CTRL, 32'h1);
    env.model.error_event(ERR_OVERLAP);
    polls = 0;
    do begin
      env.apb.read_ok(REG_STATUS, status);
      polls++;
      if (polls > 200) tb_fail("STATUS.APPLY_BUSY stayed high after an overlapping apply");
    end while (status[0]);
    if (!status[1]) tb_fail("overlapping apply not rejected");
    env.apb.write_ok(offset + 8, 32'h0);
    env.apb.write_ok(offset, 32'h0);
    env.apb.write_ok(offset + 4, 32'h0);
    apply_done = 1;
  endtask

  // In the spaced round every event waits for the one before to settle.
  task settle();
    if (spaced) wait_quiet();
  endtask

  task device_errors(int port, bit [31:0] base);
    hb_tb_burst item;
    bit [31:0] page_offset;
    page_offset = {20'b0, base[11:0]};
    env.send(port, env.make_burst(port, 4'h1, 32'h9000_0000 + page_offset, 1, 3, BURST_INCR));
    settle();
    env.send(port, env.make_burst(port, 4'h2, 32'h2000_0000 + page_offset, 1, 3, BURST_FIXED));
    settle();
    env.send(port, env.make_burst(port, 4'h3, 32'h2000_0000 + page_offset, 2, 3, BURST_WRAP));
    settle();
    item = env.make_burst(port, 4'h4, base + 32'h600, 0, 3, BURST_INCR);
    item.last[0] = 0;
    env.send(port, item);
    settle();
    env.send_read(port, env.make_read(port, 4'h1, 32'h9000_0100, 0, 3, BURST_INCR));
    settle();
    env.send_read(port, env.make_read(port, 4'h2, 32'h2000_0100, 0, 3, BURST_FIXED));
    settle();
  endtask

  task interconnect_errors(int port, bit [31:0] base, bit [31:0] nc_base);
    bit [31:0] own_line;
    bit [31:0] wb_line;
    bit [31:0] read_line;
    bit [31:0] rlast_line;
    bit [31:0] nc_line;
    bit [31:0] nc_read_line;
    own_line = base + 32'h40 * 32'(8 + port);
    wb_line = base + 32'h40 * 32'(10 + port);
    read_line = base + 32'h40 * 32'(12 + port);
    rlast_line = base + 32'h40 * 32'(14 + port);
    nc_line = nc_base + 32'h40 * 32'(8 + port);
    nc_read_line = nc_base + 32'h40 * 32'(12 + port);

    // Ownership: a lone full line, so a single response beat
    env.ace.inject_error(own_line);
    env.send(port, env.make_burst(port, 4'(8 + port), own_line, 7, 3, BURST_INCR));
    settle();

    // WriteNoSnoop
    env.ace.inject_error(nc_line);
    env.send(port, env.make_burst(port, 4'(10 + port), nc_line + 32'h8, 1, 3, BURST_INCR));
    settle();

    // WriteBack of a line closed by the idle counter
    env.ace.write_back_errors[line_of(wb_line)] = 1;
    lost_lines.push_back(wb_line);
    env.send(port, env.make_burst(port, 4'h6, wb_line + 32'h10, 1, 3, BURST_INCR));
    settle();

    // ReadOnce and ReadNoSnoop of one beat
    env.ace.inject_error(read_line);
    env.ace.inject_error(nc_read_line);
    env.send_read(port, env.make_read(port, 4'h5, read_line + 32'h8, 0, 3, BURST_INCR));
    settle();
    env.send_read(port, env.make_read(port, 4'h6, nc_read_line + 32'h8, 0, 3, BURST_INCR));
    settle();

    // One-beat read without RLAST
    env.ace.rlast_faults[line_of(rlast_line)] = RLAST_MISSING;
    env.send_read(port, env.make_read(port, 4'h7, rlast_line + 32'h18, 0, 3, BURST_INCR));
    settle();
  endtask

  task wait_quiet(int limit = 20_000);
    int waited = 0;
    int quiet = 0;
    env.wait_responses();
    env.wait_reads();
    while (quiet < 40) begin
      @(posedge env.sys.clk);
      if (env.ace.idle() && env.ace.stray_r_class.size() == 0 && !env.ace.stray_r_active &&
          env.ace.stray_b_class.size() == 0 && !env.ace.stray_b_active && apply_done &&
          env.ace.held_count() == 0)
        quiet++;
      else quiet = 0;
      waited++;
      if (waited > limit) tb_fail("bridge not quiet after the error burst");
    end
  endtask

  task one_round(int round);
    bit [31:0] base;
    bit [31:0] nc_base;
    bit [31:0] first_addr;
    bit [31:0] info;
    bit [31:0] addr;
    bit [31:0] count;
    hb_tb_snoop snoops[2];
    string what;
    base = 32'h2000_1000 + 32'(round * 32'h1000);
    nc_base = 32'h4000_1000 + 32'(round * 32'h1000);
    first_addr = 32'h9000_0040 + 32'(round * 32'h40);
    apply_done = 0;

    // LONE FIRST EVENT
    env.send(0, env.make_burst(0, 4'hE, first_addr, 0, 3, BURST_INCR));
    env.wait_responses();
    env.cycles(30);

    // EVERY SOURCE
    if (spaced) overlapping_apply();
    else
      fork
        overlapping_apply();
      join_none
    for (int port = 0; port < TB_PORTS; port++) begin
      device_errors(port, base + 32'(port * 32'h800));
      interconnect_errors(port, base, nc_base);
    end
    env.ace.stray_r_class.push_back(0);
    settle();
    env.ace.stray_r_class.push_back(1);
    settle();
    env.ace.stray_b_class.push_back(0);
    settle();
    env.ace.stray_b_class.push_back(1);
    settle();
    snoops[0] = new(32'h7F00_1000 + 32'(round * 32'h80), 4'b1111);
    env.ace.snoop_queue.push_back(snoops[0]);
    settle();
    snoops[1] = new(32'h7F00_1040 + 32'(round * 32'h80), 4'b0101);
    env.ace.snoop_queue.push_back(snoops[1]);
    for (int count_index = 0; count_index < 12; count_index++) begin
      int port = count_index % 2;
      env.send(port, random_burst(port, 1, 8, 4'(env.rng.range(0, 3)), 0));
    end
    wait_quiet();
    if (!snoops[0].done || !snoops[1].done) tb_fail("unsupported snoops not answered");
    env.cycles(20);

    // CHECK THE LOG
    env.apb.read_ok(REG_ERR_COUNT, count);
    env.apb.read_ok(REG_ERR_INFO, info);
    env.apb.read_ok(REG_ERR_ADDR, addr);
    what = spaced ? $sformatf("round %0d, events sent alone", round) :
        $sformatf("round %0d, events in a burst", round);
    $display("%s: ERR_COUNT %0d, expected %0d (%s), ERR_INFO %08h, ERR_ADDR %08h", what,
             count[15:0], env.model.err_events, env.model.error_summary(), info, addr);
    if (count[15:0] != 16'(env.model.err_events))
      tb_fail($sformatf("%s: ERR_COUNT %0d, expected %0d (%s)", what, count[15:0],
                        env.model.err_events, env.model.error_summary()));
    if (!info[0]) tb_fail("ERR_INFO.VALID clear after the error burst");
    if (spaced && info[16]) tb_fail("ERR_INFO.OVERFLOW set with every event sent alone");
    if (!info[16]) begin
      if (info[7:4] != 4'(ERR_DECODE) || info[8] != 1'b0 || info[15:12] != 4'hE ||
          addr != first_addr)
        tb_fail($sformatf(
                "ERR_INFO %08h ERR_ADDR %08h with OVERFLOW clear, expected the lone decode error at %08h",
                info, addr, first_addr));
    end else if (env.model.err_code_count[info[7:4]] == 0) begin
      tb_fail($sformatf("ERR_INFO holds code %0d, which no event of this round had", info[7:4]));
    end

    // CLEAR
    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);
    env.model.error_clear();
    env.apb.read_ok(REG_ERR_INFO, info);
    if (info[0] || info[16]) tb_fail($sformatf("ERR_INFO %08h after ERR_CLEAR", info));
    env.apb.read_ok(REG_ERR_COUNT, count);
    if (count[15:0] != 0) tb_fail("ERR_COUNT not cleared by ERR_CLEAR");
    env.apb.write_ok(REG_DROP_STICKY, 32'h3);
    env.model.clear_sticky(0);
    env.model.clear_sticky(1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'hF);
    env.ace.err_lines.delete();
    env.ace.rlast_faults.delete();
  endtask

  // A WriteBack answered SLVERR loses its line, so the writes in it are no
  // longer expected in memory.
  function void forget_lost_lines();
    foreach (lost_lines[index]) begin
      for (int offset = 0; offset < TB_LINE_BYTES; offset++)
        env.model.dont_care[lost_lines[index] + 32'(offset)] = 1;
      foreach (env.model.writes[k]) begin
        if (line_of(env.model.writes[k].addr) == line_of(lost_lines[index]))
          env.model.writes[k].dropped = 1;
      end
    end
  endfunction

  virtual task body();
    if (tb_skip(TB_WINDOWS < 16, "programs window 8")) return;
    env.watchdog_limit = 250_000;
    monitor = new(env.ace.vif, env.sys, env.model);
    env.setup(8);
    env.model.error_clear();
    fork
      monitor.run();
    join_none
    for (int round = 0; round < 4; round++) begin
      spaced = round == 0;
      one_round(round);
    end
    forget_lost_lines();
    if (monitor.events == 0) tb_fail("the ACE error monitor saw no event");
    finish_clean();
  endtask
endclass

function automatic hb_tb_test create_closure_test(string name, hb_tb_env env);
  case (name)
    "drop_chain_marked_id": begin
      hb_tb_drop_chain_marked_id_test test = new(env);
      return test;
    end
    "evict_pressure": begin
      hb_tb_evict_pressure_test test = new(env);
      return test;
    end
    "evict_no_free_line": begin
      hb_tb_evict_no_free_line_test test = new(env);
      return test;
    end
    "evict_cancel": begin
      hb_tb_evict_cancel_test test = new(env);
      return test;
    end
    "b_queue_rack_hold": begin
      hb_tb_b_queue_rack_hold_test test = new(env);
      return test;
    end
    "err_burst_all_sources": begin
      hb_tb_err_burst_all_sources_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
