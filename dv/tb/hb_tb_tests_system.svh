localparam int ERR_APPLY_REJECTED = 11;

// SYSTEM RANDOM
// Each of windows 0 to 3 is cut into areas with their own rules:
//   CPU lines      (windows 0 and 1) shared with the CPU agents, read in
//                  whole 16-bit cells
//   general lines  multi-line bursts and reads
//   error lines    every ownership, WriteNoSnoop and read of them fails
//   loss lines     (windows 0 and 1) a WriteBack of them may fail, never read
// A burst that touches an error or loss line stays inside that line, because
// the CPU scoreboard allows no piece of a dropped write in memory.
// Windows 0 and 1 never turn non-coherent, since the CPUs cache their lines.
// Every write carries the tag of the CPU scoreboard in whole cells, so 8-bit
// beats come in pairs that fill a cell, or a WRAP burst that does.
class hb_tb_system_random_test extends hb_tb_reconfig_test;
  localparam int Rounds = 10;
  localparam int BurstsPerRound = 60;
  localparam int ReadsPerRound = 20;
  localparam int AppliesPerRound = 2;
  localparam int CpuLines = 4;
  localparam int GeneralLines = 16;
  localparam int ErrorLines = 2;
  localparam int LossLines = 2;
  localparam bit [31:0] CpuArea = 32'h0000;
  localparam bit [31:0] GeneralArea = 32'h1000;
  localparam bit [31:0] ErrorArea = 32'h2000;
  localparam bit [31:0] LossArea = 32'h3000;
  localparam bit [31:0] NoWindow = 32'h0800_0000;
  localparam int MinHeldSnoops = 10;

  bit                  [31:0] window_base                [4] = '{
      32'h1000_0000,
      32'h2000_0000,
      32'h3000_0000,
      32'h4000_0000
  };
  hb_tb_window_t              base_windows               [TB_WINDOWS];
  hb_tb_cpu_scoreboard        cpu_sb;
  bit                         cpu_line     [bit [25:0]];
  bit                  [31:0] loss_lines   [$];
  hb_tb_read                  reads_sent   [$];
  hb_tb_err_monitor           err_monitor;
  hb_tb_burst                 held_back    [$];
  bit                         feeding;
  int                         round_count;

  // EVENT COUNTS
  longint                     ace_b_errors;
  int                         switched;
  int                         rejected;
  int                         limit_writes;
  int                         sticky_clears;
  int                         loss_injected;
  int                         byte_bursts;
  int                         unaligned_bursts;
  int                         cpu_reads;
  int                         isolated_errors;
  longint                     total_logged;

  // ERROR LOG CHECKS
  int                         count_exact;
  int                         count_bounded;
  int                         record_exact;
  int                         record_open;
  int                         record_overflow;
  int                         record_wrong;

  function new(hb_tb_env env);
    super.new(env);
    round_count = Rounds;
  endfunction

  // Tests derived from this one change their knobs here, after the base
  // setup and before the first round. It is empty here, so the stimulus of
  // a system_random seed does not change.
  virtual task adjust_knobs();
  endtask

  // ACE ERROR MONITOR
  task watch_ace_errors();
    forever begin
      @(posedge env.sys.clk);
      if (env.sys.rst_n !== 1'b1) continue;
      if (env.ace.vif.bvalid === 1'b1 && env.ace.vif.bready === 1'b1 &&
          env.ace.vif.bresp == RESP_SLVERR)
        ace_b_errors++;
    end
  endtask

  // WRITE STIMULUS
  // A tagged burst in an area of lines. Beats of 8 bits start a cell and
  // come in pairs, or wrap over whole cells. INCR bursts of wider beats may
  // start off their size, at an even address.
  function hb_tb_burst area_burst(int port, bit [31:0] base, int lines, bit single_line);
    hb_tb_rng rng = env.dev[port].rng;
    hb_tb_burst item;
    bit [31:0] addr;
    bit [31:0] limit;
    bit [2:0] size;
    bit [7:0] len;
    bit [1:0] burst;
    bit partial;
    bit unaligned;
    int unsigned nbytes;
    int unsigned kind;
    size = rng.chance(45) ? 3'd3 : 3'(rng.range(0, 2));
    nbytes = 1 << size;
    addr = base + 32'(64 * rng.range(0, lines - 1)) + 32'(rng.range(0, 63));
    unaligned = 0;
    limit = single_line ? ((addr & ~32'h3F) + 32'd64) : base + 32'(64 * lines);
    partial = rng.chance(50);
    kind = rng.range(0, 99);
    if (kind < 15) begin
      addr = addr & ~32'h3F;
      size = 3;
      len = 7;
      burst = BURST_INCR;
      partial = 0;
    end else if (kind < 30) begin
      burst = BURST_WRAP;
      addr  = addr & ~32'(nbytes - 1);
      case (rng.range(
          0, 2
      ))
        0: len = 1;
        1: len = 3;
        default: len = 7;
      endcase
      if (nbytes * (int'(len) + 1) > 64) len = 8'(64 / nbytes - 1);
    end else begin
      burst = BURST_INCR;
      if (size != 0 && rng.chance(30)) begin
        addr = addr & ~32'h1;
        unaligned = (addr & 32'(nbytes - 1)) != 0;
      end else addr = addr & ~32'(nbytes - 1) & ~32'h1;
      len = 8'(rng.range(0, 15));
      if (size == 0) len = len | 8'h1;
      while ((addr & ~32'(nbytes - 1)) + (32'(len) + 1) * nbytes > limit &&
             len > ((size == 0) ? 8'd1 : 8'd0))
      len = (size == 0) ? len - 8'd2 : len - 8'd1;
    end
    if (size == 0) byte_bursts++;
    if (unaligned) unaligned_bursts++;
    item = env.make_burst(port, 4'(rng.range(0, 3)), addr, len, size, burst);
    tag_cells(item, rng, partial);
    return item;
  endfunction

  // Every byte lane of a beat carries the tag, and a cell is strobed in
  // whole or not at all, so each cell ends with one writer's tag.
  function void tag_cells(hb_tb_burst item, hb_tb_rng rng, bit partial);
    int unsigned tag;
    bit skip[bit [31:0]];
    tag = cpu_sb.new_tag();
    for (int beat = 0; beat <= int'(item.len); beat++) begin
      bit [31:0] first;
      bit [31:0] aligned;
      bit [ 7:0] lanes;
      first   = beat_address(item.addr, item.len, item.size, item.burst, beat);
      aligned = first & ~32'h7;
      lanes   = beat_lanes(item.addr, item.len, item.size, item.burst, beat);
      item.strb[beat] = 0;
      for (int lane = 0; lane < 8; lane++) begin
        bit [31:0] cell_addr = aligned + 32'(lane & 6);
        item.data[beat][8*lane+:8] = tag_byte(aligned + 32'(lane), 16'(tag));
        if (!skip.exists(cell_addr)) skip[cell_addr] = partial && rng.chance(50);
        item.strb[beat][lane] = lanes[lane] && !skip[cell_addr];
      end
    end
  endfunction

  function bit [31:0] area_of(int window, bit [31:0] area);
    return window_base[window] + area;
  endfunction

  // One burst of the mix. Error lines are placed by the round.
  virtual function hb_tb_burst mixed_burst(int port);
    hb_tb_rng rng = env.dev[port].rng;
    hb_tb_burst item;
    int window;
    int unsigned kind;
    window = int'(rng.range(0, 3));
    kind   = rng.range(0, 99);
    if (kind < 30) item = area_burst(port, area_of(int'(rng.range(0, 1)), CpuArea), CpuLines, 0);
    else if (kind < 35) item = area_burst(port, area_of(int'(rng.range(0, 1)), LossArea), LossLines, 1);
    else if (kind < 37) item = area_burst(port, NoWindow, 4, 0);
    else item = area_burst(port, area_of(window, GeneralArea), GeneralLines, 0);

    // Protocol errors at the device port
    if (rng.chance(2)) begin
      item = env.make_burst(port, item.id, item.addr & ~32'h7, 8'(rng.range(0, 3)), 3, BURST_FIXED);
      tag_cells(item, rng, 0);
    end else if (rng.chance(2) && item.len != 0) begin
      int beat = int'(rng.range(0, int'(item.len) - 1));
      item.last[beat] = 1;
      item.last[item.len] = rng.chance(50);
    end

    if (rng.chance(25)) begin
      item.w_first  = 1;
      item.aw_delay = rng.range(0, 6);
    end else begin
      item.aw_delay = rng.range(0, 4);
    end
    return item;
  endfunction

  function hb_tb_burst error_burst(int port);
    hb_tb_rng rng = env.dev[port].rng;
    return area_burst(port, area_of(int'(rng.range(0, 3)), ErrorArea), ErrorLines, 1);
  endfunction

  // READ STIMULUS
  // Reads of CPU lines carry whole cells, because the CPU scoreboard checks
  // them by their tags once a CPU has stored to the line. Loss lines are
  // never read, since a failed WriteBack leaves their contents unknown.
  function hb_tb_read cpu_line_read(int port);
    hb_tb_rng rng = env.dev[port].read_rng;
    hb_tb_read read;
    bit [31:0] base;
    bit [31:0] addr;
    bit [2:0] size;
    bit [7:0] len;
    bit [1:0] burst;
    base = area_of(int'(rng.range(0, 1)), CpuArea);
    size = 3'(rng.range(1, 3));
    addr = base + 32'(64 * rng.range(0, CpuLines - 1)) + 32'(rng.range(0, 63));
    if (rng.chance(25)) begin
      burst = BURST_WRAP;
      addr  = addr & ~32'((1 << size) - 1);
      case (rng.range(
          0, 2
      ))
        0: len = 1;
        1: len = 3;
        default: len = 7;
      endcase
      if ((1 << size) * (int'(len) + 1) > 64) len = 8'(64 / (1 << size) - 1);
    end else begin
      burst = BURST_INCR;
      addr  = rng.chance(70) ? addr & ~32'((1 << size) - 1) : addr & ~32'h1;
      len   = 8'(rng.range(0, 15));
      while ((addr & ~32'((1 << size) - 1)) + (32'(len) + 1) * (1 << size) >
             base + 32'(64 * CpuLines) && len > 0)
      len--;
    end
    read = env.make_read(port, fold_id(4'(rng.range(4, 7))), addr, len, size, burst);
    read.ar_delay = rng.range(0, 10);
    cpu_reads++;
    return read;
  endfunction

  function hb_tb_read mixed_read(int port);
    hb_tb_rng rng = env.dev[port].read_rng;
    hb_tb_read read;
    bit [31:0] base;
    bit [31:0] addr;
    bit [2:0] size;
    bit [7:0] len;
    bit [1:0] burst;
    int lines;
    int unsigned nbytes;
    int unsigned kind;
    kind = rng.range(0, 99);
    if (kind < 35) return cpu_line_read(port);
    kind = rng.range(0, 99);
    if (kind < 8) begin
      base  = area_of(int'(rng.range(0, 3)), ErrorArea);
      lines = ErrorLines;
    end else if (kind < 10) begin
      base  = NoWindow;
      lines = 4;
    end else begin
      base  = area_of(int'(rng.range(0, 3)), GeneralArea);
      lines = GeneralLines;
    end
    size = rng.chance(50) ? 3'd3 : 3'(rng.range(0, 3));
    nbytes = 1 << size;
    addr = base + 32'(64 * rng.range(0, lines - 1)) + 32'(rng.range(0, 63));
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
    end else if (rng.chance(3)) begin
      burst = BURST_FIXED;
      len   = 8'(rng.range(0, 3));
    end else begin
      burst = BURST_INCR;
      len   = 8'(rng.range(0, 15));
      if (rng.chance(70)) addr = addr & ~32'(nbytes - 1);
      while ((addr & ~32'(nbytes - 1)) + (32'(len) + 1) * nbytes > base + 32'(64 * lines) && len > 0)
      len--;
    end
    read = env.make_read(port, 4'(rng.range(0, 3)), addr, len, size, burst);
    read.ar_delay = rng.range(0, 10);
    return read;
  endfunction

  // RANDOM APPLY
  // Windows drift back to their base form and a disabled port is enabled
  // again at the next apply, so decode errors stay a small part of the
  // traffic.
  virtual function void mutate(ref hb_tb_window_t next[TB_WINDOWS], ref bit [1:0] next_enable);
    next = env.windows;
    next_enable = env.port_enable;
    for (int index = 0; index < 4; index++) begin
      if (env.rng.chance(75)) begin
        next[index].enable = base_windows[index].enable;
        next[index].port_mask = base_windows[index].port_mask;
        next[index].limit_page = base_windows[index].limit_page;
      end
    end
    next_enable = 2'b11;

    repeat (env.rng.range(1, 2)) begin
      int index;
      int unsigned kind;
      index = int'(env.rng.range(0, 3));
      kind  = env.rng.range(0, 99);
      if (kind < 35) next[index].strict = !next[index].strict;
      else if (kind < 65) begin
        if (index >= 2) next[index].coherent = !next[index].coherent;
        else next[index].strict = !next[index].strict;
      end else if (kind < 74) next[index].enable = !next[index].enable;
      else if (kind < 83) next[index].port_mask = 2'(env.rng.range(1, 2));
      else if (kind < 92) begin
        next[index].limit_page = next[index].base_page + 20'(env.rng.chance(50) ? 0 : 2);
      end else begin
        next_enable[env.rng.range(0, 1)] = 1'b0;
      end
    end

    // A window over window 6 makes the shadow table illegal
    if (env.rng.chance(15)) next[8] = '{20'h70000, 20'h70000, 1, 1, 0, 2'b11};
  endfunction

  function string describe_change(hb_tb_window_t next[TB_WINDOWS], bit [1:0] next_enable);
    string text;
    text = $sformatf("enable %02b", next_enable);
    for (int index = 0; index < TB_WINDOWS; index++) begin
      if (same_window(next[index], env.windows[index])) continue;
      text = {
        text,
        $sformatf(
            ", window %0d pages %05h-%05h en %0b coh %0b strict %0b mask %02b",
            index,
            next[index].base_page,
            next[index].limit_page,
            next[index].enable,
            next[index].coherent,
            next[index].strict,
            next[index].port_mask
        )
      };
    end
    return text;
  endfunction

  task random_apply(string what);
    hb_tb_window_t next[TB_WINDOWS];
    bit [1:0] next_enable;
    string change;
    mutate(next, next_enable);
    stage(next, next_enable);
    change = describe_change(next, next_enable);
    if (overlapping(shadow)) begin
      apply_and_check(APPLY_REJECTED, what, 20_000);
      void'(env.model.error_record(ERR_APPLY_REJECTED, 0, 0, 0, 0, apply_cycle));
      rejected++;
    end else begin
      apply_and_check(APPLY_SWITCHED, what, 20_000);
      switched++;
    end
    $display("%s: %s, affected ports %02b, %s after %0d cycles (APPLY write at cycle %0d)", what,
             change, affected_ports, expect_overlap ? "rejected" :
             "switched", apply_time, apply_cycle);
  endtask

  // LIMITS
  task random_limits();
    bit [31:0] value;
    value = {10'b0, 6'(env.rng.range(1, 32)), 2'b0, 6'(env.rng.range(1, 16)), 2'b0,
             6'(env.rng.range(1, 32))};
    env.apb.write_ok(REG_LIMITS, value);
    limit_writes++;
  endtask

  // STICKY DROPS
  // The clear is made with no write in flight, so the model and the bridge
  // agree on every write placed around it.
  task clear_sticky();
    bit [31:0] value;
    bit [1:0] expected;
    for (int port = 0; port < TB_PORTS; port++)
      expected[port] = env.model.sticky_port[port] || env.model.sticky_id[port] != 0;
    env.apb.read_ok(REG_DROP_STICKY, value);
    if (value[1:0] != expected)
      tb_fail($sformatf("DROP_STICKY %02b, the model has %02b", value[1:0], expected));
    if (expected == 0) return;
    env.apb.write_ok(REG_DROP_STICKY, {30'b0, expected});
    for (int port = 0; port < TB_PORTS; port++) if (expected[port]) env.model.clear_sticky(port);
    env.apb.read_ok(REG_DROP_STICKY, value);
    if (value[1:0] != 0) tb_fail($sformatf("DROP_STICKY %02b after its clear", value[1:0]));
    sticky_clears++;
  endtask

  // ONE ROUND
  // In an isolated error round the error port sends nothing after its error
  // burst until every burst it sent has its B. Every later write of a
  // marked stream is then placed after the mark, so the stream drops of the
  // round have one count.
  task round(int number);
    int error_port;
    int error_at;
    bit isolate;
    error_port = env.rng.chance(60) ? int'(env.rng.range(0, 1)) : -1;
    error_at   = int'(env.rng.range(BurstsPerRound / 2, BurstsPerRound - 1));
    isolate    = error_port >= 0 && env.rng.chance(50);
    if (isolate) isolated_errors++;

    if (env.rng.chance(40)) begin
      bit [25:0] line;
      line = line_of(loss_lines[env.rng.range(0, loss_lines.size() - 1)]);
      if (!env.ace.write_back_errors.exists(line) || env.ace.write_back_errors[line] == 0) begin
        env.ace.write_back_errors[line] = 1;
        loss_injected++;
      end
    end
    if (env.rng.chance(30)) random_limits();

    held_back.delete();
    for (int count = 0; count < BurstsPerRound; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        hb_tb_burst item;
        if (port == error_port && count == error_at) item = error_burst(port);
        else item = mixed_burst(port);
        if (isolate && port == error_port && count > error_at) held_back.push_back(item);
        else env.send(port, item);
      end
    end
    if (isolate) begin
      feeding = 1;
      fork
        release_held(error_port);
      join_none
    end
    for (int count = 0; count < ReadsPerRound; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        hb_tb_read read = mixed_read(port);
        reads_sent.push_back(read);
        env.send_read(port, read);
      end
    end

    for (int index = 0; index < AppliesPerRound; index++) begin
      env.cycles(int'(env.rng.range(30, 400)));
      random_apply($sformatf("round %0d apply %0d", number, index));
    end
    wait (!feeding);
    env.wait_responses(100_000);
    env.wait_reads(100_000);
    wait_bridge_quiet();
    check_log($sformatf("round %0d", number));
    clear_sticky();
  endtask

  function int port_pending(int port);
    int count = 0;
    for (int id = 0; id < TB_AXI_IDS; id++) count += env.sb.outstanding[port][id].size();
    return count;
  endfunction

  task release_held(int port);
    int waited = 0;
    while (!env.dev[port].idle() || port_pending(port) != 0) begin
      env.cycles(1);
      waited++;
      if (waited > 100_000) tb_fail($sformatf("port %0d did not settle after its error burst", port));
    end
    foreach (held_back[index]) env.send(port, held_back[index]);
    held_back.delete();
    feeding = 0;
  endtask

  // No bridge request and no held line, so no error event is still on its
  // way to the log. The CPU agents keep running.
  task wait_bridge_quiet(int limit = 20_000);
    int waited = 0;
    int quiet = 0;
    while (quiet < 16) begin
      env.cycles(1);
      if (env.ace.held_count() == 0 && env.ace.reads.size() == 0 && env.ace.writes.size() == 0)
        quiet++;
      else quiet = 0;
      waited++;
      if (waited > limit)
        tb_fail($sformatf(
                "bridge still holds %0d lines after %0d cycles", env.ace.held_count(), limit));
    end
  endtask

  // ERROR LOG
  // ERR_COUNT is exact, except that a dropped write accepted before its
  // stream's mark was sure to be set may have been placed before or after
  // the mark, so it logs code 13 for none to all of its pieces (see the
  // reference model). ERR_INFO must hold an event that can have reached
  // the log first: one whose earliest cycle is no later than the latest
  // cycle of every event sure to occur. Two events within each other's
  // window may therefore both be accepted.
  task check_log(string what);
    bit [31:0] info;
    bit [31:0] addr;
    bit [31:0] count;
    int drop_low;
    int drop_high;
    int drop_exact;
    int drop_open;
    int undated;
    longint low;
    longint high;
    hb_tb_err_record definite[$];
    hb_tb_err_record open[$];
    hb_tb_err_record candidates[$];
    longint first_latest;
    bit matched;
    bit [15:0] codes;

    env.model.stream_drop_events(drop_low, drop_high, drop_exact, drop_open);
    low  = longint'(env.model.err_events) + longint'(drop_low);
    high = longint'(env.model.err_events) + longint'(drop_high);
    env.apb.read_ok(REG_ERR_COUNT, count);
    env.apb.read_ok(REG_ERR_INFO, info);
    env.apb.read_ok(REG_ERR_ADDR, addr);
    $display(
        "%s error log: ERR_COUNT %0d, model %0d to %0d (%s; stream drops %0d to %0d from %0d writes sure and %0d open), ERR_INFO %08h, ERR_ADDR %08h",
        what, count[15:0], low, high, env.model.error_summary(), drop_low, drop_high, drop_exact,
        drop_open, info, addr);
    if (low == high) count_exact++;
    else count_bounded++;
    if (!in_range(count[15:0], low, high))
      tb_fail($sformatf("%s: ERR_COUNT %0d, the model gives %0d to %0d", what, count[15:0], low,
                        high));
    total_logged += longint'(count[15:0]);

    // FIRST RECORD
    undated = env.model.date_records();
    if (undated != 0)
      tb_fail($sformatf("%s: %0d device error events with no B or R seen to date them", what,
                        undated));
    foreach (env.model.err_records[index]) definite.push_back(env.model.err_records[index]);
    env.model.stream_drop_records(definite, open);
    codes = 0;
    foreach (definite[index]) codes[definite[index].code] = 1;
    foreach (open[index]) codes[open[index].code] = 1;
    if (count[15:0] == 0) begin
      if (info[0]) tb_fail($sformatf("%s: ERR_INFO %08h with ERR_COUNT zero", what, info));
    end else if (!info[0]) begin
      tb_fail($sformatf("%s: ERR_INFO.VALID clear with ERR_COUNT %0d", what, count[15:0]));
    end else if (info[16]) begin
      record_overflow++;
      if (!codes[info[7:4]])
        tb_fail($sformatf("%s: ERR_INFO %08h with OVERFLOW holds code %0d, which no event had",
                          what, info, info[7:4]));
    end else begin
      first_latest = 64'h7FFF_FFFF_FFFF_FFFF;
      foreach (definite[index])
      if (definite[index].latest < first_latest) first_latest = definite[index].latest;
      foreach (definite[index]) if (definite[index].earliest <= first_latest)
        candidates.push_back(definite[index]);
      foreach (open[index]) if (open[index].earliest <= first_latest)
        candidates.push_back(open[index]);
      matched = 0;
      foreach (candidates[index]) begin
        hb_tb_err_record record = candidates[index];
        if (info[7:4] != 4'(record.code)) continue;
        if (record.source_known && (info[8] != 1'(record.port) || info[15:12] != record.id))
          continue;
        if (record.addr_known && addr != record.addr) continue;
        matched = 1;
      end
      if (matched && candidates.size() == 1) record_exact++;
      else if (matched) record_open++;
      // The run goes on after a wrong record, so the checks that follow
      // still run, and it fails at the end.
      if (!matched) begin
        foreach (candidates[index]) $display("  may be first: %s", candidates[index].describe());
        foreach (definite[index]) $display("  event: %s", definite[index].describe());
        foreach (open[index]) $display("  possible event: %s", open[index].describe());
        record_wrong++;
        defer_fail($sformatf(
                   "%s: ERR_INFO %08h ERR_ADDR %08h is none of the %0d events that can be first",
                   what, info, addr, candidates.size()));
      end
    end

    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);
    env.model.error_clear();
  endtask

  function bit in_range(bit [15:0] count, longint low, longint high);
    if (low > 64'hFFFF) low = 64'hFFFF;
    if (high > 64'hFFFF) high = 64'hFFFF;
    return longint'(count) >= low && longint'(count) <= high;
  endfunction

  // END OF TEST
  // Loss lines are written whole once more, so memory no longer depends on
  // which of their WriteBacks failed.
  task rewrite_loss_lines();
    int first;
    env.ace.write_back_errors.delete();
    idle_apply(base_windows, 2'b11);
    env.apb.write_ok(REG_LIMITS, {10'b0, 6'd32, 2'b0, 6'd16, 2'b0, 6'd32});
    first = env.model.writes.size();
    foreach (loss_lines[index]) begin
      hb_tb_burst item;
      item = env.make_burst(0, fold_id(4'h5), loss_lines[index], 7, 3, BURST_INCR);
      void'(cpu_sb.tag_burst(item, env.dev[0].rng, 0));
      env.send(0, item);
    end
    env.wait_responses();
    for (int index = first; index < env.model.writes.size(); index++) begin
      hb_tb_write write = env.model.writes[index];
      if (write.resp != RESP_OKAY)
        tb_fail($sformatf("rewrite of a loss line answered %0d: %s", write.resp, write.describe()));
    end
  endtask

  task drain_all(int limit = 40_000);
    int waited = 0;
    int quiet = 0;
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
      if (waited > limit)
        tb_fail($sformatf(
                "bridge still holds %0d lines after %0d cycles", env.ace.held_count(), limit));
    end
    if (env.ace.rack_count != env.ace.rlast_count)
      tb_fail($sformatf("%0d RACK for %0d reads", env.ace.rack_count, env.ace.rlast_count));
    if (env.ace.wack_count != env.ace.b_count)
      tb_fail($sformatf("%0d WACK for %0d writes", env.ace.wack_count, env.ace.b_count));
  endtask

  // The reference image is compared on every byte outside the CPU lines,
  // where CPU stores also land.
  function void check_device_image();
    bit [7:0] allowed[bit [31:0]][$];
    int checked = 0;
    env.model.expected_image(allowed);
    foreach (allowed[addr]) begin
      bit [7:0] value;
      bit match;
      if (cpu_line.exists(line_of(addr)) || allowed[addr].size() == 0) continue;
      value = env.ace.read_byte(addr);
      match = 0;
      foreach (allowed[addr][index]) if (allowed[addr][index] == value) match = 1;
      if (!match)
        tb_fail($sformatf("memory byte %08h is %02h, expected one of %p", addr, value, allowed[addr]
                ));
      checked++;
    end
    $display("memory check outside the CPU lines: %0d bytes compared", checked);
  endfunction

  // END OF TEST
  task check_error_log();
    bit [31:0] status;
    check_log("end of test");
    env.apb.read_ok(REG_IRQ_STATUS, status);
    $display(
        "error log: %0d events in all, ERR_COUNT exact in %0d checks and within a stream drop range in %0d. ERR_INFO the one possible first event in %0d checks, one of several in %0d, OVERFLOW in %0d, not a possible first event in %0d",
        total_logged, count_exact, count_bounded, record_exact, record_open, record_overflow,
        record_wrong);
    if (total_logged != 0 && !status[IRQ_ERROR]) tb_fail("IRQ_STATUS.ERROR clear after errors");
    if (status[IRQ_FATAL]) tb_fail("IRQ_STATUS.FATAL set");
    if ((env.model.drop_events != 0 || ace_b_errors != 0) && !status[IRQ_DROP])
      tb_fail("IRQ_STATUS.DROP clear after a drop or a WriteBack error");
  endtask

  virtual task body();
    bit [31:0] lines[$];
    env.watchdog_limit = 600_000;
    for (int port = 0; port < TB_PORTS; port++) begin
      env.dev[port].aw_gap_pct  = 15;
      env.dev[port].w_gap_pct   = 15;
      env.dev[port].b_ready_pct = 75;
      env.dev[port].ar_gap_pct  = 20;
      env.dev[port].r_ready_pct = 75;
    end
    env.ace.ar_ready_pct = 85;
    env.ace.aw_ready_pct = 85;
    env.ace.w_ready_pct = 85;
    env.ace.cr_ready_pct = 85;
    env.ace.cd_ready_pct = 85;
    env.ace.pass_dirty_pct = 15;

    err_monitor = new(env.ace.vif, env.sys, env.model);
    fork
      err_monitor.run();
      err_monitor.watch_b(0, env.dev[0].vif, env.sb);
      err_monitor.watch_b(1, env.dev[1].vif, env.sb);
    join_none
    for (int port = 0; port < TB_PORTS; port++) begin
      env.dev[port].stray_strobes = 1;
      env.dev[port].stray_pattern = env.rng.next() [7:0];
    end

    cpu_sb = new(env.model, env.sys);
    env.ace.enable_cpus(tb_seed, cpu_sb);
    env.ace.snoop_enable = 1;
    base_setup(8);
    base_windows = env.windows;
    env.ace.probe_snoop();

    // A drain of serial WriteNoSnoops behind backpressure may run long, and
    // an abort would hide which table a resumed AW used.
    env.apb.write_ok(REG_DRAIN_TIMEOUT, 32'hFFFF);

    for (int window = 0; window < 2; window++) begin
      for (int line = 0; line < CpuLines; line++) begin
        bit [31:0] addr = area_of(window, CpuArea) + 32'(64 * line);
        lines.push_back(addr);
        cpu_line[line_of(addr)] = 1;
      end
      for (int line = 0; line < LossLines; line++)
      loss_lines.push_back(area_of(window, LossArea) + 32'(64 * line));
    end
    for (int window = 0; window < 4; window++) begin
      for (int line = 0; line < ErrorLines; line++)
      env.ace.inject_error(area_of(window, ErrorArea) + 32'(64 * line));
    end
    foreach (env.ace.cpus[index]) begin
      env.ace.cpus[index].lines  = lines;
      env.ace.cpus[index].active = 1'b1;
    end
    fork
      watch_ace_errors();
    join_none

    adjust_knobs();
    for (int number = 0; number < round_count; number++) round(number);

    rewrite_loss_lines();
    clear_sticky();
    drain_all();
    cpu_sb.check_final(env.ace);
    check_device_image();
    env.rsb.report();
    env.ace.report_snoops();
    check_error_log();
    $display(
        "system: %0d writes, %0d reads, %0d applies switched, %0d rejected, %0d LIMITS writes, %0d sticky clears, %0d WriteBack errors armed, %0d drop events, %0d isolated error rounds",
        env.model.writes.size(), reads_sent.size(), switched, rejected, limit_writes,
        sticky_clears, loss_injected, env.model.drop_events, isolated_errors);
    $display(
        "narrow writes: %0d bursts of 8-bit beats, %0d INCR bursts off their size; device reads of CPU lines: %0d, %0d cells checked by tag, %0d held a CPU store",
        byte_bursts, unaligned_bursts, cpu_reads, cpu_sb.read_cells, cpu_sb.read_cells_cpu);
    $display("apply time: longest %0d cycles (%s, backpressure and errors)", worst_apply,
             tb_test_name);
    if (switched == 0) tb_fail("no apply switched");
    if (byte_bursts == 0 || unaligned_bursts == 0) tb_fail("no narrow burst of 8-bit beats or off its size");
    if (cpu_sb.read_cells_cpu == 0) tb_fail("no device read of a CPU line returned a CPU store");
    report_deferred();
    if (env.ace.snoops_held < longint'(MinHeldSnoops))
      tb_fail($sformatf(
              "only %0d snoops reached a line the bridge held, %0d needed",
              env.ace.snoops_held,
              MinHeldSnoops
              ));
  endtask
endclass

// APPLY BOUND UNDER FULL WRITE TRAFFIC
// The target's conditions: 40-cycle ownership, every ACE channel ready in
// every cycle and both ports writing back to back. Each apply changes the
// ordering mode or the coherent bit of a window while the ports write a
// random mix over the four base windows. The bound is 256 cycles, plus the
// beats beyond 16 of every longer burst that an affected port had accepted
// and not yet answered when the apply started.
class hb_tb_apply_bound_random_test extends hb_tb_reconfig_test;
  localparam int Applies = 8;
  localparam int QueueDepth = 150;
  localparam int BurstBeats = 16;
  localparam int LongPct = 4;

  bit [31:0] window_base[4] = '{32'h1000_0000, 32'h2000_0000, 32'h3000_0000, 32'h4000_0000};
  int        worst_margin;
  int        long_bursts;

  function new(hb_tb_env env);
    super.new(env);
    worst_margin = -1_000_000;
  endfunction

  function hb_tb_burst bound_burst(int port, bit [31:0] area);
    hb_tb_rng rng = env.dev[port].rng;
    bit [31:0] addr;
    bit [2:0] size;
    bit [7:0] len;
    bit [1:0] burst;
    int unsigned nbytes;
    int unsigned kind;
    int strobe_mode;
    kind = rng.range(0, 99);
    strobe_mode = 0;
    burst = BURST_INCR;
    if (kind < int'(LongPct)) begin
      addr = area + 32'(64 * rng.range(0, 31));
      size = 3;
      len  = 8'(rng.range(BurstBeats, 63));
      long_bursts++;
    end else if (kind < 50) begin
      addr = area + 32'(64 * rng.range(0, 31));
      size = 3;
      len  = 7;
    end else begin
      size = rng.chance(60) ? 3'd3 : 3'(rng.range(0, 3));
      nbytes = 1 << size;
      addr = area + 32'(64 * rng.range(0, 31)) + 32'(rng.range(0, 63));
      addr = addr & ~32'(nbytes - 1);
      strobe_mode = int'(rng.range(0, 2));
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
      end else begin
        len = 8'(rng.range(0, 15));
      end
    end
    return env.make_burst(port, 4'(rng.range(0, 3)), addr, len, size, burst, strobe_mode);
  endfunction

  // Every burst of a port goes to the windows of the mix, in a page of its
  // own per apply so lines of one apply do not linger into the next.
  task queue_traffic(int number, bit [3:0] mix);
    for (int count = 0; count < QueueDepth; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        hb_tb_rng rng = env.dev[port].rng;
        int window;
        bit [31:0] area;
        do window = int'(rng.range(0, 3)); while (!mix[window]);
        area = window_base[window] + 32'(number % 8) * 32'h2000 + 32'(port) * 32'h1000;
        env.send(port, bound_burst(port, area));
      end
    end
  endtask

  function bit [1:0] ports_with_traffic();
    bit [1:0] ports;
    for (int port = 0; port < TB_PORTS; port++)
      ports[port] = env.dev[port].aw_queue.size() != 0 || env.dev[port].aw_item != null;
    return ports;
  endfunction

  function int long_beats_in_flight();
    int extra = 0;
    foreach (env.model.writes[index]) begin
      hb_tb_write write = env.model.writes[index];
      if (!affected_ports[write.port] || int'(write.len) + 1 <= BurstBeats) continue;
      if (write.aw_cycle > apply_cycle + longint'(StopCycles)) continue;
      if (write.b_cycle >= 0 && write.b_cycle <= apply_cycle) continue;
      extra += int'(write.len) + 1 - BurstBeats;
    end
    return extra;
  endfunction

  // Writes accepted up to the stop and not answered at the APPLY write, per
  // port. Those accepted in the cycles between the two are drained as well.
  function string in_flight();
    int coherent[TB_PORTS];
    int non_coherent[TB_PORTS];
    foreach (env.model.writes[index]) begin
      hb_tb_write write = env.model.writes[index];
      if (write.aw_cycle > apply_cycle + longint'(StopCycles) ||
          (write.b_cycle >= 0 && write.b_cycle <= apply_cycle))
        continue;
      if (write.coherent) coherent[write.port]++;
      else non_coherent[write.port]++;
    end
    return $sformatf("in flight %0d+%0d and %0d+%0d (coherent+non-coherent)", coherent[0],
                     non_coherent[0], coherent[1], non_coherent[1]);
  endfunction

  task one_apply(int number);
    hb_tb_window_t next[TB_WINDOWS];
    bit [3:0] mix;
    bit [1:0] traffic_at_end;
    int window;
    int bound;
    string change;
    longint no_snoop_before;
    longint no_snoops;

    // The changed window always carries traffic, and a third of the mixes
    // use it alone.
    window = int'(env.rng.range(0, 3));
    mix = env.rng.chance(33) ? 4'b0 : 4'(env.rng.range(1, 15));
    mix[window] = 1'b1;
    next = env.windows;
    if (env.rng.chance(50)) begin
      next[window].coherent = !next[window].coherent;
      change = $sformatf("window %0d to %s", window, next[window].coherent ? "coherent" :
                         "non-coherent");
    end else begin
      next[window].strict = !next[window].strict;
      change = $sformatf("window %0d to %s", window, next[window].strict ? "strict" : "relaxed");
    end

    queue_traffic(number, mix);
    stage(next, env.port_enable);
    env.cycles(int'(env.rng.range(100, 400)));
    prepare_apply();
    if (ports_with_traffic() != 2'b11)
      tb_fail($sformatf("apply %0d: traffic ran out before the APPLY write", number));
    no_snoop_before = env.ace.write_no_snoop_total;
    issue_apply(1);
    wait_apply_end(4_000);
    no_snoops = env.ace.write_no_snoop_total - no_snoop_before;
    traffic_at_end = ports_with_traffic();
    finish_apply(APPLY_SWITCHED, change);
    if (traffic_at_end != 2'b11)
      tb_fail($sformatf("apply %0d: traffic ran out before the apply ended", number));

    bound = ApplyTarget + long_beats_in_flight();
    $display("apply %0d: %s, mix %04b, %s, %0d WriteNoSnoops, %0d cycles, bound %0d", number,
             change, mix, in_flight(), no_snoops, apply_time, bound);
    if (apply_time - bound > worst_margin) worst_margin = apply_time - bound;
    if (apply_time > bound)
      defer_fail($sformatf(
              "apply %0d (%s, mix %04b) took %0d cycles, bound %0d", number, change, mix, apply_time,
              bound));
    env.wait_responses(100_000);
  endtask

  virtual task body();
    if (tb_skip(hb_pkg::NUM_LINES < 32,
                "the 256-cycle apply figure counts on 32 line buffers"))
      return;
    env.watchdog_limit = 400_000;
    base_setup(8);
    for (int number = 0; number < Applies; number++) one_apply(number);
    env.drain_and_check(40_000);
    set_irq_enable(1);
    env.expect_no_error();
    $display("apply time: longest %0d cycles over %0d applies, %0d long bursts (apply_bound_random)",
             worst_apply, Applies, long_bursts);
    report_deferred();
  endtask
endclass

function automatic hb_tb_test create_system_test(string name, hb_tb_env env);
  hb_tb_system_random_test system_random;
  hb_tb_apply_bound_random_test apply_bound_random;
  case (name)
    "system_random": begin
      system_random = new(env);
      return system_random;
    end
    "apply_bound_random": begin
      apply_bound_random = new(env);
      return apply_bound_random;
    end
    default: return null;
  endcase
endfunction
