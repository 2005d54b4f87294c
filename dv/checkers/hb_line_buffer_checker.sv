// Handshake and line invariant checks for hb_line_buffer.
module hb_line_buffer_checker
  import hb_pkg::*;
  import hb_lb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic      [NUM_PORTS-1:0] lb_ing_piece_ready_s0,
    input logic      [NUM_PORTS-1:0] ing_lb_piece_valid_q,
    input piece_t    [NUM_PORTS-1:0] ing_lb_piece_q,
    input logic                      lb_trk_alloc_valid_s0,
    input logic                      trk_lb_free_valid_q,
    input logic      [NUM_PORTS-1:0] ing_lb_word_valid_q,
    input dev_word_t [NUM_PORTS-1:0] ing_lb_word_q,
    input logic      [NUM_PORTS-1:0] lb_ing_word_ready_s0,
    input logic      [NUM_PORTS-1:0] trk_lb_retire_valid_s0,
    input retire_t   [NUM_PORTS-1:0] trk_lb_retire_s0,
    input logic      [NUM_LINES-1:0] trk_lb_line_ready_s0,
    input logic      [NUM_LINES-1:0] lb_trk_commit_ok_q,
    input logic      [NUM_LINES-1:0] lb_trk_line_err_q,
    input logic      [NUM_LINES-1:0] lb_trk_owned_set_q,

    input logic lb_ace_own_valid_q,
    input own_req_t lb_ace_own_q,
    input logic [NUM_LINES-1:0] ownq_out_line_onehot_q,
    input logic ace_lb_own_ready_s0,
    input logic lb_ace_wr_valid_s0,
    input logic wrq_out_valid_q,
    input wr_req_t lb_ace_wr_q,
    input logic [NUM_LINES-1:0] wrq_out_line_onehot_q,
    input logic ace_lb_wr_ready_s0,
    input logic wrq_load_s0,
    input logic [WR_CLASS_COUNT-1:0] wrq_class_valid_s0,
    input logic [NUM_LINES-1:0] line_all_wr_taken_q,
    input logic [NUM_LINES-1:0] line_all_rd_close_q,
    input logic ace_lb_fill_valid_q,
    // verilator lint_off UNUSEDSIGNAL
    input fill_t ace_lb_fill_q,  // only the line, last and error fields are checked
    // verilator lint_on UNUSEDSIGNAL
    input logic ace_lb_wr_resp_valid_q,
    input wr_resp_t ace_lb_wr_resp_q,
    input logic ace_lb_ram_rd_valid_s0,
    input ram_rd_t ace_lb_ram_rd_s0,
    input logic lb_ace_ram_rd_ready_s0,
    input logic lb_ace_ram_data_valid_s1,

    input logic                      snp_lb_freeze_s0,
    input logic                      snp_lb_take_valid_s1,
    input snp_take_t                 snp_lb_take_s1,
    input logic                      lock_valid_q,
    input logic      [NUM_LINES-1:0] lock_line_onehot_q,
    input logic                      snp_lb_ram_rd_valid_s0,
    input ram_rd_t                   snp_lb_ram_rd_s0,
    input logic                      lb_snp_ram_rd_ready_s0,
    input logic                      lb_snp_ram_data_valid_s1,
    input logic      [NUM_LINES-1:0] lb_snp_line_owned_s0,
    input logic      [NUM_LINES-1:0] lb_snp_line_wb_issued_s0,
    input logic      [NUM_LINES-1:0] line_snoop_steal_s0,
    input logic                      line_wr_cancel_s0,

    input line_state_vec_t                 line_all_state_q,
    input line_tag_vec_t                   line_all_tag_q,
    input line_mask_vec_t                  line_all_sel_q,
    input line_mask_vec_t                  line_all_span_q,
    input line_mask_vec_t                  line_all_strb_q,
    input logic            [NUM_LINES-1:0] line_all_dirty_q,

    input logic [NUM_LINES-1:0] lb_ace_rack_ok_s0,

    input logic [NUM_WINDOWS-1:0] reg_lb_close_windows_q,
    input logic                   reg_all_drain_q,

    // verilator lint_off UNUSEDSIGNAL
    input err_event_t lb_reg_err_q,       // valid and code only
    // verilator lint_on UNUSEDSIGNAL
    input err_count_t lb_reg_err_count_q
);

  // ONE-HOT LINE COPIES
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_word_line
    word_line_onehot_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_lb_word_valid_q[p] |->
        (ing_lb_word_q[p].line_onehot == (NUM_LINES'(1) << ing_lb_word_q[p].line)));

    word_word_onehot_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_lb_word_valid_q[p] |->
        (ing_lb_word_q[p].word_onehot == (WORDS_PER_LINE'(1) << ing_lb_word_q[p].word)));
  end

  fill_line_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ace_lb_fill_valid_q |-> (ace_lb_fill_q.line_onehot == (NUM_LINES'(1) << ace_lb_fill_q.line)));

  fill_err_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ace_lb_fill_valid_q |-> ((ace_lb_fill_q.err_onehot == '0)
          || (ace_lb_fill_q.err_onehot == ace_lb_fill_q.line_onehot)));

  wr_resp_err_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ace_lb_wr_resp_valid_q |-> ((ace_lb_wr_resp_q.err_onehot == '0)
          || (ace_lb_wr_resp_q.err_onehot == ace_lb_wr_resp_q.line_onehot)));

  wr_resp_line_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) ace_lb_wr_resp_valid_q |-> $onehot(
      ace_lb_wr_resp_q.line_onehot
  ));

  take_line_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) snp_lb_take_valid_s1 |-> $onehot(
      snp_lb_take_s1.line_onehot
  ));

  lock_line_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) lock_valid_q |-> $onehot(
      lock_line_onehot_q
  ));

  engine_read_line_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ace_lb_ram_rd_valid_s0 |->
      (ace_lb_ram_rd_s0.line_onehot == (NUM_LINES'(1) << ace_lb_ram_rd_s0.line)));

  snoop_read_line_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_lb_ram_rd_valid_s0 |->
      (snp_lb_ram_rd_s0.line_onehot == (NUM_LINES'(1) << snp_lb_ram_rd_s0.line)));

  own_out_line_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_ace_own_valid_q |-> (ownq_out_line_onehot_q == (NUM_LINES'(1) << lb_ace_own_q.line)));

  wr_out_line_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrq_out_valid_q |-> (wrq_out_line_onehot_q == (NUM_LINES'(1) << lb_ace_wr_q.line)));

  // PLACEMENT
  one_piece_per_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lb_ing_piece_ready_s0));

  piece_ready_needs_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lb_ing_piece_ready_s0 & ~ing_lb_piece_valid_q) == '0);

  placement_needs_entry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_trk_alloc_valid_s0 |-> trk_lb_free_valid_q);

  alloc_matches_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_trk_alloc_valid_s0 == (lb_ing_piece_ready_s0 != '0));

  // ACE REQUEST HANDSHAKES
  own_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lb_ace_own_valid_q && !ace_lb_own_ready_s0) |=> (lb_ace_own_valid_q
          && $stable(
      lb_ace_own_q
  )));

  // A snoop may withdraw a WriteBack that the engine has not taken. The
  // request leaves the port for the freeze cycle and stays in its register.
  wr_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wrq_out_valid_q && !(lb_ace_wr_valid_s0 && ace_lb_wr_ready_s0) && !line_wr_cancel_s0)
      |=> (wrq_out_valid_q && $stable(
      lb_ace_wr_q
  )));

  wr_cancel_only_untaken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      line_wr_cancel_s0 |-> (wrq_out_valid_q && !(lb_ace_wr_valid_s0 && ace_lb_wr_ready_s0)));

  wr_shown_unless_frozen_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wrq_out_valid_q && !lb_ace_wr_valid_s0) |-> $past(
      snp_lb_freeze_s0
  ));

  // WriteBack and Evict only leave a line that still holds the line Unique
  wr_taken_from_unique_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lb_ace_wr_valid_s0 && ace_lb_wr_ready_s0 && (lb_ace_wr_q.op != WR_WRITE_NO_SNOOP))
      |-> ((line_all_state_q[lb_ace_wr_q.line] == LINE_EVICTING)
          && !line_snoop_steal_s0[lb_ace_wr_q.line]));

  // SNOOP SIDE
  // The take comes one cycle after the captured state, so an issued
  // WriteBack may see its B in the take cycle.
  logic [NUM_LINES-1:0] evicting_s0;
  logic [NUM_LINES-1:0] writing_s0;
  logic [NUM_LINES-1:0] resp_lines_s0;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      evicting_s0[l] = (line_all_state_q[l] == LINE_EVICTING);
      writing_s0[l]  = evicting_s0[l] || (line_all_state_q[l] == LINE_NC_WRITING);
    end
    resp_lines_s0 = ace_lb_wr_resp_valid_q ? ace_lb_wr_resp_q.line_onehot : '0;
  end

  snoop_take_hits_held_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_lb_take_valid_s1 |-> (((lb_snp_line_owned_s0 | lb_snp_line_wb_issued_s0
          | (evicting_s0 & resp_lines_s0)) & snp_lb_take_s1.line_onehot) != '0));

  no_commit_in_lookup_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_lb_freeze_s0 |=> (lb_trk_commit_ok_q == '0));

  snoop_invalidates_owned_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snp_lb_take_valid_s1 && snp_lb_take_s1.invalidate)
      |-> ((lb_snp_line_owned_s0 & snp_lb_take_s1.line_onehot) != '0));

  snoop_read_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_lb_ram_rd_valid_s0 |-> !lb_ace_ram_rd_ready_s0);

  snoop_read_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (snp_lb_ram_rd_valid_s0 && lb_snp_ram_rd_ready_s0) |=> lb_snp_ram_data_valid_s1);

  own_line_requesting_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_ace_own_valid_q |-> (line_all_state_q[lb_ace_own_q.line] == LINE_REQUEST));

  wr_line_writing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_ace_wr_valid_s0 |-> ((line_all_state_q[lb_ace_wr_q.line] == LINE_EVICTING)
          || (line_all_state_q[lb_ace_wr_q.line] == LINE_NC_WRITING)));

  writeback_has_full_image_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lb_ace_wr_valid_s0 && (lb_ace_wr_q.op == WR_WRITE_BACK))
      |-> (line_all_span_q[lb_ace_wr_q.line] == '0));

  // ENGINE EVENTS MATCH LINE STATE
  fill_to_requested_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ace_lb_fill_valid_q |-> (line_all_state_q[ace_lb_fill_q.line] == LINE_REQUESTED));

  wr_resp_to_writing_line_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ace_lb_wr_resp_valid_q |-> ((ace_lb_wr_resp_q.line_onehot & ~writing_s0) == '0));

  read_data_follows_request_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ace_lb_ram_rd_valid_s0 && lb_ace_ram_rd_ready_s0) |=> lb_ace_ram_data_valid_s1);

  // PER-LINE INVARIANTS
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_line
    free_line_is_clear_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (line_all_state_q[l] == LINE_FREE) |-> ((line_all_sel_q[l] == '0)
            && (line_all_span_q[l] == '0) && (line_all_strb_q[l] == '0)
            && !line_all_dirty_q[l]));

    strobes_inside_span_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (line_all_strb_q[l] & ~line_all_span_q[l]) == '0);

    commit_ok_only_when_owned_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lb_trk_commit_ok_q[l] |-> ((line_all_state_q[l] == LINE_OWNED)
            || (line_all_state_q[l] == LINE_CLOSING) || (line_all_state_q[l] == LINE_NC_DONE)));

    owned_set_when_owned_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lb_trk_owned_set_q[l] |-> (line_all_state_q[l] == LINE_OWNED));

    line_err_when_failed_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lb_trk_line_err_q[l] |-> (line_all_state_q[l] == LINE_FAILED));

    legal_state_a :
    assert property (@(posedge clk) disable iff (!rst_n) line_all_state_q[l] <= LINE_SNOOPED);

    // A steal keeps live writes and never leaves a line owned
    steal_keeps_writes_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        line_snoop_steal_s0[l] |=> (((line_all_state_q[l] == LINE_LOST)
            && (line_all_span_q[l] != '0)) || ((line_all_state_q[l] == LINE_SNOOPED)
            && (line_all_span_q[l] == '0))) && !line_all_dirty_q[l]);

    lost_line_never_commits_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((line_all_state_q[l] == LINE_LOST) || (line_all_state_q[l] == LINE_SNOOPED))
        |-> !lb_trk_commit_ok_q[l]);

    snooped_line_is_empty_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (line_all_state_q[l] == LINE_SNOOPED) |-> (line_all_span_q[l] == '0));

    // Every coherent address has at most one line
    for (genvar m = l + 1; m < NUM_LINES; m++) begin : g_pair
      one_coherent_line_per_address_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          !((line_all_state_q[l] != LINE_FREE) && (line_all_state_q[m] != LINE_FREE)
            && line_all_tag_q[l].coherent && line_all_tag_q[m].coherent
            && (line_all_tag_q[l].line_addr == line_all_tag_q[m].line_addr)));
    end
  end

  // PORT TRAFFIC
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    word_to_held_line_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (ing_lb_word_valid_q[p] && lb_ing_word_ready_s0[p])
        |-> ((line_all_state_q[ing_lb_word_q[p].line] != LINE_FREE)
            && ((ing_lb_word_q[p].strb & line_all_span_q[ing_lb_word_q[p].line]
                [ACE_STRB_W*ing_lb_word_q[p].word+:ACE_STRB_W]) == ing_lb_word_q[p].strb)));

    commit_needs_commit_ok_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        (trk_lb_retire_valid_s0[p] && !trk_lb_retire_s0[p].drop)
        |-> lb_trk_commit_ok_q[trk_lb_retire_s0[p].line]);

    retire_inside_pending_span_a :
    assert property (@(posedge clk) disable iff (!rst_n) trk_lb_retire_valid_s0[p] |-> ((span_mask(
        trk_lb_retire_s0[p].byte_lo, trk_lb_retire_s0[p].byte_hi
    ) & ~line_all_span_q[trk_lb_retire_s0[p].line]) == '0));
  end

  // WRITENOSNOOP ORDER
  // The line buffer sees stream order only through the ready status, which
  // stays set from the cycle every older piece has committed until the
  // WriteNoSnoop's B. The burst order checker tests the order itself.
  wns_issued_when_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lb_ace_wr_valid_s0 && ace_lb_wr_ready_s0 && (lb_ace_wr_q.op == WR_WRITE_NO_SNOOP))
      |-> trk_lb_line_ready_s0[lb_ace_wr_q.line]);

  // DRAIN PRIORITY
  // A WriteNoSnoop line that writes, is not yet taken and is not in the
  // output register waits in the queue.
  logic nc_queued_s0;

  always_comb begin
    nc_queued_s0 = 1'b0;
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      if ((line_all_state_q[l] == LINE_NC_WRITING) && !line_all_wr_taken_q[l]
          && !(wrq_out_valid_q && (lb_ace_wr_q.line == LINE_IDX_W'(l)))) begin
        nc_queued_s0 = 1'b1;
      end
    end
  end

  wns_first_in_drain_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reg_all_drain_q && wrq_load_s0 && nc_queued_s0)
      |=> (lb_ace_wr_q.op == WR_WRITE_NO_SNOOP));

  wns_ahead_of_writeback_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      reg_all_drain_q && wrq_load_s0
      && wrq_class_valid_s0[WR_CLASS_WB] && wrq_class_valid_s0[WR_CLASS_NC]);

  // EVICTION HOLD-BACK
  // A coherent piece waiting in allocation that hits a coherent line holds
  // that line back, unless a non-coherent line has its address.
  logic [NUM_LINES-1:0] hold_s0;
  logic [NUM_LINES-1:0] held_open_s0;

  always_comb begin
    hold_s0 = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic [NUM_LINES-1:0] coherent_hit;
      logic                 nc_hit;
      coherent_hit = '0;
      nc_hit = 1'b0;
      for (int unsigned l = 0; l < NUM_LINES; l++) begin
        if ((line_all_state_q[l] != LINE_FREE)
            && (line_all_tag_q[l].line_addr == ing_lb_piece_q[p].line_addr)) begin
          if (line_all_tag_q[l].coherent) coherent_hit[l] = 1'b1;
          else nc_hit = 1'b1;
        end
      end
      if (ing_lb_piece_valid_q[p] && ing_lb_piece_q[p].coherent && !nc_hit) begin
        hold_s0 |= coherent_hit;
      end
    end
  end

  for (genvar l = 0; l < NUM_LINES; l++) begin : g_hold
    assign held_open_s0[l] = (line_all_state_q[l] == LINE_OWNED) && hold_s0[l]
        && (line_all_span_q[l] == '0) && !line_all_rd_close_q[l];

    // A held line leaves OWNED only through CLOSING, which takes a close reason
    held_line_not_written_back_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((line_all_state_q[l] == LINE_OWNED) && hold_s0[l]) |=> (line_all_state_q[l] != LINE_EVICTING));

    closed_line_not_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        ((line_all_state_q[l] == LINE_OWNED) && hold_s0[l] && (line_all_span_q[l] == '0)
            && line_all_rd_close_q[l] && !line_snoop_steal_s0[l])
        |=> (line_all_state_q[l] == LINE_CLOSING));
  end

  held_open_line_c :
  cover property (@(posedge clk) disable iff (!rst_n) held_open_s0 != '0);

  // A drain leaving a line open for a waiting piece
  logic [NUM_LINES-1:0] drain_deferred_s0;

  always_comb begin
    for (int unsigned l = 0; l < NUM_LINES; l++) begin
      drain_deferred_s0[l] = held_open_s0[l] && reg_lb_close_windows_q[line_all_tag_q[l].window];
    end
  end

  drain_deferred_line_c :
  cover property (@(posedge clk) disable iff (!rst_n) drain_deferred_s0 != '0);

  // COVERAGE OF THE MAIN PATHS
  make_unique_issued_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      lb_ace_own_valid_q && ace_lb_own_ready_s0 && (lb_ace_own_q.op == OWN_MAKE_UNIQUE));

  evict_issued_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      lb_ace_wr_valid_s0 && ace_lb_wr_ready_s0 && (lb_ace_wr_q.op == WR_EVICT));

  // RACK STATUS
  for (genvar l = 0; l < NUM_LINES; l++) begin : g_rack
    rack_ok_owned_only_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        lb_ace_rack_ok_s0[l] |->
        (line_all_state_q[l] inside {LINE_OWNED, LINE_CLOSING, LINE_EVICTING}));
  end

  // ERROR EVENTS
  logic       own_err_event_s0;
  logic       wr_err_event_s0;
  err_count_t err_events_s0;
  logic       fatal_record_s0;

  assign own_err_event_s0 = ace_lb_fill_valid_q && ace_lb_fill_q.last
      && (ace_lb_fill_q.err_onehot != '0)
      && (line_all_state_q[ace_lb_fill_q.line] == LINE_REQUESTED);
  assign wr_err_event_s0 = ace_lb_wr_resp_valid_q && (ace_lb_wr_resp_q.err_onehot != '0);
  assign err_events_s0 = ERR_INC_W'(own_err_event_s0) + ERR_INC_W'(wr_err_event_s0);
  assign fatal_record_s0 = lb_reg_err_q.valid && (lb_reg_err_q.code == ERR_FATAL_STATE);

  err_record_with_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_reg_err_q.valid == (lb_reg_err_count_q != '0));

  err_count_exact_a :
  assert property (@(posedge clk) disable iff (!rst_n) lb_reg_err_count_q == $past(
      err_events_s0
  ) + ERR_INC_W'(fatal_record_s0));

  err_fatal_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fatal_record_s0 |-> (lb_reg_err_count_q == 1));

  err_record_dropped_c :
  cover property (@(posedge clk) disable iff (!rst_n) lb_reg_err_count_q > 1);

  both_words_taken_c :
  cover property (@(posedge clk) disable iff (!rst_n)
      (ing_lb_word_valid_q & lb_ing_word_ready_s0) == '1);

endmodule

bind hb_line_buffer hb_line_buffer_checker u_hb_line_buffer_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .lb_ing_piece_ready_s0   (lb_ing_piece_ready_s0),
    .ing_lb_piece_valid_q    (ing_lb_piece_valid_q),
    .ing_lb_piece_q          (ing_lb_piece_q),
    .lb_trk_alloc_valid_s0   (lb_trk_alloc_valid_s0),
    .trk_lb_free_valid_q     (trk_lb_free_valid_q),
    .ing_lb_word_valid_q     (ing_lb_word_valid_q),
    .ing_lb_word_q           (ing_lb_word_q),
    .lb_ing_word_ready_s0    (lb_ing_word_ready_s0),
    .trk_lb_retire_valid_s0  (trk_lb_retire_valid_s0),
    .trk_lb_retire_s0        (trk_lb_retire_s0),
    .trk_lb_line_ready_s0    (trk_lb_line_ready_s0),
    .lb_trk_commit_ok_q      (lb_trk_commit_ok_q),
    .lb_trk_line_err_q       (lb_trk_line_err_q),
    .lb_trk_owned_set_q      (lb_trk_owned_set_q),
    .lb_ace_own_valid_q      (lb_ace_own_valid_q),
    .lb_ace_own_q            (lb_ace_own_q),
    .ownq_out_line_onehot_q  (ownq_out_line_onehot_q),
    .ace_lb_own_ready_s0     (ace_lb_own_ready_s0),
    .lb_ace_wr_valid_s0      (lb_ace_wr_valid_s0),
    .wrq_out_valid_q         (wrq_out_valid_q),
    .lb_ace_wr_q             (lb_ace_wr_q),
    .wrq_out_line_onehot_q   (wrq_out_line_onehot_q),
    .ace_lb_wr_ready_s0      (ace_lb_wr_ready_s0),
    .wrq_load_s0             (u_wr_queue.load_s0),
    .wrq_class_valid_s0      (u_wr_queue.head_valid_s0),
    .line_all_wr_taken_q     (line_all_wr_taken_q),
    .line_all_rd_close_q     (line_all_rd_close_q),
    .ace_lb_fill_valid_q     (ace_lb_fill_valid_q),
    .ace_lb_fill_q           (ace_lb_fill_q),
    .ace_lb_wr_resp_valid_q  (ace_lb_wr_resp_valid_q),
    .ace_lb_wr_resp_q        (ace_lb_wr_resp_q),
    .ace_lb_ram_rd_valid_s0  (ace_lb_ram_rd_valid_s0),
    .ace_lb_ram_rd_s0        (ace_lb_ram_rd_s0),
    .lb_ace_ram_rd_ready_s0  (lb_ace_ram_rd_ready_s0),
    .lb_ace_ram_data_valid_s1(lb_ace_ram_data_valid_s1),
    .snp_lb_freeze_s0        (snp_lb_freeze_s0),
    .snp_lb_take_valid_s1    (snp_lb_take_valid_s1),
    .snp_lb_take_s1          (snp_lb_take_s1),
    .lock_valid_q            (u_state.lock_valid_q),
    .lock_line_onehot_q      (u_state.lock_line_onehot_q),
    .snp_lb_ram_rd_valid_s0  (snp_lb_ram_rd_valid_s0),
    .snp_lb_ram_rd_s0        (snp_lb_ram_rd_s0),
    .lb_snp_ram_rd_ready_s0  (lb_snp_ram_rd_ready_s0),
    .lb_snp_ram_data_valid_s1(lb_snp_ram_data_valid_s1),
    .lb_snp_line_owned_s0    (lb_snp_line_owned_s0),
    .lb_snp_line_wb_issued_s0(lb_snp_line_wb_issued_s0),
    .line_snoop_steal_s0     (line_snoop_steal_s0),
    .line_wr_cancel_s0       (line_wr_cancel_s0),
    .line_all_state_q        (line_all_state_q),
    .line_all_tag_q          (line_all_tag_q),
    .line_all_sel_q          (line_all_sel_q),
    .line_all_span_q         (line_all_span_q),
    .lb_ace_rack_ok_s0       (lb_ace_rack_ok_s0),
    .reg_lb_close_windows_q  (reg_lb_close_windows_q),
    .reg_all_drain_q         (reg_all_drain_q),
    .lb_reg_err_q            (lb_reg_err_q),
    .lb_reg_err_count_q      (lb_reg_err_count_q),
    .line_all_strb_q         (line_all_strb_q),
    .line_all_dirty_q        (line_all_dirty_q)
);
