// RACK BOUND MONITOR
// Follows every read on the ACE port from its AR to its RACK, from the port
// signals alone. RACK carries no ID and acknowledges reads in the order of
// their last R beats. A RACK in the cycle of a last beat belongs to an
// earlier read, so RACK is taken before R within a cycle.
class hb_tb_rack_wait;
  bit            ownership;
  bit     [31:0] addr;
  longint        last_cycle;
  longint        ac_mark;  // AC handshakes up to the last beat
  bit            flagged;
endclass

class hb_tb_rack_monitor;
  virtual hb_tb_ace_if         vif;
  virtual hb_tb_sys_if         sys;
  int                          bound;
  int                          beats_owed      [bit [5:0]][$];
  bit                          ownership       [bit [5:0]][$];
  bit                  [31:0]  address         [bit [5:0]][$];
  hb_tb_rack_wait              completed       [$];
  longint                      ac_handshakes;
  longint                      checked;
  longint                      snooped;
  longint                      wait_max;
  longint                      wait_max_snooped;
  int                          violations;
  string                       first_violation;

  function new(virtual hb_tb_ace_if vif, virtual hb_tb_sys_if sys, int bound);
    this.vif   = vif;
    this.sys   = sys;
    this.bound = bound;
  endfunction

  function void flush();
    beats_owed.delete();
    ownership.delete();
    address.delete();
    completed.delete();
  endfunction

  function void violation(string reason);
    violations++;
    if (first_violation == "") first_violation = reason;
    if (violations <= 10) $display("[%0d] RACK check: %s", sys.cycle, reason);
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      if (sys.rst_n !== 1'b1) flush();
      else sample();
    end
  endtask

  function void sample();
    if (vif.rack === 1'b1) acknowledge();
    if (vif.acvalid === 1'b1 && vif.acready === 1'b1) ac_handshakes++;
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1) r_beat(vif.rid);
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      bit own = !vif.arid[ACE_CLASS_BIT];
      beats_owed[vif.arid].push_back(
          (own && vif.arsnoop == ARSNOOP_MAKE_UNIQUE) ? 1 : int'(vif.arlen) + 1);
      ownership[vif.arid].push_back(own);
      address[vif.arid].push_back(vif.araddr);
    end
    watch_overdue();
  endfunction

  // An R beat whose ID has nothing outstanding gets no RACK
  function void r_beat(bit [5:0] id);
    hb_tb_rack_wait done;
    if (!beats_owed.exists(id) || beats_owed[id].size() == 0) return;
    beats_owed[id][0]--;
    if (beats_owed[id][0] != 0) return;
    done = new();
    done.ownership = ownership[id][0];
    done.addr = address[id][0];
    done.last_cycle = sys.cycle;
    done.ac_mark = ac_handshakes;
    void'(beats_owed[id].pop_front());
    void'(ownership[id].pop_front());
    void'(address[id].pop_front());
    completed.push_back(done);
  endfunction

  function void acknowledge();
    hb_tb_rack_wait done;
    longint waited;
    if (completed.size() == 0) begin
      violation("RACK with no completed read waiting for it");
      return;
    end
    done = completed.pop_front();
    if (!done.ownership) return;
    waited = sys.cycle - done.last_cycle;
    if (ac_handshakes != done.ac_mark) begin
      snooped++;
      if (waited > wait_max_snooped) wait_max_snooped = waited;
      return;
    end
    checked++;
    if (waited > wait_max) wait_max = waited;
    if (waited > longint'(bound) && !done.flagged)
      violation($sformatf("ownership request of %08h acknowledged %0d cycles after its last R beat",
                          done.addr, waited));
  endfunction

  // A RACK that is already late is reported at once, so a hang shows up
  // as a bound violation rather than as a watchdog expiry.
  function void watch_overdue();
    foreach (completed[index]) begin
      hb_tb_rack_wait done = completed[index];
      if (!done.ownership || done.flagged || ac_handshakes != done.ac_mark) continue;
      if (sys.cycle - done.last_cycle <= longint'(bound)) continue;
      done.flagged = 1;
      violation($sformatf(
                "ownership request of %08h still without RACK %0d cycles after its last R beat (cycle %0d)",
                done.addr, sys.cycle - done.last_cycle, done.last_cycle));
    end
  endfunction

  function int waiting();
    return completed.size();
  endfunction

  function void report();
    $display(
        "RACK bound: %0d ownership requests checked against %0d cycles, longest %0d; %0d with a snoop in between, longest %0d",
        checked, bound, wait_max, snooped, wait_max_snooped);
  endfunction
endclass

// DEVICE B ISOLATION
// Device 0 holds BREADY low for StallCycles while its writes target the
// lines the four CPU agents load and store. Port 1 streams whole lines at
// full rate into lines of its own and reads CPU and general lines. The
// bridge must keep committing, acknowledging and answering snoops, so
// nothing but port 0's AW may stop, and that only once every B entry of the
// port is reserved. The reset variant asserts reset at the end of the stall
// with BREADY still low.
class hb_tb_bready_low_test extends hb_tb_system_random_test;
  localparam int StallCycles = 5000;
  localparam int RampCycles = 600;  // port 1 reaches its rate before the measurement
  localparam int PortZeroBursts = 64;
  localparam int PortOneBursts = 900;
  localparam real PortOneTarget = 0.9 * 8.0;  // bytes per cycle, 90% of 640 MB/s at 80 MHz
  // Last R beat of a ReadUnique or MakeUnique to its RACK, with no AC
  // handshake in between (RACK_BOUND).
  localparam int RackBound = 48;
  // A CPU access, a device read or a refused AW below the B entry count may
  // wait for a few ownership requests, snoops and WriteBacks of its line in
  // turn, each well under 200 cycles with this interconnect model.
  localparam int CpuAccessBound = 1000;
  localparam int ReadBound = 1000;
  localparam int AwRefusalBound = 1000;
  localparam int BEntries = TB_B_ENTRIES;
  localparam bit [31:0] ResetCpuArea = 32'h0400;
  localparam bit [31:0] StreamArea = 32'h4000;

  bit                  reset_in_stall;
  hb_tb_rack_monitor   rack_mon;
  bit                  watching;

  // PORT 0 B ENTRIES
  int                  reserved;
  int                  reserved_max;
  int                  refusal_run;
  int                  refusal_run_max;
  longint              full_cycles;

  // PORT 1
  int                  stream_count;
  hb_tb_read           port_one_reads[$];
  longint              port_one_sent [$];
  int                  reads_done_in_stall;
  bit                  cpu_flagged   [TB_CPUS];
  bit                  read_flagged;
  int                  rack_reported;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  // STIMULUS
  // Port 1 alternates between windows 0 and 1 so its lines never repeat.
  function hb_tb_burst stream_burst();
    bit [31:0] addr;
    hb_tb_burst item;
    addr = area_of(stream_count % 2, StreamArea) + 32'(64 * (stream_count / 2));
    stream_count++;
    item = env.make_burst(1, 4'h9, addr, 7, 3, BURST_INCR);
    void'(cpu_sb.tag_burst(item, env.dev[1].rng, 0));
    return item;
  endfunction

  function hb_tb_read general_read();
    hb_tb_rng rng = env.dev[1].read_rng;
    bit [31:0] addr;
    addr = area_of(int'(rng.range(0, 1)), GeneralArea) + 32'(64 * rng.range(0, GeneralLines - 1));
    return env.make_read(1, 4'(rng.range(8, 11)), addr, 7, 3, BURST_INCR);
  endfunction

  task read_port_one();
    while (watching) begin
      hb_tb_read read;
      env.cycles(int'(env.dev[1].read_rng.range(30, 90)));
      if (!watching) break;
      read = env.dev[1].read_rng.chance(50) ? cpu_line_read(1) : general_read();
      read.ar_delay = 0;
      env.send_read(1, read);
      port_one_reads.push_back(read);
      port_one_sent.push_back(env.sys.cycle);
    end
  endtask

  // MONITORS
  task watch_b_entries();
    forever begin
      bit aw_fire;
      bit b_fire;
      @(posedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) begin
        reserved = 0;
        refusal_run = 0;
        continue;
      end
      aw_fire = env.dev[0].vif.awvalid === 1'b1 && env.dev[0].vif.awready === 1'b1;
      b_fire  = env.dev[0].vif.bvalid === 1'b1 && env.dev[0].vif.bready === 1'b1;
      if (aw_fire && reserved >= BEntries)
        defer_fail($sformatf("port 0 accepted an AW with %0d B entries reserved", reserved));
      if (reserved >= BEntries) begin
        full_cycles++;
        if (env.dev[0].vif.awready === 1'b1)
          defer_fail($sformatf("port 0 AWREADY high with all %0d B entries reserved", BEntries));
      end
      if (watching && reserved < BEntries && env.dev[0].vif.awvalid === 1'b1 && !aw_fire) begin
        refusal_run++;
        if (refusal_run > refusal_run_max) refusal_run_max = refusal_run;
      end else refusal_run = 0;
      reserved = reserved + int'(aw_fire) - int'(b_fire);
      if (reserved > reserved_max) reserved_max = reserved;
    end
  endtask

  // Bound checks of the stall, once a cycle
  task watch_stall();
    while (watching) begin
      @(posedge env.sys.clk);
      foreach (env.ace.cpus[index]) begin
        hb_tb_cpu_agent cpu = env.ace.cpus[index];
        if (cpu_flagged[index] || cpu.op_age() <= longint'(CpuAccessBound)) continue;
        cpu_flagged[index] = 1;
        defer_fail($sformatf("CPU %0d access to line %08h waiting %0d cycles (since cycle %0d)",
                             index, {cpu.op_line, 6'b0}, cpu.op_age(), cpu.op_start));
      end
      foreach (port_one_reads[index]) begin
        if (read_flagged || port_one_reads[index].done) continue;
        if (env.sys.cycle - port_one_sent[index] <= longint'(ReadBound)) continue;
        read_flagged = 1;
        defer_fail($sformatf("port 1 read without its last beat %0d cycles after it was sent: %s",
                             ReadBound, port_one_reads[index].describe()));
      end
      if (refusal_run == AwRefusalBound)
        defer_fail($sformatf(
                   "port 0 refused AWs for %0d cycles with %0d of %0d B entries reserved",
                   AwRefusalBound, reserved, BEntries));
      if (rack_mon.violations != 0 && rack_reported == 0) begin
        rack_reported = 1;
        defer_fail(rack_mon.first_violation);
      end
    end
  endtask

  // B ORDER
  // Every port answers its bursts in AW order, whatever their IDs.
  function void check_b_order(string what);
    for (int port = 0; port < TB_PORTS; port++) begin
      hb_tb_write open;
      longint last_b;
      open   = null;
      last_b = -1;
      foreach (env.model.writes[index]) begin
        hb_tb_write write = env.model.writes[index];
        if (write.port != port) continue;
        if (write.b_cycle < 0) begin
          if (open == null) open = write;
          continue;
        end
        if (open != null)
          tb_fail($sformatf("%s: B of %s at cycle %0d while older %s has none", what,
                            write.describe(), write.b_cycle, open.describe()));
        if (write.b_cycle <= last_b)
          tb_fail($sformatf("%s: B of %s at cycle %0d, not after the B of the burst before it",
                            what, write.describe(), write.b_cycle));
        last_b = write.b_cycle;
      end
    end
  endfunction

  // SETUP
  task start_cpus(bit [31:0] area);
    bit [31:0] lines[$];
    for (int window = 0; window < 2; window++) begin
      for (int line = 0; line < CpuLines; line++) begin
        bit [31:0] addr = area_of(window, area) + 32'(64 * line);
        lines.push_back(addr);
        cpu_line[line_of(addr)] = 1;
      end
    end
    foreach (env.ace.cpus[index]) begin
      env.ace.cpus[index].lines = lines;
      env.ace.cpus[index].gap_max = 20;
      env.ace.cpus[index].active = 1'b1;
    end
  endtask

  task stop_cpus(int limit);
    int waited = 0;
    foreach (env.ace.cpus[index]) env.ace.cpus[index].active = 0;
    while (env.ace.cpu_busy != 0) begin
      env.cycles(1);
      waited++;
      if (waited > limit) tb_fail($sformatf("CPU accesses still open %0d cycles after the stop", limit));
    end
  endtask

  task full_rate();
    for (int port = 0; port < TB_PORTS; port++) begin
      env.dev[port].aw_gap_pct  = 0;
      env.dev[port].w_gap_pct   = 0;
      env.dev[port].b_ready_pct = 100;
      env.dev[port].ar_gap_pct  = 0;
      env.dev[port].r_ready_pct = 100;
    end
  endtask

  // STALL
  task stall();
    longint measure_cycle;
    longint measure_bytes;
    real rate;

    env.dev[0].b_hold = 1;
    for (int count = 0; count < PortZeroBursts; count++) begin
      hb_tb_burst item = area_burst(0, area_of(count % 2, CpuArea), CpuLines, 0);
      item.aw_delay = 0;
      env.send(0, item);
    end
    for (int count = 0; count < PortOneBursts; count++) env.send(1, stream_burst());

    watching = 1;
    fork
      watch_stall();
      read_port_one();
    join_none
    env.cycles(RampCycles);
    measure_cycle = env.sys.cycle;
    measure_bytes = env.dev[1].w_bytes;
    env.cycles(StallCycles - RampCycles);

    rate = real'(env.dev[1].w_bytes - measure_bytes) / real'(env.sys.cycle - measure_cycle);
    foreach (port_one_reads[index]) if (port_one_reads[index].done) reads_done_in_stall++;
    $display(
        "port 1 write throughput with BREADY low on port 0: %.2f bytes per cycle over %0d cycles (%.1f%% of its 640 MB/s share), %0d of %0d reads done",
        rate, env.sys.cycle - measure_cycle, rate / 8.0 * 100.0, reads_done_in_stall,
        port_one_reads.size());
    $display(
        "port 0 B entries: most reserved %0d of %0d, %0d cycles with all reserved, longest AW refusal below that %0d cycles",
        reserved_max, BEntries, full_cycles, refusal_run_max);
    if (env.dev[1].aw_queue.size() == 0)
      tb_fail("port 1 ran out of traffic before the end of the stall");
    if (rate < PortOneTarget)
      defer_fail($sformatf("port 1 wrote %.2f bytes per cycle while port 0 held BREADY low, target %.2f",
                           rate, PortOneTarget));
    if (reads_done_in_stall == 0) defer_fail("no port 1 read completed while port 0 held BREADY low");
    if (reserved_max != BEntries)
      defer_fail($sformatf("port 0 reserved at most %0d B entries during the stall, expected %0d",
                           reserved_max, BEntries));
    if (reserved != BEntries)
      defer_fail($sformatf("port 0 has %0d B entries reserved at the end of the stall, expected %0d",
                           reserved, BEntries));
    check_cpu_ages();
    watching = 0;
  endtask

  function void check_cpu_ages();
    foreach (env.ace.cpus[index]) begin
      hb_tb_cpu_agent cpu = env.ace.cpus[index];
      $display("CPU %0d: %0d accesses, longest %0d cycles, current %0d", index, cpu.ops,
               cpu.op_wait_max, cpu.op_age());
      if (cpu.ops == 0) defer_fail($sformatf("CPU %0d made no access", index));
    end
  endfunction

  task finish_traffic(string what);
    stop_cpus(20_000);
    env.wait_responses(50_000);
    env.wait_reads();
    check_b_order(what);
    drain_all();
    if (rack_mon.violations != 0 && rack_reported == 0) defer_fail(rack_mon.first_violation);
    if (rack_mon.checked == 0) defer_fail("no ownership request was checked against the RACK bound");
    if (rack_mon.waiting() != 0)
      tb_fail($sformatf("%0d reads without RACK at the end", rack_mon.waiting()));
    cpu_sb.check_final(env.ace);
    check_device_image();
    env.rsb.report();
    env.ace.report_snoops();
    rack_mon.report();
    env.expect_no_error();
  endtask

  // RESET IN THE STALL
  // The CPU agents finish their accesses first, because the interconnect
  // model abandons a snoop at reset and the access waiting on it would
  // never end. BREADY stays low across the reset.
  task reset_in_the_stall();
    bit [31:0] value;
    hb_tb_burst first_access;
    hb_tb_write write;
    stop_cpus(CpuAccessBound);
    check_b_order("before reset");
    if (env.dev[0].vif.bvalid !== 1'b1) defer_fail("no B waiting on port 0 when reset asserted");
    cpu_sb.reset_event();
    env.assert_reset();
    repeat (8) @(negedge env.sys.clk);
    env.dev[0].b_hold = 0;
    first_access = env.make_burst(0, 4'h5, area_of(0, GeneralArea), 1, 3, BURST_INCR);
    first_access.w_first = 1;
    env.send(0, first_access);
    env.release_reset();

    // Registers at reset values and the first access answered as disabled
    env.wait_responses(2_000);
    write = find_write(0, area_of(0, GeneralArea));
    expect_resp(write, RESP_SLVERR, "access at the end of reset");
    env.apb.read_ok(REG_PORT_ENABLE, value);
    if (value[17:16] != 0) tb_fail("active port enables survived reset");
    env.apb.read_ok(REG_WIN_ACTIVE + 8, value);
    if (value[0]) tb_fail("active window 0 survived reset");
    env.apb.read_ok(REG_STATUS, value);
    if (value[23:16] != 0 || value[0]) tb_fail($sformatf("STATUS %08h after reset", value));
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
    env.expect_error(ERR_PORT_DISABLED, 0, 4'h5, 1, area_of(0, GeneralArea), 1);

    // Traffic after reset on fresh lines
    base_setup(8);
    env.apb.write_ok(REG_DRAIN_TIMEOUT, 32'hFFFF);
    start_cpus(ResetCpuArea);
    for (int count = 0; count < 40; count++) begin
      env.send(0, area_burst(0, area_of(count % 2, ResetCpuArea), CpuLines, 0));
      env.send(1, stream_burst());
    end
    env.cycles(1500);
  endtask

  virtual task body();
    if (tb_skip(hb_pkg::NUM_LINES < 32 || TB_AXI_IDS < 16,
                "its write rate target counts on 32 line buffers, and it uses AXI IDs above 3"))
      return;
    env.watchdog_limit = 300_000;
    env.rsb.stall_limit = 50_000;
    full_rate();
    cpu_sb = new(env.model, env.sys);
    env.ace.enable_cpus(tb_seed, cpu_sb);
    env.ace.snoop_enable = 1;
    rack_mon = new(env.ace.vif, env.sys, RackBound);
    fork
      rack_mon.run();
      watch_b_entries();
    join_none
    base_setup(8);
    base_windows = env.windows;
    env.ace.probe_snoop();
    env.apb.write_ok(REG_DRAIN_TIMEOUT, 32'hFFFF);

    start_cpus(CpuArea);
    env.cycles(200);
    stall();

    if (reset_in_stall) reset_in_the_stall();
    else begin
      env.dev[0].b_hold = 0;
      env.wait_responses(50_000);
    end
    finish_traffic(reset_in_stall ? "after reset" : "after the stall");
    $display("%s: port 0 %0d writes, port 1 %0d writes, %0d port 1 reads", tb_test_name,
             env.dev[0].aw_count, env.dev[1].aw_count, port_one_reads.size());
    report_deferred();
  endtask
endclass

// APPLY TARGET CASES
class hb_tb_isolation_apply_test extends hb_tb_reconfig_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  // A drain that runs long is measured rather than aborted
  task setup_apply_case();
    base_setup(8);
    env.apb.write_ok(REG_DRAIN_TIMEOUT, 32'hFFFF);
  endtask

  task set_evict(int idle_cycles, int low_water);
    env.apb.write_ok(REG_EVICT, {10'b0, 6'(low_water), 16'(idle_cycles)});
  endtask

  function void check_apply_time(string what, int bound);
    $display("apply time: %0d cycles, bound %0d (%s)", apply_time, bound, what);
    if (apply_time > bound)
      defer_fail($sformatf("%s: apply took %0d cycles, bound %0d", what, apply_time, bound));
  endfunction

  // Youngest write accepted on the port at the address with the ID
  task wait_accepted_id(int port, bit [31:0] addr, bit [3:0] id, output hb_tb_write write,
                        input int limit);
    int waited = 0;
    write = find_write(port, addr);
    while (write == null || write.id != id) begin
      env.cycles(1);
      waited++;
      if (waited > limit)
        tb_fail($sformatf("AW on port %0d at %08h with ID %0h not accepted", port, addr, id));
      write = find_write(port, addr);
    end
  endtask
endclass

// NON-COHERENT CHAIN IN A FLIPPING WINDOW
// Port 0 holds 26 partly written lines of window 0 (coherent, strict) with
// the idle counter off. A strict chain of one ID then runs: A (whole line,
// window 0), N1 (16 beats) and N2 (8 beats) in window 2 (non-coherent), and
// C (half a line, window 0). The APPLY write turns window 0 non-coherent,
// so the drain writes back the 26 lines and the line of A (and of C, when
// accepted) behind the round trips of N1 and N2. It follows N2's AW
// handshake in the first case, when N2 may still wait in decode, and C's in
// the second. The held lines and the chain use 31 of the 32 line buffers,
// so LOW_WATER of 1 closes none of them early.
class hb_tb_apply_nc_chain_flip_test extends hb_tb_isolation_apply_test;
  localparam int HeldLines = 26;
  localparam bit [31:0] HeldBase = 32'h1000_2000;
  localparam bit [31:0] ChainCoherent = 32'h1000_3000;
  localparam bit [31:0] ChainNonCoherent = 32'h3000_3000;

  hb_tb_window_t base_windows[TB_WINDOWS];

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function string b_delay(bit [31:0] addr);
    hb_tb_write write = find_write(0, addr);
    if (write == null) return "not accepted";
    if (!write.responded) return "no B";
    return $sformatf("%0d", write.b_cycle - apply_cycle);
  endfunction

  task one_case(int number, bit after_c);
    hb_tb_window_t next[TB_WINDOWS];
    hb_tb_write trigger;
    bit [31:0] held;
    bit [31:0] coherent;
    bit [31:0] non_coherent;
    string what;
    held = HeldBase + 32'h2000 * 32'(number);
    coherent = ChainCoherent + 32'h2000 * 32'(number);
    non_coherent = ChainNonCoherent + 32'h2000 * 32'(number);
    what = after_c ? "APPLY after C" : "APPLY after N2";
    idle_apply(base_windows, env.port_enable);
    set_evict(0, 1);

    for (int line = 0; line < HeldLines; line++)
      env.send(0, env.make_burst(0, 4'h3, held + 32'(64 * line) + 32'(16 * (line % 3)), 1, 3,
                                 BURST_INCR));
    wait_port(0, 10_000);
    env.cycles(20);
    if (env.ace.held_count() != HeldLines)
      tb_fail($sformatf("%s: bridge holds %0d lines before the chain, expected %0d", what,
                        env.ace.held_count(), HeldLines));

    next = env.windows;
    next[0].coherent = 0;
    stage(next, env.port_enable);
    prepare_apply();
    env.send(0, env.make_burst(0, 4'h3, coherent, 7, 3, BURST_INCR));
    env.send(0, env.make_burst(0, 4'h3, non_coherent, 15, 3, BURST_INCR));
    env.send(0, env.make_burst(0, 4'h3, non_coherent + 32'h80, 7, 3, BURST_INCR));
    env.send(0, env.make_burst(0, 4'h3, coherent + 32'h40, 3, 3, BURST_INCR));
    wait_accepted(0, after_c ? coherent + 32'h40 : non_coherent + 32'h80, trigger, 4_000);
    issue_apply(1);
    wait_apply_end(4_000);
    finish_apply(APPLY_SWITCHED, $sformatf("window 0 to non-coherent with 26 held lines, %s", what));
    $display("%s: chain B after the APPLY write: A %s, N1 %s, N2 %s, C %s", what, b_delay(coherent),
             b_delay(non_coherent), b_delay(non_coherent + 32'h80), b_delay(coherent + 32'h40));
    check_apply_time($sformatf("non-coherent chain in a flipping window, %s", what), ApplyTarget);
    if (env.ace.held_count() != 0)
      defer_fail($sformatf("%s: bridge still holds %0d lines of the flipped window after the apply",
                           what, env.ace.held_count()));

    set_evict(8, 4);
    env.apb.write_ok(REG_IRQ_ENABLE, 0);
    env.drain_and_check(20_000);
  endtask

  virtual task body();
    if (tb_skip(hb_pkg::NUM_LINES < 32, "needs 26 held lines")) return;
    env.watchdog_limit = 100_000;
    setup_apply_case();
    base_windows = env.windows;
    one_case(0, 0);
    one_case(1, 1);
    set_irq_enable(1);
    env.expect_no_error();
    report_deferred();
  endtask
endclass

// FULL LINE WITH A WAITING WRITE, DURING AN APPLY
// Both ports stream whole lines into window 1 (coherent, relaxed). Port 0
// then sends two pairs: F (ID 1) writes line L whole and P (ID 2) writes
// the same bytes, so P waits to be placed until F commits. P also holds
// back the pieces behind it on port 0, so each pair adds an ownership
// latency to the drain. The APPLY write
// follows the last P and turns window 1 strict, which gives no line a close
// reason. Each L must then be taken once and written back once, because P
// merges after F's commit instead of waiting for a WriteBack and a second
// ownership request.
class hb_tb_full_line_waiting_write_apply_test extends hb_tb_isolation_apply_test;
  localparam int Pairs = 2;
  localparam int Bursts = 90;
  localparam bit [31:0] PairBase = 32'h2000_2000;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    hb_tb_write last_write;
    env.watchdog_limit = 100_000;
    setup_apply_case();
    set_evict(64, 1);

    next = env.windows;
    next[1].strict = 1;
    stage(next, env.port_enable);
    for (int count = 0; count < Bursts; count++) begin
      env.send(0, env.make_burst(0, 4'h0, 32'h2000_8000 + 32'(64 * count), 7, 3, BURST_INCR));
    end
    for (int count = 0; count < 2 * Bursts; count++)
      env.send(1, env.make_burst(1, 4'h1, 32'h2000_A000 + 32'(64 * count), 7, 3, BURST_INCR));
    for (int pair = 0; pair < Pairs; pair++) begin
      env.send(0, env.make_burst(0, 4'h1, PairBase + 32'(64 * pair), 7, 3, BURST_INCR));
      env.send(0, env.make_burst(0, 4'h2, PairBase + 32'(64 * pair), 7, 3, BURST_INCR));
    end
    prepare_apply();
    wait_accepted_id(0, PairBase + 32'(64 * (Pairs - 1)), 4'h2, last_write, 20_000);
    issue_apply(1);
    wait_apply_end(4_000);
    finish_apply(APPLY_SWITCHED, "window 1 to strict with pairs waiting");
    check_apply_time("full line with a waiting write", ApplyTarget);

    env.apb.write_ok(REG_IRQ_ENABLE, 0);
    env.drain_and_check(20_000);
    for (int pair = 0; pair < Pairs; pair++) begin
      bit [25:0] line = line_of(PairBase + 32'(64 * pair));
      int taken = env.ace.own_requests.exists(line) ? int'(env.ace.own_requests[line]) : 0;
      int written = env.ace.write_backs.exists(line) ? int'(env.ace.write_backs[line]) : 0;
      $display("line %08h: %0d ownership requests, %0d WriteBacks", {line, 6'b0}, taken, written);
      if (taken != 1 || written != 1)
        defer_fail($sformatf(
                   "line %08h taken %0d times and written back %0d times, expected once each: a full line was written back while a write to it waited",
                   {line, 6'b0}, taken, written));
    end
    set_irq_enable(1);
    env.expect_no_error();
    report_deferred();
  endtask
endclass

// FULL LINE WITH A WAITING WRITE AND A WAITING READ
// F (port 0, ID 1) writes line L whole, P (port 0, ID 2) writes the same
// bytes and waits for F's commit, and port 1 reads L while F still waits
// for ownership, which closes L. The closed line must be written back
// after F's commit without waiting for P, the read then issues and P takes
// the line again. The second case adds an apply that turns window 1
// non-coherent, issued after the read's AR, and it must switch.
class hb_tb_full_line_waiting_write_read_test extends hb_tb_isolation_apply_test;
  // Longest chain of one case, with this interconnect model: F's ownership
  // (40 cycles and 4 fill beats), commit, WriteBack (4 beats and a 40-cycle
  // B), the read (20 cycles and 8 beats) and P's ownership (40 cycles and
  // 4 beats). About 160 cycles, and the bound allows two and a half times.
  localparam int CaseBound = 400;
  // The read must find L before F can commit, so L may not be owned until
  // the read has had time to reach the line buffer after its AR.
  localparam int LookupCycles = 8;
  localparam bit [31:0] LineBase = 32'h2000_3000;

  bit apply_ended;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function bit owned_by(bit [25:0] line, longint cycle);
    if (!env.ace.hold_start.exists(line)) return 0;
    foreach (env.ace.hold_start[line][index]) if (env.ace.hold_start[line][index] <= cycle) return 1;
    return 0;
  endfunction

  task one_case(int number, bit with_apply);
    hb_tb_window_t next[TB_WINDOWS];
    hb_tb_write full_write;
    hb_tb_write waiting_write;
    hb_tb_read read;
    bit [31:0] addr;
    string what;
    int waited;
    addr = LineBase + 32'(64 * number);
    what = with_apply ? "with an apply" : "without an apply";
    if (with_apply) begin
      next = env.windows;
      next[1].coherent = 0;
      stage(next, env.port_enable);
      prepare_apply();
    end

    env.send(0, env.make_burst(0, 4'h1, addr, 7, 3, BURST_INCR));
    env.send(0, env.make_burst(0, 4'h2, addr, 7, 3, BURST_INCR));
    wait_accepted_id(0, addr, 4'h2, waiting_write, 2_000);
    foreach (env.model.writes[index])
      if (env.model.writes[index].port == 0 && env.model.writes[index].addr == addr &&
          env.model.writes[index].id == 4'h1) full_write = env.model.writes[index];
    read = env.make_read(1, 4'h3, addr, 7, 3, BURST_INCR);
    env.send_read(1, read);
    waited = 0;
    while (read.ar_cycle < 0) begin
      env.cycles(1);
      waited++;
      if (waited > 200) tb_fail($sformatf("%s: port 1 did not take the read's AR", what));
    end
    if (owned_by(line_of(addr), read.ar_cycle + longint'(LookupCycles)))
      tb_fail($sformatf("%s: the case did not form, L owned before the read could close it", what));

    apply_ended = 0;
    if (with_apply) begin
      issue_apply(1);
      fork
        begin
          wait_apply_end(4_000);
          apply_ended = 1;
        end
      join_none
    end

    waited = 0;
    while (!(read.done && full_write.responded && waiting_write.responded)) begin
      env.cycles(1);
      waited++;
      if (waited > CaseBound)
        tb_fail($sformatf(
                "%s: %0d cycles after the read's AR, read done %0d, F answered %0d, P answered %0d",
                what, CaseBound, read.done, full_write.responded, waiting_write.responded));
    end
    $display("%s: read done %0d cycles after its AR, F and P answered %0d and %0d cycles after their AW",
             what, read.last_cycle - read.ar_cycle, full_write.b_cycle - full_write.aw_cycle,
             waiting_write.b_cycle - waiting_write.aw_cycle);
    if (with_apply) begin
      while (!apply_ended) env.cycles(1);
      finish_apply(APPLY_SWITCHED, "window 1 to non-coherent with a read and a write waiting");
      check_apply_time(what, ApplyTarget);
    end
    env.apb.write_ok(REG_IRQ_ENABLE, 0);
    env.drain_and_check(20_000);
  endtask

  virtual task body();
    env.watchdog_limit = 100_000;
    setup_apply_case();
    one_case(0, 0);
    one_case(1, 1);
    set_irq_enable(1);
    env.expect_no_error();
    report_deferred();
  endtask
endclass

// LONG NON-COHERENT BURST AT AN APPLY
// Both ports stream whole lines into window 0 and port 0 sends one long
// INCR burst into window 3 (non-coherent, relaxed). The APPLY write follows
// the long burst's AW handshake and turns window 3 strict. The bound is the
// apply target plus the allowance the specification gives a longer burst
// accepted just before the apply: one cycle for each beat beyond 16, and 4
// cycles for each non-coherent piece beyond the three of a 16-beat burst.
class hb_tb_nc_long_burst_apply_test extends hb_tb_isolation_apply_test;
  localparam int Bursts = 120;
  localparam bit [31:0] LongBase = 32'h4000_4000;

  bit [31:0] next_base;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function int allowance(int beats, bit [31:0] addr);
    int pieces;
    pieces = int'(line_of(addr + 32'(8 * beats - 1))) - int'(line_of(addr)) + 1;
    return (beats - 16) + 4 * (pieces > 3 ? pieces - 3 : 0);
  endfunction

  task one_case(int beats, bit [31:0] long_addr);
    hb_tb_window_t next[TB_WINDOWS];
    hb_tb_write long_write;
    int waited;
    next = env.windows;
    next[3].strict = !next[3].strict;
    stage(next, env.port_enable);
    for (int count = 0; count < Bursts; count++) begin
      env.send(0, env.make_burst(0, 4'h0, next_base + 32'(64 * count), 7, 3, BURST_INCR));
      env.send(1, env.make_burst(1, 4'h1, next_base + 32'h8000 + 32'(64 * count), 7, 3, BURST_INCR));
      if (count == Bursts / 3)
        env.send(0, env.make_burst(0, 4'h2, long_addr, 8'(beats - 1), 3, BURST_INCR));
    end
    next_base = next_base + 32'h2000;
    prepare_apply();

    waited = 0;
    long_write = find_write(0, long_addr);
    while (long_write == null) begin
      @(negedge env.sys.clk);
      waited++;
      if (waited > 20_000) tb_fail($sformatf("%0d-beat burst never accepted", beats));
      long_write = find_write(0, long_addr);
    end
    issue_apply(1);
    wait_apply_end(4_000);
    finish_apply(APPLY_SWITCHED, $sformatf("%0d-beat non-coherent burst", beats));
    check_apply_time($sformatf("%0d-beat non-coherent burst accepted %0d cycles before the apply",
                               beats, apply_cycle - long_write.aw_cycle),
                     ApplyTarget + allowance(beats, long_addr));
    env.apb.write_ok(REG_IRQ_ENABLE, 0);
    env.drain_and_check(40_000);
    if (long_write.resp != RESP_OKAY)
      tb_fail($sformatf("%0d-beat burst answered %0d", beats, long_write.resp));
  endtask

  virtual task body();
    if (tb_skip(hb_pkg::NUM_LINES < 32, "the apply bound counts on 32 line buffers")) return;
    env.watchdog_limit = 200_000;
    setup_apply_case();
    next_base = 32'h1000_4000;
    one_case(64, LongBase);
    one_case(256, LongBase + 32'h1000);
    set_irq_enable(1);
    env.expect_no_error();
    report_deferred();
  endtask
endclass

function automatic hb_tb_test create_isolation_test(string name, hb_tb_env env);
  hb_tb_bready_low_test bready_low;
  hb_tb_apply_nc_chain_flip_test apply_nc_chain_flip;
  hb_tb_full_line_waiting_write_apply_test full_line_waiting_write_apply;
  hb_tb_full_line_waiting_write_read_test full_line_waiting_write_read;
  hb_tb_nc_long_burst_apply_test nc_long_burst_apply;
  case (name)
    "bready_low_isolation", "bready_low_reset": begin
      bready_low = new(env);
      bready_low.reset_in_stall = name == "bready_low_reset";
      return bready_low;
    end
    "apply_nc_chain_flip": begin
      apply_nc_chain_flip = new(env);
      return apply_nc_chain_flip;
    end
    "full_line_waiting_write_apply": begin
      full_line_waiting_write_apply = new(env);
      return full_line_waiting_write_apply;
    end
    "full_line_waiting_write_read": begin
      full_line_waiting_write_read = new(env);
      return full_line_waiting_write_read;
    end
    "nc_long_burst_apply": begin
      nc_long_burst_apply = new(env);
      return nc_long_burst_apply;
    end
    default: return null;
  endcase
endfunction
