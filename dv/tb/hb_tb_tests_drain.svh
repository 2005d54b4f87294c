// DRAIN AGAINST A WAITING COHERENT WRITE
// Port 0 holds a few partly written lines of window 0 with the idle counter
// off, and then streams lines into window 0 that end with F (line L) and P
// (the same bytes of L, in F's stream). P waits to be placed until F
// commits. The APPLY write follows the last AW the case needs and turns
// window 0 non-coherent. The first ownership request of L is slowed, so F
// commits after the drain's close of window 0 would have taken effect.
class hb_tb_drain_waiting_test extends hb_tb_isolation_apply_test;
  localparam int HeldLines = 4;
  localparam int StreamLines = 6;
  localparam int PortOneBursts = 60;
  localparam int OwnDelay = 80;  // on top of the model's 40 cycles
  // Cycle 3 after the APPLY write is drain cycle 1, and the close of window
  // 0 takes effect at the end of drain cycle 64 at the latest.
  localparam int DrainCloseCycle = 66;
  localparam bit [31:0] HeldBase = 32'h1000_2000;
  localparam bit [31:0] StreamBase = 32'h1000_8000;
  localparam bit [31:0] LineBase = 32'h1000_C000;
  localparam bit [31:0] PortOneBase = 32'h2000_2000;

  hb_tb_window_t base_windows[TB_WINDOWS];

  // WRITEBACKS OF THE WATCHED LINE
  bit watch_on;
  bit [511:0] write_back_images[$];
  longint write_back_cycles[$];

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  // The delay is taken at the AR handshake, so a second request of the line
  // sees the model's usual latency.
  task slow_first_request(bit [25:0] line);
    int waited = 0;
    env.ace.own_delay[line] = OwnDelay;
    while (!env.ace.own_requests.exists(line) || env.ace.own_requests[line] == 0) begin
      @(posedge env.sys.clk);
      waited++;
      if (waited > 20_000) return;
    end
    env.ace.own_delay.delete(line);
  endtask

  // The interconnect model keeps the data of the latest WriteBack of a line
  // and counts its WriteBacks and Evicts, so each new count is copied here.
  task watch_write_backs(bit [25:0] line);
    int unsigned seen = 0;
    write_back_images.delete();
    write_back_cycles.delete();
    watch_on = 1;
    while (watch_on) begin
      @(negedge env.sys.clk);
      if (env.ace.wb_data_generation.exists(line) && env.ace.wb_data_generation[line] != seen) begin
        bit [511:0] image;
        seen = env.ace.wb_data_generation[line];
        for (int index = 0; index < TB_LINE_BYTES; index++)
          image[8*index+:8] = env.ace.wb_data[line][index];
        write_back_images.push_back(image);
        write_back_cycles.push_back(env.sys.cycle);
      end
    end
  endtask

  // Line image after the given writes in order, from the reference model's
  // pieces and the initial memory contents
  function bit [511:0] expected_line(bit [25:0] line, hb_tb_write writes[$]);
    bit [511:0] image;
    for (int index = 0; index < TB_LINE_BYTES; index++)
      image[8*index+:8] = init_byte({line, 6'(index)});
    foreach (writes[k]) begin
      foreach (env.model.pieces[writes[k].seq][index]) begin
        hb_tb_piece piece = env.model.pieces[writes[k].seq][index];
        bit [7:0] value[64];
        bit [63:0] mask;
        if (piece.line != line) continue;
        mask = piece.written(value);
        for (int offset = 0; offset < TB_LINE_BYTES; offset++)
          if (mask[offset]) image[8*offset+:8] = value[offset];
      end
    end
    return image;
  endfunction

  function string first_difference(bit [511:0] seen, bit [511:0] expected);
    for (int index = 0; index < TB_LINE_BYTES; index++)
      if (seen[8*index+:8] != expected[8*index+:8])
        return $sformatf("byte %0d is %02h, expected %02h", index, seen[8*index+:8],
                         expected[8*index+:8]);
    return "";
  endfunction

  function longint first_grant(bit [25:0] line);
    if (!env.ace.hold_start.exists(line) || env.ace.hold_start[line].size() == 0) return -1;
    return env.ace.hold_start[line][0];
  endfunction

  function int requests_of(bit [25:0] line);
    return env.ace.own_requests.exists(line) ? int'(env.ace.own_requests[line]) : 0;
  endfunction

  function int write_backs_of(bit [25:0] line);
    return env.ace.write_backs.exists(line) ? int'(env.ace.write_backs[line]) : 0;
  endfunction

  function hb_tb_write oldest_write(int port, bit [31:0] addr, bit [3:0] id);
    foreach (env.model.writes[index]) begin
      hb_tb_write write = env.model.writes[index];
      if (write.port == port && write.addr == addr && write.id == id) return write;
    end
    return null;
  endfunction

  // Held lines of window 0, then the port 0 stream up to F and P. F and P
  // are whole lines, or half a line and the quarter inside it.
  task held_lines(int number);
    bit [31:0] held;
    held = HeldBase + 32'h2000 * 32'(number);
    for (int line = 0; line < HeldLines; line++)
      env.send(0, env.make_burst(0, 4'h3, held + 32'(64 * line) + 32'(16 * (line % 3)), 1, 3,
                                 BURST_INCR));
    wait_port(0, 10_000);
    env.cycles(20);
    if (env.ace.held_count() != HeldLines)
      tb_fail($sformatf("case %0d: bridge holds %0d lines before the stream, expected %0d", number,
                        env.ace.held_count(), HeldLines));
  endtask

  task port_zero_stream(int number, bit [3:0] stream_id, bit [3:0] first_id, bit [3:0] second_id,
                        bit full_line);
    bit [31:0] line_addr;
    bit [31:0] stream_addr;
    line_addr = LineBase + 32'h1000 * 32'(number);
    stream_addr = StreamBase + 32'h1000 * 32'(number);
    for (int count = 0; count < StreamLines; count++)
      env.send(0, env.make_burst(0, stream_id, stream_addr + 32'(64 * count), 7, 3, BURST_INCR));
    if (full_line) begin
      env.send(0, env.make_burst(0, first_id, line_addr, 7, 3, BURST_INCR));
      env.send(0, env.make_burst(0, second_id, line_addr, 7, 3, BURST_INCR));
    end else begin
      env.send(0, env.make_burst(0, first_id, line_addr, 3, 3, BURST_INCR));
      env.send(0, env.make_burst(0, second_id, line_addr + 32'h10, 1, 3, BURST_INCR));
    end
  endtask

  task port_one_stream(int number, bit [31:0] base, int bursts);
    for (int count = 0; count < bursts; count++)
      env.send(1, env.make_burst(1, 4'h1, base + 32'h1000 * 32'(number) + 32'(64 * count), 7, 3,
                                 BURST_INCR));
  endtask

  function string write_back_list();
    string text = "";
    foreach (write_back_cycles[index])
      text = {text, $sformatf(" %0d", write_back_cycles[index] - apply_cycle)};
    return text == "" ? " none" : text;
  endfunction
endclass

// DRAIN CLOSE WHILE THE WRITE WAITS
// Window 0 lists port 0 only, so port 1 streams whole lines into window 1
// through the apply. Case 0 is a strict stream with whole lines (F and P
// on different IDs), case 1 a relaxed window with F, P and the stream on
// one ID and partial lines. The drain must not close L before P is placed:
// L is taken once and written back once, with F's bytes under P's.
class hb_tb_apply_drain_waiting_write_test extends hb_tb_drain_waiting_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task one_case(int number, bit full_line);
    hb_tb_window_t base[TB_WINDOWS];
    hb_tb_window_t next[TB_WINDOWS];
    hb_tb_write first_write;
    hb_tb_write waiting_write;
    hb_tb_write in_order[$];
    bit [31:0] line_addr;
    bit [31:0] waiting_addr;
    bit [25:0] line;
    bit [3:0] stream_id;
    bit [3:0] first_id;
    bit [3:0] second_id;
    bit [511:0] expected;
    longint grant;
    int port_one_during;
    string what;
    line_addr = LineBase + 32'h1000 * 32'(number);
    waiting_addr = full_line ? line_addr : line_addr + 32'h10;
    line = line_of(line_addr);
    stream_id = full_line ? 4'h0 : 4'h2;
    first_id = full_line ? 4'h1 : 4'h2;
    second_id = 4'h2;
    what = full_line ? "strict stream, whole lines" : "same-ID stream, partial lines";

    base = base_windows;
    base[0].port_mask = 2'b01;
    base[0].strict = full_line;
    idle_apply(base, env.port_enable);
    set_evict(0, 1);
    held_lines(number);

    next = env.windows;
    next[0].coherent = 0;
    stage(next, env.port_enable);
    prepare_apply();
    fork
      slow_first_request(line);
      watch_write_backs(line);
    join_none
    port_one_stream(number, PortOneBase, PortOneBursts);
    port_zero_stream(number, stream_id, first_id, second_id, full_line);
    wait_accepted_id(0, waiting_addr, second_id, waiting_write, 4_000);
    issue_apply(1);
    wait_apply_end(4_000);
    finish_apply(APPLY_SWITCHED, $sformatf("window 0 to non-coherent, %s", what));
    check_apply_time(what, ApplyTarget);

    first_write = oldest_write(0, line_addr, first_id);
    grant = first_grant(line);
    if (grant < 0 || grant <= apply_cycle + longint'(DrainCloseCycle))
      tb_fail($sformatf(
              "%s: the case did not form, L first owned %0d cycles after the APPLY write, drain close by %0d",
              what, grant - apply_cycle, DrainCloseCycle));
    port_one_during = 0;
    foreach (env.model.writes[index]) begin
      hb_tb_write write = env.model.writes[index];
      if (write.port == 1 && write.aw_cycle > apply_cycle + longint'(StopCycles) &&
          write.aw_cycle < end_cycle)
        port_one_during++;
    end
    if (port_one_during == 0)
      defer_fail($sformatf("%s: port 1 took no AW during the apply, which does not affect it",
                           what));

    env.wait_responses(20_000);
    expect_resp(first_write, RESP_OKAY, "F");
    expect_resp(waiting_write, RESP_OKAY, "P");
    watch_on = 0;
    $display(
        "%s: after the APPLY write, P's AW at %0d, L first owned at %0d, F's B at %0d, P's B at %0d, WriteBacks of L at%s, port 1 took %0d AWs in the apply",
        what, waiting_write.aw_cycle - apply_cycle, grant - apply_cycle,
        first_write.b_cycle - apply_cycle, waiting_write.b_cycle - apply_cycle, write_back_list(),
        port_one_during);

    $display("line %08h: %0d ownership requests, %0d WriteBacks", line_addr, requests_of(line),
             write_backs_of(line));
    if (requests_of(line) != 1 || write_backs_of(line) != 1)
      defer_fail($sformatf(
                 "%s: line %08h taken %0d times and written back %0d times, expected once each: the drain closed it while P waited",
                 what, line_addr, requests_of(line), write_backs_of(line)));
    in_order.push_back(first_write);
    in_order.push_back(waiting_write);
    expected = expected_line(line, in_order);
    if (write_back_images.size() == 0)
      defer_fail($sformatf("%s: no WriteBack data of L seen", what));
    else if (write_back_images[0] != expected)
      defer_fail($sformatf("%s: first WriteBack of L does not hold F then P: %s", what,
                           first_difference(write_back_images[0], expected)));

    set_evict(8, 4);
    env.apb.write_ok(REG_IRQ_ENABLE, 0);
    env.drain_and_check(20_000);
  endtask

  virtual task body();
    if (tb_skip(hb_pkg::NUM_LINES < 32, "holds 4 lines while it streams through 6 more")) return;
    env.watchdog_limit = 100_000;
    setup_apply_case();
    base_windows = env.windows;
    one_case(0, 1);
    one_case(1, 0);
    set_irq_enable(1);
    env.expect_no_error();
    report_deferred();
  endtask
endclass

// DRAIN WITH A READ WAITING ON THE LINE
// As above with window 0 listing both ports, and port 1 reads L after P's
// AW handshake and before the APPLY write. The read closes L at once even
// though P waits: F's commit is followed by a WriteBack of L without P, the
// read, and a second ownership request that takes P. Case 0 uses the
// model's ownership latency and must meet the apply target. Case 1 slows
// the first request of L, which is outside the conditions of the target,
// so it checks that the apply switches and reports its time.
class hb_tb_apply_drain_waiting_write_read_test extends hb_tb_drain_waiting_test;
  // F's ownership (up to 120 cycles and the fill), commit, a WriteBack with
  // a 40-cycle B, the read (20 cycles and 8 beats), P's ownership (40
  // cycles and the fill), about 260 cycles, and the bound allows twice that.
  localparam int CaseBound = 520;

  bit apply_ended;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task one_case(int number, bit slow);
    hb_tb_window_t next[TB_WINDOWS];
    hb_tb_write first_write;
    hb_tb_write waiting_write;
    hb_tb_write in_order[$];
    hb_tb_read read;
    bit [31:0] line_addr;
    bit [31:0] waiting_addr;
    bit [25:0] line;
    bit full_line;
    bit [511:0] expected;
    longint grant;
    int waited;
    string what;
    full_line = !slow;
    line_addr = LineBase + 32'h1000 * 32'(number);
    waiting_addr = full_line ? line_addr : line_addr + 32'h10;
    line = line_of(line_addr);
    what = slow ? "slow first ownership, partial lines" : "usual ownership, whole lines";

    idle_apply(base_windows, env.port_enable);
    set_evict(0, 1);
    held_lines(number);

    next = env.windows;
    next[0].coherent = 0;
    stage(next, env.port_enable);
    prepare_apply();
    fork
      watch_write_backs(line);
    join_none
    if (slow) begin
      fork
        slow_first_request(line);
      join_none
    end
    port_one_stream(number, PortOneBase, StreamLines);
    port_zero_stream(number, 4'h0, 4'h1, 4'h2, full_line);
    wait_accepted_id(0, waiting_addr, 4'h2, waiting_write, 4_000);
    read = env.make_read(1, 4'h3, line_addr, 7, 3, BURST_INCR);
    env.send_read(1, read);
    waited = 0;
    while (read.ar_cycle < 0) begin
      env.cycles(1);
      waited++;
      if (waited > 200) tb_fail($sformatf("%s: port 1 did not take the read's AR", what));
    end
    issue_apply(1);
    apply_ended = 0;
    fork
      begin
        wait_apply_end(4_000);
        apply_ended = 1;
      end
    join_none

    first_write = oldest_write(0, line_addr, 4'h1);
    waited = 0;
    while (!(read.done && first_write.responded && waiting_write.responded)) begin
      env.cycles(1);
      waited++;
      if (waited > CaseBound)
        tb_fail($sformatf(
                "%s: %0d cycles after the read's AR, read done %0d, F answered %0d, P answered %0d",
                what, CaseBound, read.done, first_write.responded, waiting_write.responded));
    end
    while (!apply_ended) env.cycles(1);
    finish_apply(APPLY_SWITCHED, $sformatf("window 0 to non-coherent with a read on L, %s", what));
    if (slow)
      $display("apply time: %0d cycles, outside the target's conditions (%s)", apply_time, what);
    else check_apply_time(what, ApplyTarget);

    grant = first_grant(line);
    if (grant < 0 || grant <= read.ar_cycle + 8)
      tb_fail($sformatf(
              "%s: the case did not form, L first owned %0d cycles after the read's AR",
              what, grant - read.ar_cycle));
    env.wait_responses(20_000);
    expect_resp(first_write, RESP_OKAY, "F");
    expect_resp(waiting_write, RESP_OKAY, "P");
    watch_on = 0;
    $display(
        "%s: after the APPLY write, read's AR at %0d, L first owned at %0d, F's B at %0d, read done at %0d, P's B at %0d, WriteBacks of L at%s",
        what, read.ar_cycle - apply_cycle, grant - apply_cycle, first_write.b_cycle - apply_cycle,
        read.last_cycle - apply_cycle, waiting_write.b_cycle - apply_cycle, write_back_list());

    $display("line %08h: %0d ownership requests, %0d WriteBacks", line_addr, requests_of(line),
             write_backs_of(line));
    if (requests_of(line) != 2 || write_backs_of(line) != 2)
      defer_fail($sformatf(
                 "%s: line %08h taken %0d times and written back %0d times, expected twice each: the read closes L and P takes it again",
                 what, line_addr, requests_of(line), write_backs_of(line)));
    in_order.push_back(first_write);
    expected = expected_line(line, in_order);
    if (write_back_images.size() == 0)
      defer_fail($sformatf("%s: no WriteBack data of L seen", what));
    else if (write_back_images[0] != expected)
      defer_fail($sformatf("%s: first WriteBack of L does not hold F alone: %s", what,
                           first_difference(write_back_images[0], expected)));
    in_order.push_back(waiting_write);
    expected = expected_line(line, in_order);
    if (write_back_images.size() > 1 && write_back_images[1] != expected)
      defer_fail($sformatf("%s: second WriteBack of L does not hold F then P: %s", what,
                           first_difference(write_back_images[1], expected)));

    set_evict(8, 4);
    env.apb.write_ok(REG_IRQ_ENABLE, 0);
    env.drain_and_check(20_000);
  endtask

  virtual task body();
    if (tb_skip(hb_pkg::NUM_LINES < 32, "holds 4 lines while it streams through 6 more")) return;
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

function automatic hb_tb_test create_drain_test(string name, hb_tb_env env);
  hb_tb_apply_drain_waiting_write_test apply_drain_waiting_write;
  hb_tb_apply_drain_waiting_write_read_test apply_drain_waiting_write_read;
  case (name)
    "apply_drain_waiting_write": begin
      apply_drain_waiting_write = new(env);
      return apply_drain_waiting_write;
    end
    "apply_drain_waiting_write_read": begin
      apply_drain_waiting_write_read = new(env);
      return apply_drain_waiting_write_read;
    end
    default: return null;
  endcase
endfunction
