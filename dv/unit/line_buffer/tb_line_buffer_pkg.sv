// Stimulus, neighbour models and reference model of the line buffer unit testbench.
package tb_line_buffer_pkg;
  import hb_pkg::*;

  // The bench keeps all its classes in one package file, and class members
  // are reached through handles, which the lint does not follow.
  /* verilator lint_off DECLFILENAME */
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */

  typedef bit [LINE_ADDR_W-1:0] laddr_t;
  typedef bit [LINE_BYTES*8-1:0] line_data_t;
  typedef bit [LINE_BYTES-1:0] line_strb_t;

  localparam int unsigned WATCHDOG_CYCLES = 60000;
  localparam int unsigned DRAIN_CYCLES = 4000;

  // RANDOM NUMBERS
  class lb_rng;
    local bit [31:0] state;

    function new(int unsigned seed);
      state = seed ^ 32'h2545_f491;
      if (state == 0) state = 32'h1357_9bdf;
      void'(next());
    endfunction

    function bit [31:0] next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int range(int lo, int hi);
      return lo + int'(next() % (hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return int'(next() % 100) < percent;
    endfunction
  endclass

  // ONE DEVICE PIECE
  class lb_piece;
    int         uid;
    int         port;
    bit         coherent;
    laddr_t     addr;
    int         lo;
    int         hi;
    int         window;
    line_strb_t strb;
    line_data_t data;
    int         offer_cycle;
    int         line         = -1;
    int         trk          = -1;
    bit         placed;
    bit         complete;
    bit         retired;
    bit         poisoned;
    bit         committed;
    int         place_cycle  = -1;
    int         retire_cycle = -1;
    int         head_decide  = -1;
    bit         hold_retire;

    function line_strb_t span();
      line_strb_t m = '0;
      for (int b = lo; b <= hi; b++) m[b] = 1'b1;
      return m;
    endfunction

    function bit whole();
      return lo == 0 && hi == LINE_BYTES - 1;
    endfunction
  endclass

  class lb_word;
    lb_piece                  piece;
    int                       word;
    bit      [ACE_STRB_W-1:0] strb;
    bit      [ACE_DATA_W-1:0] data;
    bit                       piece_end;
  endclass

  // REFERENCE VIEW OF ONE LINE INDEX
  typedef enum int {
    R_FREE,
    R_PRE,
    R_REQ,
    R_OWNED,
    R_WRITE,
    R_FAILED,
    R_NC_WAIT,
    R_NC_WRITE,
    R_NC_DONE,
    R_LOST,
    R_SNOOPED
  } ref_state_e;

  class lb_ref_line;
    ref_state_e state            = R_FREE;
    bit         coherent;
    laddr_t     addr;
    int         window;
    lb_piece    live        [$];
    lb_piece    first;
    line_data_t image;
    line_strb_t known;
    bit         dirty;
    bit         own_checked;
    bit         rerequest;
    bit         wb_taken;
    bit         rd_closed;

    function void reset();
      state = R_FREE;
      live.delete();
      first = null;
      image = '0;
      known = '0;
      dirty = 0;
      own_checked = 0;
      rerequest = 0;
      wb_taken = 0;
      rd_closed = 0;
    endfunction

    function line_strb_t live_span();
      line_strb_t m = '0;
      foreach (live[i]) m |= live[i].span();
      return m;
    endfunction
  endclass

  // ACE ENGINE JOBS
  class lb_fill_job;
    int     line;
    laddr_t addr;
    int     due;
    bit     make_unique;
    bit     err;
    bit     pass_dirty;
    int     beat;
  endclass

  class lb_wr_job;
    wr_req_t                    req;
    int                         issued;
    int                         received;
    bit      [LINE_BYTES*8-1:0] data;
    bit                         err;
    int                         due;
  endclass

  typedef struct {
    err_code_e code;
    laddr_t    addr;
  } exp_err_t;

  // ENVIRONMENT
  class lb_env;
    virtual tb_lb_if                   vif;
    string                             name;
    lb_rng                             rng;
    int                                cycle;
    bit                                failed;

    // knobs
    int                                piece_pct                           = 80;
    int                                word_pct                            = 80;
    int                                retire_pct                          = 70;
    int                                free_pct                            = 95;
    int                                own_ready_pct                       = 80;
    int                                wr_ready_pct                        = 80;
    int                                rd_pct                              = 80;
    int                                hold_pct                            = 20;
    int                                fill_lat_max                        = 12;
    int                                fill_err_pct                        = 0;
    int                                wns_err_pct                         = 0;
    int                                pass_dirty_pct                      = 20;
    laddr_t                            fill_err_addr      [        $];
    laddr_t                            wr_err_addr        [        $];
    evict_cfg_t                        cfg;
    bit              [NUM_WINDOWS-1:0] close_windows;
    int                                close_cycle                         = -1;
    int                                window_close_cycle                  = -1;
    bit              [NUM_WINDOWS-1:0] close_windows_late;
    lb_rng                             drain_rng;
    int                                drain_flip_pct                      = 0;
    bit                                drain;
    lb_piece                           rd_close_after;
    bit                                rd_close_over;
    bit              [  NUM_LINES-1:0] rd_close;

    // stimulus and ingress stand-in
    lb_piece                           todo               [NUM_PORTS] [$];
    lb_word                            words              [NUM_PORTS] [$];
    bit                                piece_offered      [NUM_PORTS];
    bit                                word_offered       [NUM_PORTS];
    int                                stall              [NUM_PORTS];
    lb_piece                           all_pieces         [        $];
    int                                uid;

    // tracker stand-in
    lb_piece                           trk                [  NUM_TRK];
    lb_piece                           order              [NUM_PORTS] [$];
    bit              [  NUM_LINES-1:0] head_vec;
    bit                                free_valid;
    int                                free_idx;
    lb_piece                           decide_watch       [        $];
    bit              [  NUM_PORTS-1:0] retire_valid;
    lb_piece                           retire_piece       [NUM_PORTS];
    bit              [  NUM_LINES-1:0] hold_vec;

    // reference model
    lb_ref_line                        lines              [NUM_LINES];
    exp_err_t                          exp_errs           [        $];
    bit              [  NUM_LINES-1:0] exp_line_err;
    bit              [  NUM_LINES-1:0] exp_owned_set;

    // interconnect and memory model
    line_data_t                        mem                [  laddr_t];
    line_data_t                        exp_mem            [  laddr_t];
    lb_fill_job                        fills              [        $];
    lb_fill_job                        fill_now;
    lb_wr_job                          wjobs              [        $];
    lb_wr_job                          resp_q             [        $];
    lb_wr_job                          rd_job;
    int                                rd_word;
    bit                                rd_pending;
    lb_wr_job                          rd_data_job;
    int                                rd_data_word;
    lb_wr_job                          resp_now;
    bit                                rd_drive;

    // statistics for directed checks
    int                                own_count          [  laddr_t];
    int                                own_op             [  laddr_t];
    int                                wb_count           [  laddr_t];
    int                                evict_count        [  laddr_t];
    int                                wns_count          [  laddr_t];
    int                                wr_cycle           [  laddr_t];
    int                                first_wr_cycle     [  laddr_t];
    int                                line_err_seen;
    int                                err_seen           [        $];
    int                                err_expected;
    int                                err_counted;
    int                                err_dropped;
    int                                writes_total;

    // snoop responder stand-in
    bit                                snoop_test;
    bit                                hold_wr_resp;
    int                                snp_phase                           = -1;
    int                                snp_line;
    bit                                snp_invalidate;
    bit                                snp_with_data;
    bit                                snp_wb_class;
    int                                snp_start_word;
    int                                snp_unlock_phase;
    line_data_t                        snp_image;
    bit                                snp_take;
    bit                                snp_unlock;
    bit                                snp_rd_drive;
    int                                snp_rd_word;
    int                                snp_data_word                       = -1;
    int                                snp_resp_delay;
    bit              [  NUM_LINES-1:0] locked;
    int                                snoops_planned;
    int                                snoops_done;
    int                                take_cycles        [        $];
    int                                unlock_cycles      [        $];
    int                                b_cycle            [  laddr_t];

    function new(virtual tb_lb_if bus, string test_name, int unsigned seed);
      vif = bus;
      name = test_name;
      rng = new(seed);
      drain_rng = new(seed ^ 32'h5a5a_0f0f);
      for (int l = 0; l < NUM_LINES; l++) lines[l] = new();
      cfg.idle_cycles = 16'd32;
      cfg.low_water   = 6'd4;
      close_windows   = '0;
    endfunction

    function void fail(string reason);
      if (!failed) begin
        failed = 1;
        $display("TEST FAILED %s: cycle %0d: %s", name, cycle, reason);
        $fatal(1, "line buffer unit test failed");
      end
    endfunction

    // MEMORY
    function line_data_t initial_line(laddr_t a);
      line_data_t d;
      for (int w = 0; w < 16; w++) d[32*w+:32] = {a[15:0], 8'(w), 8'hA5} ^ (32'(a) * 32'h9e37_79b9);
      return d;
    endfunction

    function void touch(laddr_t a);
      if (!mem.exists(a)) begin
        mem[a] = initial_line(a);
        exp_mem[a] = initial_line(a);
      end
    endfunction

    // STIMULUS
    function lb_piece add_piece(int port, laddr_t a, int lo, int hi, bit coherent, int offer,
                                int strb_mode);
      lb_piece pc = new();
      pc.uid = uid++;
      pc.port = port;
      pc.addr = a;
      pc.lo = lo;
      pc.hi = hi;
      pc.coherent = coherent;
      pc.window = int'(a[WIN_IDX_W-1:0]);
      pc.offer_cycle = offer;
      for (int w = 0; w < 16; w++) pc.data[32*w+:32] = rng.next();
      pc.strb = '0;
      for (int b = lo; b <= hi; b++) begin
        if (strb_mode == 0) pc.strb[b] = 1'b1;
        else if (strb_mode == 1) pc.strb[b] = rng.chance(85);
      end
      touch(a);
      todo[port].push_back(pc);
      all_pieces.push_back(pc);
      return pc;
    endfunction

    function void queue_words(lb_piece pc);
      int first_word = pc.lo / ACE_STRB_W;
      int last_word = pc.hi / ACE_STRB_W;
      for (int w = first_word; w <= last_word; w++) begin
        lb_word wd = new();
        wd.piece = pc;
        wd.word = w;
        wd.strb = pc.strb[ACE_STRB_W*w+:ACE_STRB_W];
        wd.data = pc.data[ACE_DATA_W*w+:ACE_DATA_W];
        wd.piece_end = (w == last_word);
        words[pc.port].push_back(wd);
      end
    endfunction

    // TEST SETUP
    function void setup();
      laddr_t base = laddr_t'(32'h0004_0000 >> LINE_OFS_W);
      case (name)
        "merge_two_ports": begin
          cfg.idle_cycles = 0;
          cfg.low_water   = 0;
          void'(add_piece(0, base, 0, 31, 1, 5, 0));
          void'(add_piece(1, base, 32, 63, 1, 5, 0));
        end
        "overlap_wait": begin
          cfg.idle_cycles = 0;
          cfg.low_water   = 0;
          void'(add_piece(0, base, 0, 31, 1, 5, 0));
          void'(add_piece(1, base, 16, 47, 1, 5, 0));
        end
        "write_combine": begin
          cfg.idle_cycles = 0;
          cfg.low_water   = 0;
          void'(add_piece(0, base, 0, 15, 1, 5, 0));
          void'(add_piece(0, base, 16, 63, 1, 120, 0));
        end
        "full_line_wb": begin
          cfg.idle_cycles = 0;
          cfg.low_water   = 0;
          void'(add_piece(0, base, 0, 63, 1, 5, 0));
          void'(add_piece(1, base + 1, 0, 63, 1, 5, 1));
        end
        "idle_evict": begin
          pass_dirty_pct  = 0;
          cfg.idle_cycles = 30;
          cfg.low_water   = 0;
          void'(add_piece(0, base, 0, 7, 1, 5, 0));
          void'(add_piece(1, base + 1, 8, 15, 1, 5, 2));
        end
        "low_water": begin
          cfg.idle_cycles = 0;
          cfg.low_water   = 30;
          for (int i = 0; i < 6; i++)
          void'(add_piece(i % 2, base + laddr_t'(i), 4 * i, 4 * i + 9, 1, 5, 0));
        end
        "window_close": begin
          cfg.idle_cycles = 0;
          cfg.low_water   = 0;
          void'(add_piece(0, base + 3, 0, 9, 1, 5, 0));
          void'(add_piece(1, base + 5, 0, 9, 1, 5, 0));
          close_cycle = 150;
          window_close_cycle = 150;
          close_windows_late = NUM_WINDOWS'(1) << 3;
        end
        "hold_back", "hold_back_read_close", "hold_back_drain": begin
          cfg.idle_cycles = 0;
          cfg.low_water   = 0;
          void'(add_piece(0, base, 0, 63, 1, 5, 0));
          void'(add_piece(0, base, 8, 23, 1, 6, 0));
          if (name == "hold_back_read_close") rd_close_after = all_pieces[0];
          // The drain closes the line's window before the line is owned
          if (name == "hold_back_drain") begin
            close_cycle = 0;
            close_windows_late = NUM_WINDOWS'(1) << all_pieces[0].window;
          end
        end
        "own_error": begin
          fill_err_addr.push_back(base);
          own_ready_pct = 100;
          void'(add_piece(0, base, 0, 15, 1, 5, 0));
          void'(add_piece(0, base + 1, 0, 15, 1, 5, 0));
        end
        "nc_then_coherent": begin
          void'(add_piece(0, base, 0, 15, 0, 5, 0));
          void'(add_piece(1, base, 16, 31, 1, 6, 0));
        end
        "wb_error": begin
          cfg.idle_cycles = 0;
          cfg.low_water   = 0;
          wr_err_addr.push_back(base);
          void'(add_piece(0, base, 0, 63, 1, 5, 0));
        end
        "nc_error": begin
          wr_err_addr.push_back(base);
          void'(add_piece(0, base, 0, 15, 0, 5, 0));
          void'(add_piece(1, base + 1, 0, 15, 0, 5, 0));
        end
        "steal_owned_clean": begin
          cfg.idle_cycles = 0;
          cfg.low_water   = 0;
          snoops_planned  = 1;
          void'(add_piece(0, base, 0, 15, 1, 5, 0));
        end
        "steal_with_pending": begin
          lb_piece pc;
          cfg.idle_cycles = 0;
          cfg.low_water   = 0;
          snoops_planned  = 2;
          void'(add_piece(0, base, 0, 15, 1, 5, 0));
          pc = add_piece(0, base, 32, 47, 1, 5, 1);
          pc.hold_retire = 1;
          void'(add_piece(1, base + 1, 0, 7, 1, 5, 0));
          pc = add_piece(1, base + 1, 0, 63, 1, 5, 0);
          pc.hold_retire = 1;
        end
        "steal_cancels_writeback": begin
          cfg.idle_cycles = 0;
          cfg.low_water   = 0;
          wr_ready_pct    = 0;
          snoops_planned  = 2;
          void'(add_piece(0, base, 0, 63, 1, 5, 0));
          void'(add_piece(1, base + 1, 0, 63, 1, 5, 0));
        end
        "snoop_wb_issued": begin
          cfg.idle_cycles = 0;
          cfg.low_water   = 0;
          hold_wr_resp    = 1;
          snoops_planned  = 2;
          void'(add_piece(0, base, 0, 63, 1, 5, 0));
          void'(add_piece(1, base + 1, 0, 63, 1, 150, 0));
        end
        "snoop_keep": begin
          lb_piece pc;
          cfg.idle_cycles = 0;
          cfg.low_water   = 0;
          snoops_planned  = 1;
          void'(add_piece(0, base, 0, 15, 1, 5, 0));
          pc = add_piece(0, base, 16, 31, 1, 5, 0);
          pc.hold_retire = 1;
        end
        "random", "random_errors", "error_burst": begin
          int pool = rng.range(6, 40);
          cfg.idle_cycles = 16'(rng.range(0, 3) == 0 ? 0 : rng.range(2, 60));
          cfg.low_water = 6'(rng.range(2, 8));
          drain_flip_pct = drain_rng.range(0, 4);
          own_ready_pct = rng.range(30, 100);
          wr_ready_pct = rng.range(30, 100);
          rd_pct = rng.range(40, 100);
          word_pct = rng.range(40, 100);
          piece_pct = rng.range(40, 100);
          retire_pct = rng.range(30, 100);
          free_pct = rng.range(60, 100);
          fill_lat_max = rng.range(3, 40);
          if (name == "random_errors") begin
            fill_err_pct = 4;
            wns_err_pct  = 4;
          end
          if (name == "error_burst") begin
            fill_err_pct = 40;
            wns_err_pct  = 40;
          end
          for (int p = 0; p < NUM_PORTS; p++) begin
            for (int i = 0; i < 150; i++) begin
              int lo;
              int hi;
              laddr_t a = base + laddr_t'(rng.range(0, pool - 1));
              if (rng.chance(30)) begin
                lo = 0;
                hi = 63;
              end else begin
                lo = rng.range(0, 63);
                hi = rng.range(lo, 63);
              end
              void'(add_piece(p, a, lo, hi, rng.chance(85), 0, rng.chance(70) ? 0 : 1));
            end
          end
        end
        default: fail($sformatf("unknown test %s", name));
      endcase
      snoop_test = snoops_planned != 0;
    endfunction

    // DRIVE ONE CYCLE
    function void drive();
      // pieces
      for (int p = 0; p < NUM_PORTS; p++) begin
        piece_t pt = '0;
        bit     valid = 0;
        if (todo[p].size() != 0 && todo[p][0].offer_cycle <= cycle
            && (piece_offered[p] || rng.chance(
                piece_pct
            ))) begin
          lb_piece pc = todo[p][0];
          valid = 1;
          piece_offered[p] = 1;
          pt.id = 4'(pc.uid);
          pt.strict = 1'b1;
          pt.coherent = pc.coherent;
          pt.window = WIN_IDX_W'(pc.window);
          pt.line_addr = pc.addr;
          pt.byte_lo = LINE_OFS_W'(pc.lo);
          pt.byte_hi = LINE_OFS_W'(pc.hi);
          pt.last = 1'b1;
        end
        vif.ing_lb_piece_valid_q[p] = valid;
        vif.ing_lb_piece_q[p] = pt;
      end

      // words
      for (int p = 0; p < NUM_PORTS; p++) begin
        dev_word_t wt = '0;
        bit        valid = 0;
        if (words[p].size() != 0 && (word_offered[p] || rng.chance(word_pct))) begin
          lb_word wd = words[p][0];
          valid = 1;
          word_offered[p] = 1;
          wt.trk = TRK_IDX_W'(wd.piece.trk);
          wt.line = LINE_IDX_W'(wd.piece.line);
          wt.line_onehot = NUM_LINES'(1) << wd.piece.line;
          wt.word = WORD_IDX_W'(wd.word);
          wt.word_onehot = WORDS_PER_LINE'(1) << wd.word;
          wt.strb = wd.strb;
          wt.data = wd.data;
          wt.piece_end = wd.piece_end;
        end
        vif.ing_lb_word_valid_q[p] = valid;
        vif.ing_lb_word_q[p] = wt;
      end

      // tracker status
      begin
        bit [NUM_LINES-1:0] ready = '0;
        bit [NUM_LINES-1:0] done = '1;
        head_vec = '0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (order[p].size() != 0 && !order[p][0].poisoned) begin
            head_vec[order[p][0].line] = 1'b1;
            if (order[p][0].complete) ready[order[p][0].line] = 1'b1;
          end
          foreach (order[p][i]) if (!order[p][i].complete) done[order[p][i].line] = 1'b0;
        end
        foreach (decide_watch[i]) begin
          if (decide_watch[i].head_decide < 0)
            decide_watch[i].head_decide = int'(head_vec[decide_watch[i].line]);
        end
        decide_watch.delete();
        for (int l = 0; l < NUM_LINES; l++) hold_vec[l] = rng.chance(hold_pct);
        vif.trk_lb_line_head_s0 = head_vec;
        vif.trk_lb_line_ready_s0 = ready;
        vif.trk_lb_line_data_done_s0 = done;
        vif.trk_lb_rack_hold_s0 = hold_vec;
      end

      // tracker free entry
      free_valid = 0;
      free_idx   = 0;
      for (int t = NUM_TRK - 1; t >= 0; t--) begin
        if (trk[t] == null) begin
          free_valid = 1;
          free_idx   = t;
        end
      end
      if (!rng.chance(free_pct)) free_valid = 0;
      vif.trk_lb_free_valid_q = free_valid;
      vif.trk_lb_free_idx_q   = TRK_IDX_W'(free_idx);

      // retires
      for (int p = 0; p < NUM_PORTS; p++) begin
        retire_t rt = '0;
        retire_valid[p] = 0;
        retire_piece[p] = null;
        if (order[p].size() != 0) begin
          lb_piece pc = order[p][0];
          if (!pc.hold_retire && pc.complete && (pc.poisoned || vif.lb_trk_commit_ok_q[pc.line]) && rng.chance(
                  retire_pct
              )) begin
            retire_valid[p] = 1;
            retire_piece[p] = pc;
            rt.trk = TRK_IDX_W'(pc.trk);
            rt.line = LINE_IDX_W'(pc.line);
            rt.byte_lo = LINE_OFS_W'(pc.lo);
            rt.byte_hi = LINE_OFS_W'(pc.hi);
            rt.drop = pc.poisoned;
          end
        end
        vif.trk_lb_retire_valid_s0[p] = retire_valid[p];
        vif.trk_lb_retire_s0[p] = rt;
      end

      // interconnect
      vif.ace_lb_own_ready_s0 = rng.chance(own_ready_pct);
      vif.ace_lb_wr_ready_s0 = rng.chance(wr_ready_pct);

      fill_now = null;
      begin
        fill_t ft = '0;
        if (fills.size() != 0 && fills[0].due <= cycle) begin
          lb_fill_job fj = fills[0];
          fill_now = fj;
          touch(fj.addr);
          ft.line = LINE_IDX_W'(fj.line);
          ft.line_onehot = NUM_LINES'(1) << fj.line;
          ft.word = WORD_IDX_W'(fj.beat);
          ft.has_data = !fj.make_unique;
          ft.data = fj.make_unique ? '0 : mem[fj.addr][ACE_DATA_W*fj.beat+:ACE_DATA_W];
          ft.last = fj.make_unique || fj.beat == WORDS_PER_LINE - 1;
          ft.err_onehot = (ft.last && fj.err) ? ft.line_onehot : '0;
          ft.pass_dirty = ft.last && fj.pass_dirty;
        end
        vif.ace_lb_fill_valid_q = (fill_now != null);
        vif.ace_lb_fill_q = ft;
      end

      resp_now = null;
      begin
        wr_resp_t rt = '0;
        if (resp_q.size() != 0 && resp_q[0].due <= cycle) begin
          resp_now = resp_q[0];
          rt.line_onehot = NUM_LINES'(1) << resp_now.req.line;
          rt.err_onehot = resp_now.err ? rt.line_onehot : '0;
        end
        vif.ace_lb_wr_resp_valid_q = (resp_now != null);
        vif.ace_lb_wr_resp_q = rt;
      end

      rd_drive = 0;
      begin
        ram_rd_t rr = '0;
        if (wjobs.size() != 0 && rng.chance(rd_pct)) begin
          rd_drive = 1;
          rr.line = wjobs[0].req.line;
          rr.line_onehot = NUM_LINES'(1) << wjobs[0].req.line;
          rr.word = WORD_IDX_W'(wjobs[0].issued);
          rr.pending = (wjobs[0].req.op == WR_WRITE_NO_SNOOP);
        end
        vif.ace_lb_ram_rd_valid_s0 = rd_drive;
        vif.ace_lb_ram_rd_s0 = rr;
      end

      // registers
      if (close_cycle >= 0 && cycle >= close_cycle) close_windows = close_windows_late;
      vif.reg_lb_close_windows_q = close_windows;
      vif.reg_lb_evict_cfg_q = cfg;
      if (drain_rng.chance(drain_flip_pct)) drain = !drain;
      vif.reg_all_drain_q = drain;

      // read path stand-in: a read of the line waits from its ownership until its release
      rd_close = '0;
      if (rd_close_after != null && rd_close_after.placed && !rd_close_over
          && lines[rd_close_after.line].state != R_PRE && lines[rd_close_after.line].state != R_REQ)
      begin
        if (lines[rd_close_after.line].state == R_FREE) rd_close_over = 1;
        else rd_close[rd_close_after.line] = 1'b1;
      end
      vif.rdp_lb_line_close_s0 = rd_close;

      drive_snoop();
    endfunction

    // SNOOP RESPONDER STAND-IN
    // The handshake is cycle 0. Data reads take cycles 2 to 5 in wrap order, and the unlock
    // comes after the CR handshake (cycle 2 at the earliest) and the fourth read.
    function void drive_snoop();
      snp_take     = 0;
      snp_unlock   = 0;
      snp_rd_drive = 0;
      if (snp_phase >= 0) snp_phase++;
      if (snp_with_data && snp_phase >= 2 && snp_phase <= 5) begin
        snp_rd_drive = 1;
        snp_rd_word  = (snp_start_word + snp_phase - 2) % WORDS_PER_LINE;
      end
      if (snp_phase > 0 && snp_phase == snp_unlock_phase) snp_unlock = 1;
      if (snp_phase < 0 && snoops_done < snoops_planned) plan_snoop();

      vif.snp_lb_take_valid_s1 = snp_take;
      vif.snp_lb_take_s1.line_onehot = NUM_LINES'(1) << snp_line;
      vif.snp_lb_take_s1.invalidate = snp_take && snp_invalidate;
      vif.snp_lb_unlock_s0 = snp_unlock;
      vif.snp_lb_ram_rd_valid_s0 = snp_rd_drive;
      vif.snp_lb_ram_rd_s0.line = LINE_IDX_W'(snp_line);
      vif.snp_lb_ram_rd_s0.line_onehot = NUM_LINES'(1) << snp_line;
      vif.snp_lb_ram_rd_s0.word = WORD_IDX_W'(snp_rd_word);
      vif.snp_lb_ram_rd_s0.pending = 1'b0;
    endfunction

    function int line_of(laddr_t a);
      foreach (lines[l]) if (lines[l].state != R_FREE && lines[l].addr == a) return l;
      return -1;
    endfunction

    function void start_snoop(int l, bit invalidate, bit with_data, bit wb_class);
      snp_take = 1;
      snp_phase = 0;
      snp_line = l;
      snp_invalidate = invalidate;
      snp_with_data = with_data;
      snp_wb_class = wb_class;
      snp_start_word = int'(rng.next() % WORDS_PER_LINE);
      snp_unlock_phase = (with_data ? 5 : 2) + rng.range(0, 2);
      // the engine must not take a request in the handshake cycle of an owned-class hit
      if (!wb_class && vif.lb_ace_wr_valid_s0 && int'(vif.lb_ace_wr_q.line) == l)
        vif.ace_lb_wr_ready_s0 = 1'b0;
    endfunction

    function lb_wr_job resp_job_of(int l);
      foreach (resp_q[i]) if (int'(resp_q[i].req.line) == l) return resp_q[i];
      return null;
    endfunction

    function void plan_snoop();
      laddr_t  base = laddr_t'(32'h0004_0000 >> LINE_OFS_W);
      lb_piece p0 = all_pieces[0];
      lb_piece p1 = all_pieces[1];
      int      la = line_of(base);
      int      lb = line_of(base + 1);
      case (name)
        "steal_owned_clean": begin
          if (p0.committed && cycle >= p0.retire_cycle + 3 && la >= 0 && lines[la].state == R_OWNED)
            start_snoop(la, 1, 1, 0);
        end
        "steal_with_pending": begin
          lb_piece p2 = all_pieces[2];
          lb_piece p3 = all_pieces[3];
          if (snoops_done == 0 && p0.committed && p1.complete && lines[p1.line].state == R_OWNED)
            start_snoop(p1.line, 1, 1, 0);
          if (snoops_done == 1 && p2.committed && p3.complete && lines[p3.line].state == R_OWNED)
            start_snoop(p3.line, 1, 1, 0);
        end
        "steal_cancels_writeback": begin
          // first the request that waits behind the output register, then the one in it
          if (snoops_done == 0 && p0.committed && p1.committed && vif.lb_ace_wr_valid_s0
              && cycle >= p0.retire_cycle + 3 && cycle >= p1.retire_cycle + 3) begin
            int queued = int'(vif.lb_ace_wr_q.line) == p0.line ? p1.line : p0.line;
            start_snoop(queued, 1, 1, 0);
          end
          if (snoops_done == 1) begin
            int other = lines[p0.line].state == R_OWNED ? p0.line : p1.line;
            if (lines[other].state == R_OWNED) start_snoop(other, 1, 0, 0);
          end
        end
        "snoop_wb_issued": begin
          // B after the unlock on the first line, B under the CD reads on the second
          if (snoops_done == 0 && la >= 0 && lines[la].wb_taken && resp_job_of(la) != null) begin
            start_snoop(la, 0, 1, 1);
            snp_resp_delay = 12;
          end
          if (snoops_done == 1 && lb >= 0 && lines[lb].wb_taken && resp_job_of(lb) != null) begin
            start_snoop(lb, 0, 1, 1);
            snp_resp_delay = 3;
          end
        end
        "snoop_keep": begin
          if (p0.committed && p1.complete && lines[p1.line].state == R_OWNED)
            start_snoop(p1.line, 0, 1, 0);
        end
        default: fail("snoop planned in a test without a snoop script");
      endcase
    endfunction

    function void apply_take();
      lb_ref_line rl = lines[snp_line];
      lb_wr_job   wj;
      if (snp_wb_class) begin
        if (rl.state != R_WRITE || !rl.wb_taken)
          fail("WriteBack-class snoop to a line not writing back");
        if (!vif.lb_snp_line_wb_issued_s0[snp_line] || vif.lb_snp_line_owned_s0[snp_line])
          fail($sformatf("line %0d not reported as WriteBack issued at the snoop", snp_line));
        wj = resp_job_of(snp_line);
        wj.due = cycle + snp_resp_delay;
      end else begin
        if (rl.state != R_OWNED) fail("owned-class snoop to a line not owned");
        if (!vif.lb_snp_line_owned_s0[snp_line] || vif.lb_snp_line_wb_issued_s0[snp_line])
          fail($sformatf("line %0d not reported as owned at the snoop", snp_line));
      end
      if (vif.lb_snp_line_dirty_s0[snp_line] != rl.dirty)
        fail($sformatf(
             "dirty of line %0d is %0b at the snoop, expected %0b",
             snp_line,
             vif.lb_snp_line_dirty_s0[snp_line],
             rl.dirty
             ));
      if (rl.known != '1) fail("snooped line has bytes the reference does not know");
      snp_image = rl.image;
      locked[snp_line] = 1'b1;
      take_cycles.push_back(cycle);
      foreach (rl.live[i]) rl.live[i].hold_retire = 0;

      if (snp_invalidate) begin
        // the snooper takes the committed image, and the CPU then writes part of it
        if (snp_with_data) begin
          line_data_t cpu_line = rl.image;
          cpu_line[127:0] = ~cpu_line[127:0];
          mem[rl.addr] = cpu_line;
          exp_mem[rl.addr] = cpu_line;
        end else begin
          exp_mem[rl.addr] = mem[rl.addr];
        end
        if (rl.live.size() != 0) begin
          rl.state = R_LOST;
          rl.dirty = 0;
          rl.known = '0;
        end else begin
          rl.state = R_SNOOPED;
        end
      end
    endfunction

    function void apply_unlock();
      lb_ref_line rl = lines[snp_line];
      locked[snp_line] = 1'b0;
      unlock_cycles.push_back(cycle);
      snp_phase = -1;
      snoops_done++;
      if (rl.state == R_LOST) begin
        if (rl.live.size() == 0) begin
          rl.reset();
        end else begin
          rl.state = R_PRE;
          rl.rerequest = 1;
          rl.own_checked = 0;
        end
      end else if (rl.state == R_SNOOPED) begin
        rl.reset();
      end
      if (name == "steal_cancels_writeback" && snoops_done == snoops_planned) wr_ready_pct = 100;
    endfunction

    // Per-cycle snoop-side status against the reference state at the start of the cycle.
    function void check_snoop_status();
      bit wr_take = vif.lb_ace_wr_valid_s0 && vif.ace_lb_wr_ready_s0;
      for (int l = 0; l < NUM_LINES; l++) begin
        lb_ref_line rl = lines[l];
        bit taken_now = wr_take && int'(vif.lb_ace_wr_q.line) == l;
        bit b_now = resp_now != null && int'(resp_now.req.line) == l;
        bit exp_owned = rl.state == R_OWNED && !taken_now;
        bit exp_wb = (rl.state == R_WRITE && rl.wb_taken && !b_now)
            || (rl.state == R_OWNED && taken_now && vif.lb_ace_wr_q.op == WR_WRITE_BACK);
        if (vif.lb_snp_line_owned_s0[l] != exp_owned)
          fail($sformatf(
               "snoop owned bit of line %0d is %0b in state %s",
               l,
               vif.lb_snp_line_owned_s0[l],
               rl.state.name()
               ));
        if (vif.lb_snp_line_wb_issued_s0[l] != exp_wb)
          fail($sformatf(
               "WriteBack-issued bit of line %0d is %0b in state %s",
               l,
               vif.lb_snp_line_wb_issued_s0[l],
               rl.state.name()
               ));
        if (vif.lb_rdp_line_held_s0[l] != (rl.state != R_FREE))
          fail($sformatf(
               "line %0d held %0b in state %s", l, vif.lb_rdp_line_held_s0[l], rl.state.name()));
      end
      if (vif.lb_ace_wr_valid_s0 && lines[vif.lb_ace_wr_q.line].state inside {R_LOST, R_SNOOPED})
        fail($sformatf(
             "write request of line %0d still offered after the snoop took it", vif.lb_ace_wr_q.line
             ));

      // CD reads
      if (snp_data_word >= 0) begin
        if (!vif.lb_snp_ram_data_valid_s1) fail("snoop read data missing");
        else if (vif.lb_snp_ram_data_s1 != snp_image[ACE_DATA_W*snp_data_word+:ACE_DATA_W])
          fail($sformatf(
               "snoop data word %0d of line %0d differ from the committed image",
               snp_data_word,
               snp_line
               ));
      end else if (vif.lb_snp_ram_data_valid_s1) begin
        fail("snoop read data without a request");
      end
      snp_data_word = -1;
      if (snp_rd_drive) begin
        if (!vif.lb_snp_ram_rd_ready_s0) fail("snoop read refused");
        if (rd_drive && vif.lb_ace_ram_rd_ready_s0) fail("engine read taken beside a snoop read");
        snp_data_word = snp_rd_word;
      end
    endfunction

    // CHECKS AND MODEL UPDATE AFTER THE OUTPUTS SETTLE
    function bit held_at(laddr_t a, bit coherent_kind);
      foreach (lines[l]) begin
        if (lines[l].state != R_FREE && lines[l].addr == a && lines[l].coherent == coherent_kind)
          return 1;
      end
      return 0;
    endfunction

    function void expect_err(err_code_e code, laddr_t a);
      exp_err_t e;
      e.code = code;
      e.addr = a;
      exp_errs.push_back(e);
      err_expected++;
    endfunction

    function void observe();
      bit [NUM_PORTS-1:0] placed = vif.lb_ing_piece_ready_s0;
      int place_port = -1;

      // RAM read data from last cycle
      if (rd_data_job != null) begin
        if (!vif.lb_ace_ram_data_valid_s1) fail("RAM read data missing");
        rd_data_job.data[ACE_DATA_W*rd_data_word+:ACE_DATA_W] = vif.lb_ace_ram_data_s1;
        rd_data_job.received++;
        if (rd_data_job.received == WORDS_PER_LINE) finish_write_data(rd_data_job);
        rd_data_job = null;
      end else if (vif.lb_ace_ram_data_valid_s1) begin
        fail("RAM read data without a request");
      end

      // status checks against the state at the start of the cycle
      for (int l = 0; l < NUM_LINES; l++) begin
        bit exp_rack = (lines[l].state == R_OWNED || lines[l].state == R_WRITE) && !hold_vec[l];
        bit exp_ok = (lines[l].state == R_OWNED || lines[l].state == R_NC_DONE);
        if (vif.lb_ace_rack_ok_s0[l] != exp_rack)
          fail($sformatf("rack_ok of line %0d is %0b", l, vif.lb_ace_rack_ok_s0[l]));
        if (vif.lb_trk_commit_ok_q[l] && (!exp_ok || locked[l]))
          fail($sformatf("commit_ok on line %0d in state %s", l, lines[l].state.name()));
        if (lines[l].state == R_OWNED && !locked[l] && lines[l].live.size() != 0
            && !vif.lb_trk_commit_ok_q[l]) begin
          // CLOSING still commits, so an owned line with pieces always allows commit
          fail($sformatf("owned line %0d refuses commit", l));
        end
      end
      if (vif.lb_trk_line_err_q != exp_line_err)
        fail($sformatf("line_err %h, expected %h", vif.lb_trk_line_err_q, exp_line_err));
      if (vif.lb_trk_owned_set_q != exp_owned_set)
        fail($sformatf("owned_set %h, expected %h", vif.lb_trk_owned_set_q, exp_owned_set));
      exp_line_err  = '0;
      exp_owned_set = '0;
      if (snoop_test) check_snoop_status();

      // error log
      // Every event is counted. Only one record a cycle is kept.
      err_counted += int'(vif.lb_reg_err_count_q);
      if (vif.lb_reg_err_q.valid != (vif.lb_reg_err_count_q != 0))
        fail($sformatf(
             "error record valid %0b with count %0d", vif.lb_reg_err_q.valid, vif.lb_reg_err_count_q
             ));
      if (vif.lb_reg_err_count_q > 1) err_dropped += int'(vif.lb_reg_err_count_q) - 1;
      if (vif.lb_reg_err_q.valid) begin
        bit found = 0;
        err_seen.push_back(int'(vif.lb_reg_err_q.code));
        foreach (exp_errs[i]) begin
          if (!found && exp_errs[i].code == vif.lb_reg_err_q.code
              && exp_errs[i].addr == vif.lb_reg_err_q.addr[ADDR_W-1:LINE_OFS_W]) begin
            found = 1;
            exp_errs.delete(i);
          end
        end
        if (!found)
          fail(
              $sformatf(
              "unexpected error event %s at %h", vif.lb_reg_err_q.code.name(), vif.lb_reg_err_q.addr
              ));
      end

      // placement decision
      if (placed != '0) begin
        if ($countones(placed) != 1) fail("two pieces placed in one cycle");
        place_port = placed[0] ? 0 : 1;
        check_placement(place_port);
      end
      check_waits(place_port);

      // ownership request visible
      if (vif.lb_ace_own_valid_q) check_own();

      // retires
      for (int p = 0; p < NUM_PORTS; p++) if (retire_valid[p]) apply_retire(retire_piece[p]);

      // words
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (vif.ing_lb_word_valid_q[p] && vif.lb_ing_word_ready_s0[p]) begin
          lb_word wd = words[p].pop_front();
          word_offered[p] = 0;
          if (wd.piece_end) wd.piece.complete = 1;
        end
      end

      // placement update
      if (place_port >= 0) apply_placement(place_port);
      for (int l = 0; l < NUM_LINES; l++) if (rd_close[l]) lines[l].rd_closed = 1;

      // snoop take after the commits and the placement of this cycle
      if (snp_take) apply_take();
      if (snp_unlock) apply_unlock();

      // lines that give up at this edge
      for (int l = 0; l < NUM_LINES; l++) begin
        if (lines[l].live.size() == 0 && (lines[l].state == R_PRE || lines[l].state == R_FAILED
            || lines[l].state == R_NC_WAIT || lines[l].state == R_NC_DONE)) begin
          lines[l].reset();
        end
      end

      // fill beat
      if (fill_now != null) apply_fill();

      // write request
      if (vif.lb_ace_wr_valid_s0 && vif.ace_lb_wr_ready_s0) accept_write();

      // RAM read request
      if (rd_drive && vif.lb_ace_ram_rd_ready_s0) begin
        rd_data_job  = wjobs[0];
        rd_data_word = wjobs[0].issued;
        wjobs[0].issued++;
        if (wjobs[0].issued == WORDS_PER_LINE) void'(wjobs.pop_front());
      end

      // write response
      if (resp_now != null) apply_write_resp();

      // line errors poison the tracker stand-in for the next cycle
      for (int l = 0; l < NUM_LINES; l++) begin
        if (vif.lb_trk_line_err_q[l]) begin
          line_err_seen++;
          for (int p = 0; p < NUM_PORTS; p++)
          foreach (order[p][i]) if (order[p][i].line == l) order[p][i].poisoned = 1;
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit poison = 0;
        foreach (order[p][i]) begin
          poison |= order[p][i].poisoned;
          if (poison) order[p][i].poisoned = 1;
        end
      end
    endfunction

    function void check_placement(int p);
      lb_piece pc = todo[p][0];
      int l = int'(vif.lb_ing_place_s0.line);
      lb_ref_line rl = lines[l];
      if (!vif.ing_lb_piece_valid_q[p]) fail("placed a piece that was not offered");
      if (!free_valid) fail("placed without a free tracker entry");
      if (int'(vif.lb_ing_place_s0.trk) != free_idx)
        fail("placement did not use the offered tracker entry");
      if (!vif.lb_trk_alloc_valid_s0 || int'(vif.lb_trk_alloc_s0.port) != p
          || int'(vif.lb_trk_alloc_s0.trk) != free_idx || int'(vif.lb_trk_alloc_s0.line) != l
          || vif.lb_trk_alloc_s0.piece != vif.ing_lb_piece_q[p]) begin
        fail("tracker allocation does not match the placement");
      end
      if (rl.state == R_FREE) begin
        if (pc.coherent && (held_at(pc.addr, 1) || held_at(pc.addr, 0)))
          fail($sformatf("coherent piece %0d took a new line while its address is held", pc.uid));
        if (!pc.coherent && held_at(pc.addr, 1))
          fail($sformatf(
               "non-coherent piece %0d took a line while a coherent line holds its address", pc.uid
               ));
      end else begin
        if (!pc.coherent || !rl.coherent)
          fail($sformatf("piece %0d merged into line %0d of the wrong kind", pc.uid, l));
        if (rl.addr != pc.addr)
          fail($sformatf("piece %0d merged into line %0d of another address", pc.uid, l));
        if (!(rl.state inside {R_PRE, R_REQ, R_OWNED}))
          fail($sformatf("piece %0d merged into line %0d in state %s", pc.uid, l, rl.state.name()));
        if ((rl.live_span() & pc.span()) != '0)
          fail($sformatf("piece %0d overlaps uncommitted bytes of line %0d", pc.uid, l));
        if (held_at(pc.addr, 0))
          fail($sformatf("piece %0d merged while a non-coherent line holds its address", pc.uid));
        if (rl.rd_closed)
          fail($sformatf("piece %0d merged into line %0d that a read closed", pc.uid, l));
      end
    endfunction

    // A piece that has no line at its address, with a line and an entry free,
    // must not wait more than a few cycles.
    function void check_waits(int place_port);
      for (int p = 0; p < NUM_PORTS; p++) begin
        bit must = 0;
        if (vif.ing_lb_piece_valid_q[p] && p != place_port && place_port < 0 && free_valid) begin
          lb_piece pc = todo[p][0];
          bit any_free = 0;
          foreach (lines[l]) if (lines[l].state == R_FREE) any_free = 1;
          must = any_free && !held_at(pc.addr, 1) && !held_at(pc.addr, 0);
        end
        stall[p] = must ? stall[p] + 1 : 0;
        if (stall[p] > 3) fail($sformatf("port %0d piece waits with nothing in its way", p));
      end
    endfunction

    function void check_own();
      int l = int'(vif.lb_ace_own_q.line);
      lb_ref_line rl = lines[l];
      if (!rl.own_checked) begin
        int exp_op;
        rl.own_checked = 1;
        if (rl.state != R_PRE || !rl.coherent)
          fail($sformatf("ownership request for line %0d in state %s", l, rl.state.name()));
        if (vif.lb_ace_own_q.line_addr != rl.addr) fail("ownership request with the wrong address");
        exp_op = (rl.first.whole() && rl.first.head_decide == 1 && rl.first.strb == '1
                  && !rl.first.poisoned && !rl.rerequest) ? 1 : 0;
        if (int'(vif.lb_ace_own_q.op) != exp_op)
          fail($sformatf("line %0d asked %s, expected %0d", l, vif.lb_ace_own_q.op.name(), exp_op));
        rl.state = R_REQ;
      end
      if (vif.ace_lb_own_ready_s0) begin
        lb_fill_job fj = new();
        rl.own_checked = 0;
        fj.line = l;
        fj.addr = rl.addr;
        fj.make_unique = (vif.lb_ace_own_q.op == OWN_MAKE_UNIQUE);
        fj.due = cycle + rng.range(2, fill_lat_max);
        if (fills.size() != 0 && fills[$].due > fj.due) fj.due = fills[$].due;
        fj.err = rng.chance(fill_err_pct);
        foreach (fill_err_addr[i]) if (fill_err_addr[i] == rl.addr) fj.err = 1;
        fj.pass_dirty = !fj.err && !fj.make_unique && rng.chance(pass_dirty_pct);
        fills.push_back(fj);
        own_count[rl.addr] = own_count.exists(rl.addr) ? own_count[rl.addr] + 1 : 1;
        own_op[rl.addr] = int'(vif.lb_ace_own_q.op);
      end
    endfunction

    function void apply_retire(lb_piece pc);
      lb_ref_line rl = lines[pc.line];
      int idx[$] = rl.live.find_first_index(x) with (x == pc);
      if (idx.size() == 0) fail("retire of a piece the line does not hold");
      else rl.live.delete(idx[0]);
      pc.retired = 1;
      pc.retire_cycle = cycle;
      trk[pc.trk] = null;
      void'(order[pc.port].pop_front());
      if (!pc.poisoned) begin
        pc.committed = 1;
        if (pc.coherent) begin
          for (int b = 0; b < LINE_BYTES; b++) begin
            if (pc.strb[b]) begin
              rl.image[8*b+:8] = pc.data[8*b+:8];
              rl.known[b] = 1'b1;
              exp_mem[pc.addr][8*b+:8] = pc.data[8*b+:8];
            end
          end
          if (pc.strb != '0) rl.dirty = 1;
        end
      end
    endfunction

    function void apply_placement(int p);
      lb_piece pc = todo[p].pop_front();
      int l = int'(vif.lb_ing_place_s0.line);
      lb_ref_line rl = lines[l];
      piece_offered[p] = 0;
      pc.placed = 1;
      pc.place_cycle = cycle;
      pc.line = l;
      pc.trk = free_idx;
      if (rl.state == R_FREE) begin
        rl.reset();
        rl.state = pc.coherent ? R_PRE : R_NC_WAIT;
        rl.coherent = pc.coherent;
        rl.addr = pc.addr;
        rl.window = pc.window;
        rl.first = pc;
        if (pc.coherent && pc.whole()) decide_watch.push_back(pc);
      end
      rl.live.push_back(pc);
      if (trk[free_idx] != null) fail("tracker entry reused");
      trk[free_idx] = pc;
      foreach (order[p][i]) if (order[p][i].poisoned) pc.poisoned = 1;
      order[p].push_back(pc);
      queue_words(pc);
    endfunction

    function void apply_fill();
      lb_fill_job fj = fill_now;
      lb_ref_line rl = lines[fj.line];
      if (rl.state != R_REQ) fail("fill for a line that is not requesting");
      if (!fj.make_unique) begin
        rl.image[ACE_DATA_W*fj.beat+:ACE_DATA_W] = mem[fj.addr][ACE_DATA_W*fj.beat+:ACE_DATA_W];
        rl.known[ACE_STRB_W*fj.beat+:ACE_STRB_W] = '1;
      end
      if (fj.make_unique || fj.beat == WORDS_PER_LINE - 1) begin
        void'(fills.pop_front());
        if (fj.err) begin
          rl.state = R_FAILED;
          exp_line_err[fj.line] = 1'b1;
          expect_err(ERR_OWN_RESP, rl.addr);
        end else begin
          rl.state = R_OWNED;
          rl.dirty |= fj.pass_dirty;
          exp_owned_set[fj.line] = 1'b1;
        end
      end else begin
        fj.beat++;
      end
    endfunction

    function void accept_write();
      wr_req_t    rq = vif.lb_ace_wr_q;
      int         l = int'(rq.line);
      lb_ref_line rl = lines[l];
      lb_wr_job   wj = new();
      writes_total++;
      if (rq.line_addr != rl.addr) fail("write request with the wrong address");
      if (rl.coherent) begin
        if (rl.state != R_OWNED || rl.live.size() != 0)
          fail($sformatf(
               "write of line %0d in state %s with %0d live pieces",
               l,
               rl.state.name(),
               rl.live.size()
               ));
        if (rl.dirty && (rq.op != WR_WRITE_BACK || rq.strb != '1))
          fail($sformatf("dirty line %0d sent %s", l, rq.op.name()));
        if (!rl.dirty && rq.op != WR_EVICT)
          fail($sformatf("clean line %0d sent %s", l, rq.op.name()));
        rl.state = R_WRITE;
        rl.wb_taken = (rq.op == WR_WRITE_BACK);
      end else begin
        if (rl.state != R_NC_WAIT || rq.op != WR_WRITE_NO_SNOOP)
          fail($sformatf(
               "non-coherent line %0d sent %s in state %s", l, rq.op.name(), rl.state.name()));
        if (rq.strb != rl.first.strb) fail("WriteNoSnoop strobes differ from the written bytes");
        rl.state = R_NC_WRITE;
      end
      wj.req = rq;
      wj.err = rl.coherent ? 1'b0 : rng.chance(wns_err_pct);
      foreach (wr_err_addr[i]) if (wr_err_addr[i] == rl.addr) wj.err = 1;
      wr_cycle[rl.addr] = cycle;
      if (!first_wr_cycle.exists(rl.addr)) first_wr_cycle[rl.addr] = cycle;
      case (rq.op)
        WR_WRITE_BACK: wb_count[rl.addr] = wb_count.exists(rl.addr) ? wb_count[rl.addr] + 1 : 1;
        WR_EVICT: evict_count[rl.addr] = evict_count.exists(rl.addr) ? evict_count[rl.addr] + 1 : 1;
        default: wns_count[rl.addr] = wns_count.exists(rl.addr) ? wns_count[rl.addr] + 1 : 1;
      endcase
      if (rq.op == WR_EVICT) begin
        wj.due = cycle + rng.range(2, 10);
        resp_q.push_back(wj);
      end else begin
        wjobs.push_back(wj);
      end
    endfunction

    function void finish_write_data(lb_wr_job wj);
      lb_ref_line rl = lines[wj.req.line];
      if (wj.req.op == WR_WRITE_BACK) begin
        if (rl.known != '1) fail("WriteBack of a line with bytes never filled or written");
        if (wj.data != rl.image)
          fail($sformatf("WriteBack data of line %0d differ from the reference image", wj.req.line
               ));
        mem[rl.addr] = wj.data;
      end else begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (wj.req.strb[b]) begin
            if (wj.data[8*b+:8] != rl.first.data[8*b+:8])
              fail($sformatf("WriteNoSnoop byte %0d of line %0d wrong", b, wj.req.line));
            mem[rl.addr][8*b+:8] = wj.data[8*b+:8];
            exp_mem[rl.addr][8*b+:8] = rl.first.data[8*b+:8];
          end
        end
      end
      wj.due = hold_wr_resp ? cycle + WATCHDOG_CYCLES : cycle + rng.range(2, 10);
      resp_q.push_back(wj);
    endfunction

    function void apply_write_resp();
      lb_wr_job   wj = resp_q.pop_front();
      lb_ref_line rl = lines[wj.req.line];
      b_cycle[rl.addr] = cycle;
      if (rl.state == R_WRITE && locked[wj.req.line]) begin
        // the line stays until the CD reads end
        if (wj.err) expect_err(ERR_WRITE_RESP, rl.addr);
        rl.state = R_SNOOPED;
      end else if (rl.state == R_WRITE) begin
        if (wj.err) expect_err(ERR_WRITE_RESP, rl.addr);
        rl.reset();
      end else if (rl.state == R_NC_WRITE) begin
        if (wj.err) begin
          expect_err(ERR_WRITE_RESP, rl.addr);
          exp_line_err[wj.req.line] = 1'b1;
          rl.state = R_FAILED;
        end else begin
          rl.state = R_NC_DONE;
        end
      end else begin
        fail("write response for a line that is not writing");
      end
    endfunction

    // DIRECTED EXPECTATIONS
    function int count_of(int counts[laddr_t], laddr_t a);
      return counts.exists(a) ? counts[a] : 0;
    endfunction

    function void check_directed(int drain_start);
      laddr_t  base = laddr_t'(32'h0004_0000 >> LINE_OFS_W);
      lb_piece p0 = all_pieces.size() > 0 ? all_pieces[0] : null;
      lb_piece p1 = all_pieces.size() > 1 ? all_pieces[1] : null;
      case (name)
        "merge_two_ports": begin
          if (p0.line != p1.line) fail("partial writes of both ports did not share a line");
          if (count_of(own_count, base) != 1) fail("merged line asked ownership more than once");
          if (count_of(wb_count, base) != 1 || wr_cycle[base] > drain_start)
            fail("fully written line was not written back at once");
        end
        "overlap_wait": begin
          if (p1.place_cycle <= p0.retire_cycle)
            fail("overlapping piece was placed before the older write committed");
          if (p0.line != p1.line || count_of(own_count, base) != 1)
            fail("overlapping piece did not combine into the owned line");
        end
        "write_combine": begin
          if (count_of(own_count, base) != 1) fail("write combining asked ownership again");
          if (p0.line != p1.line) fail("second piece did not combine");
          if (count_of(
                  wb_count, base
              ) != 1 || wr_cycle[base] > drain_start || wr_cycle[base] < p1.retire_cycle)
            fail("combined line not written back after its last commit");
        end
        "full_line_wb": begin
          if (own_op[base] != int'(OWN_MAKE_UNIQUE))
            fail("full line from a stream head did not use MakeUnique");
          if (own_op[base+1] != int'(OWN_READ_UNIQUE))
            fail("full line with missing strobes did not use ReadUnique");
          if (count_of(wb_count, base) != 1 || wr_cycle[base] - p0.retire_cycle > 6)
            fail("full line WriteBack was not immediate");
        end
        "hold_back": begin
          if (p1.place_cycle <= p0.retire_cycle)
            fail("overlapping piece was placed before the older write committed");
          if (p0.line != p1.line || count_of(own_count, base) != 1)
            fail("piece waiting for a full line did not merge into it");
          if (count_of(wb_count, base) != 1 || first_wr_cycle[base] < p1.retire_cycle)
            fail("full line was written back while a piece waited to merge");
        end
        "hold_back_drain": begin
          if (p0.line != p1.line || count_of(own_count, base) != 1)
            fail("drain closed a line that a waiting piece hits");
          if (count_of(
                  wb_count, base
              ) != 1 || first_wr_cycle[base] < p1.retire_cycle || wr_cycle[base] > drain_start)
            fail("line of the closing window not written back once after the waiting piece");
        end
        "hold_back_read_close": begin
          if (count_of(wb_count, base) != 2 || count_of(own_count, base) != 2)
            fail("line closed by a read was held back for a waiting piece");
          if (first_wr_cycle[base] > p1.place_cycle)
            fail("waiting piece was placed before the closed line was written back");
        end
        "idle_evict": begin
          int wait_cycles = wr_cycle.exists(base) ? wr_cycle[base] - p0.retire_cycle : -1;
          if (count_of(wb_count, base) != 1 || wr_cycle[base] > drain_start)
            fail("idle line not written back");
          if (wait_cycles < int'(cfg.idle_cycles) || wait_cycles > int'(cfg.idle_cycles) + 8)
            fail($sformatf("idle WriteBack after %0d cycles", wait_cycles));
          if (count_of(evict_count, base + 1) != 1 || wr_cycle[base+1] > drain_start)
            fail("clean idle line not released with Evict");
        end
        "low_water": begin
          int early = 0;
          for (int i = 0; i < 6; i++)
          if (wr_cycle.exists(base + laddr_t'(i)) && wr_cycle[base+laddr_t'(i)] < drain_start)
            early++;
          if (early != 4) fail($sformatf("low water closed %0d lines, expected 4", early));
        end
        "window_close": begin
          if (count_of(
                  wb_count, base + 3
              ) != 1 || wr_cycle[base+3] > drain_start || wr_cycle[base+3] < window_close_cycle)
            fail("line of the closing window not written back");
          if (wr_cycle.exists(base + 5) && wr_cycle[base+5] < drain_start)
            fail("line of another window was closed");
        end
        "own_error": begin
          if (p0.committed || p1.committed) fail("a write behind an ownership error committed");
          if (line_err_seen != 1) fail("line error pulse missing");
          if (count_of(wb_count, base) != 0) fail("failed line was written back");
        end
        "nc_then_coherent": begin
          if (p1.place_cycle <= p0.retire_cycle)
            fail("coherent piece did not wait for the non-coherent line");
          if (count_of(wns_count, base) != 1) fail("WriteNoSnoop missing");
        end
        "wb_error": begin
          if (err_seen.size() != 1 || err_seen[0] != int'(ERR_WRITE_RESP))
            fail("WriteBack error not logged");
        end
        "nc_error": begin
          if (p0.committed || !p1.committed)
            fail("WriteNoSnoop error did not drop exactly its write");
          if (line_err_seen != 1) fail("line error pulse missing");
        end
        "steal_owned_clean": begin
          if (snoops_done != 1) fail("snoop never taken");
          if (count_of(wb_count, base) != 0 || count_of(evict_count, base) != 0)
            fail("stolen line was written back or evicted");
          if (count_of(own_count, base) != 1)
            fail("stolen line without writes was requested again");
        end
        "steal_with_pending": begin
          lb_piece p3 = all_pieces[3];
          if (snoops_done != 2) fail("snoops never taken");
          for (int k = 0; k < 2; k++) begin
            laddr_t  a = base + laddr_t'(k);
            lb_piece pend = k == 0 ? p1 : p3;
            if (count_of(own_count, a) != 2 || own_op[a] != int'(OWN_READ_UNIQUE))
              fail($sformatf("lost line %0d not requested again with ReadUnique", k));
            if (!pend.committed || pend.retire_cycle <= unlock_cycles[k])
              fail($sformatf("pending write of lost line %0d committed before its refill", k));
            if (count_of(wb_count, a) != 1) fail($sformatf("line %0d not written back once", k));
          end
        end
        "steal_cancels_writeback": begin
          if (snoops_done != 2) fail("snoops never taken");
          if (count_of(
                  wb_count, base
              ) != 0 || count_of(
                  wb_count, base + 1
              ) != 0 || count_of(
                  evict_count, base
              ) != 0 || count_of(
                  evict_count, base + 1
              ) != 0)
            fail("a withdrawn WriteBack was taken later");
        end
        "snoop_wb_issued": begin
          if (snoops_done != 2) fail("snoops never taken");
          if (count_of(wb_count, base) != 1 || count_of(wb_count, base + 1) != 1)
            fail("WriteBack missing");
          if (b_cycle[base] <= unlock_cycles[0]) fail("first B did not arrive after the unlock");
          if (b_cycle[base+1] <= take_cycles[1] || b_cycle[base+1] >= unlock_cycles[1])
            fail("second B did not arrive under the snoop reads");
        end
        "snoop_keep": begin
          if (snoops_done != 1) fail("snoop never taken");
          if (count_of(own_count, base) != 1) fail("kept line was requested again");
          if (!p1.committed || p1.retire_cycle <= unlock_cycles[0])
            fail("held write did not commit after the unlock");
          if (count_of(wb_count, base) != 1) fail("kept line not written back once");
        end
        default: begin
        end
      endcase
    endfunction

    function void dump();
      foreach (lines[l]) begin
        if (lines[l].state != R_FREE)
          $display(
              "line %0d %s addr %h coherent %0b live %0d span %h",
              l,
              lines[l].state.name(),
              lines[l].addr,
              lines[l].coherent,
              lines[l].live.size(),
              lines[l].live_span()
          );
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (todo[p].size() != 0)
          $display(
              "port %0d next piece addr %h %0d..%0d coherent %0b",
              p,
              todo[p][0].addr,
              todo[p][0].lo,
              todo[p][0].hi,
              todo[p][0].coherent
          );
        if (order[p].size() != 0)
          $display(
              "port %0d oldest entry line %0d complete %0b poisoned %0b",
              p,
              order[p][0].line,
              order[p][0].complete,
              order[p][0].poisoned
          );
        $display("port %0d words %0d", p, words[p].size());
      end
      $display("fills %0d wjobs %0d resp %0d", fills.size(), wjobs.size(), resp_q.size());
    endfunction

    // MAIN LOOP
    task step();
      @(negedge vif.clk);
      cycle++;
      drive();
      #1;
      observe();
    endtask

    function bit all_done();
      for (int p = 0; p < NUM_PORTS; p++)
      if (todo[p].size() != 0 || words[p].size() != 0 || order[p].size() != 0) return 0;
      return 1;
    endfunction

    task run();
      int drain_start;
      setup();
      vif.rst_n = 1'b0;
      vif.ing_lb_piece_valid_q = '0;
      vif.ing_lb_word_valid_q = '0;
      vif.trk_lb_retire_valid_s0 = '0;
      vif.trk_lb_free_valid_q = 1'b0;
      vif.ace_lb_fill_valid_q = 1'b0;
      vif.ace_lb_wr_resp_valid_q = 1'b0;
      vif.ace_lb_ram_rd_valid_s0 = 1'b0;
      vif.ace_lb_own_ready_s0 = 1'b0;
      vif.ace_lb_wr_ready_s0 = 1'b0;
      vif.reg_lb_close_windows_q = '0;
      vif.reg_all_drain_q = 1'b0;
      vif.rdp_lb_line_close_s0 = '0;
      vif.reg_lb_evict_cfg_q = cfg;
      vif.trk_lb_line_head_s0 = '0;
      vif.trk_lb_line_ready_s0 = '0;
      vif.trk_lb_line_data_done_s0 = '1;
      vif.trk_lb_rack_hold_s0 = '0;
      vif.snp_lb_take_valid_s1 = 1'b0;
      vif.snp_lb_take_s1 = '0;
      vif.snp_lb_unlock_s0 = 1'b0;
      vif.snp_lb_ram_rd_valid_s0 = 1'b0;
      vif.snp_lb_ram_rd_s0 = '0;
      repeat (4) @(negedge vif.clk);
      if (vif.lb_ace_own_valid_q || vif.lb_ace_wr_valid_s0 || vif.lb_ing_piece_ready_s0 != '0 || vif.lb_reg_err_q.valid)
        fail("outputs active in reset");
      vif.rst_n = 1'b1;

      // traffic, then a little idle time for idle and low-water closing
      while (!all_done() || cycle < 300 || snoops_done < snoops_planned || snp_phase >= 0) begin
        step();
        if (cycle > WATCHDOG_CYCLES) begin
          dump();
          fail("watchdog: traffic did not finish");
        end
      end
      drain_start = cycle;

      // drain: closing every window writes back every held line
      close_windows_late = '1;
      close_cycle = cycle;
      drain_flip_pct = 0;
      drain = 1'b1;
      do begin
        step();
        if (cycle - drain_start > DRAIN_CYCLES) fail("watchdog: lines did not drain");
      end while (vif.lb_reg_window_busy_s0 || fills.size() != 0 || wjobs.size() != 0 ||
                 resp_q.size() != 0 || rd_data_job != null);
      repeat (3) step();

      // final state
      foreach (lines[l])
        if (lines[l].state != R_FREE)
          fail($sformatf("reference line %0d still %s", l, lines[l].state.name()));
      foreach (trk[t]) if (trk[t] != null) fail("tracker entry left over");
      if (err_counted != err_expected)
        fail($sformatf("%0d error events counted, %0d expected", err_counted, err_expected));
      if (exp_errs.size() != err_dropped)
        fail($sformatf(
             "%0d expected error records missing, %0d dropped with a count",
             exp_errs.size(),
             err_dropped
             ));
      foreach (mem[a])
        if (mem[a] != exp_mem[a])
          fail($sformatf("memory of line address %h differs from the committed writes", a));
      check_directed(drain_start);
      if (!failed)
        $display(
            "TEST PASSED %s (%0d cycles, %0d pieces, %0d line writes)",
            name,
            cycle,
            all_pieces.size(),
            writes_total
        );
    endtask
  endclass

  /* verilator lint_on UNDRIVEN */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on DECLFILENAME */
endpackage
