localparam int ERR_READ_RESP = 7;

// READ TEST BASE
class hb_tb_read_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  // Random read inside one page of a window. Either half of the page may be
  // picked, so reads meet the writes of both ports.
  function hb_tb_read random_read(int port, int window, int unsigned lines, bit [3:0] id);
    hb_tb_rng rng = env.rng;
    bit [31:0] page_base;
    bit [31:0] addr;
    bit [2:0] size;
    bit [1:0] burst;
    bit [7:0] len;
    int unsigned nbytes;
    page_base = {env.windows[window].base_page, 12'b0} + 32'(rng.range(0, 1) * 32'h800);
    size = 3'(rng.range(0, 3));
    if (rng.chance(50)) size = 3;
    nbytes = 1 << size;
    addr   = page_base + 32'(64 * rng.range(0, lines - 1)) + 32'(rng.range(0, 63));
    if (rng.chance(25)) begin
      burst = BURST_WRAP;
      case (rng.range(
          0, 3
      ))
        0: len = 1;
        1: len = 3;
        2: len = 7;
        default: len = 15;
      endcase
      addr = addr & ~32'(nbytes - 1);
    end else begin
      burst = BURST_INCR;
      len   = 8'(rng.range(0, 15));
      if (rng.chance(70)) addr = addr & ~32'(nbytes - 1);
      while ((addr & ~32'(nbytes - 1)) + (int'(len) + 1) * nbytes > page_base + 32'h800 && len > 0)
      len--;
    end
    return env.make_read(port, id, addr, len, size, burst);
  endfunction

  task set_evict(int idle_cycles, int low_water);
    env.apb.write_ok(REG_EVICT, {10'b0, 6'(low_water), 16'(idle_cycles)});
  endtask

  task finish_reads();
    env.wait_reads();
    env.rsb.report();
    finish_clean();
  endtask

  function void expect_resp(hb_tb_read read, bit [1:0] resp);
    foreach (read.resp[beat]) begin
      if (read.resp[beat] != resp)
        tb_fail(
            $sformatf(
            "RRESP %0d on beat %0d, expected %0d: %s", read.resp[beat], beat, resp, read.describe()
            ));
    end
  endfunction

  function hb_tb_read_piece first_piece(hb_tb_read read);
    if (!env.rsb.pieces_of.exists(read.seq)) tb_fail($sformatf("no piece for %s", read.describe()));
    return env.rsb.pieces_of[read.seq][0];
  endfunction
endclass

// READ SMOKE
class hb_tb_read_smoke_test extends hb_tb_read_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_read reads[$];
    env.watchdog_limit = 20_000;
    env.setup();
    reads.push_back(env.make_read(0, 4'h1, 32'h1000_0040, 7, 3, BURST_INCR));
    reads.push_back(env.make_read(1, 4'h2, 32'h2000_0080, 3, 3, BURST_INCR));
    reads.push_back(env.make_read(0, 4'h3, 32'h3000_0100, 1, 3, BURST_INCR));
    foreach (reads[index]) env.send_read(reads[index].port, reads[index]);
    env.wait_reads();
    foreach (reads[index]) expect_resp(reads[index], RESP_OKAY);
    if (env.rsb.ace_plain_reads != 3)
      tb_fail($sformatf("%0d ACE reads for 3 one-line reads", env.rsb.ace_plain_reads));
    finish_reads();
  endtask
endclass

// READS MIXED WITH WRITES
class hb_tb_read_mixed_test extends hb_tb_read_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.watchdog_limit = 400_000;
    env.setup();
    for (int port = 0; port < TB_PORTS; port++) begin
      env.dev[port].r_ready_pct = 60 + 20 * port;
      env.dev[port].ar_gap_pct  = 20;
    end
    env.ace.ar_ready_pct = 85;
    for (int count = 0; count < 60; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        int window = int'(env.rng.range(0, 3));
        bit [3:0] id = 4'(env.rng.range(0, 3));
        if (env.rng.chance(50)) env.send(port, random_burst(port, window, 8, id, 0));
        else env.send_read(port, random_read(port, window, 8, id));
      end
    end
    env.wait_reads(200_000);
    finish_reads();
  endtask
endclass

// READ AFTER WRITE
// Each read is issued right after the B of a write to the same bytes, from
// the same or the other port, often while the line is still held.
class hb_tb_read_after_write_test extends hb_tb_read_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.watchdog_limit = 200_000;
    env.setup(64);
    for (int count = 0; count < 32; count++) begin
      int write_port = count % 2;
      int read_port = (count / 2) % 2;
      int window = count % 3;
      bit [31:0] addr;
      bit [2:0] size;
      bit [7:0] len;
      hb_tb_burst write;
      hb_tb_read read;
      size = (count % 4 == 3) ? 3'(env.rng.range(0, 2)) : 3'd3;
      len = 8'(env.rng.range(0, 9));
      addr = {env.windows[window].base_page, 12'b0} + 32'(64 * env.rng.range(0, 15));
      addr = (addr + 32'(env.rng.range(0, 63))) & ~32'((1 << size) - 1);
      write = env.make_burst(write_port, 4'(count % 4), addr, len, size, BURST_INCR,
                             int'(env.rng.range(0, 1)));
      env.send(write_port, write);
      env.wait_responses();
      read = env.make_read(read_port, 4'(count % 5), addr, len, size, BURST_INCR);
      env.send_read(read_port, read);
      env.wait_read(read);
      expect_resp(read, RESP_OKAY);
      foreach (write.data[beat]) begin
        bit [7:0] lanes = beat_lanes(addr, len, size, BURST_INCR, beat);
        for (int lane = 0; lane < 8; lane++) begin
          if (!(lanes[lane] && write.strb[beat][lane])) continue;
          if (read.data[beat][8*lane+:8] != write.data[beat][8*lane+:8])
            tb_fail($sformatf(
                    "read after B returned %02h for byte lane %0d of beat %0d, written %02h: %s",
                    read.data[beat][8*lane+:8],
                    lane,
                    beat,
                    write.data[beat][8*lane+:8],
                    read.describe()
                    ));
        end
      end
    end
    finish_reads();
  endtask
endclass

// READS OF HELD LINES
// With the idle counter off, partly written lines stay held for combining.
// A read of such a line must close it, have it written back and then see the
// committed bytes.
class hb_tb_read_held_lines_test extends hb_tb_read_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    localparam int Lines = 10;
    longint write_backs_before;
    hb_tb_read reads[$];
    if (tb_skip(hb_pkg::NUM_LINES < 32, "needs 10 held lines")) return;
    env.watchdog_limit = 200_000;
    env.setup();
    set_evict(0, 1);
    for (int line = 0; line < Lines; line++) begin
      bit [31:0] base = ((line % 2 != 0) ? 32'h2000_6000 : 32'h1000_6000) + 32'(64 * line);
      env.send(line % 2, env.make_burst(
               line % 2, 4'(line), base + 32'(8 * (line % 4)), 2, 3, BURST_INCR));
    end
    env.wait_responses();
    env.cycles(50);
    if (env.ace.held_count() < int'(Lines))
      tb_fail(
          $sformatf(
          "only %0d of %0d partly written lines held before the reads", env.ace.held_count(), Lines
          ));

    write_backs_before = env.ace.write_back_total;
    for (int line = 0; line < Lines; line++) begin
      bit [31:0] base = ((line % 2 != 0) ? 32'h2000_6000 : 32'h1000_6000) + 32'(64 * line);
      hb_tb_read read = env.make_read((line / 2) % 2, 4'(line), base, 7, 3, BURST_INCR);
      reads.push_back(read);
      env.send_read(read.port, read);
      // A write placed after the read waits and must complete later.
      if (line % 3 == 0)
        env.send(1 - read.port, env.make_burst(1 - read.port, 4'hF, base + 32'h30, 1, 3, BURST_INCR
                 ));
    end
    env.wait_reads(20_000);
    foreach (reads[index]) expect_resp(reads[index], RESP_OKAY);
    if (env.ace.write_back_total - write_backs_before < longint'(Lines))
      tb_fail($sformatf(
              "%0d WriteBacks for %0d held lines that were read",
              env.ace.write_back_total - write_backs_before,
              Lines
              ));
    env.wait_responses();
    set_evict(8, 4);
    finish_reads();
  endtask
endclass

// READ AGAINST ROTATING MERGES
// Port 1 merges 16-byte strict writes into one line in rotation, so the line
// always holds uncommitted writes, while port 0 reads it.
class hb_tb_read_rotating_merge_test extends hb_tb_read_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    localparam int Bound = 500;
    localparam bit [31:0] Line = 32'h1000_4000;
    longint start;
    int waited;
    hb_tb_read read;
    env.watchdog_limit = 200_000;
    env.setup();
    set_evict(0, 1);
    for (int count = 0; count < 400; count++)
      env.send(1, env.make_burst(1, 4'(count % 4), Line + 32'(16 * (count % 4)), 1, 3, BURST_INCR));

    waited = 0;
    while (env.sb.resp_count[1][RESP_OKAY] < 12) begin
      env.cycles(1);
      waited++;
      if (waited > 20_000) tb_fail("rotating writes did not start");
    end

    read  = env.make_read(0, 4'h2, Line, 7, 3, BURST_INCR);
    start = env.sys.cycle;
    env.send_read(0, read);
    env.wait_read(read, 4 * Bound);
    $display("read against rotating merges completed %0d cycles after it was presented",
             read.last_cycle - start);
    if (read.last_cycle - start > longint'(Bound))
      tb_fail(
          $sformatf(
          "read took %0d cycles against rotating merges, bound %0d", read.last_cycle - start, Bound
          ));
    if (env.dev[1].idle())
      tb_fail("the rotating writes ended before the read completed, so the case was not met");
    expect_resp(read, RESP_OKAY);
    env.wait_responses(100_000);
    set_evict(8, 4);
    finish_reads();
  endtask
endclass

// SAME LINE FROM BOTH PORTS
// No write is pending. Both ports read one line, one cycle apart or in the
// same cycle, and both ReadOnce transactions must be outstanding together.
class hb_tb_read_same_line_both_ports_test extends hb_tb_read_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int worst = 0;
    env.watchdog_limit = 50_000;
    env.setup();
    for (int round = 0; round < 12; round++) begin
      bit [31:0] base = 32'h1000_7000 + 32'(64 * round);
      int delay = (round % 3 == 2) ? 0 : 1;
      hb_tb_read first = env.make_read(0, 4'h1, base, 0, 3, BURST_INCR);
      hb_tb_read second = env.make_read(1, 4'h2, base + 32'h8, 0, 3, BURST_INCR);
      hb_tb_read_piece first_ace;
      hb_tb_read_piece second_ace;
      int first_gain;
      int second_gain;
      if (round % 2 == 1) begin
        first.port  = 1;
        second.port = 0;
      end
      second.ar_delay = delay;
      env.send_read(first.port, first);
      env.send_read(second.port, second);
      env.wait_read(first, 500);
      env.wait_read(second, 500);
      expect_resp(first, RESP_OKAY);
      expect_resp(second, RESP_OKAY);
      first_ace  = first_piece(first);
      second_ace = first_piece(second);
      if (second_ace.ace_ar_cycle >= first_ace.ace_first_r_cycle ||
          first_ace.ace_ar_cycle >= second_ace.ace_first_r_cycle)
        tb_fail($sformatf(
                "reads of one line not outstanding together: ACE AR at %0d and %0d, first R at %0d and %0d",
                first_ace.ace_ar_cycle,
                second_ace.ace_ar_cycle,
                first_ace.ace_first_r_cycle,
                second_ace.ace_first_r_cycle
                ));
      first_gain  = env.rsb.gain_of(first);
      second_gain = env.rsb.gain_of(second);
      $display("same line, second AR %0d cycle(s) later: gains %0d and %0d cycles", delay,
               first_gain, second_gain);
      if (delay == 1) begin
        if (first_gain > 6 || second_gain > 6)
          tb_fail($sformatf(
                  "ReadOnce gain %0d and %0d cycles for one line from both ports, target 6",
                  first_gain,
                  second_gain
                  ));
        if (first_gain > worst) worst = first_gain;
        if (second_gain > worst) worst = second_gain;
      end
    end
    $display("same-line reads from both ports: worst gain %0d cycles", worst);
    finish_reads();
  endtask
endclass

// RREADY HELD LOW
// Port 0 holds RREADY low with reads in flight while its own partial writes
// need ReadUnique fills. The writes must still complete.
class hb_tb_read_rready_low_test extends hb_tb_read_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    longint own_before;
    int waited;
    if (tb_skip(hb_pkg::NUM_RD_SLOTS < 8 || TB_AXI_IDS < 6,
                "holds 6 reads of distinct IDs on port 0, more than its reorder slots"))
      return;
    env.watchdog_limit = 200_000;
    env.setup();
    env.dev[0].r_hold = 1;
    for (int count = 0; count < 6; count++)
      env.send_read(0, env.make_read(0, 4'(count), 32'h1000_8000 + 32'(64 * count), 7, 3, BURST_INCR
                    ));
    waited = 0;
    while (!(env.dev[0].read_idle() && env.dev[0].vif.rvalid === 1'b1)) begin
      env.cycles(1);
      waited++;
      if (waited > 3000) tb_fail("read path not present: no RVALID on port 0 with RREADY low");
    end

    own_before = env.ace.own_total;
    for (int count = 0; count < 24; count++) begin
      bit [31:0] base = 32'h1000_9000 + 32'(64 * (count % 12));
      env.send(0, env.make_burst(0, 4'(count % 4), base + 32'(8 * (count % 5)), 2, 3, BURST_INCR, 1
               ));
      env.send(1, env.make_burst(
               1, 4'(count % 4), 32'h2000_9000 + 32'(64 * (count % 12)), 3, 3, BURST_INCR));
      if (count % 4 == 0) env.send_read(1, random_read(1, 1, 8, 4'(count % 3)));
    end
    env.wait_responses(30_000);
    if (env.ace.own_total == own_before) tb_fail("the writes needed no ownership fill");
    if (env.rsb.open_count[0] == 0)
      tb_fail("port 0 reads completed with RREADY low, so the case was not met");
    if (env.dev[0].vif.rready !== 1'b0) tb_fail("port 0 RREADY not held low");

    env.dev[0].r_hold = 0;
    finish_reads();
  endtask
endclass

// INTERLEAVED READ DATA
// The interconnect returns R out of order and interleaved across IDs, while
// ownership requests run with line indices equal to reorder slots.
class hb_tb_read_interleaved_test extends hb_tb_read_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.watchdog_limit = 300_000;
    env.setup();
    env.ace.read_latency = env.rng.range(10, 40);
    for (int round = 0; round < 8; round++) begin
      for (int count = 0; count < 12; count++) begin
        bit [31:0] base = 32'h1000_A000 + 32'(64 * env.rng.range(0, 31));
        env.send(1, env.make_burst(
                 1, 4'(count % 4), base + 32'(8 * env.rng.range(0, 4)), 2, 3, BURST_INCR, 1));
        if (count % 4 == 1)
          env.send_read(
              0, env.make_read(
              0, 4'(8 + count % 8), 32'h1000_A000 + 32'(64 * env.rng.range(0, 31)), 3, 3, BURST_INCR
              ));
        env.send_read(0, random_read(0, int'(env.rng.range(0, 1)), 16, 4'(env.rng.range(0, 7))));
        if (count % 3 == 0)
          env.send_read(1, random_read(1, int'(env.rng.range(0, 3)), 16, 4'(env.rng.range(0, 7))));
      end
      env.wait_reads();
    end
    env.rsb.report();
    if (env.rsb.interleaved_beats == 0) tb_fail("no ACE R beats were interleaved");
    if (env.rsb.out_of_order == 0) tb_fail("no ACE read was answered out of order");
    if (env.rsb.equal_index_overlaps == 0)
      tb_fail("no ownership request and read with equal indices were outstanding together");
    finish_reads();
  endtask
endclass

// READ ERRORS
class hb_tb_read_errors_test extends hb_tb_read_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task error_read(int port, bit [3:0] id, bit [31:0] addr, bit [7:0] len, bit [2:0] size,
                  bit [1:0] burst, bit [1:0] resp, int code);
    hb_tb_read read = env.make_read(port, fold_id(id), addr, len, size, burst);
    env.send_read(port, read);
    env.wait_read(read, 2000);
    expect_resp(read, resp);
    env.expect_error(code, port, fold_id(id), 1, addr, 1);
  endtask

  virtual task body();
    hb_tb_read slow;
    hb_tb_read fast;
    hb_tb_read split;
    longint plain_before;
    env.watchdog_limit = 100_000;
    env.setup();
    plain_before = env.rsb.ace_plain_reads;

    // DECODE ERRORS
    error_read(0, 4'h1, 32'h0800_0000, 3, 3, BURST_INCR, RESP_DECERR, ERR_DECODE);
    error_read(1, 4'h2, 32'h6000_0040, 0, 3, BURST_INCR, RESP_DECERR, ERR_DECODE);
    error_read(1, 4'h3, 32'h5000_0000, 7, 3, BURST_INCR, RESP_DECERR, ERR_DECODE);
    error_read(0, 4'h4, 32'h5000_0FC0, 15, 3, BURST_INCR, RESP_DECERR, ERR_DECODE);

    // BURST ERRORS
    error_read(0, 4'h5, 32'h1000_0000, 3, 3, BURST_FIXED, RESP_SLVERR, ERR_BURST);
    error_read(1, 4'h6, 32'h1000_0000, 1, 4, BURST_INCR, RESP_SLVERR, ERR_BURST);
    error_read(0, 4'h7, 32'h1000_0000, 2, 3, BURST_WRAP, RESP_SLVERR, ERR_BURST);
    error_read(1, 4'h8, 32'h1000_0004, 3, 3, BURST_WRAP, RESP_SLVERR, ERR_BURST);
    error_read(0, 4'h9, 32'h1000_0000, 0, 3, BURST_RESERVED, RESP_SLVERR, ERR_BURST);
    if (env.rsb.ace_plain_reads != plain_before) tb_fail("an error burst was read on ACE");

    // An error burst answers after the older read of its ID.
    slow = env.make_read(0, fold_id(4'hA), 32'h1000_0800, 15, 3, BURST_INCR);
    fast = env.make_read(0, fold_id(4'hA), 32'h0900_0000, 0, 3, BURST_INCR);
    env.send_read(0, slow);
    env.send_read(0, fast);
    env.wait_read(fast, 2000);
    if (!slow.done || slow.last_cycle >= fast.last_cycle)
      tb_fail("error burst answered before the older read of its ID");
    expect_resp(slow, RESP_OKAY);
    expect_resp(fast, RESP_DECERR);
    env.expect_error(ERR_DECODE, 0, fold_id(4'hA), 1, 32'h0900_0000, 1);

    // INTERCONNECT ERRORS
    env.ace.inject_error(32'h1000_C000);
    env.ace.inject_error(32'h3000_C000);
    env.ace.inject_error(32'h1000_D000);
    error_ace(0, fold_id(4'hB), 32'h1000_C000, 7);
    error_ace(1, fold_id(4'hC), 32'h3000_C010, 3);
    split = env.make_read(1, fold_id(4'hD), 32'h1000_CFC0, 15, 3, BURST_INCR);
    env.send_read(1, split);
    env.wait_read(split, 2000);
    foreach (split.resp[beat]) begin
      bit [1:0] expected = (beat < 8) ? RESP_OKAY : RESP_SLVERR;
      if (split.resp[beat] != expected)
        tb_fail($sformatf(
                "RRESP %0d on beat %0d of a read whose second line failed", split.resp[beat], beat
                ));
    end
    env.expect_error(ERR_READ_RESP, 0, 0, 0, 0, 0);
    env.ace.err_lines.delete();

    // DISABLED PORT
    env.port_enable = 2'b01;
    env.apply_config();
    error_read(1, 4'hE, 32'h1000_0100, 3, 3, BURST_INCR, RESP_SLVERR, ERR_PORT_DISABLED);
    env.port_enable = 2'b11;
    env.apply_config();
    finish_reads();
  endtask

  task error_ace(int port, bit [3:0] id, bit [31:0] addr, bit [7:0] len);
    hb_tb_read read = env.make_read(port, id, addr, len, 3, BURST_INCR);
    env.send_read(port, read);
    env.wait_read(read, 2000);
    expect_resp(read, RESP_SLVERR);
    env.expect_error(ERR_READ_RESP, 0, 0, 0, 0, 0);
  endtask
endclass

// RESET WITH READS IN FLIGHT
class hb_tb_read_reset_test extends hb_tb_read_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_read early;
    longint first_cycle;
    int waited;
    env.watchdog_limit = 200_000;
    env.setup();
    for (int count = 0; count < 30; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        env.send_read(port, random_read(port, int'(env.rng.range(0, 3)), 16, 4'(env.rng.range(0, 3))
                      ));
        env.send(port, random_burst(port, int'(env.rng.range(0, 3)), 16, 4'(env.rng.range(0, 3)), 0
                 ));
      end
    end
    waited = 0;
    while (!(env.rsb.beats_total > 20 && env.rsb.pending() > 2)) begin
      env.cycles(1);
      waited++;
      if (waited > 20_000) tb_fail("never saw reads in flight with R data returned");
    end

    // The AR waits at the port through reset and its release.
    env.assert_reset();
    early = env.make_read(0, fold_id(4'h5), 32'h1000_B000, 3, 3, BURST_INCR);
    env.send_read(0, early);
    repeat (6) @(negedge env.sys.clk);
    env.release_reset();
    first_cycle = env.sys.cycle + 1;
    env.wait_read(early, 200);
    $display("AR accepted %0d cycles after the first ordinary cycle", early.ar_cycle - first_cycle);
    if (early.ar_cycle - first_cycle > 4) tb_fail("AR not accepted soon after reset");
    expect_resp(early, RESP_SLVERR);
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
    env.expect_error(ERR_PORT_DISABLED, 0, fold_id(4'h5), 1, 32'h1000_B000, 1);

    env.setup();
    for (int count = 0; count < 12; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        env.send_read(port, random_read(port, int'(env.rng.range(0, 3)), 16, 4'(env.rng.range(0, 3))
                      ));
        env.send(port, random_burst(port, int'(env.rng.range(0, 3)), 16, 4'(env.rng.range(0, 3)), 0
                 ));
      end
    end
    finish_reads();
  endtask
endclass

// READONCE LATENCY
class hb_tb_read_latency_test extends hb_tb_read_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task measure(int port, bit [31:0] base, int count, ref int worst);
    for (int index = 0; index < count; index++) begin
      hb_tb_read read;
      int gain;
      read = env.make_read(port, 4'(index), base + 32'(64 * index), 8'(index % 4), 3, BURST_INCR);
      env.send_read(port, read);
      env.wait_read(read, 1000);
      expect_resp(read, RESP_OKAY);
      gain = env.rsb.gain_of(read);
      if (gain == -1000) tb_fail($sformatf("no latency sample for %s", read.describe()));
      if (gain > worst) worst = gain;
    end
  endtask

  virtual task body();
    int idle_worst = -1000;
    int busy_worst = -1000;
    int worst;
    int waited;
    env.watchdog_limit = 100_000;
    env.setup();
    measure(0, 32'h1000_E000, 8, idle_worst);
    measure(1, 32'h2000_E000, 8, idle_worst);

    for (int count = 0; count < 160; count++)
      env.send(1, env.make_burst(
               1, 4'(count % 4), 32'h2000_1000 + 32'(64 * (count % 32)), 7, 3, BURST_INCR));
    waited = 0;
    while (env.sb.resp_count[1][RESP_OKAY] < 4) begin
      env.cycles(1);
      waited++;
      if (waited > 10_000) tb_fail("write traffic did not start");
    end
    measure(0, 32'h1000_F000, 12, busy_worst);
    if (env.dev[1].idle()) tb_fail("write traffic ended before the reads were measured");

    worst = (idle_worst > busy_worst) ? idle_worst : busy_worst;
    $display("ReadOnce gain: %0d cycles (idle %0d, with write traffic on the other port %0d)",
             worst, idle_worst, busy_worst);
    if (worst > 6) tb_fail($sformatf("ReadOnce gain %0d cycles, target 6", worst));
    finish_reads();
  endtask
endclass

// Random read over a few lines from base, with beats of 16 bits or wider
// at aligned addresses, so every beat carries whole tagged cells. WRAP
// bursts stay inside one line.
function automatic hb_tb_read tb_cell_read(hb_tb_env env, int port, bit [31:0] base, int lines,
                                           bit [3:0] id, int unsigned ar_delay);
  hb_tb_rng rng = env.dev[port].rng;
  hb_tb_read read;
  bit [2:0] size;
  bit [31:0] addr;
  bit [7:0] len;
  bit [1:0] burst;
  size = 3'(rng.range(1, 3));
  addr = base + 32'(64 * rng.range(0, lines - 1)) + 32'(rng.range(0, 63));
  addr = addr & ~32'((1 << size) - 1);
  if (rng.chance(20)) begin
    burst = BURST_WRAP;
    case (rng.range(
        0, 2
    ))
      0: len = 1;
      1: len = 3;
      default: len = 7;
    endcase
  end else begin
    burst = BURST_INCR;
    len   = 8'(rng.range(0, 15));
    while (addr + (32'(len) + 1) * (1 << size) > base + 32'(64 * lines) && len > 0) len--;
  end
  read = env.make_read(port, id, addr, len, size, burst);
  read.ar_delay = ar_delay;
  return read;
endfunction

// READS AGAINST FOUR CPUS
// Reads carry whole tagged cells, so the CPU scoreboard names the writer of
// every value a device reads, CPU store or device write, and checks it
// against the order of the writers.
class hb_tb_read_snoop_test extends hb_tb_snoop_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task finish_read_snoop_test();
    env.wait_reads(200_000);
    env.rsb.report();
    finish_snoop_test();
    env.ace.check_racks();
    $display("device reads: %0d cells checked, %0d held a CPU store", cpu_sb.read_cells,
             cpu_sb.read_cells_cpu);
    if (cpu_sb.read_cells == 0) tb_fail("no device read cell was checked");
  endtask
endclass

// A CPU stores to a line and a device then reads it, so the read has a
// single allowed value: the ReadOnce must take the dirty CPU copy. The
// line also goes through the bridge between rounds.
class hb_tb_read_cpu_dirty_test extends hb_tb_read_snoop_test;
  localparam int Rounds = 24;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.watchdog_limit = 200_000;
    setup_cpus(8);
    min_held_snoops = 4;
    for (int round = 0; round < Rounds; round++) begin
      bit [31:0] line;
      int cpu;
      int port;
      hb_tb_read read;
      bit [7:0] expected[TB_LINE_BYTES];
      line = line_addr((round % 2 != 0) ? RelaxedBase : StrictBase, 80 + round % 6);
      cpu  = round % TB_CPUS;
      port = (round / 2) % TB_PORTS;

      // Every third round the line is first written by a device, so the
      // store takes it from the bridge by snoop or from memory.
      if (round % 3 == 0) begin
        void'(send_tagged(1 - port, 4'h9, line + 32'(8 * (round % 8)), 0, 3, BURST_INCR, 0));
        env.wait_responses();
      end
      load(cpu, line, (round % 4 == 3) ? CPU_STORE_FULL : CPU_STORE);
      if (round % 4 == 1) load((cpu + 1) % TB_CPUS, line, CPU_LOAD);
      foreach (expected[index]) expected[index] = env.ace.cpus[cpu].data[line_of(line)][index];

      read = env.make_read(port, 4'(round % 4), line, 7, 3, BURST_INCR);
      env.send_read(port, read);
      env.wait_read(read);
      expect_read(read, expected);

      // A device read takes no ownership, so the CPU copy stays dirty.
      if (!env.ace.cpus[cpu].dirty(line_of(line)))
        tb_fail($sformatf("CPU %0d copy of %08h no longer dirty after a device read", cpu, line));
    end
    if (env.ace.read_once_cpu_data < longint'(Rounds))
      tb_fail($sformatf("%0d ReadOnce took dirty CPU data in %0d rounds",
                        env.ace.read_once_cpu_data, Rounds));
    finish_read_snoop_test();
  endtask

  function void expect_read(hb_tb_read read, bit [7:0] expected[TB_LINE_BYTES]);
    foreach (read.data[beat]) begin
      for (int lane = 0; lane < 8; lane++) begin
        bit [31:0] byte_addr = read.beat_addr(beat) + 32'(lane);
        if (read.resp[beat] != RESP_OKAY)
          tb_fail($sformatf("RRESP %0d on beat %0d of %s", read.resp[beat], beat, read.describe()));
        if (read.data[beat][8*lane+:8] != expected[byte_addr[5:0]])
          tb_fail($sformatf(
                  "read byte %08h is %02h, the CPU store left %02h: %s",
                  byte_addr,
                  read.data[beat][8*lane+:8],
                  expected[byte_addr[5:0]],
                  read.describe()
                  ));
      end
    end
  endfunction
endclass

// Both ports read and write the lines the four CPU agents load and store.
class hb_tb_read_snoop_random_test extends hb_tb_read_snoop_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] lines[$];
    env.watchdog_limit = 300_000;
    setup_cpus(8);
    env.ace.pass_dirty_pct = 10;
    env.ace.ar_ready_pct = 85;
    env.ace.cr_ready_pct = 80;
    env.ace.cd_ready_pct = 80;
    env.dev[0].r_ready_pct = 70;
    env.dev[1].r_ready_pct = 90;
    min_held_snoops = 10;
    for (int line = 0; line < 6; line++) begin
      lines.push_back(line_addr(StrictBase, 96 + line));
      lines.push_back(line_addr(RelaxedBase, 96 + line));
    end
    cpus_on(lines);
    for (int count = 0; count < 60; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        hb_tb_rng rng = env.dev[port].rng;
        bit strict = rng.chance(50);
        bit [31:0] base = line_addr(strict ? StrictBase : RelaxedBase, 96);
        if (rng.chance(50)) send_random(port, base, 6, 4'(rng.range(0, 3)), rng.range(0, 40));
        else
          env.send_read(port, tb_cell_read(env, port, base, 6, 4'(rng.range(4, 7)), rng.range(0, 40)));
      end
    end
    finish_read_snoop_test();
    if (env.ace.read_once_cpu_held == 0) tb_fail("no ReadOnce met a line a CPU held");
    if (env.ace.reads_completed_early == 0)
      tb_fail("no ACE read completed ahead of an older one, so RACK order was not exercised");
  endtask
endclass

// READS DURING RECONFIGURATION
// Both ports read and write five regions while applies change windows,
// ordering modes and port enables. Each read must decode with the table in
// force when its AR was accepted, and an affected port takes no AR between
// its stop and the resume.
class hb_tb_read_reconfig_test extends hb_tb_reconfig_random_test;
  localparam int ReadApplies = 8;

  hb_tb_read sent[$];
  bit traffic_on;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function hb_tb_read region_read(int port, bit [31:0] region, bit [3:0] id);
    hb_tb_burst shape;
    hb_tb_read read;
    shape = region_burst(port, region, id);
    read = env.make_read(port, id, shape.addr, shape.len, shape.size, shape.burst);
    read.ar_delay = env.dev[port].rng.range(0, 6);
    return read;
  endfunction

  // Keeps a few reads and writes queued on a port until traffic stops.
  virtual task feed(int port);
    hb_tb_rng rng = env.dev[port].rng;
    while (traffic_on) begin
      bit [3:0] id = 4'(rng.range(0, 7));
      if (env.dev[port].ar_queue.size() < 3) begin
        hb_tb_read read = region_read(port, regions[pick_region(rng)], id);
        sent.push_back(read);
        env.send_read(port, read);
      end
      if (env.dev[port].aw_queue.size() < 2 && rng.chance(60))
        env.send(port, region_burst(port, regions[pick_region(rng)], id));
      env.cycles(int'(rng.range(1, 6)));
    end
  endtask

  function void check_reads_stopped(string what);
    foreach (sent[index]) begin
      hb_tb_read read = sent[index];
      if (!affected_ports[read.port] || read.ar_cycle < 0) continue;
      if (read.ar_cycle > apply_cycle + longint'(StopCycles) &&
          read.ar_cycle < end_cycle - longint'(ResumeSlack))
        tb_fail($sformatf(
                "%s: affected port %0d accepted an AR %0d cycles after the APPLY write, apply ended after %0d (%s)",
                what,
                read.port,
                read.ar_cycle - apply_cycle,
                apply_time,
                read.describe()
                ));
    end
  endfunction

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    bit [1:0] next_enable;
    longint reads_before;
    int busy_applies = 0;
    env.watchdog_limit = 300_000;
    for (int port = 0; port < TB_PORTS; port++) begin
      env.dev[port].aw_gap_pct  = 30;
      env.dev[port].ar_gap_pct  = 20;
      env.dev[port].r_ready_pct = 80;
      env.dev[port].b_ready_pct = 80;
    end
    env.ace.ar_ready_pct = 90;
    env.ace.pass_dirty_pct = 20;
    base_setup(8);
    env.apb.write_ok(REG_DRAIN_TIMEOUT, 32'hFFFF);

    traffic_on = 1;
    fork
      feed(0);
      feed(1);
    join_none
    env.cycles(200);

    for (int round = 0; round < ReadApplies; round++) begin
      string what;
      mutate(next, next_enable);
      next[8] = env.windows[8];
      stage(next, next_enable);
      what = $sformatf("apply %0d under reads", round);
      reads_before = env.rsb.reads_done;
      apply_and_check(APPLY_SWITCHED, what, 20_000);
      check_reads_stopped(what);
      if (env.rsb.reads_done != reads_before) busy_applies++;
      $display("%s: affected ports %02b, %0d cycles, %0d reads completed during it", what,
               affected_ports, apply_time, env.rsb.reads_done - reads_before);
      env.cycles(int'(env.rng.range(20, 150)));
    end
    traffic_on = 0;
    $display("applies under reads: %0d switched, %0d with reads completing, longest %0d cycles",
             ReadApplies, busy_applies, worst_apply);
    if (busy_applies < ReadApplies / 2)
      tb_fail($sformatf("reads completed during only %0d of %0d applies", busy_applies,
                        ReadApplies));

    env.wait_reads(200_000);
    env.rsb.report();
    foreach (sent[index])
    if (sent[index].ar_cycle < 0) tb_fail($sformatf("read never accepted: %s", sent[index].describe()));
    env.drain_and_check(40_000);
    env.ace.check_racks();
    if (env.ace.reads_completed_early == 0)
      tb_fail("no ACE read completed ahead of an older one, so RACK order was not exercised");
  endtask
endclass

// READS AGAINST FOUR CPUS DURING RECONFIGURATION
// The CPU lines stay in the two coherent windows, whose ordering modes are
// flipped, while port enables and the unused windows change too. A port
// may be disabled for a while, so the error log is not expected empty.
class hb_tb_read_snoop_reconfig_test extends hb_tb_read_reconfig_test;
  localparam bit [31:0] StrictLines = 32'h1000_5C00;
  localparam bit [31:0] RelaxedLines = 32'h2000_5C00;
  localparam int Lines = 6;

  hb_tb_cpu_scoreboard cpu_sb;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task feed(int port);
    hb_tb_rng rng = env.dev[port].rng;
    while (traffic_on) begin
      bit [31:0] base = rng.chance(50) ? StrictLines : RelaxedLines;
      if (env.dev[port].ar_queue.size() < 3) begin
        hb_tb_read read = tb_cell_read(env, port, base, Lines, 4'(rng.range(4, 7)), 0);
        sent.push_back(read);
        env.send_read(port, read);
      end
      if (env.dev[port].aw_queue.size() < 2 && rng.chance(60)) begin
        hb_tb_burst item;
        bit [31:0] addr;
        bit [7:0] len;
        addr = base + 32'(64 * rng.range(0, Lines - 1)) + 32'(8 * rng.range(0, 7));
        len  = 8'(rng.range(0, 7));
        while (addr + 32'(8 * int'(len)) >= base + 32'(64 * Lines)) len--;
        item = env.make_burst(port, 4'(rng.range(0, 3)), addr, len, 3, BURST_INCR);
        void'(cpu_sb.tag_burst(item, rng, rng.chance(50)));
        env.send(port, item);
      end
      env.cycles(int'(rng.range(1, 8)));
    end
  endtask

  function void mutate_coherent(ref hb_tb_window_t next[TB_WINDOWS], ref bit [1:0] next_enable);
    next = env.windows;
    next_enable = env.port_enable;
    case (env.rng.range(
        0, 4
    ))
      0: next[0].strict = !next[0].strict;
      1: next[1].strict = !next[1].strict;
      2: begin
        int port = int'(env.rng.range(0, 1));
        next_enable[port] = !next_enable[port];
      end
      3: next[2].enable = !next[2].enable;
      default: next[3].port_mask = 2'(env.rng.range(1, 3));
    endcase
    if (next_enable == 0) next_enable = 2'b11;
  endfunction

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    bit [1:0] next_enable;
    bit [31:0] lines[$];
    longint reads_before;
    int busy_applies = 0;
    int waited = 0;
    int quiet = 0;
    env.watchdog_limit = 300_000;
    cpu_sb = new(env.model, env.sys);
    env.ace.enable_cpus(tb_seed, cpu_sb);
    env.ace.snoop_enable = 1;
    for (int port = 0; port < TB_PORTS; port++) begin
      env.dev[port].r_ready_pct = 80;
      env.dev[port].b_ready_pct = 80;
    end
    env.ace.ar_ready_pct = 90;
    env.ace.pass_dirty_pct = 10;
    base_setup(8);
    env.ace.probe_snoop();
    env.apb.write_ok(REG_DRAIN_TIMEOUT, 32'hFFFF);
    for (int line = 0; line < Lines; line++) begin
      lines.push_back(StrictLines + 32'(64 * line));
      lines.push_back(RelaxedLines + 32'(64 * line));
    end
    foreach (env.ace.cpus[index]) begin
      env.ace.cpus[index].lines  = lines;
      env.ace.cpus[index].active = 1'b1;
    end

    traffic_on = 1;
    fork
      feed(0);
      feed(1);
    join_none
    env.cycles(200);
    for (int round = 0; round < ReadApplies; round++) begin
      string what;
      mutate_coherent(next, next_enable);
      stage(next, next_enable);
      what = $sformatf("apply %0d under reads and CPU traffic", round);
      reads_before = env.rsb.reads_done;
      apply_and_check(APPLY_SWITCHED, what, 20_000);
      check_reads_stopped(what);
      if (env.rsb.reads_done != reads_before) busy_applies++;
      $display("%s: affected ports %02b, %0d cycles, %0d reads completed during it", what,
               affected_ports, apply_time, env.rsb.reads_done - reads_before);
      env.cycles(int'(env.rng.range(20, 150)));
    end
    traffic_on = 0;
    if (busy_applies < ReadApplies / 2)
      tb_fail($sformatf("reads completed during only %0d of %0d applies", busy_applies,
                        ReadApplies));

    // END OF TEST
    env.wait_responses();
    env.wait_reads(200_000);
    env.rsb.report();
    foreach (env.ace.cpus[index]) env.ace.cpus[index].active = 0;
    while (env.ace.cpu_busy != 0) begin
      env.cycles(1);
      waited++;
      if (waited > 20_000) tb_fail("CPU accesses still waiting at the end of the test");
    end
    env.ace.flush_cpus();
    waited = 0;
    while (quiet < 16) begin
      env.cycles(1);
      if (env.ace.held_count() == 0 && env.ace.idle()) quiet++;
      else quiet = 0;
      waited++;
      if (waited > 40_000)
        tb_fail($sformatf("bridge still holds %0d lines after 40000 cycles", env.ace.held_count()));
    end
    if (env.ace.wack_count != env.ace.b_count)
      tb_fail($sformatf("%0d WACK for %0d writes", env.ace.wack_count, env.ace.b_count));
    cpu_sb.check_final(env.ace);
    env.ace.check_racks();
    env.ace.report_snoops();
    $display("device reads: %0d cells checked, %0d held a CPU store", cpu_sb.read_cells,
             cpu_sb.read_cells_cpu);
    if (cpu_sb.read_cells_cpu == 0) tb_fail("no device read found a CPU store");
    if (env.ace.snoops_held == 0) tb_fail("no snoop reached a line the bridge held");
  endtask
endclass

// TEST SELECTION
function automatic hb_tb_test create_read_test(string name, hb_tb_env env);
  hb_tb_read_smoke_test read_smoke;
  hb_tb_read_mixed_test read_mixed;
  hb_tb_read_after_write_test read_after_write;
  hb_tb_read_held_lines_test read_held_lines;
  hb_tb_read_rotating_merge_test read_rotating_merge;
  hb_tb_read_same_line_both_ports_test read_same_line_both_ports;
  hb_tb_read_rready_low_test read_rready_low;
  hb_tb_read_interleaved_test read_interleaved;
  hb_tb_read_errors_test read_errors;
  hb_tb_read_reset_test read_reset;
  hb_tb_read_latency_test read_latency;
  hb_tb_read_cpu_dirty_test read_cpu_dirty;
  hb_tb_read_snoop_random_test read_snoop_random;
  hb_tb_read_reconfig_test read_reconfig;
  hb_tb_read_snoop_reconfig_test read_snoop_reconfig;
  case (name)
    "read_smoke": begin
      read_smoke = new(env);
      return read_smoke;
    end
    "read_mixed": begin
      read_mixed = new(env);
      return read_mixed;
    end
    "read_after_write": begin
      read_after_write = new(env);
      return read_after_write;
    end
    "read_held_lines": begin
      read_held_lines = new(env);
      return read_held_lines;
    end
    "read_rotating_merge": begin
      read_rotating_merge = new(env);
      return read_rotating_merge;
    end
    "read_same_line_both_ports": begin
      read_same_line_both_ports = new(env);
      return read_same_line_both_ports;
    end
    "read_rready_low": begin
      read_rready_low = new(env);
      return read_rready_low;
    end
    "read_interleaved": begin
      read_interleaved = new(env);
      return read_interleaved;
    end
    "read_errors": begin
      read_errors = new(env);
      return read_errors;
    end
    "read_reset": begin
      read_reset = new(env);
      return read_reset;
    end
    "read_latency": begin
      read_latency = new(env);
      return read_latency;
    end
    "read_cpu_dirty": begin
      read_cpu_dirty = new(env);
      return read_cpu_dirty;
    end
    "read_snoop_random": begin
      read_snoop_random = new(env);
      return read_snoop_random;
    end
    "read_reconfig": begin
      read_reconfig = new(env);
      return read_reconfig;
    end
    "read_snoop_reconfig": begin
      read_snoop_reconfig = new(env);
      return read_snoop_reconfig;
    end
    default: return null;
  endcase
endfunction
