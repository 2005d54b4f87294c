// Write ordering tracker with per-stream commit order and drop propagation.
module hb_tracker
  import hb_pkg::*;
  import hb_tracker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ALLOCATION
    input  logic                       lb_trk_alloc_valid_s0,
    // The window and the last-piece flag are not used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  trk_alloc_t                 lb_trk_alloc_s0,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                       trk_lb_free_valid_q,
    output logic       [TRK_IDX_W-1:0] trk_lb_free_idx_q,

    // DEVICE DATA
    input logic      [NUM_PORTS-1:0] ing_trk_word_fire_s0,
    // Only the entry index and the end and error flags of a word matter here.
    /* verilator lint_off UNUSEDSIGNAL */
    input dev_word_t [NUM_PORTS-1:0] ing_trk_word_q,
    /* verilator lint_on UNUSEDSIGNAL */

    // LINE EVENTS
    input logic [NUM_LINES-1:0] lb_trk_commit_ok_q,
    input logic [NUM_LINES-1:0] lb_trk_line_err_q,
    input logic [NUM_LINES-1:0] lb_trk_owned_set_q,

    // RETIRE
    output logic          [NUM_PORTS-1:0]                trk_lb_retire_valid_s0,
    output retire_t       [NUM_PORTS-1:0]                trk_lb_retire_s0,
    output logic          [NUM_PORTS-1:0][NUM_LINES-1:0] trk_lb_retire_lines_s0,
    output logic          [NUM_PORTS-1:0]                trk_ing_retire_valid_s0,
    output piece_retire_t [NUM_PORTS-1:0]                trk_ing_retire_s0,

    // PER-LINE STATUS
    output logic [NUM_LINES-1:0] trk_lb_line_head_s0,
    output logic [NUM_LINES-1:0] trk_lb_line_ready_s0,
    output logic [NUM_LINES-1:0] trk_lb_line_data_done_s0,
    output logic [NUM_LINES-1:0] trk_lb_rack_hold_s0,

    // REGISTERS
    input  logic       [NUM_PORTS-1:0] reg_trk_drop_clear_q,
    output logic       [NUM_PORTS-1:0] trk_reg_port_busy_s0,
    output logic       [NUM_PORTS-1:0] trk_reg_drop_sticky_q,
    output err_event_t                 trk_reg_err_q
);

  // ENTRY STATE
  trk_entry_t [  NUM_TRK-1:0]                  entry_q;
  trk_entry_t [  NUM_TRK-1:0]                  entry_d;
  trk_vec_t                                    entry_en_s0;
  trk_vec_t                                    entry_event_s0;
  trk_vec_t   [  NUM_TRK-1:0]                  dep_q;  // row i holds the entries i waits for
  trk_vec_t   [  NUM_TRK-1:0]                  dep_d;
  trk_vec_t                                    dep_en_s0;

  // ENTRY STATUS
  logic       [  NUM_TRK-1:0][  NUM_LINES-1:0] line_onehot_s0;
  trk_vec_t                                    live_s0;
  trk_vec_t                                    poisoned_s0;
  trk_vec_t                                    row_clear_s0;
  trk_vec_t                                    data_done_s0;
  trk_vec_t                                    head_s0;
  trk_vec_t                                    ready_s0;
  trk_vec_t                                    commit_ok_s0;
  trk_vec_t                                    line_err_s0;
  trk_vec_t                                    owned_set_s0;
  trk_vec_t                                    eligible_s0;
  trk_vec_t   [NUM_PORTS-1:0]                  port_member_s0;

  // RETIRE PICK
  trk_vec_t   [NUM_PORTS-1:0]                  port_eligible_s0;
  logic       [NUM_PORTS-1:0]                  pick_valid_s0;
  logic       [NUM_PORTS-1:0][  TRK_IDX_W-1:0] pick_idx_s0;
  trk_vec_t   [NUM_PORTS-1:0]                  pick_onehot_s0;
  trk_vec_t                                    retire_onehot_s0;
  trk_entry_t [NUM_PORTS-1:0]                  picked_s0;

  // ALLOCATION
  trk_vec_t                                    alloc_onehot_s0;
  trk_vec_t                                    alloc_sibling_s0;
  trk_vec_t                                    alloc_related_s0;
  trk_vec_t                                    alloc_row_s0;
  logic                                        alloc_sticky_hit_s0;
  logic                                        alloc_poison_s0;
  trk_entry_t                                  alloc_entry_s0;

  // DATA, POISON AND RACK
  trk_vec_t                                    word_done_s0;
  trk_vec_t                                    word_err_s0;
  trk_vec_t                                    poison_set_s0;
  trk_vec_t                                    rack_set_s0;

  // STICKY DROP
  logic       [NUM_PORTS-1:0]                  port_sticky_q;
  logic       [NUM_PORTS-1:0]                  port_sticky_d;
  logic       [NUM_PORTS-1:0]                  port_sticky_set_s0;
  logic       [NUM_PORTS-1:0][AXI_NUM_IDS-1:0] id_sticky_q;
  logic       [NUM_PORTS-1:0][AXI_NUM_IDS-1:0] id_sticky_d;
  logic       [NUM_PORTS-1:0][AXI_NUM_IDS-1:0] id_sticky_set_s0;
  logic       [NUM_PORTS-1:0]                  drop_sticky_d;
  logic                                        sticky_en_s0;

  // FREE ENTRY AND ERROR EVENT
  trk_vec_t                                    live_next_s0;
  logic                                        free_valid_d;
  logic       [TRK_IDX_W-1:0]                  free_idx_d;
  logic                                        free_en_s0;
  err_event_t                                  err_d;
  logic                                        err_en_s0;

  // ENTRY STATUS
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      line_onehot_s0[i] = {{(NUM_LINES - 1) {1'b0}}, 1'b1} << entry_q[i].line;
      live_s0[i]        = entry_q[i].valid;
      poisoned_s0[i]    = entry_q[i].valid & entry_q[i].poisoned;
      row_clear_s0[i]   = ~|dep_q[i];
      data_done_s0[i]   = entry_q[i].data_done;
      commit_ok_s0[i]   = |(line_onehot_s0[i] & lb_trk_commit_ok_q);
      line_err_s0[i]    = |(line_onehot_s0[i] & lb_trk_line_err_q);
      owned_set_s0[i]   = |(line_onehot_s0[i] & lb_trk_owned_set_q);
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        port_member_s0[p][i] = entry_q[i].valid & (entry_q[i].port == PORT_IDX_W'(p));
      end
    end
  end

  assign head_s0  = live_s0 & ~poisoned_s0 & row_clear_s0;
  assign ready_s0 = head_s0 & data_done_s0;

  // A commit waits out a line error pulse on its own line, so a line never commits and fails
  // in one cycle.
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      eligible_s0[i] = live_s0[i] & data_done_s0[i] & row_clear_s0[i]
                     & (poisoned_s0[i] | (commit_ok_s0[i] & ~line_err_s0[i]));
    end
  end

  // RETIRE PICK
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign port_eligible_s0[p] = eligible_s0 & port_member_s0[p];

    hb_tracker_arb u_arb (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .trk_arb_eligible_s0   (port_eligible_s0[p]),
        .arb_trk_pick_valid_s0 (pick_valid_s0[p]),
        .arb_trk_pick_idx_s0   (pick_idx_s0[p]),
        .arb_trk_pick_onehot_s0(pick_onehot_s0[p])
    );
  end

  always_comb begin
    retire_onehot_s0 = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      retire_onehot_s0 = retire_onehot_s0 | pick_onehot_s0[p];
    end
  end

  // RETIRE OUTPUTS
  // The picked entry and its line bit are AND-OR selects on the one-hot
  // pick, which keeps an index encode and decode off the retire path. The
  // line buffer takes each retire as a line bit for the same reason.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      picked_s0[p] = '0;
      trk_lb_retire_lines_s0[p] = '0;
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        if (pick_onehot_s0[p][i]) begin
          picked_s0[p] |= entry_q[i];
          trk_lb_retire_lines_s0[p] |= line_onehot_s0[i];
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      trk_lb_retire_valid_s0[p] = pick_valid_s0[p];
      trk_lb_retire_s0[p] = '{
          trk: pick_idx_s0[p],
          line: picked_s0[p].line,
          byte_lo: picked_s0[p].byte_lo,
          byte_hi: picked_s0[p].byte_hi,
          drop: picked_s0[p].poisoned
      };
      trk_ing_retire_valid_s0[p] = pick_valid_s0[p];
      trk_ing_retire_s0[p].bq = picked_s0[p].bq;
      trk_ing_retire_s0[p].err = picked_s0[p].poisoned | picked_s0[p].burst_err;
    end
  end

  // ALLOCATION
  // The pieces of one non-coherent burst do not wait for each other. Live entries of a port
  // with the same B entry belong to one burst, since the entry is reused only after its B.
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      alloc_sibling_s0[i] = ~lb_trk_alloc_s0.piece.coherent
                          & (entry_q[i].bq == lb_trk_alloc_s0.piece.bq);
      alloc_related_s0[i] = live_s0[i]
                          & (entry_q[i].port == lb_trk_alloc_s0.port)
                          & ~alloc_sibling_s0[i]
                          & (lb_trk_alloc_s0.piece.strict | entry_q[i].strict
                             | (entry_q[i].id == lb_trk_alloc_s0.piece.id));
    end
  end

  // A retiring entry is left out of the new row because its column clears at this edge.
  assign alloc_row_s0 = alloc_related_s0 & ~retire_onehot_s0;
  assign alloc_onehot_s0 = lb_trk_alloc_valid_s0 ? (trk_vec_t'(1) << lb_trk_alloc_s0.trk) : '0;

  assign alloc_sticky_hit_s0 = port_sticky_q[lb_trk_alloc_s0.port]
                             | id_sticky_q[lb_trk_alloc_s0.port][lb_trk_alloc_s0.piece.id]
                             | (lb_trk_alloc_s0.piece.strict & |id_sticky_q[lb_trk_alloc_s0.port]);

  // Poisoned entries that retire in this cycle still count, since the new row loses them.
  assign alloc_poison_s0 = alloc_sticky_hit_s0
                         | lb_trk_line_err_q[lb_trk_alloc_s0.line]
                         | |(alloc_related_s0 & poisoned_s0);

  always_comb begin
    alloc_entry_s0          = '0;
    alloc_entry_s0.valid    = 1'b1;
    alloc_entry_s0.port     = lb_trk_alloc_s0.port;
    alloc_entry_s0.id       = lb_trk_alloc_s0.piece.id;
    alloc_entry_s0.strict   = lb_trk_alloc_s0.piece.strict;
    alloc_entry_s0.bq       = lb_trk_alloc_s0.piece.bq;
    alloc_entry_s0.line     = lb_trk_alloc_s0.line;
    alloc_entry_s0.byte_lo  = lb_trk_alloc_s0.piece.byte_lo;
    alloc_entry_s0.byte_hi  = lb_trk_alloc_s0.piece.byte_hi;
    alloc_entry_s0.poisoned = alloc_poison_s0;
  end

  // DATA WORDS
  always_comb begin
    word_done_s0 = '0;
    word_err_s0  = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (ing_trk_word_fire_s0[p]) begin
        word_done_s0[ing_trk_word_q[p].trk] = word_done_s0[ing_trk_word_q[p].trk]
                                              | ing_trk_word_q[p].piece_end;
        word_err_s0[ing_trk_word_q[p].trk]  = word_err_s0[ing_trk_word_q[p].trk]
                                              | ing_trk_word_q[p].burst_err;
      end
    end
  end

  // POISON AND RACK HOLD
  // Poison moves one row level per cycle. A poisoned entry cannot retire before the cycle after
  // it was poisoned, so every dependent has taken the poison when its column clears.
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      poison_set_s0[i] = live_s0[i] & ~entry_q[i].poisoned
                       & (line_err_s0[i] | |(dep_q[i] & poisoned_s0));
    end
  end

  assign rack_set_s0 = ready_s0 & owned_set_s0 & ~retire_onehot_s0;

  // ENTRY NEXT STATE
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      entry_d[i] = entry_q[i];
      if (alloc_onehot_s0[i]) begin
        entry_d[i] = alloc_entry_s0;
      end else if (retire_onehot_s0[i]) begin
        entry_d[i].valid        = 1'b0;
        entry_d[i].rack_pending = 1'b0;
      end else begin
        entry_d[i].data_done    = entry_q[i].data_done | word_done_s0[i];
        entry_d[i].burst_err    = entry_q[i].burst_err | word_err_s0[i];
        entry_d[i].poisoned     = entry_q[i].poisoned | poison_set_s0[i];
        entry_d[i].rack_pending = entry_q[i].rack_pending | rack_set_s0[i];
      end
    end
  end

  assign entry_event_s0 = word_done_s0 | word_err_s0 | poison_set_s0 | rack_set_s0;
  assign entry_en_s0    = alloc_onehot_s0 | retire_onehot_s0 | (live_s0 & entry_event_s0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        if (entry_en_s0[i]) entry_q[i] <= entry_d[i];
      end
    end
  end

  // DEPENDENCY MATRIX
  always_comb begin
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      dep_d[i]     = alloc_onehot_s0[i] ? alloc_row_s0 : (dep_q[i] & ~retire_onehot_s0);
      dep_en_s0[i] = alloc_onehot_s0[i] | |(dep_q[i] & retire_onehot_s0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dep_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        if (dep_en_s0[i]) dep_q[i] <= dep_d[i];
      end
    end
  end

  // STICKY DROP
  always_comb begin
    port_sticky_set_s0 = '0;
    id_sticky_set_s0   = '0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (poison_set_s0[i]) begin
        if (entry_q[i].strict) port_sticky_set_s0[entry_q[i].port] = 1'b1;
        else id_sticky_set_s0[entry_q[i].port][entry_q[i].id] = 1'b1;
      end
    end
    if (lb_trk_alloc_valid_s0 && alloc_poison_s0) begin
      if (lb_trk_alloc_s0.piece.strict) port_sticky_set_s0[lb_trk_alloc_s0.port] = 1'b1;
      else id_sticky_set_s0[lb_trk_alloc_s0.port][lb_trk_alloc_s0.piece.id] = 1'b1;
    end
  end

  // A new poisoning wins over a clear in the same cycle.
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      port_sticky_d[p] = (port_sticky_q[p] & ~reg_trk_drop_clear_q[p]) | port_sticky_set_s0[p];
      id_sticky_d[p]   = (id_sticky_q[p] & ~{AXI_NUM_IDS{reg_trk_drop_clear_q[p]}})
                       | id_sticky_set_s0[p];
      drop_sticky_d[p] = port_sticky_d[p] | |id_sticky_d[p];
    end
  end

  assign sticky_en_s0 = |reg_trk_drop_clear_q | |port_sticky_set_s0 | |id_sticky_set_s0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_sticky_q         <= '0;
      id_sticky_q           <= '0;
      trk_reg_drop_sticky_q <= '0;
    end else if (sticky_en_s0) begin
      port_sticky_q         <= port_sticky_d;
      id_sticky_q           <= id_sticky_d;
      trk_reg_drop_sticky_q <= drop_sticky_d;
    end
  end

  // FREE ENTRY
  assign live_next_s0 = (live_s0 & ~retire_onehot_s0) | alloc_onehot_s0;
  assign free_valid_d = ~&live_next_s0;
  assign free_idx_d   = trk_lowest_set(~live_next_s0);
  assign free_en_s0   = (alloc_onehot_s0 | retire_onehot_s0) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_lb_free_valid_q <= 1'b1;
      trk_lb_free_idx_q   <= '0;
    end else if (free_en_s0) begin
      trk_lb_free_valid_q <= free_valid_d;
      trk_lb_free_idx_q   <= free_idx_d;
    end
  end

  // ERROR EVENT
  always_comb begin
    err_d       = '0;
    err_d.valid = lb_trk_alloc_valid_s0 & alloc_sticky_hit_s0;
    err_d.code  = ERR_STREAM_DROP;
    err_d.port  = lb_trk_alloc_s0.port;
    err_d.id    = lb_trk_alloc_s0.piece.id;
    err_d.addr  = {lb_trk_alloc_s0.piece.line_addr, lb_trk_alloc_s0.piece.byte_lo};
  end

  assign err_en_s0 = err_d.valid | trk_reg_err_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_reg_err_q <= '0;
    end else if (err_en_s0) begin
      trk_reg_err_q <= err_d;
    end
  end

  // PER-LINE AND PER-PORT STATUS
  always_comb begin
    trk_lb_line_head_s0      = '0;
    trk_lb_line_ready_s0     = '0;
    trk_lb_line_data_done_s0 = '1;
    trk_lb_rack_hold_s0      = lb_trk_owned_set_q;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (head_s0[i]) trk_lb_line_head_s0 = trk_lb_line_head_s0 | line_onehot_s0[i];
      if (ready_s0[i]) trk_lb_line_ready_s0 = trk_lb_line_ready_s0 | line_onehot_s0[i];
      if (live_s0[i] && !data_done_s0[i]) begin
        trk_lb_line_data_done_s0 = trk_lb_line_data_done_s0 & ~line_onehot_s0[i];
      end
      if (live_s0[i] && entry_q[i].rack_pending) begin
        trk_lb_rack_hold_s0 = trk_lb_rack_hold_s0 | line_onehot_s0[i];
      end
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      trk_reg_port_busy_s0[p] = |port_member_s0[p];
    end
  end

endmodule
