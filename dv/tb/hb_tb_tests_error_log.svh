// ERROR ACCOUNTING BASE
// The expected count of every case comes twice from the stimulus: once from
// the ACE error monitor and once from the case itself. Both must agree before
// ERR_COUNT is compared with them.
class hb_tb_error_log_test extends hb_tb_test;
  hb_tb_err_monitor monitor;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task start_monitor();
    monitor = new(env.ace.vif, env.sys, env.model);
    env.model.error_clear();
    fork
      monitor.run();
    join_none
  endtask

  // Every event of a case has the code given here, so ERR_INFO.CODE must
  // hold it whether or not OVERFLOW is set. A second code may be allowed
  // for cases that mix two kinds of event.
  task check_log(string what, int code, int unsigned expected, bit drop, output bit [31:0] info,
                 output bit [31:0] addr, input int other_code = -1);
    bit [31:0] count;
    bit [31:0] status;
    env.cycles(8);
    env.apb.read_ok(REG_ERR_COUNT, count);
    env.apb.read_ok(REG_ERR_INFO, info);
    env.apb.read_ok(REG_ERR_ADDR, addr);
    env.apb.read_ok(REG_IRQ_STATUS, status);
    $display("%s: ERR_COUNT %0d, expected %0d (%s), ERR_INFO %08h, ERR_ADDR %08h, IRQ_STATUS %04b",
             what, count[15:0], expected, env.model.error_summary(), info, addr, status[3:0]);
    if (env.model.err_events != expected)
      tb_fail($sformatf(
              "%s: the ACE error monitor counted %0d events (%s), the stimulus gives %0d",
              what,
              env.model.err_events,
              env.model.error_summary(),
              expected
              ));
    if (count[15:0] != 16'(expected))
      tb_fail($sformatf("%s: ERR_COUNT %0d, expected %0d", what, count[15:0], expected));
    if (!info[0]) tb_fail($sformatf("%s: ERR_INFO.VALID clear", what));
    if (info[7:4] != 4'(code) && (other_code < 0 || info[7:4] != 4'(other_code)))
      tb_fail($sformatf("%s: ERR_INFO.CODE %0d, expected %0d", what, info[7:4], code));
    if (!status[IRQ_ERROR]) tb_fail($sformatf("%s: IRQ_STATUS.ERROR clear", what));
    if (status[IRQ_DROP] != drop)
      tb_fail($sformatf("%s: IRQ_STATUS.DROP %0b, expected %0b", what, status[IRQ_DROP], drop));
    if (status[IRQ_FATAL]) tb_fail($sformatf("%s: IRQ_STATUS.FATAL set", what));
    if (env.sys.irq !== 1'b1) tb_fail($sformatf("%s: irq low with an enabled cause set", what));

    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'hF);
    env.model.error_clear();
    env.apb.read_ok(REG_ERR_COUNT, count);
    if (count[15:0] != 0)
      tb_fail($sformatf("%s: ERR_COUNT %0d after ERR_CLEAR", what, count[15:0]));
  endtask

  task wait_until_quiet(int limit = 5_000);
    int waited = 0;
    int quiet = 0;
    while (quiet < 16) begin
      @(posedge env.sys.clk);
      if (env.ace.idle()) quiet++;
      else quiet = 0;
      waited++;
      if (waited > limit) tb_fail("interconnect model not idle");
    end
  endtask
endclass

// EVICT ANSWERED WITH AN ERROR
// A strict stream writes a head into line X and a younger write into line Y.
// X's ReadUnique fails, both writes are dropped, and Y is left owned and
// clean with nothing to write, so it is released with Evict. That Evict is
// answered SLVERR, which must be logged as one code 6 event with DROP, as a
// WriteBack error is. The first run has Y owned before the drop, the second
// has Y's fill arrive after it.
class hb_tb_err_evict_resp_test extends hb_tb_error_log_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task evict_case(int port, bit [31:0] head_line, bit [31:0] evict_line, bit owned_before_drop);
    longint evicts_before;
    longint evict_errors_before;
    bit [31:0] info;
    bit [31:0] addr;
    int waited;
    string what;
    what = $sformatf("port %0d, line %08h", port, evict_line);
    if (owned_before_drop) what = {what, " owned before the drop"};
    else what = {what, " requested before the drop"};
    evicts_before = env.ace.evict_total;
    evict_errors_before = env.ace.evict_error_total;
    env.ace.inject_error(head_line);
    env.ace.evict_errors[line_of(evict_line)] = 1;
    if (owned_before_drop) env.ace.own_delay[line_of(head_line)] = 120;
    else env.ace.own_delay[line_of(evict_line)] = 120;

    env.send(port, env.make_burst(port, 4'h1, head_line + 32'h10, 1, 3, BURST_INCR));
    env.send(port, env.make_burst(port, 4'h2, evict_line + 32'h8, 1, 3, BURST_INCR));
    env.wait_responses();
    if (env.sb.resp_count[port][RESP_SLVERR] < 2)
      tb_fail($sformatf("%s: the two dropped writes did not both answer SLVERR", what));
    waited = 0;
    while (env.ace.evict_total == evicts_before) begin
      env.cycles(1);
      waited++;
      if (waited > 3_000)
        tb_fail($sformatf("%s: no Evict of the line whose writes were dropped", what));
    end

    // The Evict B is held back, so the ownership error is logged alone first.
    check_log({what, ", ownership error"}, ERR_OWN_RESP, 1, 1, info, addr);
    if (!env.ace.wb_aw_first.exists(line_of(evict_line)))
      tb_fail($sformatf("%s: Evict B came before the ownership error was cleared", what));

    waited = 0;
    while (env.ace.wb_aw_first.exists(
        line_of(evict_line)
    )) begin
      env.cycles(1);
      waited++;
      if (waited > 2_000) tb_fail($sformatf("%s: no B for the Evict", what));
    end
    check_log({what, ", Evict answered SLVERR"}, ERR_WRITE_RESP, 1, 1, info, addr);
    if (!info[16] && line_of(addr) != line_of(evict_line))
      tb_fail($sformatf(
              "%s: ERR_ADDR %08h, expected an address in line %08h", what, addr, evict_line));
    if (env.ace.evict_total != evicts_before + 1 ||
        env.ace.evict_error_total != evict_errors_before + 1)
      tb_fail($sformatf(
              "%s: %0d Evicts and %0d Evict errors, expected one of each",
              what,
              env.ace.evict_total - evicts_before,
              env.ace.evict_error_total - evict_errors_before
              ));
    if (env.ace.write_backs.exists(line_of(evict_line)))
      tb_fail($sformatf("%s: WriteBack of a line with no committed write", what));

    env.apb.write_ok(REG_DROP_STICKY, 32'h1 << port);
    env.model.clear_sticky(port);
    env.ace.err_lines.delete(line_of(head_line));
    env.ace.own_delay.delete();
    wait_until_quiet();
  endtask

  virtual task body();
    env.watchdog_limit = 60_000;
    env.ace.evict_latency = 300;
    env.setup(8);
    start_monitor();
    evict_case(0, 32'h1000_A000, 32'h1000_A040, 1);
    evict_case(1, 32'h1000_A080, 32'h1000_A0C0, 0);

    // Both lines take writes again after the clear.
    env.ace.evict_latency = 4;
    env.send(0, env.make_burst(0, 4'h3, 32'h1000_A040, 7, 3, BURST_INCR));
    env.send(1, env.make_burst(1, 4'h4, 32'h1000_A0C8, 2, 3, BURST_INCR));
    finish_clean();
  endtask
endclass

// PLAIN READ ERRORS AND WRONG RLAST, PER BEAT
// Codes 7 and 8 count one event for every R beat. Each case reads lines
// with every beat answered SLVERR, or with RLAST misplaced, checks RRESP on
// every device beat and ERR_COUNT exactly, then clears the log.
class hb_tb_err_read_per_beat_test extends hb_tb_error_log_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function bit error_line(bit [31:0] addr);
    return env.ace.err_lines.exists(line_of(addr));
  endfunction

  function int unsigned error_beats(hb_tb_read read);
    int unsigned count = 0;
    for (int beat = 0; beat <= int'(read.len); beat++)
    if (error_line(read.beat_addr(beat))) count++;
    return count;
  endfunction

  function void check_resp(hb_tb_read read);
    if (read.resp.size() != int'(read.len) + 1)
      tb_fail($sformatf("%0d beats for %s", read.resp.size(), read.describe()));
    foreach (read.resp[beat]) begin
      bit [1:0] expected = error_line(read.beat_addr(beat)) ? RESP_SLVERR : RESP_OKAY;
      if (read.resp[beat] != expected)
        tb_fail($sformatf(
                "RRESP %0d on beat %0d (address %08h), expected %0d: %s",
                read.resp[beat],
                beat,
                read.beat_addr(
                    beat
                ),
                expected,
                read.describe()
                ));
    end
  endfunction

  // Reads that run together, with their error lines set beforehand
  task error_case(string what, hb_tb_read reads[$]);
    int unsigned expected = 0;
    bit [31:0] info;
    bit [31:0] addr;
    foreach (reads[index]) begin
      expected += error_beats(reads[index]);
      env.send_read(reads[index].port, reads[index]);
    end
    foreach (reads[index]) env.wait_read(reads[index]);
    foreach (reads[index]) check_resp(reads[index]);
    if (expected < 2) tb_fail($sformatf("%s: fewer than two error beats", what));
    check_log(what, ERR_READ_RESP, expected, 0, info, addr);
    env.ace.err_lines.delete();
    wait_until_quiet();
  endtask

  // Every beat whose RLAST disagrees with the ARLEN count is one event: the
  // misplaced RLAST and, when the last beat lacks it, that beat too.
  function int unsigned wrong_rlast_beats(hb_tb_rlast_fault_e fault, int beats);
    case (fault)
      RLAST_EXTRA_FIRST: return (beats > 1) ? 1 : 0;
      RLAST_EARLY: return (beats > 1) ? 2 : 0;
      RLAST_MISSING: return 1;
      default: return 0;
    endcase
  endfunction

  task rlast_case(int port, bit [3:0] id, bit [31:0] line_addr, bit [7:0] len,
                  hb_tb_rlast_fault_e fault, bit with_error);
    hb_tb_read read;
    int unsigned expected;
    int faults_before;
    bit [31:0] info;
    bit [31:0] addr;
    string what;
    what = $sformatf("%s on a %0d-beat read", fault.name(), int'(len) + 1);
    if (with_error) what = {what, " answered SLVERR"};
    faults_before = env.ace.rlast_fault_ids.size();
    env.ace.rlast_faults[line_of(line_addr)] = fault;
    if (with_error) env.ace.inject_error(line_addr);
    read = env.make_read(port, id, line_addr, len, 3, BURST_INCR);
    expected = wrong_rlast_beats(fault, int'(len) + 1) + error_beats(read);
    env.send_read(port, read);
    env.wait_read(read);
    check_resp(read);
    if (env.ace.rlast_fault_ids.size() != faults_before + 1)
      tb_fail($sformatf("%s: no ReadOnce took the RLAST fault", what));
    if (with_error) check_log(what, ERR_RLAST, expected, 0, info, addr, ERR_READ_RESP);
    else check_log(what, ERR_RLAST, expected, 0, info, addr);
    if (!with_error && !info[16] && addr != {26'b0, env.ace.rlast_fault_ids[$]})
      tb_fail($sformatf(
              "%s: ERR_ADDR %08h, expected the ACE ID %02h", what, addr, env.ace.rlast_fault_ids[$]
              ));
    env.ace.err_lines.delete();
    wait_until_quiet();
  endtask

  virtual task body();
    hb_tb_read reads[$];
    env.watchdog_limit = 80_000;
    env.setup();
    start_monitor();

    // ReadOnce of four lines, the middle two failing
    env.ace.inject_error(32'h1000_C040);
    env.ace.inject_error(32'h1000_C080);
    reads = '{env.make_read(0, 4'h1, 32'h1000_C000, 31, 3, BURST_INCR)};
    error_case("ReadOnce of four lines, two failing", reads);

    // Unaligned burst across a line boundary, the second line failing
    env.ace.inject_error(32'h1000_D040);
    reads = '{env.make_read(1, 4'h2, 32'h1000_D030, 9, 3, BURST_INCR)};
    error_case("burst across two lines, the second failing", reads);

    // Narrow ReadNoSnoop burst across two failing lines
    env.ace.inject_error(32'h3000_C000);
    env.ace.inject_error(32'h3000_C040);
    reads = '{env.make_read(0, 4'h3, 32'h3000_C020, 15, 2, BURST_INCR)};
    error_case("narrow ReadNoSnoop across two failing lines", reads);

    // WRAP burst inside one failing line
    env.ace.inject_error(32'h1000_E000);
    reads = '{env.make_read(1, 4'h4, 32'h1000_E028, 7, 3, BURST_WRAP)};
    error_case("WRAP burst in a failing line", reads);

    // Both ports at once, so error beats of two reads interleave on R
    env.ace.inject_error(32'h1000_F000);
    env.ace.inject_error(32'h1000_F040);
    env.ace.inject_error(32'h3000_F040);
    reads = '{
        env.make_read(0, 4'h5, 32'h1000_F000, 15, 3, BURST_INCR),
        env.make_read(1, 4'h6, 32'h3000_F040, 7, 3, BURST_INCR),
        env.make_read(1, 4'h7, 32'h1000_F080, 7, 3, BURST_INCR)
    };
    error_case("reads on both ports together", reads);

    // RLAST on the wrong beat
    rlast_case(0, 4'h8, 32'h1000_B000, 7, RLAST_EARLY, 0);
    rlast_case(1, 4'h9, 32'h1000_B100, 3, RLAST_EXTRA_FIRST, 0);
    rlast_case(0, 4'hA, 32'h3000_B000, 7, RLAST_MISSING, 0);
    rlast_case(1, 4'hB, 32'h1000_B200, 3, RLAST_EARLY, 1);

    env.wait_reads();
    env.rsb.report();
    finish_clean();
  endtask
endclass

// WRAP BURST WITH AN UNALIGNED START
// A WRAP burst whose address is not aligned to its size is a burst error
// (code 2): SLVERR, nothing written, one logged event.
class hb_tb_err_wrap_unaligned_test extends hb_tb_error_log_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task one_case(int port, bit [3:0] id, bit [31:0] addr, bit [7:0] len, bit [2:0] size);
    hb_tb_burst item;
    longint own_before;
    longint nc_before;
    bit [31:0] info;
    bit [31:0] value;
    string what;
    what = $sformatf("WRAP port %0d addr %08h len %0d size %0d", port, addr, len, size);
    id = fold_id(id);
    own_before = env.ace.own_total;
    nc_before = env.ace.write_no_snoop_total;
    item = env.make_burst(port, id, addr, len, size, BURST_WRAP);
    env.send(port, item);
    env.wait_responses();
    check_log(what, ERR_BURST, 1, 0, info, value);
    if (info[8] != 1'(port) || info[15:12] != id || value != addr)
      tb_fail($sformatf(
              "%s: ERR_INFO %08h ERR_ADDR %08h, expected port %0d ID %0h at %08h",
              what,
              info,
              value,
              port,
              id,
              addr
              ));
    if (env.ace.own_total != own_before || env.ace.write_no_snoop_total != nc_before)
      tb_fail({what, ": the error burst reached the ACE port"});
    for (int offset = 0; offset < TB_LINE_BYTES; offset++) begin
      bit [31:0] byte_addr = (addr & ~32'h3F) + 32'(offset);
      if (env.ace.read_byte(byte_addr) != init_byte(byte_addr))
        tb_fail($sformatf("%s: memory byte %08h changed", what, byte_addr));
    end
  endtask

  virtual task body();
    int unsigned slverr_before[TB_PORTS];
    env.watchdog_limit = 40_000;
    env.setup();
    start_monitor();
    for (int port = 0; port < TB_PORTS; port++)
      slverr_before[port] = env.sb.resp_count[port][RESP_SLVERR];

    // Coherent and non-coherent windows on each port
    one_case(0, 4'h1, 32'h1000_7004, 3, 3);
    one_case(0, 4'h2, 32'h3000_7042, 7, 2);
    one_case(1, 4'h3, 32'h2000_7081, 1, 1);
    one_case(1, 4'h4, 32'h4000_70CC, 15, 3);
    for (int port = 0; port < TB_PORTS; port++) begin
      if (env.sb.resp_count[port][RESP_SLVERR] != slverr_before[port] + 2)
        tb_fail($sformatf(
                "port %0d answered %0d SLVERR for two error bursts",
                port,
                env.sb.resp_count[port][RESP_SLVERR] - slverr_before[port]
                ));
    end

    // The same bursts aligned are written as usual.
    env.send(0, env.make_burst(0, 4'h1, 32'h1000_7000, 3, 3, BURST_WRAP));
    env.send(0, env.make_burst(0, 4'h2, 32'h3000_7040, 7, 2, BURST_WRAP));
    env.send(1, env.make_burst(1, 4'h3, 32'h2000_7080, 1, 1, BURST_WRAP));
    env.send(1, env.make_burst(1, fold_id(4'h4), 32'h4000_70C8, 15, 3, BURST_WRAP));
    finish_clean();
  endtask
endclass

// AWREADY WAITS FOR WVALID
// The interconnect model holds AWREADY until the first W beat of each
// WriteBack and WriteNoSnoop is valid, as an ACE slave may. Every write must
// still reach memory exactly once with its data. WriteBacks come from whole
// lines and from partial lines closed by the idle counter, WriteNoSnoops
// from the two non-coherent windows.
class hb_tb_ace_awready_waits_wvalid_test extends hb_tb_test;
  localparam int Lines = 6;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int unsigned nc_bursts;
    longint nc_before;
    longint write_backs_before;
    env.watchdog_limit = 60_000;
    env.ace.aw_waits_for_w = 1;
    env.ace.w_ready_pct = 70;
    env.setup(8);
    nc_before = env.ace.write_no_snoop_total;
    write_backs_before = env.ace.write_back_total;
    nc_bursts = 0;
    for (int line = 0; line < Lines; line++) begin
      bit [31:0] offset = 32'(64 * line);
      env.send(0, env.make_burst(0, 4'(line % 4), 32'h1000_3000 + offset, 7, 3, BURST_INCR));
      env.send(1, env.make_burst(1, 4'(line % 4), 32'h2000_3008 + offset, 2, 3, BURST_INCR, 1));
      env.send(0, env.make_burst(0, 4'h4, 32'h3000_3000 + offset, 7, 3, BURST_INCR, 1));
      env.send(1, env.make_burst(1, 4'(line % 2), 32'h4000_3010 + offset, 3, 3, BURST_INCR));
      nc_bursts += 2;
    end
    finish_clean();

    // Each line was written by one burst, so one line transaction each.
    for (int line = 0; line < Lines; line++) begin
      bit [25:0] full_line = line_of(32'h1000_3000 + 32'(64 * line));
      bit [25:0] partial_line = line_of(32'h2000_3000 + 32'(64 * line));
      if (!env.ace.write_backs.exists(full_line) || env.ace.write_backs[full_line] != 1)
        tb_fail($sformatf("line %08h: expected one WriteBack", {full_line, 6'b0}));
      if (!env.ace.write_backs.exists(partial_line) || env.ace.write_backs[partial_line] != 1)
        tb_fail($sformatf("line %08h: expected one WriteBack", {partial_line, 6'b0}));
    end
    if (env.ace.write_back_total - write_backs_before != 2 * Lines)
      tb_fail(
          $sformatf(
          "%0d WriteBacks, expected %0d", env.ace.write_back_total - write_backs_before, 2 * Lines
          ));
    if (env.ace.write_no_snoop_total - nc_before != longint'(nc_bursts))
      tb_fail($sformatf(
              "%0d WriteNoSnoops for %0d single-line non-coherent bursts",
              env.ace.write_no_snoop_total - nc_before,
              nc_bursts
              ));
  endtask
endclass

function automatic hb_tb_test create_error_log_test(string name, hb_tb_env env);
  case (name)
    "err_evict_resp": begin
      hb_tb_err_evict_resp_test test = new(env);
      return test;
    end
    "err_read_per_beat": begin
      hb_tb_err_read_per_beat_test test = new(env);
      return test;
    end
    "err_wrap_unaligned": begin
      hb_tb_err_wrap_unaligned_test test = new(env);
      return test;
    end
    "ace_awready_waits_wvalid": begin
      hb_tb_ace_awready_waits_wvalid_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
