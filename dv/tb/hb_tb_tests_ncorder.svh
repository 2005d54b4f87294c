// NON-COHERENT ORDER HELPERS
// Window 2 is non-coherent and strict, window 3 non-coherent and relaxed.
class hb_tb_ncorder_test extends hb_tb_directed_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  // First beat address of a piece of a burst
  function bit [31:0] piece_addr(hb_tb_burst item, int index);
    int piece = 0;
    if (index == 0) return item.addr;
    for (int beat = 1; beat <= int'(item.len); beat++) begin
      bit [31:0] addr = beat_address(item.addr, item.len, item.size, item.burst, beat);
      bit [31:0] prev = beat_address(item.addr, item.len, item.size, item.burst, beat - 1);
      if (line_of(addr) == line_of(prev)) continue;
      piece++;
      if (piece == index) return addr;
    end
    tb_fail($sformatf("burst at %08h has no piece %0d", item.addr, index));
    return item.addr;
  endfunction

  function hb_tb_piece piece_of(hb_tb_write write, int index);
    if (!env.model.pieces.exists(write.seq) || env.model.pieces[write.seq].size() <= index)
      tb_fail($sformatf("%s has no piece %0d", write.describe(), index));
    return env.model.pieces[write.seq][index];
  endfunction

  function int piece_count(hb_tb_write write);
    return env.model.pieces.exists(write.seq) ? env.model.pieces[write.seq].size() : 0;
  endfunction

  // Every piece of a write went out as a WriteNoSnoop and has its B before
  // the device B. Returns the last piece B.
  function longint expect_pieces_done(hb_tb_write write, string what);
    longint last = -1;
    for (int index = 0; index < piece_count(write); index++) begin
      hb_tb_piece piece = piece_of(write, index);
      if (!piece.issued) tb_fail($sformatf("%s: piece %0d never went out", what, index));
      if (piece.b_cycle < 0) tb_fail($sformatf("%s: piece %0d has no B", what, index));
      if (piece.b_cycle > last) last = piece.b_cycle;
    end
    if (write.b_cycle <= last)
      tb_fail($sformatf("%s: device B at cycle %0d, last piece B at cycle %0d", what,
                        write.b_cycle, last));
    return last;
  endfunction

  // Bytes of one piece either kept their old value or took the burst's. A
  // byte written with its old value tells nothing and is skipped.
  function int piece_landed(hb_tb_write write, int index, string what);
    hb_tb_piece piece = piece_of(write, index);
    bit [7:0] value[64];
    bit [63:0] mask = piece.written(value);
    int landed = 0;
    for (int offset = 0; offset < 64; offset++) begin
      bit [31:0] addr = {piece.line, 6'(offset)};
      bit [7:0] seen;
      if (!mask[offset] || value[offset] == init_byte(addr)) continue;
      seen = env.ace.read_byte(addr);
      if (seen == value[offset]) landed++;
      else if (seen != init_byte(addr))
        tb_fail($sformatf("%s: byte %08h is %02h, neither old %02h nor written %02h", what, addr,
                          seen, init_byte(addr), value[offset]));
    end
    return landed;
  endfunction

  task clear_drop(int port);
    bit [1:0] sticky;
    env.apb.write_ok(REG_DROP_STICKY, 32'h1 << port);
    env.model.clear_sticky(port);
    read_sticky(sticky);
    if (sticky[port]) tb_fail($sformatf("DROP_STICKY %02b after the clear", sticky));
  endtask
endclass

// STRICT NON-COHERENT STREAM WITH A FLAG
// Four three-piece data bursts and a two-piece flag in the strict window.
// No flag piece may raise AWVALID before every data piece has its B, while
// the pieces of one burst go out together.
class hb_tb_nc_strict_flag_multi_piece_test extends hb_tb_ncorder_test;
  localparam int Bursts = 4;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  virtual task body();
    hb_tb_burst data[Bursts];
    hb_tb_burst flag;
    hb_tb_write flag_write;
    bit [7:0] image[bit [31:0]];
    longint data_done;
    int overlap;
    env.watchdog_limit = 60_000;
    env.setup();

    // Data then flag
    for (int index = 0; index < Bursts; index++) begin
      data[index] = env.make_burst(0, 4'(index), 32'h3000_1020 + 32'(256 * index), 15, 3,
                                   BURST_INCR);
      env.send(0, data[index]);
      apply_burst(data[index], image);
    end
    flag = env.make_burst(0, 4'hF, 32'h3000_2038, 1, 3, BURST_INCR);
    env.send(0, flag);
    apply_burst(flag, image);
    wait_port(0, 10_000);

    // Every data piece answered before any flag piece left
    data_done = -1;
    overlap = 0;
    for (int index = 0; index < Bursts; index++) begin
      hb_tb_write write = find_write(0, data[index].addr);
      string what = $sformatf("data burst %0d", index);
      longint last;
      expect_resp(write, RESP_OKAY, what);
      if (piece_count(write) != 3) tb_fail($sformatf("%s has %0d pieces", what, piece_count(write)));
      last = expect_pieces_done(write, what);
      if (last > data_done) data_done = last;
      if (env.sb.burst_overlap(write) > overlap) overlap = env.sb.burst_overlap(write);
    end
    flag_write = find_write(0, flag.addr);
    expect_resp(flag_write, RESP_OKAY, "flag");
    void'(expect_pieces_done(flag_write, "flag"));
    for (int index = 0; index < piece_count(flag_write); index++) begin
      hb_tb_piece piece = piece_of(flag_write, index);
      if (piece.aw_first <= data_done)
        tb_fail($sformatf("flag piece %0d raised AWVALID at cycle %0d, last data B at cycle %0d",
                          index, piece.aw_first, data_done));
    end

    // Pieces of one burst issue together
    $display("WriteNoSnoops of one data burst outstanding together: at most %0d", overlap);
    if (overlap < 2)
      tb_fail($sformatf(
              "at most %0d WriteNoSnoop of one burst outstanding at a time, the pieces of a burst must issue together",
              overlap));

    env.drain_and_check();
    compare_image(image, "strict non-coherent stream");
    env.expect_no_error();
  endtask
endclass

// PIECE BS IN REVERSE
// The interconnect answers the three WriteNoSnoops of a burst youngest
// first. The device B must follow the last of them, in a strict and in a
// relaxed window.
class hb_tb_nc_piece_b_reverse_test extends hb_tb_ncorder_test;
  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task one_burst(bit [3:0] id, bit [31:0] addr, string what, ref bit [7:0] image[bit [31:0]]);
    hb_tb_burst stimulus;
    hb_tb_write write;
    hb_tb_piece by_aw[$];
    stimulus = env.make_burst(0, id, addr, 15, 3, BURST_INCR);
    env.send(0, stimulus);
    apply_burst(stimulus, image);
    wait_port(0, 10_000);

    write = find_write(0, addr);
    expect_resp(write, RESP_OKAY, what);
    void'(expect_pieces_done(write, what));
    for (int index = 0; index < piece_count(write); index++) by_aw.push_back(piece_of(write, index));
    by_aw.sort() with (item.aw_cycle);
    for (int index = 1; index < by_aw.size(); index++) begin
      if (by_aw[index].b_cycle >= by_aw[index-1].b_cycle)
        tb_fail($sformatf(
                "%s: piece Bs not in reverse AW order (AW %0d B %0d, then AW %0d B %0d), so the pieces did not issue together",
                what, by_aw[index-1].aw_cycle, by_aw[index-1].b_cycle, by_aw[index].aw_cycle,
                by_aw[index].b_cycle));
    end
    $display("%s: device B %0d cycles after the last piece B", what,
             write.b_cycle - by_aw[0].b_cycle);
  endtask

  virtual task body();
    bit [7:0] image[bit [31:0]];
    env.watchdog_limit = 60_000;
    env.setup();
    env.ace.wns_b_reverse = 1;
    env.ace.wns_hold_count = 3;
    env.ace.wns_hold_limit = 300;

    one_burst(4'h1, 32'h3000_3020, "strict burst", image);
    one_burst(4'h2, 32'h4000_3020, "relaxed burst", image);
    if (env.ace.wns_groups_reversed < 2)
      tb_fail($sformatf("%0d piece groups answered in reverse, expected 2",
                        env.ace.wns_groups_reversed));

    env.ace.wns_b_reverse = 0;
    env.drain_and_check();
    compare_image(image, "bursts answered in reverse");
    env.expect_no_error();
  endtask
endclass

// WRITENOSNOOP ERROR ON ONE PIECE
// One piece of a three-piece data burst fails, with a flag behind it in the
// strict stream. The burst answers SLVERR after every piece is done, the
// flag is dropped and never lands, and the other pieces may have landed.
// After DROP_STICKY is cleared a new burst lands.
class hb_tb_nc_wns_err_piece_test extends hb_tb_ncorder_test;
  int error_piece;

  function new(hb_tb_env env, int error_piece);
    super.new(env);
    this.error_piece = error_piece;
  endfunction

  virtual task body();
    hb_tb_burst data;
    hb_tb_burst flag;
    hb_tb_burst retry;
    hb_tb_write data_write;
    hb_tb_write flag_write;
    hb_tb_piece failed;
    bit [7:0] image[bit [31:0]];
    bit [1:0] sticky;
    int landed;
    env.watchdog_limit = 60_000;
    env.setup();

    // Data, flag and the failing piece
    data = env.make_burst(0, 4'h1, 32'h3000_5020, 15, 3, BURST_INCR);
    flag = env.make_burst(0, 4'h2, 32'h3000_6000, 0, 3, BURST_INCR);
    env.ace.inject_wns_error(piece_addr(data, error_piece));
    env.send(0, data);
    env.send(0, flag);
    wait_accepted(0, data.addr, data_write);
    wait_accepted(0, flag.addr, flag_write);
    wait_port(0, 10_000);

    // Responses
    failed = piece_of(data_write, error_piece);
    if (!failed.errored) tb_fail($sformatf("the error did not meet piece %0d", error_piece));
    expect_resp(data_write, RESP_SLVERR, "data burst");
    expect_resp(flag_write, RESP_SLVERR, "flag");
    for (int index = 0; index < piece_count(data_write); index++) begin
      hb_tb_piece piece = piece_of(data_write, index);
      if (piece.issued && (piece.b_cycle < 0 || piece.b_cycle >= data_write.b_cycle))
        tb_fail($sformatf("data burst B at cycle %0d, piece %0d B at cycle %0d",
                          data_write.b_cycle, index, piece.b_cycle));
    end
    foreach (env.model.pieces[flag_write.seq][index])
    if (env.model.pieces[flag_write.seq][index].issued) tb_fail("the flag went out as a WriteNoSnoop");
    env.expect_error(ERR_WRITE_RESP, 0, 0, 0, 0, 0, 1);
    read_sticky(sticky);
    if (sticky != 2'b01) tb_fail($sformatf("DROP_STICKY %02b, expected 01", sticky));

    // Memory before the clear
    env.drain_and_check();
    expect_untouched(flag.addr, 8, "dropped flag");
    if (piece_landed(data_write, error_piece, "failed piece") != 0)
      tb_fail("the failed piece reached memory");
    landed = 0;
    for (int index = 0; index < piece_count(data_write); index++) begin
      if (index != error_piece) landed += piece_landed(data_write, index, "other piece");
    end
    $display("bytes of the other pieces that landed: %0d", landed);

    // Clear and write again
    clear_drop(0);
    retry = env.make_burst(0, 4'h1, 32'h3000_7020, 15, 3, BURST_INCR);
    env.send(0, retry);
    apply_burst(retry, image);
    wait_port(0, 10_000);
    expect_resp(find_write(0, retry.addr), RESP_OKAY, "burst after the clear");
    env.drain_and_check();
    compare_image(image, "burst after the clear");
    env.expect_no_error();
  endtask
endclass

// FLAG AFTER THE ERROR B
// Port 0 holds BREADY low until its B entries are all reserved: a relaxed
// data burst that fails, and relaxed bursts of other IDs behind it. The
// strict flag can only be taken once the data burst's error B frees an
// entry, and it must still be dropped until software clears the mark. The
// flag's ID is used by no other burst, so only the mark of the data burst's
// ID on a strict write can drop it. The data burst fails its ownership
// request in the first round and its WriteNoSnoop in the second.
class hb_tb_drop_flag_after_error_b_test extends hb_tb_ncorder_test;
  localparam int Entries = TB_B_ENTRIES;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  task wait_reserved(int count, int limit);
    int waited = 0;
    while (env.sb.port_order[0].size() < count) begin
      env.cycles(1);
      waited++;
      if (waited > limit)
        tb_fail($sformatf("port 0 took %0d AWs with BREADY low, expected %0d",
                          env.sb.port_order[0].size(), count));
    end
  endtask

  task one_round(int round, bit coherent, ref bit [7:0] image[bit [31:0]]);
    bit [31:0] data_addr;
    bit [31:0] fill_base;
    bit [31:0] flag_addr;
    hb_tb_burst retry;
    hb_tb_write data_write;
    hb_tb_write flag_write;
    bit [1:0] sticky;
    int fill_okay;
    data_addr = coherent ? 32'h2000_8000 + 32'(64 * round) : 32'h4000_8000 + 32'(64 * round);
    fill_base = 32'h2000_9000 + 32'(1024 * round);
    flag_addr = 32'h1000_8000 + 32'(64 * round);
    if (coherent) env.ace.inject_error(data_addr);
    else env.ace.inject_wns_error(data_addr);

    // Fill every B entry, on the IDs other than the data and flag IDs
    env.dev[0].b_ready_pct = 0;
    env.send(0, env.make_burst(0, 4'h1, data_addr, 1, 3, BURST_INCR));
    for (int index = 0; index < Entries - 1; index++)
      env.send(0, env.make_burst(0, 4'(2 + index % (TB_AXI_IDS - 2)), fill_base + 32'(8 * index), 0,
                                 3, BURST_INCR));
    env.send(0, env.make_burst(0, 4'h0, flag_addr, 0, 3, BURST_INCR));
    wait_reserved(Entries, 5_000);
    data_write = find_write(0, data_addr);
    env.cycles(400);
    if (!data_write.dropped) tb_fail("the data burst was not dropped");
    if (find_write(0, flag_addr) != null) tb_fail("flag taken with every B entry reserved");

    // One B out, then the flag
    env.dev[0].b_ready_pct = 100;
    while (!data_write.responded) env.cycles(1);
    env.dev[0].b_ready_pct = 0;
    wait_accepted(0, flag_addr, flag_write, 2_000);
    if (flag_write.aw_cycle < data_write.b_cycle)
      tb_fail($sformatf("flag AW at cycle %0d, before the error B at cycle %0d",
                        flag_write.aw_cycle, data_write.b_cycle));
    env.cycles(400);
    expect_untouched(flag_addr, 8, "flag with BREADY low");

    // Everything answered
    env.dev[0].b_ready_pct = 100;
    wait_port(0, 10_000);
    expect_resp(data_write, RESP_SLVERR, "data burst");
    expect_resp(flag_write, RESP_SLVERR, "flag after the error B");
    fill_okay = 0;
    foreach (env.model.writes[index]) begin
      hb_tb_write write = env.model.writes[index];
      if (write.addr >= fill_base && write.addr < fill_base + 32'h400 && write.resp == RESP_OKAY)
        fill_okay++;
    end
    if (fill_okay != Entries - 1)
      tb_fail($sformatf("%0d of %0d bursts of other IDs answered OKAY", fill_okay, Entries - 1));
    env.drain_and_check();
    expect_untouched(flag_addr, 8, "flag after the error B");
    expect_untouched(data_addr, 16, "failed data burst");
    env.expect_error(coherent ? ERR_OWN_RESP : ERR_WRITE_RESP, 0, 0, 0, 0, 0, 1);
    read_sticky(sticky);
    if (sticky != 2'b01) tb_fail($sformatf("DROP_STICKY %02b, expected 01", sticky));

    // The flag goes through after the clear
    clear_drop(0);
    retry = env.make_burst(0, 4'h1, flag_addr + 32'h8, 0, 3, BURST_INCR);
    env.send(0, retry);
    apply_burst(retry, image);
    wait_port(0, 5_000);
    expect_resp(find_write(0, retry.addr), RESP_OKAY, "flag after the clear");
    env.drain_and_check();
    compare_image(image, "flag after the clear");
    env.expect_no_error();
  endtask

  virtual task body();
    bit [7:0] image[bit [31:0]];
    env.watchdog_limit = 100_000;
    env.setup();
    one_round(0, 1, image);
    one_round(1, 0, image);
  endtask
endclass

// NON-COHERENT ADMISSION
// Port 0 sends non-coherent bursts of unordered IDs with a coherent burst
// among them, while the interconnect answers WriteNoSnoop slowly. A burst is
// in flight from its AW handshake until one cycle after its last piece
// commits, and a piece commits at the earliest in the cycle after its B.
// No AW of either kind may be taken while two non-coherent bursts of the
// port are in flight.
class hb_tb_nc_admission_limit_test extends hb_tb_ncorder_test;
  localparam int Limit = 2;
  localparam int Bursts = 6;

  function new(hb_tb_env env);
    super.new(env);
  endfunction

  // Last piece B of a non-coherent write
  function longint last_piece_b(hb_tb_write write, string what);
    longint last = -1;
    if (piece_count(write) == 0) tb_fail($sformatf("%s has no piece", what));
    for (int index = 0; index < piece_count(write); index++) begin
      hb_tb_piece piece = piece_of(write, index);
      if (piece.b_cycle < 0) tb_fail($sformatf("%s: piece %0d has no B", what, index));
      if (piece.b_cycle > last) last = piece.b_cycle;
    end
    return last;
  endfunction

  virtual task body();
    hb_tb_burst stimulus[Bursts];
    hb_tb_write writes[Bursts];
    bit coherent[Bursts];
    longint last_b[Bursts];
    bit [7:0] image[bit [31:0]];
    int most;
    env.watchdog_limit = 60_000;
    env.setup();
    env.ace.write_latency = 200;

    // Non-coherent bursts with a coherent one third
    for (int index = 0; index < Bursts; index++) begin
      coherent[index] = (index == 2);
      stimulus[index] = env.make_burst(0, 4'(index + 1),
                                       (coherent[index] ? 32'h2000_0100 : 32'h4000_0120)
                                       + 32'(256 * index), 11, 3, BURST_INCR);
      env.send(0, stimulus[index]);
      apply_burst(stimulus[index], image);
    end
    wait_port(0, 20_000);

    for (int index = 0; index < Bursts; index++) begin
      string what = $sformatf("burst %0d", index);
      writes[index] = find_write(0, stimulus[index].addr);
      expect_resp(writes[index], RESP_OKAY, what);
      if (!coherent[index]) last_b[index] = last_piece_b(writes[index], what);
    end

    // Non-coherent bursts surely in flight at each AW handshake
    most = 0;
    for (int index = 0; index < Bursts; index++) begin
      int in_flight = 0;
      for (int older = 0; older < Bursts; older++) begin
        if (coherent[older] || writes[older].aw_cycle >= writes[index].aw_cycle) continue;
        if (last_b[older] + 2 >= writes[index].aw_cycle) in_flight++;
      end
      $display("burst %0d AW at cycle %0d with %0d non-coherent bursts in flight", index,
               writes[index].aw_cycle, in_flight);
      if (in_flight >= Limit)
        tb_fail($sformatf("burst %0d taken at cycle %0d with %0d non-coherent bursts in flight",
                          index, writes[index].aw_cycle, in_flight));
      if (in_flight > most) most = in_flight;
    end
    $display("most non-coherent bursts in flight at an AW handshake: %0d", most);
    if (writes[1].aw_cycle > last_b[0] + 2)
      tb_fail("the first two non-coherent bursts were never in flight together");

    env.drain_and_check();
    compare_image(image, "non-coherent admission");
    env.expect_no_error();
  endtask
endclass

function automatic hb_tb_test create_ncorder_test(string name, hb_tb_env env);
  hb_tb_nc_strict_flag_multi_piece_test strict_flag;
  hb_tb_nc_piece_b_reverse_test b_reverse;
  hb_tb_nc_wns_err_piece_test err_piece;
  hb_tb_drop_flag_after_error_b_test flag_after_b;
  hb_tb_nc_admission_limit_test admission;
  case (name)
    "nc_strict_flag_multi_piece": begin
      strict_flag = new(env);
      return strict_flag;
    end
    "nc_piece_b_reverse": begin
      b_reverse = new(env);
      return b_reverse;
    end
    "nc_wns_err_first_piece": begin
      err_piece = new(env, 0);
      return err_piece;
    end
    "nc_wns_err_middle_piece": begin
      err_piece = new(env, 1);
      return err_piece;
    end
    "drop_flag_after_error_b": begin
      flag_after_b = new(env);
      return flag_after_b;
    end
    "nc_admission_limit": begin
      admission = new(env);
      return admission;
    end
    default: return null;
  endcase
endfunction
