// READ RESPONSE BASE
// Device beat k of a piece is ACE beat k of the piece's read, so each beat
// must carry the RRESP of the ACE beat that returned it. The expected
// response of every beat comes from the interconnect model's error lists,
// the error count from the ACE error monitor, and both must agree.
class hb_tb_rresp_test extends hb_tb_error_log_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function bit [1:0] expected_resp(hb_tb_read read, int beat);
    bit [25:0] line;
    int first;
    line  = line_of(read.beat_addr(beat));
    first = beat;
    while (first > 0 && line_of(read.beat_addr(first - 1)) == line) first--;
    if (env.ace.err_lines.exists(line)) return RESP_SLVERR;
    if (!env.ace.read_beat_errors.exists(line)) return RESP_OKAY;
    if (!env.ace.read_beat_errors[line].exists(beat - first)) return RESP_OKAY;
    return env.ace.read_beat_errors[line][beat-first];
  endfunction

  function int unsigned error_beats(hb_tb_read read);
    int unsigned count = 0;
    for (int beat = 0; beat <= int'(read.len); beat++) begin
      bit [1:0] resp = expected_resp(read, beat);
      if (resp[1]) count++;
    end
    return count;
  endfunction

  function void check_read(string what, hb_tb_read read);
    if (read.resp.size() != int'(read.len) + 1)
      tb_fail($sformatf("%s: %0d beats for %s", what, read.resp.size(), read.describe()));
    foreach (read.resp[beat]) begin
      bit [1:0] expected = expected_resp(read, beat);
      if (read.resp[beat] != expected)
        tb_fail($sformatf(
                "%s: RRESP %0d on beat %0d (address %08h), expected %0d: %s",
                what,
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

  function bit ace_complete(hb_tb_read read);
    if (read.ar_cycle < 0 || !env.rsb.pieces_of.exists(read.seq)) return 0;
    foreach (env.rsb.pieces_of[read.seq][index]) begin
      hb_tb_read_piece piece = env.rsb.pieces_of[read.seq][index];
      if (piece.ace_beats < piece.beats) return 0;
    end
    return 1;
  endfunction

  // With hold set, RREADY stays low until every ACE beat of the reads is
  // in, so all beats but the first leave from the slot RAM.
  task run_case(string what, hb_tb_read reads[$], bit hold = 0);
    int unsigned expected = 0;
    bit [31:0] info;
    bit [31:0] addr;
    foreach (reads[index]) begin
      expected += error_beats(reads[index]);
      if (hold) env.dev[reads[index].port].r_hold = 1;
      env.send_read(reads[index].port, reads[index]);
    end

    if (hold) begin
      int waited = 0;
      bit complete = 0;
      while (!complete) begin
        env.cycles(1);
        waited++;
        if (waited > 5_000) tb_fail($sformatf("%s: ACE beats not all in with RREADY low", what));
        complete = 1;
        foreach (reads[index]) if (!ace_complete(reads[index])) complete = 0;
      end
      env.cycles(4);
      for (int port = 0; port < TB_PORTS; port++) env.dev[port].r_hold = 0;
    end

    foreach (reads[index]) env.wait_read(reads[index]);
    foreach (reads[index]) check_read(what, reads[index]);
    $display("%s: %0d error beats in %0d reads", what, expected, reads.size());
    if (expected != 0) check_log(what, ERR_READ_RESP, expected, 0, info, addr);
    else if (env.model.err_events != 0)
      tb_fail($sformatf("%s: %0d ACE error events, expected none", what, env.model.err_events));
    env.ace.read_beat_errors.delete();
    env.ace.err_lines.delete();
    wait_until_quiet();
  endtask

  task start_case_test();
    env.watchdog_limit = 100_000;
    env.setup();
    start_monitor();
  endtask
endclass

// 64-BIT BEATS
// Two 64-bit beats share each 16-byte word, each from its own ACE beat.
class hb_tb_rresp_full_width_test extends hb_tb_rresp_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_read reads[$];
    start_case_test();

    env.ace.inject_beat_error(32'h1000_5000, 0, RESP_SLVERR);
    reads = '{env.make_read(0, 4'h1, 32'h1000_5000, 7, 3, BURST_INCR)};
    run_case("64-bit INCR, first beat of a word failing", reads);

    env.ace.inject_beat_error(32'h1000_5040, 1, RESP_SLVERR);
    reads = '{env.make_read(1, 4'h2, 32'h1000_5040, 7, 3, BURST_INCR)};
    run_case("64-bit INCR, second beat of a word failing", reads);

    env.ace.inject_beat_error(32'h1000_5080, 3, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_5080, 6, RESP_DECERR);
    reads = '{env.make_read(0, 4'h3, 32'h1000_5088, 6, 3, BURST_INCR)};
    run_case("64-bit INCR from an odd half, SLVERR and DECERR beats", reads);

    env.ace.inject_beat_error(32'h1000_50C0, 0, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_50C0, 2, RESP_SLVERR);
    reads = '{env.make_read(1, 4'h4, 32'h1000_50C3, 4, 3, BURST_INCR)};
    run_case("unaligned 64-bit INCR", reads);

    env.ace.inject_beat_error(32'h3000_5000, 4, RESP_SLVERR);
    env.ace.inject_beat_error(32'h3000_5000, 5, RESP_DECERR);
    reads = '{env.make_read(0, 4'h5, 32'h3000_5000, 7, 3, BURST_INCR)};
    run_case("ReadNoSnoop, two beats of one word failing differently", reads);

    env.ace.inject_beat_error(32'h1000_5100, 0, RESP_SLVERR);
    reads = '{env.make_read(1, 4'h6, 32'h1000_5100, 0, 3, BURST_INCR)};
    run_case("single 64-bit beat failing", reads);
    finish_clean();
  endtask
endclass

// NARROW BEATS
// Up to sixteen narrow beats share one 16-byte word.
class hb_tb_rresp_narrow_test extends hb_tb_rresp_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_read reads[$];
    start_case_test();

    env.ace.inject_beat_error(32'h1000_6000, 2, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_6000, 7, RESP_DECERR);
    reads = '{env.make_read(0, 4'h1, 32'h1000_6000, 15, 2, BURST_INCR)};
    run_case("32-bit INCR, one beat in a word of four failing", reads);

    for (int beat = 1; beat < 16; beat += 2)
      env.ace.inject_beat_error(32'h1000_6040, beat, RESP_SLVERR);
    reads = '{env.make_read(1, 4'h2, 32'h1000_6050, 15, 1, BURST_INCR)};
    run_case("16-bit INCR, every other beat failing", reads);

    env.ace.inject_beat_error(32'h1000_6080, 9, RESP_SLVERR);
    reads = '{env.make_read(0, 4'h3, 32'h1000_60A0, 15, 0, BURST_INCR)};
    run_case("8-bit INCR, one beat in a word of sixteen failing", reads);

    env.ace.inject_beat_error(32'h1000_60C0, 0, RESP_SLVERR);
    reads = '{env.make_read(1, 4'h4, 32'h1000_60C0, 15, 0, BURST_INCR)};
    run_case("8-bit INCR, only the first beat failing", reads);

    env.ace.inject_beat_error(32'h1000_6100, 15, RESP_DECERR);
    reads = '{env.make_read(0, 4'h5, 32'h1000_6100, 15, 0, BURST_INCR)};
    run_case("8-bit INCR, only the last beat failing", reads);

    env.ace.inject_beat_error(32'h1000_6140, 1, RESP_SLVERR);
    reads = '{env.make_read(1, 4'h6, 32'h1000_6147, 5, 2, BURST_INCR)};
    run_case("unaligned 32-bit INCR", reads);

    env.ace.inject_beat_error(32'h3000_6000, 3, RESP_SLVERR);
    reads = '{env.make_read(0, 4'h7, 32'h3000_6004, 7, 1, BURST_INCR)};
    run_case("16-bit ReadNoSnoop", reads);
    finish_clean();
  endtask
endclass

// WRAP BURSTS
// A WRAP burst inside one line is one ACE WRAP read. One over two lines is
// cut into INCR pieces, and its first line is read twice.
class hb_tb_rresp_wrap_test extends hb_tb_rresp_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_read reads[$];
    start_case_test();

    env.ace.inject_beat_error(32'h1000_7000, 0, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_7000, 5, RESP_SLVERR);
    reads = '{env.make_read(0, 4'h1, 32'h1000_7028, 7, 3, BURST_WRAP)};
    run_case("64-bit WRAP in one line", reads);

    env.ace.inject_beat_error(32'h1000_7040, 1, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_7040, 2, RESP_DECERR);
    reads = '{env.make_read(1, 4'h2, 32'h1000_7074, 15, 2, BURST_WRAP)};
    run_case("32-bit WRAP in one line", reads);

    env.ace.inject_beat_error(32'h1000_7080, 3, RESP_SLVERR);
    reads = '{env.make_read(0, 4'h3, 32'h1000_709A, 3, 1, BURST_WRAP)};
    run_case("16-bit WRAP of four beats", reads);

    env.ace.inject_beat_error(32'h1000_70C0, 1, RESP_SLVERR);
    reads = '{env.make_read(1, 4'h4, 32'h1000_70CF, 1, 0, BURST_WRAP)};
    run_case("8-bit WRAP of two beats", reads);

    env.ace.inject_beat_error(32'h1000_7100, 2, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_7140, 0, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_7140, 7, RESP_DECERR);
    reads = '{env.make_read(0, 4'h5, 32'h1000_7128, 15, 3, BURST_WRAP)};
    run_case("64-bit WRAP over two lines, three pieces", reads);

    env.ace.inject_beat_error(32'h3000_7000, 1, RESP_SLVERR);
    env.ace.inject_beat_error(32'h3000_7040, 0, RESP_SLVERR);
    reads = '{env.make_read(1, 4'h6, 32'h3000_7030, 15, 3, BURST_WRAP)};
    run_case("ReadNoSnoop WRAP over two lines", reads);
    finish_clean();
  endtask
endclass

// BURSTS ACROSS LINES
// One burst is served by two or three ACE reads, each with its own errors.
class hb_tb_rresp_line_cross_test extends hb_tb_rresp_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_read reads[$];
    start_case_test();

    env.ace.inject_beat_error(32'h1000_8000, 0, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_8080, 6, RESP_SLVERR);
    reads = '{env.make_read(0, 4'h1, 32'h1000_8038, 15, 3, BURST_INCR)};
    run_case("64-bit INCR over three lines, the middle one clean", reads);

    env.ace.inject_beat_error(32'h1000_80C0, 3, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_8100, 0, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_8100, 1, RESP_DECERR);
    reads = '{env.make_read(1, 4'h2, 32'h1000_80F0, 15, 2, BURST_INCR)};
    run_case("32-bit INCR across a line, failing beats on both sides", reads);

    env.ace.inject_beat_error(32'h1000_8140, 7, RESP_SLVERR);
    env.ace.inject_error(32'h1000_8180);
    reads = '{env.make_read(0, 4'h3, 32'h1000_8140, 15, 3, BURST_INCR)};
    run_case("two ACE reads, one beat failing in the first and the whole second", reads);

    env.ace.inject_beat_error(32'h1000_81C0, 0, RESP_SLVERR);
    reads = '{env.make_read(1, 4'h4, 32'h1000_81FC, 1, 2, BURST_INCR)};
    run_case("two single-beat ACE reads", reads);

    env.ace.inject_beat_error(32'h3000_8040, 2, RESP_SLVERR);
    reads = '{env.make_read(0, 4'h5, 32'h3000_8030, 9, 3, BURST_INCR)};
    run_case("ReadNoSnoop across a line", reads);
    finish_clean();
  endtask
endclass

// BEATS FROM THE SLOT RAM
// RREADY is held low until the whole piece is in, so the beats leave from
// the slot RAM after every word has been written by all its ACE beats.
class hb_tb_rresp_from_ram_test extends hb_tb_rresp_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_read reads[$];
    start_case_test();

    env.ace.inject_beat_error(32'h1000_9000, 2, RESP_SLVERR);
    reads = '{env.make_read(0, 4'h1, 32'h1000_9000, 7, 3, BURST_INCR)};
    run_case("64-bit INCR held, first beat of a word failing", reads, 1);

    env.ace.inject_beat_error(32'h1000_9040, 5, RESP_SLVERR);
    reads = '{env.make_read(1, 4'h2, 32'h1000_9040, 7, 3, BURST_INCR)};
    run_case("64-bit INCR held, second beat of a word failing", reads, 1);

    env.ace.inject_beat_error(32'h1000_9080, 6, RESP_SLVERR);
    reads = '{env.make_read(0, 4'h3, 32'h1000_9080, 15, 2, BURST_INCR)};
    run_case("32-bit INCR held, one beat in a word of four failing", reads, 1);

    env.ace.inject_beat_error(32'h1000_90C0, 9, RESP_DECERR);
    reads = '{env.make_read(1, 4'h4, 32'h1000_90C0, 15, 0, BURST_INCR)};
    run_case("8-bit INCR held, one beat in a word of sixteen failing", reads, 1);

    env.ace.inject_beat_error(32'h1000_9100, 2, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_9140, 4, RESP_SLVERR);
    reads = '{env.make_read(0, 4'h5, 32'h1000_9128, 15, 3, BURST_WRAP)};
    run_case("64-bit WRAP over two lines held", reads, 1);
    finish_clean();
  endtask
endclass

// READS THAT MEET
// Reads of one line from both ports are outstanding together, and reads of
// several IDs interleave their ACE beats.
class hb_tb_rresp_both_ports_test extends hb_tb_rresp_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_read reads[$];
    start_case_test();

    env.ace.inject_beat_error(32'h1000_A000, 0, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_A000, 2, RESP_DECERR);
    reads = '{
        env.make_read(0, 4'h1, 32'h1000_A000, 7, 3, BURST_INCR),
        env.make_read(1, 4'h1, 32'h1000_A020, 3, 2, BURST_INCR)
    };
    run_case("one line from both ports", reads);

    env.ace.read_latency = 30;
    env.ace.inject_beat_error(32'h1000_A040, 1, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_A080, 3, RESP_SLVERR);
    env.ace.inject_beat_error(32'h3000_A000, 0, RESP_SLVERR);
    env.ace.inject_beat_error(32'h3000_A040, 6, RESP_DECERR);
    reads = '{
        env.make_read(0, 4'h2, 32'h1000_A040, 7, 3, BURST_INCR),
        env.make_read(0, 4'h3, 32'h1000_A080, 15, 2, BURST_INCR),
        env.make_read(0, 4'h4, 32'h3000_A000, 15, 1, BURST_INCR),
        env.make_read(1, 4'h2, 32'h3000_A040, 7, 3, BURST_INCR),
        env.make_read(1, 4'h5, 32'h1000_A044, 7, 2, BURST_INCR)
    };
    run_case("five reads with interleaved ACE beats", reads);
    env.ace.read_latency = 20;
    finish_clean();
  endtask
endclass

// HELD AND MERGING LINES
// A read of a line the bridge holds waits for its WriteBack, and the ACE
// read then fails on chosen beats. The clean beats carry the written data,
// which the read scoreboard checks.
class hb_tb_rresp_held_line_test extends hb_tb_rresp_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_read reads[$];
    longint write_backs_before;
    start_case_test();
    env.apb.write_ok(REG_EVICT, {10'b0, 6'd1, 16'd0});

    env.send(0, env.make_burst(0, 4'h1, 32'h1000_B008, 2, 3, BURST_INCR));
    env.send(1, env.make_burst(1, 4'h1, 32'h1000_B044, 3, 2, BURST_INCR));
    env.wait_responses();
    env.cycles(20);
    if (env.ace.held_count() < 2) tb_fail("partly written lines not held before the reads");
    write_backs_before = env.ace.write_back_total;

    env.ace.inject_beat_error(32'h1000_B000, 1, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_B040, 4, RESP_SLVERR);
    reads = '{
        env.make_read(1, 4'h2, 32'h1000_B000, 7, 3, BURST_INCR),
        env.make_read(0, 4'h2, 32'h1000_B040, 15, 2, BURST_INCR)
    };
    run_case("reads of two held lines", reads);
    if (env.ace.write_back_total - write_backs_before < 2)
      tb_fail("held lines were read without their WriteBack");

    // Writes keep arriving at the line after the read waits on it.
    env.send(0, env.make_burst(0, 4'h3, 32'h1000_B090, 0, 3, BURST_INCR));
    env.wait_responses();
    env.ace.inject_beat_error(32'h1000_B080, 0, RESP_SLVERR);
    env.ace.inject_beat_error(32'h1000_B080, 9, RESP_DECERR);
    reads = '{env.make_read(1, 4'h3, 32'h1000_B088, 15, 1, BURST_INCR)};
    for (int count = 0; count < 6; count++)
      env.send(0, env.make_burst(0, 4'h4, 32'h1000_B080 + 32'(8 * count), 0, 3, BURST_INCR));
    run_case("read of a line that is merging writes", reads);

    env.wait_responses();
    env.apb.write_ok(REG_EVICT, {10'b0, 6'd4, 16'd8});
    finish_clean();
  endtask
endclass

// FIXED BURSTS
// FIXED is a burst error, answered without an ACE read.
class hb_tb_rresp_fixed_test extends hb_tb_rresp_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task fixed_case(int port, bit [3:0] id, bit [31:0] addr, bit [7:0] len, bit [2:0] size);
    hb_tb_read read;
    longint plain_before = env.rsb.ace_plain_reads;
    env.ace.inject_beat_error(addr, 0, RESP_DECERR);
    read = env.make_read(port, fold_id(id), addr, len, size, BURST_FIXED);
    env.send_read(port, read);
    env.wait_read(read, 2000);
    foreach (read.resp[beat]) begin
      if (read.resp[beat] != RESP_SLVERR)
        tb_fail($sformatf(
                "RRESP %0d on beat %0d of a FIXED burst, expected %0d: %s",
                read.resp[beat],
                beat,
                RESP_SLVERR,
                read.describe()
                ));
    end
    if (env.rsb.ace_plain_reads != plain_before)
      tb_fail($sformatf("FIXED burst read on ACE: %s", read.describe()));
    env.expect_error(ERR_BURST, port, fold_id(id), 1, addr, 1);
    env.ace.read_beat_errors.delete();
  endtask

  virtual task body();
    env.watchdog_limit = 50_000;
    env.setup();
    fixed_case(0, 4'h1, 32'h1000_C004, 3, 2);
    fixed_case(1, 4'h2, 32'h1000_C042, 7, 1);
    fixed_case(0, 4'h3, 32'h3000_C003, 15, 0);
    fixed_case(1, 4'h4, 32'h1000_C0C8, 1, 3);
    finish_clean();
  endtask
endclass

// RANDOM READS WITH FAILING BEATS
// Narrow, unaligned, INCR and WRAP reads from both ports over lines that
// fail on random beats, mixed with writes to the same lines, with device
// and interconnect backpressure.
class hb_tb_rresp_random_test extends hb_tb_rresp_test;
  localparam int Lines = 8;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  function bit [31:0] page_of(int window, int half);
    return {env.windows[window].base_page, 12'b0} + 32'(half * 32'h800);
  endfunction

  function hb_tb_read random_read(int port, bit [3:0] id);
    hb_tb_rng rng = env.dev[port].rng;
    bit [31:0] page_base;
    bit [31:0] addr;
    bit [2:0] size;
    bit [1:0] burst;
    bit [7:0] len;
    int unsigned nbytes;
    page_base = page_of(2 * int'(rng.range(0, 1)), int'(rng.range(0, 1)));
    size = 3'(rng.range(0, 3));
    nbytes = 1 << size;
    addr = page_base + 32'(64 * rng.range(0, Lines - 1)) + 32'(rng.range(0, 63));
    if (rng.chance(30)) begin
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
      if (rng.chance(60)) addr = addr & ~32'(nbytes - 1);
      while ((addr & ~32'(nbytes - 1)) + (int'(len) + 1) * nbytes >
             page_base + 32'(64 * Lines) && len > 0)
      len--;
    end
    return env.make_read(port, id, addr, len, size, burst);
  endfunction

  function void place_errors();
    hb_tb_rng rng = env.rng;
    for (int window = 0; window < 4; window += 2) begin
      for (int half = 0; half < 2; half++) begin
        for (int line = 0; line < Lines; line++) begin
          bit [31:0] line_addr = page_of(window, half) + 32'(64 * line);
          int count;
          if (rng.chance(40)) continue;
          count = int'(rng.range(1, 3));
          for (int index = 0; index < count; index++) begin
            bit [1:0] resp = rng.chance(70) ? RESP_SLVERR : RESP_DECERR;
            env.ace.inject_beat_error(line_addr, int'(rng.range(0, 15)), resp);
          end
        end
      end
    end
  endfunction

  virtual task body();
    hb_tb_read reads[$];
    int unsigned expected = 0;
    bit [31:0] info;
    bit [31:0] addr;
    env.watchdog_limit = 300_000;
    env.setup();
    start_monitor();
    place_errors();
    env.ace.read_latency = env.rng.range(5, 40);
    env.ace.ar_ready_pct = 70 + 10 * env.rng.range(0, 3);
    for (int port = 0; port < TB_PORTS; port++) begin
      env.dev[port].r_ready_pct = 40 + 20 * env.rng.range(0, 3);
      env.dev[port].ar_gap_pct  = 20;
    end

    for (int count = 0; count < 40; count++) begin
      for (int port = 0; port < TB_PORTS; port++) begin
        hb_tb_read read = random_read(port, 4'(env.rng.range(0, 7)));
        reads.push_back(read);
        env.send_read(port, read);
        if (env.rng.chance(30)) begin
          int window = 2 * int'(env.rng.range(0, 1));
          env.send(port, random_burst(port, window, Lines, 4'(env.rng.range(0, 3)), 0));
        end
      end
    end
    env.wait_reads(200_000);
    env.wait_responses();
    foreach (reads[index]) begin
      check_read("random reads", reads[index]);
      expected += error_beats(reads[index]);
    end
    env.rsb.report();
    $display("random reads: %0d error beats in %0d reads", expected, reads.size());
    if (expected == 0) tb_fail("no read met a failing beat");
    check_log("random reads", ERR_READ_RESP, expected, 0, info, addr);
    env.ace.read_beat_errors.delete();
    finish_clean();
  endtask
endclass

// TEST SELECTION
function automatic hb_tb_test create_rresp_test(string name, hb_tb_env env);
  case (name)
    "rresp_full_width": begin
      hb_tb_rresp_full_width_test test = new(env);
      return test;
    end
    "rresp_narrow": begin
      hb_tb_rresp_narrow_test test = new(env);
      return test;
    end
    "rresp_wrap": begin
      hb_tb_rresp_wrap_test test = new(env);
      return test;
    end
    "rresp_line_cross": begin
      hb_tb_rresp_line_cross_test test = new(env);
      return test;
    end
    "rresp_from_ram": begin
      hb_tb_rresp_from_ram_test test = new(env);
      return test;
    end
    "rresp_both_ports": begin
      hb_tb_rresp_both_ports_test test = new(env);
      return test;
    end
    "rresp_held_line": begin
      hb_tb_rresp_held_line_test test = new(env);
      return test;
    end
    "rresp_fixed": begin
      hb_tb_rresp_fixed_test test = new(env);
      return test;
    end
    "rresp_random": begin
      hb_tb_rresp_random_test test = new(env);
      return test;
    end
    default: return null;
  endcase
endfunction
