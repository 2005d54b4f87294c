// TEST BASE
class hb_tb_test;
  hb_tb_env env;

  function new(hb_tb_env env);
    this.env = env;
  endfunction

  virtual task body();
  endtask

  task run();
    env.start();
    env.reset_dut(8);
    body();
    tb_pass();
  endtask

  task finish_clean();
    env.drain_and_check();
    env.expect_no_error();
  endtask

  // Random burst inside one page of a window. The length is cut so the
  // burst never crosses the page.
  function hb_tb_burst random_burst(int port, int window, int unsigned lines, bit [3:0] id,
                                    bit allow_fixed);
    hb_tb_rng rng = env.dev[port].rng;
    bit [31:0] page_base;
    bit [31:0] addr;
    bit [2:0] size;
    bit [1:0] burst;
    bit [7:0] len;
    int unsigned nbytes;
    int unsigned kind;
    page_base = {env.windows[window].base_page, 12'b0} + 32'(port * 32'h800);
    size = 3'(rng.range(0, 3));
    if (rng.chance(50)) size = 3;
    nbytes = 1 << size;
    kind   = rng.range(0, 99);
    addr   = page_base + 32'(64 * rng.range(0, lines - 1)) + 32'(rng.range(0, 63));
    if (allow_fixed && kind < 4) begin
      burst = BURST_FIXED;
      len   = 8'(rng.range(0, 3));
      addr  = addr & ~32'(nbytes - 1);
    end else if (kind < 25) begin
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
    return env.make_burst(port, id, addr, len, size, burst, int'(rng.range(0, 2)));
  endfunction
endclass

// SMOKE
class hb_tb_smoke_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.watchdog_limit = 20_000;
    env.setup();
    env.send(0, env.make_burst(0, 4'h1, 32'h1000_0040, 7, 3, BURST_INCR));
    env.send(1, env.make_burst(1, 4'h2, 32'h2000_0080, 7, 3, BURST_INCR));
    finish_clean();
    if (env.sb.resp_count[0][RESP_OKAY] != 1 || env.sb.resp_count[1][RESP_OKAY] != 1)
      tb_fail("expected one OKAY B per port");
  endtask
endclass

// STRICT STREAM
// Both ports write a small set of lines in strict windows, so younger writes
// of one stream overwrite older ones and the final bytes show the order.
class hb_tb_strict_stream_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.watchdog_limit = 100_000;
    env.setup();
    for (int count = 0; count < 40; count++) begin
      env.send(0, random_burst(0, 0, 8, 4'(env.rng.range(0, 15)), 0));
      env.send(1, random_burst(1, 2, 8, 4'(env.rng.range(0, 15)), 0));
    end
    finish_clean();
  endtask
endclass

// RELAXED STREAM
class hb_tb_relaxed_stream_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.watchdog_limit = 100_000;
    env.setup();
    for (int count = 0; count < 40; count++) begin
      env.send(0, random_burst(0, 1, 8, 4'(env.rng.range(0, 3)), 0));
      env.send(1, random_burst(1, 3, 8, 4'(env.rng.range(0, 3)), 0));
    end
    finish_clean();
  endtask
endclass

// FULL AND PARTIAL LINES
class hb_tb_full_and_partial_lines_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    longint make_unique_before;
    env.watchdog_limit = 100_000;
    env.setup();

    // A lone full-line write is its stream head with every strobe set.
    make_unique_before = env.ace.make_unique_total;
    for (int line = 0; line < 4; line++) begin
      env.send(0, env.make_burst(0, 4'h0, 32'h1000_1000 + 32'(64 * line), 7, 3, BURST_INCR));
      env.wait_responses();
    end
    if (env.ace.make_unique_total - make_unique_before < 4)
      tb_fail($sformatf(
              "%0d MakeUnique for 4 lone full-line writes",
              env.ace.make_unique_total - make_unique_before
              ));

    for (int count = 0; count < 24; count++) begin
      bit [31:0] base;
      base = 32'h1000_2000 + 32'(64 * env.rng.range(0, 15));
      case (env.rng.range(
          0, 4
      ))
        0: env.send(0, env.make_burst(0, 4'h1, base, 7, 3, BURST_INCR));
        1: env.send(0, env.make_burst(0, 4'h2, base, 15, 3, BURST_INCR));
        2: env.send(0, env.make_burst(0, 4'h3, base, 7, 3, BURST_INCR, 1));
        3: env.send(0, env.make_burst(0, 4'h4, base + 32'(env.rng.range(1, 7)), 3, 3, BURST_INCR));
        default:
        env.send(0, env.make_burst(0, 4'h5, base + 32'(2 * env.rng.range(0, 7)), 5, 1, BURST_INCR));
      endcase
      base = 32'h2000_2000 + 32'(64 * env.rng.range(0, 15));
      case (env.rng.range(
          0, 3
      ))
        0: env.send(1, env.make_burst(1, 4'h6, base, 7, 3, BURST_INCR));
        1: env.send(1, env.make_burst(1, 4'h7, base + 32'h20, 3, 3, BURST_WRAP));
        2: env.send(1, env.make_burst(1, 4'h8, base, 15, 2, BURST_INCR, 2));
        default: env.send(1, env.make_burst(1, 4'h9, base + 32'h8, 0, 3, BURST_INCR));
      endcase
    end
    finish_clean();
  endtask
endclass

// MERGE TWO PORTS
// Both ports write disjoint bytes of the same lines at the same time.
class hb_tb_merge_two_ports_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.watchdog_limit = 100_000;
    env.setup();
    for (int round = 0; round < 6; round++) begin
      for (int line = 0; line < 8; line++) begin
        bit [31:0] base;
        hb_tb_burst low;
        hb_tb_burst high;
        base = 32'h1000_3000 + 32'(64 * line);
        if (round % 2 == 0) begin
          low  = env.make_burst(0, 4'h1, base, 3, 3, BURST_INCR);
          high = env.make_burst(1, 4'h2, base + 32'h20, 3, 3, BURST_INCR);
        end else begin
          low  = env.make_burst(0, 4'h1, base, 7, 3, BURST_INCR);
          high = env.make_burst(1, 4'h2, base, 7, 3, BURST_INCR);
          foreach (low.strb[beat]) begin
            low.strb[beat]  = (beat % 2 == 0) ? 8'h0F : 8'hF0;
            high.strb[beat] = ~low.strb[beat];
          end
        end
        env.send(0, low);
        env.send(1, high);
      end
      env.wait_responses();
    end
    finish_clean();
  endtask
endclass

// WRITE COMBINING
// Lines that stay partly written are owned once and take every later write
// without a new ownership request.
class hb_tb_write_combining_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] line0;
    bit [31:0] line1;
    env.watchdog_limit = 100_000;
    env.setup(0);

    // The low-water mark of 4 would close the two held lines with fewer
    // than 6 line buffers, so smaller builds lower it to keep them open.
    if (hb_pkg::NUM_LINES < 6)
      env.apb.write_ok(REG_EVICT, {10'b0, 6'(hb_pkg::NUM_LINES - 2), 16'd0});
    line0 = 32'h1000_4000;
    line1 = 32'h2000_4040;
    for (int count = 0; count < 24; count++) begin
      env.send(0, env.make_burst(0, 4'h3, line0 + 32'(8 * env.rng.range(0, 5)), 0, 3, BURST_INCR, 1
               ));
      env.send(1, env.make_burst(
               1, 4'(env.rng.range(0, 3)), line1 + 32'(8 * env.rng.range(0, 3)), 1, 2, BURST_INCR));
      if (count % 6 == 5) env.wait_responses();
    end
    env.wait_responses();
    env.cycles(200);
    if (env.ace.own_requests[line_of(line0)] != 1 || env.ace.own_requests[line_of(line1)] != 1)
      tb_fail($sformatf(
              "ownership requests %0d and %0d, expected one per combined line",
              env.ace.own_requests[line_of(
                  line0
              )],
              env.ace.own_requests[line_of(
                  line1
              )]
              ));
    env.apb.write_ok(REG_EVICT, {10'b0, 6'd4, 16'd8});
    finish_clean();
    if (env.ace.write_back_total < 2) tb_fail("combined lines were not written back");
  endtask
endclass

// RANDOM MIX
class hb_tb_random_mix_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    int fixed_count = 0;
    bit [31:0] value;
    env.watchdog_limit = 150_000;
    for (int port = 0; port < TB_PORTS; port++) begin
      env.dev[port].aw_gap_pct  = 20;
      env.dev[port].w_gap_pct   = 20;
      env.dev[port].b_ready_pct = 70;
    end
    env.ace.ar_ready_pct = 80;
    env.ace.aw_ready_pct = 80;
    env.ace.w_ready_pct = 80;
    env.ace.pass_dirty_pct = 20;
    env.setup();
    for (int count = 0; count < 120; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        hb_tb_burst item;
        item = random_burst(port, int'(env.rng.range(0, 3)), 16, 4'(env.rng.range(0, 7)), 1);
        if (env.rng.chance(30)) begin
          item.w_first  = 1;
          item.aw_delay = env.rng.range(0, 6);
        end
        if (item.burst == BURST_FIXED) fixed_count++;
        env.send(port, item);
      end
    end
    env.drain_and_check();

    // Only the FIXED bursts are errors here, and every one is counted.
    env.apb.read_ok(REG_ERR_INFO, value);
    if (fixed_count == 0 && value[0])
      tb_fail($sformatf("unexpected error logged, ERR_INFO %08h", value));
    if (fixed_count != 0 && (!value[0] || value[7:4] != 4'(ERR_BURST)))
      tb_fail($sformatf("ERR_INFO %08h after %0d FIXED bursts", value, fixed_count));
    env.apb.read_ok(REG_ERR_COUNT, value);
    if (value[15:0] != 16'(fixed_count))
      tb_fail($sformatf("ERR_COUNT %0d after %0d FIXED bursts", value[15:0], fixed_count));
  endtask
endclass

// DECODE ERRORS
class hb_tb_err_decode_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task one_case(int port, bit [3:0] id, bit [31:0] addr, bit [7:0] len);
    env.send(port, env.make_burst(port, fold_id(id), addr, len, 3, BURST_INCR));
    env.wait_responses();
    env.expect_error(ERR_DECODE, port, fold_id(id), 1, addr, 1);
  endtask

  virtual task body();
    env.watchdog_limit = 50_000;
    env.setup();
    one_case(0, 4'h1, 32'h0800_0000, 3);
    one_case(1, 4'h2, 32'h6000_0100, 3);
    one_case(1, 4'h3, 32'h5000_0200, 7);
    one_case(0, 4'h4, 32'h7000_0FC0, 15);
    if (env.sb.resp_count[0][RESP_DECERR] + env.sb.resp_count[1][RESP_DECERR] != 4)
      tb_fail("expected four DECERR responses");
    env.send(0, env.make_burst(0, fold_id(4'h5), 32'h1000_5000, 7, 3, BURST_INCR));
    env.send(1, env.make_burst(1, fold_id(4'h6), 32'h2000_5000, 3, 3, BURST_INCR));
    finish_clean();
  endtask
endclass

// BURST ERRORS
class hb_tb_err_burst_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task one_case(int port, bit [3:0] id, bit [31:0] addr, bit [7:0] len, bit [1:0] burst);
    env.send(port, env.make_burst(port, fold_id(id), addr, len, 3, burst));
    env.wait_responses();
    env.expect_error(ERR_BURST, port, fold_id(id), 1, addr, 1);
  endtask

  virtual task body();
    env.watchdog_limit = 50_000;
    env.setup();
    one_case(0, 4'h1, 32'h1000_6000, 3, BURST_FIXED);
    one_case(1, 4'h2, 32'h2000_6000, 4, BURST_WRAP);
    one_case(0, 4'h3, 32'h1000_6040, 5, BURST_WRAP);
    one_case(1, 4'h4, 32'h2000_6040, 1, BURST_RESERVED);
    env.send(0, env.make_burst(0, fold_id(4'h5), 32'h1000_6080, 7, 3, BURST_INCR));
    env.send(1, env.make_burst(1, fold_id(4'h6), 32'h2000_6080, 3, 3, BURST_WRAP));
    finish_clean();
  endtask
endclass

// WLAST ERRORS
// Two-line bursts with a full first piece. The beats are counted by AWLEN
// and written as received, and the burst answers SLVERR.
class hb_tb_err_wlast_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_burst item;
    env.watchdog_limit = 50_000;
    env.setup();

    item = env.make_burst(0, 4'h1, 32'h1000_7000, 15, 3, BURST_INCR);
    item.last[7] = 1;
    env.send(0, item);
    env.wait_responses();
    env.expect_error(ERR_WLAST, 0, 4'h1, 1, 0, 0);

    item = env.make_burst(1, 4'h2, 32'h2000_7000, 15, 3, BURST_INCR);
    item.last[15] = 0;
    env.send(1, item);
    env.send(1, env.make_burst(1, 4'h2, 32'h2000_7080, 0, 3, BURST_INCR));
    env.wait_responses();
    env.expect_error(ERR_WLAST, 1, 4'h2, 1, 0, 0);

    item = env.make_burst(0, 4'h3, 32'h1000_7100, 15, 3, BURST_INCR);
    item.last[3] = 1;
    item.last[15] = 0;
    env.send(0, item);
    env.wait_responses();
    env.expect_error(ERR_WLAST, 0, 4'h3, 1, 0, 0);

    if (env.sb.resp_count[0][RESP_SLVERR] + env.sb.resp_count[1][RESP_SLVERR] != 3)
      tb_fail("expected three SLVERR responses");
    finish_clean();
  endtask
endclass

// OWNERSHIP ERROR RESPONSE
// The data line's ReadUnique fails. The flag behind it in the strict stream
// must never reach memory, and the stream stays dropped until DROP_STICKY
// is cleared. The other port is not affected.
class hb_tb_err_own_resp_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] value;
    bit [31:0] data_addr;
    hb_tb_write flag;
    env.watchdog_limit = 50_000;
    env.setup();
    data_addr = 32'h1000_8000;
    env.ace.inject_error(data_addr);

    env.send(0, env.make_burst(0, 4'h1, data_addr + 32'h10, 1, 3, BURST_INCR));
    env.send(0, env.make_burst(0, 4'h2, 32'h1000_9000, 0, 3, BURST_INCR));
    env.send(1, env.make_burst(1, 4'h1, 32'h2000_8000, 3, 3, BURST_INCR));
    env.wait_responses();
    if (env.sb.resp_count[0][RESP_SLVERR] != 2) tb_fail("data and flag did not both answer SLVERR");
    if (env.sb.resp_count[1][RESP_OKAY] != 1) tb_fail("the other port was affected by the drop");
    env.expect_error(ERR_OWN_RESP, 0, 0, 0, 0, 0, 1);

    env.apb.read_ok(REG_DROP_STICKY, value);
    if (value[1:0] != 2'b01) tb_fail($sformatf("DROP_STICKY %0b, expected 01", value[1:0]));
    env.send(0, env.make_burst(0, 4'h3, 32'h1000_9040, 0, 3, BURST_INCR));
    env.wait_responses();
    if (env.sb.resp_count[0][RESP_SLVERR] != 3) tb_fail("a write of the dropped stream got OKAY");
    env.apb.write_ok(REG_ERR_CLEAR, 32'h1);
    env.apb.write_ok(REG_IRQ_STATUS, 32'hF);

    env.apb.write_ok(REG_DROP_STICKY, 32'h1);
    env.model.clear_sticky(0);
    env.apb.read_ok(REG_DROP_STICKY, value);
    if (value[1:0] != 2'b00) tb_fail("DROP_STICKY not cleared");
    env.send(0, env.make_burst(0, 4'h4, 32'h1000_9080, 0, 3, BURST_INCR));
    env.wait_responses();
    if (env.sb.resp_count[0][RESP_OKAY] != 1)
      tb_fail("stream still dropped after DROP_STICKY clear");
    finish_clean();
  endtask
endclass

// WRITENOSNOOP ERROR RESPONSE
class hb_tb_err_wns_resp_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] data_addr;
    env.watchdog_limit = 50_000;
    env.setup();
    data_addr = 32'h3000_1000;
    env.ace.inject_error(data_addr);

    env.send(0, env.make_burst(0, 4'h3, data_addr, 3, 3, BURST_INCR));
    env.send(0, env.make_burst(0, 4'h4, 32'h1000_A000, 0, 3, BURST_INCR));
    env.wait_responses();
    if (env.sb.resp_count[0][RESP_SLVERR] != 2) tb_fail("data and flag did not both answer SLVERR");
    env.expect_error(ERR_WRITE_RESP, 0, 0, 0, 0, 0, 1);
    env.apb.write_ok(REG_DROP_STICKY, 32'h1);
    env.model.clear_sticky(0);
    finish_clean();
  endtask
endclass

// RESET UNDER TRAFFIC
class hb_tb_reset_under_traffic_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] value;
    int waited;
    if (tb_skip(hb_pkg::WBUF_DEPTH < 16 || hb_pkg::NUM_LINES < 32,
                "W data run ahead of AW only at the full-size write rate"))
      return;
    env.watchdog_limit = 100_000;
    env.setup();
    for (int count = 0; count < 30; count++) begin
      hb_tb_burst item;
      item = random_burst(0, 0, 16, 4'(env.rng.range(0, 3)), 0);
      item.w_first = 1;
      item.aw_delay = 12;
      env.send(0, item);
      env.send(1, random_burst(1, 1, 16, 4'(env.rng.range(0, 3)), 0));
    end

    waited = 0;
    while (!(env.dev[0].early_beats() > 0 && env.dev[0].aw_count > 4)) begin
      env.cycles(1);
      waited++;
      if (waited > 20_000) tb_fail("never saw W data accepted ahead of AW");
    end
    env.reset_dut(6);

    env.apb.read_ok(REG_PORT_ENABLE, value);
    if (value[17:16] != 0) tb_fail("active port enables survived reset");
    env.apb.read_ok(REG_WIN_ACTIVE + 8, value);
    if (value[0]) tb_fail("active window 0 survived reset");

    env.setup();
    for (int count = 0; count < 12; count++) begin
      env.send(0, random_burst(0, 0, 16, 4'(env.rng.range(0, 3)), 0));
      env.send(1, random_burst(1, 1, 16, 4'(env.rng.range(0, 3)), 0));
    end
    finish_clean();
  endtask
endclass

// FIRST CYCLE AFTER RESET
// AW, W and an APB read are presented before reset ends. The first APB
// access cycle falls on the first ordinary cycle, and PREADY must follow
// after exactly one wait state.
class hb_tb_first_cycle_after_reset_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_burst item;
    longint first_cycle;
    longint accepted;
    env.watchdog_limit = 20_000;
    env.assert_reset();
    repeat (4) @(negedge env.sys.clk);
    item = env.make_burst(0, fold_id(4'h5), 32'h1000_B000, 1, 3, BURST_INCR);
    item.w_first = 1;
    env.send(0, item);

    @(negedge env.sys.clk);
    env.sys.rst_n = 1;
    @(negedge env.sys.clk);
    env.apb_vif.psel = 1;
    env.apb_vif.penable = 0;
    env.apb_vif.pwrite = 0;
    env.apb_vif.paddr = REG_ID;
    @(negedge env.sys.clk);
    env.apb_vif.penable = 1;
    @(posedge env.sys.clk);
    first_cycle = env.sys.cycle;
    if (env.apb_vif.pready !== 1'b0)
      tb_fail("APB access completed without its wait state in the first ordinary cycle");
    @(posedge env.sys.clk);
    if (env.apb_vif.pready !== 1'b1)
      tb_fail("APB access not completed in the second ordinary cycle");
    if (env.apb_vif.prdata != ID_VALUE)
      tb_fail($sformatf("ID read %08h in the second ordinary cycle", env.apb_vif.prdata));
    @(negedge env.sys.clk);
    env.apb.drive_idle();

    env.wait_responses(2_000);
    accepted = env.sb.model.writes[0].aw_cycle;
    $display("AW accepted %0d cycles after the first ordinary cycle", accepted - first_cycle);
    if (accepted - first_cycle > 4) tb_fail("AW not accepted soon after reset");
    if (env.sb.resp_count[0][RESP_SLVERR] != 1) tb_fail("write to the disabled port not SLVERR");
    env.apb.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_ERROR);
    env.expect_error(ERR_PORT_DISABLED, 0, fold_id(4'h5), 1, 32'h1000_B000, 1);

    env.setup();
    env.send(0, env.make_burst(0, fold_id(4'h6), 32'h1000_B000, 7, 3, BURST_INCR));
    env.send(1, env.make_burst(1, fold_id(4'h7), 32'h2000_B000, 7, 3, BURST_INCR));
    finish_clean();
  endtask
endclass

// THROUGHPUT
class hb_tb_throughput_test extends hb_tb_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    localparam int Bursts = 300;
    longint total;
    longint start_bytes;
    longint start_cycle;
    longint end_bytes;
    longint end_cycle;
    real bytes_per_cycle;
    real percent;
    if (tb_skip(hb_pkg::NUM_LINES < 32,
                "the 90% write throughput target counts on 32 line buffers"))
      return;
    env.watchdog_limit = 100_000;
    env.setup();
    for (int count = 0; count < Bursts; count++) begin
      env.send(0, env.make_burst(0, 4'h0, 32'h1000_0000 + 32'(64 * count), 7, 3, BURST_INCR));
      env.send(1, env.make_burst(1, 4'h1, 32'h1000_8000 + 32'(64 * count), 7, 3, BURST_INCR));
    end
    total = 2 * Bursts * 64;
    while (env.dev[0].w_bytes + env.dev[1].w_bytes < total / 5) env.cycles(1);
    start_bytes = env.dev[0].w_bytes + env.dev[1].w_bytes;
    start_cycle = env.sys.cycle;
    while (env.dev[0].w_bytes + env.dev[1].w_bytes < total * 4 / 5) env.cycles(1);
    end_bytes = env.dev[0].w_bytes + env.dev[1].w_bytes;
    end_cycle = env.sys.cycle;
    bytes_per_cycle = real'(end_bytes - start_bytes) / real'(end_cycle - start_cycle);
    percent = bytes_per_cycle / 16.0 * 100.0;
    $display("write throughput: %.3f GB/s at 80 MHz (%.1f%% of 1.28 GB/s)", bytes_per_cycle * 0.08,
             percent);
    finish_clean();
    if (percent < 90.0) tb_fail($sformatf("write throughput %.1f%% is below 90%%", percent));
  endtask
endclass

// DIRECTED TEST HELPERS
class hb_tb_directed_test extends hb_tb_test;
  string deferred_failure;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  // A register field that is wrong on its own is reported at the end, so
  // the checks on data and ordering after it still run.
  function void defer_fail(string reason);
    $display("check failed, reported at the end: %s", reason);
    if (deferred_failure == "") deferred_failure = reason;
  endfunction

  function void report_deferred();
    if (deferred_failure != "") tb_fail(deferred_failure);
  endfunction

  task expect_stream_drop_log(int port, bit [3:0] id, bit [31:0] addr);
    bit [31:0] value;
    env.cycles(4);
    env.apb.read_ok(REG_ERR_ADDR, value);
    if (value != addr)
      defer_fail($sformatf("ERR_ADDR %08h after a stream drop, expected %08h", value, addr));
    env.expect_error(ERR_STREAM_DROP, port, id, 1, 0, 0);
  endtask

  // Youngest write accepted on the port at the address.
  function hb_tb_write find_write(int port, bit [31:0] addr);
    for (int index = env.model.writes.size() - 1; index >= 0; index--) begin
      hb_tb_write write = env.model.writes[index];
      if (write.port == port && write.addr == addr) return write;
    end
    return null;
  endfunction

  task wait_accepted(int port, bit [31:0] addr, output hb_tb_write write, input int limit = 2_000);
    int waited = 0;
    write = find_write(port, addr);
    while (write == null) begin
      env.cycles(1);
      waited++;
      if (waited > limit) tb_fail($sformatf("AW on port %0d at %08h not accepted", port, addr));
      write = find_write(port, addr);
    end
  endtask

  task wait_b(hb_tb_write write, int limit);
    int waited = 0;
    while (!write.responded) begin
      env.cycles(1);
      waited++;
      if (waited > limit)
        tb_fail($sformatf("no B within %0d cycles for %s", limit, write.describe()));
    end
  endtask

  function int port_pending(int port);
    int count = 0;
    for (int id = 0; id < TB_AXI_IDS; id++) count += env.sb.outstanding[port][id].size();
    return count;
  endfunction

  task wait_port(int port, int limit);
    int waited = 0;
    while (!(env.dev[port].idle() && port_pending(
        port
    ) == 0)) begin
      env.cycles(1);
      waited++;
      if (waited > limit)
        tb_fail(
            $sformatf(
            "port %0d has %0d bursts without B after %0d cycles", port, port_pending(port), limit));
    end
  endtask

  function void expect_resp(hb_tb_write write, bit [1:0] resp, string what);
    if (write == null) tb_fail($sformatf("%s was never accepted", what));
    if (!write.responded) tb_fail($sformatf("%s has no B", what));
    if (write.resp != resp)
      tb_fail($sformatf("%s answered BRESP %0d, expected %0d", what, write.resp, resp));
  endfunction

  // Independent image of the bytes a set of non-conflicting bursts leaves.
  function void apply_burst(hb_tb_burst item, ref bit [7:0] image[bit [31:0]]);
    for (int beat = 0; beat <= int'(item.len); beat++) begin
      bit [31:0] aligned;
      bit [ 7:0] lanes;
      aligned = beat_address(item.addr, item.len, item.size, item.burst, beat) & ~32'h7;
      lanes   = beat_lanes(item.addr, item.len, item.size, item.burst, beat) & item.strb[beat];
      for (int lane = 0; lane < 8; lane++) begin
        if (lanes[lane]) image[aligned+lane] = item.data[beat][8*lane+:8];
      end
    end
  endfunction

  function void compare_image(bit [7:0] image[bit [31:0]], string what);
    foreach (image[addr]) begin
      if (env.ace.read_byte(addr) != image[addr])
        tb_fail($sformatf(
                "%s: memory byte %08h is %02h, expected %02h",
                what,
                addr,
                env.ace.read_byte(
                    addr
                ),
                image[addr]
                ));
    end
  endfunction

  function void expect_untouched(bit [31:0] addr, int unsigned bytes, string what);
    for (int unsigned offset = 0; offset < bytes; offset++) begin
      if (env.ace.read_byte(addr + offset) != init_byte(addr + offset))
        tb_fail($sformatf("%s reached memory at %08h", what, addr + offset));
    end
  endfunction

  task read_sticky(output bit [1:0] sticky);
    bit [31:0] value;
    env.apb.read_ok(REG_DROP_STICKY, value);
    sticky = value[1:0];
  endtask
endclass

// STALLED LONG BURST
// Port 0 owes 252 beats of a 256-beat burst for 3000 cycles. Allocation may
// run only 16 beats ahead of its data, so port 1 must keep completing.
class hb_tb_stalled_long_burst_test extends hb_tb_directed_test;
  localparam int StallCycles = 3000;
  localparam int PortOneBound = 2000;
  localparam int PortOneBursts = 24;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_burst long_burst;
    hb_tb_write long_write;
    longint first_aw;
    longint last_b;
    int waited;
    int port0_lines;
    env.watchdog_limit = 40_000;
    env.setup();

    // Long burst, data stop after beat 4
    long_burst = env.make_burst(0, 4'h1, 32'h1000_0000, 8'd255, 3, BURST_INCR);
    long_burst.w_pause_beat = 4;
    long_burst.w_pause_cycles = StallCycles;
    env.send(0, long_burst);
    waited = 0;
    while (env.dev[0].w_bytes < 32) begin
      env.cycles(1);
      waited++;
      if (waited > 1_000) tb_fail("long burst did not take its first 4 beats");
    end
    env.cycles(20);

    // Strict stream on port 1
    for (int count = 0; count < PortOneBursts; count++) begin
      bit [31:0] base;
      base = 32'h1000_8000 + 32'(64 * count);
      case (count % 4)
        0: env.send(1, env.make_burst(1, 4'h2, base, 7, 3, BURST_INCR));
        1:
        env.send(1, env.make_burst(1, 4'h3, base + 32'(8 * env.rng.range(1, 4)), 3, 3, BURST_INCR));
        2: env.send(1, env.make_burst(1, 4'h4, base, 7, 3, BURST_INCR, 1));
        default: env.send(1, env.make_burst(1, 4'h5, base + 32'h20, 7, 3, BURST_INCR));
      endcase
    end
    wait_port(1, PortOneBound + 500);

    first_aw = -1;
    last_b   = 0;
    foreach (env.model.writes[index]) begin
      hb_tb_write write = env.model.writes[index];
      if (write.port != 1) continue;
      if (first_aw < 0 || write.aw_cycle < first_aw) first_aw = write.aw_cycle;
      if (write.b_cycle > last_b) last_b = write.b_cycle;
      expect_resp(write, RESP_OKAY, write.describe());
    end
    $display("port 1: %0d bursts done %0d cycles after the first AW", PortOneBursts,
             last_b - first_aw);
    if (last_b - first_aw > longint'(PortOneBound))
      tb_fail($sformatf("port 1 took %0d cycles, bound %0d", last_b - first_aw, PortOneBound));

    // Port 0 must still be stalled, or the test proved nothing
    if (env.dev[0].w_bytes != 32) tb_fail("port 0 sent data before port 1 finished");
    long_write = find_write(0, 32'h1000_0000);
    if (long_write == null || long_write.responded) tb_fail("long burst state wrong during stall");
    port0_lines = 0;
    foreach (env.ace.own_requests[line]) begin
      if (line >= line_of(32'h1000_0000) && line <= line_of(32'h1000_07FF)) port0_lines++;
    end
    $display("port 0: %0d lines requested during the stall", port0_lines);
    if (port0_lines > 3)
      tb_fail($sformatf(
              "%0d lines of the stalled burst requested, at most 3 fit 16 beats ahead", port0_lines
              ));

    finish_clean();
    expect_resp(long_write, RESP_OKAY, "long burst");
  endtask
endclass

// DROP WITH A FLAG WAITING
// Data line D fails its ReadUnique. Flag F is queued behind it before D's B
// and G arrives after it, so both are kept out of memory until software
// clears the sticky drop.
class hb_tb_drop_flag_waiting_test extends hb_tb_directed_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task other_port_traffic(bit [31:0] base, int count);
    for (int index = 0; index < count; index++) begin
      hb_tb_burst item;
      item = env.make_burst(1, 4'(index % 4), base + 32'(64 * index), 7, 3, BURST_INCR, index % 2);
      item.aw_delay = 15;
      env.send(1, item);
    end
  endtask

  virtual task body();
    bit [31:0] data_addr;
    bit [31:0] flag_addr;
    bit [31:0] third_addr;
    bit [31:0] retry_addr;
    bit [1:0] sticky;
    hb_tb_burst retry;
    hb_tb_write data_write;
    hb_tb_write flag_write;
    hb_tb_write third_write;
    hb_tb_write retry_write;
    bit [7:0] image[bit [31:0]];
    env.watchdog_limit = 50_000;
    env.setup();
    data_addr  = 32'h1000_8000;
    flag_addr  = 32'h1000_9000;
    third_addr = 32'h1000_9040;
    retry_addr = 32'h1000_9080;
    env.ace.inject_error(data_addr);
    other_port_traffic(32'h1000_A000, 16);

    // Data and flag back to back
    env.send(0, env.make_burst(0, 4'h1, data_addr + 32'h10, 1, 3, BURST_INCR));
    env.send(0, env.make_burst(0, 4'h2, flag_addr, 0, 3, BURST_INCR));
    wait_accepted(0, data_addr + 32'h10, data_write);
    wait_accepted(0, flag_addr, flag_write);
    wait_b(data_write, 2_000);
    if (flag_write.aw_cycle >= data_write.b_cycle) tb_fail("flag AW was not ahead of the data B");
    wait_b(flag_write, 2_000);
    expect_resp(data_write, RESP_SLVERR, "data write");
    expect_resp(flag_write, RESP_SLVERR, "flag write");
    env.expect_error(ERR_OWN_RESP, 0, 0, 0, 0, 0, 1);

    // Third write after the error B
    env.send(0, env.make_burst(0, 4'h3, third_addr, 0, 3, BURST_INCR));
    wait_port(0, 2_000);
    third_write = find_write(0, third_addr);
    expect_resp(third_write, RESP_SLVERR, "third write");
    expect_stream_drop_log(0, 4'h3, third_addr);
    read_sticky(sticky);
    if (sticky != 2'b01) tb_fail($sformatf("DROP_STICKY %02b, expected 01", sticky));

    // Clear and retry
    env.apb.write_ok(REG_DROP_STICKY, 32'h1);
    env.model.clear_sticky(0);
    read_sticky(sticky);
    if (sticky != 2'b00) tb_fail($sformatf("DROP_STICKY %02b after the clear", sticky));
    other_port_traffic(32'h1000_B000, 8);
    retry = env.make_burst(0, 4'h2, retry_addr, 0, 3, BURST_INCR);
    env.send(0, retry);
    wait_port(0, 2_000);
    retry_write = find_write(0, retry_addr);
    expect_resp(retry_write, RESP_OKAY, "write after DROP_STICKY clear");

    finish_clean();
    if (env.sb.resp_count[1][RESP_OKAY] != 24 || env.sb.resp_count[1][RESP_SLVERR] != 0 ||
        env.sb.resp_count[1][RESP_DECERR] != 0)
      tb_fail("port 1 was affected by the drop on port 0");
    expect_untouched(data_addr, 64, "dropped data");
    expect_untouched(flag_addr, 8, "dropped flag");
    expect_untouched(third_addr, 8, "third write");
    apply_burst(retry, image);
    compare_image(image, "write after DROP_STICKY clear");
    report_deferred();
  endtask
endclass

// WRITENOSNOOP ERROR IN A RELAXED STREAM
// Only ID 1 of port 0 is marked. ID 2 of port 0 and ID 1 of port 1 go on.
class hb_tb_wns_error_then_flag_relaxed_test extends hb_tb_directed_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [31:0] data_addr;
    bit [1:0] sticky;
    hb_tb_burst other_id;
    hb_tb_burst late_other_id;
    hb_tb_burst other_port;
    hb_tb_burst retry;
    hb_tb_write data_write;
    bit [7:0] image[bit [31:0]];
    env.watchdog_limit = 50_000;
    env.setup();
    data_addr = 32'h4000_1000;
    env.ace.inject_error(data_addr);

    // Data and flag of ID 1, unrelated ID 2
    env.send(0, env.make_burst(0, 4'h1, data_addr, 3, 3, BURST_INCR));
    env.send(0, env.make_burst(0, 4'h1, 32'h4000_2000, 0, 3, BURST_INCR));
    other_id = env.make_burst(0, 4'h2, 32'h4000_3000, 1, 3, BURST_INCR);
    env.send(0, other_id);
    wait_accepted(0, data_addr, data_write);
    wait_b(data_write, 2_000);
    wait_port(0, 2_000);
    expect_resp(data_write, RESP_SLVERR, "data write of ID 1");
    expect_resp(find_write(0, 32'h4000_2000), RESP_SLVERR, "flag of ID 1");
    expect_resp(find_write(0, 32'h4000_3000), RESP_OKAY, "ID 2 write issued with the data");
    env.expect_error(ERR_WRITE_RESP, 0, 0, 0, 0, 0, 1);

    // Writes issued after the error B
    env.send(0, env.make_burst(0, 4'h1, 32'h4000_2040, 0, 3, BURST_INCR));
    late_other_id = env.make_burst(0, 4'h2, 32'h4000_3040, 0, 3, BURST_INCR);
    env.send(0, late_other_id);
    other_port = env.make_burst(1, 4'h1, 32'h4000_4000, 1, 3, BURST_INCR);
    env.send(1, other_port);
    wait_port(0, 2_000);
    wait_port(1, 2_000);
    expect_resp(find_write(0, 32'h4000_2040), RESP_SLVERR, "ID 1 write after the error B");
    expect_resp(find_write(0, 32'h4000_3040), RESP_OKAY, "ID 2 write after the error B");
    expect_resp(find_write(1, 32'h4000_4000), RESP_OKAY, "port 1 write of ID 1");
    expect_stream_drop_log(0, 4'h1, 32'h4000_2040);
    read_sticky(sticky);
    if (sticky != 2'b01) tb_fail($sformatf("DROP_STICKY %02b, expected 01", sticky));

    // Clear and retry ID 1
    env.apb.write_ok(REG_DROP_STICKY, 32'h1);
    env.model.clear_sticky(0);
    retry = env.make_burst(0, 4'h1, 32'h4000_2080, 0, 3, BURST_INCR);
    env.send(0, retry);
    wait_port(0, 2_000);
    expect_resp(find_write(0, 32'h4000_2080), RESP_OKAY, "ID 1 write after DROP_STICKY clear");

    finish_clean();
    expect_untouched(32'h4000_2000, 8, "flag of ID 1");
    expect_untouched(32'h4000_2040, 8, "ID 1 write after the error B");
    apply_burst(other_id, image);
    apply_burst(late_other_id, image);
    apply_burst(other_port, image);
    apply_burst(retry, image);
    compare_image(image, "writes outside the marked stream");
    report_deferred();
  endtask
endclass

// WLAST ERROR WITH A WHOLE FIRST PIECE
// The first line is a whole-line stream head, so it may take ownership with
// MakeUnique. A WLAST error must not drop it, and it is written back once.
class hb_tb_wlast_full_first_piece_test extends hb_tb_directed_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task one_case(int port, bit [3:0] id, bit [31:0] addr, int early_beat, bit drop_last,
                ref bit [7:0] image[bit [31:0]]);
    hb_tb_burst item;
    hb_tb_burst next;
    hb_tb_write write;
    item = env.make_burst(port, id, addr, 15, 3, BURST_INCR);
    if (early_beat >= 0) item.last[early_beat] = 1;
    if (drop_last) item.last[15] = 0;
    next = env.make_burst(port, id, addr + 32'h80, 0, 3, BURST_INCR);
    env.send(port, item);
    env.send(port, next);
    wait_port(port, 2_000);
    expect_resp(find_write(port, addr), RESP_SLVERR, "burst with a WLAST error");
    expect_resp(find_write(port, addr + 32'h80), RESP_OKAY, "burst after the WLAST error");
    env.expect_error(ERR_WLAST, port, id, 1, 0, 0);
    apply_burst(item, image);
    apply_burst(next, image);
  endtask

  function void check_line(bit [31:0] addr);
    bit [25:0] line;
    line = line_of(addr);
    if (!env.ace.make_unique_requests.exists(line) || env.ace.make_unique_requests[line] != 1)
      tb_fail($sformatf("whole first line %08h did not take ownership with one MakeUnique", addr));
    if (env.ace.own_requests[line] != 1)
      tb_fail($sformatf("line %08h requested %0d times", addr, env.ace.own_requests[line]));
    if (!env.ace.write_backs.exists(line) || env.ace.write_backs[line] != 1)
      tb_fail($sformatf(
              "line %08h written back %0d times, expected once",
              addr,
              env.ace.write_backs.exists(
                  line
              ) ? env.ace.write_backs[line] : 0
              ));
  endfunction

  virtual task body();
    bit [7:0] image[bit [31:0]];
    env.watchdog_limit = 50_000;
    env.setup();
    one_case(0, 4'h1, 32'h1000_C000, -1, 1, image);
    one_case(1, 4'h2, 32'h1000_C100, 2, 0, image);
    one_case(0, 4'h3, 32'h1000_C200, 2, 1, image);
    if (env.sb.resp_count[0][RESP_SLVERR] + env.sb.resp_count[1][RESP_SLVERR] != 3)
      tb_fail("expected three SLVERR responses");
    finish_clean();
    compare_image(image, "WLAST error bursts");
    check_line(32'h1000_C000);
    check_line(32'h1000_C100);
    check_line(32'h1000_C200);
  endtask
endclass

// PARTIAL MERGE FROM BOTH PORTS
// Per line, port 0 owns bytes 0 to 23 and port 1 bytes 32 to 63. A third
// wave of port 0 rewrites bytes 4 to 11 behind its own first wave.
class hb_tb_partial_merge_both_ports_same_line_test extends hb_tb_directed_test;
  localparam int Lines = 16;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [7:0] image[bit [31:0]];
    hb_tb_burst waves[$];
    env.watchdog_limit = 50_000;
    env.setup();

    for (int line = 0; line < Lines; line++) begin
      bit [31:0] base = 32'h1000_D000 + 32'(64 * line);
      waves.push_back(env.make_burst(0, 4'h1, base, 1, 3, BURST_INCR));
      waves.push_back(env.make_burst(1, 4'h2, base + 32'h20, 1, 3, BURST_INCR));
    end
    for (int line = 0; line < Lines; line++) begin
      bit [31:0] base = 32'h1000_D000 + 32'(64 * line);
      waves.push_back(env.make_burst(0, 4'h3, base + 32'h10, 0, 3, BURST_INCR));
      waves.push_back(env.make_burst(1, 4'h4, base + 32'h30, 0, 3, BURST_INCR));
    end
    for (int line = 0; line < Lines; line++) begin
      bit [31:0] base = 32'h1000_D000 + 32'(64 * line);
      waves.push_back(env.make_burst(0, 4'h5, base + 32'h4, 1, 2, BURST_INCR));
      waves.push_back(env.make_burst(1, 4'h6, base + 32'h38, 0, 3, BURST_INCR));
    end
    foreach (waves[index]) begin
      env.send(waves[index].port, waves[index]);
      apply_burst(waves[index], image);
    end

    finish_clean();
    compare_image(image, "merged lines");
    for (int line = 0; line < Lines; line++) begin
      expect_untouched(32'h1000_D018 + 32'(64 * line), 8, "unwritten bytes");
    end
  endtask
endclass

// LONE FULL LINES
// A lone whole-line write with every strobe takes MakeUnique. One cleared
// strobe forces ReadUnique, and that byte keeps its old value.
class hb_tb_make_unique_lone_full_line_test extends hb_tb_directed_test;
  localparam int Lines = 8;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    bit [7:0] image[bit [31:0]];
    longint make_unique_before;
    longint own_before;
    env.watchdog_limit = 50_000;
    env.setup();

    // Every strobe set
    make_unique_before = env.ace.make_unique_total;
    own_before = env.ace.own_total;
    for (int line = 0; line < Lines; line++) begin
      hb_tb_burst item;
      item = env.make_burst(0, 4'h1, 32'h1000_E000 + 32'(64 * line), 7, 3, BURST_INCR);
      env.send(0, item);
      apply_burst(item, image);
      env.wait_responses();
    end
    env.drain_and_check();
    if (env.ace.make_unique_total - make_unique_before != longint'(Lines) ||
        env.ace.own_total - own_before != longint'(Lines))
      tb_fail($sformatf(
              "%0d MakeUnique in %0d ownership requests, expected %0d of %0d",
              env.ace.make_unique_total - make_unique_before,
              env.ace.own_total - own_before,
              Lines,
              Lines
              ));
    compare_image(image, "full lines");

    // One strobe cleared per line
    make_unique_before = env.ace.make_unique_total;
    own_before = env.ace.own_total;
    for (int line = 0; line < Lines; line++) begin
      hb_tb_burst item;
      item = env.make_burst(0, 4'h1, 32'h1000_E000 + 32'(64 * line), 7, 3, BURST_INCR);
      item.strb[line][(3*line)%8] = 1'b0;
      env.send(0, item);
      apply_burst(item, image);
      env.wait_responses();
    end
    env.drain_and_check();
    if (env.ace.make_unique_total != make_unique_before || env.ace.own_total - own_before != longint'(Lines))
      tb_fail($sformatf(
              "%0d MakeUnique in %0d ownership requests, expected 0 of %0d",
              env.ace.make_unique_total - make_unique_before,
              env.ace.own_total - own_before,
              Lines
              ));
    compare_image(image, "lines with one strobe cleared");
    env.expect_no_error();
  endtask
endclass

// TEST SELECTION
function automatic hb_tb_test create_test(string name, hb_tb_env env);
  case (name)
    "smoke": begin
      hb_tb_smoke_test test = new(env);
      return test;
    end
    "strict_stream": begin
      hb_tb_strict_stream_test test = new(env);
      return test;
    end
    "relaxed_stream": begin
      hb_tb_relaxed_stream_test test = new(env);
      return test;
    end
    "full_and_partial_lines": begin
      hb_tb_full_and_partial_lines_test test = new(env);
      return test;
    end
    "merge_two_ports": begin
      hb_tb_merge_two_ports_test test = new(env);
      return test;
    end
    "write_combining": begin
      hb_tb_write_combining_test test = new(env);
      return test;
    end
    "random_mix": begin
      hb_tb_random_mix_test test = new(env);
      return test;
    end
    "err_decode": begin
      hb_tb_err_decode_test test = new(env);
      return test;
    end
    "err_burst": begin
      hb_tb_err_burst_test test = new(env);
      return test;
    end
    "err_wlast": begin
      hb_tb_err_wlast_test test = new(env);
      return test;
    end
    "err_own_resp": begin
      hb_tb_err_own_resp_test test = new(env);
      return test;
    end
    "err_wns_resp": begin
      hb_tb_err_wns_resp_test test = new(env);
      return test;
    end
    "reset_under_traffic": begin
      hb_tb_reset_under_traffic_test test = new(env);
      return test;
    end
    "first_cycle_after_reset": begin
      hb_tb_first_cycle_after_reset_test test = new(env);
      return test;
    end
    "throughput": begin
      hb_tb_throughput_test test = new(env);
      return test;
    end
    "stalled_long_burst": begin
      hb_tb_stalled_long_burst_test test = new(env);
      return test;
    end
    "drop_flag_waiting": begin
      hb_tb_drop_flag_waiting_test test = new(env);
      return test;
    end
    "wns_error_then_flag_relaxed": begin
      hb_tb_wns_error_then_flag_relaxed_test test = new(env);
      return test;
    end
    "wlast_full_first_piece": begin
      hb_tb_wlast_full_first_piece_test test = new(env);
      return test;
    end
    "partial_merge_both_ports_same_line": begin
      hb_tb_partial_merge_both_ports_same_line_test test = new(env);
      return test;
    end
    "make_unique_lone_full_line": begin
      hb_tb_make_unique_lone_full_line_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
