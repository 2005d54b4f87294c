typedef enum int {
  APPLY_SWITCHED,
  APPLY_REJECTED,
  APPLY_ABORTED
} hb_tb_apply_outcome_e;

// RECONFIGURATION TEST BASE
// The test keeps its own copy of the shadow registers (shadow) and of the
// active table (env.windows), and decides from them which ports an apply
// affects and whether it must be rejected.
class hb_tb_reconfig_test extends hb_tb_directed_test;
  // An affected port may still take an AW in the cycles after the APPLY
  // write, before its stop takes effect. Those AWs use the old table, and
  // the model switches to the new one after them.
  localparam int StopCycles = 2;
  // The resume and APPLY_DONE may be a cycle or two apart.
  localparam int ResumeSlack = 2;
  localparam int ApplyTarget = 256;

  hb_tb_window_t        shadow         [TB_WINDOWS];
  bit            [ 1:0] shadow_enable;
  hb_tb_window_t        staged         [TB_WINDOWS];
  bit            [ 1:0] staged_enable;

  // LAST APPLY
  bit            [ 1:0] affected_ports;
  bit                   expect_overlap;
  bit            [ 7:0] epoch_before;
  longint               apply_cycle;
  longint               end_cycle;
  int                   apply_time;
  bit            [31:0] end_status;
  int                   worst_apply;

  // PORT WATCH
  bit                   watching;
  longint               refused_cycles [         $];
  longint               accepted_cycles[         $];

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  // TABLE RULES
  function bit same_window(hb_tb_window_t first, hb_tb_window_t second);
    return first.base_page == second.base_page && first.limit_page == second.limit_page &&
        first.enable == second.enable && first.coherent == second.coherent &&
        first.strict == second.strict && first.port_mask == second.port_mask;
  endfunction

  function bit [1:0] ports_affected(hb_tb_window_t next[TB_WINDOWS], bit [1:0] next_enable);
    bit [1:0] ports;
    ports = env.port_enable ^ next_enable;
    for (int index = 0; index < TB_WINDOWS; index++) begin
      if (!same_window(env.windows[index], next[index]))
        ports = ports | env.windows[index].port_mask | next[index].port_mask;
    end
    return ports;
  endfunction

  function bit overlapping(hb_tb_window_t table_windows[TB_WINDOWS]);
    for (int first = 0; first < TB_WINDOWS; first++) begin
      for (int second = first + 1; second < TB_WINDOWS; second++) begin
        if (table_windows[first].enable && table_windows[second].enable &&
            table_windows[first].base_page <= table_windows[second].limit_page &&
            table_windows[second].base_page <= table_windows[first].limit_page)
          return 1;
      end
    end
    return 0;
  endfunction

  // SETUP
  task base_setup(int idle_cycles = 8);
    env.setup(idle_cycles);
    sync_shadow();
  endtask

  function void sync_shadow();
    shadow = env.windows;
    shadow_enable = env.port_enable;
  endfunction

  // Loads a table with no traffic running, through the shared apply step.
  task idle_apply(hb_tb_window_t next[TB_WINDOWS], bit [1:0] next_enable);
    env.windows = next;
    env.port_enable = next_enable;
    env.apply_config();
    sync_shadow();
  endtask

  task set_irq_enable(bit error_too);
    bit [31:0] mask;
    mask = 32'h1 << IRQ_APPLY_DONE;
    if (error_too) mask = mask | (32'h1 << IRQ_ERROR) | (32'h1 << IRQ_DROP) | (32'h1 << IRQ_FATAL);
    env.apb.write_ok(REG_IRQ_ENABLE, mask);
  endtask

  task check_error(int code, int port, bit [3:0] id, bit check_source, bit [31:0] addr,
                   bit check_addr);
    set_irq_enable(1);
    env.expect_error(code, port, id, check_source, addr, check_addr);
    set_irq_enable(0);
  endtask

  task finish_reconfig();
    env.apb.write_ok(REG_EVICT, {10'b0, 6'd4, 16'd8});
    set_irq_enable(1);
    finish_clean();
  endtask

  // SHADOW WRITES
  task stage(hb_tb_window_t next[TB_WINDOWS], bit [1:0] next_enable);
    for (int index = 0; index < TB_WINDOWS; index++) begin
      bit [11:0] offset;
      if (same_window(shadow[index], next[index])) continue;
      offset = REG_WIN_SHADOW + 12'(16 * index);
      env.apb.write_ok(offset, {next[index].base_page, 12'b0});
      env.apb.write_ok(offset + 4, {next[index].limit_page, 12'b0});
      env.apb.write_ok(offset + 8, env.attr_word(next[index]));
      shadow[index] = next[index];
    end
    if (next_enable != shadow_enable) begin
      env.apb.write_ok(REG_PORT_ENABLE, {30'b0, next_enable});
      shadow_enable = next_enable;
    end
  endtask

  // APPLY
  // Everything that can be done ahead of the APPLY write, so the write
  // itself can follow a traffic event closely.
  task prepare_apply();
    bit [31:0] value;
    set_irq_enable(0);
    env.apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_APPLY_DONE);
    env.apb.read_ok(REG_STATUS, value);
    if (value[0]) tb_fail("APPLY_BUSY set before the APPLY write");
    epoch_before = value[23:16];
    staged = shadow;
    staged_enable = shadow_enable;
    affected_ports = ports_affected(staged, staged_enable);
    expect_overlap = overlapping(staged);
  endtask

  task issue_apply(bit switch_expected);
    bit slverr;
    if (env.sys.irq !== 1'b0) tb_fail("irq high before the APPLY write");
    env.apb.write(REG_CTRL, 32'h1, slverr);
    apply_cycle = env.sys.cycle - 2;
    if (slverr) tb_fail("APPLY write answered PSLVERR with no apply running");
    if (switch_expected && !expect_overlap) begin
      fork
        switch_model();
      join_none
    end
  endtask

  task start_apply(bit switch_expected = 1);
    prepare_apply();
    issue_apply(switch_expected);
  endtask

  task switch_model();
    hb_tb_window_t next[TB_WINDOWS];
    bit [1:0] next_enable;
    next = staged;
    next_enable = staged_enable;
    repeat (StopCycles) @(negedge env.sys.clk);
    env.model.set_config(next, next_enable);
  endtask

  // The end of an apply is the first cycle with irq high, because only
  // APPLY_DONE is enabled while an apply runs.
  task wait_apply_end(int limit);
    bit [31:0] value;
    int waited = 0;
    do begin
      @(posedge env.sys.clk);
      waited++;
      if (waited > limit)
        tb_fail($sformatf("apply not finished %0d cycles after the APPLY write", limit));
    end while (env.sys.irq !== 1'b1);
    end_cycle  = env.sys.cycle;
    apply_time = int'(end_cycle - apply_cycle);
    env.apb.read_ok(REG_STATUS, end_status);
    if (end_status[0]) tb_fail("APPLY_DONE set while STATUS.APPLY_BUSY is still high");
    env.apb.read_ok(REG_IRQ_STATUS, value);
    if (!value[IRQ_APPLY_DONE]) tb_fail("irq rose without IRQ_STATUS.APPLY_DONE");
    env.apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_APPLY_DONE);
  endtask

  task finish_apply(hb_tb_apply_outcome_e expected, string what);
    bit rejected;
    bit aborted;
    bit [7:0] epoch;
    rejected = end_status[1];
    aborted = end_status[2];
    epoch = end_status[23:16];
    case (expected)
      APPLY_SWITCHED: begin
        if (rejected || aborted)
          tb_fail($sformatf("%s: STATUS %08h, expected a completed apply", what, end_status));
        if (epoch != epoch_before + 8'd1)
          tb_fail($sformatf("%s: EPOCH %0d, expected %0d", what, epoch, epoch_before + 8'd1));
        env.windows = staged;
        env.port_enable = staged_enable;
      end
      APPLY_REJECTED: begin
        if (!rejected || aborted)
          tb_fail($sformatf("%s: STATUS %08h, expected APPLY_REJECTED", what, end_status));
        if (epoch != epoch_before) tb_fail($sformatf("%s: EPOCH moved on a rejected apply", what));
      end
      default: begin
        if (!aborted || rejected)
          tb_fail($sformatf("%s: STATUS %08h, expected APPLY_ABORTED", what, end_status));
        if (epoch != epoch_before) tb_fail($sformatf("%s: EPOCH moved on an aborted apply", what));
      end
    endcase
    if (apply_time > worst_apply && expected == APPLY_SWITCHED) worst_apply = apply_time;
    if (expected != APPLY_REJECTED) check_stopped(what);
    check_active(what);
  endtask

  // An affected port takes no AW between its stop and the resume.
  function void check_stopped(string what);
    foreach (env.model.writes[index]) begin
      hb_tb_write write = env.model.writes[index];
      if (!affected_ports[write.port]) continue;
      if (write.aw_cycle > apply_cycle + longint'(StopCycles) &&
          write.aw_cycle < end_cycle - longint'(ResumeSlack))
        tb_fail($sformatf(
                "%s: affected port %0d accepted an AW %0d cycles after the APPLY write, apply ended after %0d (%s)",
                what,
                write.port,
                write.aw_cycle - apply_cycle,
                apply_time,
                write.describe()
                ));
    end
  endfunction

  task check_active(string what);
    bit [31:0] value;
    for (int index = 0; index < TB_WINDOWS; index++) begin
      bit [11:0] offset;
      offset = REG_WIN_ACTIVE + 12'(16 * index);
      env.apb.read_ok(offset, value);
      if (value[31:12] != env.windows[index].base_page)
        tb_fail($sformatf("%s: active WIN_BASE[%0d] %08h", what, index, value));
      env.apb.read_ok(offset + 4, value);
      if (value[31:12] != env.windows[index].limit_page)
        tb_fail($sformatf("%s: active WIN_LIMIT[%0d] %08h", what, index, value));
      env.apb.read_ok(offset + 8, value);
      if (value[5:0] != env.attr_word(env.windows[index]) [5:0])
        tb_fail($sformatf("%s: active WIN_ATTR[%0d] %08h", what, index, value));
    end
    env.apb.read_ok(REG_PORT_ENABLE, value);
    if (value[17:16] != env.port_enable)
      tb_fail($sformatf(
              "%s: active PORT_ENABLE %02b, expected %02b", what, value[17:16], env.port_enable));
  endtask

  task apply_and_check(hb_tb_apply_outcome_e expected, string what, int limit = 4_000);
    start_apply(expected == APPLY_SWITCHED);
    wait_apply_end(limit);
    finish_apply(expected, what);
  endtask

  // TRAFFIC
  // Full-line strictly ordered writes on both ports into window 0, as in the
  // throughput measurement.
  task stream(int bursts, bit [31:0] base0, bit [31:0] base1);
    for (int count = 0; count < bursts; count++) begin
      env.send(0, env.make_burst(0, 4'h0, base0 + 32'(64 * count), 7, 3, BURST_INCR));
      env.send(1, env.make_burst(1, 4'h1, base1 + 32'(64 * count), 7, 3, BURST_INCR));
    end
  endtask

  function longint bytes_sent();
    return env.dev[0].w_bytes + env.dev[1].w_bytes;
  endfunction

  task wait_bytes(longint target, int limit = 20_000);
    int waited = 0;
    while (bytes_sent() < target) begin
      env.cycles(1);
      waited++;
      if (waited > limit) tb_fail($sformatf("traffic stalled below %0d bytes", target));
    end
  endtask

  task wait_aw_count(int port, longint count, int limit = 20_000);
    int waited = 0;
    while (env.dev[port].aw_count < count) begin
      env.cycles(1);
      waited++;
      if (waited > limit) tb_fail($sformatf("port %0d stalled below %0d AWs", port, count));
    end
  endtask

  // Burst in a fixed region, independent of the table in force, so bursts
  // queued before an apply may decode differently after it.
  function hb_tb_burst region_burst(int port, bit [31:0] region, bit [3:0] id);
    hb_tb_rng rng = env.dev[port].rng;
    bit [31:0] base;
    bit [31:0] addr;
    bit [2:0] size;
    bit [1:0] burst;
    bit [7:0] len;
    int unsigned nbytes;
    base = region + 32'(port * 32'h800);
    if (rng.chance(15)) base = base + 32'h1000;
    size   = rng.chance(60) ? 3'd3 : 3'(rng.range(0, 3));
    nbytes = 1 << size;
    addr   = base + 32'(64 * rng.range(0, 15)) + 32'(rng.range(0, 63));
    if (rng.chance(20)) begin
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
      while ((addr & ~32'(nbytes - 1)) + (int'(len) + 1) * nbytes > base + 32'h800 && len > 0)
      len--;
    end
    return env.make_burst(port, id, addr, len, size, burst, int'(rng.range(0, 2)));
  endfunction

  // PORT WATCH
  // Records every cycle in which a port offers an AW, accepted or not.
  task watch_port(int port);
    refused_cycles.delete();
    accepted_cycles.delete();
    while (watching) begin
      @(posedge env.sys.clk);
      if (env.dev[port].vif.awvalid === 1'b1) begin
        if (env.dev[port].vif.awready === 1'b1) accepted_cycles.push_back(env.sys.cycle);
        else refused_cycles.push_back(env.sys.cycle);
      end
    end
  endtask

  function int count_between(longint cycles[$], longint first, longint last);
    int count = 0;
    foreach (cycles[index]) if (cycles[index] >= first && cycles[index] <= last) count++;
    return count;
  endfunction

  function int port_aw_between(int port, longint first, longint last);
    int count = 0;
    foreach (env.model.writes[index]) begin
      hb_tb_write write = env.model.writes[index];
      if (write.port == port && write.aw_cycle >= first && write.aw_cycle <= last) count++;
    end
    return count;
  endfunction
endclass

// RANDOM RECONFIGURATION UNDER TRAFFIC
// Both ports write into five regions while the table is changed at random
// points. Each burst must decode with the table in force when its AW was
// accepted. An unaffected port decodes the same under either table, because
// every window that lists it is unchanged and enabled windows never
// overlap, so the model may switch at any point for it.
class hb_tb_reconfig_random_test extends hb_tb_reconfig_test;
  localparam int Bursts = 140;
  localparam int Applies = 8;
  bit [31:0] regions[5] = '{
      32'h1000_0000,
      32'h2000_0000,
      32'h3000_0000,
      32'h4000_0000,
      32'h5000_0000
  };

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function int pick_region(hb_tb_rng rng);
    int unsigned draw;
    draw = rng.range(0, 99);
    if (draw < 30) return 0;
    if (draw < 55) return 1;
    if (draw < 65) return 2;
    if (draw < 85) return 3;
    return 4;
  endfunction

  function void mutate(ref hb_tb_window_t next[TB_WINDOWS], ref bit [1:0] next_enable);
    int changes;
    next = env.windows;
    next_enable = env.port_enable;
    changes = int'(env.rng.range(1, 3));
    repeat (changes) begin
      int index;
      int port;
      index = int'(env.rng.range(0, 4));
      port  = int'(env.rng.range(0, 1));
      case (env.rng.range(
          0, 6
      ))
        0: next[index].strict = !next[index].strict;
        1: next[index].coherent = !next[index].coherent;
        2: next[index].enable = !next[index].enable;
        3: next[index].port_mask = 2'(env.rng.range(1, 3));
        4: next[index].limit_page = next[index].base_page + 20'(env.rng.chance(50) ? 0 : 1);
        5: next_enable[port] = !next_enable[port];
        default: next[index].strict = !next[index].strict;
      endcase
    end
    if (next_enable == 0) next_enable[env.rng.range(0, 1)] = 1'b1;

    // A window over window 6 makes the shadow table illegal
    if (env.rng.chance(15)) next[8] = '{20'h70000, 20'h70000, 1, 1, 0, 2'b11};
  endfunction

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    bit [1:0] next_enable;
    int switched = 0;
    int rejected = 0;
    env.watchdog_limit = 300_000;
    for (int port = 0; port < TB_PORTS; port++) begin
      env.dev[port].aw_gap_pct  = 20;
      env.dev[port].w_gap_pct   = 10;
      env.dev[port].b_ready_pct = 80;
    end
    env.ace.ar_ready_pct = 90;
    env.ace.aw_ready_pct = 90;
    env.ace.w_ready_pct = 90;
    env.ace.pass_dirty_pct = 20;
    base_setup(8);

    // A drain of serial WriteNoSnoops may run long here, and an abort would
    // hide which table a resumed AW used.
    env.apb.write_ok(REG_DRAIN_TIMEOUT, 32'hFFFF);

    for (int count = 0; count < Bursts; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        hb_tb_burst item;
        item = region_burst(port, regions[pick_region(env.dev[port].rng)],
                            4'(env.dev[port].rng.range(0, 3)));
        if (env.dev[port].rng.chance(20)) begin
          item.w_first  = 1;
          item.aw_delay = env.dev[port].rng.range(0, 6);
        end
        env.send(port, item);
      end
    end

    for (int round = 0; round < Applies; round++) begin
      string what;
      env.cycles(int'(env.rng.range(100, 500)));
      mutate(next, next_enable);
      stage(next, next_enable);
      what = $sformatf("random apply %0d", round);
      if (overlapping(shadow)) begin
        apply_and_check(APPLY_REJECTED, what, 20_000);
        rejected++;
      end else begin
        apply_and_check(APPLY_SWITCHED, what, 20_000);
        switched++;
      end
      $display("%s: affected ports %02b, %s after %0d cycles, %0d bursts left", what,
               affected_ports, expect_overlap ? "rejected" : "switched", apply_time,
               env.dev[0].aw_queue.size() + env.dev[1].aw_queue.size());
    end
    $display("random applies: %0d switched, %0d rejected, longest %0d cycles", switched, rejected,
             worst_apply);
    $display("apply time: longest %0d cycles over %0d applies (reconfig_random, backpressure)",
             worst_apply, switched);
    if (switched == 0) tb_fail("no apply switched");

    env.drain_and_check(40_000);
  endtask
endclass

// APPLY TIME UNDER FULL WRITE TRAFFIC
class hb_tb_apply_time_test extends hb_tb_reconfig_test;
  localparam int Bursts = 120;
  localparam int LongBeats = 64;
  // The bound holds for bursts up to 116 beats, because a longer burst
  // adds only its beats beyond 16 to the youngest-line chain.
  localparam int LongBurstBound = 256;

  hb_tb_window_t base_windows[TB_WINDOWS];
  bit [31:0] next_base;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task one_case(string name, hb_tb_window_t next[TB_WINDOWS], bit [1:0] next_enable);
    longint start_bytes;
    idle_apply(base_windows, 2'b11);
    start_bytes = bytes_sent();
    stream(Bursts, next_base, next_base + 32'h8000);
    next_base = next_base + 32'h2000;
    stage(next, next_enable);
    wait_bytes(start_bytes + 2 * Bursts * 64 / 3);
    apply_and_check(APPLY_SWITCHED, name, 2_000);
    $display("apply time: %0d cycles (%s)", apply_time, name);
    if (apply_time > ApplyTarget)
      tb_fail($sformatf("apply time %0d cycles above %0d (%s)", apply_time, ApplyTarget, name));
    env.apb.write_ok(REG_IRQ_ENABLE, 0);
    env.drain_and_check(40_000);
  endtask

  task long_burst_case();
    hb_tb_window_t next[TB_WINDOWS];
    hb_tb_write long_write;
    bit [31:0] long_addr;
    longint start_bytes;
    int waited;
    idle_apply(base_windows, 2'b11);
    next = base_windows;
    next[0].strict = 0;
    stage(next, 2'b11);
    start_bytes = bytes_sent();
    long_addr   = next_base + 32'h4000;
    for (int count = 0; count < Bursts; count++) begin
      env.send(0, env.make_burst(0, 4'h0, next_base + 32'(64 * count), 7, 3, BURST_INCR));
      env.send(1, env.make_burst(1, 4'h1, next_base + 32'h8000 + 32'(64 * count), 7, 3, BURST_INCR
               ));
      if (count == Bursts / 3)
        env.send(0, env.make_burst(0, 4'h0, long_addr, 8'(LongBeats - 1), 3, BURST_INCR));
    end
    prepare_apply();

    waited = 0;
    long_write = find_write(0, long_addr);
    while (long_write == null) begin
      @(negedge env.sys.clk);
      waited++;
      if (waited > 20_000) tb_fail("long burst never accepted");
      long_write = find_write(0, long_addr);
    end
    issue_apply(1);
    wait_apply_end(2_000);
    finish_apply(APPLY_SWITCHED, "long burst");
    $display("apply time: %0d cycles (%0d-beat burst accepted %0d cycles before the apply)",
             apply_time, LongBeats, apply_cycle - long_write.aw_cycle);

    // Taken only when the port owed no beats
    foreach (env.model.writes[index]) begin
      hb_tb_write write = env.model.writes[index];
      if (write.port != 0 || write.seq >= long_write.seq) continue;
      if (write.w_done_cycle < 0 || write.w_done_cycle > long_write.aw_cycle)
        tb_fail(
            $sformatf(
            "%0d-beat AW accepted while port 0 still owed beats of %s", LongBeats, write.describe()
            ));
    end
    if (apply_time > LongBurstBound)
      tb_fail($sformatf(
              "apply time %0d cycles with a %0d-beat burst, bound %0d",
              apply_time,
              LongBeats,
              LongBurstBound
              ));
    env.apb.write_ok(REG_IRQ_ENABLE, 0);
    env.drain_and_check(40_000);
  endtask

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    if (tb_skip(hb_pkg::NUM_LINES < 32,
                "the 256-cycle apply figure counts on 32 line buffers"))
      return;
    env.watchdog_limit = 200_000;
    base_setup(8);
    base_windows = env.windows;
    next_base = 32'h1000_0000;

    next = base_windows;
    next[0].strict = 0;
    one_case("window 0 strict to relaxed", next, 2'b11);

    next = base_windows;
    one_case("port 1 disabled", next, 2'b01);
    check_error(ERR_PORT_DISABLED, 1, 4'h1, 1, 0, 0);

    next = base_windows;
    next[0].coherent = 0;
    one_case("window 0 coherent to non-coherent", next, 2'b11);

    long_burst_case();
    $display("longest apply: %0d cycles", worst_apply);
    set_irq_enable(1);
    env.expect_no_error();
  endtask
endclass

// UNAFFECTED PORT
// An apply changes only window 4, which lists port 0 alone. Port 1 offers an
// AW every other cycle into lines it already owns and must take every one of
// them while the apply runs. Port 1 writes only the first 48 bytes of each
// line, so no line is ever fully written and none is written back.
class hb_tb_port_unaffected_test extends hb_tb_reconfig_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    bit [31:0] value;
    bit [31:0] port1_base;
    int refused;
    int accepted;
    if (tb_skip(TB_WINDOWS < 16, "changes window 4")) return;
    env.watchdog_limit = 60_000;
    base_setup(0);
    port1_base = 32'h2000_0800;

    // Port 1 takes ownership of four lines
    for (int line = 0; line < 4; line++) begin
      env.send(1, env.make_burst(1, 4'h0, port1_base + 32'(64 * line), 1, 3, BURST_INCR));
    end
    env.wait_responses();

    next = env.windows;
    next[4].strict = 0;
    stage(next, 2'b11);
    for (int count = 0; count < 300; count++) begin
      hb_tb_burst item;
      item = env.make_burst(
          1,
          4'(count % 4),
          port1_base + 32'(64 * (count % 4)) + 32'(8 * ((count / 4) % 6)),
          0,
          3,
          BURST_INCR
      );
      item.w_first = 1;
      item.aw_delay = 1;
      env.send(1, item);
    end
    for (int count = 0; count < 12; count++) begin
      env.send(0, env.make_burst(0, 4'h2, 32'h5000_0000 + 32'(64 * count), 7, 3, BURST_INCR));
    end
    watching = 1;
    fork
      watch_port(1);
    join_none
    wait_aw_count(0, 6);
    wait_aw_count(1, 40);
    prepare_apply();
    if (affected_ports != 2'b01) tb_fail("test error: the change must affect port 0 only");
    issue_apply(1);
    env.apb.read_ok(REG_STATUS, value);
    if (!value[0]) tb_fail("apply ended before the port status could be read");
    if (value[4] !== 1'b1 || value[5] !== 1'b0)
      tb_fail($sformatf("PORT_STOPPED %02b during an apply affecting port 0 only", value[5:4]));
    wait_apply_end(2_000);
    watching = 0;
    env.cycles(2);
    finish_apply(APPLY_SWITCHED, "window 4 only");
    if (count_between(refused_cycles, apply_cycle - 40, apply_cycle - 1) != 0)
      tb_fail("test error: port 1 was already held before the apply");
    refused  = count_between(refused_cycles, apply_cycle, end_cycle);
    accepted = count_between(accepted_cycles, apply_cycle, end_cycle);
    $display("port 1 during the apply (%0d cycles): %0d AW accepted, %0d refused", apply_time,
             accepted, refused);
    if (accepted == 0) tb_fail("port 1 offered no AW during the apply");
    if (refused != 0) begin
      string offsets = "";
      foreach (refused_cycles[index]) begin
        if (refused_cycles[index] >= apply_cycle && refused_cycles[index] <= end_cycle)
          offsets = {offsets, $sformatf(" %0d", refused_cycles[index] - apply_cycle)};
      end
      tb_fail($sformatf(
              "port 1 refused an offered AW in %0d cycles of an apply it is not part of, at cycles%s after the APPLY write",
              refused,
              offsets
              ));
    end
    finish_reconfig();
  endtask
endclass

// COHERENT TO NON-COHERENT SWAP
// Window 2 (coherent) is disabled and window 7 (non-coherent, same range)
// enabled in one apply while lines of window 2 are held dirty. A
// non-coherent write to those bytes afterwards must not be overwritten by a
// stale WriteBack.
class hb_tb_coherent_to_noncoherent_swap_test extends hb_tb_reconfig_test;
  localparam int Lines = 8;
  localparam bit [31:0] Base = 32'h3000_0000;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function int held_in_range();
    int count = 0;
    foreach (env.ace.owner[line]) begin
      if (env.ace.owner[line] == OWNER_BRIDGE && line >= line_of(
              Base
          ) && line < line_of(
              Base + 32'h1_0000
          ))
        count++;
    end
    return count;
  endfunction

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    hb_tb_burst late[$];
    bit [7:0] image[bit [31:0]];
    int held;
    if (tb_skip(hb_pkg::NUM_LINES < 32, "needs 16 held lines in one window")) return;
    env.watchdog_limit = 60_000;
    base_setup(0);
    next = env.windows;
    next[2] = '{20'h30000, 20'h3000F, 1, 1, 1, 2'b11};
    next[7] = '{20'h30000, 20'h3000F, 0, 0, 1, 2'b11};
    idle_apply(next, 2'b11);

    // Dirty partial lines of window 2, held with idle eviction off
    for (int line = 0; line < Lines; line++) begin
      env.send(0, env.make_burst(0, 4'h1, Base + 32'(64 * line), 1, 3, BURST_INCR));
      env.send(1, env.make_burst(1, 4'h2, Base + 32'h800 + 32'(64 * line) + 32'h20, 1, 3, BURST_INCR
               ));
    end
    env.wait_responses();
    held = held_in_range();
    if (held != 2 * Lines)
      tb_fail($sformatf("%0d lines of window 2 held before the apply, expected %0d", held, 2 * Lines
              ));

    // More writes in flight at the apply
    for (int line = 0; line < Lines; line++) begin
      env.send(0, env.make_burst(0, 4'h1, Base + 32'h400 + 32'(64 * line), 7, 3, BURST_INCR, 1));
    end
    next[2].enable = 0;
    next[7].enable = 1;
    stage(next, 2'b11);
    wait_aw_count(0, longint'(Lines) + 2);
    apply_and_check(APPLY_SWITCHED, "window 2 to window 7", 4_000);
    $display("apply time: %0d cycles (coherent window swapped for non-coherent)", apply_time);
    held = held_in_range();
    if (held != 0)
      tb_fail($sformatf(
              "%0d lines of the disabled coherent window still held after the switch", held));

    // Same bytes again, now non-coherent
    for (int line = 0; line < Lines; line++) begin
      late.push_back(env.make_burst(0, 4'h1, Base + 32'(64 * line), 1, 3, BURST_INCR));
      late.push_back(env.make_burst(
                     1, 4'h2, Base + 32'h800 + 32'(64 * line) + 32'h20, 1, 3, BURST_INCR));
      late.push_back(env.make_burst(0, 4'h1, Base + 32'h400 + 32'(64 * line), 7, 3, BURST_INCR));
    end
    foreach (late[index]) begin
      env.send(late[index].port, late[index]);
      apply_burst(late[index], image);
    end
    env.wait_responses();

    // Give any line still held a chance to write back before the check
    env.apb.write_ok(REG_EVICT, {10'b0, 6'd4, 16'd8});
    env.cycles(500);
    finish_reconfig();
    compare_image(image, "non-coherent writes after the swap");
  endtask
endclass

// OVERLAPPING SHADOW WINDOWS
class hb_tb_overlap_reject_test extends hb_tb_reconfig_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    if (tb_skip(TB_WINDOWS < 16, "stages window 8")) return;
    env.watchdog_limit = 80_000;
    for (int port = 0; port < TB_PORTS; port++) env.dev[port].aw_gap_pct = 10;
    base_setup(8);
    for (int count = 0; count < 60; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        env.send(port, random_burst(port, int'(env.rng.range(0, 3)), 16, 4'(env.rng.range(0, 3)), 0
                 ));
      end
    end

    next = env.windows;
    next[0].strict = 0;
    next[8] = '{20'h20008, 20'h20010, 1, 1, 0, 2'b11};
    stage(next, 2'b11);
    if (!overlapping(shadow)) tb_fail("test error: shadow table does not overlap");
    wait_aw_count(0, 20);
    apply_and_check(APPLY_REJECTED, "overlap", 500);
    $display("overlapping apply rejected after %0d cycles", apply_time);
    check_error(11, 0, 0, 0, 0, 0);

    // Remove the overlap and apply again
    next[8].enable = 0;
    stage(next, 2'b11);
    apply_and_check(APPLY_SWITCHED, "overlap removed", 4_000);
    $display("apply after the rejected one completed in %0d cycles", apply_time);
    finish_reconfig();
  endtask
endclass

// SHADOW WRITES DURING AN APPLY
class hb_tb_shadow_write_during_apply_test extends hb_tb_reconfig_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task refused_write(bit [11:0] addr, bit [31:0] data, string what);
    bit slverr;
    env.apb.write(addr, data, slverr);
    if (!slverr) tb_fail($sformatf("%s during APPLY_BUSY not refused with PSLVERR", what));
  endtask

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    hb_tb_window_t before_shadow[TB_WINDOWS];
    bit [31:0] value;
    bit [31:0] status_before;
    bit [31:0] status_after;
    env.watchdog_limit = 60_000;
    base_setup(0);
    stream(60, 32'h1000_0000, 32'h1000_8000);
    next = env.windows;
    next[0].coherent = 0;
    next[1].strict = 1;
    stage(next, 2'b11);
    before_shadow = shadow;
    wait_bytes(2 * 20 * 64);

    start_apply();
    env.apb.read_ok(REG_STATUS, status_before);
    refused_write(REG_WIN_SHADOW + 12'h30, 32'h4000_5000, "WIN_BASE[3] write");
    refused_write(REG_WIN_SHADOW + 12'h34, 32'h4000_6000, "WIN_LIMIT[3] write");
    refused_write(REG_WIN_SHADOW + 12'h38, 32'h0000_0031, "WIN_ATTR[3] write");
    refused_write(REG_WIN_SHADOW + 12'h08, 32'h0000_0033, "WIN_ATTR[0] write");
    refused_write(REG_PORT_ENABLE, 32'h0000_0001, "PORT_ENABLE write");
    refused_write(REG_CTRL, 32'h0000_0001, "second APPLY");
    env.apb.read_ok(REG_STATUS, status_after);
    if (!status_before[0] || !status_after[0])
      tb_fail($sformatf(
              "apply ended within %0d cycles, too soon to check refused writes",
              env.sys.cycle - apply_cycle
              ));
    wait_apply_end(4_000);
    finish_apply(APPLY_SWITCHED, "with refused writes");
    $display("apply time: %0d cycles (shadow writes refused during the apply)", apply_time);

    // The shadow copy holds the staged values
    for (int index = 0; index < TB_WINDOWS; index++) begin
      bit [11:0] offset;
      offset = REG_WIN_SHADOW + 12'(16 * index);
      env.apb.read_ok(offset, value);
      if (value[31:12] != before_shadow[index].base_page)
        tb_fail($sformatf("shadow WIN_BASE[%0d] %08h after refused writes", index, value));
      env.apb.read_ok(offset + 4, value);
      if (value[31:12] != before_shadow[index].limit_page)
        tb_fail($sformatf("shadow WIN_LIMIT[%0d] %08h after refused writes", index, value));
      env.apb.read_ok(offset + 8, value);
      if (value[5:0] != env.attr_word(before_shadow[index]) [5:0])
        tb_fail($sformatf("shadow WIN_ATTR[%0d] %08h after refused writes", index, value));
    end
    env.apb.read_ok(REG_PORT_ENABLE, value);
    if (value[1:0] != 2'b11)
      tb_fail($sformatf("shadow PORT_ENABLE %02b after a refused write", value[1:0]));
    env.apb.read_ok(REG_STATUS, value);
    if (value[23:16] != epoch_before + 8'd1)
      tb_fail("the refused second APPLY moved EPOCH or started another apply");
    finish_reconfig();
  endtask
endclass

// DRAIN TIMEOUT
class hb_tb_drain_timeout_test extends hb_tb_reconfig_test;
  localparam int Timeout = 8;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    longint start_bytes;
    int resumed;
    if (tb_skip(hb_pkg::NUM_LINES < 32,
                "the 256-cycle apply figure counts on 32 line buffers"))
      return;
    env.watchdog_limit = 80_000;
    base_setup(8);
    env.apb.write_ok(REG_DRAIN_TIMEOUT, 32'(Timeout));
    stream(80, 32'h1000_0000, 32'h1000_8000);
    next = env.windows;
    next[0].strict = 0;
    stage(next, 2'b11);
    wait_bytes(2 * 20 * 64);

    apply_and_check(APPLY_ABORTED, "drain timeout", 500);
    $display("apply aborted after %0d cycles with DRAIN_TIMEOUT %0d", apply_time, Timeout);
    if (apply_time > Timeout + 16)
      tb_fail($sformatf("abort took %0d cycles with DRAIN_TIMEOUT %0d", apply_time, Timeout));
    check_error(12, 0, 0, 0, 0, 0);

    // Old table stays, ports resume, traffic completes exactly once
    env.apb.write_ok(REG_DRAIN_TIMEOUT, 32'd1024);
    env.drain_and_check();
    resumed = port_aw_between(0, end_cycle, env.sys.cycle) +
        port_aw_between(1, end_cycle, env.sys.cycle);
    if (resumed == 0) tb_fail("no AW accepted after the aborted apply");

    // The same shadow table applies with the normal timeout
    start_bytes = bytes_sent();
    stream(60, 32'h1000_2000, 32'h1000_A000);
    wait_bytes(start_bytes + 2 * 20 * 64);
    apply_and_check(APPLY_SWITCHED, "after the abort", 2_000);
    $display("apply time: %0d cycles (after an aborted apply)", apply_time);
    if (apply_time > ApplyTarget)
      tb_fail($sformatf("apply time %0d cycles above %0d", apply_time, ApplyTarget));
    finish_reconfig();
  endtask
endclass

// QUIESCE COMMAND
class hb_tb_quiesce_command_test extends hb_tb_reconfig_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  // First access cycle of the last APB access, in which it is decoded, for
  // comparison with AW and B cycles
  function longint access_cycle();
    return env.sys.cycle - 2;
  endfunction

  virtual task body();
    bit [31:0] value;
    longint quiesce_cycle;
    longint release_cycle;
    longint drained_cycle;
    longint last_b;
    int polls;
    env.watchdog_limit = 80_000;
    env.dev[0].aw_gap_pct = 10;
    env.dev[1].aw_gap_pct = 40;
    base_setup(8);
    for (int count = 0; count < 150; count++) begin
      hb_tb_burst item;
      item = random_burst(0, int'(env.rng.range(0, 1)), 16, 4'(env.rng.range(0, 3)), 0);
      if (env.rng.chance(30)) item.w_first = 1;
      env.send(0, item);
      env.send(1, random_burst(1, int'(env.rng.range(0, 1)), 16, 4'(env.rng.range(0, 3)), 0));
    end
    wait_aw_count(0, 10);

    env.apb.write_ok(REG_QUIESCE, 32'h1);
    quiesce_cycle = access_cycle();
    env.apb.read_ok(REG_STATUS, value);
    if (value[5:4] != 2'b01) tb_fail($sformatf("PORT_STOPPED %02b under QUIESCE 01", value[5:4]));

    // PORT_DRAINED[0] follows the last B of port 0
    polls = 0;
    drained_cycle = -1;
    while (drained_cycle < 0) begin
      longint sample;
      env.apb.read_ok(REG_STATUS, value);
      sample = access_cycle();
      if (value[5:4] != 2'b01) tb_fail($sformatf("PORT_STOPPED %02b under QUIESCE 01", value[5:4]));
      if (value[9]) tb_fail("PORT_DRAINED[1] set with port 1 running");
      if (value[8]) begin
        drained_cycle = sample;
        foreach (env.model.writes[index]) begin
          hb_tb_write write = env.model.writes[index];
          if (write.port == 0 && (write.b_cycle < 0 || write.b_cycle > sample))
            tb_fail($sformatf("PORT_DRAINED[0] set before the B of %s", write.describe()));
        end
      end
      polls++;
      if (polls > 1_000) tb_fail("PORT_DRAINED[0] never set");
    end
    last_b = 0;
    foreach (env.model.writes[index]) begin
      if (env.model.writes[index].port == 0 && env.model.writes[index].b_cycle > last_b)
        last_b = env.model.writes[index].b_cycle;
    end
    $display("port 0 drained %0d cycles after QUIESCE, %0d after its last B",
             drained_cycle - quiesce_cycle, drained_cycle - last_b);
    if (drained_cycle - last_b > 8)
      tb_fail($sformatf("PORT_DRAINED[0] rose %0d cycles after the last B", drained_cycle - last_b
              ));

    // Port 1 keeps going
    env.cycles(300);
    env.apb.write_ok(REG_QUIESCE, 32'h0);
    release_cycle = access_cycle();
    env.apb.read_ok(REG_STATUS, value);
    if (value[5:4] != 2'b00 || value[9:8] != 2'b00)
      tb_fail($sformatf("STATUS %08h after QUIESCE was cleared", value));
    if (port_aw_between(0, quiesce_cycle + 1, release_cycle) != 0)
      tb_fail("port 0 accepted an AW while quiesced");
    if (port_aw_between(1, quiesce_cycle + 1, release_cycle) == 0)
      tb_fail("port 1 accepted no AW while port 0 was quiesced");
    if (env.dev[0].idle()) tb_fail("test error: port 0 had no burst waiting at the release");

    env.wait_responses();
    if (port_aw_between(0, release_cycle, env.sys.cycle) == 0)
      tb_fail("port 0 did not resume after QUIESCE was cleared");
    finish_reconfig();
  endtask
endclass

// PORT DISABLED WITH BURSTS QUEUED
class hb_tb_disable_mid_burst_test extends hb_tb_reconfig_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    hb_tb_write first_disabled;
    bit [7:0] image[bit [31:0]];
    int disabled;
    int unsigned lengths[8] = '{0, 3, 7, 15, 1, 31, 5, 63};
    env.watchdog_limit = 80_000;
    base_setup(8);

    // Port 0 queue, line-disjoint so disabled bursts have their own bytes
    for (int count = 0; count < 32; count++) begin
      hb_tb_burst item;
      bit [7:0] len;
      len = 8'(lengths[count%8]);
      item = env.make_burst(0, 4'(count % 4), 32'h1000_1000 + 32'(512 * count), len, 3, BURST_INCR,
                            count % 3);
      if (count % 5 == 2) item.w_first = 1;
      item.aw_delay = 2;
      env.send(0, item);
    end
    for (int count = 0; count < 60; count++) begin
      env.send(1, random_burst(1, int'(env.rng.range(0, 1)), 16, 4'(env.rng.range(0, 3)), 0));
    end
    next = env.windows;
    stage(next, 2'b10);
    wait_aw_count(0, 6);
    apply_and_check(APPLY_SWITCHED, "port 0 disabled", 4_000);
    $display("apply time: %0d cycles (port 0 disabled with bursts queued)", apply_time);
    wait_port(0, 20_000);

    disabled = 0;
    first_disabled = null;
    foreach (env.model.writes[index]) begin
      hb_tb_write write = env.model.writes[index];
      if (write.port != 0 || write.aw_cycle <= apply_cycle + longint'(StopCycles)) continue;
      expect_resp(write, RESP_SLVERR, $sformatf("burst on the disabled port (%s)", write.describe()
                  ));
      if (first_disabled == null) first_disabled = write;
      disabled++;
    end
    $display("%0d bursts answered on the disabled port", disabled);
    if (disabled < 10) tb_fail($sformatf("only %0d bursts reached the disabled port", disabled));
    check_error(ERR_PORT_DISABLED, 0, first_disabled.id, 1, first_disabled.addr, 1);

    // Enable again
    stage(next, 2'b11);
    apply_and_check(APPLY_SWITCHED, "port 0 enabled", 4_000);
    for (int count = 0; count < 12; count++) begin
      hb_tb_burst item;
      item = env.make_burst(0, 4'h1, 32'h1000_1000 + 32'(512 * count) + 32'h100, 8'(count % 9), 3,
                            BURST_INCR);
      if (count % 3 == 0) item.w_first = 1;
      env.send(0, item);
      apply_burst(item, image);
    end
    wait_port(0, 20_000);
    finish_reconfig();
    compare_image(image, "writes after the port was enabled again");
  endtask
endclass

// RESET IN THE MIDDLE OF AN APPLY
class hb_tb_reset_mid_apply_test extends hb_tb_reconfig_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task expect_reg(bit [11:0] addr, bit [31:0] mask, bit [31:0] expected, string what);
    bit [31:0] value;
    env.apb.read_ok(addr, value);
    if ((value & mask) != expected)
      tb_fail($sformatf(
              "%s reads %08h after reset, expected %08h in mask %08h", what, value, expected, mask
              ));
  endtask

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    hb_tb_burst item;
    hb_tb_write first_write;
    bit [31:0] value;
    longint first_cycle;
    if (tb_skip(hb_pkg::NUM_LINES < 32, "expects the full-size LIMITS reset value")) return;
    env.watchdog_limit = 60_000;
    base_setup(0);
    stream(80, 32'h1000_0000, 32'h1000_8000);
    next = env.windows;
    next[0].coherent = 0;
    next[1].strict = 1;
    stage(next, 2'b01);
    wait_bytes(2 * 30 * 64);

    start_apply();
    env.apb.read_ok(REG_STATUS, value);
    if (!value[0]) tb_fail("apply ended before reset could be asserted in its drain");

    // Reset, with an AW and its data waiting on port 1 for the first cycle
    env.assert_reset();
    shadow = env.windows;
    shadow_enable = 0;
    repeat (4) @(negedge env.sys.clk);
    item = env.make_burst(1, fold_id(4'h9), 32'h2000_0100, 1, 3, BURST_INCR);
    item.w_first = 1;
    env.send(1, item);
    @(negedge env.sys.clk);
    env.sys.rst_n = 1;
    @(negedge env.sys.clk);
    env.apb_vif.psel = 1;
    env.apb_vif.penable = 0;
    env.apb_vif.pwrite = 0;
    env.apb_vif.paddr = REG_DRAIN_TIMEOUT;
    @(negedge env.sys.clk);
    env.apb_vif.penable = 1;
    @(posedge env.sys.clk);
    first_cycle = env.sys.cycle;
    if (env.apb_vif.pready !== 1'b0)
      tb_fail("APB access completed without its wait state in the first ordinary cycle");
    @(posedge env.sys.clk);
    if (env.apb_vif.pready !== 1'b1)
      tb_fail("APB access not completed in the second ordinary cycle");
    if (env.apb_vif.prdata[15:0] != 16'd1024)
      tb_fail($sformatf("DRAIN_TIMEOUT %08h in the second ordinary cycle", env.apb_vif.prdata));
    @(negedge env.sys.clk);
    env.apb.drive_idle();
    env.wait_responses(2_000);
    first_write = env.model.writes[0];
    if (first_write.aw_cycle - first_cycle > 4) tb_fail("AW not accepted soon after reset");
    if (first_write.resp != RESP_SLVERR)
      tb_fail("write to the disabled port after reset not SLVERR");
    env.cycles(4);

    // Reset values, with the one disabled-port access logged
    expect_reg(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID");
    expect_reg(REG_STATUS, 32'h00FF_0337, 32'h0, "STATUS");
    expect_reg(REG_PORT_ENABLE, 32'h0003_0003, 32'h0, "PORT_ENABLE");
    expect_reg(REG_QUIESCE, 32'h3, 32'h0, "QUIESCE");
    expect_reg(REG_DROP_STICKY, 32'h3, 32'h0, "DROP_STICKY");
    expect_reg(REG_DRAIN_TIMEOUT, 32'hFFFF, 32'd1024, "DRAIN_TIMEOUT");
    expect_reg(REG_LIMITS, 32'h003F_3F3F, 32'h0020_1020, "LIMITS");
    expect_reg(REG_EVICT, 32'h003F_FFFF, 32'h0004_0040, "EVICT");
    expect_reg(REG_ERR_INFO, 32'h0000_F1F1, {
               16'b0, fold_id(4'h9), 3'b0, 1'b1, 4'(ERR_PORT_DISABLED), 4'h1}, "ERR_INFO");
    expect_reg(REG_ERR_ADDR, 32'hFFFF_FFFF, 32'h2000_0100, "ERR_ADDR");
    expect_reg(REG_ERR_COUNT, 32'hFFFF, 32'h1, "ERR_COUNT");
    expect_reg(REG_IRQ_STATUS, 32'hF, 32'h1 << IRQ_ERROR, "IRQ_STATUS");
    expect_reg(REG_IRQ_ENABLE, 32'hF, 32'h0, "IRQ_ENABLE");
    for (int index = 0; index < TB_WINDOWS; index++) begin
      expect_reg(REG_WIN_SHADOW + 12'(16 * index), 32'hFFFF_F000, 0, "shadow WIN_BASE");
      expect_reg(REG_WIN_SHADOW + 12'(16 * index + 4), 32'hFFFF_F000, 0, "shadow WIN_LIMIT");
      expect_reg(REG_WIN_SHADOW + 12'(16 * index + 8), 32'h37, 0, "shadow WIN_ATTR");
      expect_reg(REG_WIN_ACTIVE + 12'(16 * index), 32'hFFFF_F000, 0, "active WIN_BASE");
      expect_reg(REG_WIN_ACTIVE + 12'(16 * index + 4), 32'hFFFF_F000, 0, "active WIN_LIMIT");
      expect_reg(REG_WIN_ACTIVE + 12'(16 * index + 8), 32'h37, 0, "active WIN_ATTR");
    end
    if (env.sys.irq !== 1'b0) tb_fail("irq high after reset with IRQ_ENABLE clear");
    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'hF);

    // Usable again, including an apply under traffic
    base_setup(8);
    stream(40, 32'h1000_4000, 32'h1000_C000);
    next = env.windows;
    next[0].strict = 0;
    stage(next, 2'b11);
    wait_aw_count(0, 10);
    apply_and_check(APPLY_SWITCHED, "after reset", 2_000);
    $display("apply time: %0d cycles (first apply after a reset in mid-apply)", apply_time);
    finish_reconfig();
  endtask
endclass

// TEST SELECTION
function automatic hb_tb_test create_reconfig_test(string name, hb_tb_env env);
  case (name)
    "reconfig_random": begin
      hb_tb_reconfig_random_test test = new(env);
      return test;
    end
    "apply_time": begin
      hb_tb_apply_time_test test = new(env);
      return test;
    end
    "port_unaffected": begin
      hb_tb_port_unaffected_test test = new(env);
      return test;
    end
    "coherent_to_noncoherent_swap": begin
      hb_tb_coherent_to_noncoherent_swap_test test = new(env);
      return test;
    end
    "overlap_reject": begin
      hb_tb_overlap_reject_test test = new(env);
      return test;
    end
    "shadow_write_during_apply": begin
      hb_tb_shadow_write_during_apply_test test = new(env);
      return test;
    end
    "drain_timeout": begin
      hb_tb_drain_timeout_test test = new(env);
      return test;
    end
    "quiesce_command": begin
      hb_tb_quiesce_command_test test = new(env);
      return test;
    end
    "disable_mid_burst": begin
      hb_tb_disable_mid_burst_test test = new(env);
      return test;
    end
    "reset_mid_apply": begin
      hb_tb_reset_mid_apply_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
