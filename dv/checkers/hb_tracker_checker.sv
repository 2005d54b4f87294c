// Retire, dependency and poison invariants of the write ordering tracker.
module hb_tracker_checker
  import hb_pkg::*;
  import hb_tracker_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         lb_trk_alloc_valid_s0,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the entry index and span of a placement and the entry index of a word are checked.
    input trk_alloc_t                                   lb_trk_alloc_s0,
    input logic                                         trk_lb_free_valid_q,
    input logic          [TRK_IDX_W-1:0]                trk_lb_free_idx_q,
    input logic          [NUM_PORTS-1:0]                ing_trk_word_fire_s0,
    input dev_word_t     [NUM_PORTS-1:0]                ing_trk_word_q,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [NUM_PORTS-1:0]                trk_lb_retire_valid_s0,
    input retire_t       [NUM_PORTS-1:0]                trk_lb_retire_s0,
    input logic          [NUM_PORTS-1:0][NUM_LINES-1:0] trk_lb_retire_lines_s0,
    input logic          [NUM_PORTS-1:0]                trk_ing_retire_valid_s0,
    input piece_retire_t [NUM_PORTS-1:0]                trk_ing_retire_s0,
    input trk_entry_t    [  NUM_TRK-1:0]                entry_q,
    input trk_vec_t      [  NUM_TRK-1:0]                dep_q,
    input trk_vec_t                                     live_s0,
    input trk_vec_t      [NUM_PORTS-1:0]                pick_onehot_s0
);

  logic cycle_found_s0;  // two live entries wait for each other, or one waits for itself
  logic stale_bit_s0;  // a row of a live entry names a free entry

  // MATRIX SCAN
  always_comb begin
    cycle_found_s0 = 1'b0;
    stale_bit_s0   = 1'b0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (live_s0[i] && |(dep_q[i] & ~live_s0)) stale_bit_s0 = 1'b1;
      for (int unsigned j = 0; j < NUM_TRK; j++) begin
        if (live_s0[i] && dep_q[i][j] && dep_q[j][i]) cycle_found_s0 = 1'b1;
      end
    end
  end

  no_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) !cycle_found_s0);

  row_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_bit_s0);

  // RETIRE PER PORT
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int unsigned PORT = p;

    retire_one_a :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick_onehot_s0[p]));

    retire_pick_index_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |->
        (pick_onehot_s0[p] == (trk_vec_t'(1) << trk_lb_retire_s0[p].trk)));

    retire_fields_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |->
        ((trk_lb_retire_s0[p].line == entry_q[trk_lb_retire_s0[p].trk].line)
        && (trk_lb_retire_s0[p].byte_lo == entry_q[trk_lb_retire_s0[p].trk].byte_lo)
        && (trk_lb_retire_s0[p].byte_hi == entry_q[trk_lb_retire_s0[p].trk].byte_hi)
        && (trk_lb_retire_s0[p].drop == entry_q[trk_lb_retire_s0[p].trk].poisoned)));

    retire_line_bit_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_lines_s0[p] == (trk_lb_retire_valid_s0[p]
        ? ({{(NUM_LINES - 1) {1'b0}}, 1'b1} << trk_lb_retire_s0[p].line) : '0));

    retire_own_port_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |->
        (entry_q[trk_lb_retire_s0[p].trk].valid
         && entry_q[trk_lb_retire_s0[p].trk].port == PORT_IDX_W'(PORT)));

    retire_row_empty_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |-> (dep_q[trk_lb_retire_s0[p].trk] == '0));

    retire_data_done_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |-> entry_q[trk_lb_retire_s0[p].trk].data_done);

    poison_never_commits_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |->
        (trk_lb_retire_s0[p].drop == entry_q[trk_lb_retire_s0[p].trk].poisoned));

    // The ingress hears of every retire, with the entry's B index and error.
    b_with_retire_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_ing_retire_valid_s0[p] == trk_lb_retire_valid_s0[p]);

    b_retire_report_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_ing_retire_valid_s0[p] |->
        (trk_ing_retire_s0[p].bq == entry_q[trk_lb_retire_s0[p].trk].bq)
        && (trk_ing_retire_s0[p].err == (entry_q[trk_lb_retire_s0[p].trk].poisoned
                                         || entry_q[trk_lb_retire_s0[p].trk].burst_err)));

    retire_frees_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_lb_retire_valid_s0[p] |=> !entry_q[$past(
        trk_lb_retire_s0[p].trk
    )].valid || $past(
        lb_trk_alloc_valid_s0 && lb_trk_alloc_s0.trk == trk_lb_retire_s0[p].trk
    ));

    word_to_live_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        ing_trk_word_fire_s0[p] |-> entry_q[ing_trk_word_q[p].trk].valid);
  end

  // RETIRES OF ONE CYCLE
  retire_distinct_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (&trk_lb_retire_valid_s0) |-> (trk_lb_retire_s0[0].trk != trk_lb_retire_s0[1].trk));

  retire_spans_disjoint_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((&trk_lb_retire_valid_s0) && trk_lb_retire_s0[0].line == trk_lb_retire_s0[1].line) |->
      (trk_lb_retire_s0[0].byte_hi < trk_lb_retire_s0[1].byte_lo
       || trk_lb_retire_s0[1].byte_hi < trk_lb_retire_s0[0].byte_lo));

  // ALLOCATION AND FREE ENTRY
  free_is_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_lb_free_valid_q |-> !entry_q[trk_lb_free_idx_q].valid);

  alloc_uses_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_trk_alloc_valid_s0 |-> (trk_lb_free_valid_q && lb_trk_alloc_s0.trk == trk_lb_free_idx_q));

  alloc_span_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      lb_trk_alloc_valid_s0 |-> (lb_trk_alloc_s0.piece.byte_lo <= lb_trk_alloc_s0.piece.byte_hi));

endmodule

bind hb_tracker hb_tracker_checker u_hb_tracker_checker (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .lb_trk_alloc_valid_s0  (lb_trk_alloc_valid_s0),
    .lb_trk_alloc_s0        (lb_trk_alloc_s0),
    .trk_lb_free_valid_q    (trk_lb_free_valid_q),
    .trk_lb_free_idx_q      (trk_lb_free_idx_q),
    .ing_trk_word_fire_s0   (ing_trk_word_fire_s0),
    .ing_trk_word_q         (ing_trk_word_q),
    .trk_lb_retire_valid_s0 (trk_lb_retire_valid_s0),
    .trk_lb_retire_s0       (trk_lb_retire_s0),
    .trk_lb_retire_lines_s0 (trk_lb_retire_lines_s0),
    .trk_ing_retire_valid_s0(trk_ing_retire_valid_s0),
    .trk_ing_retire_s0      (trk_ing_retire_s0),
    .entry_q                (entry_q),
    .dep_q                  (dep_q),
    .live_s0                (live_s0),
    .pick_onehot_s0         (pick_onehot_s0)
);
