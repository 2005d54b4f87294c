// Unit testbench of the write ordering tracker.
module tb_tracker;
  import hb_pkg::*;
  import tb_tracker_pkg::*;

  // Helper arguments are plain integers narrowed to the field widths.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned DRAIN_LIMIT = 3000;
  localparam int unsigned WATCHDOG_CYCLES = 40000;

  // CLOCK, RESET AND DUT
  logic                          clk;
  logic                          rst_n;
  trk_stim_t                     stim_q;
  logic                          trk_lb_free_valid_q;
  logic          [TRK_IDX_W-1:0] trk_lb_free_idx_q;
  logic          [NUM_PORTS-1:0] trk_lb_retire_valid_s0;
  retire_t       [NUM_PORTS-1:0] trk_lb_retire_s0;
  logic          [NUM_PORTS-1:0] trk_ing_retire_valid_s0;
  piece_retire_t [NUM_PORTS-1:0] trk_ing_retire_s0;
  logic          [NUM_LINES-1:0] trk_lb_line_head_s0;
  logic          [NUM_LINES-1:0] trk_lb_line_ready_s0;
  logic          [NUM_LINES-1:0] trk_lb_line_data_done_s0;
  logic          [NUM_LINES-1:0] trk_lb_rack_hold_s0;
  logic          [NUM_PORTS-1:0] trk_reg_port_busy_s0;
  logic          [NUM_PORTS-1:0] trk_reg_drop_sticky_q;
  err_event_t                    trk_reg_err_q;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  hb_tracker u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .lb_trk_alloc_valid_s0   (stim_q.alloc_valid),
      .lb_trk_alloc_s0         (stim_q.alloc),
      .trk_lb_free_valid_q     (trk_lb_free_valid_q),
      .trk_lb_free_idx_q       (trk_lb_free_idx_q),
      .ing_trk_word_fire_s0    (stim_q.word_fire),
      .ing_trk_word_q          (stim_q.word),
      .lb_trk_commit_ok_q      (stim_q.commit_ok),
      .lb_trk_line_err_q       (stim_q.line_err),
      .lb_trk_owned_set_q      (stim_q.owned_set),
      .trk_lb_retire_valid_s0  (trk_lb_retire_valid_s0),
      .trk_lb_retire_s0        (trk_lb_retire_s0),
      .trk_lb_retire_lines_s0  (),
      .trk_ing_retire_valid_s0 (trk_ing_retire_valid_s0),
      .trk_ing_retire_s0       (trk_ing_retire_s0),
      .trk_lb_line_head_s0     (trk_lb_line_head_s0),
      .trk_lb_line_ready_s0    (trk_lb_line_ready_s0),
      .trk_lb_line_data_done_s0(trk_lb_line_data_done_s0),
      .trk_lb_rack_hold_s0     (trk_lb_rack_hold_s0),
      .reg_trk_drop_clear_q    (stim_q.drop_clear),
      .trk_reg_port_busy_s0    (trk_reg_port_busy_s0),
      .trk_reg_drop_sticky_q   (trk_reg_drop_sticky_q),
      .trk_reg_err_q           (trk_reg_err_q)
  );

  // TEST STATE
  string       test_name;
  int unsigned seed;
  int unsigned cycle_count;
  tb_ref_model model;
  tb_stimulus  stimulus;
  trk_obs_t    obs;
  int unsigned placed_trk;
  int unsigned full_cycles;
  int unsigned dual_retire_cycles;
  int unsigned rack_hold_cycles;

  task automatic fail(string reason);
    $display("TEST FAILED %s: %s", test_name, reason);
    $fatal(1, "tracker unit test failed");
  endtask

  function automatic trk_obs_t observe_outputs();
    trk_obs_t o;
    o.free_valid   = trk_lb_free_valid_q;
    o.free_idx     = trk_lb_free_idx_q;
    o.retire_valid = trk_lb_retire_valid_s0;
    o.retire       = trk_lb_retire_s0;
    o.report_valid = trk_ing_retire_valid_s0;
    o.report       = trk_ing_retire_s0;
    o.head         = trk_lb_line_head_s0;
    o.ready        = trk_lb_line_ready_s0;
    o.datadone     = trk_lb_line_data_done_s0;
    o.rack_hold    = trk_lb_rack_hold_s0;
    o.port_busy    = trk_reg_port_busy_s0;
    o.drop_sticky  = trk_reg_drop_sticky_q;
    o.err          = trk_reg_err_q;
    return o;
  endfunction

  // ONE CYCLE
  // Inputs change at the falling edge, outputs are compared just before the rising edge.
  task automatic step(trk_stim_t s);
    @(negedge clk);
    drive_and_check(s);
  endtask

  task automatic drive_and_check(trk_stim_t s);
    string msg;
    if (s.alloc_valid) begin
      if (!trk_lb_free_valid_q) fail("placement with no free entry");
      s.alloc.trk = trk_lb_free_idx_q;
      placed_trk  = int'(trk_lb_free_idx_q);
    end
    stim_q = s;
    #1;
    obs = observe_outputs();
    if (!obs.free_valid) full_cycles++;
    if (&obs.retire_valid) dual_retire_cycles++;
    if ((obs.rack_hold & ~s.owned_set) != '0) rack_hold_cycles++;
    msg = model.check(s, obs);
    if (msg != "") fail($sformatf("cycle %0d: %s", cycle_count, msg));
    msg = model.update(s, obs);
    if (msg != "") fail($sformatf("cycle %0d: %s", cycle_count, msg));
    stimulus.observe(obs);
  endtask

  task automatic random_cycle();
    @(negedge clk);
    drive_and_check(stimulus.next(trk_lb_free_valid_q, trk_lb_free_idx_q));
  endtask

  // Every piece gets its data and its line, so everything placed must retire.
  task automatic drain();
    int unsigned n = 0;
    stimulus.draining = 1;
    while (model.live_count() != 0 || stimulus.data_owed() || stimulus.burst_open()
           || stimulus.b_pending()) begin
      random_cycle();
      n++;
      if (n > DRAIN_LIMIT) fail($sformatf("%0d entries never retired", model.live_count()));
    end
    repeat (4) random_cycle();
    if (model.retire_count != model.alloc_count)
      fail($sformatf("%0d placed, %0d retired", model.alloc_count, model.retire_count));
    if (trk_reg_port_busy_s0 != '0) fail("port busy after drain");
  endtask

  // DIRECTED STIMULUS HELPERS
  // Directed bursts take serials far above the random ones and their own B entries per port.
  bit          [NUM_LINES-1:0] owned_lines;
  int unsigned                 directed_bq    [NUM_PORTS];
  int unsigned                 directed_burst;
  bit                          burst_open     [NUM_PORTS];

  function automatic trk_stim_t idle();
    trk_stim_t s = '0;
    s.commit_ok = owned_lines;
    return s;
  endfunction

  function automatic trk_stim_t place(int unsigned port, int unsigned id, bit strict, bit coherent,
                                      int unsigned line, int unsigned lo, int unsigned hi,
                                      bit last);
    trk_stim_t s = idle();
    if (!burst_open[port]) begin
      directed_burst++;
      directed_bq[port] = (directed_bq[port] + 1) % BQ_DEPTH;
    end
    burst_open[port]       = !last;
    s.alloc_valid          = 1;
    s.alloc_burst          = directed_burst;
    s.alloc.port           = PORT_IDX_W'(port);
    s.alloc.line           = LINE_IDX_W'(line);
    s.alloc.piece.id       = AXI_ID_W'(id);
    s.alloc.piece.strict   = strict;
    s.alloc.piece.coherent = coherent;
    s.alloc.piece.byte_lo  = LINE_OFS_W'(lo);
    s.alloc.piece.byte_hi  = LINE_OFS_W'(hi);
    s.alloc.piece.last     = last;
    s.alloc.piece.bq       = BQ_IDX_W'(directed_bq[port]);
    return s;
  endfunction

  // Places a non-coherent burst of one piece and returns its entry
  task automatic place_piece(input int unsigned port, input int unsigned id, input bit strict,
                             input int unsigned line, input int unsigned lo, input int unsigned hi,
                             output int unsigned trk);
    step(place(port, id, strict, 1'b0, line, lo, hi, 1'b1));
    trk = placed_trk;
  endtask

  // Places the next piece of a burst on a port, whole lines
  task automatic place_burst_piece(input int unsigned port, input int unsigned id, input bit strict,
                                   input bit coherent, input int unsigned line, input bit last,
                                   output int unsigned trk);
    step(place(port, id, strict, coherent, line, 0, LINE_BYTES - 1, last));
    trk = placed_trk;
  endtask

  task automatic finish_data(int unsigned port, int unsigned trk);
    trk_stim_t s = idle();
    s.word_fire[port]      = 1;
    s.word[port].trk       = TRK_IDX_W'(trk);
    s.word[port].piece_end = 1;
    step(s);
  endtask

  task automatic own(int unsigned line);
    trk_stim_t s;
    owned_lines[line] = 1;
    s = idle();
    s.owned_set[line] = 1;
    step(s);
  endtask

  task automatic fail_line(int unsigned line);
    trk_stim_t s = idle();
    s.line_err[line] = 1;
    step(s);
  endtask

  task automatic clear_sticky(int unsigned port);
    trk_stim_t s = idle();
    s.drop_clear[port] = 1;
    step(s);
  endtask

  task automatic idle_cycles(int unsigned n);
    repeat (n) step(idle());
  endtask

  task automatic expect_outcome(string name, int unsigned seq, bit drop);
    if (!model.is_retired(seq)) fail($sformatf("%s never retired", name));
    if (model.outcome_drop[seq] != drop)
      fail($sformatf(
           "%s %s, expected %s",
           name,
           model.outcome_drop[seq] ? "dropped" : "committed",
           drop ? "a drop" : "a commit"
           ));
    if (model.outcome_err[seq] != drop)
      fail($sformatf("%s reported err %0d to its B entry", name, model.outcome_err[seq]));
  endtask

  task automatic expect_live(string name, int unsigned seq);
    if (model.is_retired(seq)) fail($sformatf("%s retired too early", name));
  endtask

  // DR-4: flag behind data on a strict port, the data line fails
  task automatic test_dr4();
    int unsigned data_trk, flag_trk, late_trk, after_trk;
    place_piece(0, 1, 1'b1, 1, 0, 63, data_trk);
    place_piece(0, 2, 1'b1, 2, 0, 3, flag_trk);
    finish_data(0, data_trk);
    finish_data(0, flag_trk);
    own(2);
    idle_cycles(5);
    if (model.is_retired(1)) fail("flag retired ahead of its data");
    fail_line(1);
    idle_cycles(6);
    expect_outcome("data", 0, 1'b1);
    expect_outcome("flag", 1, 1'b1);
    if (trk_reg_drop_sticky_q != 2'b01) fail("port 0 stream drop not in force");

    // later piece of the port is dropped until the clear
    own(3);
    place_piece(0, 3, 1'b0, 3, 0, 7, late_trk);
    finish_data(0, late_trk);
    if (!obs.err.valid) fail("no stream drop event for the late piece");
    idle_cycles(3);
    expect_outcome("late piece", 2, 1'b1);
    clear_sticky(0);
    place_piece(0, 3, 1'b0, 3, 0, 7, after_trk);
    finish_data(0, after_trk);
    idle_cycles(3);
    expect_outcome("piece after clear", 3, 1'b0);
  endtask

  // DR-10: three relaxed heads in one line become ready at ownership
  task automatic test_dr10();
    int unsigned trk[3];
    int unsigned held = 0;
    for (int k = 0; k < 3; k++) place_piece(0, k + 1, 1'b0, 5, 16 * k, 16 * k + 15, trk[k]);
    for (int k = 0; k < 3; k++) finish_data(0, trk[k]);
    if (trk_lb_rack_hold_s0[5]) fail("rack hold before ownership");
    own(5);
    if (obs.rack_hold[5]) held++;
    else fail("rack hold low in the ownership cycle");
    for (int c = 0; c < 6; c++) begin
      step(idle());
      if (obs.rack_hold[5]) begin
        held++;
        if (model.commit_count == 3 && obs.retire_valid == '0)
          fail("rack hold after all three committed");
      end
    end
    if (model.commit_count != 3) fail($sformatf("%0d of 3 heads committed", model.commit_count));
    if (held != 3) fail($sformatf("rack hold high for %0d cycles, expected 3", held));
  endtask

  // Sticky drop of one ID, escalation by a strict piece, and the clear
  task automatic test_sticky();
    int unsigned t;
    place_piece(1, 4, 1'b0, 6, 0, 15, t);  // seq 0
    finish_data(1, t);
    fail_line(6);
    idle_cycles(3);
    expect_outcome("failed piece", 0, 1'b1);
    if (trk_reg_drop_sticky_q != 2'b10) fail("port 1 stream drop not in force");
    own(7);
    own(8);
    place_piece(1, 4, 1'b0, 7, 0, 7, t);  // seq 1, same ID, dropped
    finish_data(1, t);
    if (!obs.err.valid || obs.err.id != 4 || obs.err.port != 1)
      fail("stream drop event missing or wrong");
    place_piece(1, 5, 1'b0, 7, 8, 15, t);  // seq 2, other ID, commits
    finish_data(1, t);
    if (obs.err.valid) fail("stream drop event for an unmarked ID");
    place_piece(0, 4, 1'b0, 7, 16, 23, t);  // seq 3, other port, commits
    finish_data(0, t);
    idle_cycles(3);
    expect_outcome("same ID", 1, 1'b1);
    expect_outcome("other ID", 2, 1'b0);
    expect_outcome("other port", 3, 1'b0);
    place_piece(1, 6, 1'b1, 8, 0, 7, t);  // seq 4, strict while an ID is marked
    finish_data(1, t);
    place_piece(1, 5, 1'b0, 8, 8, 15, t);  // seq 5, now behind a dropped strict piece
    finish_data(1, t);
    idle_cycles(3);
    expect_outcome("strict piece", 4, 1'b1);
    expect_outcome("piece behind strict drop", 5, 1'b1);
    clear_sticky(1);
    place_piece(1, 4, 1'b0, 8, 16, 23, t);  // seq 6
    if (obs.drop_sticky != 2'b00) fail("stream drop still in force after the clear");
    finish_data(1, t);
    idle_cycles(3);
    expect_outcome("piece after clear", 6, 1'b0);
  endtask

  // A snoop takes line 4 before the data of its entries are complete, and the line is owned
  // again later
  task automatic test_steal_rerequest();
    int unsigned a, b, c, d;
    int unsigned held = 0;
    own(4);
    place_piece(0, 1, 1'b1, 4, 0, 15, a);  // seq 0, stream head
    place_piece(0, 1, 1'b1, 4, 16, 31, b);  // seq 1, behind a
    place_piece(1, 3, 1'b0, 4, 32, 47, c);  // seq 2
    place_piece(1, 5, 1'b0, 4, 48, 63, d);  // seq 3, data after the new ownership

    // line taken before any data are complete
    owned_lines[4] = 0;
    finish_data(0, a);
    finish_data(0, b);
    finish_data(1, c);
    if (!obs.ready[4]) fail("line 4 not ready with a data-complete head");
    for (int k = 0; k < 6; k++) begin
      step(idle());
      if (obs.retire_valid != '0) fail("retire while commit_ok is low");
    end
    if (model.retire_count != 0) fail("an entry retired while the line was taken");

    // ownership again: a and c are ready, b and d are not
    own(4);
    if (!obs.rack_hold[4]) fail("rack hold low in the ownership cycle");
    if (!obs.retire_valid[0] || int'(obs.retire[0].trk) != a)
      fail("stream head did not retire first in the ownership cycle");
    if (!obs.retire_valid[1]) fail("port 1 head did not retire in the ownership cycle");
    if (int'(obs.retire[1].trk) != c) fail("port 1 retired an entry without data");
    held++;
    finish_data(1, d);
    if (obs.rack_hold[4]) held++;
    for (int k = 0; k < 5; k++) begin
      step(idle());
      if (obs.rack_hold[4]) held++;
    end
    if (held != 1) fail($sformatf("rack hold high for %0d cycles, expected 1", held));
    for (int unsigned q = 0; q < 4; q++) expect_outcome($sformatf("entry %0d", q), q, 1'b0);
    if (model.commit_count != 4) fail($sformatf("%0d of 4 entries committed", model.commit_count));
  endtask

  // Non-coherent pieces of one burst commit in any order, behind the older burst of their
  // stream, and a coherent burst behind them keeps its own order
  task automatic test_nc_burst();
    int unsigned t[6];
    place_burst_piece(0, 1, 1'b1, 1'b0, 1, 1'b1, t[0]);  // seq 0, older burst
    place_burst_piece(0, 1, 1'b1, 1'b0, 9, 1'b0, t[1]);  // seq 1 to 3, non-coherent burst
    place_burst_piece(0, 1, 1'b1, 1'b0, 10, 1'b0, t[2]);
    place_burst_piece(0, 1, 1'b1, 1'b0, 11, 1'b1, t[3]);
    place_burst_piece(0, 1, 1'b1, 1'b1, 12, 1'b0, t[4]);  // seq 4 and 5, coherent burst
    place_burst_piece(0, 1, 1'b1, 1'b1, 13, 1'b1, t[5]);
    for (int k = 0; k < 6; k++) finish_data(0, t[k]);

    // the older burst holds back the whole non-coherent burst
    own(10);
    own(11);
    idle_cycles(3);
    if (model.retire_count != 0) fail("a piece retired ahead of the older burst");

    // the last two pieces go ahead of the first
    own(1);
    idle_cycles(3);
    expect_outcome("older burst", 0, 1'b0);
    expect_outcome("second piece", 2, 1'b0);
    expect_outcome("third piece", 3, 1'b0);
    expect_live("first piece", 1);
    if (model.early_nc_count != 2)
      fail($sformatf("%0d pieces retired ahead of their burst, expected 2", model.early_nc_count));

    // the coherent burst waits for the whole non-coherent burst, and keeps its order
    own(13);
    idle_cycles(3);
    expect_live("second coherent piece", 5);
    own(9);
    idle_cycles(3);
    expect_outcome("first piece", 1, 1'b0);
    expect_live("second coherent piece", 5);
    own(12);
    idle_cycles(3);
    expect_outcome("first coherent piece", 4, 1'b0);
    expect_outcome("second coherent piece", 5, 1'b0);
    if (model.burst_count != 3) fail($sformatf("%0d of 3 bursts complete", model.burst_count));
  endtask

  // A write error on one piece of a non-coherent burst drops it and the next burst of the
  // stream, while the other pieces of its burst commit
  task automatic test_nc_drop();
    int unsigned t[5];
    place_burst_piece(1, 2, 1'b1, 1'b0, 14, 1'b0, t[0]);  // seq 0 to 2, non-coherent burst
    place_burst_piece(1, 2, 1'b1, 1'b0, 15, 1'b0, t[1]);
    place_burst_piece(1, 2, 1'b1, 1'b0, 16, 1'b1, t[2]);
    place_burst_piece(1, 3, 1'b1, 1'b0, 17, 1'b1, t[3]);  // seq 3, flag of the same stream
    place_burst_piece(0, 2, 1'b1, 1'b0, 18, 1'b1, t[4]);  // seq 4, other port
    for (int k = 0; k < 4; k++) finish_data(1, t[k]);
    finish_data(0, t[4]);
    own(15);
    idle_cycles(2);
    expect_outcome("second piece", 1, 1'b0);
    fail_line(14);
    idle_cycles(4);
    expect_outcome("failed piece", 0, 1'b1);
    expect_live("third piece", 2);
    expect_live("flag", 3);
    own(16);
    own(17);
    own(18);
    idle_cycles(4);
    expect_outcome("third piece", 2, 1'b0);
    expect_outcome("flag", 3, 1'b1);
    expect_outcome("other port", 4, 1'b0);
    if (model.burst_err_count != 2)
      fail($sformatf("%0d bursts reported an error, expected 2", model.burst_err_count));
    if (trk_reg_drop_sticky_q != 2'b10) fail("port 1 stream drop not in force");
    clear_sticky(1);
  endtask

  // A piece of a failed non-coherent burst placed after the failure finds its stream marked
  // and is dropped, while the sibling placed before it commits
  task automatic test_nc_drop_late();
    int unsigned t[3];
    place_burst_piece(0, 4, 1'b0, 1'b0, 19, 1'b0, t[0]);  // seq 0 and 1
    place_burst_piece(0, 4, 1'b0, 1'b0, 20, 1'b0, t[1]);
    finish_data(0, t[0]);
    finish_data(0, t[1]);
    fail_line(19);
    idle_cycles(3);
    expect_outcome("failed piece", 0, 1'b1);
    if (trk_reg_drop_sticky_q != 2'b01) fail("port 0 stream drop not in force");
    place_burst_piece(0, 4, 1'b0, 1'b0, 21, 1'b1, t[2]);  // seq 2, last piece
    finish_data(0, t[2]);
    if (!obs.err.valid || obs.err.id != 4 || obs.err.port != 0)
      fail("stream drop event missing for the late piece");
    own(20);
    own(21);
    idle_cycles(4);
    expect_outcome("earlier sibling", 1, 1'b0);
    expect_outcome("late sibling", 2, 1'b1);
    if (model.burst_count != 1 || model.burst_err_count != 1)
      fail("the burst did not complete with an error");
    clear_sticky(0);
  endtask

  task automatic test_random();
    repeat (RANDOM_CYCLES) random_cycle();
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (cycle_count > WATCHDOG_CYCLES) fail("watchdog expired");
  end

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    cycle_count        = 0;
    full_cycles        = 0;
    dual_retire_cycles = 0;
    rack_hold_cycles   = 0;
    owned_lines        = '0;
    directed_burst     = 32'h8000_0000;
    foreach (directed_bq[p]) directed_bq[p] = 0;
    foreach (burst_open[p]) burst_open[p] = 0;
    model    = new();
    stimulus = new(seed);
    stim_q   = '0;
    rst_n    = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    case (test_name)
      "random":          test_random();
      "random_errors": begin
        stimulus.line_err_rate = 20;
        test_random();
      end
      "random_full": begin
        // slow ownership and data keep every entry busy
        stimulus.own_rate = 2;
        stimulus.alloc_rate = 95;
        stimulus.data_rate = 50;
        stimulus.lines_used = 16;
        stimulus.line_err_rate = 0;
        test_random();
      end
      "random_nc": begin
        // long non-coherent bursts behind a device slow to take its Bs, so B entries run out
        stimulus.nc_line_rate     = 60;
        stimulus.burst_pieces_max = 8;
        stimulus.b_drain_rate     = 1;
        stimulus.lines_used       = 16;
        test_random();
      end
      "dr4":             test_dr4();
      "dr10":            test_dr10();
      "sticky":          test_sticky();
      "steal_rerequest": test_steal_rerequest();
      "nc_burst":        test_nc_burst();
      "nc_drop":         test_nc_drop();
      "nc_drop_late":    test_nc_drop_late();
      default:           fail("unknown test");
    endcase
    drain();
    if (model.alloc_count == 0) fail("nothing placed");
    if (model.nc_retire_count == 0) fail("no non-coherent entry retired");
    if (test_name.substr(0, 5) == "random" && model.nc_retire_count == model.retire_count)
      fail("no coherent entry retired");
    if (test_name == "random_nc" && stimulus.bq_full_cycles == 0) fail("B entries never ran out");
    if (test_name.substr(0, 5) == "random" && model.early_nc_count == 0)
      fail("no non-coherent piece retired ahead of an older piece of its burst");
    $display("TEST PASSED %s", test_name);
    $display("placed %0d, committed %0d, dropped %0d, non-coherent retires %0d, cycles %0d",
             model.alloc_count, model.commit_count, model.drop_count, model.nc_retire_count,
             cycle_count);
    $display("bursts complete %0d, with an error %0d, pieces ahead of their burst %0d",
             model.burst_count, model.burst_err_count, model.early_nc_count);
    $display("cycles with every B entry of a port reserved %0d", stimulus.bq_full_cycles);
    $display("cycles with no free entry %0d, with two retires %0d, with RACK held %0d",
             full_cycles, dual_retire_cycles, rack_hold_cycles);
    $finish;
  end

endmodule
