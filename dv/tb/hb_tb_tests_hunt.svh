typedef enum int {
  HUNT_SNOOP_STORM,
  HUNT_LONG_LATENCY,
  HUNT_PORT_TOGGLE,
  HUNT_QUIESCE,
  HUNT_EVICT,
  HUNT_COMBINED
} hb_tb_hunt_profile_e;

// SYSTEM MIXES THE RANDOM TEST DOES NOT DRAW
// Each profile keeps the rules, checks and error rounds of system_random
// and changes only what is sent and how the environment answers:
//   snoop storm   one CPU line per coherent window, CPU agents with no think
//                 time, and most bursts of both ports partial writes to it
//   long latency  slow interconnect, B and R backpressure, 256-beat narrow
//                 INCR bursts and multi-line full-line streams
//   port toggle   most applies disable one port, and the next enables it
//   quiesce       QUIESCE set and cleared on a random port all through the
//                 test
//   eviction      EVICT rewritten all through the test, with the idle
//                 counter often off and LOW_WATER from 0 (read as 1) to 32
//   combined      snoop storm, long latency and port toggle at once
class hb_tb_hunt_system_test extends hb_tb_system_random_test;
  localparam int HuntRounds = 4;
  localparam int StormPct = 60;
  localparam int LongPct = 6;
  localparam int StreamPct = 10;
  localparam int TogglePct = 60;

  hb_tb_hunt_profile_e        profile;
  bit                  [31:0] hot_lines     [       $];
  int                         storm_bursts;
  int                         long_bursts;
  int                         stream_bursts;
  int                         disables;

  // QUIESCE WINDOWS
  // Write cycles of each QUIESCE set and of its clear, per port
  bit                         toggling;
  int                         togglers;
  int                         evict_writes;
  longint                     quiesce_from  [TB_PORTS] [$];
  longint                     quiesce_to    [TB_PORTS] [$];

  function new(hb_tb_env env, hb_tb_hunt_profile_e profile);
    super.new(env);
    this.profile = profile;
    round_count  = HuntRounds;
  endfunction

  function bit uses(hb_tb_hunt_profile_e kind);
    return profile == kind ||
        (profile == HUNT_COMBINED && kind != HUNT_QUIESCE && kind != HUNT_EVICT);
  endfunction

  virtual task adjust_knobs();
    if (uses(HUNT_SNOOP_STORM)) begin
      for (int window = 0; window < 2; window++) hot_lines.push_back(area_of(window, CpuArea));
      foreach (env.ace.cpus[index]) begin
        env.ace.cpus[index].lines     = hot_lines;
        env.ace.cpus[index].gap_max   = 1;
        env.ace.cpus[index].load_pct  = 30;
        env.ace.cpus[index].once_pct  = 20;
        env.ace.cpus[index].store_pct = 35;
        env.ace.cpus[index].full_pct  = 5;
        env.ace.cpus[index].clean_pct = 5;
      end
      env.ace.not_held_snoop_pct = 60;
      env.ace.cr_ready_pct = 100;
      env.ace.cd_ready_pct = 100;
      for (int port = 0; port < TB_PORTS; port++) begin
        env.dev[port].aw_gap_pct = 0;
        env.dev[port].w_gap_pct  = 0;
      end
    end
    if (uses(HUNT_LONG_LATENCY)) begin
      env.ace.own_latency   = 160;
      env.ace.read_latency  = 120;
      env.ace.write_latency = 140;
      env.ace.evict_latency = 40;
      env.ace.ar_ready_pct  = 100;
      env.ace.aw_ready_pct  = 100;
      env.ace.w_ready_pct   = 100;
      for (int port = 0; port < TB_PORTS; port++) begin
        env.dev[port].aw_gap_pct  = 0;
        env.dev[port].w_gap_pct   = 0;
        env.dev[port].b_ready_pct = 20;
        env.dev[port].r_ready_pct = 20;
      end
      env.watchdog_limit  = 2_000_000;
      // A read waits for every write already placed in its line, and with
      // LIMITS.OWN drawn as low as 1 those lines are owned one 160-cycle
      // round trip at a time, far past the default progress limit.
      env.rsb.stall_limit = 50_000;
    end
    toggling = 1;
    if (uses(HUNT_QUIESCE)) begin
      fork
        toggle_quiesce();
      join_none
    end
    if (uses(HUNT_EVICT)) begin
      fork
        toggle_evict();
      join_none
    end
  endtask

  // The idle counter is never left off for long, because the end of each
  // round waits for the bridge to release every line.
  task toggle_evict();
    togglers++;
    while (toggling) begin
      bit [15:0] idle_cycles;
      bit [ 5:0] low_water;
      env.cycles(int'(env.rng.range(100, 800)));
      if (!toggling) break;
      idle_cycles = env.rng.chance(35) ? 16'd0 : 16'(env.rng.range(1, 200));
      low_water   = 6'(env.rng.range(0, 32));
      env.apb.write_ok(REG_EVICT, {10'b0, low_water, idle_cycles});
      evict_writes++;
    end
    env.apb.write_ok(REG_EVICT, {10'b0, 6'd4, 16'd8});
    togglers--;
  endtask

  // The write cycle is the first access cycle, two cycles before the
  // access returns.
  task toggle_quiesce();
    togglers++;
    while (toggling) begin
      int port;
      bit [31:0] status;
      env.cycles(int'(env.rng.range(50, 500)));
      if (!toggling) break;
      port = int'(env.rng.range(0, 1));
      env.apb.write_ok(REG_QUIESCE, 32'h1 << port);
      quiesce_from[port].push_back(env.sys.cycle - 2);
      env.apb.read_ok(REG_STATUS, status);
      if (!status[4+port])
        tb_fail($sformatf("STATUS %08h with QUIESCE set for port %0d", status, port));
      env.cycles(int'(env.rng.range(10, 300)));
      env.apb.write_ok(REG_QUIESCE, 32'h0);
      quiesce_to[port].push_back(env.sys.cycle - 2);
    end
    togglers--;
  endtask

  // QUIESCE acts from the cycle after its write, so no AW or AR of the port
  // completes its handshake from that cycle to the write that clears it.
  function void check_quiesce();
    int checked = 0;
    for (int port = 0; port < TB_PORTS; port++) begin
      foreach (quiesce_from[port][index]) begin
        longint first = quiesce_from[port][index] + 1;
        longint last = quiesce_to[port][index];
        checked++;
        foreach (env.model.writes[entry]) begin
          hb_tb_write write = env.model.writes[entry];
          if (write.port == port && write.aw_cycle >= first && write.aw_cycle <= last)
            tb_fail($sformatf(
                    "port %0d took an AW in cycle %0d, quiesced from %0d to %0d: %s",
                    port,
                    write.aw_cycle,
                    first,
                    last,
                    write.describe()
                    ));
        end
        foreach (reads_sent[entry]) begin
          hb_tb_read read = reads_sent[entry];
          if (read.port == port && read.ar_cycle >= first && read.ar_cycle <= last)
            tb_fail($sformatf(
                    "port %0d took an AR in cycle %0d, quiesced from %0d to %0d: %s",
                    port,
                    read.ar_cycle,
                    first,
                    last,
                    read.describe()
                    ));
        end
      end
    end
    $display("quiesce: %0d windows checked", checked);
    if (checked == 0) tb_fail("QUIESCE was never set");
  endfunction

  // STIMULUS
  // A 256-beat burst of 8, 16 or 32-bit beats fits the general area of a
  // window, which is 16 lines long.
  function hb_tb_burst long_burst(int port);
    hb_tb_rng rng = env.dev[port].rng;
    hb_tb_burst item;
    bit [31:0] base;
    bit [2:0] size;
    int unsigned lines;
    base  = area_of(int'(rng.range(0, 3)), GeneralArea);
    size  = 3'(rng.range(0, 2));
    lines = (256 << size) / 64;
    base  = base + 32'(64 * rng.range(0, GeneralLines - lines));
    item  = env.make_burst(port, 4'(rng.range(0, 3)), base, 8'd255, size, BURST_INCR);
    tag_cells(item, rng, rng.chance(30));
    long_bursts++;
    if (size == 0) byte_bursts++;
    return item;
  endfunction

  function hb_tb_burst stream_burst(int port);
    hb_tb_rng rng = env.dev[port].rng;
    hb_tb_burst item;
    bit [31:0] base;
    int unsigned lines;
    lines = 1 << rng.range(1, 3);
    base  = area_of(int'(rng.range(0, 3)), GeneralArea);
    base  = base + 32'(64 * rng.range(0, GeneralLines - lines));
    item  = env.make_burst(port, 4'(rng.range(0, 3)), base, 8'(8 * lines - 1), 3, BURST_INCR);
    tag_cells(item, rng, 0);
    stream_bursts++;
    return item;
  endfunction

  virtual function hb_tb_burst mixed_burst(int port);
    hb_tb_rng   rng = env.dev[port].rng;
    hb_tb_burst item;
    if (uses(HUNT_SNOOP_STORM) && rng.chance(StormPct)) begin
      item = area_burst(port, hot_lines[rng.range(0, hot_lines.size()-1)], 1, 1);
      storm_bursts++;
    end else if (uses(HUNT_LONG_LATENCY) && rng.chance(LongPct)) begin
      item = long_burst(port);
    end else if (uses(HUNT_LONG_LATENCY) && rng.chance(StreamPct)) begin
      item = stream_burst(port);
    end else begin
      return super.mixed_burst(port);
    end
    if (rng.chance(25)) begin
      item.w_first  = 1;
      item.aw_delay = rng.range(0, 6);
    end else begin
      item.aw_delay = rng.range(0, 2);
    end
    return item;
  endfunction

  // APPLIES
  virtual function void mutate(ref hb_tb_window_t next[TB_WINDOWS], ref bit [1:0] next_enable);
    super.mutate(next, next_enable);
    if (!uses(HUNT_PORT_TOGGLE) || env.port_enable != 2'b11) return;
    if (env.rng.chance(TogglePct)) begin
      next_enable = 2'b11;
      next_enable[env.rng.range(0, 1)] = 1'b0;
      disables++;
    end
  endfunction

  virtual task body();
    super.body();
    toggling = 0;
    wait (togglers == 0);
    if (uses(HUNT_QUIESCE)) check_quiesce();
    if (uses(HUNT_EVICT)) begin
      $display("eviction: %0d EVICT writes", evict_writes);
      if (evict_writes == 0) tb_fail("EVICT was never rewritten");
    end
    $display(
        "hunt %s: %0d bursts to the hot lines, %0d 256-beat bursts, %0d full-line streams, %0d port disables, %0d snoops, %0d on held lines",
        profile.name(), storm_bursts, long_bursts, stream_bursts, disables, env.ace.snoops_sent,
        env.ace.snoops_held);
    if (uses(HUNT_SNOOP_STORM) && storm_bursts == 0) tb_fail("no burst reached the hot lines");
    if (uses(HUNT_LONG_LATENCY) && long_bursts == 0) tb_fail("no 256-beat burst was sent");
    if (uses(HUNT_PORT_TOGGLE) && disables == 0) tb_fail("no apply disabled a port");
  endtask
endclass

// RESET DURING AN APPLY
// Each pass starts traffic with W beats sent ahead of every AW on both ports,
// stages a change, holds a ReadOnce snoop of a held line in its CR, and
// writes APPLY. Reset asserts while the apply is still running, the
// affected port is stopped with W beats accepted ahead of an AW that it has
// not taken, and the snoop still owes its CR. After reset an AW with its
// data ahead and an AR wait for the first ordinary cycle, and are answered
// as accesses to a disabled port.
class hb_tb_hunt_reset_apply_test extends hb_tb_reconfig_test;
  localparam int Passes = 6;
  localparam int BurstsPerPort = 40;
  localparam int ReadsPerPort = 8;
  localparam int WaitLimit = 3_000;

  int passes_reached;
  int resets;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task queue_traffic(int pass);
    for (int count = 0; count < BurstsPerPort; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        hb_tb_burst item;
        int window = port + 2 * int'(env.dev[port].rng.range(0, 1));
        item = random_burst(port, window, 16, 4'(env.dev[port].rng.range(0, 3)), 0);
        item.w_first = 1;
        item.aw_delay = env.dev[port].rng.range(0, 16);
        env.send(port, item);
      end
    end
    for (int count = 0; count < ReadsPerPort; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        bit [31:0] addr = {env.windows[port].base_page, 12'b0} + 32'(64 * env.rng.range(0, 31));
        env.send_read(port, env.make_read(port, 4'(8 + count % 4), addr, 7, 3, BURST_INCR));
      end
    end
  endtask

  // One change per pass: a window flips to non-coherent under both ports,
  // port 0 is disabled, or a window of port 0 alone changes its order.
  function string change_for(int pass, ref hb_tb_window_t next[TB_WINDOWS],
                             ref bit [1:0] next_enable);
    next = env.windows;
    next_enable = env.port_enable;
    case (pass % 3)
      0: begin
        next[0].coherent = 0;
        return "window 0 to non-coherent";
      end
      1: begin
        next_enable = 2'b10;
        return "port 0 disabled";
      end
      default: begin
        next[4].strict = !next[4].strict;
        return "window 4 order flipped, port 0 only";
      end
    endcase
  endfunction

  function bit snoopable(bit [25:0] line);
    if (env.ace.owner[line] != OWNER_BRIDGE) return 0;
    if (env.ace.wb_aw_first.exists(line) || env.ace.bridge_busy.exists(line)) return 0;
    return !env.ace.cpu_lock.exists(line);
  endfunction

  function bit held_line(output bit [25:0] line);
    foreach (env.ace.owner[entry]) begin
      if (snoopable(entry)) begin
        line = entry;
        return 1;
      end
    end
    return 0;
  endfunction

  // The snoop locks its line as a CPU request would, so the interconnect
  // sends no snoop between an ownership response and its RACK. A reset ends
  // the wait, and the model has then dropped the lock itself.
  task hold_snoop(bit [25:0] line, int pass);
    hb_tb_snoop snoop;
    env.ace.acquire_line(line);
    if (resets != pass) begin
      env.ace.cpu_lock.delete(line);
      return;
    end
    snoop = new({line, 6'b0}, ACSNOOP_READ_ONCE);
    env.ace.snoop_queue.push_back(snoop);
    while (!snoop.done && resets == pass) @(posedge env.sys.clk);
    if (resets == pass) env.ace.cpu_lock.delete(line);
  endtask

  function bit early_on_affected();
    for (int port = 0; port < TB_PORTS; port++)
    if (affected_ports[port] && env.dev[port].early_beats() > 0) return 1;
    return 0;
  endfunction

  task expect_reg(bit [11:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] value;
    env.apb.read_ok(addr, value);
    if ((value & mask) != expected)
      tb_fail($sformatf(
              "%s reads %08h after reset, expected %08h in mask %08h", what, value, expected, mask
              ));
  endtask

  // AW with its data ahead and an AR, presented before reset ends
  task first_cycle_access(int pass);
    hb_tb_burst item;
    hb_tb_read read;
    bit [31:0] count;
    bit [31:0] info;
    item = env.make_burst(1, 4'h9, 32'h2000_0100, 3, 3, BURST_INCR);
    item.w_first = 1;
    env.send(1, item);
    read = env.make_read(0, 4'hA, 32'h1000_0100, 3, 3, BURST_INCR);
    env.send_read(0, read);
    repeat (4) @(negedge env.sys.clk);
    env.release_reset();
    env.wait_responses(2_000);
    env.wait_read(read, 2_000);
    if (env.model.writes.size() != 1 || env.model.writes[0].resp != RESP_SLVERR)
      tb_fail($sformatf("pass %0d: first write after reset not answered SLVERR", pass));
    foreach (read.resp[beat])
      if (read.resp[beat] != RESP_SLVERR)
        tb_fail($sformatf(
                "pass %0d: first read after reset has RRESP %0d on beat %0d",
                pass,
                read.resp[beat],
                beat
                ));
    env.cycles(8);
    env.apb.read_ok(REG_ERR_COUNT, count);
    env.apb.read_ok(REG_ERR_INFO, info);
    if (count[15:0] != 16'd2)
      tb_fail($sformatf(
              "pass %0d: ERR_COUNT %0d after two disabled-port accesses", pass, count[15:0]));
    if (!info[0] || info[7:4] != 4'(ERR_PORT_DISABLED))
      tb_fail($sformatf("pass %0d: ERR_INFO %08h after two disabled-port accesses", pass, info));
  endtask

  task one_pass(int pass);
    hb_tb_window_t next[TB_WINDOWS];
    bit [1:0] next_enable;
    bit [25:0] snoop_line;
    string change;
    int waited;
    bit found;
    bit reached;

    base_setup(8);
    queue_traffic(pass);
    change = change_for(pass, next, next_enable);
    stage(next, next_enable);
    wait_aw_count(0, env.dev[0].aw_count + 6);
    wait_aw_count(1, env.dev[1].aw_count + 6);

    // Snoop held in its CR across the APPLY write
    prepare_apply();
    env.ace.cr_hold = 1;
    waited = 0;
    found = held_line(snoop_line);
    while (!found) begin
      env.cycles(1);
      waited++;
      if (waited > WaitLimit) tb_fail($sformatf("pass %0d: no held line to snoop", pass));
      found = held_line(snoop_line);
    end
    fork
      hold_snoop(snoop_line, pass);
    join_none
    issue_apply(1);

    // Bursts queued behind the stop send their W beats ahead of their AW,
    // even when the earlier traffic of the port is all accepted.
    for (int port = 0; port < TB_PORTS; port++) begin
      if (!affected_ports[port]) continue;
      repeat (4) begin
        hb_tb_burst item;
        item = random_burst(port, port, 16, 4'(env.dev[port].rng.range(0, 3)), 0);
        item.w_first = 1;
        env.send(port, item);
      end
    end
    env.cycles(StopCycles + 1);

    // Reset once every condition holds, or at the limit
    waited  = 0;
    reached = 0;
    while (waited < WaitLimit) begin
      @(negedge env.sys.clk);
      waited++;
      if (env.sys.irq === 1'b1) break;
      if (early_on_affected() && env.ace.cr_wait.size() != 0) begin
        reached = 1;
        break;
      end
    end
    if (reached) begin
      repeat (env.rng.range(0, 12)) @(negedge env.sys.clk);
      reached = env.sys.irq !== 1'b1 && env.ace.cr_wait.size() != 0 && early_on_affected();
    end
    $display(
        "pass %0d: %s, affected ports %02b, reset %0d cycles after the APPLY write, %s, %0d W beats ahead on port 0 and %0d on port 1",
        pass, change, affected_ports, env.sys.cycle - apply_cycle,
        reached ? "apply running with a CR owed" : "not every condition held",
        env.dev[0].early_beats(), env.dev[1].early_beats());
    if (reached) passes_reached++;

    resets++;
    env.assert_reset();
    env.ace.cr_hold = 0;
    shadow = env.windows;
    shadow_enable = 0;
    first_cycle_access(pass);

    expect_reg(REG_STATUS, 32'h00FF_0337, 32'h0, "STATUS");
    expect_reg(REG_PORT_ENABLE, 32'h0003_0003, 32'h0, "PORT_ENABLE");
    expect_reg(REG_DROP_STICKY, 32'h3, 32'h0, "DROP_STICKY");
    for (int index = 0; index < TB_WINDOWS; index++) begin
      expect_reg(REG_WIN_SHADOW + 12'(16 * index + 8), 32'h37, 0, "shadow WIN_ATTR");
      expect_reg(REG_WIN_ACTIVE + 12'(16 * index + 8), 32'h37, 0, "active WIN_ATTR");
    end
    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'hF);
    env.model.error_clear();
  endtask

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    env.watchdog_limit = 200_000;
    base_setup(8);
    env.ace.probe_snoop();
    for (int pass = 0; pass < Passes; pass++) one_pass(pass);

    // The same lines again, with an apply under traffic that must complete
    base_setup(8);
    queue_traffic(Passes);
    next = env.windows;
    next[1].strict = !next[1].strict;
    stage(next, env.port_enable);
    wait_aw_count(0, env.dev[0].aw_count + 6);
    apply_and_check(APPLY_SWITCHED, "after the resets", 4_000);
    finish_reconfig();
    $display("reset during an apply: %0d of %0d passes reset with every condition held",
             passes_reached, Passes);
    if (passes_reached == 0)
      tb_fail("no pass reset with the apply running, W beats ahead and a CR owed");
  endtask
endclass

// WINDOW FLIP UNDER CPU TRAFFIC
// The CPU agents load and store the lines of windows 0 and 1 while both
// ports write partial cells there. Before a window turns non-coherent the
// agents stop, write back and drop their copies, as software must, and then
// keep reading the same lines with ReadOnce only, which caches nothing. The
// APPLY write follows at once, with writes to the window in flight and the
// CPU reads snooping the lines the drain is writing back. A second apply
// turns the window coherent again and the full mix resumes.
class hb_tb_hunt_flip_hammer_test extends hb_tb_apply_with_snoop_test;
  localparam int Flips = 6;

  int flips_with_writes;
  int drain_snoops;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function void set_mix(bit caching);
    foreach (env.ace.cpus[index]) begin
      env.ace.cpus[index].gap_max   = caching ? 8 : 2;
      env.ace.cpus[index].load_pct  = caching ? 40 : 0;
      env.ace.cpus[index].once_pct  = caching ? 20 : 100;
      env.ace.cpus[index].store_pct = caching ? 30 : 0;
      env.ace.cpus[index].full_pct  = caching ? 5 : 0;
      env.ace.cpus[index].clean_pct = caching ? 5 : 0;
    end
  endfunction

  task stop_cpus();
    int waited = 0;
    foreach (env.ace.cpus[index]) env.ace.cpus[index].active = 0;
    while (env.ace.cpu_busy != 0) begin
      @(negedge env.sys.clk);
      waited++;
      if (waited > 20_000) tb_fail("CPU accesses still waiting before a window flip");
    end
    env.ace.flush_cpus();
  endtask

  task start_cpus();
    foreach (env.ace.cpus[index]) env.ace.cpus[index].active = 1;
  endtask

  function int writes_in_flight(int window);
    int count = 0;
    foreach (env.model.writes[index]) begin
      hb_tb_write write = env.model.writes[index];
      if (write.window != window || write.aw_cycle > apply_cycle) continue;
      if (write.b_cycle >= 0 && write.b_cycle <= apply_cycle) continue;
      count++;
    end
    return count;
  endfunction

  task flip(int number, int window, bit coherent);
    hb_tb_window_t next[TB_WINDOWS];
    longint held_before;
    int in_flight;
    next = shadow;
    next[window].coherent = coherent;
    stage(next, shadow_enable);
    prepare_apply();
    if (!coherent) begin
      stop_cpus();
      set_mix(0);
      start_cpus();
    end
    held_before = env.ace.snoops_held;
    issue_apply(1);
    wait_apply_end(20_000);
    in_flight = writes_in_flight(window);
    finish_apply(APPLY_SWITCHED, $sformatf("flip %0d", number));
    drain_snoops += int'(env.ace.snoops_held - held_before);
    if (!coherent && in_flight != 0) flips_with_writes++;
    $display(
        "flip %0d: window %0d to %s, %0d writes to it in flight, %0d snoops on held lines, %0d cycles",
        number, window, coherent ? "coherent" : "non-coherent", in_flight,
        env.ace.snoops_held - held_before, apply_time);
  endtask

  virtual task body();
    bit [31:0] lines[$];
    env.watchdog_limit = 400_000;
    cpu_sb = new(env.model, env.sys);
    env.ace.enable_cpus(tb_seed, cpu_sb);
    env.ace.snoop_enable = 1;
    base_setup(8);
    env.ace.probe_snoop();
    env.ace.pass_dirty_pct = 10;
    env.apb.write_ok(REG_DRAIN_TIMEOUT, 32'hFFFF);
    for (int line = 0; line < TrafficLines; line++) begin
      lines.push_back(StrictBase + 32'(64 * line));
      lines.push_back(RelaxedBase + 32'(64 * line));
    end
    foreach (env.ace.cpus[index]) env.ace.cpus[index].lines = lines;
    set_mix(1);
    start_cpus();
    traffic_on = 1;
    fork
      traffic();
    join_none

    for (int number = 0; number < Flips; number++) begin
      int window = number % 2;
      env.cycles(int'(env.rng.range(200, 600)));
      flip(2 * number, window, 0);
      env.cycles(int'(env.rng.range(100, 400)));
      flip(2 * number + 1, window, 1);
      set_mix(1);
    end
    traffic_on = 0;
    env.cycles(8);
    finish_flips();
  endtask

  // END OF TEST
  task finish_flips(int limit = 40_000);
    int waited = 0;
    int quiet = 0;
    env.wait_responses();
    stop_cpus();
    env.apb.write_ok(REG_EVICT, {10'b0, 6'd4, 16'd8});
    while (quiet < 16) begin
      env.cycles(1);
      if (env.ace.held_count() == 0 && env.ace.idle()) quiet++;
      else quiet = 0;
      waited++;
      if (waited > limit)
        tb_fail($sformatf(
                "bridge still holds %0d lines after %0d cycles", env.ace.held_count(), limit));
    end
    if (env.ace.rack_count != env.ace.rlast_count)
      tb_fail($sformatf("%0d RACK for %0d reads", env.ace.rack_count, env.ace.rlast_count));
    if (env.ace.wack_count != env.ace.b_count)
      tb_fail($sformatf("%0d WACK for %0d writes", env.ace.wack_count, env.ace.b_count));
    cpu_sb.check_final(env.ace);
    set_irq_enable(1);
    env.expect_no_error();
    env.ace.report_snoops();
    $display(
        "flips: %0d of %0d to non-coherent with writes in flight, %0d snoops on held lines during applies, worst %0d cycles",
        flips_with_writes, Flips, drain_snoops, worst_apply);
    if (flips_with_writes == 0)
      tb_fail("no flip to non-coherent had writes to the window in flight");
    if (drain_snoops == 0) tb_fail("no snoop reached a held line during an apply");
  endtask
endclass

// ERR_COUNT SATURATION
// Read beats of lines whose interconnect reads fail count one event each
// (code 7). Passes of 128 and 136 reads of 256 beats take the count past
// 0xFFFF while port 1 adds decode errors, so two units report around the
// crossing.
// The count must stop at 0xFFFF and start again from zero after a clear.
class hb_tb_hunt_err_count_saturate_test extends hb_tb_error_log_test;
  localparam bit [31:0] ErrorBase = 32'h1000_8000;
  localparam bit [31:0] NoWindow = 32'h0800_0000;
  localparam int ErrorLines = 32;
  localparam int ReadsPerPass = 128;

  bit decode_sent;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  // Decode errors from port 1 start a few events short of the limit, while
  // read errors still arrive.
  task decode_errors_at(int unsigned events, int count);
    while (env.model.err_events < events) @(posedge env.sys.clk);
    for (int index = 0; index < count; index++) begin
      hb_tb_burst item;
      item = env.make_burst(1, 4'(4 + index % 4), NoWindow + 32'(64 * index), 0, 3, BURST_INCR);
      item.aw_delay = env.rng.range(0, 3);
      env.send(1, item);
    end
    decode_sent = 1;
  endtask

  task read_pass(int reads, int decode_errors);
    hb_tb_read sent[$];
    for (int count = 0; count < reads; count++) begin
      int port = count % 2;
      hb_tb_read read = env.make_read(port, 4'(count % 4), ErrorBase, 8'd255, 3, BURST_INCR);
      sent.push_back(read);
      env.send_read(port, read);
    end
    decode_sent = decode_errors == 0;
    if (decode_errors != 0) begin
      fork
        decode_errors_at(32'hFFFF - 32'(decode_errors / 2), decode_errors);
      join_none
    end
    env.wait_reads(400_000);
    wait (decode_sent);
    env.wait_responses(50_000);
    wait_until_quiet(20_000);
    foreach (sent[index]) begin
      foreach (sent[index].resp[beat])
      if (sent[index].resp[beat] != RESP_SLVERR)
        tb_fail($sformatf(
                "RRESP %0d on beat %0d of %s", sent[index].resp[beat], beat, sent[index].describe()
                ));
    end
  endtask

  function int unsigned expected_count();
    return (env.model.err_events > 32'hFFFF) ? 32'hFFFF : env.model.err_events;
  endfunction

  task compare_count(string what);
    bit [31:0] count;
    env.cycles(8);
    env.apb.read_ok(REG_ERR_COUNT, count);
    $display("%s: ERR_COUNT %0d, %0d events (%s)", what, count[15:0], env.model.err_events,
             env.model.error_summary());
    if (32'(count[15:0]) != expected_count())
      tb_fail($sformatf("%s: ERR_COUNT %0d, expected %0d", what, count[15:0], expected_count()));
  endtask

  virtual task body();
    bit [31:0] info;
    bit [31:0] addr;
    env.watchdog_limit = 600_000;
    env.setup();
    start_monitor();
    for (int line = 0; line < ErrorLines; line++) env.ace.inject_error(ErrorBase + 32'(64 * line));

    // Below the limit the count is exact
    read_pass(ReadsPerPass, 0);
    compare_count("first pass");
    if (env.model.err_events != 32'(ReadsPerPass * 256))
      tb_fail($sformatf(
              "first pass: %0d events counted by the monitor, the stimulus gives %0d",
              env.model.err_events,
              ReadsPerPass * 256
              ));

    // Across the limit, with decode errors from the ingress
    read_pass(ReadsPerPass + 8, 40);
    compare_count("second pass");
    if (env.model.err_events <= 32'hFFFF) tb_fail("the events did not pass 0xFFFF");
    // No unit finds two events in one cycle here, so OVERFLOW stays clear
    env.apb.read_ok(REG_ERR_INFO, info);
    if (!info[0] || info[7:4] != 4'(ERR_READ_RESP) || info[16])
      tb_fail($sformatf("ERR_INFO %08h, expected the first read error without OVERFLOW", info));

    // Saturated count holds
    read_pass(2, 4);
    compare_count("after saturation");

    // A clear starts the count again
    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'hF);
    env.model.error_clear();
    env.ace.err_lines.delete();
    begin
      hb_tb_burst item = env.make_burst(0, 4'h3, NoWindow + 32'h40, 1, 3, BURST_INCR);
      env.send(0, item);
    end
    env.wait_responses();
    compare_count("after the clear");
    env.apb.read_ok(REG_ERR_INFO, info);
    env.apb.read_ok(REG_ERR_ADDR, addr);
    if (info[0] != 1'b1 || info[7:4] != 4'(ERR_DECODE) || info[8] != 1'b0 ||
        info[15:12] != 4'h3 || info[16] != 1'b0 || addr != NoWindow + 32'h40)
      tb_fail($sformatf(
              "ERR_INFO %08h ERR_ADDR %08h after the clear and one decode error", info, addr));
    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'hF);
    env.model.error_clear();
    env.drain_and_check();
    env.expect_no_error();
  endtask
endclass

// TEST SELECTION
function automatic hb_tb_test create_hunt_test(string name, hb_tb_env env);
  case (name)
    "hunt_snoop_storm": begin
      hb_tb_hunt_system_test test = new(env, HUNT_SNOOP_STORM);
      return test;
    end
    "hunt_long_latency": begin
      hb_tb_hunt_system_test test = new(env, HUNT_LONG_LATENCY);
      return test;
    end
    "hunt_port_toggle": begin
      hb_tb_hunt_system_test test = new(env, HUNT_PORT_TOGGLE);
      return test;
    end
    "hunt_quiesce": begin
      hb_tb_hunt_system_test test = new(env, HUNT_QUIESCE);
      return test;
    end
    "hunt_evict": begin
      hb_tb_hunt_system_test test = new(env, HUNT_EVICT);
      return test;
    end
    "hunt_combined": begin
      hb_tb_hunt_system_test test = new(env, HUNT_COMBINED);
      return test;
    end
    "hunt_reset_apply": begin
      hb_tb_hunt_reset_apply_test test = new(env);
      return test;
    end
    "hunt_flip_hammer": begin
      hb_tb_hunt_flip_hammer_test test = new(env);
      return test;
    end
    "hunt_err_count_saturate": begin
      hb_tb_hunt_err_count_saturate_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
