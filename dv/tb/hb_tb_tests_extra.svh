localparam int ERR_RLAST = 8;
localparam int ERR_UNKNOWN_ID = 9;
localparam int ERR_DRAIN_TIMEOUT = 12;

// APPLY WITH A SNOOP OUTSTANDING
// The four CPU agents snoop lines of windows 0 and 1 while both ports write
// there. Each apply flips the strict bit of one of those windows, and its
// APPLY write is placed around an AC handshake while CRREADY or CDREADY is
// held low, so the CR or the CD beats of that snoop are still pending when
// the write lands.
class hb_tb_apply_with_snoop_test extends hb_tb_reconfig_test;
  localparam bit [31:0] StrictBase = 32'h1000_4000;
  localparam bit [31:0] RelaxedBase = 32'h2000_4000;
  localparam int Applies = 12;
  localparam int TrafficLines = 6;

  hb_tb_cpu_scoreboard cpu_sb;
  bit                  pending_at[longint];
  bit                  traffic_on;
  int                  applies_hit;
  int                  applies_aborted;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  // SNOOP WATCH
  // Marks every cycle in which a handshaken snoop still owes its CR or a CD
  // beat, as seen by the interconnect model at the rising edge.
  task watch_snoops();
    forever begin
      @(posedge env.sys.clk);
      #1;
      if (env.ace.cr_wait.size() != 0 || env.ace.cd_wait.size() != 0)
        pending_at[env.sys.cycle-1] = 1;
    end
  endtask

  // TAGGED TRAFFIC
  function void send_random(int port, bit [31:0] base, bit [3:0] id);
    hb_tb_rng rng = env.dev[port].rng;
    hb_tb_burst item;
    bit [2:0] size;
    bit [31:0] addr;
    bit [7:0] len;
    bit [1:0] burst;
    size = 3'(rng.range(1, 3));
    addr = base + 32'(64 * rng.range(0, TrafficLines - 1)) + 32'(rng.range(0, 63));
    addr = addr & ~32'((1 << size) - 1);
    if (rng.chance(20)) begin
      burst = BURST_WRAP;
      len   = rng.chance(50) ? 8'd1 : 8'd3;
    end else begin
      burst = BURST_INCR;
      len   = 8'(rng.range(0, 7));
      while (addr + (32'(len) + 1) * (1 << size) > base + 32'(64 * TrafficLines) && len > 0) len--;
    end
    item = env.make_burst(port, id, addr, len, size, burst);
    item.aw_delay = rng.range(0, 30);
    void'(cpu_sb.tag_burst(item, rng, rng.chance(50)));
    env.send(port, item);
  endfunction

  task traffic();
    while (traffic_on) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        if (env.dev[port].aw_queue.size() < 4) begin
          bit strict = env.dev[port].rng.chance(50);
          send_random(port, strict ? StrictBase : RelaxedBase, 4'(env.dev[port].rng.range(0, 3)));
        end
      end
      env.cycles(4);
    end
  endtask

  // ONE APPLY
  // The trigger is a snoop waiting on AC (early) or one already handshaken
  // (late), and the APPLY write starts after a swept delay.
  task one_apply(int index);
    hb_tb_window_t next[TB_WINDOWS];
    bit hold_cd;
    bit early;
    int delay;
    int waited;
    int release_after;
    hb_tb_apply_outcome_e outcome;
    bit [31:0] value;

    hold_cd = index % 3 == 2;
    early = index % 2 == 1;
    delay = (index / 2) % 4;
    release_after = int'(env.rng.range(1, 24));

    next = shadow;
    next[index%2].strict = !next[index%2].strict;
    stage(next, shadow_enable);
    prepare_apply();

    if (hold_cd) env.ace.cd_hold = 1;
    else env.ace.cr_hold = 1;
    waited = 0;
    forever begin
      @(negedge env.sys.clk);
      if (hold_cd) begin
        if (env.ace.cd_wait.size() != 0) break;
      end else if (early) begin
        if (env.ace.ac_current != null || env.ace.cr_wait.size() != 0) break;
      end else begin
        if (env.ace.cr_wait.size() != 0) break;
      end
      waited++;
      if (waited > 20_000)
        tb_fail($sformatf("apply %0d: no snoop to time the APPLY write on", index));
    end
    repeat (delay) @(negedge env.sys.clk);

    issue_apply(1);
    repeat (release_after) @(negedge env.sys.clk);
    env.ace.cr_hold = 0;
    env.ace.cd_hold = 0;
    if (pending_at.exists(apply_cycle)) applies_hit++;
    else
      $display(
          "apply %0d: no CR or CD pending when the APPLY write landed at cycle %0d",
          index,
          apply_cycle
      );

    wait_apply_end(4_000);
    outcome = APPLY_SWITCHED;
    if (end_status[2]) begin
      // An abort is allowed only for the drain timeout, and it is logged.
      if (apply_time < 1024)
        tb_fail($sformatf(
                "apply %0d aborted after %0d cycles, before the drain timeout", index, apply_time));
      outcome = APPLY_ABORTED;
      applies_aborted++;
      env.model.set_config(env.windows, env.port_enable);
      check_error(ERR_DRAIN_TIMEOUT, 0, 0, 0, 0, 0);
    end
    finish_apply(outcome, $sformatf("apply %0d", index));
    if (outcome == APPLY_ABORTED) stage(env.windows, env.port_enable);
    env.apb.read_ok(REG_ERR_INFO, value);
    if (value[0])
      tb_fail($sformatf("apply %0d: unexpected error logged, ERR_INFO %08h", index, value));
    $display("apply %0d: %s trigger, delay %0d, %s held, %0d cycles", index, early ? "AC" : "CR",
             delay, hold_cd ? "CD" : "CR", apply_time);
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
    for (int line = 0; line < TrafficLines; line++) begin
      lines.push_back(StrictBase + 32'(64 * line));
      lines.push_back(RelaxedBase + 32'(64 * line));
    end
    foreach (env.ace.cpus[index]) begin
      env.ace.cpus[index].lines  = lines;
      env.ace.cpus[index].active = 1'b1;
    end
    fork
      watch_snoops();
    join_none
    traffic_on = 1;
    fork
      traffic();
    join_none
    env.cycles(300);

    for (int index = 0; index < Applies; index++) begin
      one_apply(index);
      env.cycles(int'(env.rng.range(20, 120)));
    end
    traffic_on = 0;
    env.cycles(8);
    finish();
  endtask

  // END OF TEST
  task finish(int limit = 40_000);
    int waited = 0;
    int quiet = 0;
    env.wait_responses();
    foreach (env.ace.cpus[index]) env.ace.cpus[index].active = 0;
    while (env.ace.cpu_busy != 0) begin
      env.cycles(1);
      waited++;
      if (waited > 20_000) tb_fail("CPU accesses still waiting at the end of the test");
    end
    env.ace.flush_cpus();
    env.apb.write_ok(REG_EVICT, {10'b0, 6'd4, 16'd8});
    waited = 0;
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
    $display("applies: %0d with a snoop pending at the APPLY write, %0d aborted, worst %0d cycles",
             applies_hit, applies_aborted, worst_apply);
    if (applies_hit != Applies)
      tb_fail($sformatf(
              "only %0d of %0d APPLY writes landed with a CR or CD pending", applies_hit, Applies));
    if (env.ace.snoops_held < 20)
      tb_fail($sformatf("only %0d snoops reached a line the bridge held", env.ace.snoops_held));
  endtask
endclass

// NARROW BEATS WITH STRAY STROBES
// Every burst has a line of its own, so a byte outside the active lanes of
// every beat is written by no one and must keep its initial value.
class hb_tb_narrow_stray_strobes_test extends hb_tb_test;
  localparam int Bursts = 24;

  bit touched[bit [31:0]];
  bit stray[bit   [31:0]];

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function hb_tb_burst narrow_burst(int port, int window, int index);
    hb_tb_rng rng = env.dev[port].rng;
    bit [31:0] line;
    bit [31:0] addr;
    bit [2:0] size;
    bit [7:0] len;
    bit [1:0] burst;
    int unsigned nbytes;
    line   = {env.windows[window].base_page, 12'b0} + 32'(port * 32'h800) + 32'(64 * index);
    size   = 3'(index % 3);
    nbytes = 1 << size;
    if (rng.chance(25) && size != 0) begin
      burst = BURST_WRAP;
      len   = rng.chance(50) ? 8'd1 : 8'd3;
      addr  = line + 32'(16 * rng.range(0, 2)) + 32'(nbytes * rng.range(0, 8 / nbytes - 1));
    end else begin
      burst = BURST_INCR;
      len   = 8'(rng.range(0, 5));
      addr  = line + 32'(8 * rng.range(0, 3)) + 32'(rng.range(0, 7));
      if (rng.chance(70)) addr = addr & ~32'(nbytes - 1);
    end
    return env.make_burst(port, 4'(index % 4), addr, len, size, burst, int'(rng.range(0, 1)));
  endfunction

  // Bytes a beat may write, and bytes on its other lanes that carry strobes.
  function void note_burst(hb_tb_burst item);
    for (int beat = 0; beat <= int'(item.len); beat++) begin
      bit [31:0] aligned;
      bit [ 7:0] lanes;
      aligned = beat_address(item.addr, item.len, item.size, item.burst, beat) & ~32'h7;
      lanes   = beat_lanes(item.addr, item.len, item.size, item.burst, beat);
      for (int lane = 0; lane < 8; lane++) begin
        if (lanes[lane] && item.strb[beat][lane]) touched[aligned+lane] = 1;
        else if (!lanes[lane]) stray[aligned+lane] = 1;
      end
    end
  endfunction

  virtual task body();
    int checked;
    env.watchdog_limit = 100_000;
    env.setup();
    for (int port = 0; port < TB_PORTS; port++) env.dev[port].stray_strobes = 1;
    for (int index = 0; index < Bursts; index++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        hb_tb_burst item;
        item = narrow_burst(port, (index + port) % 4, index);
        note_burst(item);
        env.send(port, item);
      end
    end
    finish_clean();

    checked = 0;
    foreach (stray[addr]) begin
      if (touched.exists(addr)) continue;
      checked++;
      if (env.ace.read_byte(addr) != init_byte(addr))
        tb_fail($sformatf(
                "byte %08h outside the active lanes changed to %02h", addr, env.ace.read_byte(addr)
                ));
    end
    $display("stray strobe bits driven: %0d and %0d, bytes checked: %0d", env.dev[0].stray_bits,
             env.dev[1].stray_bits, checked);
    if (env.dev[0].stray_bits == 0 || env.dev[1].stray_bits == 0 || checked == 0)
      tb_fail("no stray strobe reached the bridge");
    for (int port = 0; port < TB_PORTS; port++)
      if (env.sb.resp_count[port][RESP_OKAY] != Bursts)
        tb_fail($sformatf(
                "port %0d: %0d OKAY responses for %0d bursts",
                port,
                env.sb.resp_count[port][RESP_OKAY],
                Bursts
                ));
  endtask
endclass

// R AND B WITH AN ID THAT HAS NOTHING OUTSTANDING
class hb_tb_unknown_id_responses_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task load_traffic(int count);
    for (int index = 0; index < count; index++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        env.send(port, random_burst(port, int'(env.rng.range(0, 3)), 8, 4'(env.rng.range(0, 7)), 0
                 ));
        env.send_read(port, env.make_read(
                      port,
                      4'(env.rng.range(
                          8, 15
                      )),
                      32'h1000_6000 + 32'(port * 32'h800 + 64 * env.rng.range(
                          0, 15
                      )),
                      3,
                      3,
                      BURST_INCR
                      ));
      end
    end
  endtask

  task one_case(bit is_read, bit class_bit);
    bit [5:0] id;
    bit [31:0] value;
    int waited;
    string what;
    what = $sformatf("stray %s with a class %0d ID", is_read ? "R" : "B", class_bit);
    load_traffic(6);
    env.cycles(int'(env.rng.range(20, 80)));
    if (is_read) env.ace.stray_r_class.push_back(class_bit);
    else env.ace.stray_b_class.push_back(class_bit);
    waited = 0;
    while (is_read ? env.ace.stray_r_class.size() != 0 || env.ace.stray_r_active :
               env.ace.stray_b_class.size() != 0 || env.ace.stray_b_active) begin
      env.cycles(1);
      waited++;
      if (waited > 5_000) tb_fail($sformatf("%s never left the interconnect model", what));
    end
    id = is_read ? env.ace.stray_r_ids_sent[$] : env.ace.stray_b_ids_sent[$];
    $display("%s: ID %02h", what, id);
    env.cycles(4);
    env.apb.read_ok(REG_ERR_COUNT, value);
    if (value[15:0] != 1) tb_fail($sformatf("%s: ERR_COUNT %0d, expected 1", what, value[15:0]));
    env.expect_error(ERR_UNKNOWN_ID, 0, 0, 0, {26'b0, id}, 1);
  endtask

  virtual task body();
    env.watchdog_limit = 150_000;
    env.setup();
    one_case(1, 0);
    one_case(1, 1);
    one_case(0, 0);
    one_case(0, 1);
    load_traffic(8);
    env.wait_reads();
    finish_clean();
  endtask
endclass

// RLAST ON THE WRONG BEAT
class hb_tb_rlast_wrong_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task check_logged(string what);
    bit [5:0] id;
    id = env.ace.rlast_fault_ids[$];
    $display("%s: ACE ID %02h", what, id);
    env.expect_error(ERR_RLAST, 0, 0, 0, {26'b0, id}, 1);
  endtask

  // A partial write, so the line is filled with ReadUnique.
  task fill_case(bit [31:0] line_addr, hb_tb_rlast_fault_e fault);
    int faults_before = env.ace.rlast_fault_ids.size();
    env.ace.rlast_faults[line_of(line_addr)] = fault;
    env.send(0, env.make_burst(0, 4'h2, line_addr + 32'h10, 1, 3, BURST_INCR));
    env.wait_responses();
    if (env.ace.rlast_fault_ids.size() != faults_before + 1)
      tb_fail($sformatf("no ReadUnique for the partial write to %08h", line_addr));
    check_logged($sformatf("ReadUnique %s", fault.name()));
  endtask

  task read_case(int port, bit [31:0] addr, bit [7:0] len, bit [2:0] size,
                 hb_tb_rlast_fault_e fault);
    hb_tb_read read;
    int faults_before = env.ace.rlast_fault_ids.size();
    env.ace.rlast_faults[line_of(addr)] = fault;
    read = env.make_read(port, 4'h5, addr, len, size, BURST_INCR);
    env.send_read(port, read);
    env.wait_read(read);
    if (env.ace.rlast_fault_ids.size() != faults_before + 1)
      tb_fail($sformatf("no ReadOnce for the read of %08h", addr));
    check_logged($sformatf("ReadOnce %s", fault.name()));
  endtask

  virtual task body();
    env.watchdog_limit = 100_000;
    env.setup();
    fill_case(32'h1000_8000, RLAST_EARLY);
    fill_case(32'h1000_8080, RLAST_EXTRA_FIRST);
    read_case(0, 32'h1000_9000, 3, 3, RLAST_EARLY);
    read_case(0, 32'h1000_9088, 5, 2, RLAST_EXTRA_FIRST);
    read_case(1, 32'h2000_9100, 3, 3, RLAST_EARLY);
    fill_case(32'h1000_8040, RLAST_MISSING);
    read_case(1, 32'h1000_9840, 7, 3, RLAST_MISSING);

    // The lines read before are written and read again with correct RLAST.
    env.send(0, env.make_burst(0, 4'h3, 32'h1000_8000, 7, 3, BURST_INCR));
    env.send(1, env.make_burst(1, 4'h4, 32'h1000_9800, 3, 2, BURST_INCR));
    env.wait_responses();
    env.send_read(0, env.make_read(0, 4'h6, 32'h1000_8000, 7, 3, BURST_INCR));
    env.send_read(1, env.make_read(1, 4'h7, 32'h1000_9840, 7, 3, BURST_INCR));
    env.wait_reads();
    finish_clean();
  endtask
endclass

// WRITEBACK ANSWERED SLVERR
// The line data are lost, so its bytes keep their initial values in memory,
// and later writes to the same line and to others complete as usual.
class hb_tb_write_resp_error_logged_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task wait_written_back(bit [25:0] line, int unsigned earlier_count, int limit = 5_000);
    int waited = 0;
    while (env.ace.write_backs.exists(
        line
    ) ? env.ace.write_backs[line] <= earlier_count : 1) begin
      env.cycles(1);
      waited++;
      if (waited > limit) tb_fail($sformatf("no WriteBack of line %08h", {line, 6'b0}));
    end
    waited = 0;
    while (env.ace.writes.size() != 0) begin
      env.cycles(1);
      waited++;
      if (waited > limit) tb_fail("WriteBack without its B");
    end
  endtask

  virtual task body();
    bit [31:0] lost_line;
    bit [31:0] value;
    bit [31:0] info;
    hb_tb_burst item;
    int unsigned write_backs_earlier;
    env.watchdog_limit = 100_000;
    env.setup(8);
    lost_line = 32'h1000_A040;

    // WRITEBACK ERROR
    env.ace.write_back_errors[line_of(lost_line)] = 1;
    item = env.make_burst(0, 4'h1, lost_line + 32'h8, 3, 3, BURST_INCR);
    env.send(0, item);
    env.send(1, env.make_burst(1, 4'h2, 32'h2000_A000, 7, 3, BURST_INCR));
    env.wait_responses();
    if (env.sb.resp_count[0][RESP_OKAY] != 1)
      tb_fail("write to the line answered other than OKAY before its WriteBack");
    wait_written_back(line_of(lost_line), 0);
    env.cycles(8);

    env.apb.read_ok(REG_IRQ_STATUS, value);
    $display("IRQ_STATUS %04b after the WriteBack error", value[3:0]);
    env.apb.read_ok(REG_ERR_INFO, info);
    env.apb.read_ok(REG_ERR_ADDR, value);
    if (info[0] && line_of(value) != line_of(lost_line))
      tb_fail($sformatf("ERR_ADDR %08h, expected an address in line %08h", value, lost_line));
    env.expect_error(ERR_WRITE_RESP, 0, 0, 0, 0, 0, 1);
    for (int offset = 0; offset < TB_LINE_BYTES; offset++) begin
      bit [31:0] addr = lost_line + 32'(offset);
      if (env.ace.read_byte(addr) != init_byte(addr))
        tb_fail($sformatf(
                "byte %08h is %02h after its WriteBack failed", addr, env.ace.read_byte(addr)));
      env.model.dont_care[addr] = 1;
    end
    foreach (env.model.writes[index]) begin
      hb_tb_write write = env.model.writes[index];
      if (write.port == 0 && write.addr == item.addr) write.dropped = 1;
    end

    // BRIDGE KEEPS WORKING
    write_backs_earlier = env.ace.write_backs[line_of(lost_line)];
    env.send(0, env.make_burst(0, 4'h1, lost_line + 32'h20, 1, 3, BURST_INCR));
    for (int count = 0; count < 16; count++) begin
      env.send(0, random_burst(0, int'(env.rng.range(0, 3)), 8, 4'(env.rng.range(0, 7)), 0));
      env.send(1, random_burst(1, int'(env.rng.range(0, 3)), 8, 4'(env.rng.range(0, 7)), 0));
    end
    finish_clean();
    if (env.ace.write_backs[line_of(lost_line)] <= write_backs_earlier)
      tb_fail("no WriteBack of the line after its first WriteBack failed");
    for (int offset = 0; offset < TB_LINE_BYTES; offset++) begin
      bit [31:0] addr = lost_line + 32'(offset);
      if (offset >= 32'h20 && offset < 32'h30) continue;
      if (env.ace.read_byte(addr) != init_byte(addr))
        tb_fail($sformatf(
                "byte %08h is %02h, the lost data came back", addr, env.ace.read_byte(addr)));
    end
  endtask
endclass

// ILLEGAL STATE IN THE APPLY SEQUENCE
// An upset forces an unused encoding into the apply state register in the
// middle of a drain. The register unit must log code 15, raise FATAL and stop
// until reset, with the ports it had stopped still stopped and shadow writes
// refused. After a reset the bridge must be usable again.
class hb_tb_illegal_state_fatal_test extends hb_tb_reconfig_test;
  localparam int ErrFatalState = 15;
  localparam int IrqFatal = 3;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_window_t next[TB_WINDOWS];
    bit [31:0] value;
    bit [1:0] stopped;
    bit slverr;
    env.watchdog_limit = 60_000;
    base_setup(0);
    env.apb.write_ok(REG_DRAIN_TIMEOUT, 32'd4000);
    stream(80, 32'h1000_0000, 32'h1000_8000);
    next = env.windows;
    next[0].strict = 0;
    stage(next, 2'b11);
    wait_bytes(2 * 30 * 64);

    start_apply(0);
    env.apb.read_ok(REG_STATUS, value);
    if (!value[0]) tb_fail("apply ended before the upset could be injected in its drain");
    stopped = value[5:4];
    if (stopped == 0) tb_fail("no port stopped in the drain");
    @(negedge env.sys.clk);
    env.sys.upset_state = 3'd7;
    env.sys.upset_req = 1'b1;
    @(negedge env.sys.clk);
    env.sys.upset_req = 1'b0;
    env.cycles(300);

    // Logged, interrupt, and stopped until reset
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IrqFatal);
    env.apb.read_ok(REG_ERR_INFO, value);
    if (!value[0] || value[7:4] != 4'(ErrFatalState))
      tb_fail($sformatf("ERR_INFO %08h after the upset, expected code 15", value));
    env.apb.read_ok(REG_IRQ_STATUS, value);
    if (!value[IrqFatal]) tb_fail($sformatf("IRQ_STATUS %08h without FATAL after the upset", value));
    if (env.sys.irq !== 1'b1) tb_fail("irq low with FATAL set and enabled");
    env.apb.read_ok(REG_STATUS, value);
    if (!value[0]) tb_fail("APPLY_BUSY cleared after the upset, the unit must stop until reset");
    if (value[5:4] != stopped)
      tb_fail($sformatf("stopped ports %02b after the upset, expected %02b held", value[5:4],
                        stopped));
    env.apb.write(REG_WIN_SHADOW + 12'h8, 32'h0, slverr);
    if (!slverr) tb_fail("shadow write accepted after the upset");
    env.apb.write(REG_CTRL, 32'h1, slverr);
    if (!slverr) tb_fail("APPLY accepted after the upset");

    // Reset brings the unit back
    env.assert_reset();
    shadow = env.windows;
    shadow_enable = 0;
    repeat (4) @(negedge env.sys.clk);
    env.sys.rst_n = 1;
    env.cycles(4);
    env.apb.read_ok(REG_STATUS, value);
    if (value[0] || value[5:4] != 0) tb_fail($sformatf("STATUS %08h after reset", value));
    env.apb.read_ok(REG_IRQ_STATUS, value);
    if (value[IrqFatal]) tb_fail("FATAL still set after reset");
    base_setup(8);
    stream(20, 32'h1000_4000, 32'h1000_C000);
    finish_reconfig();
  endtask
endclass

// RREADY LOW ON ONE PORT, READ ON THE OTHER
// Port 0 holds RREADY low with one single-line read per reorder slot in
// flight. A read on port 1 must still complete, because a device that holds
// RREADY low only stops its own port.
class hb_tb_read_rready_low_other_port_test extends hb_tb_read_test;
  localparam int ReorderSlots = 16;
  localparam int OtherPortLimit = 2_000;  // far above the model read latency

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_read other;
    int waited;
    env.watchdog_limit = 100_000;
    env.setup();
    env.dev[0].r_hold = 1;
    for (int count = 0; count < ReorderSlots; count++)
      env.send_read(0, env.make_read(0, 4'(count), 32'h1000_8000 + 32'(64 * count), 7, 3, BURST_INCR
                    ));
    waited = 0;
    // Port 0 may stop taking ARs once its reads hold their share of the
    // slots, so only its first R beat is awaited here.
    while (env.dev[0].vif.rvalid !== 1'b1) begin
      env.cycles(1);
      waited++;
      if (waited > 3000) tb_fail("read path not present: no RVALID on port 0 with RREADY low");
    end
    env.cycles(200);

    other = env.make_read(1, 4'h1, 32'h2000_9000, 7, 3, BURST_INCR);
    env.send_read(1, other);
    waited = 0;
    while (!other.done) begin
      env.cycles(1);
      waited++;
      if (waited > OtherPortLimit)
        tb_fail($sformatf(
                "port 1 read not done %0d cycles after its AR while port 0 holds RREADY low: %s",
                OtherPortLimit,
                other.describe()
                ));
    end
    expect_resp(other, RESP_OKAY);
    if (env.dev[0].vif.rready !== 1'b0) tb_fail("port 0 RREADY not held low");
    if (env.rsb.open_count[0] == 0)
      tb_fail("port 0 reads completed with RREADY low, so the case was not met");

    env.dev[0].r_hold = 0;
    finish_reads();
  endtask
endclass

// Unknown-ID R and B responses in one cycle are two events of the ACE engine.
// Both must be counted, and the engine keeps one record, which sets OVERFLOW.
class hb_tb_err_count_same_cycle_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task read_log(output bit [31:0] info, output bit [31:0] addr, output bit [15:0] count);
    bit [31:0] value;
    env.apb.read_ok(REG_ERR_INFO, info);
    env.apb.read_ok(REG_ERR_ADDR, addr);
    env.apb.read_ok(REG_ERR_COUNT, value);
    count = value[15:0];
  endtask

  task send_strays(bit with_r, bit with_b, output bit [5:0] r_id, output bit [5:0] b_id);
    bit r_class;
    bit b_class;
    r_class = 1'(env.rng.range(0, 1));
    b_class = 1'(env.rng.range(0, 1));
    if (with_r) env.ace.stray_r_class.push_back(r_class);
    if (with_b) env.ace.stray_b_class.push_back(b_class);
    env.cycles(1);
    if (env.ace.stray_r_class.size() != 0 || env.ace.stray_b_class.size() != 0)
      tb_fail("stray responses did not leave the interconnect model in one cycle");
    r_id = with_r ? env.ace.stray_r_ids_sent[$] : 6'h0;
    b_id = with_b ? env.ace.stray_b_ids_sent[$] : 6'h0;
    env.cycles(8);
  endtask

  virtual task body();
    bit [31:0] info;
    bit [31:0] addr;
    bit [15:0] count;
    bit [ 5:0] r_id;
    bit [ 5:0] b_id;
    int        pairs;
    env.watchdog_limit = 50_000;
    env.setup();

    // one event
    send_strays(1, 0, r_id, b_id);
    read_log(info, addr, count);
    if (count != 1) tb_fail($sformatf("one stray R: ERR_COUNT %0d, expected 1", count));
    if (!info[0] || info[7:4] != 4'(ERR_UNKNOWN_ID) || info[16])
      tb_fail($sformatf("one stray R: ERR_INFO %08h", info));
    if (addr != {26'b0, r_id}) tb_fail($sformatf("one stray R: ERR_ADDR %08h", addr));
    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);

    // two events of one unit in one cycle
    pairs = int'(env.rng.range(2, 5));
    for (int pair = 0; pair < pairs; pair++) begin
      send_strays(1, 1, r_id, b_id);
      read_log(info, addr, count);
      if (count != 16'(2 * (pair + 1)))
        tb_fail($sformatf("after %0d R and B pairs ERR_COUNT is %0d", pair + 1, count));
      if (!info[0] || info[7:4] != 4'(ERR_UNKNOWN_ID))
        tb_fail($sformatf("R and B pair: ERR_INFO %08h", info));
      if (!info[16]) tb_fail("R and B pair: ERR_INFO.OVERFLOW not set");
      if (pair == 0 && addr != {26'b0, r_id} && addr != {26'b0, b_id})
        tb_fail($sformatf("R and B pair: ERR_ADDR %08h, expected ID %02h or %02h", addr, r_id,
                          b_id));
    end

    // clear
    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'hF);
    read_log(info, addr, count);
    if (info[0] || info[16] || count != 0)
      tb_fail($sformatf("after ERR_CLEAR: ERR_INFO %08h, ERR_COUNT %0d", info, count));
    finish_clean();
  endtask
endclass

function automatic hb_tb_test create_extra_test(string name, hb_tb_env env);
  hb_tb_apply_with_snoop_test apply_with_snoop;
  hb_tb_narrow_stray_strobes_test narrow_stray_strobes;
  hb_tb_unknown_id_responses_test unknown_id_responses;
  hb_tb_rlast_wrong_test rlast_wrong;
  hb_tb_write_resp_error_logged_test write_resp_error_logged;
  hb_tb_illegal_state_fatal_test illegal_state_fatal;
  hb_tb_err_count_same_cycle_test err_count_same_cycle;
  hb_tb_read_rready_low_other_port_test read_rready_low_other_port;
  case (name)
    "apply_with_snoop": begin
      apply_with_snoop = new(env);
      return apply_with_snoop;
    end
    "narrow_stray_strobes": begin
      narrow_stray_strobes = new(env);
      return narrow_stray_strobes;
    end
    "unknown_id_responses": begin
      unknown_id_responses = new(env);
      return unknown_id_responses;
    end
    "rlast_wrong": begin
      rlast_wrong = new(env);
      return rlast_wrong;
    end
    "write_resp_error_logged": begin
      write_resp_error_logged = new(env);
      return write_resp_error_logged;
    end
    "illegal_state_fatal": begin
      illegal_state_fatal = new(env);
      return illegal_state_fatal;
    end
    "err_count_same_cycle": begin
      err_count_same_cycle = new(env);
      return err_count_same_cycle;
    end
    "read_rready_low_other_port": begin
      read_rready_low_other_port = new(env);
      return read_rready_low_other_port;
    end
    default: return null;
  endcase
endfunction
